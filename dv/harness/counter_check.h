// Event counters of the register block against the reference model and the port events
#ifndef GL_COUNTER_CHECK_H
#define GL_COUNTER_CHECK_H

#include <algorithm>
#include <cstdint>
#include <string>

#include "core_model.h"
#include "l2_model.h"
#include "register_port.h"
#include "scoreboard.h"

namespace gl {

// Port events since the end of the last reset
struct PortCounts {
  uint64_t cycles = 0;
  uint64_t load_issues = 0;
  uint64_t store_addresses = 0;
  uint64_t stores_dispatched = 0;
  uint64_t lookups = 0;
  uint64_t predictions = 0;
  uint64_t used_dispatched = 0;
  uint64_t flush_younger = 0;
  uint64_t pipe_writebacks = 0;
  uint64_t flush_requests = 0;
  uint64_t read_shared = 0;
  uint64_t read_unique = 0;
  uint64_t fill_beats = 0;
  uint64_t fill_error_beats = 0;
  uint64_t snoop_invalidations = 0;
};

class PortMonitor {
 public:
  void restart() { *this = PortMonitor(); }
  const PortCounts &counts() const { return counts_; }

  void clock(const LsuInputs &in, const LsuOutputs &out, const LsuToL2 &link, const L2ToLsu &from_l2) {
    PortCounts &c = counts_;
    c.cycles++;

    // Core side
    for (unsigned lane = 0; lane < DEC_LOADS; lane++) {
      if (in.dec_ld_valid[lane]) c.lookups++;
      if (out.pred_valid[lane]) c.predictions++;
      if (in.disp_ld_valid[lane] && out.disp_ld_ready && !in.flush_valid && in.disp_ld_pred_used[lane])
        c.used_dispatched++;
    }
    if (in.disp_st_valid && out.disp_st_ready && !in.flush_valid) c.stores_dispatched++;
    if (in.st_issue_valid && out.st_issue_ready) c.store_addresses++;
    for (unsigned pipe = 0; pipe < LD_PIPES; pipe++) {
      if (in.ld_issue_valid[pipe] && out.ld_issue_ready[pipe]) c.load_issues++;
      if (out.ld_cmpl_valid[pipe] && out.ld_cmpl_flush_younger[pipe]) c.flush_younger++;
      if (out.wb_valid[pipe] && wakeup_[pipe][1]) c.pipe_writebacks++;
      wakeup_[pipe][1] = wakeup_[pipe][0];
      wakeup_[pipe][0] = out.wakeup_valid[pipe];
    }

    // A flush request is new when it names another load than the one counted last, or the same ROB
    // id after a flush squashed that load. In a flush cycle the request may still name a squashed load
    if (in.flush_valid) {
      if (request_valid_ && squashes(in, request_rob_)) request_valid_ = false;
    } else if (out.flush_req_valid) {
      if (!request_valid_ || out.flush_req_rob_id != request_rob_) c.flush_requests++;
      request_valid_ = true;
      request_rob_ = out.flush_req_rob_id;
    } else {
      request_valid_ = false;
    }

    // L2 link
    if (link.req_valid && link.req_op == REQ_READ_SHARED) c.read_shared++;
    if (link.req_valid && link.req_op == REQ_READ_UNIQUE) c.read_unique++;
    if (from_l2.rsp_valid && from_l2.rsp_op == RSP_GRANT_DATA) (from_l2.rsp_error ? c.fill_error_beats : c.fill_beats)++;
    if (from_l2.snp_valid && from_l2.snp_op == SNP_INVALID) c.snoop_invalidations++;
  }

 private:
  static bool squashes(const LsuInputs &in, uint8_t rob) {
    uint8_t distance = uint8_t(rob - in.rob_head);
    uint8_t point = uint8_t(in.flush_rob_id - in.rob_head);
    return distance > point || (distance == point && in.flush_inclusive);
  }

  PortCounts counts_;
  bool wakeup_[LD_PIPES][2] = {};
  bool request_valid_ = false;
  uint8_t request_rob_ = 0;
};

// What the reference model and the driver committed since the end of the last reset
struct CommittedCounts {
  uint64_t loads = 0;
  uint64_t stores = 0;
  uint64_t used = 0;
  uint64_t wrong = 0;
};

// Compares every counter with its rule and returns a summary line. Counters that no port shows are
// checked against the bounds that the ports give
inline std::string check_counters(const uint64_t (&value)[COUNTERS], uint64_t build, const CommittedCounts &committed,
                                  const PortCounts &ports, FailureLog &failures, uint64_t cycle) {
  auto text = [](uint64_t number) { return std::to_string(number); };
  auto fail = [&](unsigned counter, const std::string &rule) {
    failures.fail(cycle, "counters",
                  std::string(counter_name(counter)) + " counter reads " + text(value[counter]) + ", expected " + rule);
  };
  auto exactly = [&](unsigned counter, uint64_t expected, const std::string &source) {
    if (value[counter] != expected) fail(counter, text(expected) + " (" + source + ")");
  };
  auto between = [&](unsigned counter, uint64_t low, uint64_t high, const std::string &source) {
    if (value[counter] < low || value[counter] > high)
      fail(counter, "from " + text(low) + " to " + text(high) + " (" + source + ")");
  };

  exactly(CNT_LOADS, committed.loads, "committed loads");
  exactly(CNT_STORES, committed.stores, "committed stores");

  // A GrantData beat with an error may or may not count, because it writes nothing
  uint64_t fill_low = BEAT_BYTES * ports.fill_beats;
  between(CNT_FILL_BYTES, fill_low, fill_low + BEAT_BYTES * ports.fill_error_beats, "GrantData beats on the link");

  // Every MSHR that a load pipe allocates sends one ReadShared, and both pipes can share one
  // allocation
  between(CNT_MISSES, ports.read_shared, 2 * ports.read_shared, "ReadShared requests");
  uint64_t passes = value[CNT_HITS] + value[CNT_MISSES] + value[CNT_BANK_CONFLICTS];
  if (passes > 2 * ports.cycles)
    fail(CNT_HITS, "hits, misses and bank conflicts together at most 2 per cycle, " + text(passes) + " in " +
                       text(ports.cycles) + " cycles");
  if (ports.stores_dispatched == 0 && value[CNT_HITS] < ports.pipe_writebacks)
    fail(CNT_HITS, "at least the " + text(ports.pipe_writebacks) + " load-pipe writebacks of a run without stores");

  bool vp = build & CTRL_VP;
  bool vpf = (build & CTRL_VPF) != 0;
  if (vp) {
    between(CNT_VT_HITS, value[CNT_PRED_MADE], ports.lookups, "from predictions made to decode lookups");
    between(CNT_PRED_MADE, ports.predictions, value[CNT_VT_HITS], "from o_pred_valid to value-table hits");
    between(CNT_PRED_USED, committed.used, ports.used_dispatched, "from committed to dispatched used predictions");
    between(CNT_PRED_WRONG, committed.wrong, std::min(ports.flush_younger, value[CNT_PRED_USED]),
            "from committed wrong predictions to flush-younger completions");
  } else {
    for (unsigned counter : {CNT_PRED_MADE, CNT_PRED_USED, CNT_PRED_WRONG, CNT_VT_HITS})
      exactly(counter, 0, "no value predictor in the build");
  }
  if (vpf) {
    if (value[CNT_PF_ISSUED] != value[CNT_PF_FILLED] + value[CNT_PF_DROPPED])
      fail(CNT_PF_ISSUED, "filled plus dropped, " + text(value[CNT_PF_FILLED] + value[CNT_PF_DROPPED]) +
                              ", with no prefetch in flight");
  } else {
    for (unsigned counter : {CNT_PF_ISSUED, CNT_PF_DROPPED, CNT_PF_FILLED})
      exactly(counter, 0, "no prefetch engine in the build");
  }

  between(CNT_VIOLATIONS, 0, ports.store_addresses, "at most one per store address");
  between(CNT_EXPOSED, 0, ports.read_shared + ports.read_unique + ports.snoop_invalidations,
          "at most one per eviction or snoop invalidation");
  if (value[CNT_VIOLATIONS] + value[CNT_EXPOSED] < ports.flush_requests)
    fail(CNT_VIOLATIONS, "violations and exposed-load flushes together at least the " + text(ports.flush_requests) +
                             " flush requests");

  std::string line = "counters:";
  for (unsigned counter = 0; counter < COUNTERS; counter++)
    line += std::string(" ") + counter_name(counter) + "=" + text(value[counter]);
  line += "; ports: lookups=" + text(ports.lookups) + " o_pred_valid=" + text(ports.predictions) +
          " used_dispatched=" + text(ports.used_dispatched) + " flush_younger=" + text(ports.flush_younger) +
          " ReadShared=" + text(ports.read_shared) + " ReadUnique=" + text(ports.read_unique) +
          " fill_beats=" + text(ports.fill_beats) + "+" + text(ports.fill_error_beats) + " SnpInvalid=" +
          text(ports.snoop_invalidations) + " store_addresses=" + text(ports.store_addresses) +
          " flush_requests=" + text(ports.flush_requests) + " pipe_writebacks=" + text(ports.pipe_writebacks) +
          "; committed: used=" + text(committed.used) + " wrong=" + text(committed.wrong);
  return line;
}

}  // namespace gl

#endif
