// Byte memory shared by the reference model and the L2 model
#ifndef DC_MEM_H
#define DC_MEM_H

#include <array>
#include <cstdint>
#include <unordered_map>
#include <vector>

namespace dcu {

constexpr unsigned LINE_BYTES = 64;
using Line = std::array<uint8_t, LINE_BYTES>;

inline uint64_t mix64(uint64_t x) {
  x += 0x9e3779b97f4a7c15ull;
  x = (x ^ (x >> 30)) * 0xbf58476d1ce4e5b9ull;
  x = (x ^ (x >> 27)) * 0x94d049bb133111ebull;
  return x ^ (x >> 31);
}

// Lines never written hold a pattern derived from their address, so every load has a distinct value
class Memory {
 public:
  explicit Memory(uint64_t seed = 0) : seed_(seed) {}

  Line &line(uint64_t line_addr) {
    auto it = lines_.find(line_addr);
    if (it != lines_.end()) return it->second;
    Line fresh{};
    for (unsigned dw = 0; dw < LINE_BYTES / 8; dw++) {
      uint64_t value = mix64(seed_ ^ ((line_addr << 3) | dw));
      for (unsigned b = 0; b < 8; b++) fresh[dw * 8 + b] = uint8_t(value >> (8 * b));
    }
    return lines_.emplace(line_addr, fresh).first->second;
  }

  uint64_t dw(uint64_t pa) {
    Line &l = line(pa >> 6);
    unsigned base = pa & 0x38;
    uint64_t value = 0;
    for (unsigned b = 0; b < 8; b++) value |= uint64_t(l[base + b]) << (8 * b);
    return value;
  }

  void write_dw(uint64_t pa, uint64_t value, uint8_t mask) {
    Line &l = line(pa >> 6);
    unsigned base = pa & 0x38;
    for (unsigned b = 0; b < 8; b++)
      if (mask >> b & 1) l[base + b] = uint8_t(value >> (8 * b));
  }

  std::vector<uint64_t> keys() const {
    std::vector<uint64_t> out;
    for (auto &kv : lines_) out.push_back(kv.first);
    return out;
  }

  void clear() { lines_.clear(); }
  void copy_from(const Memory &other) {
    lines_ = other.lines_;
    seed_ = other.seed_;
  }

 private:
  uint64_t seed_;
  std::unordered_map<uint64_t, Line> lines_;
};

}  // namespace dcu

#endif
