// Cache-cluster bench: load-pipe driver (AGU and LDQ roles), store-buffer driver, L2 model, reference
#ifndef DC_BENCH_H
#define DC_BENCH_H

#include <cstdint>
#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <random>
#include <set>
#include <string>
#include <vector>

#include "Vgl_dc_cluster_tb.h"
#include "dc_l2_model.h"
#include "dc_mem.h"
#include "verilated.h"

namespace dcu {

enum MissResult : uint8_t { MISS_NONE = 0, MISS_ALLOC = 1, MISS_MERGE = 2, MISS_FULL = 3, MISS_LINE_BUSY = 4, MISS_RETRY = 5 };
const char *miss_name(unsigned r);

constexpr unsigned PIPES = 2;
constexpr unsigned LDQ_SLOTS = 64;
constexpr unsigned SBUF_LINES = 16;

struct BenchConfig {
  L2Config l2;
  uint64_t seed = 1;
  unsigned max_loads = LDQ_SLOTS;   // loads in flight (LDQ entries)
  unsigned sb_active = 4;           // store-buffer lines draining at once
  uint64_t load_timeout = 6000;
  uint64_t stall_limit = 3000;      // cycles without progress while work is pending
};

// One pass of a load through LS0..LS3, and LS4 for a miss
struct Pass {
  uint64_t ls0 = 0;
  unsigned pipe = 0;
  bool from_fill = false;
  bool granted = false, hit = false, fill_race = false, miss_sent = false;
  uint8_t state = 0, result = 0, id = 0;
};

struct Load {
  enum St { NEW, PIPE, PARK_FILL, PARK_WAKE, READY, DONE };
  unsigned id = 0;
  uint64_t va = 0, pa = 0;
  unsigned size = 3;
  int slot = -1;
  St st = NEW;
  int pipe_req = -1;
  uint64_t not_before = 0;
  int wait_id = -1;
  uint64_t park_cycle = 0;
  uint64_t expect = 0;
  uint64_t first_issue = 0, done_cycle = 0;
  unsigned passes = 0;
  bool fault = false;
  bool expect_miss = false;   // refused or told to retry: needs only a tag port on its replay
  bool queued = false;
  bool dropped = false;
  Pass cur;
  std::vector<Pass> history;
};

struct SbLine {
  enum St { FREE, NEED_LOOKUP, LOOKUP, NEED_OWN, OWN_WAIT, OWNED };
  St st = FREE;
  uint64_t line = 0;
  uint8_t colour = 0;
  Line data{};
  uint64_t mask = 0;
  uint64_t alloc_cycle = 0;
  uint64_t lookup_cycle = 0;
  uint8_t left_ways = 0;
  bool left_seen = false;
  bool started = false;
  unsigned way = 0;
  bool upgrade = false;
  int mshr = -1;
  uint64_t own_cycle = 0;
  uint64_t need_own_since = 0;
  uint64_t pinned_since = 0;
  int rd_dw = -1;
  bool rd_pending = false, rd_valid = false;
  uint64_t rd_data = 0;
  unsigned dw_ptr = 0;
  unsigned writes = 0;
  int pause_after = -1;
  bool paused = false;
  unsigned set() const { return unsigned(colour & 3) << 6 | unsigned(line & 0x3f); }
};

struct IdTrack {
  bool active = false;
  uint64_t line = 0;
  uint64_t since = 0;
};

class Bench {
 public:
  Bench(const BenchConfig &config, int argc, char **argv);
  ~Bench();

  // Loads
  unsigned load(uint64_t va, unsigned size = 3, int pipe = -1, bool queued = true);
  // A load whose translation is not the identity (an alias under another colour)
  unsigned load_alias(uint64_t va, uint64_t pa, int pipe, bool queued = false);
  void issue_now(unsigned pipe, unsigned id) { directed_[pipe] = int(id); }
  Load &ld(unsigned id) { return loads_[id]; }
  size_t load_count() const { return loads_.size(); }
  bool loads_done() const;
  unsigned loads_in_flight() const { return used_slots_; }
  size_t loads_queued() const { return newq_.size(); }

  // Stores, in the store buffer's role
  bool store(uint64_t pa, unsigned size, uint64_t value, int colour = -1);
  bool sb_empty() const;
  SbLine *sb_find(uint64_t line);
  void sb_resume(uint64_t line);
  bool sb_ignore_line_left = false;
  int sb_pause_after = -1;          // new lines pause after this many writes
  int sb_urgent = -1;               // -1 by rule, 0 never, 1 always
  uint64_t sb_writes_ok = 0, sb_writes_refused = 0;
  uint64_t sb_own_not_before = 0;   // no ownership request is registered before this cycle
  bool sb_show_next = false;        // show the next ownership request a cycle ahead, as gl_sbuf does
  uint64_t own_first_cycle_takes = 0;   // requests taken in their first cycle on the port

  // Running
  void step();
  bool run(uint64_t cycles);
  bool run_until(const std::function<bool()> &cond, uint64_t max_cycles, const std::string &what);
  bool quiesce(uint64_t max_cycles = 200000);
  bool final_check(uint64_t max_cycles = 50000);
  void reset(unsigned cycles, bool offers);

  bool failed() const { return !failures_.empty(); }
  void fail(const std::string &m);
  void note(const std::string &m);
  const std::vector<std::string> &failures() const { return failures_; }

  uint64_t cycle() const { return cycle_; }
  Memory &ref() { return ref_; }
  L2Model &l2() { return *l2_; }
  Vgl_dc_cluster_tb *top() { return top_.get(); }
  std::mt19937_64 &rng() { return rng_; }

  // Observed events of the last step
  struct Events {
    bool fill_done = false, fill_error = false;
    unsigned fill_id = 0;
    bool miss_wake = false;
    bool line_left = false;
    uint64_t left_line = 0;
    unsigned left_set = 0, left_way = 0;
    bool err = false;
    uint64_t err_addr = 0;
    unsigned err_op = 0;
    bool wr_ok = false;
  } ev;
  std::function<void(unsigned pipe, Load &, const Pass &)> on_ls3;   // every finished pass
  uint64_t from_fill_hits = 0;
  bool ldq_timing = true;   // replays leave two cycles after the wake, as in the LDQ
  std::vector<std::pair<uint64_t, unsigned>> line_left_log;   // (line, way)
  std::vector<std::pair<uint64_t, unsigned>> err_log;         // (addr, op)
  std::vector<std::pair<uint64_t, unsigned>> fill_done_log;   // (cycle, id | error << 8)
  std::vector<std::pair<uint64_t, unsigned>> fill_next_log;   // (cycle, id | beat << 8 | last << 9)
  std::vector<std::pair<uint64_t, uint64_t>> lookup_log;      // (grant cycle, line)
  std::vector<std::pair<uint64_t, unsigned>> own_log;         // (accept cycle, MSHR id)
  std::vector<std::pair<uint64_t, uint64_t>> own_registered_log;   // (cycle the allocator registers it, line)
  std::vector<uint64_t> miss_wake_log;
  uint64_t first_notice(unsigned id, uint64_t after) const {
    for (auto &e : fill_next_log)
      if (e.first >= after && (e.second & 0xff) == id) return e.first;
    return ~uint64_t{0};
  }
  uint64_t hits = 0, misses = 0, conflicts = 0, completed = 0, races = 0, fulls = 0, retries = 0;
  uint64_t rsp_credits_seen = 0, snp_credits_seen = 0;
  bool trace = false;
  bool alias_mode = false;
  // Tests of protocol faults count gl_mshr's protocol errors, and its assertion on them, instead of failing
  bool allow_protocol_err = false;
  unsigned protocol_errs = 0;
  uint64_t own_timeout = 0;
  uint64_t last_own_zero_ = ~uint64_t{0};   // pipe 1 must lose only to pipe 0 on the same bank

 private:
  struct PipePorts {
    CData *ls0_valid, *ls0_set, *ls0_bank, *ls2_valid, *ls2_prefetch, *ls2_ldq_idx, *ls2_size;
    QData *ls2_va, *ls2_pa;
    CData *ls3_valid, *ls3_granted, *ls3_hit, *ls3_fill_race, *ls3_way, *ls3_state;
    QData *ls3_data;
    CData *miss_valid, *miss_prefetch, *miss_colour, *miss_set, *miss_result, *miss_id;
    QData *miss_line;
    CData *ls0_from_fill, *miss_rsp_valid;
  };

  // Fill beat announced in the previous cycle, written in this one
  struct Notice {
    bool valid = false;
    unsigned id = 0;
    unsigned beat = 0;
    bool last = false, no_data = false;
  };

  void eval() { top_->eval(); }
  void drive_idle();
  void pick_issue();
  void ls3_decide(bool sent[PIPES]);
  void ls3_result(const bool sent[PIPES]);
  void ls4_result();
  void finish_pass(unsigned pipe, Load &l);
  bool pick_fill(bool used[PIPES]);
  void wake_loads();
  void sb_drive();
  void sb_sample();
  void sb_own_accept();
  void sample_link(L2In &in);
  void drive_link();
  void check_watchdogs();
  void free_slot(Load &l);
  void finish_load(Load &l);

  BenchConfig cfg_;
  std::unique_ptr<VerilatedContext> ctx_;
  std::unique_ptr<Vgl_dc_cluster_tb> top_;
  PipePorts pp_[PIPES];
  Memory ref_;
  std::unique_ptr<L2Model> l2_;
  std::mt19937_64 rng_;
  uint64_t cycle_ = 0;
  bool rst_ = false;
  unsigned rst_cycles_ = 0;
  bool reset_offers_ = false;
  std::vector<std::string> failures_;
  uint64_t last_progress_ = 0;

  // Load side
  std::deque<Load> loads_;
  std::deque<unsigned> newq_;
  int stage_[PIPES][5];
  Notice notice_;
  std::deque<uint64_t> miss_wake_cycles_;
  int directed_[PIPES] = {-1, -1};
  bool slot_used_[LDQ_SLOTS] = {};
  unsigned used_slots_ = 0;
  IdTrack load_ids_[MSHRS];
  IdTrack own_ids_[MSHRS];
  uint64_t handed_[MSHRS] = {};
  std::set<unsigned> ready_;
  std::set<unsigned> live_;
  void set_ready(Load &l, bool expect_miss = false);
  void start_load(unsigned pipe, Load &l, bool from_fill = false);

  // Store side
  SbLine sb_[SBUF_LINES];
  unsigned sb_rr_ = 0, sb_bank_rr_ = 0;
  struct LookupWait {
    uint64_t due;
    unsigned line;
  };
  std::deque<LookupWait> lookup_waits_;
  int lookup_line_ = -1;
  int own_line_ = -1;
  int own_shown_ = -1;
  int own_next_ = -1;
  uint64_t own_on_port_since_ = ~uint64_t{0};
  int bank_line_ = -1;
  bool bank_write_ = false;
  uint64_t bank_wdata_ = 0;
  uint8_t bank_mask_ = 0;
  unsigned bank_dw_ = 0;
  int rd_wait_line_ = -1;
  unsigned rd_wait_dw_ = 0;
  std::vector<std::pair<uint64_t, unsigned>> err_expected_;
  struct Refused {
    uint64_t line;
    unsigned set, way;
    uint64_t cycle;
  };
  std::vector<Refused> unexplained_;
  // Lines the L1 holds, from grants and line_left, to catch a second copy of a line
  std::map<uint64_t, uint64_t> l1_lines_;   // line and colour, cycle of the grant
  uint64_t req_line_[MSHRS] = {};
  uint8_t req_op_[MSHRS] = {};
  uint8_t req_colour_[MSHRS] = {};
  std::deque<std::pair<uint64_t, uint64_t>> dup_checks_;  // (due cycle, line)
};

}  // namespace dcu

#endif
