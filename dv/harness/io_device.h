// I/O device of the L2 model: a FIFO data register whose reads pop an entry
#ifndef GL_IO_DEVICE_H
#define GL_IO_DEVICE_H

#include <cstdint>

namespace gl {

// The FIFO register is one doubleword in the I/O region. Any read of it, of any size, pops one entry,
// and a read answered with an error pops nothing. The rest of the region reads and writes as memory
constexpr uint64_t IO_FIFO_ADDR = 0x40'0000'0100ull;

inline bool is_fifo(uint64_t pa) { return (pa & ~uint64_t{7}) == IO_FIFO_ADDR; }

// Entry n of the FIFO; the reference model and the device compute it independently of each other
inline uint64_t fifo_entry(uint64_t index) {
  uint64_t x = (index + 0x51) * 0xD6E8FEB86659FD93ull;
  return x ^ (x >> 31) ^ (index << 56);
}

class IoDevice {
 public:
  uint64_t read(bool error) { return error ? 0 : fifo_entry(pops_++); }
  uint64_t pops() const { return pops_; }
  void reset() { pops_ = 0; }

 private:
  uint64_t pops_ = 0;
};

}  // namespace gl

#endif
