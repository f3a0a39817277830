// Cache-cluster bench drivers and checks
#include "dc_bench.h"

#include <algorithm>
#include <cstdio>
#include <cstdlib>
#include <sstream>

#if VM_COVERAGE
#include "verilated_cov.h"
#endif

namespace dcu {

namespace {
constexpr uint64_t NEVER = ~uint64_t{0};
constexpr uint64_t PIN_SETTLE = 8;
constexpr uint64_t REFUSE_SETTLE = 8;

std::string hex(uint64_t v) {
  char buf[32];
  snprintf(buf, sizeof buf, "0x%llx", (unsigned long long)v);
  return buf;
}

template <class W>
void set_wide(W &w, const uint64_t *d, unsigned n64) {
  for (unsigned i = 0; i < n64; i++) {
    w[2 * i] = uint32_t(d[i]);
    w[2 * i + 1] = uint32_t(d[i] >> 32);
  }
}

template <class W>
void get_wide(const W &w, uint64_t *d, unsigned n64) {
  for (unsigned i = 0; i < n64; i++) d[i] = uint64_t(w[2 * i]) | (uint64_t(w[2 * i + 1]) << 32);
}

const char *state_name(unsigned s) {
  static const char *names[] = {"I", "S", "E", "M"};
  return s < 4 ? names[s] : "?";
}
}  // namespace

const char *miss_name(unsigned r) {
  static const char *names[] = {"NONE", "ALLOC", "MERGE", "FULL", "LINE_BUSY", "RETRY", "6", "7"};
  return names[r & 7];
}

#define PIPE_PORTS(p)                                                                         \
  pp_[p] = PipePorts{&t->i_ls0_valid_##p,    &t->i_ls0_set_##p,       &t->i_ls0_bank_##p,      \
                     &t->i_ls2_valid_##p,    &t->i_ls2_prefetch_##p,  &t->i_ls2_ldq_idx_##p,   \
                     &t->i_ls2_size_##p,     &t->i_ls2_va_##p,        &t->i_ls2_pa_##p,        \
                     &t->o_ls3_valid_##p,    &t->o_ls3_granted_##p,   &t->o_ls3_hit_##p,       \
                     &t->o_ls3_fill_race_##p, &t->o_ls3_way_##p,      &t->o_ls3_state_##p,     \
                     &t->o_ls3_data_##p,     &t->i_miss_valid_##p,    &t->i_miss_prefetch_##p, \
                     &t->i_miss_colour_##p,  &t->i_miss_set_##p,      &t->o_miss_result_##p,   \
                     &t->o_miss_id_##p,      &t->i_miss_line_##p,      &t->i_ls0_from_fill_##p, \
                     &t->o_miss_rsp_valid_##p}

Bench::Bench(const BenchConfig &config, int argc, char **argv)
    : cfg_(config), ref_(mix64(config.seed * 7 + 3)), rng_(config.seed) {
  ctx_ = std::make_unique<VerilatedContext>();
  ctx_->commandArgs(argc, argv);
  ctx_->fatalOnError(false);
  top_ = std::make_unique<Vgl_dc_cluster_tb>(ctx_.get());
  Vgl_dc_cluster_tb *t = top_.get();
  PIPE_PORTS(0);
  PIPE_PORTS(1);
  L2Config l2c = cfg_.l2;
  l2c.seed = mix64(config.seed + 11);
  l2_ = std::make_unique<L2Model>(l2c, ref_, [this](const std::string &m) { fail(m); });
  for (auto &s : stage_)
    for (int &x : s) x = -1;
  for (int i = 1; i < argc; i++)
    if (std::string(argv[i]) == "--trace") trace = true;
    else if (std::string(argv[i]) == "--own-timeout" && i + 1 < argc) own_timeout = strtoull(argv[i + 1], nullptr, 0);
  l2_->trace = trace;
  reset(8, false);
}

Bench::~Bench() {
  top_->final();
#if VM_COVERAGE
  ctx_->coveragep()->write();
#endif
}

void Bench::fail(const std::string &m) {
  if (failures_.size() < 12) printf("  [cycle %llu] FAIL: %s\n", (unsigned long long)cycle_, m.c_str());
  failures_.push_back(m);
}

void Bench::note(const std::string &m) { printf("  [cycle %llu] %s\n", (unsigned long long)cycle_, m.c_str()); }

// ---------------------------------------------------------------- loads

unsigned Bench::load(uint64_t va, unsigned size, int pipe, bool queued) {
  Load l;
  l.id = unsigned(loads_.size());
  l.va = va;
  l.pa = va;  // identity translation
  l.size = size;
  l.pipe_req = pipe;
  l.queued = queued;
  loads_.push_back(l);
  if (queued) newq_.push_back(l.id);
  return l.id;
}

unsigned Bench::load_alias(uint64_t va, uint64_t pa, int pipe, bool queued) {
  unsigned id = load(va, 3, pipe, queued);
  loads_[id].pa = pa;
  return id;
}

bool Bench::loads_done() const { return newq_.empty() && live_.empty(); }

// A load parked in cycle c is ready in c+1 and enters LS0 in c+2 at the earliest
void Bench::set_ready(Load &l, bool expect_miss) {
  l.st = Load::READY;
  l.expect_miss = expect_miss;
  if (ldq_timing) l.not_before = std::max(l.not_before, cycle_ + 2);
  ready_.insert(l.id);
}

void Bench::free_slot(Load &l) {
  if (l.slot >= 0) {
    slot_used_[l.slot] = false;
    used_slots_--;
    l.slot = -1;
  }
}

void Bench::finish_load(Load &l) {
  l.st = Load::DONE;
  l.done_cycle = cycle_;
  live_.erase(l.id);
  completed++;
  free_slot(l);
  last_progress_ = cycle_;
}

void Bench::start_load(unsigned pipe, Load &l, bool from_fill) {
  if (l.slot < 0) {
    for (unsigned s = 0; s < LDQ_SLOTS; s++)
      if (!slot_used_[s]) {
        slot_used_[s] = true;
        used_slots_++;
        l.slot = int(s);
        break;
      }
  }
  ready_.erase(l.id);
  live_.insert(l.id);
  l.st = Load::PIPE;
  l.passes++;
  if (l.first_issue == 0) l.first_issue = cycle_;
  l.expect = ref_.dw(l.pa);
  l.cur = Pass{};
  l.cur.ls0 = cycle_;
  l.cur.pipe = pipe;
  l.cur.from_fill = from_fill;
  stage_[pipe][0] = int(l.id);
  PipePorts &p = pp_[pipe];
  *p.ls0_valid = 1;
  *p.ls0_from_fill = from_fill;
  *p.ls0_set = uint8_t((l.va >> 6) & 0xff);
  *p.ls0_bank = uint8_t((l.va >> 3) & 7);
}

// Loads waiting on the beat written in this cycle whose doubleword it carries meet it in LS0,
// the two oldest first
bool Bench::pick_fill(bool used[PIPES]) {
  if (!notice_.valid || notice_.no_data) return false;
  std::vector<unsigned> waiters;
  for (unsigned id : live_) {
    Load &l = loads_[id];
    if (l.st == Load::PARK_FILL && l.wait_id == int(notice_.id) && ((l.va >> 5) & 1) == notice_.beat)
      waiters.push_back(id);
  }
  for (unsigned p = 0, k = 0; p < PIPES && k < waiters.size(); p++) {
    if (used[p]) continue;
    start_load(p, loads_[waiters[k++]], true);
    used[p] = true;
  }
  return true;
}

void Bench::pick_issue() {
  bool used[PIPES] = {false, false};
  for (unsigned p = 0; p < PIPES; p++) {
    if (directed_[p] < 0) continue;
    Load &l = loads_[directed_[p]];
    directed_[p] = -1;
    if (l.st != Load::NEW && l.st != Load::READY) {
      fail("directed issue of load " + std::to_string(l.id) + " that is busy");
      continue;
    }
    if (l.slot < 0 && used_slots_ >= LDQ_SLOTS) {
      fail("directed issue with the LDQ full");
      continue;
    }
    start_load(p, l);
    used[p] = true;
  }
  // No load gets a tag port with a last beat, and a replay into the beat's banks would only lose
  bool beat_data = pick_fill(used);
  bool closed = beat_data && notice_.last;
  for (unsigned p = 0; p < PIPES; p++) {
    if (used[p] || closed) continue;
    for (unsigned id : ready_) {
      Load &l = loads_[id];
      bool loses = beat_data && ((l.va >> 5) & 1) == notice_.beat && !l.expect_miss;
      if ((l.pipe_req < 0 || l.pipe_req == int(p)) && l.not_before <= cycle_ && !loses) {
        start_load(p, l);
        used[p] = true;
        break;
      }
    }
  }
  for (unsigned p = 0; p < PIPES; p++) {
    if (used[p] || closed || newq_.empty()) continue;
    Load &l = loads_[newq_.front()];
    if (used_slots_ >= cfg_.max_loads || l.not_before > cycle_) continue;
    if (l.pipe_req >= 0 && l.pipe_req != int(p)) continue;
    newq_.pop_front();
    start_load(p, l);
    used[p] = true;
  }
}

void Bench::ls3_decide(bool sent[PIPES]) {
  for (unsigned p = 0; p < PIPES; p++) {
    sent[p] = false;
    PipePorts &pp = pp_[p];
    int id = stage_[p][3];
    if (bool(*pp.ls3_valid) != (id >= 0)) {
      fail("pipe " + std::to_string(p) + " o_ls3.valid is " + std::to_string(*pp.ls3_valid) +
           " for a load " + (id >= 0 ? "present" : "absent") + " in LS3");
    }
    if (id < 0) continue;
    Load &l = loads_[id];
    Pass &ps = l.cur;
    ps.granted = *pp.ls3_granted;
    ps.hit = *pp.ls3_hit;
    ps.fill_race = *pp.ls3_fill_race;
    ps.state = *pp.ls3_state;
    if (ps.granted && !ps.hit && !ps.fill_race) {
      *pp.miss_valid = 1;
      *pp.miss_prefetch = 0;
      *pp.miss_line = l.pa >> 6;
      *pp.miss_colour = uint8_t((l.va >> 12) & 3);
      *pp.miss_set = uint8_t((l.va >> 6) & 0xff);
      sent[p] = true;
      ps.miss_sent = true;
    }
  }
}

void Bench::finish_pass(unsigned p, Load &l) {
  const Pass &ps = l.cur;
  l.history.push_back(ps);
  if (trace)
    printf("  [%llu] %s p%u load %u pa %s granted %d hit %d race %d fill %d miss %s id %u\n",
           (unsigned long long)cycle_, ps.miss_sent ? "ls4" : "ls3", p, l.id, hex(l.pa).c_str(), ps.granted,
           ps.hit, ps.fill_race, ps.from_fill, ps.miss_sent ? miss_name(ps.result) : "-", ps.id);
  if (on_ls3) on_ls3(p, l, ps);
}

// Everything but a miss is decided in LS3
void Bench::ls3_result(const bool sent[PIPES]) {
  for (unsigned p = 0; p < PIPES; p++) {
    int id = stage_[p][3];
    if (id < 0 || sent[p]) continue;
    Load &l = loads_[id];
    Pass &ps = l.cur;
    std::string who = "load " + std::to_string(l.id) + " (pa " + hex(l.pa) + ", pipe " + std::to_string(p) + ")";
    if (ps.fill_race) {
      races++;
      set_ready(l);
    } else if (!ps.granted) {
      conflicts++;
      set_ready(l);
    } else {
      hits++;
      if (ps.from_fill) from_fill_hits++;
      uint64_t data = *pp_[p].ls3_data;
      if (ps.state == 0) fail(who + " hit with state I");
      if (data != l.expect)
        fail(who + " hit read " + hex(data) + ", reference " + hex(l.expect) + " (LS0 cycle " +
             std::to_string(ps.ls0) + (ps.from_fill ? ", from the fill beat)" : ")"));
      finish_load(l);
    }
    finish_pass(p, l);
  }
}

// The allocator's outcome for a miss comes in LS4
void Bench::ls4_result() {
  for (unsigned p = 0; p < PIPES; p++)
    if (stage_[p][4] < 0 && *pp_[p].miss_rsp_valid)
      fail("pipe " + std::to_string(p) + " presents a miss outcome with no miss in LS4");
  // Allocations first, so a merge onto the other pipe's allocation finds it
  for (int round = 0; round < 2; round++) {
    for (unsigned p = 0; p < PIPES; p++) {
      int id = stage_[p][4];
      if (id < 0) continue;
      Load &l = loads_[id];
      Pass &ps = l.cur;
      if (round == 0) {
        if (!*pp_[p].miss_rsp_valid) fail("pipe " + std::to_string(p) + " gives no outcome for the miss in LS4");
        ps.result = *pp_[p].miss_result;
        ps.id = *pp_[p].miss_id;
      }
      bool alloc = ps.result == MISS_ALLOC;
      if ((round == 0) != alloc) continue;
      uint64_t line = l.pa >> 6;
      std::string who = "load " + std::to_string(l.id) + " (pa " + hex(l.pa) + ", pipe " +
                        std::to_string(p) + ")";
      misses++;
      unsigned m = ps.id;
      switch (ps.result) {
        case MISS_ALLOC:
          if (load_ids_[m].active)
            fail(who + " ALLOC of MSHR " + std::to_string(m) + " still tracking line " +
                 hex(load_ids_[m].line) + " without its fill_done");
          for (unsigned j = 0; j < MSHRS; j++)
            if (j != m && load_ids_[j].active && load_ids_[j].line == line)
              fail(who + " ALLOC of MSHR " + std::to_string(m) + " while MSHR " +
                   std::to_string(j) + " holds the same line");
          load_ids_[m] = IdTrack{true, line, cycle_};
          handed_[m] = cycle_;
          l.st = Load::PARK_FILL;
          l.wait_id = int(m);
          l.park_cycle = cycle_;
          break;
        case MISS_MERGE:
        case MISS_LINE_BUSY:
          if (load_ids_[m].active && load_ids_[m].line != line) {
            uint64_t last_done = NEVER;
            for (auto &e : fill_done_log)
              if ((e.second & 0xff) == m) last_done = e.first;
            fail(who + " " + miss_name(ps.result) + " on MSHR " + std::to_string(m) +
                 " which a load allocated for another line (load tracker " +
                 (load_ids_[m].active ? hex(load_ids_[m].line) : std::string("idle")) + ", store tracker " +
                 (own_ids_[m].active ? hex(own_ids_[m].line) : std::string("idle")) + ", last fill_done " +
                 (last_done == NEVER ? std::string("never") : std::to_string(last_done)) + ")");
          }
          handed_[m] = cycle_;
          l.st = Load::PARK_FILL;
          l.wait_id = int(m);
          l.park_cycle = cycle_;
          break;
        case MISS_FULL: {
          // A wake in this cycle or the two before counts as seen, as in the LDQ
          fulls++;
          bool seen = false;
          for (uint64_t w : miss_wake_cycles_) seen = seen || w + 2 >= cycle_;
          if (seen) {
            set_ready(l, true);
          } else {
            l.st = Load::PARK_WAKE;
            l.park_cycle = cycle_;
          }
          break;
        }
        case MISS_RETRY:
          retries++;
          set_ready(l, true);
          break;
        default:
          fail(who + " miss answered " + miss_name(ps.result));
          set_ready(l);
      }
      finish_pass(p, l);
    }
  }
}

void Bench::wake_loads() {
  if (ev.fill_done) {
    unsigned m = ev.fill_id;
    // Id 0 also answers stale store-buffer requests with a fill_done of their own, so it can come at
    // any time; checks that need to know which request a fill_done ends skip it then
    bool stale_possible = m == 0 && last_own_zero_ != NEVER && cycle_ <= last_own_zero_ + 8;
    for (auto &s : sb_)
      if (s.st == SbLine::OWN_WAIT && s.mshr == int(m)) stale_possible = stale_possible || m == 0;
    uint64_t grant = l2_->last_grant_cycle(m);
    bool recent = grant != 0 && cycle_ <= grant + 16;
    // After a protocol fault the MSHR's outcome is not defined
    if (ev.fill_error && !(recent && l2_->last_grant_error(m)) && protocol_errs == 0)
      fail("fill_done with error for MSHR " + std::to_string(m) + " but the L2 sent no error");
    if (!ev.fill_error && recent && l2_->last_grant_error(m) && !stale_possible)
      fail("the L2 sent an error to MSHR " + std::to_string(m) + " but fill_done has error=0");
    bool waiter = load_ids_[m].active || own_ids_[m].active;
    for (auto &s : sb_)
      if (s.st == SbLine::OWN_WAIT && s.mshr == int(m)) waiter = true;
    for (unsigned id : live_)
      if (loads_[id].st == Load::PARK_FILL && loads_[id].wait_id == int(m)) waiter = true;
    if (!waiter && m != 0) fail("fill_done for MSHR " + std::to_string(m) + " that nothing waits on");
    std::vector<unsigned> ids(live_.begin(), live_.end());
    for (unsigned id : ids) {
      Load &l = loads_[id];
      if (l.st != Load::PARK_FILL || l.wait_id != int(m)) continue;
      if (l.park_cycle == cycle_) {
        if (!stale_possible)
          fail("fill_done for MSHR " + std::to_string(m) + " in the cycle it was handed to load " +
               std::to_string(l.id));
        continue;
      }
      if (ev.fill_error) {
        l.fault = true;
        finish_load(l);
      } else {
        set_ready(l);
      }
    }
    last_progress_ = cycle_;
  }
  if (ev.miss_wake)
    for (unsigned id : live_) {
      Load &l = loads_[id];
      if (l.st == Load::PARK_WAKE && l.park_cycle < cycle_) set_ready(l, true);
    }
}

// ---------------------------------------------------------------- store buffer

bool Bench::store(uint64_t pa, unsigned size, uint64_t value, int colour) {
  uint64_t line = pa >> 6;
  SbLine *target = sb_find(line);
  if (!target) {
    for (auto &s : sb_)
      if (s.st == SbLine::FREE) {
        s = SbLine{};
        s.st = SbLine::NEED_LOOKUP;
        s.line = line;
        s.colour = colour < 0 ? uint8_t((pa >> 12) & 3) : uint8_t(colour);
        s.alloc_cycle = cycle_;
        s.pause_after = sb_pause_after;
        target = &s;
        break;
      }
  }
  if (!target) return false;
  unsigned bytes = 1u << size;
  unsigned off = unsigned(pa & 63);
  for (unsigned b = 0; b < bytes; b++) {
    target->data[off + b] = uint8_t(value >> (8 * b));
    target->mask |= uint64_t{1} << (off + b);
  }
  return true;
}

SbLine *Bench::sb_find(uint64_t line) {
  for (auto &s : sb_)
    if (s.st != SbLine::FREE && s.line == line) return &s;
  return nullptr;
}

void Bench::sb_resume(uint64_t line) {
  if (SbLine *s = sb_find(line)) {
    s->paused = false;
    s->pause_after = -1;
  }
}

bool Bench::sb_empty() const {
  for (auto &s : sb_)
    if (s.st != SbLine::FREE) return false;
  return true;
}

void Bench::sb_drive() {
  Vgl_dc_cluster_tb *t = top_.get();

  // Pins
  uint16_t pin_valid = 0;
  uint64_t pin_set[2] = {0, 0};
  uint32_t pin_way = 0;
  for (unsigned i = 0; i < SBUF_LINES; i++) {
    SbLine &s = sb_[i];
    // A line held in E or M, or in S while its Upgrade is not yet taken
    if (s.st != SbLine::OWNED && !(s.st == SbLine::NEED_OWN && s.upgrade)) continue;
    pin_valid |= uint16_t(1u << i);
    pin_set[i / 8] |= uint64_t(s.set()) << (8 * (i % 8));
    pin_way |= uint32_t(s.way) << (2 * i);
  }
  t->i_pin_valid = pin_valid;
  set_wide(t->i_pin_set, pin_set, 2);
  t->i_pin_way = pin_way;

  // Lookup: lines already started first, then the oldest new line
  unsigned active = 0;
  for (auto &s : sb_)
    if (s.st != SbLine::FREE && s.started) active++;
  lookup_line_ = -1;
  for (unsigned k = 0; k < SBUF_LINES && lookup_line_ < 0; k++) {
    unsigned i = (sb_rr_ + k) % SBUF_LINES;
    if (sb_[i].st == SbLine::NEED_LOOKUP && sb_[i].started) lookup_line_ = int(i);
  }
  if (lookup_line_ < 0 && active < cfg_.sb_active) {
    uint64_t oldest = NEVER;
    for (unsigned i = 0; i < SBUF_LINES; i++)
      if (sb_[i].st == SbLine::NEED_LOOKUP && !sb_[i].started && sb_[i].alloc_cycle < oldest) {
        oldest = sb_[i].alloc_cycle;
        lookup_line_ = int(i);
      }
  }
  if (lookup_line_ >= 0) {
    SbLine &s = sb_[lookup_line_];
    t->i_drain_lookup_valid = 1;
    t->i_drain_lookup_line = s.line;
    t->i_drain_lookup_colour = s.colour;
  }

  // Ownership request, held until taken. The exploration option own_timeout withdraws a request
  // that waited too long and looks the line up again; the suite never sets it
  if (own_line_ >= 0 && sb_[own_line_].st != SbLine::NEED_OWN) own_line_ = -1;
  if (own_timeout > 0 && own_line_ >= 0 && cycle_ - sb_[own_line_].need_own_since > own_timeout) {
    sb_[own_line_].st = SbLine::NEED_LOOKUP;
    own_line_ = -1;
  }
  for (auto &s : sb_)
    if (s.st != SbLine::NEED_OWN) s.need_own_since = cycle_;
  if (own_line_ < 0 && sb_show_next) {
    // Only the line shown as the next one in the cycle before moves onto the port
    if (own_shown_ >= 0 && sb_[own_shown_].st == SbLine::NEED_OWN) {
      own_line_ = own_shown_;
      own_on_port_since_ = cycle_;
    }
  } else if (own_line_ < 0 && cycle_ >= sb_own_not_before) {
    for (unsigned k = 0; k < SBUF_LINES; k++) {
      unsigned i = (sb_rr_ + k) % SBUF_LINES;
      if (sb_[i].st == SbLine::NEED_OWN) {
        own_line_ = int(i);
        break;
      }
    }
  }
  if (own_line_ >= 0) {
    SbLine &s = sb_[own_line_];
    t->i_own_valid = 1;
    t->i_own_line = s.line;
    t->i_own_colour = s.colour;
    t->i_own_upgrade = s.upgrade;
    t->i_own_way = uint8_t(s.way);
    // The allocator decides from its copy of last cycle's request, so it is told when the
    // request on the port is still that one
    t->i_own_held = own_line_ == own_shown_;
  }

  // Line shown after the request on the port
  own_next_ = -1;
  if (sb_show_next && cycle_ >= sb_own_not_before)
    for (unsigned k = 0; k < SBUF_LINES; k++) {
      unsigned i = (sb_rr_ + k) % SBUF_LINES;
      if (int(i) != own_line_ && sb_[i].st == SbLine::NEED_OWN) {
        own_next_ = int(i);
        break;
      }
    }
  if (own_next_ >= 0) {
    SbLine &s = sb_[own_next_];
    t->i_own_next_valid = 1;
    t->i_own_next_line = s.line;
    t->i_own_next_colour = s.colour;
    t->i_own_next_upgrade = s.upgrade;
    t->i_own_next_way = uint8_t(s.way);
  }
  sb_rr_ = (sb_rr_ + 1) % SBUF_LINES;

  // Bank operation
  bank_line_ = -1;
  for (unsigned k = 0; k < SBUF_LINES && bank_line_ < 0; k++) {
    unsigned i = (sb_bank_rr_ + k) % SBUF_LINES;
    SbLine &s = sb_[i];
    if (s.st != SbLine::OWNED || s.paused || s.mask == 0 || s.rd_pending) continue;
    bank_line_ = int(i);
  }
  if (bank_line_ >= 0) {
    SbLine &s = sb_[bank_line_];
    unsigned dw = 0;
    if (s.rd_valid) {
      dw = unsigned(s.rd_dw);
    } else {
      for (unsigned k = 0; k < 8; k++) {
        unsigned d = (s.dw_ptr + k) % 8;
        if ((s.mask >> (d * 8)) & 0xff) {
          dw = d;
          break;
        }
      }
    }
    uint8_t m = uint8_t(s.mask >> (dw * 8));
    uint64_t value = 0;
    for (unsigned b = 0; b < 8; b++) value |= uint64_t(s.data[dw * 8 + b]) << (8 * b);
    uint64_t bytes = 0;
    for (unsigned b = 0; b < 8; b++)
      if (m >> b & 1) bytes |= uint64_t{0xff} << (8 * b);
    bank_dw_ = dw;
    bank_mask_ = m;
    if (m == 0xff || s.rd_valid) {
      bank_write_ = true;
      bank_wdata_ = s.rd_valid ? ((s.rd_data & ~bytes) | (value & bytes)) : value;
    } else {
      bank_write_ = false;
      bank_wdata_ = 0;
    }
    t->i_drain_bank_valid = 1;
    t->i_drain_bank_write = bank_write_;
    t->i_drain_bank_set = uint8_t(s.set());
    t->i_drain_bank_way = uint8_t(s.way);
    t->i_drain_bank_bank = uint8_t(dw);
    t->i_drain_bank_wdata = bank_wdata_;
  }

  // Urgency by occupancy or age
  unsigned count = 0;
  uint64_t oldest = NEVER;
  for (auto &s : sb_)
    if (s.st != SbLine::FREE) {
      count++;
      oldest = std::min(oldest, s.alloc_cycle);
    }
  bool urgent = count >= 12 || (oldest != NEVER && cycle_ - oldest >= 64);
  if (sb_urgent >= 0) urgent = sb_urgent;
  t->i_drain_bank_urgent = urgent;
}

void Bench::sb_own_accept() {
  Vgl_dc_cluster_tb *t = top_.get();
  // The allocator keeps the request on the port while it is not taken, else the next line
  int registered = (own_line_ >= 0 && !t->o_own_ready) ? own_line_ : own_next_;
  if (registered >= 0 && registered != own_shown_) own_registered_log.push_back({cycle_, sb_[registered].line});
  own_shown_ = registered;

  // Ownership request taken
  if (own_line_ >= 0 && t->o_own_ready) {
    SbLine &s = sb_[own_line_];
    unsigned id = t->o_own_mshr_id;
    s.st = SbLine::OWN_WAIT;
    s.mshr = int(id);
    s.own_cycle = cycle_;
    own_ids_[id] = IdTrack{true, s.line, cycle_};
    own_log.push_back({cycle_, id});
    if (sb_show_next && own_on_port_since_ == cycle_) own_first_cycle_takes++;
    if (id == 0) last_own_zero_ = cycle_;
    own_line_ = -1;
    last_progress_ = cycle_;
  }

}

void Bench::sb_sample() {
  Vgl_dc_cluster_tb *t = top_.get();

  // Read data of last cycle's read
  if (rd_wait_line_ >= 0) {
    SbLine &s = sb_[rd_wait_line_];
    if (!t->o_drain_rdata_valid) fail("drain read granted without read data in the next cycle");
    if (s.st == SbLine::OWNED && s.rd_pending) {
      s.rd_pending = false;
      s.rd_valid = true;
      s.rd_dw = int(rd_wait_dw_);
      s.rd_data = t->o_drain_rdata;
      uint64_t want = ref_.dw((s.line << 6) | (rd_wait_dw_ << 3));
      if (!s.left_seen && s.rd_data != want)
        fail("drain read of line " + hex(s.line) + " dw " + std::to_string(rd_wait_dw_) + " gave " +
             hex(s.rd_data) + ", reference " + hex(want));
    } else {
      s.rd_pending = false;
    }
    rd_wait_line_ = -1;
  } else if (t->o_drain_rdata_valid) {
    fail("drain read data without a read");
  }

  // Lookup grant and response
  if (lookup_line_ >= 0 && t->o_drain_lookup_grant) {
    SbLine &s = sb_[lookup_line_];
    s.st = SbLine::LOOKUP;
    s.started = true;
    s.lookup_cycle = cycle_;
    s.left_ways = 0;
    lookup_log.push_back({cycle_, s.line});
    lookup_waits_.push_back({cycle_ + 2, unsigned(lookup_line_)});
  } else if (lookup_line_ < 0 && t->o_drain_lookup_grant) {
    fail("drain lookup grant without a lookup");
  }
  bool due = !lookup_waits_.empty() && lookup_waits_.front().due == cycle_;
  if (bool(t->o_drain_lookup_rsp_valid) != due)
    fail(std::string("drain lookup response ") + (due ? "missing two cycles after its grant" : "without a lookup"));
  if (due) {
    SbLine &s = sb_[lookup_waits_.front().line];
    lookup_waits_.pop_front();
    if (s.st == SbLine::LOOKUP) {
      bool hit = t->o_drain_lookup_rsp_hit;
      unsigned way = t->o_drain_lookup_rsp_way;
      unsigned st = t->o_drain_lookup_rsp_state;
      if (hit && st == 0) fail("drain lookup hit with state I");
      if (hit && (s.left_ways >> way & 1)) {
        s.st = SbLine::NEED_LOOKUP;
      } else if (hit && st >= 2) {
        s.st = SbLine::OWNED;
        s.way = way;
        s.pinned_since = cycle_ + 1;
        s.left_seen = false;
        s.rd_valid = false;
        s.rd_pending = false;
      } else if (hit) {
        s.st = SbLine::NEED_OWN;
        s.upgrade = true;
        s.way = way;
      } else {
        s.st = SbLine::NEED_OWN;
        s.upgrade = false;
        s.way = 0;
      }
    }
  }

  // A line leaving in this cycle explains a refused write in this cycle
  if (ev.line_left)
    for (auto &s : sb_)
      if (s.st == SbLine::OWNED && s.set() == ev.left_set && s.way == ev.left_way) s.left_seen = true;

  // Bank operation outcome
  if (bank_line_ >= 0) {
    SbLine &s = sb_[bank_line_];
    bool grant = t->o_drain_bank_grant;
    bool ok = t->o_drain_bank_wr_ok;
    if (ok && !(grant && bank_write_)) fail("o_drain_bank_wr_ok without a granted write");
    ev.wr_ok = ok;
    if (grant && bank_write_) {
      uint64_t pa = (s.line << 6) | (bank_dw_ << 3);
      if (ok) {
        if (trace)
          printf("  [%llu] store bytes %s mask %02x data %s\n", (unsigned long long)cycle_, hex(pa).c_str(),
                 bank_mask_, hex(bank_wdata_).c_str());
        ref_.write_dw(pa, bank_wdata_, bank_mask_);
        s.mask &= ~(uint64_t(bank_mask_) << (bank_dw_ * 8));
        s.rd_valid = false;
        s.writes++;
        s.dw_ptr = (bank_dw_ + 1) % 8;
        sb_writes_ok++;
        last_progress_ = cycle_;
        if (s.pause_after >= 0 && int(s.writes) >= s.pause_after) s.paused = true;
        if (s.mask == 0) s = SbLine{};
      } else {
        sb_writes_refused++;
        bool reason = s.left_seen || l2_->snoop_active_on_set(s.set(), 16);
        // line_left of an eviction can trail the state change by a few cycles
        if (!reason) unexplained_.push_back({s.line, s.set(), s.way, cycle_});
        s.st = SbLine::NEED_LOOKUP;
        s.rd_valid = false;
      }
    } else if (grant) {
      s.rd_pending = true;
      rd_wait_line_ = bank_line_;
      rd_wait_dw_ = bank_dw_;
    } else {
      if (!s.rd_valid) s.dw_ptr = (bank_dw_ + 1) % 8;
    }
    sb_bank_rr_ = (unsigned(bank_line_) + 1) % SBUF_LINES;
  } else if (t->o_drain_bank_grant) {
    fail("drain bank grant without a request");
  }

  // A refused write needs a snoop or a line_left soon after
  for (size_t i = 0; i < unexplained_.size();) {
    Refused &r = unexplained_[i];
    if (ev.line_left && ev.left_set == r.set && ev.left_way == r.way) {
      unexplained_.erase(unexplained_.begin() + long(i));
      continue;
    }
    if (cycle_ >= r.cycle + REFUSE_SETTLE) {
      fail("drain write to line " + hex(r.line) + " refused at cycle " + std::to_string(r.cycle) +
           " while the line was E/M and pinned, with no snoop and no line_left");
      unexplained_.erase(unexplained_.begin() + long(i));
      continue;
    }
    i++;
  }

  // Lines leaving the cache
  if (ev.line_left) {
    for (auto &s : sb_) {
      if (s.set() != ev.left_set) continue;
      if (s.st == SbLine::LOOKUP) s.left_ways |= uint8_t(1u << ev.left_way);
      if (s.st != SbLine::OWNED || s.way != ev.left_way) continue;
      s.left_seen = true;
      // The victim may have been chosen just before the pin took effect
      if (cycle_ >= s.pinned_since + PIN_SETTLE && ev.left_line == s.line) {
        uint64_t inv = l2_->last_invalidate(s.line);
        if (inv == NEVER || inv + 200 < cycle_)
          fail("pinned line " + hex(s.line) + " way " + std::to_string(s.way) +
               " left the cache without a snoop");
      }
      if (!sb_ignore_line_left) {
        s.st = SbLine::NEED_LOOKUP;
        s.rd_valid = false;
      }
    }
  }

  // Ownership completions
  if (ev.fill_done) {
    for (auto &s : sb_) {
      if (s.st != SbLine::OWN_WAIT || s.mshr != int(ev.fill_id)) continue;
      // Several stale requests share id 0, so a fill_done in the accept cycle
      // belongs to an earlier one
      if (s.own_cycle == cycle_) continue;
      if (ev.fill_error) {
        s = SbLine{};
      } else {
        s.st = SbLine::NEED_LOOKUP;
      }
    }
  }
}

// ---------------------------------------------------------------- link

void Bench::drive_link() {
  Vgl_dc_cluster_tb *t = top_.get();
  const L2Out &o = l2_->out();
  t->i_l2_req_credit = o.req_credit;
  t->i_l2_rsp_valid = o.rsp_valid;
  t->i_l2_rsp_op = o.rsp_op;
  t->i_l2_rsp_id = o.rsp_id;
  t->i_l2_rsp_state = o.rsp_state;
  t->i_l2_rsp_error = o.rsp_error;
  t->i_l2_rsp_beat = o.rsp_beat;
  set_wide(t->i_l2_rsp_data, o.rsp_data, 4);
  t->i_l2_snp_valid = o.snp_valid;
  t->i_l2_snp_op = o.snp_op;
  t->i_l2_snp_id = o.snp_id;
  t->i_l2_snp_line = o.snp_line;
  t->i_l2_snp_colour = o.snp_colour;
  t->i_l2_dat_wb_credit = o.dat_wb_credit;
  t->i_l2_dat_snp_credit = o.dat_snp_credit;
}

void Bench::sample_link(L2In &in) {
  Vgl_dc_cluster_tb *t = top_.get();
  in.req_valid = t->o_l2_req_valid;
  in.req_op = t->o_l2_req_op;
  in.req_id = t->o_l2_req_id;
  in.req_addr = t->o_l2_req_addr;
  in.req_colour = t->o_l2_req_colour;
  in.rsp_credit = t->o_l2_rsp_credit;
  in.snp_credit = t->o_l2_snp_credit;
  in.dat_valid = t->o_l2_dat_valid;
  in.dat_op = t->o_l2_dat_op;
  in.dat_id = t->o_l2_dat_id;
  in.dat_state = t->o_l2_dat_state;
  in.dat_beat = t->o_l2_dat_beat;
  get_wide(t->o_l2_dat_data, in.dat_data, 4);
  // Shadow of the L1's lines: a read for a line still held would install a second copy
  const L2Out &o = l2_->out();
  // (keyed by line and colour, since a copy under another colour is the L2's to snoop out)
  if (o.rsp_valid && o.rsp_op == RSP_GRANT_DATA && o.rsp_beat && !o.rsp_error && o.rsp_id < MSHRS)
    l1_lines_[req_line_[o.rsp_id] << 2 | req_colour_[o.rsp_id]] = cycle_;
  if (ev.line_left) l1_lines_.erase(ev.left_line << 2 | (ev.left_set >> 6));
  // An error on the grant of a ReadUnique or Upgrade is logged as imprecise
  if (o.rsp_valid && o.rsp_error && o.rsp_id < MSHRS &&
      (o.rsp_op == RSP_GRANT || (o.rsp_op == RSP_GRANT_DATA && o.rsp_beat)) &&
      (req_op_[o.rsp_id] == REQ_RU || req_op_[o.rsp_id] == REQ_UPG))
    err_expected_.push_back({req_line_[o.rsp_id] << 6, req_op_[o.rsp_id]});
  if (in.req_valid && in.req_id < MSHRS && in.req_op <= REQ_UPG) {
    req_line_[in.req_id] = in.req_addr >> 6;
    req_op_[in.req_id] = in.req_op;
    req_colour_[in.req_id] = in.req_colour;
    if (in.req_op != REQ_UPG)
      dup_checks_.push_back({cycle_ + 6, (in.req_addr >> 6) << 2 | in.req_colour | uint64_t(in.req_op) << 62});
  }
  while (!dup_checks_.empty() && dup_checks_.front().first <= cycle_) {
    // A grant at or after the request is the request's own, which a short L2 latency can bring in
    // before the check is due
    uint64_t key = dup_checks_.front().second & ~(uint64_t{3} << 62);
    auto held = l1_lines_.find(key);
    if (held != l1_lines_.end() && held->second + 6 < dup_checks_.front().first)
      fail(std::string(req_name(unsigned(dup_checks_.front().second >> 62))) + " for line " + hex(key >> 2) +
           " while the L1 still holds it (no line_left since its fill)");
    dup_checks_.pop_front();
  }
  if (in.rsp_credit) rsp_credits_seen++;
  if (in.snp_credit) snp_credits_seen++;
  if (in.req_valid || in.dat_valid || l2_->out().rsp_valid || l2_->out().snp_valid) last_progress_ = cycle_;
  if (in.req_valid && in.req_op != REQ_ACK && in.req_op != REQ_WB && !alias_mode &&
      in.req_colour != ((in.req_addr >> 12) & 3))
    fail(std::string(req_name(in.req_op)) + " for " + hex(in.req_addr) + " carries colour " +
         std::to_string(in.req_colour) + " (identity translation gives " +
         std::to_string((in.req_addr >> 12) & 3) + ")");
}

// ---------------------------------------------------------------- cycle

void Bench::drive_idle() {
  Vgl_dc_cluster_tb *t = top_.get();
  for (auto &p : pp_) {
    *p.ls0_valid = 0;
    *p.ls0_from_fill = 0;
    *p.ls0_set = 0;
    *p.ls0_bank = 0;
    *p.ls2_valid = 0;
    *p.ls2_prefetch = 0;
    *p.ls2_ldq_idx = 0;
    *p.ls2_size = 0;
    *p.ls2_va = 0;
    *p.ls2_pa = 0;
    *p.miss_valid = 0;
    *p.miss_prefetch = 0;
    *p.miss_colour = 0;
    *p.miss_set = 0;
    *p.miss_line = 0;
  }
  t->i_drain_lookup_valid = 0;
  t->i_drain_lookup_line = 0;
  t->i_drain_lookup_colour = 0;
  t->i_drain_bank_valid = 0;
  t->i_drain_bank_write = 0;
  t->i_drain_bank_urgent = 0;
  t->i_drain_bank_set = 0;
  t->i_drain_bank_way = 0;
  t->i_drain_bank_bank = 0;
  t->i_drain_bank_wdata = 0;
  t->i_pin_valid = 0;
  t->i_pin_way = 0;
  uint64_t zero[2] = {0, 0};
  set_wide(t->i_pin_set, zero, 2);
  t->i_own_valid = 0;
  t->i_own_line = 0;
  t->i_own_colour = 0;
  t->i_own_upgrade = 0;
  t->i_own_way = 0;
  t->i_own_held = 0;
  t->i_own_next_valid = 0;
  t->i_own_next_line = 0;
  t->i_own_next_colour = 0;
  t->i_own_next_upgrade = 0;
  t->i_own_next_way = 0;
}

void Bench::step() {
  Vgl_dc_cluster_tb *t = top_.get();
  t->i_clk = 0;
  t->i_rst_n = rst_ ? 0 : 1;
  drive_idle();
  drive_link();
  ev = Events{};

  if (rst_) {
    if (reset_offers_) {
      for (unsigned p = 0; p < PIPES; p++) {
        *pp_[p].ls0_valid = 1;
        *pp_[p].ls0_set = uint8_t(rng_());
        *pp_[p].ls0_bank = uint8_t(rng_() & 7);
        *pp_[p].ls2_valid = 1;
        *pp_[p].ls2_pa = rng_() & 0xffffffc0ull;
        *pp_[p].ls2_va = *pp_[p].ls2_pa;
        *pp_[p].ls2_size = 3;
        *pp_[p].miss_valid = 1;
        *pp_[p].miss_line = rng_() & 0x3ffffff;
      }
      t->i_drain_lookup_valid = 1;
      t->i_drain_lookup_line = rng_() & 0x3ffffff;
      t->i_drain_bank_valid = 1;
      t->i_drain_bank_write = 1;
      t->i_own_valid = 1;
      t->i_own_line = rng_() & 0x3ffffff;
      t->i_own_held = 1;
    }
    eval();
    if (rst_cycles_ >= 1) {
      struct {
        const char *name;
        unsigned value;
      } outs[] = {
          {"o_own_ready", t->o_own_ready},
          {"o_drain_lookup_grant", t->o_drain_lookup_grant},
          {"o_drain_lookup_rsp_valid", t->o_drain_lookup_rsp_valid},
          {"o_drain_bank_grant", t->o_drain_bank_grant},
          {"o_drain_bank_wr_ok", t->o_drain_bank_wr_ok},
          {"o_drain_rdata_valid", t->o_drain_rdata_valid},
          {"o_fill_done.valid", t->o_fill_done_valid},
          {"o_line_left.valid", t->o_line_left_valid},
          {"o_err_valid", t->o_err_valid},
          {"o_ls3[0].valid", t->o_ls3_valid_0},
          {"o_ls3[1].valid", t->o_ls3_valid_1},
          {"o_l2_req_valid", t->o_l2_req_valid},
          {"o_l2_dat_valid", t->o_l2_dat_valid},
          {"o_l2_rsp_credit", t->o_l2_rsp_credit},
          {"o_l2_snp_credit", t->o_l2_snp_credit},
      };
      for (auto &o : outs)
        if (o.value) fail(std::string(o.name) + " high in reset");
      for (unsigned p = 0; p < PIPES; p++) {
        unsigned r = *pp_[p].miss_result;
        if (r == MISS_ALLOC || r == MISS_MERGE || r == MISS_LINE_BUSY)
          fail("pipe " + std::to_string(p) + " miss answered " + miss_name(r) + " in reset");
      }
    }
    rst_cycles_++;
    L2In idle;
    l2_->clock(idle);
    ctx_->timeInc(1);
    t->i_clk = 1;
    eval();
    ctx_->timeInc(1);
    cycle_++;
    if (ctx_->gotError() && rst_cycles_ > 1) fail("RTL assertion failed in reset (see the %Error line above)");
    ctx_->gotError(false);
    return;
  }

  pick_issue();
  for (unsigned p = 0; p < PIPES; p++) {
    int id = stage_[p][2];
    if (id < 0) continue;
    Load &l = loads_[id];
    PipePorts &pp = pp_[p];
    *pp.ls2_valid = 1;
    *pp.ls2_ldq_idx = uint8_t(l.slot);
    *pp.ls2_va = l.va;
    *pp.ls2_pa = l.pa;
    *pp.ls2_size = uint8_t(l.size);
  }
  sb_drive();
  eval();
  bool sent[PIPES];
  ls3_decide(sent);
  eval();

  ev.fill_done = t->o_fill_done_valid;
  ev.fill_id = t->o_fill_done_id;
  ev.fill_error = t->o_fill_done_error;
  ev.miss_wake = t->o_miss_wake;
  ev.line_left = t->o_line_left_valid;
  ev.left_line = t->o_line_left_line;
  ev.left_set = t->o_line_left_set;
  ev.left_way = t->o_line_left_way;
  ev.err = t->o_err_valid;
  ev.err_addr = t->o_err_addr;
  ev.err_op = t->o_err_op;
  if (ev.miss_wake) {
    miss_wake_cycles_.push_back(cycle_);
    miss_wake_log.push_back(cycle_);
  }
  while (miss_wake_cycles_.size() > 3) miss_wake_cycles_.pop_front();
  if (ev.fill_done) fill_done_log.push_back({cycle_, ev.fill_id | (ev.fill_error ? 0x100u : 0u)});
  if (trace && ev.fill_done) printf("  [%llu] fill_done %u error %d\n", (unsigned long long)cycle_, ev.fill_id, ev.fill_error);
  if (trace && ev.line_left)
    printf("  [%llu] line_left %s set %u way %u\n", (unsigned long long)cycle_, hex(ev.left_line).c_str(), ev.left_set, ev.left_way);
  if (trace && t->o_own_ready && t->i_own_valid)
    printf("  [%llu] own %s upgrade %d -> mshr %u\n", (unsigned long long)cycle_, hex(t->i_own_line).c_str(), t->i_own_upgrade, t->o_own_mshr_id);
  if (trace && t->o_l2_req_valid)
    printf("  [%llu] link req %s id %u addr %s\n", (unsigned long long)cycle_, req_name(t->o_l2_req_op), t->o_l2_req_id, hex(t->o_l2_req_addr).c_str());
  if (trace && t->i_l2_rsp_valid)
    printf("  [%llu] link rsp op %u id %u beat %u err %u\n", (unsigned long long)cycle_, t->i_l2_rsp_op, t->i_l2_rsp_id, t->i_l2_rsp_beat, t->i_l2_rsp_error);
  if (trace && t->i_l2_snp_valid)
    printf("  [%llu] link snoop op %u id %u line %s\n", (unsigned long long)cycle_, t->i_l2_snp_op, t->i_l2_snp_id, hex(t->i_l2_snp_line).c_str());
  if (trace && t->o_l2_dat_valid)
    printf("  [%llu] link dat op %u id %u state %u beat %u\n", (unsigned long long)cycle_, t->o_l2_dat_op, t->o_l2_dat_id, t->o_l2_dat_state, t->o_l2_dat_beat);
  if (trace && t->i_drain_bank_valid && t->o_drain_bank_grant)
    printf("  [%llu] drain %s set %u way %u bank %u ok %d\n", (unsigned long long)cycle_, t->i_drain_bank_write ? "write" : "read", t->i_drain_bank_set, t->i_drain_bank_way, t->i_drain_bank_bank, t->o_drain_bank_wr_ok);
  if (trace && t->o_drain_lookup_rsp_valid)
    printf("  [%llu] lookup rsp hit %d way %u state %u\n", (unsigned long long)cycle_, t->o_drain_lookup_rsp_hit, t->o_drain_lookup_rsp_way, t->o_drain_lookup_rsp_state);
  if (ev.line_left) line_left_log.push_back({ev.left_line, ev.left_way});
  if (ev.err) err_log.push_back({ev.err_addr, ev.err_op});
  if (t->o_mshr_protocol_err && allow_protocol_err) protocol_errs++;
  else if (t->o_mshr_protocol_err) fail("gl_mshr o_protocol_err");
  if (t->o_l2if_protocol_err) fail("gl_l2if o_protocol_err");
  if (t->o_busy_count > MSHRS) fail("o_busy_count above 16");

  sb_own_accept();
  ls3_result(sent);
  ls4_result();
  wake_loads();
  sb_sample();
  if (ev.fill_done) {
    if (load_ids_[ev.fill_id].since < cycle_) load_ids_[ev.fill_id].active = false;
    if (own_ids_[ev.fill_id].since < cycle_) own_ids_[ev.fill_id].active = false;
  }

  if (t->o_fill_next_valid)
    fill_next_log.push_back({cycle_, t->o_fill_next_mshr_id | (t->o_fill_next_beat << 8) | (t->o_fill_next_last << 9)});
  notice_.valid = t->o_fill_next_valid;
  notice_.id = t->o_fill_next_mshr_id;
  notice_.beat = t->o_fill_next_beat;
  notice_.last = t->o_fill_next_last;
  notice_.no_data = t->o_fill_next_no_data;

  L2In in;
  sample_link(in);
  l2_->clock(in);
  check_watchdogs();

  ctx_->timeInc(1);
  t->i_clk = 1;
  eval();
  ctx_->timeInc(1);
  cycle_++;
  if (ctx_->gotError()) {
    // o_protocol_err is registered at the edge where gl_mshr's assertion on it fires
    if (!(allow_protocol_err && t->o_mshr_protocol_err)) fail("RTL assertion failed (see the %Error line above)");
    ctx_->gotError(false);
  }
  for (unsigned p = 0; p < PIPES; p++) {
    int ls3 = stage_[p][3];
    stage_[p][4] = (ls3 >= 0 && loads_[ls3].st == Load::PIPE && loads_[ls3].cur.miss_sent) ? ls3 : -1;
    stage_[p][3] = stage_[p][2];
    stage_[p][2] = stage_[p][1];
    stage_[p][1] = stage_[p][0];
    stage_[p][0] = -1;
  }
}

void Bench::check_watchdogs() {
  static const char *names[] = {"NEW", "PIPE", "PARK_FILL", "PARK_WAKE", "READY", "DONE"};
  for (unsigned id : live_) {
    Load &l = loads_[id];
    if (cycle_ - l.first_issue != cfg_.load_timeout) continue;
    fail("load " + std::to_string(l.id) + " (pa " + hex(l.pa) + ") not done after " +
         std::to_string(cfg_.load_timeout) + " cycles, state " + names[l.st] + " wait id " +
         std::to_string(l.wait_id) + ", passes " + std::to_string(l.passes));
  }
  bool pending = !loads_done() || !sb_empty() || !l2_->idle();
  if (!pending) {
    last_progress_ = cycle_;
  } else if (cycle_ - last_progress_ == cfg_.stall_limit) {
    std::ostringstream os;
    os << "no progress for " << cfg_.stall_limit << " cycles (deadlock)\n" << l2_->describe();
    for (unsigned i = 0; i < SBUF_LINES; i++)
      if (sb_[i].st != SbLine::FREE)
        os << "  sbuf " << i << " line " << hex(sb_[i].line) << " state " << int(sb_[i].st) << " mshr "
           << sb_[i].mshr << " mask " << hex(sb_[i].mask) << "\n";
    fail(os.str());
  }
}

bool Bench::run(uint64_t cycles) {
  for (uint64_t i = 0; i < cycles && !failed(); i++) step();
  return !failed();
}

bool Bench::run_until(const std::function<bool()> &cond, uint64_t max_cycles, const std::string &what) {
  for (uint64_t i = 0; i < max_cycles; i++) {
    if (failed()) return false;
    if (cond()) return true;
    step();
  }
  if (cond() && !failed()) return true;
  fail("timed out after " + std::to_string(max_cycles) + " cycles waiting for " + what);
  return false;
}

bool Bench::quiesce(uint64_t max_cycles) {
  l2_->stop_agent();
  return run_until([this] { return loads_done() && sb_empty() && l2_->idle(); }, max_cycles,
                   "loads, store buffer and link to go idle");
}

bool Bench::final_check(uint64_t max_cycles) {
  if (!quiesce(max_cycles)) return false;
  l2_->start_final_flush();
  if (!run_until([this] { return l2_->idle(); }, max_cycles, "final snoop flush")) return false;
  run(4);
  if (top_->o_busy_count != 0) fail("o_busy_count " + std::to_string(top_->o_busy_count) + " when idle");
  std::vector<uint64_t> keys = ref_.keys();
  for (uint64_t k : l2_->memory().keys()) keys.push_back(k);
  std::sort(keys.begin(), keys.end());
  keys.erase(std::unique(keys.begin(), keys.end()), keys.end());
  unsigned bad = 0;
  for (uint64_t k : keys) {
    Line &r = ref_.line(k);
    Line &m = l2_->memory().line(k);
    if (r != m && bad++ < 4) {
      unsigned b = 0;
      while (r[b] == m[b]) b++;
      fail("final memory of line " + hex(k) + " byte " + std::to_string(b) + " is " + hex(m[b]) +
           ", reference " + hex(r[b]));
    }
  }
  auto expected = err_expected_;
  auto seen = err_log;
  std::sort(expected.begin(), expected.end());
  std::sort(seen.begin(), seen.end());
  if (expected != seen) {
    std::ostringstream os;
    os << "imprecise errors: expected";
    for (auto &e : expected) os << " (" << hex(e.first) << ", " << req_name(e.second) << ")";
    os << ", seen";
    for (auto &e : seen) os << " (" << hex(e.first) << ", " << req_name(e.second) << ")";
    fail(os.str());
  }
  return !failed();
}

void Bench::reset(unsigned cycles, bool offers) {
  rst_ = true;
  rst_cycles_ = 0;
  reset_offers_ = offers;
  l2_->set_reset(true);
  for (auto &l : loads_)
    if (l.st != Load::DONE) {
      l.st = Load::DONE;
      l.dropped = true;
      free_slot(l);
    }
  live_.clear();
  err_expected_.clear();
  err_log.clear();
  newq_.clear();
  ready_.clear();
  for (auto &s : stage_)
    for (int &x : s) x = -1;
  directed_[0] = directed_[1] = -1;
  notice_ = Notice{};
  miss_wake_cycles_.clear();
  for (auto &s : sb_) s = SbLine{};
  lookup_waits_.clear();
  unexplained_.clear();
  l1_lines_.clear();
  dup_checks_.clear();
  own_line_ = own_shown_ = own_next_ = lookup_line_ = bank_line_ = rd_wait_line_ = -1;
  for (auto &x : load_ids_) x = IdTrack{};
  for (auto &x : own_ids_) x = IdTrack{};
  for (unsigned i = 0; i < cycles; i++) step();
  ref_.copy_from(l2_->memory());
  rst_ = false;
  l2_->set_reset(false);
  rsp_credits_seen = snp_credits_seen = 0;
  last_progress_ = cycle_;
}

}  // namespace dcu
