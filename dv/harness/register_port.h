// Register access port of gl_lsu, used as software uses it
#ifndef GL_REGISTER_PORT_H
#define GL_REGISTER_PORT_H

#include <cstdint>
#include <cstdio>
#include <deque>
#include <functional>
#include <optional>
#include <string>

#include "scoreboard.h"

namespace gl {

enum RegAddr : uint16_t {
  REG_CTRL = 0x000,
  REG_ERR_STATUS = 0x008,
  REG_ERR_ADDR = 0x010,
  REG_ERR_INFO = 0x018,
  REG_BUILD = 0x020,
  REG_COUNTERS = 0x100
};

constexpr uint64_t CTRL_VP = 1;
constexpr uint64_t CTRL_VPF = 2;
constexpr uint64_t CTRL_MDP = 4;
constexpr uint64_t CTRL_RESET = CTRL_VP | CTRL_VPF | CTRL_MDP;

// Counters in register order, one every 8 bytes from REG_COUNTERS
enum Counter : unsigned {
  CNT_LOADS,
  CNT_STORES,
  CNT_HITS,
  CNT_MISSES,
  CNT_FILL_BYTES,
  CNT_PRED_MADE,
  CNT_PRED_USED,
  CNT_PRED_WRONG,
  CNT_VT_HITS,
  CNT_PF_ISSUED,
  CNT_PF_DROPPED,
  CNT_PF_FILLED,
  CNT_VIOLATIONS,
  CNT_EXPOSED,
  CNT_BANK_CONFLICTS,
  COUNTERS
};

inline uint16_t counter_addr(unsigned counter) { return uint16_t(REG_COUNTERS + 8 * counter); }

// Whether the build, given as BUILD reads it, has the counter. The others read 0 and keep no write
inline bool counter_built(unsigned counter, uint64_t build) {
  switch (counter) {
    case CNT_PRED_MADE:
    case CNT_PRED_USED:
    case CNT_PRED_WRONG:
    case CNT_VT_HITS: return (build & CTRL_VP) != 0;
    case CNT_PF_ISSUED:
    case CNT_PF_DROPPED:
    case CNT_PF_FILLED: return (build & CTRL_VPF) != 0;
    default: return true;
  }
}

inline const char *counter_name(unsigned counter) {
  static const char *names[COUNTERS] = {"loads",          "stores",          "hits",       "misses",
                                        "fill_bytes",     "pred_made",       "pred_used",  "pred_wrong",
                                        "vt_hits",        "pf_issued",       "pf_dropped", "pf_filled",
                                        "violations",     "exposed_flushes", "bank_conflicts"};
  return counter < COUNTERS ? names[counter] : "?";
}

// Accesses go out in order, one at a time. The port checks the handshake and the read data timing;
// what a read returns is checked by the callback, which gets the cycle the access was taken in
class RegisterPort {
 public:
  using Done = std::function<void(uint64_t cycle, uint64_t value)>;

  explicit RegisterPort(FailureLog &failures) : failures_(failures) {}

  void read(uint16_t addr, Done done = nullptr) { queue_.push_back({addr, false, 0, std::move(done), 0}); }
  void write(uint16_t addr, uint64_t value, Done done = nullptr) {
    queue_.push_back({addr, true, value, std::move(done), 0});
  }
  void clear() { queue_.clear(); }
  bool idle() const { return queue_.empty() && !taken_; }
  size_t queued() const { return queue_.size(); }
  uint64_t accepted() const { return accepted_; }
  uint64_t answered_in_reset() const { return answered_in_reset_; }

  // Inputs of the cycle
  bool valid() const { return !queue_.empty(); }
  bool write_valid() const { return valid() && queue_.front().write; }
  uint16_t addr() const { return valid() ? queue_.front().addr : 0; }
  uint64_t wdata() const { return write_valid() ? queue_.front().wdata : 0; }

  // Outputs of the cycle, once the inputs have settled. A reset takes effect at the first edge at
  // which i_rst_n is low, so a read taken before it still returns its data in the first reset cycle
  void sample(uint64_t cycle, bool in_reset, bool first_reset_cycle, bool ready, bool rvalid, uint64_t rdata) {
    if (in_reset && !first_reset_cycle) {
      taken_.reset();
      return;
    }
    if (taken_ && !taken_->write) {
      if (!rvalid) {
        failures_.fail(cycle, "registers", "no read data in the cycle after the read of " + hex_addr(taken_->addr));
      } else {
        if (in_reset) answered_in_reset_++;
        if (taken_->done) taken_->done(taken_->cycle, rdata);
      }
    } else if (rvalid) {
      failures_.fail(cycle, "registers", "o_reg_rvalid without a read in the cycle before");
    }
    taken_.reset();
    if (in_reset || !valid() || !ready) return;

    Access access = std::move(queue_.front());
    queue_.pop_front();
    accepted_++;
    access.cycle = cycle;
    if (access.write) {
      if (access.done) access.done(cycle, access.wdata);
    } else {
      taken_ = std::move(access);
    }
  }

 private:
  struct Access {
    uint16_t addr;
    bool write;
    uint64_t wdata;
    Done done;
    uint64_t cycle;
  };

  static std::string hex_addr(uint16_t addr) {
    char text[8];
    std::snprintf(text, sizeof text, "0x%03x", unsigned(addr));
    return text;
  }

  FailureLog &failures_;
  std::deque<Access> queue_;
  std::optional<Access> taken_;
  uint64_t accepted_ = 0;
  uint64_t answered_in_reset_ = 0;
};

}  // namespace gl

#endif
