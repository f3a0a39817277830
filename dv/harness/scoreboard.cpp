// Scoreboard of committed results and end-of-run memory
#include "scoreboard.h"

#include <algorithm>
#include <cinttypes>
#include <cstdio>
#include <set>

#include "l2_model.h"
#include "ref_model.h"
#include "tlb_model.h"
#include "trace.h"

namespace gl {

namespace {

std::string hex(uint64_t value) {
  char text[24];
  std::snprintf(text, sizeof text, "0x%" PRIx64, value);
  return text;
}

}  // namespace

void FailureLog::fail(uint64_t cycle, const std::string &source, const std::string &message,
                      const std::string &check) {
  std::string text = "cycle " + std::to_string(cycle) + " " + source + ": " + message;
  if (count_ == 0) first_ = text;
  checks_[check.empty() ? source : check]++;
  if (count_ < print_limit_) std::fprintf(stderr, "FAIL-CHECK %s\n", text.c_str());
  count_++;
}

Scoreboard::Scoreboard(RefModel &ref, const L2Model &l2, FailureLog &failures, const Program *program)
    : ref_(ref), l2_(l2), failures_(failures), program_(program) {}

void Scoreboard::fail(const std::string &message) { failures_.fail(cycle_, "scoreboard", message); }

// Directed accesses

Verdict Scoreboard::check_access(const MemAccess &access, const Observed &observed, const std::string &what) {
  Expectation expected = ref_.expect(access);
  std::string where = what + " addr " + hex(access.addr) + " size " + std::to_string(access.size);

  if (observed.exception) {
    if (expected.exception && expected.cause == observed.cause) {
      if (observed.tval != expected.tval)
        fail(where + ": tval " + hex(observed.tval) + ", expected " + hex(expected.tval));
      stats_.faults_expected++;
      return Verdict::skip;
    }
    bool load_fault = observed.cause == CAUSE_LD_ACCESS;
    uint64_t since = observed.dispatch_cycle;
    if (!expected.exception && expected.fill_error_fault_allowed && load_fault &&
        l2_.fill_error_between(line_of(expected.pa), since, cycle_)) {
      stats_.fill_error_faults++;
      return Verdict::retry;
    }
    fail(where + ": exception cause " + std::to_string(observed.cause) + ", expected " +
         (expected.exception ? "cause " + std::to_string(expected.cause) : std::string("none")));
    return Verdict::wrong;
  }

  if (expected.exception) {
    fail(where + ": completed without the expected exception cause " + std::to_string(expected.cause));
    return Verdict::wrong;
  }
  if (expected.has_value && observed.has_value && observed.value != expected.value) {
    fail(where + ": value " + hex(observed.value) + ", expected " + hex(expected.value));
    ref_.commit(access);
    return Verdict::wrong;
  }
  if (expected.has_value && !observed.has_value) fail(where + ": committed without a value");
  if (access.kind == AccessKind::load) stats_.loads_checked++;
  if (access.writes()) stats_.stores_committed++;
  ref_.commit(access);
  return Verdict::committed;
}

// Trace runs

void Scoreboard::sync(size_t index) {
  if (!program_) return;
  if (index < applied_) return;
  while (applied_ < index && applied_ < program_->trace.size()) {
    const TraceRecord &record = program_->trace[applied_++];
    if (!record.is_memory() || skipped_.count(applied_ - 1)) continue;
    try {
      ref_.apply(access_of(record));
    } catch (const std::exception &error) {
      fail(std::string("trace record ") + std::to_string(applied_ - 1) + ": " + error.what());
    }
  }
}

bool Scoreboard::accept_load(size_t index, const TraceRecord &record, uint64_t value) {
  sync(index);
  uint64_t expected = 0;
  std::string where = "load " + std::to_string(index) + " pc " + hex(record.pc) + " addr " + hex(record.addr);
  try {
    expected = ref_.read_value(access_of(record));
  } catch (const std::exception &error) {
    fail(where + ": " + error.what());
    return false;
  }
  stats_.loads_checked++;
  // QEMU reads the FIFO register as memory, so the trace cannot know its value
  bool fifo = ref_.reads_fifo(access_of(record));
  if (record.rd_value_known && expected != record.rd_value && !fifo)
    fail(where + ": reference model gives " + hex(expected) + " but the trace has " + hex(record.rd_value) +
         " (harness fault)");
  if (value != expected) {
    fail(where + ": value " + hex(value) + ", expected " + hex(expected));
    return false;
  }
  return true;
}

bool Scoreboard::page_fault(uint64_t vaddr, bool store) {
  Translation translation = ref_.translate(vaddr, store);
  uint8_t page_cause = store ? CAUSE_ST_PAGE : CAUSE_LD_PAGE;
  uint64_t page = builder_ ? vaddr / builder_->page_bytes() : vaddr >> PAGE_SHIFT;
  if (translation.cause != page_cause && fenced_.count(page)) {
    fail("page fault at " + hex(vaddr) + (store ? " (store)" : " (load)") +
         " after the page was mapped and SFENCE.VMA executed for it");
    return false;
  }
  if (translation.cause != page_cause && repaired_.count(page)) {
    stats_.stale_faults++;
    return true;
  }
  if (translation.cause != page_cause) {
    fail("page fault at " + hex(vaddr) + (store ? " (store)" : " (load)") + " that the page tables do not give");
    return false;
  }
  if (!builder_) {
    fail("page fault at " + hex(vaddr) + " expected, but no page tables to repair");
    return false;
  }
  uint64_t pte_pa = builder_->set_bits(vaddr, PTE_V | PTE_A | (store ? PTE_D : 0));
  ref_.write_physical(pte_pa, 8, l2_.memory().read(pte_pa, 8));
  repaired_.insert(page);
  stats_.faults_expected++;
  return true;
}

void Scoreboard::sfence(uint64_t vaddr) {
  uint64_t page = builder_ ? vaddr / builder_->page_bytes() : vaddr >> PAGE_SHIFT;
  if (repaired_.count(page)) fenced_.insert(page);
}

bool Scoreboard::access_fault(const TraceRecord &record, unsigned cause, uint64_t tval, uint64_t since) {
  MemAccess access = access_of(record);
  Expectation expected = ref_.expect(access);
  std::string where = "access fault cause " + std::to_string(cause) + " at pc " + hex(record.pc) + " addr " +
                      hex(record.addr);
  bool crosses = (record.addr % 8) + record.size > 8;
  if (!crosses && tval != record.addr) fail(where + ": tval " + hex(tval));
  if (fill_error_window_ && cycle_ > fill_error_window_ && since < cycle_ - fill_error_window_)
    since = cycle_ - fill_error_window_;
  // Each ownership error explains one fault of an atomic to its line, which runs again
  bool atomic = record.cls == InstClass::amo || record.cls == InstClass::sc || record.cls == InstClass::lr;
  unsigned atomic_cause = record.cls == InstClass::lr ? CAUSE_LD_ACCESS : CAUSE_ST_ACCESS;
  if (atomic && cause == atomic_cause && !expected.exception && !expected.io) {
    const std::vector<ErrorEvent> &errors = l2_.errors();
    for (size_t i = 0; i < errors.size(); i++) {
      const ErrorEvent &event = errors[i];
      bool ownership = (event.rsp_op == RSP_GRANT || event.rsp_op == RSP_GRANT_DATA) &&
                       (event.req_op == REQ_READ_UNIQUE || event.req_op == REQ_UPGRADE);
      if (!ownership || event.line != line_of(expected.pa) || event.cycle < since || precise_errors_.count(i)) continue;
      precise_errors_.insert(i);
      stats_.ownership_error_faults++;
      return true;
    }
    fail(where + ": no ownership error on the line to explain it");
    return false;
  }
  if (cause == CAUSE_LD_ACCESS && expected.fill_error_fault_allowed &&
      l2_.fill_error_between(line_of(expected.pa), since, cycle_)) {
    stats_.fill_error_faults++;
    return true;
  }
  if (cause == CAUSE_LD_ACCESS && access.kind == AccessKind::load && expected.io && !expected.exception) {
    for (const ErrorEvent &event : l2_.errors())
      if (event.rsp_op == RSP_NC_DATA && event.line == line_of(expected.pa) && event.cycle >= since) {
        stats_.nc_error_faults++;
        return true;
      }
    fail(where + ": no NcData error to explain it");
    return false;
  }
  fail(where + ": no fill error on the line to explain it");
  return false;
}

void Scoreboard::store_committed(uint64_t line, uint64_t cycle) { stored_lines_.emplace(line, cycle); }

void Scoreboard::atomic_flushed(uint64_t line, uint64_t cycle) { atomic_flushes_.push_back({cycle, line}); }

ImpreciseErrors Scoreboard::imprecise_errors(uint64_t since) {
  // The head engine reports whether it took the error a cycle after the fill, so its error reaches
  // the log this many cycles after a store-buffer error with the same response cycle
  constexpr uint64_t ATOMIC_ERROR_LAG = 3;

  ImpreciseErrors result;
  const std::vector<ErrorEvent> &errors = l2_.errors();
  uint64_t first_report = UINT64_MAX;
  std::vector<std::pair<uint64_t, size_t>> reports;
  for (size_t index = 0; index < errors.size(); index++) {
    const ErrorEvent &event = errors[index];
    if (event.cycle < since || precise_errors_.count(index)) continue;
    bool ownership = (event.rsp_op == RSP_GRANT || event.rsp_op == RSP_GRANT_DATA) &&
                     (event.req_op == REQ_READ_UNIQUE || event.req_op == REQ_UPGRADE);
    if (!ownership && event.rsp_op != RSP_WB_ACK && event.rsp_op != RSP_NC_ACK) continue;

    // Store-buffer line or flushed atomic
    bool atomic = false;
    if (ownership && program_) {
      auto stored = stored_lines_.find(event.line);
      atomic = stored == stored_lines_.end() || stored->second > event.cycle;
    }
    if (atomic) {
      bool flushed = false;
      for (const auto &flush : atomic_flushes_)
        flushed |= flush.second == event.line && flush.first <= event.cycle + ATOMIC_ERROR_LAG;
      if (!flushed)
        fail("ownership error on line " + hex(event.line << LINE_SHIFT) + " in cycle " + std::to_string(event.cycle) +
             " with no committed store on the line, no atomic fault and no flush of an atomic to explain it");
      stats_.flushed_atomic_errors++;
    } else if (ownership) {
      result.lost_lines.push_back(event.line);
    }

    uint64_t report = event.cycle + (atomic ? ATOMIC_ERROR_LAG : 0);
    reports.push_back({report, index});
    result.reports.push_back({report, index, atomic});
    first_report = std::min(first_report, report);
  }

  // An atomic's error and one that arrives exactly the lag later reach the log in one cycle, and
  // the order is left open, so both are accepted
  for (const auto &report : reports)
    if (report.first == first_report) result.logged_first.push_back(report.second);
  return result;
}

bool Scoreboard::expected_fault(size_t index, const TraceRecord &record, unsigned cause, uint64_t tval) {
  sync(index);
  Expectation expected = ref_.expect(access_of(record));
  if (!expected.exception || expected.cause != cause || tval != expected.tval) return false;
  skipped_.insert(index);
  stats_.skipped_faults++;
  return true;
}

void Scoreboard::check_store_path(size_t index, const std::string &what) {
  if (!program_) return;
  sync(index);
  std::set<uint64_t> doublewords;
  for (size_t i = store_path_checked_; i < index && i < program_->trace.size(); i++) {
    const TraceRecord &record = program_->trace[i];
    if (!record.writes_memory() || skipped_.count(i) || (record.addr % 8) + record.size > 8) continue;
    Translation translation = ref_.translate(record.addr, true);
    if (translation.cause != CAUSE_NONE || translation.region != Pma::Kind::memory) continue;
    if (agent_written_ && agent_written_(translation.pa & ~uint64_t{7})) continue;
    doublewords.insert(translation.pa & ~uint64_t{7});
  }
  store_path_checked_ = std::max(store_path_checked_, index);
  stats_.store_path_checks++;
  for (uint64_t dw : doublewords) {
    LineState state = l2_.l1_state(line_of(dw));
    if (state == LineState::E || state == LineState::M) continue;
    uint64_t held = l2_.memory().read(dw, 8);
    uint64_t expected = ref_.memory().read(dw, 8);
    if (held == expected) continue;
    fail(what + ": a committed store to " + hex(dw) + " is neither in the L1 under ownership (" +
         state_name(state) + ") nor in the L2, which holds " + hex(held) + " for " + hex(expected));
    return;
  }
}

// End of run

void Scoreboard::finish_trace() {
  if (program_) sync(program_->trace.size());
}

void Scoreboard::check_memory(const std::vector<uint64_t> &lost_lines, const PhysMemory *old_contents) {
  std::set<uint64_t> lines;
  for (uint64_t line : ref_.memory().lines()) lines.insert(line);
  for (uint64_t line : l2_.memory().lines()) lines.insert(line);
  std::set<uint64_t> skip(lost_lines.begin(), lost_lines.end());
  unsigned reported = 0;
  uint64_t wrong_lines = 0;
  for (uint64_t line : lines) {
    bool lost = skip.count(line) != 0;
    if (lost && !old_contents) continue;
    stats_.lines_compared++;
    PhysMemory::Line expected = lost ? old_contents->line(line) : ref_.memory().line(line);
    PhysMemory::Line seen = l2_.memory().line(line);
    if (expected == seen) continue;
    wrong_lines++;
    if (reported++ >= 8) continue;
    for (unsigned byte = 0; byte < LINE_BYTES; byte++) {
      if (expected[byte] == seen[byte]) continue;
      uint64_t pa = (line << LINE_SHIFT) + byte;
      uint64_t dw = pa & ~uint64_t{7};
      const PhysMemory &source = lost ? *old_contents : ref_.memory();
      fail("final memory at " + hex(pa) + ": L2 holds doubleword " + hex(l2_.memory().read(dw, 8)) +
           ", expected " + hex(source.read(dw, 8)) + (lost ? " (store lost to an ownership error)" : ""));
      break;
    }
  }
  if (wrong_lines > 8) fail("final memory: " + std::to_string(wrong_lines) + " lines differ in all");
}

void Scoreboard::check_trace_image() {
  if (!program_) return;
  MemoryImage image = program_->final_image();
  unsigned reported = 0;
  for (uint64_t page : image.pages()) {
    Translation translation = ref_.translate(page, false, false);
    if (translation.cause != CAUSE_NONE) {
      fail("trace page " + hex(page) + " has no translation at the end of the run");
      continue;
    }
    uint64_t pa_page = translation.pa;
    for (uint64_t offset = 0; offset < MemoryImage::PAGE_BYTES; offset++) {
      uint8_t expected = image.byte(page + offset);
      uint8_t model = ref_.memory().byte(pa_page + offset);
      if (expected == model) continue;
      if (reported++ < 4)
        fail("reference model memory at " + hex(page + offset) + " is " + hex(model) + " but the trace leaves " +
             hex(expected) + " (harness fault)");
    }
  }
}

void Scoreboard::check_io() {
  // A read answered with an error faulted and ran again, so only the device's good reads count
  const std::vector<NcAccess> &expected = ref_.io_accesses();
  std::vector<NcAccess> seen;
  for (const NcAccess &access : l2_.nc_log())
    if (!(access.error && !access.write)) seen.push_back(access);
  stats_.io_accesses = seen.size();
  size_t count = std::min(expected.size(), seen.size());
  for (size_t i = 0; i < count; i++) {
    const NcAccess &e = expected[i];
    const NcAccess &s = seen[i];
    bool same = e.write == s.write && e.addr == s.addr && e.size == s.size;
    if (same && e.write) same = (e.mask == s.mask) && ((e.data ^ (s.data >> (8 * (s.addr % 8)))) &
                                                       (e.size == 8 ? ~uint64_t{0} : ((uint64_t{1} << (8 * e.size)) - 1))) == 0;
    if (!same) {
      fail("I/O access " + std::to_string(i) + ": device saw " + (s.write ? "write " : "read ") + hex(s.addr) +
           " size " + std::to_string(s.size) + ", program order has " + (e.write ? "write " : "read ") + hex(e.addr) +
           " size " + std::to_string(e.size));
      return;
    }
  }
  if (expected.size() != seen.size())
    fail("I/O accesses: device saw " + std::to_string(seen.size()) + ", program committed " +
         std::to_string(expected.size()));
}

}  // namespace gl
