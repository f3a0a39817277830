// Snoop latency and the LR snoop hold-off, seen from the L2 side of the link
#ifndef GL_HOLDOFF_MONITOR_H
#define GL_HOLDOFF_MONITOR_H

#include <cstdint>
#include <map>
#include <string>
#include <vector>

#include "l2_model.h"

namespace gl {

struct HoldOffConfig {
  uint64_t holdoff = 64;       // cycles an LR holds off snoops to its line
  uint64_t latency_bound = 96; // a snoop is answered within the hold-off plus this margin
  uint64_t start_slack = 4;    // the hold-off begins a few cycles after o_head_started
  uint64_t end_slack = 4;
};

class HoldOffMonitor {
 public:
  HoldOffMonitor(const HoldOffConfig &config, FailureLog &failures) : config_(config), failures_(failures) {}

  // set is the L1 set of the line, {colour, PA[11:6]}
  void lr_started(uint64_t line, unsigned set, uint64_t cycle) {
    lr_starts_[line].push_back(cycle);
    lr_sets_[line] = set;
  }
  void sc_started(uint64_t line, uint64_t cycle) { sc_starts_[line].push_back(cycle); }
  // A ReadShared or ReadUnique, whose allocation may have evicted a line of its set
  void fetch(uint64_t line, unsigned set, uint64_t cycle) { fetches_[set].push_back({cycle, line}); }

  // Checks every snoop the L2 saw answered
  void finish(const std::vector<LineEvent> &events, uint64_t cycle);
  std::string summary() const;

 private:
  void fail(uint64_t cycle, const std::string &message) { failures_.fail(cycle, "hold-off", message); }
  bool line_left(const std::vector<LineEvent> &events, const LineEvent &snoop, uint64_t lr) const;

  HoldOffConfig config_;
  FailureLog &failures_;
  std::map<uint64_t, std::vector<uint64_t>> lr_starts_;
  std::map<uint64_t, std::vector<uint64_t>> sc_starts_;
  std::map<uint64_t, unsigned> lr_sets_;
  std::map<unsigned, std::vector<std::pair<uint64_t, uint64_t>>> fetches_;
  uint64_t snoops_ = 0;
  uint64_t held_ = 0;
  uint64_t left_ = 0;
  uint64_t longest_ = 0;
};

}  // namespace gl

#endif
