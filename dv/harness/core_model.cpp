// Trace-driven core model
#include "core_model.h"

#include <algorithm>
#include <cstring>
#include <sstream>

namespace gl {

namespace {

constexpr unsigned DEC_TAGS = 32;
constexpr unsigned ROB_IDS = 256;
constexpr unsigned IMM_MASK = 0xfff;
constexpr unsigned FAULT_RETRIES = 4;
constexpr unsigned PREDICTION_LATENCY = 3;
// What the core drives on i_disp_ld_pred_value before the late value has arrived
constexpr uint64_t LATE_PLACEHOLDER = 0xdead'0000'0000'beefull;
constexpr uint64_t MERGE_PC_OFFSET = 0x100;
constexpr uint64_t COMMIT_WINDOW = 4;

// RISC-V exception causes
constexpr unsigned CAUSE_LOAD_MISALIGNED = 4;
constexpr unsigned CAUSE_LOAD_ACCESS = 5;
constexpr unsigned CAUSE_STORE_MISALIGNED = 6;
constexpr unsigned CAUSE_STORE_ACCESS = 7;
constexpr unsigned CAUSE_LOAD_PAGE = 13;
constexpr unsigned CAUSE_STORE_PAGE = 15;

// i_disp_*_atomic codes
constexpr uint8_t ATOMIC_NONE = 0;
constexpr uint8_t ATOMIC_LR = 1;
constexpr uint8_t ATOMIC_SC = 2;
constexpr uint8_t ATOMIC_AMO = 3;

uint8_t size_code(unsigned bytes) {
  switch (bytes) {
    case 1: return 0;
    case 2: return 1;
    case 4: return 2;
    default: return 3;
  }
}

std::string hex(uint64_t value) {
  std::ostringstream text;
  text << "0x" << std::hex << value;
  return text.str();
}

bool crosses_doubleword(uint64_t addr, unsigned size) { return (addr % 8) + size > 8; }

}  // namespace

CoreModel::CoreModel(const Program &program, const CoreConfig &config)
    : program_(program), config_(config), random_(config.seed) {
  if (config_.rob_entries == 0 || config_.rob_entries > ROB_IDS / 2)
    throw CoreModelError("rob_entries must be 1 to 128, so that ROB ids order modulo 256");
  if (config_.ptag_count == 0 || config_.ptag_count > 256)
    throw CoreModelError("ptag_count must be 1 to 256");
  if (config_.front_entries == 0 || config_.front_entries > DEC_TAGS / 2)
    throw CoreModelError("front_entries must be 1 to 16, so that decode tags stay unique");
  if (program_.trace.empty()) throw CoreModelError("empty trace");
  reset();
}

void CoreModel::reset() {
  front_.clear();
  rob_.clear();
  fetched_.reset();
  fetch_ = Position{};
  std::fill(std::begin(rename_), std::end(rename_), 0);
  free_ptags_.clear();
  for (unsigned i = config_.ptag_count; i > 0; i--) free_ptags_.push_back(static_cast<int>(i - 1));
  quarantine_.clear();
  squashed_.clear();
  committed_.clear();
  pending_flushes_.clear();
  wakeup_checks_.clear();
  issue_checks_.clear();
  predictions_.clear();
  lookups_.clear();
  fault_counts_.clear();
  sfence_pending_ = false;
  sfence_cycle_ = UINT64_MAX;
  head_seq_ = 0;
  interrupt_armed_ = false;
  interrupt_waiting_ = false;
  have_lr_ = false;
  trapped_since_lr_ = false;
  sc_failures_ = 0;
  next_rob_id_ = 0;
  done_ = false;
  last_commit_cycle_ = cycle_;
}

[[noreturn]] void CoreModel::fail(const std::string &what) const {
  std::ostringstream message;
  message << "cycle " << cycle_ << ": " << what;
  if (!rob_.empty()) {
    const Uop &head = rob_.front();
    message << " (ROB head id " << unsigned(head.rob_id) << " pc " << hex(head.rec.pc) << " "
            << class_name(head.rec.cls) << ", " << rob_.size() << " in ROB)";
  }
  throw CoreModelError(message.str());
}

bool CoreModel::chance(double rate) {
  if (rate <= 0.0) return false;
  return std::uniform_real_distribution<double>(0.0, 1.0)(random_) < rate;
}

// Classes

bool CoreModel::is_atomic(const Uop &uop) const {
  return uop.rec.cls == InstClass::amo || uop.rec.cls == InstClass::lr ||
         uop.rec.cls == InstClass::sc;
}

// Atomics and I/O loads execute at the ROB head and complete on the head port
bool CoreModel::is_head_access(const Uop &uop) const {
  if (is_atomic(uop)) return true;
  return uop.rec.cls == InstClass::load && is_io && is_io(uop.rec.addr);
}

bool CoreModel::is_load_like(const Uop &uop) const {
  return uop.rec.cls == InstClass::load || is_atomic(uop);
}

bool CoreModel::is_store_like(const Uop &uop) const {
  return uop.rec.cls == InstClass::store || is_atomic(uop);
}

bool CoreModel::has_dest(const Uop &uop) const {
  if (uop.kind == Kind::byte_load) return true;
  return uop.rec.writes_rd;
}

// Fetch in program order, with emulation sequences in place of their instruction

bool CoreModel::fetch_next(Uop &uop) {
  if (fetch_.trace >= program_.trace.size()) return false;
  uop = Uop{};
  uop.position = fetch_;
  auto substitution = substitutions_.find(fetch_.trace);
  if (substitution != substitutions_.end()) {
    const std::vector<TraceRecord> &micro = substitution->second;
    uop.rec = micro[fetch_.micro];
    uop.kind = uop.rec.cls == InstClass::load    ? Kind::byte_load
               : uop.rec.cls == InstClass::store ? Kind::byte_store
                                                 : Kind::merge;
    if (++fetch_.micro == micro.size()) {
      fetch_.trace++;
      fetch_.micro = 0;
    }
  } else {
    uop.rec = program_.trace[fetch_.trace];
    uop.kind = Kind::trace;
    fetch_.trace++;
  }
  uop.seq = next_seq_++;
  uop.expected = uop.rec.rd_value;
  uop.expected_known = uop.rec.rd_value_known;
  uop.early = chance(config_.early_load_rate);
  uop.watched = uop.kind == Kind::trace && uop.rec.cls == InstClass::load && watched_load && watched_load(uop.rec);
  return true;
}

CoreModel::Position CoreModel::position_after(const Uop &uop) const {
  Position next = uop.position;
  auto substitution = substitutions_.find(next.trace);
  if (uop.kind != Kind::trace && substitution != substitutions_.end() &&
      next.micro + 1 < substitution->second.size()) {
    next.micro++;
  } else {
    next.trace++;
    next.micro = 0;
  }
  return next;
}

// Lookups

CoreModel::Uop *CoreModel::find_seq(uint64_t seq) {
  for (Uop &uop : rob_)
    if (uop.seq == seq) return &uop;
  return nullptr;
}

const CoreModel::Uop *CoreModel::find_seq(uint64_t seq) const {
  for (const Uop &uop : rob_)
    if (uop.seq == seq) return &uop;
  return nullptr;
}

CoreModel::Uop *CoreModel::find_rob(uint8_t rob_id) {
  for (Uop &uop : rob_)
    if (uop.rob_id == rob_id) return &uop;
  return nullptr;
}

CoreModel::Uop *CoreModel::find_ptag(uint8_t ptag) {
  for (Uop &uop : rob_)
    if (uop.ptag == ptag && is_load_like(uop)) return &uop;
  return nullptr;
}

size_t CoreModel::rob_index(uint64_t seq) const {
  for (size_t i = 0; i < rob_.size(); i++)
    if (rob_[i].seq == seq) return i;
  return rob_.size();
}

bool CoreModel::squashed_recently(uint8_t rob_id) const {
  for (const Squashed &entry : squashed_)
    if (entry.rob_id == rob_id && cycle_ <= entry.cycle + config_.flush_grace) return true;
  return false;
}

bool CoreModel::committed_recently(uint8_t rob_id) const {
  for (const auto &entry : committed_)
    if (entry.first == rob_id && cycle_ <= entry.second + COMMIT_WINDOW) return true;
  return false;
}

bool CoreModel::squashed_ptag_recently(int ptag) const {
  for (const Squashed &entry : squashed_)
    if (entry.ptag == ptag && cycle_ <= entry.cycle + config_.flush_grace) return true;
  return false;
}

// Register readiness and values

bool CoreModel::source_ready(uint64_t producer_seq) const {
  if (producer_seq == 0) return true;
  const Uop *producer = find_seq(producer_seq);
  if (producer == nullptr) return true;
  if (is_load_like(*producer) && producer->pred_used) return cycle_ > producer->dispatch_cycle;
  return cycle_ >= producer->ready_cycle;
}

// Whether the producer's register now holds a wrong value, and by how much
void CoreModel::source_value(uint64_t producer_seq, bool &tainted, int64_t &error) const {
  tainted = false;
  error = 0;
  const Uop *producer = find_seq(producer_seq);
  if (producer_seq == 0 || producer == nullptr) return;
  if (producer->watched) {
    tainted = producer->tainted;
    return;
  }
  if (is_load_like(*producer)) {
    if (producer->wb_seen && producer->expected_known)
      error = static_cast<int64_t>(producer->wb_value - producer->expected);
    else if (producer->pred_used && producer->expected_known)
      error = static_cast<int64_t>(producer->pred_value - producer->expected);
  } else {
    error = producer->value_error;
  }
  tainted = producer->tainted || error != 0;
}

bool CoreModel::sources_ready(const Uop &uop) const {
  if (uop.kind == Kind::merge) {
    for (uint64_t seq : uop.merge_sources)
      if (!source_ready(seq)) return false;
    return true;
  }
  return source_ready(uop.src1) && source_ready(uop.src2);
}

int CoreModel::allocate_ptag() {
  if (free_ptags_.empty()) return -1;
  int ptag = free_ptags_.back();
  free_ptags_.pop_back();
  return ptag;
}

void CoreModel::release_ptag(int ptag) {
  if (ptag >= 0) quarantine_.emplace_back(ptag, cycle_);
}

// Non-memory instructions start once their sources are ready

void CoreModel::advance_alu() {
  for (Uop &uop : rob_) {
    if (is_memory(uop) || uop.ready_cycle != UINT64_MAX || uop.dispatch_cycle >= cycle_) continue;
    if (!sources_ready(uop)) continue;

    bool tainted = false;
    int64_t error = 0;
    if (uop.kind == Kind::merge) {
      // bytes the loads returned against the expected bytes; a byte load that
      // has committed already passed its value check
      uint64_t actual = 0;
      uint64_t wanted = 0;
      for (size_t i = 0; i < uop.merge_sources.size(); i++) {
        const Uop *byte = find_seq(uop.merge_sources[i]);
        if (byte == nullptr) continue;
        tainted |= byte->tainted;
        uint64_t value = byte->wb_seen ? byte->wb_value : byte->expected;
        actual |= (value & 0xff) << (8 * i);
        wanted |= (byte->expected & 0xff) << (8 * i);
      }
      error = static_cast<int64_t>(actual - wanted);
    } else {
      bool tainted1, tainted2;
      int64_t error1, error2;
      source_value(uop.src1, tainted1, error1);
      source_value(uop.src2, tainted2, error2);
      tainted = tainted1 || tainted2;
      error = error1 + error2;
    }
    uop.tainted = tainted || error != 0;
    uop.value_error = error;
    uop.ready_cycle = cycle_ + config_.alu_latency;
  }
}

// Flushes: exceptions at the head, requests from the LSU, random branch flushes

void CoreModel::choose_flush(LsuInputs &in) {
  struct Choice {
    size_t index;
    bool inclusive;
    FlushCause cause;
  };
  std::vector<Choice> choices;

  if (handle_head_exception())
    choices.push_back({0, true, FlushCause::exception});
  else if (retry_head())
    choices.push_back({0, true, FlushCause::retry});
  else if (interrupt_head())
    choices.push_back({0, true, FlushCause::interrupt});

  for (const PendingFlush &pending : pending_flushes_) {
    if (pending.due > cycle_) continue;
    size_t index = rob_index(pending.seq);
    if (index == rob_.size()) continue;
    choices.push_back({index, pending.inclusive, pending.cause});
  }

  if (rob_.size() >= 2 && chance(config_.branch_flush_rate)) {
    size_t index = 1 + std::uniform_int_distribution<size_t>(0, rob_.size() - 2)(random_);
    choices.push_back({index, false, FlushCause::branch});
  }
  if (choices.empty()) return;

  // oldest flush point wins, an inclusive flush before an exclusive one at the same point
  auto best = std::min_element(choices.begin(), choices.end(), [](const Choice &a, const Choice &b) {
    return a.index != b.index ? a.index < b.index : a.inclusive > b.inclusive;
  });

  // an access started at the head cannot be flushed until it completes
  if (best->index == 0 && best->inclusive && rob_[0].head_started && !rob_[0].completed) return;

  in.flush_valid = true;
  in.flush_rob_id = rob_[best->index].rob_id;
  in.flush_inclusive = best->inclusive;
  Position after = position_after(rob_[best->index]);
  apply_flush(rob_[best->index].seq, best->inclusive, best->cause);

  // The trap handler skips a faulting instruction, and a failed SC sends its loop back to the LR
  if (best->cause == FlushCause::exception && skip_head_) fetch_ = after;
  if (best->cause == FlushCause::retry && retry_from_lr_) fetch_ = last_lr_position_;
  skip_head_ = false;
  retry_from_lr_ = false;
}

void CoreModel::apply_flush(uint64_t seq, bool inclusive, FlushCause cause) {
  size_t index = rob_index(seq);
  const Uop point = rob_[index];
  size_t first = inclusive ? index : index + 1;

  for (size_t i = first; i < rob_.size(); i++) {
    squashed_.push_back({rob_[i].rob_id, rob_[i].ptag, cycle_});
    release_ptag(rob_[i].ptag);
  }
  rob_.erase(rob_.begin() + first, rob_.end());
  front_.clear();
  fetched_.reset();
  lookups_.clear();
  fetch_ = inclusive ? point.position : position_after(point);
  next_rob_id_ = static_cast<uint8_t>(inclusive ? point.rob_id : point.rob_id + 1);

  std::fill(std::begin(rename_), std::end(rename_), 0);
  for (const Uop &uop : rob_)
    if (uop.kind != Kind::byte_load && uop.rec.writes_rd) rename_[uop.rec.rd] = uop.seq;

  auto gone = [&](uint64_t target) { return find_seq(target) == nullptr; };
  pending_flushes_.erase(
      std::remove_if(pending_flushes_.begin(), pending_flushes_.end(),
                     [&](const PendingFlush &pending) {
                       return gone(pending.seq) ||
                              (pending.seq == seq && (inclusive || !pending.inclusive));
                     }),
      pending_flushes_.end());
  wakeup_checks_.erase(std::remove_if(wakeup_checks_.begin(), wakeup_checks_.end(),
                                      [&](const WakeupCheck &check) { return gone(check.seq); }),
                       wakeup_checks_.end());
  issue_checks_.erase(std::remove_if(issue_checks_.begin(), issue_checks_.end(),
                                     [&](const WakeupCheck &check) { return gone(check.seq); }),
                      issue_checks_.end());

  decided_.flushed = true;
  if (have_lr_ && (cause == FlushCause::exception || cause == FlushCause::interrupt)) trapped_since_lr_ = true;
  switch (cause) {
    case FlushCause::branch: stats_.flushes_branch++; break;
    case FlushCause::lsu_request: stats_.flushes_lsu_request++; break;
    case FlushCause::wrong_prediction: stats_.flushes_wrong_prediction++; break;
    case FlushCause::exception: stats_.flushes_exception++; break;
    case FlushCause::interrupt: stats_.flushes_interrupt++; break;
    case FlushCause::retry: break;
  }
}

// Trap handling for the head; returns true when the head must be flushed
bool CoreModel::handle_head_exception() {
  if (rob_.empty() || !rob_[0].completed || !rob_[0].exc) return false;
  Uop &uop = rob_[0];
  if (uop.tainted) fail("exception reached the head from an instruction that used a wrong value");

  const TraceRecord &rec = uop.rec;
  bool store_codes = rec.cls == InstClass::store || rec.cls == InstClass::sc ||
                     rec.cls == InstClass::amo;
  unsigned misaligned = store_codes ? CAUSE_STORE_MISALIGNED : CAUSE_LOAD_MISALIGNED;
  unsigned access = store_codes ? CAUSE_STORE_ACCESS : CAUSE_LOAD_ACCESS;
  unsigned page = store_codes ? CAUSE_STORE_PAGE : CAUSE_LOAD_PAGE;

  if (uop.tval != rec.addr)
    fail("exception " + std::to_string(uop.cause) + " tval " + hex(uop.tval) +
         ", effective address " + hex(rec.addr));
  if (++fault_counts_[uop.position] > FAULT_RETRIES)
    fail("instruction at " + hex(rec.pc) + " faults again after " +
         std::to_string(FAULT_RETRIES) + " handled exceptions");

  if ((uop.cause == access || (uop.cause == misaligned && is_atomic(uop))) && uop.kind == Kind::trace &&
      expected_fault && expected_fault(uop.position.trace, rec, uop.cause, uop.tval)) {
    stats_.skipped_faults++;
    skip_head_ = true;
    return true;
  }
  if (uop.cause == misaligned) {
    if (!crosses_doubleword(rec.addr, rec.size))
      fail("address-misaligned on an access that fits in a doubleword, addr " + hex(rec.addr));
    if (uop.kind != Kind::trace || is_atomic(uop))
      fail("address-misaligned on an access the handler cannot emulate");
    inject_misaligned(uop);
    return true;
  }
  if (uop.cause == page) {
    stats_.page_faults++;
    if (store_codes) stats_.store_page_faults++;
    if (!on_page_fault || !on_page_fault(uop.tval, store_codes))
      fail("unexpected page fault at " + hex(uop.tval));
    sfence_pending_ = true;
    sfence_vaddr_ = uop.tval;
    sfence_trap_cycle_ = cycle_;
    return true;
  }
  if (uop.cause == access) {
    stats_.access_faults++;
    if (!on_access_fault || !on_access_fault(rec, uop.cause, uop.tval))
      fail("unexpected access fault at " + hex(uop.tval));
    return true;
  }
  fail("exception cause " + std::to_string(uop.cause) + " does not fit a " + class_name(rec.cls));
}

// A completed atomic at the head whose value differs from the trace may be a legal outcome that the
// program's loop would repeat: a spin that read a value another hart has since replaced, or an SC
// that lost its reservation
bool CoreModel::retry_head() {
  retry_from_lr_ = false;
  if (rob_.empty()) return false;
  Uop &uop = rob_[0];
  if (!is_atomic(uop) || uop.kind != Kind::trace || !uop.completed || uop.exc || !uop.wb_seen ||
      !uop.expected_known || uop.wb_value == uop.expected)
    return false;
  const TraceRecord &rec = uop.rec;

  if (rec.cls == InstClass::sc) {
    if (uop.wb_value != 1 || uop.expected != 0 || !have_lr_ || !reservation_lost) return false;
    if (!reservation_lost(rec, last_lr_cycle_)) return false;
    // The ISA promises a constrained loop success only when no trap comes between its LR and SC, so
    // only such attempts count toward the limit. A trapped attempt does not clear the count either
    if (trapped_since_lr_)
      stats_.sc_retries_trapped++;
    else if (++sc_failures_ > config_.sc_retry_limit)
      fail("SC at pc " + hex(rec.pc) + " failed " + std::to_string(sc_failures_) +
           " times in a row without a trap between its LR and SC");
    stats_.sc_retries++;
    retry_from_lr_ = true;
    return true;
  }
  if (!older_value || !older_value(uop.position.trace, rec, uop.wb_value, uop.head_started_cycle)) return false;
  stats_.older_value_retries++;
  return true;
}

// An interrupt is taken at the head. Before o_head_started it cancels the access, which runs again
// afterwards. Once the access has started it waits until the access commits
bool CoreModel::interrupt_head() {
  if (config_.interrupt_period == 0 || rob_.empty()) return false;
  Uop &head = rob_[0];
  if (interrupt_waiting_) {
    if (find_seq(interrupt_seq_) != nullptr) return false;
    interrupt_waiting_ = false;
    head_seq_ = head.seq;
    return !head.head_started;
  }

  if (head.seq != head_seq_) {
    head_seq_ = head.seq;
    interrupt_armed_ = is_head_access(head);
    if (interrupt_armed_) {
      interrupt_seq_ = head.seq;
      interrupt_due_ = cycle_ + head_arrivals_++ % config_.interrupt_period;
    }
  }
  if (!interrupt_armed_ || cycle_ < interrupt_due_) return false;
  interrupt_armed_ = false;
  if (head.head_started) {
    stats_.interrupts_after_start++;
    interrupt_waiting_ = true;
    return false;
  }
  stats_.interrupts_before_start++;
  interrupt_cycle_ = cycle_;
  interrupt_rob_ = head.rob_id;
  if (head.kind == Kind::trace && on_head_interrupt) on_head_interrupt(head.rec);
  return true;
}

std::string CoreModel::interrupt_coverage_gap() const {
  if (config_.interrupt_period == 0) return {};
  std::string gap;
  if (stats_.interrupts_before_start == 0) gap += " before";
  if (stats_.interrupts_at_start == 0) gap += " in the cycle of";
  if (stats_.interrupts_after_start == 0) gap += " after";
  return gap.empty() ? gap : "no interrupt" + gap + " o_head_started";
}

// The page-fault handler ends with SFENCE.VMA for the faulting address, because the LSU may keep
// the fault of a walk until then. Like any SFENCE.VMA it waits for an empty store path
void CoreModel::choose_sfence(const LsuOutputs &now, LsuInputs &in) {
  if (!sfence_pending_ || decided_.flushed || cycle_ <= sfence_trap_cycle_ || !now.store_path_empty) return;
  in.sfence_valid = true;
  in.sfence_rs1_valid = true;
  in.sfence_vaddr = sfence_vaddr_;
  in.sfence_rs2_valid = false;
  in.sfence_asid = 0;
  sfence_pending_ = false;
  sfence_cycle_ = cycle_;
  stats_.sfences++;
  if (on_sfence) on_sfence(sfence_vaddr_);
}

// The handler replaces the access by byte accesses, and a load's bytes are
// merged into its destination
void CoreModel::inject_misaligned(const Uop &uop) {
  const TraceRecord &original = uop.rec;
  std::vector<TraceRecord> micro;
  for (unsigned i = 0; i < original.size; i++) {
    TraceRecord byte;
    byte.pc = config_.handler_pc + 4 * i;
    byte.cls = original.cls;
    byte.size = 1;
    byte.addr = original.addr + i;
    byte.rs1_value = byte.addr;
    if (original.cls == InstClass::load) {
      byte.rd_value = (original.rd_value >> (8 * i)) & 0xff;
      byte.rd_value_known = original.rd_value_known;
    } else {
      byte.store_data = (original.store_data >> (8 * i)) & 0xff;
      byte.rs2_value = byte.store_data;
    }
    micro.push_back(byte);
  }
  if (original.cls == InstClass::load && original.writes_rd) {
    TraceRecord merge;
    merge.pc = config_.handler_pc + MERGE_PC_OFFSET;
    merge.cls = InstClass::other;
    merge.rd = original.rd;
    merge.writes_rd = true;
    merge.rd_value = original.rd_value;
    merge.rd_value_known = original.rd_value_known;
    micro.push_back(merge);
  }
  substitutions_[uop.position.trace] = micro;
  stats_.misaligned_emulated++;
}

// Commit in order

void CoreModel::choose_commit(const LsuOutputs &now, LsuInputs &in) {
  if (chance(config_.commit_stall_rate)) return;
  unsigned count = 0;
  unsigned loads = 0;
  bool store = false;

  for (size_t i = 0; i < rob_.size() && count < config_.commit_width; i++) {
    const Uop &uop = rob_[i];
    bool flush_point = std::any_of(pending_flushes_.begin(), pending_flushes_.end(),
                                   [&](const PendingFlush &p) { return p.seq == uop.seq; });
    bool requested = now.flush_req_valid && now.flush_req_rob_id == uop.rob_id;
    if (flush_point || requested || uop.exc) break;

    InstClass cls = uop.rec.cls;
    if (cls == InstClass::fence || cls == InstClass::fence_i) {
      if (i != 0 || !now.store_path_empty) break;
    } else if (is_memory(uop)) {
      if (!uop.completed) break;
      if (is_load_like(uop) && (loads == LD_PIPES || (has_dest(uop) && !uop.wb_seen))) break;
      if (is_store_like(uop) && (store || !now.commit_st_ready)) break;
    } else if (cls != InstClass::ecall) {
      if (cycle_ < uop.ready_cycle) break;
    }

    if (is_load_like(uop)) loads++;
    if (is_store_like(uop)) store = true;
    count++;
    if (cls == InstClass::ecall) break;
  }

  for (unsigned lane = 0; lane < LD_PIPES; lane++) in.commit_ld_valid[lane] = lane < loads;
  in.commit_st_valid = store;
  decided_.commits = count;
  decided_.commit_store = store;
}

void CoreModel::check_commit(Uop &uop) {
  const TraceRecord &rec = uop.rec;
  if (uop.tainted)
    fail("instruction at " + hex(rec.pc) + " commits after consuming a wrong predicted value");

  // a watched load is left to the RVWMO checker behind on_commit
  if (is_load_like(uop) && has_dest(uop) && uop.expected_known && !uop.watched) {
    bool good;
    if (uop.kind == Kind::trace && accept_load && rec.cls == InstClass::load)
      good = accept_load(uop.position.trace, rec, uop.wb_value);
    else
      good = uop.wb_value == uop.expected;
    if (!good) {
      std::string what = rec.cls == InstClass::sc ? "SC result " : "load value ";
      fail(what + hex(uop.wb_value) + " at pc " + hex(rec.pc) + " addr " + hex(rec.addr) +
           ", trace has " + hex(uop.expected));
    }
  }

  // a used prediction that differs from the committed value needs flush-younger
  if (uop.pred_used && has_dest(uop) && uop.pred_value != uop.wb_value && !uop.flush_younger)
    fail("wrong prediction " + hex(uop.pred_value) + " at pc " + hex(rec.pc) +
         " completed without flush-younger, value " + hex(uop.wb_value));

  if (on_commit) {
    CommitEvent event;
    event.handler = uop.kind != Kind::trace;
    event.record = &rec;
    event.value = uop.wb_value;
    event.issue_cycle = uop.issue_cycle;
    event.wb_cycle = uop.wb_cycle;
    event.commit_cycle = cycle_;
    std::string refused = on_commit(event);
    if (!refused.empty()) fail(refused);
  }

  stats_.committed++;
  if (is_load_like(uop)) stats_.committed_loads++;
  if (is_store_like(uop)) stats_.committed_stores++;
  if (is_atomic(uop)) stats_.committed_atomics++;
  if (uop.kind == Kind::trace) {
    stats_.committed_trace++;
    if (rec.cls == InstClass::load) {
      stats_.trace_loads++;
      if (uop.pred_used) stats_.predictions_used_committed++;
    }
  }
}

// Issue: two load pipes, store address and store data

void CoreModel::choose_issue(LsuInputs &in) {
  std::vector<Uop *> candidates;
  bool older_store_waiting = false;
  for (Uop &uop : rob_) {
    if (!uop.dispatched || uop.dispatch_cycle >= cycle_) break;
    bool plain_load = is_load_like(uop) && !is_atomic(uop);
    if (plain_load && !uop.issued && source_ready(uop.src1) && (uop.early || !older_store_waiting))
      candidates.push_back(&uop);
    if (is_store_like(uop) && !(uop.addr_sent && uop.addr_cycle < cycle_)) older_store_waiting = true;
  }
  if (candidates.size() > 1 && chance(config_.issue_shuffle_rate))
    std::shuffle(candidates.begin(), candidates.end(), random_);

  size_t next = 0;
  for (unsigned pipe = 0; pipe < LD_PIPES && next < candidates.size(); pipe++) {
    if (chance(config_.load_issue_hold_rate)) continue;
    Uop &uop = *candidates[next++];
    bool tainted;
    int64_t error;
    source_value(uop.src1, tainted, error);
    in.ld_issue_valid[pipe] = true;
    in.ld_issue_ldq_idx[pipe] = static_cast<uint8_t>(uop.ldq);
    in.ld_issue_base[pipe] = uop.rec.rs1_value + error;
    in.ld_issue_imm[pipe] = static_cast<uint16_t>(uop.rec.imm & IMM_MASK);
    in.ld_issue_size[pipe] = size_code(uop.rec.size);
    decided_.ld_issue[pipe] = uop.seq;
    decided_.ld_taint[pipe] = tainted;
  }

  // store address, oldest first
  if (!chance(config_.store_address_hold_rate)) {
    for (Uop &uop : rob_) {
      if (!uop.dispatched || uop.dispatch_cycle >= cycle_) break;
      if (!is_store_like(uop) || uop.addr_sent || !source_ready(uop.src1)) continue;
      bool tainted;
      int64_t error;
      source_value(uop.src1, tainted, error);
      in.st_issue_valid = true;
      in.st_issue_stq_idx = static_cast<uint8_t>(uop.stq);
      in.st_issue_base = uop.rec.rs1_value + error;
      in.st_issue_imm = static_cast<uint16_t>(uop.rec.imm & IMM_MASK);
      in.st_issue_size = size_code(uop.rec.size);
      decided_.st_issue = uop.seq;
      decided_.st_issue_taint = tainted;
      break;
    }
  }

  // store data, oldest first; LR has none
  if (!chance(config_.store_data_hold_rate)) {
    for (Uop &uop : rob_) {
      if (!uop.dispatched || uop.dispatch_cycle >= cycle_) break;
      if (!is_store_like(uop) || uop.rec.cls == InstClass::lr || uop.data_sent ||
          !source_ready(uop.src2))
        continue;
      bool tainted;
      int64_t error;
      source_value(uop.src2, tainted, error);
      in.st_data_valid = true;
      in.st_data_stq_idx = static_cast<uint8_t>(uop.stq);
      in.st_data = uop.rec.rs2_value + error;
      decided_.st_data = uop.seq;
      decided_.st_data_taint = tainted;
      break;
    }
  }
}

// Dispatch in program order

void CoreModel::choose_dispatch(const LsuOutputs &now, LsuInputs &in) {
  if (decided_.flushed || sfence_pending_ || sfence_cycle_ == cycle_ ||
      chance(config_.dispatch_stall_rate))
    return;
  for (const Uop &uop : rob_)
    if (uop.rec.cls == InstClass::fence || uop.rec.cls == InstClass::fence_i) return;

  unsigned count = 0;
  unsigned loads = 0;
  int loads_before_store = -1;
  while (!front_.empty() && count < config_.dispatch_width) {
    Uop &uop = front_.front();
    if (uop.decode_cycle + uop.dispatch_delay > cycle_) break;
    if (rob_.size() >= config_.rob_entries) break;
    bool load = is_load_like(uop);
    bool store = is_store_like(uop);
    if (load && (!now.disp_ld_ready || loads == DEC_LOADS)) break;
    if (store && (!now.disp_st_ready || loads_before_store >= 0)) break;
    bool needs_ptag = load && has_dest(uop);
    if (needs_ptag && free_ptags_.empty()) break;

    uop.rob_id = next_rob_id_++;
    uop.dispatched = true;
    uop.dispatch_cycle = cycle_;
    if (needs_ptag) uop.ptag = allocate_ptag();

    // rename
    if (uop.kind == Kind::merge) {
      for (const Uop &older : rob_)
        if (older.kind == Kind::byte_load && older.position.trace == uop.position.trace)
          uop.merge_sources.push_back(older.seq);
    } else {
      if (uop.rec.reads_rs1 && uop.rec.rs1 != 0) uop.src1 = rename_[uop.rec.rs1];
      if (uop.rec.reads_rs2 && uop.rec.rs2 != 0) uop.src2 = rename_[uop.rec.rs2];
    }
    if (uop.kind != Kind::byte_load && uop.rec.writes_rd) rename_[uop.rec.rd] = uop.seq;

    uint8_t atomic = uop.rec.cls == InstClass::lr    ? ATOMIC_LR
                     : uop.rec.cls == InstClass::sc  ? ATOMIC_SC
                     : uop.rec.cls == InstClass::amo ? ATOMIC_AMO
                                                     : ATOMIC_NONE;
    uint8_t amo_code = 0;
    if (uop.rec.cls == InstClass::amo) {
      amo_code = config_.amo_codes[static_cast<unsigned>(uop.rec.amo)];
      if (amo_code == AMO_CODE_UNSET)
        fail(std::string("no amo_op_e code configured for amo") + amo_name(uop.rec.amo));
    }

    if (load) {
      unsigned lane = loads++;
      uop.ldq = now.disp_ldq_idx[lane];
      for (const Uop &older : rob_)
        if (older.ldq == uop.ldq && is_load_like(older))
          fail("LDQ slot " + std::to_string(uop.ldq) + " offered while still held");

      // A prediction that has arrived is used. One that arrived in this cycle has no value yet,
      // so the lane gets a placeholder that late_inputs replaces
      auto prediction = uop.ld_tag >= 0 ? predictions_.find(static_cast<uint8_t>(uop.ld_tag))
                                        : predictions_.end();
      if (prediction != predictions_.end() && uop.kind == Kind::trace &&
          uop.rec.cls == InstClass::load && needs_ptag && chance(config_.use_prediction_rate)) {
        uop.pred_used = true;
        stats_.predictions_used++;
        if (prediction->second.value_known) {
          uop.pred_value = prediction->second.value;
          if (uop.expected_known && uop.pred_value != uop.expected) stats_.predictions_wrong++;
        } else {
          uop.pred_value = LATE_PLACEHOLDER;
          decided_.late_value[lane] = true;
          decided_.late_lane[lane] = prediction->second.lane;
          decided_.late_seq[lane] = uop.seq;
        }
      }

      in.disp_ld_valid[lane] = true;
      in.disp_ld_rob_id[lane] = uop.rob_id;
      in.disp_ld_has_dest[lane] = needs_ptag;
      in.disp_ld_ptag[lane] = needs_ptag ? static_cast<uint8_t>(uop.ptag) : 0;
      in.disp_ld_size[lane] = size_code(uop.rec.size);
      in.disp_ld_signed[lane] = uop.rec.sign;
      in.disp_ld_atomic[lane] = atomic;
      in.disp_ld_amo_op[lane] = amo_code;
      in.disp_ld_aq[lane] = uop.rec.aq;
      in.disp_ld_rl[lane] = uop.rec.rl;
      in.disp_ld_pc[lane] = uop.rec.pc;
      in.disp_ld_dec_tag[lane] = static_cast<uint8_t>(uop.ld_tag);
      in.disp_ld_pred_used[lane] = uop.pred_used;
      in.disp_ld_pred_value[lane] = uop.pred_value;
    }
    if (store) {
      uop.stq = now.disp_stq_idx;
      for (const Uop &older : rob_)
        if (older.stq == uop.stq && is_store_like(older))
          fail("STQ slot " + std::to_string(uop.stq) + " offered while still held");
      loads_before_store = static_cast<int>(loads);
      in.disp_st_valid = true;
      in.disp_st_rob_id = uop.rob_id;
      in.disp_st_size = size_code(uop.rec.size);
      in.disp_st_atomic = atomic;
      in.disp_st_amo_op = amo_code;
      in.disp_st_aq = uop.rec.aq;
      in.disp_st_rl = uop.rec.rl;
      in.disp_st_pc = uop.rec.pc;
      in.disp_st_dec_tag = static_cast<uint8_t>(uop.st_tag);
      if (load && uop.st_tag == uop.ld_tag) stats_.atomics_one_tag_dispatched++;
    }

    if (uop.ld_tag >= 0) predictions_.erase(static_cast<uint8_t>(uop.ld_tag));
    decided_.dispatched_loads = loads;
    decided_.dispatched_store |= store;
    InstClass cls = uop.rec.cls;
    rob_.push_back(uop);
    front_.pop_front();
    count++;
    if (cls == InstClass::fence || cls == InstClass::fence_i || cls == InstClass::ecall) break;
  }

  // the store is older than every load lane taken after it
  for (unsigned lane = 0; lane < DEC_LOADS; lane++)
    in.disp_st_older[lane] =
        in.disp_st_valid && in.disp_ld_valid[lane] && static_cast<int>(lane) >= loads_before_store;
}

// Decode with predictor and store-set lookups

void CoreModel::choose_decode(LsuInputs &in) {
  if (decided_.flushed || chance(config_.decode_stall_rate)) return;
  unsigned count = 0;
  unsigned loads = 0;
  bool store = false;
  while (count < config_.decode_width && front_.size() < config_.front_entries) {
    if (!fetched_) {
      Uop uop;
      if (!fetch_next(uop)) break;
      fetched_ = uop;
    }
    Uop &uop = *fetched_;
    bool load = is_load_like(uop);
    bool is_store = is_store_like(uop);
    if ((load && loads == DEC_LOADS) || (is_store && store)) break;

    uop.decode_cycle = cycle_;
    uop.dispatch_delay = config_.decode_to_dispatch;
    if (config_.decode_to_dispatch_max > config_.decode_to_dispatch)
      uop.dispatch_delay += static_cast<unsigned>(
          random_() % (config_.decode_to_dispatch_max - config_.decode_to_dispatch + 1));
    if (load) {
      unsigned lane = loads++;
      uop.ld_tag = next_dec_tag_;
      next_dec_tag_ = (next_dec_tag_ + 1) % DEC_TAGS;
      predictions_.erase(static_cast<uint8_t>(uop.ld_tag));
      lookups_[static_cast<uint8_t>(uop.ld_tag)] = {cycle_, lane};
      in.dec_ld_valid[lane] = true;
      in.dec_ld_pc[lane] = uop.rec.pc;
      in.dec_ld_size[lane] = size_code(uop.rec.size);
      in.dec_ld_signed[lane] = uop.rec.sign;
      in.dec_ld_tag[lane] = static_cast<uint8_t>(uop.ld_tag);
    }
    if (is_store) {
      store = true;
      if (is_atomic(uop) && chance(config_.atomic_one_tag_rate)) {
        // The load lane's lookup and prediction are kept under the shared tag
        uop.st_tag = uop.ld_tag;
        stats_.atomics_one_tag++;
      } else {
        if (is_atomic(uop)) stats_.atomics_two_tags++;
        uop.st_tag = next_dec_tag_;
        next_dec_tag_ = (next_dec_tag_ + 1) % DEC_TAGS;
        predictions_.erase(static_cast<uint8_t>(uop.st_tag));
        lookups_.erase(static_cast<uint8_t>(uop.st_tag));
      }
      in.dec_st_valid = true;
      in.dec_st_pc = uop.rec.pc;
      in.dec_st_tag = static_cast<uint8_t>(uop.st_tag);
    }
    front_.push_back(uop);
    fetched_.reset();
    count++;
  }
}

// Cycle: inputs

void CoreModel::eval_inputs(const LsuOutputs &now, LsuInputs &in) {
  std::memset(&in, 0, sizeof in);
  in.satp = config_.satp;
  in.priv = config_.priv;
  in.sum = config_.sum;
  in.mxr = config_.mxr;
  decided_ = Decisions{};
  if (done_) return;

  // Predictions returned this cycle can be used by dispatch in this cycle. The valid flag and the
  // tag come from a flop, the value only late in the cycle (late_inputs)
  for (unsigned lane = 0; lane < DEC_LOADS; lane++) {
    if (!now.pred_valid[lane]) continue;
    stats_.predictions_received++;
    auto lookup = lookups_.find(now.pred_tag[lane]);
    if (lookup == lookups_.end()) continue;
    if (lookup->second.first + PREDICTION_LATENCY != cycle_ || lookup->second.second != lane)
      fail("prediction for tag " + std::to_string(now.pred_tag[lane]) + " on lane " +
           std::to_string(lane) + " does not come three cycles after its lookup");
    Prediction prediction;
    prediction.cycle = cycle_;
    prediction.lane = lane;
    predictions_[now.pred_tag[lane]] = prediction;
  }

  while (!quarantine_.empty() && quarantine_.front().second + config_.ptag_quarantine <= cycle_) {
    free_ptags_.push_back(quarantine_.front().first);
    quarantine_.pop_front();
  }

  in.rob_head = rob_.empty() ? next_rob_id_ : rob_.front().rob_id;
  advance_alu();
  choose_flush(in);
  choose_sfence(now, in);
  choose_commit(now, in);
  choose_issue(in);
  choose_dispatch(now, in);
  choose_decode(in);
}

// Cycle: late outputs

bool CoreModel::late_inputs(const LsuOutputs &settled, LsuInputs &in) {
  if (done_) return false;

  // values of this cycle's predictions, kept for loads dispatched later
  for (auto &entry : predictions_) {
    Prediction &prediction = entry.second;
    if (prediction.cycle != cycle_ || prediction.value_known) continue;
    prediction.value = settled.pred_value[prediction.lane];
    prediction.value_known = true;
    decided_.taken[prediction.lane] = true;
    decided_.taken_value[prediction.lane] = prediction.value;
  }

  // loads dispatched with them in this cycle
  bool changed = false;
  for (unsigned lane = 0; lane < DEC_LOADS; lane++) {
    if (!decided_.late_value[lane]) continue;
    unsigned from = decided_.late_lane[lane];
    uint64_t value = settled.pred_value[from];
    decided_.taken[from] = true;
    decided_.taken_value[from] = value;
    Uop *uop = find_seq(decided_.late_seq[lane]);
    if (!uop) fail("load dispatched on lane " + std::to_string(lane) + " left the ROB in its dispatch cycle");
    uop->pred_value = value;
    if (uop->expected_known && value != uop->expected) stats_.predictions_wrong++;
    in.disp_ld_pred_value[lane] = value;
    changed = true;
  }
  return changed;
}

// Cycle: outputs

void CoreModel::sample_outputs(const LsuOutputs &out) {
  if (done_) {
    cycle_++;
    stats_.cycles++;
    return;
  }

  // a value taken late in the cycle must not depend on the dispatch driven with it
  for (unsigned lane = 0; lane < DEC_LOADS; lane++)
    if (decided_.taken[lane] && out.pred_value[lane] != decided_.taken_value[lane])
      fail("o_pred_value on lane " + std::to_string(lane) + " changed from " + hex(decided_.taken_value[lane]) +
           " to " + hex(out.pred_value[lane]) + " when the dispatch of its cycle was driven");

  // dispatch happened only with ready high
  if (decided_.dispatched_loads > 0 && !out.disp_ld_ready)
    fail("o_disp_ld_ready fell in a cycle with a load dispatched");
  if (decided_.dispatched_store && !out.disp_st_ready)
    fail("o_disp_st_ready fell in a cycle with a store dispatched");

  // issue transfers
  for (unsigned pipe = 0; pipe < LD_PIPES; pipe++) {
    Uop *uop = decided_.ld_issue[pipe] ? find_seq(decided_.ld_issue[pipe]) : nullptr;
    if (uop == nullptr || !out.ld_issue_ready[pipe]) continue;
    uop->issued = true;
    uop->issue_cycle = cycle_;
    uop->issue_pipe = static_cast<int>(pipe);
    uop->tainted |= decided_.ld_taint[pipe];
    stats_.loads_issued++;
    if (has_dest(*uop)) issue_checks_.push_back({pipe, static_cast<uint8_t>(uop->ptag), cycle_ + 1, uop->seq});
  }
  if (Uop *uop = decided_.st_issue ? find_seq(decided_.st_issue) : nullptr) {
    if (out.st_issue_ready) {
      uop->addr_sent = true;
      uop->addr_cycle = cycle_;
      uop->tainted |= decided_.st_issue_taint;
    }
  }
  if (Uop *uop = decided_.st_data ? find_seq(decided_.st_data) : nullptr) {
    if (out.st_data_ready) {
      uop->data_sent = true;
      uop->tainted |= decided_.st_data_taint;
    }
  }

  // commit
  if (decided_.commit_store && !out.commit_st_ready)
    fail("o_commit_st_ready fell in a cycle with a store committing");
  for (unsigned i = 0; i < decided_.commits; i++) {
    Uop &uop = rob_.front();
    check_commit(uop);
    if (uop.rec.cls == InstClass::fence && uop.kind == Kind::trace && on_fence) on_fence(uop.position.trace);
    if (uop.rec.cls == InstClass::lr) {
      have_lr_ = true;
      trapped_since_lr_ = false;
      last_lr_position_ = uop.position;
      last_lr_cycle_ = uop.dispatch_cycle;
    }
    if (uop.rec.cls == InstClass::sc && uop.wb_value == 0) sc_failures_ = 0;
    if (uop.rec.cls == InstClass::ecall) done_ = true;
    release_ptag(uop.ptag);
    committed_.emplace_back(uop.rob_id, cycle_);
    rob_.pop_front();
  }
  while (!committed_.empty() && committed_.front().second + COMMIT_WINDOW < cycle_) committed_.pop_front();
  if (decided_.commits > 0) last_commit_cycle_ = cycle_;

  sample_writeback(out);
  sample_completion(out);

  if (cycle_ - last_commit_cycle_ > config_.watchdog_cycles)
    fail("watchdog: no instruction committed for " + std::to_string(config_.watchdog_cycles) +
         " cycles");

  squashed_.erase(std::remove_if(squashed_.begin(), squashed_.end(),
                                 [&](const Squashed &entry) {
                                   return entry.cycle + config_.flush_grace < cycle_;
                                 }),
                  squashed_.end());
  cycle_++;
  stats_.cycles++;
}

void CoreModel::sample_writeback(const LsuOutputs &out) {
  // a load issued last cycle with a destination wakes up on its pipe
  for (auto check = issue_checks_.begin(); check != issue_checks_.end();) {
    if (check->due != cycle_) {
      ++check;
      continue;
    }
    if (find_seq(check->seq) != nullptr &&
        !(out.wakeup_valid[check->pipe] && out.wakeup_ptag[check->pipe] == check->ptag))
      fail("no wakeup on pipe " + std::to_string(check->pipe) + " for ptag " +
           std::to_string(check->ptag) + " the cycle after its issue");
    check = issue_checks_.erase(check);
  }

  for (unsigned pipe = 0; pipe < LD_PIPES; pipe++) {
    if (!out.wakeup_valid[pipe]) continue;
    Uop *uop = find_ptag(out.wakeup_ptag[pipe]);
    if (uop == nullptr) {
      if (squashed_ptag_recently(out.wakeup_ptag[pipe])) continue;
      fail("wakeup for ptag " + std::to_string(out.wakeup_ptag[pipe]) + " that no load holds");
    }
    uop->ready_cycle = std::min(uop->ready_cycle, cycle_ + 3);
    wakeup_checks_.push_back({pipe, out.wakeup_ptag[pipe], cycle_ + 2, uop->seq});
  }

  for (unsigned pipe = 0; pipe < LD_PIPES; pipe++) {
    if (out.wb_valid[pipe] && out.wb_cancel[pipe])
      fail("writeback and cancel together on pipe " + std::to_string(pipe));

    // the wakeup two cycles ago on this pipe resolves now
    bool resolved = out.wb_valid[pipe] || out.wb_cancel[pipe];
    for (auto check = wakeup_checks_.begin(); check != wakeup_checks_.end();) {
      if (check->pipe != pipe || check->due != cycle_) {
        ++check;
        continue;
      }
      Uop *uop = find_seq(check->seq);
      if (uop != nullptr) {
        if (!resolved)
          fail("wakeup of ptag " + std::to_string(check->ptag) + " on pipe " +
               std::to_string(pipe) + " had neither writeback nor cancel");
        if (out.wb_valid[pipe] && out.wb_ptag[pipe] != check->ptag)
          fail("writeback of ptag " + std::to_string(out.wb_ptag[pipe]) + " where ptag " +
               std::to_string(check->ptag) + " woke up");
        if (out.wb_cancel[pipe]) {
          stats_.wb_cancels++;
          if (!uop->wb_seen) uop->ready_cycle = UINT64_MAX;
        }
      }
      check = wakeup_checks_.erase(check);
    }

    if (!out.wb_valid[pipe]) continue;
    Uop *uop = find_ptag(out.wb_ptag[pipe]);
    if (uop == nullptr) {
      if (squashed_ptag_recently(out.wb_ptag[pipe])) continue;
      fail("writeback for ptag " + std::to_string(out.wb_ptag[pipe]) + " that no load holds");
    }
    if (uop->rob_id != out.wb_rob_id[pipe])
      fail("writeback of ptag " + std::to_string(out.wb_ptag[pipe]) + " carries ROB id " +
           std::to_string(out.wb_rob_id[pipe]) + ", the load has " + std::to_string(uop->rob_id));
    if (uop->completed) fail("writeback after completion, ROB id " + std::to_string(uop->rob_id));
    uop->wb_seen = true;
    uop->wb_value = out.wb_data[pipe];
    uop->wb_cycle = cycle_;
    uop->ready_cycle = std::min(uop->ready_cycle, cycle_ + 1);
  }
}

void CoreModel::sample_completion(const LsuOutputs &out) {
  auto locate = [&](uint8_t rob_id, const char *port) -> Uop * {
    Uop *uop = find_rob(rob_id);
    if (uop == nullptr && !squashed_recently(rob_id))
      fail(std::string(port) + " for ROB id " + std::to_string(rob_id) + " not in the ROB");
    return uop;
  };
  auto record_exception = [&](Uop &uop, bool exc, unsigned cause, uint64_t tval) {
    if (!exc) return;
    uop.exc = true;
    uop.cause = cause;
    uop.tval = tval;
  };

  for (unsigned pipe = 0; pipe < LD_PIPES; pipe++) {
    if (!out.ld_cmpl_valid[pipe]) continue;
    Uop *uop = locate(out.ld_cmpl_rob_id[pipe], "load completion");
    if (uop == nullptr) continue;
    if (!is_load_like(*uop)) fail("load completion for a non-load, ROB id " + std::to_string(uop->rob_id));
    if (is_atomic(*uop)) {
      record_exception(*uop, out.ld_cmpl_exc[pipe], out.ld_cmpl_cause[pipe], out.ld_cmpl_tval[pipe]);
      if (uop->exc) uop->completed = true;
      continue;
    }
    if (uop->completed) fail("load completed twice, ROB id " + std::to_string(uop->rob_id));
    if (!uop->issued) fail("completion of a load never issued, ROB id " + std::to_string(uop->rob_id));
    uop->completed = true;
    record_exception(*uop, out.ld_cmpl_exc[pipe], out.ld_cmpl_cause[pipe], out.ld_cmpl_tval[pipe]);

    if (out.ld_cmpl_flush_younger[pipe]) {
      if (!uop->pred_used)
        fail("flush-younger for a load that used no prediction, ROB id " + std::to_string(uop->rob_id));
      uop->flush_younger = true;
      uint64_t delay = std::uniform_int_distribution<uint64_t>(0, config_.flush_response_max)(random_);
      pending_flushes_.push_back({uop->seq, false, cycle_ + 1 + delay, FlushCause::wrong_prediction});
    }
    if (!uop->exc && !uop->tainted && crosses_doubleword(uop->rec.addr, uop->rec.size))
      fail("doubleword-crossing load at " + hex(uop->rec.addr) + " completed without exception");
  }

  if (out.st_cmpl_valid) {
    if (Uop *uop = locate(out.st_cmpl_rob_id, "store completion")) {
      if (!is_store_like(*uop)) fail("store completion for a non-store, ROB id " + std::to_string(uop->rob_id));
      if (!uop->addr_sent) fail("store completed before its address was sent");
      if (is_atomic(*uop)) {
        record_exception(*uop, out.st_cmpl_exc, out.st_cmpl_cause, out.st_cmpl_tval);
        if (uop->exc) uop->completed = true;
      } else {
        if (uop->completed) fail("store completed twice, ROB id " + std::to_string(uop->rob_id));
        if (!out.st_cmpl_exc && !uop->data_sent) fail("store completed before its data was sent");
        uop->completed = true;
        record_exception(*uop, out.st_cmpl_exc, out.st_cmpl_cause, out.st_cmpl_tval);
        if (!uop->exc && !uop->tainted && crosses_doubleword(uop->rec.addr, uop->rec.size))
          fail("doubleword-crossing store at " + hex(uop->rec.addr) + " completed without exception");
      }
    }
  }

  if (out.head_cmpl_valid) {
    if (Uop *uop = locate(out.head_cmpl_rob_id, "head completion")) {
      if (!is_head_access(*uop))
        fail("head completion for an instruction that is neither atomic nor I/O, ROB id " + std::to_string(uop->rob_id));
      if (uop != &rob_.front()) fail("head completion for an instruction not at the head");
      // An ownership error faults an atomic before it starts
      if (!uop->head_started && !out.head_cmpl_exc)
        fail("head completion without o_head_started, ROB id " + std::to_string(uop->rob_id));
      if (uop->completed && !is_atomic(*uop)) fail("I/O load completed twice, ROB id " + std::to_string(uop->rob_id));
      stats_.head_completions++;
      uop->completed = true;
      record_exception(*uop, out.head_cmpl_exc, out.head_cmpl_cause, out.head_cmpl_tval);
    }
  }

  if (out.head_started) {
    if (Uop *uop = locate(out.head_started_rob_id, "head started")) {
      if (uop != &rob_.front()) fail("head started for an instruction not at the head");
      if (!is_head_access(*uop)) fail("head started for an instruction that is neither atomic nor I/O");
      if (uop->head_started) fail("head started twice, ROB id " + std::to_string(uop->rob_id));
      uop->head_started = true;
      uop->head_started_cycle = cycle_;
      if (uop->kind == Kind::trace && on_head_started) on_head_started(uop->position.trace, uop->rec);
    } else if (cycle_ == interrupt_cycle_ && out.head_started_rob_id == interrupt_rob_) {
      stats_.interrupts_before_start--;
      stats_.interrupts_at_start++;
    }
  }

  // A request can meet the commit of its load in the same cycle; the load's
  // value check at commit still applies, so the request is dropped
  if (out.flush_req_valid && find_rob(out.flush_req_rob_id) == nullptr &&
      committed_recently(out.flush_req_rob_id)) {
    stats_.late_flush_requests++;
  } else if (out.flush_req_valid) {
    if (Uop *uop = locate(out.flush_req_rob_id, "flush request")) {
      if (!is_load_like(*uop)) fail("flush request for a non-load, ROB id " + std::to_string(uop->rob_id));
      bool known = std::any_of(pending_flushes_.begin(), pending_flushes_.end(), [&](const PendingFlush &p) {
        return p.seq == uop->seq && p.inclusive;
      });
      if (!known) {
        uint64_t delay = std::uniform_int_distribution<uint64_t>(0, config_.flush_response_max)(random_);
        pending_flushes_.push_back({uop->seq, true, cycle_ + 1 + delay, FlushCause::lsu_request});
        count_flush_request(*uop);
      }
    }
  }
}

// A request for a load that an older overlapping store reached the STQ too late for (address
// issued in the cycle before the load or later) counts as a violation, any other as exposed
void CoreModel::count_flush_request(const Uop &load) {
  for (const Uop &older : rob_) {
    if (older.seq == load.seq) break;
    if (!is_store_like(older) || !older.addr_sent || older.addr_cycle + 1 < load.issue_cycle) continue;
    if (older.rec.addr < load.rec.addr + load.rec.size && load.rec.addr < older.rec.addr + older.rec.size) {
      stats_.violations++;
      return;
    }
  }
  stats_.exposed_flushes++;
}

std::string CoreModel::summary() const {
  std::ostringstream text;
  const CoreStats &s = stats_;
  text << "cycles " << s.cycles << " committed " << s.committed << " (trace " << s.committed_trace
       << ", loads " << s.committed_loads << ", stores " << s.committed_stores << ", atomics "
       << s.committed_atomics << ")\n";
  if (config_.atomic_one_tag_rate > 0)
    text << "atomics under one decode tag: looked up " << s.atomics_one_tag << ", dispatched "
         << s.atomics_one_tag_dispatched << ", looked up under two tags " << s.atomics_two_tags << "\n";
  text << "predictions received " << s.predictions_received << " used " << s.predictions_used
       << " wrong " << s.predictions_wrong << ", committed trace loads " << s.trace_loads
       << " with a used prediction " << s.predictions_used_committed << "\n";
  text << "flushes branch " << s.flushes_branch << " lsu " << s.flushes_lsu_request
       << " prediction " << s.flushes_wrong_prediction << " exception " << s.flushes_exception
       << ", misaligned emulated " << s.misaligned_emulated << ", page faults " << s.page_faults << " ("
       << s.store_page_faults << " store), sfences " << s.sfences << ", access faults " << s.access_faults
       << ", cancels " << s.wb_cancels << ", late flush requests " << s.late_flush_requests << "\n";
  text << "head completions " << s.head_completions << ", interrupts before o_head_started " << s.interrupts_before_start
       << " in its cycle " << s.interrupts_at_start << " after it " << s.interrupts_after_start
       << ", atomics run again on an older value " << s.older_value_retries << ", LR/SC loops run again "
       << s.sc_retries << " (" << s.sc_retries_trapped << " with a trap between LR and SC), faults skipped "
       << s.skipped_faults << "\n";
  text << "flush requests: violations " << s.violations << " exposed " << s.exposed_flushes << "\n";
  return text.str();
}

}  // namespace gl
