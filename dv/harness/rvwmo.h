// RVWMO check of this hart's loads against the L2's order of writes
#ifndef GL_RVWMO_H
#define GL_RVWMO_H

#include <array>
#include <cstdint>
#include <string>
#include <unordered_map>
#include <vector>

namespace gl {

struct CommitEvent;

struct RvwmoStats {
  uint64_t loads = 0;
  uint64_t watched_loads = 0;
  uint64_t agent_values = 0;   // loads that returned a value the agent wrote
  uint64_t ordered_loads = 0;  // watched loads whose choice was narrowed by an earlier load
  uint64_t agent_writes = 0;
  uint64_t agent_reads = 0;
  uint64_t writes_held = 0;    // agent writes skipped while an own store was not known to be written
};

class RvwmoChecker {
 public:
  // A doubleword the agent writes (watched) or only reads, with its contents before the run
  void add(uint64_t pa, uint64_t initial, bool agent_writes);
  bool watched(uint64_t pa) const;
  std::vector<uint64_t> doublewords() const;

  // Time is the core model's cycle; events of the L2 in a cycle come after the core's
  void set_time(uint64_t time) { time_ = time; }
  void store_path_empty() { last_empty_ = time_; }

  // Agent side. A write is allowed only while every own store to the doubleword is known to be
  // in the L1 under ownership, so its place in the coherence order is known
  bool may_write(uint64_t pa) const;
  void agent_write(uint64_t pa, uint64_t value);
  std::string agent_read(uint64_t pa, uint64_t value);
  void count_held_write() { stats_.writes_held++; }

  // Every committed instruction in program order, pa translated for memory accesses; returns
  // an empty string or why the value is illegal
  std::string commit(const CommitEvent &event, uint64_t pa);

  uint8_t final_byte(uint64_t pa) const;
  const RvwmoStats &stats() const { return stats_; }
  std::string summary() const;

 private:
  static constexpr size_t NONE = SIZE_MAX;

  struct Version {
    bool agent = false;
    size_t index = 0;  // agent: position in the L2's order of agent writes
    uint64_t time = 0;
    uint8_t mask = 0;
    uint64_t data = 0;
  };

  struct Doubleword {
    bool agent_writes = false;
    uint64_t initial = 0;
    std::vector<Version> versions;  // coherence order
    std::array<size_t, 8> read_floor{};
  };

  // Contents after the own stores so far and the first `agents` agent writes; writer gets the
  // version of each byte, NONE for the initial value
  uint64_t contents(const Doubleword &dw, size_t agents, std::array<size_t, 8> *writer = nullptr) const;
  std::string check_load(const CommitEvent &event, uint64_t pa, size_t floor, size_t &order);

  std::unordered_map<uint64_t, Doubleword> doublewords_;
  std::vector<uint64_t> write_times_;
  std::array<size_t, 32> reg_floor_{};
  size_t loads_floor_ = 0;
  size_t fence_floor_ = 0;
  size_t handler_floor_ = 0;
  uint64_t time_ = 0;
  uint64_t last_empty_ = 0;
  RvwmoStats stats_;
};

}  // namespace gl

#endif
