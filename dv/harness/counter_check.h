// Event counters of the register block against the port events and the reference model
#ifndef GL_COUNTER_CHECK_H
#define GL_COUNTER_CHECK_H

#include <array>
#include <cstdint>
#include <set>
#include <string>
#include <vector>

#include "core_model.h"
#include "l2_model.h"
#include "register_port.h"
#include "scoreboard.h"

namespace gl {

// Port events since the end of the last reset
struct PortCounts {
  uint64_t cycles = 0;

  // core side
  uint64_t lookups = 0;
  uint64_t predictions = 0;
  uint64_t used_dispatched = 0;
  uint64_t stores_dispatched = 0;
  uint64_t store_addresses = 0;
  uint64_t flush_younger = 0;
  uint64_t pipe_writebacks = 0;
  uint64_t flush_requests = 0;
  uint64_t loads_committed = 0;
  uint64_t stores_committed = 0;

  // L2 link
  uint64_t read_shared = 0;
  uint64_t read_unique = 0;
  uint64_t upgrades = 0;
  uint64_t fill_beats = 0;
  uint64_t error_beats = 0;
  uint64_t unexpected_beats = 0;
  uint64_t snoop_invalidations = 0;
  // ReadShared and ReadUnique of a line that was requested before, after an eviction or a snoop
  uint64_t refetches = 0;

  uint64_t allocations() const { return read_shared + read_unique + upgrades; }
};

class PortMonitor {
 public:
  void restart() { *this = PortMonitor(); }
  const PortCounts &counts() const { return counts_; }

  void clock(const LsuInputs &in, const LsuOutputs &out, const LsuToL2 &link, const L2ToLsu &from_l2) {
    PortCounts &c = counts_;
    c.cycles++;

    // Decode, dispatch and issue
    for (unsigned lane = 0; lane < DEC_LOADS; lane++) {
      if (in.dec_ld_valid[lane]) c.lookups++;
      if (out.pred_valid[lane]) c.predictions++;
      if (in.disp_ld_valid[lane] && out.disp_ld_ready && !in.flush_valid && in.disp_ld_pred_used[lane])
        c.used_dispatched++;
    }
    if (in.disp_st_valid && out.disp_st_ready && !in.flush_valid) c.stores_dispatched++;
    if (in.st_issue_valid && out.st_issue_ready) c.store_addresses++;

    // Completion and commit
    for (unsigned pipe = 0; pipe < LD_PIPES; pipe++) {
      if (out.ld_cmpl_flush_younger[pipe]) c.flush_younger++;
      if (out.wb_valid[pipe] && wakeup_[pipe][1]) c.pipe_writebacks++;
      wakeup_[pipe][1] = wakeup_[pipe][0];
      wakeup_[pipe][0] = out.wakeup_valid[pipe];
      if (in.commit_ld_valid[pipe]) c.loads_committed++;
    }
    if (in.commit_st_valid && out.commit_st_ready) c.stores_committed++;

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

    // Requests that allocate an MSHR
    if (link.req_valid) {
      bool allocates = true;
      if (link.req_op == REQ_READ_SHARED) c.read_shared++;
      else if (link.req_op == REQ_READ_UNIQUE) c.read_unique++;
      else if (link.req_op == REQ_UPGRADE) c.upgrades++;
      else allocates = false;
      if (allocates) fills_[link.req_id] = Fill{true, false};
      if (link.req_op == REQ_READ_SHARED || link.req_op == REQ_READ_UNIQUE)
        if (!requested_.insert(link.req_addr >> LINE_SHIFT).second) c.refetches++;
    }

    // GrantData beats by MSHR id. The second beat after an error on the first writes nothing,
    // whatever its own flag says
    if (from_l2.rsp_valid && (from_l2.rsp_op == RSP_GRANT_DATA || from_l2.rsp_op == RSP_GRANT)) {
      Fill &fill = fills_[from_l2.rsp_id];
      bool data = from_l2.rsp_op == RSP_GRANT_DATA;
      if (data && !fill.expected) {
        c.unexpected_beats++;
      } else if (data) {
        bool dropped = from_l2.rsp_error || (from_l2.rsp_beat && fill.first_error);
        (dropped ? c.error_beats : c.fill_beats)++;
        if (!from_l2.rsp_beat) fill.first_error = from_l2.rsp_error;
      }
      if (!data || from_l2.rsp_beat) fill = Fill{};
    }
    if (from_l2.snp_valid && from_l2.snp_op == SNP_INVALID) c.snoop_invalidations++;
  }

 private:
  struct Fill {
    bool expected = false;
    bool first_error = false;
  };

  static bool squashes(const LsuInputs &in, uint8_t rob) {
    uint8_t distance = uint8_t(rob - in.rob_head);
    uint8_t point = uint8_t(in.flush_rob_id - in.rob_head);
    return distance > point || (distance == point && in.flush_inclusive);
  }

  PortCounts counts_;
  std::set<uint64_t> requested_;
  Fill fills_[256] = {};
  bool wakeup_[LD_PIPES][2] = {};
  bool request_valid_ = false;
  uint8_t request_rob_ = 0;
};

// Count of a counter's port event, for the counters that the monitor sees exactly in every cycle
inline bool port_event_count(unsigned counter, const PortCounts &c, uint64_t &count) {
  switch (counter) {
    case CNT_LOADS: count = c.loads_committed; return true;
    case CNT_STORES: count = c.stores_committed; return true;
    case CNT_MISSES: count = c.allocations(); return true;
    case CNT_PRED_MADE: count = c.predictions; return true;
    case CNT_PRED_USED: count = c.used_dispatched; return true;
    case CNT_PRED_WRONG: count = c.flush_younger; return true;
    default: return false;
  }
}

// Exact value of a port counter at any read, from the monitor's count of every cycle. A read taken
// in cycle r sees the events up to r - 2. A write of V in cycle w drops the events of w - 1 and
// counts those of w onward, so a later read sees V plus the events of w to r - 2
class CounterTrace {
 public:
  static constexpr unsigned TRACED[] = {CNT_LOADS, CNT_STORES, CNT_MISSES, CNT_PRED_MADE};

  static bool traced(unsigned counter) {
    for (unsigned each : TRACED)
      if (each == counter) return true;
    return false;
  }

  // Once a cycle, after the monitor has counted it
  void record(uint64_t cycle, const PortCounts &counts) {
    if (totals_.size() <= cycle) totals_.resize(cycle + 1);
    for (unsigned counter : TRACED) port_event_count(counter, counts, totals_[cycle][counter]);
  }

  void reset(uint64_t cycle) { resets_.push_back(cycle); }
  void write(uint64_t cycle, unsigned counter, uint64_t value) { writes_.push_back({cycle, counter, value}); }

  uint64_t expected(unsigned counter, uint64_t taken) const {
    uint64_t start = 0;
    for (uint64_t begin : resets_)
      if (begin <= taken) start = begin;
    uint64_t seen = taken >= start + 2 ? total(taken - 2, counter) : 0;
    const Write *last = last_write(counter, start, taken);
    if (!last) return seen;
    uint64_t lost = last->cycle >= start + 1 ? total(last->cycle - 1, counter) : 0;
    return last->value + seen - lost;
  }

  // What the counter would hold had its last write set it to the monitor's count in that cycle
  uint64_t unwritten(unsigned counter, uint64_t taken, uint64_t value) const {
    uint64_t start = resets_.empty() ? 0 : resets_.back();
    const Write *last = last_write(counter, start, taken);
    if (!last) return value;
    uint64_t lost = last->cycle >= start + 1 ? total(last->cycle - 1, counter) : 0;
    return value - last->value + lost;
  }

  uint64_t writes() const { return writes_.size(); }

 private:
  struct Write {
    uint64_t cycle;
    unsigned counter;
    uint64_t value;
  };

  uint64_t total(uint64_t cycle, unsigned counter) const {
    return cycle < totals_.size() ? totals_[cycle][counter] : 0;
  }

  const Write *last_write(unsigned counter, uint64_t start, uint64_t taken) const {
    const Write *last = nullptr;
    for (const Write &write : writes_)
      if (write.counter == counter && write.cycle >= start && write.cycle < taken) last = &write;
    return last;
  }

  std::vector<std::array<uint64_t, COUNTERS>> totals_;
  std::vector<uint64_t> resets_;
  std::vector<Write> writes_;
};

// What the core model or directed driver and the predictor model committed since the end of the
// last reset
struct CommittedCounts {
  uint64_t loads = 0;
  uint64_t stores = 0;
  uint64_t used = 0;
  uint64_t wrong = 0;
};

// Compares every counter with its rule and returns a summary line. A counter of a port event must
// equal the monitor's count, and the internal ones are held between bounds that the ports give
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
  bool vp = (build & CTRL_VP) != 0;
  bool vpf = (build & CTRL_VPF) != 0;

  // Commits
  exactly(CNT_LOADS, committed.loads, "loads committed by the core");
  exactly(CNT_LOADS, ports.loads_committed, "high bits of i_commit_ld_valid");
  exactly(CNT_STORES, committed.stores, "stores committed by the core");
  exactly(CNT_STORES, ports.stores_committed, "i_commit_st_valid with o_commit_st_ready");

  // Link
  exactly(CNT_MISSES, ports.allocations(), "ReadShared, ReadUnique and Upgrade requests");
  exactly(CNT_FILL_BYTES, BEAT_BYTES * ports.fill_beats, "GrantData beats written into the cache");

  // Load-pipe passes. A pass ends as a hit, a bank conflict or a miss, and only a miss of a load
  // or prefetch sends a ReadShared
  uint64_t passes = value[CNT_HITS] + value[CNT_BANK_CONFLICTS] + ports.read_shared;
  if (passes > 2 * ports.cycles)
    fail(CNT_HITS, "hits, bank conflicts and ReadShared requests together at most 2 per cycle, " + text(passes) +
                       " in " + text(ports.cycles) + " cycles");
  if (ports.stores_dispatched == 0 && value[CNT_HITS] < ports.pipe_writebacks)
    fail(CNT_HITS, "at least the " + text(ports.pipe_writebacks) + " load-pipe writebacks of a run without stores");

  // Predictor
  if (vp) {
    exactly(CNT_PRED_MADE, ports.predictions, "high bits of o_pred_valid");
    exactly(CNT_PRED_USED, ports.used_dispatched, "loads dispatched with i_disp_ld_pred_used");
    exactly(CNT_PRED_WRONG, ports.flush_younger, "high bits of o_ld_cmpl_flush_younger");
    if (committed.used > ports.used_dispatched || committed.wrong > ports.flush_younger ||
        ports.flush_younger > ports.used_dispatched)
      failures.fail(cycle, "counters",
                    "predictor model committed " + text(committed.used) + " used and " + text(committed.wrong) +
                        " wrong predictions, more than the ports show or more wrong than used");
    between(CNT_VT_HITS, ports.predictions, ports.lookups, "from o_pred_valid to decode lookups");
  } else {
    for (unsigned counter : {CNT_PRED_MADE, CNT_PRED_USED, CNT_PRED_WRONG, CNT_VT_HITS})
      exactly(counter, 0, "no value predictor in the build");
    if (ports.predictions)
      failures.fail(cycle, "counters", "o_pred_valid high " + text(ports.predictions) + " times in a build without a value table");
  }

  // Prefetch engine
  if (vpf) {
    if (value[CNT_PF_ISSUED] != value[CNT_PF_FILLED] + value[CNT_PF_DROPPED])
      fail(CNT_PF_ISSUED, "filled plus dropped, " + text(value[CNT_PF_FILLED] + value[CNT_PF_DROPPED]) +
                              ", with no prefetch in flight");
    between(CNT_PF_ISSUED, 0, ports.lookups, "at most one per decode lookup");
  } else {
    for (unsigned counter : {CNT_PF_ISSUED, CNT_PF_DROPPED, CNT_PF_FILLED})
      exactly(counter, 0, "no prefetch engine in the build");
  }

  // Ordering checks
  between(CNT_VIOLATIONS, 0, ports.store_addresses, "at most one per store address");
  between(CNT_EXPOSED, 0, ports.allocations() + ports.snoop_invalidations,
          "at most one per MSHR allocation or SnpInvalid");
  if (value[CNT_VIOLATIONS] + value[CNT_EXPOSED] < ports.flush_requests)
    fail(CNT_VIOLATIONS, "violations and exposed-load flushes together at least the " + text(ports.flush_requests) +
                             " flush requests");

  std::string line = "counters:";
  for (unsigned counter = 0; counter < COUNTERS; counter++)
    line += std::string(" ") + counter_name(counter) + "=" + text(value[counter]);
  line += "; ports: lookups=" + text(ports.lookups) + " o_pred_valid=" + text(ports.predictions) +
          " used_dispatched=" + text(ports.used_dispatched) + " flush_younger=" + text(ports.flush_younger) +
          " ReadShared=" + text(ports.read_shared) + " ReadUnique=" + text(ports.read_unique) +
          " Upgrade=" + text(ports.upgrades) + " fill_beats=" + text(ports.fill_beats) + "+" +
          text(ports.error_beats) + "+" + text(ports.unexpected_beats) + " SnpInvalid=" +
          text(ports.snoop_invalidations) + " store_addresses=" + text(ports.store_addresses) +
          " flush_requests=" + text(ports.flush_requests) + " pipe_writebacks=" + text(ports.pipe_writebacks) +
          " refetches=" + text(ports.refetches) +
          "; committed: loads=" + text(committed.loads) + " stores=" + text(committed.stores) +
          " used=" + text(committed.used) + " wrong=" + text(committed.wrong);
  return line;
}

}  // namespace gl

#endif
