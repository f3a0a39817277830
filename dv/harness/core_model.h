// Trace-driven model of the core around the LSU
#ifndef GL_CORE_MODEL_H
#define GL_CORE_MODEL_H

#include <cstdint>
#include <deque>
#include <functional>
#include <map>
#include <optional>
#include <random>
#include <stdexcept>
#include <string>
#include <vector>

#include "trace.h"

namespace gl {

constexpr unsigned LD_PIPES = 2;
constexpr unsigned DEC_LOADS = 2;

// Inputs of gl_lsu that the core drives (port name without i_)
struct LsuInputs {
  // decode lookup
  bool dec_ld_valid[DEC_LOADS];
  uint64_t dec_ld_pc[DEC_LOADS];
  uint8_t dec_ld_size[DEC_LOADS];
  bool dec_ld_signed[DEC_LOADS];
  uint8_t dec_ld_tag[DEC_LOADS];
  bool dec_st_valid;
  uint64_t dec_st_pc;
  uint8_t dec_st_tag;

  // dispatch
  bool disp_ld_valid[DEC_LOADS];
  uint8_t disp_ld_rob_id[DEC_LOADS];
  bool disp_ld_has_dest[DEC_LOADS];
  uint8_t disp_ld_ptag[DEC_LOADS];
  uint8_t disp_ld_size[DEC_LOADS];
  bool disp_ld_signed[DEC_LOADS];
  uint8_t disp_ld_atomic[DEC_LOADS];
  uint8_t disp_ld_amo_op[DEC_LOADS];
  bool disp_ld_aq[DEC_LOADS];
  bool disp_ld_rl[DEC_LOADS];
  uint64_t disp_ld_pc[DEC_LOADS];
  uint8_t disp_ld_dec_tag[DEC_LOADS];
  bool disp_ld_pred_used[DEC_LOADS];
  uint64_t disp_ld_pred_value[DEC_LOADS];
  bool disp_st_valid;
  bool disp_st_older[DEC_LOADS];
  uint8_t disp_st_rob_id;
  uint8_t disp_st_size;
  uint8_t disp_st_atomic;
  uint8_t disp_st_amo_op;
  bool disp_st_aq;
  bool disp_st_rl;
  uint64_t disp_st_pc;
  uint8_t disp_st_dec_tag;

  // issue
  bool ld_issue_valid[LD_PIPES];
  uint8_t ld_issue_ldq_idx[LD_PIPES];
  uint64_t ld_issue_base[LD_PIPES];
  uint16_t ld_issue_imm[LD_PIPES];
  uint8_t ld_issue_size[LD_PIPES];
  bool st_issue_valid;
  uint8_t st_issue_stq_idx;
  uint64_t st_issue_base;
  uint16_t st_issue_imm;
  uint8_t st_issue_size;
  bool st_data_valid;
  uint8_t st_data_stq_idx;
  uint64_t st_data;

  // flush, commit, head
  bool flush_valid;
  uint8_t flush_rob_id;
  bool flush_inclusive;
  bool commit_ld_valid[LD_PIPES];
  bool commit_st_valid;
  uint8_t rob_head;

  // translation and privilege
  uint64_t satp;
  uint8_t priv;
  bool sum;
  bool mxr;
  bool sfence_valid;
  bool sfence_rs1_valid;
  uint64_t sfence_vaddr;
  bool sfence_rs2_valid;
  uint16_t sfence_asid;
};

// Outputs of gl_lsu that the core samples (port name without o_)
struct LsuOutputs {
  bool pred_valid[DEC_LOADS];
  uint8_t pred_tag[DEC_LOADS];
  uint64_t pred_value[DEC_LOADS];

  bool disp_ld_ready;
  uint8_t disp_ldq_idx[DEC_LOADS];
  bool disp_st_ready;
  uint8_t disp_stq_idx;

  bool ld_issue_ready[LD_PIPES];
  bool st_issue_ready;
  bool st_data_ready;

  bool wakeup_valid[LD_PIPES];
  uint8_t wakeup_ptag[LD_PIPES];
  bool wb_valid[LD_PIPES];
  bool wb_cancel[LD_PIPES];
  uint8_t wb_ptag[LD_PIPES];
  uint8_t wb_rob_id[LD_PIPES];
  uint64_t wb_data[LD_PIPES];

  bool ld_cmpl_valid[LD_PIPES];
  uint8_t ld_cmpl_rob_id[LD_PIPES];
  bool ld_cmpl_exc[LD_PIPES];
  uint8_t ld_cmpl_cause[LD_PIPES];
  uint64_t ld_cmpl_tval[LD_PIPES];
  bool ld_cmpl_flush_younger[LD_PIPES];
  bool st_cmpl_valid;
  uint8_t st_cmpl_rob_id;
  bool st_cmpl_exc;
  uint8_t st_cmpl_cause;
  uint64_t st_cmpl_tval;
  bool head_cmpl_valid;
  uint8_t head_cmpl_rob_id;
  bool head_cmpl_exc;
  uint8_t head_cmpl_cause;
  uint64_t head_cmpl_tval;
  bool head_started;
  uint8_t head_started_rob_id;

  bool flush_req_valid;
  uint8_t flush_req_rob_id;

  bool commit_st_ready;
  bool store_path_empty;
};

// Any contract violation or wrong result; the message names the cycle
constexpr uint8_t AMO_CODE_UNSET = 0xff;

class CoreModelError : public std::runtime_error {
 public:
  using std::runtime_error::runtime_error;
};

struct CoreConfig {
  uint64_t seed = 1;

  // widths and sizes
  unsigned rob_entries = 128;
  unsigned ptag_count = 256;
  unsigned decode_width = 4;
  unsigned dispatch_width = 4;
  unsigned commit_width = 4;
  unsigned front_entries = 16;

  // timing; each instruction waits a random number of cycles from decode_to_dispatch up to
  // decode_to_dispatch_max (no wider range when that is lower)
  unsigned decode_to_dispatch = 3;
  unsigned decode_to_dispatch_max = 0;
  unsigned alu_latency = 1;
  unsigned flush_response_max = 3;
  unsigned ptag_quarantine = 8;
  unsigned flush_grace = 0;
  uint64_t watchdog_cycles = 5000;

  // random behaviour, each a probability per cycle or per chance
  double branch_flush_rate = 0.0;
  double decode_stall_rate = 0.0;
  double dispatch_stall_rate = 0.0;
  double load_issue_hold_rate = 0.0;
  double store_address_hold_rate = 0.0;
  double store_data_hold_rate = 0.0;
  double commit_stall_rate = 0.0;
  double issue_shuffle_rate = 0.0;
  double use_prediction_rate = 1.0;
  // Chance that an atomic is looked up and dispatched on a load lane and the store lane under one
  // decode tag instead of one tag for each lane
  double atomic_one_tag_rate = 0.0;

  // Chance that a load issues as soon as its base is ready, ahead of older
  // store addresses, instead of waiting for them
  double early_load_rate = 0.0;

  // translation and privilege, held constant
  uint64_t satp = 0;
  uint8_t priv = 3;
  bool sum = false;
  bool mxr = false;

  // amo_op_e code of each AmoOp, indexed by AmoOp; an AMO without a code
  // stops the run
  uint8_t amo_codes[10] = {0, 0xff, 0xff, 0xff, 0xff, 0xff, 0xff, 0xff, 0xff, 0xff};

  // PC of the byte accesses that emulate a misaligned access
  uint64_t handler_pc = 0x7ff000;

  // Interrupts at the ROB head: the n-th atomic or I/O load to reach the head is interrupted
  // (n mod interrupt_period) cycles after it got there. Zero turns them off
  unsigned interrupt_period = 0;
  // Failed SCs in a row, counting only attempts without a trap between the LR and SC
  unsigned sc_retry_limit = 16;
};

struct CoreStats {
  uint64_t cycles = 0;
  uint64_t committed = 0;
  uint64_t committed_loads = 0;
  uint64_t committed_stores = 0;
  uint64_t committed_atomics = 0;
  uint64_t atomics_one_tag = 0;
  uint64_t atomics_one_tag_dispatched = 0;
  uint64_t atomics_two_tags = 0;
  uint64_t committed_trace = 0;
  uint64_t trace_loads = 0;
  uint64_t predictions_received = 0;
  uint64_t predictions_used = 0;
  uint64_t predictions_used_committed = 0;
  uint64_t predictions_wrong = 0;
  uint64_t flushes_branch = 0;
  uint64_t flushes_lsu_request = 0;
  uint64_t flushes_wrong_prediction = 0;
  uint64_t flushes_exception = 0;
  uint64_t misaligned_emulated = 0;
  uint64_t page_faults = 0;
  uint64_t store_page_faults = 0;
  uint64_t sfences = 0;
  uint64_t access_faults = 0;
  uint64_t loads_issued = 0;
  uint64_t wb_cancels = 0;
  uint64_t late_flush_requests = 0;
  uint64_t head_completions = 0;
  uint64_t interrupts_before_start = 0;
  uint64_t interrupts_at_start = 0;
  uint64_t interrupts_after_start = 0;
  uint64_t flushes_interrupt = 0;
  uint64_t older_value_retries = 0;
  uint64_t sc_retries = 0;
  uint64_t sc_retries_trapped = 0;
  uint64_t skipped_faults = 0;
  uint64_t violations = 0;
  uint64_t exposed_flushes = 0;
};

// One committed instruction, in program order
struct CommitEvent {
  bool handler = false;  // part of a misaligned-access emulation
  const TraceRecord *record = nullptr;
  uint64_t value = 0;
  uint64_t issue_cycle = 0;
  uint64_t wb_cycle = 0;
  uint64_t commit_cycle = 0;
};

class CoreModel {
 public:
  CoreModel(const Program &program, const CoreConfig &config);

  // Per cycle: eval_inputs with the outputs as they stand after the clock
  // edge, then sample_outputs with the outputs once the inputs have settled,
  // then the clock edge
  void eval_inputs(const LsuOutputs &now, LsuInputs &in);
  void sample_outputs(const LsuOutputs &out);

  // o_pred_value is a late output, valid only late in the cycle of its o_pred_valid. Once the
  // inputs have settled, take this cycle's predicted values and finish the inputs of the loads
  // that dispatch with them in the same cycle. True when an input changed, and the caller then
  // applies the inputs again before sample_outputs
  bool late_inputs(const LsuOutputs &settled, LsuInputs &in);

  // Restart from the first trace record, as after a reset of the LSU
  void reset();

  bool done() const { return done_; }
  uint64_t cycle() const { return cycle_; }
  const CoreStats &stats() const { return stats_; }
  std::string summary() const;

  // Page fault at vaddr: map the page in the TLB model and return true, or
  // return false when the fault is not expected
  std::function<bool(uint64_t vaddr, bool store)> on_page_fault;

  // SFENCE.VMA by address, executed by the page-fault handler before the retry
  std::function<void(uint64_t vaddr)> on_sfence;

  // Access fault: return true to execute the instruction again
  std::function<bool(const TraceRecord &record, unsigned cause, uint64_t tval)> on_access_fault;

  // Committed load value; the default compares with the trace
  std::function<bool(size_t trace_index, const TraceRecord &record, uint64_t value)> accept_load;

  // The access at vaddr goes to an I/O region, so a load completes on the head port
  std::function<bool(uint64_t vaddr)> is_io;
  // An atomic returned a value other than the trace's: true if another hart replaced that value
  // after the atomic started in cycle `since`, and the atomic then runs again, as the program's spin
  // loop would
  std::function<bool(size_t trace_index, const TraceRecord &record, uint64_t value, uint64_t since)> older_value;
  // An SC failed where the trace's succeeded: true if the reservation may have been lost since
  // `since`, and the loop then runs again from its LR
  std::function<bool(const TraceRecord &record, uint64_t since)> reservation_lost;
  // A fault the reference model raises too (atomic to I/O): the handler skips the instruction
  std::function<bool(size_t trace_index, const TraceRecord &record, unsigned cause, uint64_t tval)> expected_fault;
  // o_head_started for an instruction that stays in the ROB, and a FENCE that commits
  std::function<void(size_t trace_index, const TraceRecord &record)> on_head_started;
  // An interrupt flushes an atomic or I/O load at the head before its o_head_started
  std::function<void(const TraceRecord &record)> on_head_interrupt;
  std::function<void(size_t trace_index)> on_fence;

  // Empty when the interrupt sweep reached the head accesses before, in and after their start
  std::string interrupt_coverage_gap() const;
  // Loads whose value the second hart may change. Their value is left to on_commit, and their
  // dependents go on with the trace's value
  std::function<bool(const TraceRecord &record)> watched_load;

  // Every committed instruction; a non-empty answer fails the run
  std::function<std::string(const CommitEvent &event)> on_commit;

 private:
  enum class Kind : uint8_t { trace, byte_load, byte_store, merge };
  enum class FlushCause : uint8_t { branch, lsu_request, wrong_prediction, exception, interrupt, retry };

  struct Position {
    size_t trace = 0;
    size_t micro = 0;
    bool operator<(const Position &other) const {
      return trace != other.trace ? trace < other.trace : micro < other.micro;
    }
  };

  struct Uop {
    uint64_t seq = 0;
    Position position;
    Kind kind = Kind::trace;
    TraceRecord rec;
    std::vector<uint64_t> merge_sources;

    // decode
    uint64_t decode_cycle = 0;
    unsigned dispatch_delay = 0;
    int ld_tag = -1;
    int st_tag = -1;

    // rename and dispatch
    bool dispatched = false;
    uint64_t dispatch_cycle = 0;
    uint8_t rob_id = 0;
    int ptag = -1;
    int ldq = -1;
    int stq = -1;
    uint64_t src1 = 0;
    uint64_t src2 = 0;
    bool pred_used = false;
    uint64_t pred_value = 0;

    // execution
    bool addr_sent = false;
    uint64_t addr_cycle = 0;
    bool data_sent = false;
    bool issued = false;
    uint64_t issue_cycle = 0;
    int issue_pipe = -1;
    bool wb_seen = false;
    uint64_t wb_value = 0;
    uint64_t ready_cycle = UINT64_MAX;
    bool completed = false;
    bool exc = false;
    unsigned cause = 0;
    uint64_t tval = 0;
    bool head_started = false;
    uint64_t head_started_cycle = 0;
    bool flush_younger = false;

    // value errors from a wrong prediction upstream
    bool tainted = false;
    int64_t value_error = 0;

    uint64_t expected = 0;
    bool expected_known = false;
    bool early = false;
    bool watched = false;
    uint64_t wb_cycle = 0;
  };

  struct PendingFlush {
    uint64_t seq;
    bool inclusive;
    uint64_t due;
    FlushCause cause;
  };

  struct Squashed {
    uint8_t rob_id;
    int ptag;
    uint64_t cycle;
  };

  struct WakeupCheck {
    unsigned pipe;
    uint8_t ptag;
    uint64_t due;
    uint64_t seq;
  };

  [[noreturn]] void fail(const std::string &what) const;
  bool chance(double rate);

  bool fetch_next(Uop &uop);
  Position position_after(const Uop &uop) const;
  bool is_load_like(const Uop &uop) const;
  bool is_store_like(const Uop &uop) const;
  bool is_atomic(const Uop &uop) const;
  bool is_head_access(const Uop &uop) const;
  bool is_memory(const Uop &uop) const { return is_load_like(uop) || is_store_like(uop); }
  bool has_dest(const Uop &uop) const;

  Uop *find_seq(uint64_t seq);
  const Uop *find_seq(uint64_t seq) const;
  Uop *find_rob(uint8_t rob_id);
  Uop *find_ptag(uint8_t ptag);
  size_t rob_index(uint64_t seq) const;
  bool squashed_recently(uint8_t rob_id) const;
  bool squashed_ptag_recently(int ptag) const;
  bool committed_recently(uint8_t rob_id) const;
  bool source_ready(uint64_t producer_seq) const;
  void source_value(uint64_t producer_seq, bool &tainted, int64_t &error) const;
  bool sources_ready(const Uop &uop) const;
  int allocate_ptag();
  void release_ptag(int ptag);

  void advance_alu();
  void choose_flush(LsuInputs &in);
  void apply_flush(uint64_t seq, bool inclusive, FlushCause cause);
  bool handle_head_exception();
  bool retry_head();
  bool interrupt_head();
  void choose_sfence(const LsuOutputs &now, LsuInputs &in);
  void inject_misaligned(const Uop &uop);
  void choose_commit(const LsuOutputs &now, LsuInputs &in);
  void check_commit(Uop &uop);
  void choose_issue(LsuInputs &in);
  void choose_dispatch(const LsuOutputs &now, LsuInputs &in);
  void choose_decode(LsuInputs &in);
  void sample_writeback(const LsuOutputs &out);
  void sample_completion(const LsuOutputs &out);
  void count_flush_request(const Uop &load);

  const Program &program_;
  CoreConfig config_;
  std::mt19937_64 random_;
  CoreStats stats_;

  uint64_t cycle_ = 0;
  uint64_t last_commit_cycle_ = 0;
  uint64_t next_seq_ = 1;
  uint8_t next_rob_id_ = 0;
  uint8_t next_dec_tag_ = 0;
  bool done_ = false;

  Position fetch_;
  std::optional<Uop> fetched_;
  std::map<size_t, std::vector<TraceRecord>> substitutions_;
  std::map<Position, unsigned> fault_counts_;

  // Head accesses: interrupt sweep, spin and LR/SC retries, skipped faults
  uint64_t head_seq_ = 0;
  uint64_t head_arrivals_ = 0;
  bool interrupt_armed_ = false;
  bool interrupt_waiting_ = false;
  uint64_t interrupt_seq_ = 0;
  uint64_t interrupt_due_ = 0;
  uint64_t interrupt_cycle_ = UINT64_MAX;
  uint8_t interrupt_rob_ = 0;
  bool skip_head_ = false;
  bool retry_from_lr_ = false;
  bool have_lr_ = false;
  Position last_lr_position_;
  uint64_t last_lr_cycle_ = 0;
  unsigned sc_failures_ = 0;
  bool trapped_since_lr_ = false;

  // SFENCE.VMA owed by the page-fault handler; dispatch waits for it
  bool sfence_pending_ = false;
  uint64_t sfence_vaddr_ = 0;
  uint64_t sfence_trap_cycle_ = 0;
  uint64_t sfence_cycle_ = UINT64_MAX;
  std::deque<Uop> front_;
  std::deque<Uop> rob_;
  uint64_t rename_[32] = {};

  std::vector<int> free_ptags_;
  std::deque<std::pair<int, uint64_t>> quarantine_;
  std::vector<Squashed> squashed_;
  std::deque<std::pair<uint8_t, uint64_t>> committed_;
  std::vector<PendingFlush> pending_flushes_;
  std::vector<WakeupCheck> wakeup_checks_;
  std::vector<WakeupCheck> issue_checks_;
  // Predictions by decode tag: the cycle and lane of o_pred_valid, and the value once it was
  // sampled late in that cycle
  struct Prediction {
    uint64_t cycle = 0;
    unsigned lane = 0;
    bool value_known = false;
    uint64_t value = 0;
  };
  std::map<uint8_t, Prediction> predictions_;
  std::map<uint8_t, std::pair<uint64_t, unsigned>> lookups_;

  // decisions of this cycle, checked in sample_outputs
  struct Decisions {
    unsigned dispatched_loads = 0;
    bool dispatched_store = false;
    uint64_t ld_issue[LD_PIPES] = {0, 0};
    bool ld_taint[LD_PIPES] = {false, false};
    uint64_t st_issue = 0;
    bool st_issue_taint = false;
    uint64_t st_data = 0;
    bool st_data_taint = false;
    unsigned commits = 0;
    bool commit_store = false;
    bool flushed = false;
    // load lanes dispatched with a prediction that arrived in this cycle: its lane and the load
    bool late_value[DEC_LOADS] = {false, false};
    unsigned late_lane[DEC_LOADS] = {0, 0};
    uint64_t late_seq[DEC_LOADS] = {0, 0};
    // lanes whose o_pred_value was taken in late_inputs, kept or dispatched, and the value taken
    bool taken[DEC_LOADS] = {false, false};
    uint64_t taken_value[DEC_LOADS] = {0, 0};
  } decided_;
};

}  // namespace gl

#endif
