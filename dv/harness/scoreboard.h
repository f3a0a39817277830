// Failure log shared by the harness models, and the scoreboard of committed results
#ifndef GL_SCOREBOARD_H
#define GL_SCOREBOARD_H

#include <cstdint>
#include <functional>
#include <map>
#include <set>
#include <string>
#include <vector>

namespace gl {

// Every check in the harness reports here; one entry fails the test. Each failure is also counted
// under its check, the source unless the caller names one (target:FIGURE for a missed target)
class FailureLog {
 public:
  void fail(uint64_t cycle, const std::string &source, const std::string &message, const std::string &check = "");
  bool failed() const { return count_ != 0; }
  uint64_t count() const { return count_; }
  const std::string &first() const { return first_; }
  const std::map<std::string, uint64_t> &checks() const { return checks_; }
  void set_print_limit(unsigned limit) { print_limit_ = limit; }

 private:
  uint64_t count_ = 0;
  unsigned print_limit_ = 20;
  std::string first_;
  std::map<std::string, uint64_t> checks_;
};

class L2Model;
class PageTableBuilder;
class PhysMemory;
class RefModel;
struct MemAccess;
struct Program;
struct TraceRecord;

// What the LSU returned for one access
struct Observed {
  bool exception = false;
  uint8_t cause = 0;
  uint64_t tval = 0;
  bool has_value = false;
  uint64_t value = 0;
  uint64_t dispatch_cycle = 0;
};

enum class Verdict { committed, retry, skip, wrong };

// Imprecise errors of a run: the lines whose store-buffer stores were dropped, and the errors that
// the error log may hold first, as indices into L2Model::errors()
struct ImpreciseErrors {
  struct Report {
    uint64_t cycle;  // when the specification reports it: the first response, 3 cycles later for an atomic
    size_t index;
    bool atomic;
  };
  std::vector<uint64_t> lost_lines;
  std::vector<size_t> logged_first;
  std::vector<Report> reports;
};

struct ScoreboardStats {
  uint64_t loads_checked = 0;
  uint64_t stores_committed = 0;
  uint64_t faults_expected = 0;
  uint64_t stale_faults = 0;
  uint64_t fill_error_faults = 0;
  uint64_t lines_compared = 0;
  uint64_t io_accesses = 0;
  uint64_t nc_error_faults = 0;
  uint64_t ownership_error_faults = 0;
  uint64_t flushed_atomic_errors = 0;
  uint64_t skipped_faults = 0;
  uint64_t store_path_checks = 0;
};

// Checks results against the reference model and, for trace runs, against the commit trace
class Scoreboard {
 public:
  Scoreboard(RefModel &ref, const L2Model &l2, FailureLog &failures, const Program *program = nullptr);

  void set_cycle(uint64_t cycle) { cycle_ = cycle; }
  uint64_t cycle() const { return cycle_; }
  // Doublewords that the writing agent may change, which the store-path check leaves to the RVWMO checker
  void set_agent_doublewords(std::function<bool(uint64_t)> written) { agent_written_ = std::move(written); }
  void set_fill_error_window(uint64_t cycles) { fill_error_window_ = cycles; }
  void set_page_tables(PageTableBuilder *builder) { builder_ = builder; }
  // After a reset in mid-run the reference model is reloaded by the caller and the trace starts over
  void restart() {
    applied_ = 0;
    store_path_checked_ = 0;
    skipped_.clear();
    repaired_.clear();
    fenced_.clear();
    stored_lines_.clear();
    atomic_flushes_.clear();
  }

  // Directed runs: one access at its commit or at its exception. committed applies the access to
  // the reference model; retry means the exception was legal and the access runs again; skip means
  // it was the expected exception and the access is dropped
  Verdict check_access(const MemAccess &access, const Observed &observed, const std::string &what);

  // Trace runs, as hooks of the core model
  bool accept_load(size_t index, const TraceRecord &record, uint64_t value);
  // Expected page fault: the leaf is repaired (V, A and, for a store, D set) and true returned.
  // A page already repaired may fault again until an SFENCE.VMA, from a walk that was in flight,
  // but not after one
  bool page_fault(uint64_t vaddr, bool store);
  void sfence(uint64_t vaddr);
  // Legal only as the fill error of a load, the NcData error of an I/O load, or the error on an
  // atomic's ownership grant for its line; since is the earliest cycle the error may be from
  bool access_fault(const TraceRecord &record, unsigned cause, uint64_t tval, uint64_t since);
  // An error of l2.errors() that an atomic took as its precise access fault, so it is not logged
  bool precise_error(size_t index) const { return precise_errors_.count(index) != 0; }
  // A fault the reference model raises too, such as an atomic to an I/O region: the handler skips the
  // instruction, so the trace record at index is never applied
  bool expected_fault(size_t index, const TraceRecord &record, unsigned cause, uint64_t tval);
  // Plain stores at their commit, and atomics that an interrupt flushed at the ROB head
  void store_committed(uint64_t line, uint64_t cycle);
  void atomic_flushed(uint64_t line, uint64_t cycle);
  // Sorts the errors from cycle since on that no access took. An ownership error on a line without a
  // committed plain store comes from the head engine, so it drops nothing
  ImpreciseErrors imprecise_errors(uint64_t since);
  // At a FENCE or the start of an atomic, every store before trace index must be in the L1 under
  // ownership or in the L2's memory
  void check_store_path(size_t index, const std::string &what);

  // End of run: remaining trace writes, then memory and I/O order
  void finish_trace();
  // Lines in lost_lines lost their stores to an ownership error and must hold their old contents
  void check_memory(const std::vector<uint64_t> &lost_lines = {}, const PhysMemory *old_contents = nullptr);
  void check_trace_image();
  void check_io();

  const ScoreboardStats &stats() const { return stats_; }

 private:
  void fail(const std::string &message);
  void sync(size_t index);

  RefModel &ref_;
  const L2Model &l2_;
  FailureLog &failures_;
  const Program *program_;
  PageTableBuilder *builder_ = nullptr;
  std::function<bool(uint64_t)> agent_written_;
  uint64_t cycle_ = 0;
  uint64_t fill_error_window_ = 0;
  size_t applied_ = 0;
  std::set<uint64_t> repaired_;  // VA pages, in units of the mapping's page size
  std::set<uint64_t> fenced_;    // repaired pages with an SFENCE.VMA since
  std::set<size_t> skipped_;     // trace records whose instruction the handler skipped
  std::set<size_t> precise_errors_;
  std::map<uint64_t, uint64_t> stored_lines_;  // line, first plain store commit
  std::vector<std::pair<uint64_t, uint64_t>> atomic_flushes_;  // cycle, line
  size_t store_path_checked_ = 0;
  ScoreboardStats stats_;
};

}  // namespace gl

#endif
