// Cache-cluster unit tests; one test per run, selected by name
#include <algorithm>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <functional>
#include <map>
#include <set>
#include <algorithm>
#include <string>

#include "dc_bench.h"

using namespace dcu;

namespace {

constexpr uint64_t BASE = 0x10000000ull;

uint64_t pa_of(unsigned set, unsigned tag, unsigned dw = 0) {
  return BASE + (uint64_t(tag) << 14) + (uint64_t(set) << 6) + (uint64_t(dw) << 3);
}
uint64_t line_of(uint64_t pa) { return pa >> 6; }

std::string hex(uint64_t v) {
  char buf[32];
  snprintf(buf, sizeof buf, "0x%llx", (unsigned long long)v);
  return buf;
}

struct Ctx {
  int argc;
  char **argv;
  uint64_t seed;
};

// Issue in the next cycle on a given pipe
unsigned issue(Bench &b, unsigned pipe, uint64_t va, unsigned size = 3) {
  unsigned id = b.load(va, size, int(pipe), false);
  b.issue_now(pipe, id);
  return id;
}

bool wait_load(Bench &b, unsigned id, uint64_t max = 2000) {
  return b.run_until([&] { return b.ld(id).st == Load::DONE; }, max, "load " + std::to_string(id));
}

bool check(Bench &b, bool cond, const std::string &what) {
  if (!cond) b.fail(what);
  return cond;
}

// Bring lines into the cache through misses
bool preload(Bench &b, const std::vector<uint64_t> &pas) {
  for (uint64_t pa : pas) b.load(pa);
  return b.run_until([&] { return b.loads_done(); }, 20000, "preload");
}

std::string pass_text(const Pass &p) {
  char buf[160];
  snprintf(buf, sizeof buf, "ls0 %llu pipe %u granted %d hit %d fill_race %d miss %s id %u",
           (unsigned long long)p.ls0, p.pipe, p.granted, p.hit, p.fill_race,
           p.miss_sent ? miss_name(p.result) : "-", p.id);
  return buf;
}

// ------------------------------------------------------------------ tests

bool test_hit_both_pipes(Ctx &c) {
  BenchConfig cfg;
  cfg.seed = c.seed;
  Bench b(cfg, c.argc, c.argv);
  std::vector<uint64_t> lines;
  for (unsigned set = 0; set < 40; set++) lines.push_back(pa_of(set, 0));
  if (!preload(b, lines)) return false;
  b.sb_urgent = 0;

  const unsigned cycles = 1000;
  std::vector<unsigned> ids;
  uint64_t writes0 = b.sb_writes_ok;
  unsigned stores = 0;
  for (unsigned k = 0; k < cycles; k++) {
    for (unsigned p = 0; p < 2; p++) {
      unsigned bank = (2 * k + p) % 8;
      unsigned set = unsigned(b.rng()() % 32);
      ids.push_back(issue(b, p, pa_of(set, 0, bank)));
    }
    // A stream of doubleword stores into lines 32..39, held in E
    if (b.store(pa_of(32 + (stores / 8) % 8, 0, stores % 8), 3, b.rng()())) stores++;
    b.step();
    if (b.failed()) return false;
  }
  if (!b.run_until([&] { return b.loads_done(); }, 200, "hit stream to finish")) return false;
  unsigned first_pass_hits = 0;
  for (unsigned id : ids)
    if (b.ld(id).passes == 1 && b.ld(id).history.size() == 1 && b.ld(id).history[0].hit) first_pass_hits++;
  uint64_t drained = b.sb_writes_ok - writes0;
  printf("  hit stream: %zu loads, %u hit on their only pass, %.3f loads/cycle issued; %llu store "
         "doublewords drained in %u cycles (%.2f per cycle)\n",
         ids.size(), first_pass_hits, double(ids.size()) / cycles, (unsigned long long)drained, cycles,
         double(drained) / cycles);
  check(b, first_pass_hits == ids.size(), "every load of the conflict-free stream hits on its first pass");
  return b.final_check();
}

bool test_miss_fill_replay(Ctx &c) {
  BenchConfig cfg;
  cfg.seed = c.seed;
  Bench b(cfg, c.argc, c.argv);
  unsigned sizes[] = {0, 1, 2, 3};
  std::vector<unsigned> ids;
  for (unsigned k = 0; k < 4; k++) {
    uint64_t pa0 = pa_of(10 + k, 3, k) + (k == 0 ? 5 : k == 1 ? 2 : k == 2 ? 4 : 0);
    uint64_t pa1 = pa_of(50 + k, 7, 7 - k);
    unsigned a = issue(b, 0, pa0, sizes[k]);
    unsigned d = issue(b, 1, pa1, sizes[3 - k]);
    if (!wait_load(b, a) || !wait_load(b, d)) return false;
    for (unsigned id : {a, d}) {
      Load &l = b.ld(id);
      // One allocation per cycle, so pipe 1 may lose the slot once to pipe 0
      unsigned allocs = 0, retries = 0;
      for (auto &p : l.history) {
        if (p.miss_sent && p.result == MISS_ALLOC) allocs++;
        if (p.miss_sent && p.result == MISS_RETRY) retries++;
      }
      check(b, allocs == 1 && retries <= (id == d ? 1u : 0u) && l.history.size() == 2 + retries,
            "load " + std::to_string(id) + " allocates once and replays once: " + pass_text(l.history[0]));
      // A replay after the tag write hits in E; one that meets the fill beat reports S
      const Pass &last = l.history.back();
      check(b, last.hit && last.state == (last.from_fill ? ST_S : ST_E),
            "replay hits in E, or in S from the fill beat: " + pass_text(last));
      printf("  load %u: issue %llu, done %llu (%llu cycles miss to data, %u retries)\n", id,
             (unsigned long long)l.first_issue, (unsigned long long)l.done_cycle,
             (unsigned long long)(l.done_cycle - l.first_issue), retries);
      check(b, b.l2().count(line_of(l.pa), REQ_RS) == 1, "one ReadShared per line");
    }
    if (b.failed()) return false;
  }
  return b.final_check();
}

// Two loads to one missing line, the second gap cycles after the first
bool dr1_case(Bench &b, unsigned set, unsigned p0, unsigned p1, unsigned gap) {
  uint64_t pa = pa_of(set, 9);
  unsigned a = issue(b, p0, pa + 8);
  unsigned d;
  if (gap == 0) {
    d = issue(b, p1, pa + 16);
  } else {
    b.step();
    for (unsigned g = 1; g < gap; g++) b.step();
    d = issue(b, p1, pa + 16);
  }
  if (!wait_load(b, a) || !wait_load(b, d)) return false;
  // In one cycle pipe 0 takes the allocation slot
  if (gap == 0 && p0 == 1) std::swap(a, d);
  Load &la = b.ld(a), &ld = b.ld(d);
  std::string tag = "gap " + std::to_string(gap) + " pipes " + std::to_string(p0) + "/" + std::to_string(p1);
  check(b, la.history[0].result == MISS_ALLOC, tag + ": first load allocates: " + pass_text(la.history[0]));
  check(b, ld.history[0].miss_sent && ld.history[0].result == MISS_MERGE && ld.history[0].id == la.history[0].id,
        tag + ": second load merges on MSHR " + std::to_string(la.history[0].id) + ": " + pass_text(ld.history[0]));
  check(b, b.l2().count(line_of(pa), REQ_RS) == 1,
        tag + ": one ReadShared on the link, saw " + std::to_string(b.l2().count(line_of(pa), REQ_RS)));

  // One way per line: an invalidation takes exactly one copy and a later load misses
  size_t left0 = b.line_left_log.size();
  int token = b.l2().force_snoop(line_of(pa), SNP_INVALID);
  if (!b.run_until([&] { return b.l2().snoop_record(token).done; }, 500, "snoop")) return false;
  b.run(4);
  unsigned copies = 0;
  for (size_t i = left0; i < b.line_left_log.size(); i++)
    if (b.line_left_log[i].first == line_of(pa)) copies++;
  check(b, copies == 1, tag + ": SnpInvalid removed " + std::to_string(copies) + " copies of the line");
  unsigned e = issue(b, p0, pa + 24);
  if (!wait_load(b, e)) return false;
  check(b, !b.ld(e).history[0].hit, tag + ": load after the invalidation misses");
  return !b.failed();
}

bool test_dr1_same_cycle(Ctx &c) {
  BenchConfig cfg;
  cfg.seed = c.seed;
  Bench b(cfg, c.argc, c.argv);
  if (!dr1_case(b, 30, 0, 1, 0)) return false;
  if (!dr1_case(b, 31, 1, 0, 0)) return false;
  return b.final_check();
}

bool test_dr1_back_to_back(Ctx &c) {
  BenchConfig cfg;
  cfg.seed = c.seed;
  Bench b(cfg, c.argc, c.argv);
  unsigned set = 40;
  for (unsigned gap = 1; gap <= 3; gap++) {
    if (!dr1_case(b, set++, 0, 1, gap)) return false;
    if (!dr1_case(b, set++, 1, 0, gap)) return false;
    if (!dr1_case(b, set++, 0, 0, gap)) return false;
  }
  return b.final_check();
}

bool test_fill_race(Ctx &c) {
  BenchConfig cfg;
  cfg.seed = c.seed;
  Bench b(cfg, c.argc, c.argv);
  for (unsigned round = 0; round < 3; round++) {
    uint64_t pa = pa_of(70 + round, 5);
    uint64_t line = line_of(pa);
    unsigned first = issue(b, 0, pa);
    uint64_t t0 = b.cycle();
    size_t fd0 = b.fill_done_log.size();
    std::vector<unsigned> stream;
    b.run(20);
    // Loads to the line every cycle on both pipes, in banks 5 and 6, until after the fill
    uint64_t done_at = 0;
    while (b.cycle() < t0 + 300 && !b.failed()) {
      if (done_at == 0 && b.fill_done_log.size() > fd0) done_at = b.fill_done_log[fd0].first;
      if (done_at && b.cycle() > done_at + 4) break;
      stream.push_back(issue(b, 0, pa + 5 * 8));
      stream.push_back(issue(b, 1, pa + 6 * 8));
      b.step();
    }
    if (!check(b, done_at != 0, "fill_done seen")) return false;
    if (!b.run_until([&] { return b.loads_done(); }, 2000, "race loads")) return false;
    unsigned m = b.ld(first).history[0].id;
    check(b, b.ld(first).history[0].result == MISS_ALLOC, "first load allocates");
    check(b, (b.fill_done_log[fd0].second & 0xff) == m, "first fill_done is the line's MSHR");
    uint64_t f = done_at - 1;  // last fill cycle, tags written at its end
    // The MSHR takes the first beat in the cycle of its notice and refuses merges after it
    uint64_t beat0 = b.first_notice(m, t0);
    unsigned in_window = 0, flagged = 0;
    for (unsigned id : stream) {
      const Pass &p = b.ld(id).history[0];
      std::string who = "load with LS0 at f" + std::to_string(int64_t(p.ls0) - int64_t(f)) + ": " + pass_text(p);
      if (p.ls0 + 4 <= f) {
        if (p.granted && p.ls0 + 4 <= beat0)
          check(b, !p.hit && !p.fill_race && p.miss_sent &&
                       (p.result == MISS_MERGE || p.result == MISS_LINE_BUSY) && p.id == m,
                who + " (expected a miss that waits on MSHR " + std::to_string(m) + ")");
        else if (p.granted)
          check(b, !p.hit && !p.fill_race && p.miss_sent && p.result == MISS_RETRY,
                who + " (LS4 after the first beat's notice at " + std::to_string(beat0) + ": retry expected)");
      } else if (p.ls0 < f) {
        if (!p.granted) continue;
        in_window++;
        if (p.fill_race) flagged++;
        check(b, p.fill_race, who + " (tag written after its read and by its LS3: fill_race expected)");
        check(b, !(p.miss_sent && p.result == MISS_ALLOC), who + " allocated a second MSHR");
      } else if (p.ls0 == f) {
        check(b, !p.granted, who + " (granted in the tag-write cycle)");
      } else {
        if (p.granted) check(b, p.hit, who + " (expected a hit after the tag write)");
      }
    }
    printf("  round %u: fill f=%llu, %u granted loads in f-3..f-1, %u flagged fill_race\n", round,
           (unsigned long long)f, in_window, flagged);
    check(b, in_window >= 4, "loads were granted in the race window");
    check(b, b.l2().count(line, REQ_RS) == 1,
          "one ReadShared for the raced line, saw " + std::to_string(b.l2().count(line, REQ_RS)));
    if (b.failed()) return false;
  }
  return b.final_check();
}

bool test_dirty_victims(Ctx &c) {
  BenchConfig cfg;
  cfg.seed = c.seed;
  cfg.l2.req_credits = 1;
  cfg.l2.wb_credits = 1;
  cfg.l2.snp_data_credits = 1;
  cfg.l2.rsp_use = 1;
  cfg.l2.snp_use = 1;
  cfg.sb_active = 8;
  Bench b(cfg, c.argc, c.argv);
  auto store_line = [&](unsigned set, unsigned tag) {
    for (unsigned dw = 0; dw < 8; dw++) {
      uint64_t v = b.rng()();
      if (!b.run_until([&] { return b.store(pa_of(set, tag, dw), 3, v); }, 5000, "store buffer space"))
        return false;
    }
    return true;
  };
  for (unsigned set = 0; set < 8; set++)
    for (unsigned tag = 0; tag < 4; tag++)
      if (!store_line(set, tag)) return false;
  if (!b.run_until([&] { return b.sb_empty(); }, 20000, "phase 1 drain")) return false;
  uint64_t wb0 = b.l2().stats().requests[REQ_WB];
  uint64_t ru0 = b.l2().stats().requests[REQ_RU];

  // Every allocation now finds four dirty ways in its set
  for (unsigned tag = 4; tag < 12; tag++)
    for (unsigned set = 0; set < 8; set++) {
      if (!store_line(set, tag)) return false;
      b.load(pa_of(set, tag - 4, tag % 8));
    }
  if (!b.run_until([&] { return b.sb_empty() && b.loads_done(); }, 60000, "phase 2")) return false;
  uint64_t wbs = b.l2().stats().requests[REQ_WB] - wb0;
  uint64_t rus = b.l2().stats().requests[REQ_RU] - ru0;
  for (unsigned tag = 0; tag < 12; tag++)
    for (unsigned set = 0; set < 8; set++)
      for (unsigned dw = 0; dw < 8; dw += 3) b.load(pa_of(set, tag, dw));
  if (!b.run_until([&] { return b.loads_done(); }, 60000, "read back")) return false;
  printf("  phase 2: %llu ReadUnique, %llu WriteBack at one credit per channel; %llu cycles in all\n",
         (unsigned long long)rus, (unsigned long long)wbs, (unsigned long long)b.cycle());
  check(b, wbs >= rus, "every phase-2 ownership fill evicted a dirty line");
  return b.final_check();
}

bool test_dr2_snoop_between_writes(Ctx &c) {
  BenchConfig cfg;
  cfg.seed = c.seed;
  Bench b(cfg, c.argc, c.argv);

  // The store buffer follows line_left: it looks up again and asks for ownership again
  // ignore: the store buffer keeps its stale way, so the cache's own state check must refuse
  for (int variant = 0; variant < 3; variant++) {
    uint64_t pa = pa_of(90 + variant, 2);
    uint64_t line = line_of(pa);
    bool shared = variant == 2;
    b.sb_ignore_line_left = variant == 1;
    b.sb_pause_after = 1;
    b.store(pa, 3, 0x1111111111111111ull * (variant + 1));
    b.store(pa + 8, 3, 0x2222222222222222ull * (variant + 1));
    b.sb_pause_after = -1;
    if (!b.run_until([&] { SbLine *s = b.sb_find(line); return s && s->paused; }, 500, "first drain write"))
      return false;
    size_t left0 = b.line_left_log.size();
    int token = b.l2().force_snoop(line, shared ? SNP_SHARED : SNP_INVALID);
    if (!b.run_until([&] { return b.l2().snoop_record(token).done; }, 500, "snoop")) return false;
    const SnoopRecord &rec = b.l2().snoop_record(token);
    check(b, rec.with_data && rec.state == ST_M, "snoop between the writes finds M with data");
    bool left = false;
    for (size_t i = left0; i < b.line_left_log.size(); i++)
      if (b.line_left_log[i].first == line) left = true;
    check(b, left == !shared, std::string("line_left ") + (shared ? "not " : "") + "raised by the snoop");
    uint64_t refused0 = b.sb_writes_refused;
    uint64_t ok0 = b.sb_writes_ok;
    b.sb_resume(line);
    if (!b.run_until([&] { return b.sb_find(line) == nullptr; }, 2000, "line to drain")) return false;
    if (variant >= 1)
      check(b, b.sb_writes_refused > refused0 && b.sb_writes_ok == ok0 + 1,
            "the write after the snoop was refused (refused " + std::to_string(b.sb_writes_refused - refused0) + ")");
    if (shared)
      check(b, b.l2().count(line, REQ_UPG) == 1 && b.l2().count(line, REQ_RU) == 1,
            "ownership asked again as an Upgrade");
    else
      check(b, b.l2().count(line, REQ_RU) == 2, "ownership asked again as a ReadUnique, saw " +
                                                    std::to_string(b.l2().count(line, REQ_RU)));
    b.sb_ignore_line_left = false;
    unsigned l0 = issue(b, 0, pa), l1 = issue(b, 1, pa + 8);
    if (!wait_load(b, l0) || !wait_load(b, l1)) return false;
    if (b.failed()) return false;
  }
  return b.final_check();
}

// A SnpInvalid or SnpShared sent from 8 cycles before to 4 after the drain write of a line that the
// store took in E. The line either drains alone, so gl_mshr holds snoops to it until the write, or
// gets its ownership while a full line ahead of it is held, so it is not held. The hold is not seen
// at the bench's ports. A refused write is asked for again, so every stored byte must reach the L2
bool test_snoop_around_drain_write(Ctx &c) {
  BenchConfig cfg;
  cfg.seed = c.seed;
  Bench b(cfg, c.argc, c.argv);
  constexpr int BEFORE = 8;
  constexpr int AFTER = 4;
  unsigned tag = 3;

  // The line ahead takes ownership first and keeps the hold for its eight writes
  auto stores = [&](uint64_t pa, bool held, uint64_t value) {
    if (!held)
      for (unsigned dw = 0; dw < 8; dw++) b.store(pa_of(60, tag, dw), 3, value ^ dw);
    b.store(pa, 3, value);
    tag++;
  };
  auto drained = [&](uint64_t line) {
    return b.run_until([&] { return b.sb_empty(); }, 4000, "line " + hex(line) + " to drain");
  };

  for (int held = 0; held < 2; held++) {
    // Cycles from the store to its write, without a snoop
    uint64_t pa = pa_of(40, tag++);
    uint64_t start = b.cycle();
    stores(pa, held, 0x0101010101010101ull);
    if (!b.run_until([&] { return b.sb_find(line_of(pa)) == nullptr; }, 2000, "calibration write")) return false;
    uint64_t latency = b.cycle() - start;
    if (!drained(line_of(pa))) return false;

    for (uint8_t op : {SNP_INVALID, SNP_SHARED}) {
      uint64_t refused = b.sb_writes_refused;
      for (int offset = -BEFORE; offset <= AFTER; offset++) {
        pa = pa_of(44 + op, tag++);
        uint64_t line = line_of(pa);
        uint64_t value = 0x5100000000000000ull | (uint64_t(held) << 40) | (uint64_t(op) << 32) | unsigned(offset + BEFORE);
        start = b.cycle();
        stores(pa, held, value);
        while (b.cycle() < start + latency + offset) b.step();
        int token = b.l2().force_snoop(line, op);
        if (!b.run_until([&] { return b.l2().snoop_record(token).done; }, 2000, "snoop")) return false;
        if (!drained(line)) return false;
        unsigned l0 = issue(b, 0, pa);
        if (!wait_load(b, l0)) return false;
        if (b.failed()) return false;
      }
      b.note(std::string(op == SNP_INVALID ? "SnpInvalid" : "SnpShared") + (held ? ", held" : ", not held") +
             ": write " + std::to_string(latency) + " cycles after the store, " +
             std::to_string(b.sb_writes_refused - refused) + " writes refused");
    }
  }
  return b.final_check();
}

bool test_fill_error_by_id(Ctx &c) {
  BenchConfig cfg;
  cfg.seed = c.seed;
  Bench b(cfg, c.argc, c.argv);
  uint64_t x = pa_of(100, 1), y = pa_of(101, 1), z = pa_of(102, 1);
  b.l2().error_once(line_of(x), REQ_RS);
  unsigned a = issue(b, 0, x);
  unsigned d = issue(b, 1, y);
  b.step();
  unsigned a2 = issue(b, 0, x + 8);
  for (unsigned id : {a, d, a2})
    if (!wait_load(b, id)) return false;
  check(b, b.ld(a).fault && b.ld(a2).fault, "both waiters of the failed line see the error");
  check(b, !b.ld(d).fault, "the waiter of the other MSHR does not");
  // The fill_done that ended each allocation carries the error only for the failed line
  for (unsigned id : {a, d}) {
    for (auto &p : b.ld(id).history) {
      if (!p.miss_sent || p.result != MISS_ALLOC) continue;
      bool found = false;
      for (auto &e : b.fill_done_log) {
        if (e.first <= p.ls0 + 3 || (e.second & 0xff) != p.id) continue;
        bool err = e.second >> 8;
        check(b, err == (id == a), "fill_done for MSHR " + std::to_string(p.id) + " of load " +
                                       std::to_string(id) + (err ? " carries" : " lacks") + " the error");
        found = true;
        break;
      }
      check(b, found, "fill_done seen for load " + std::to_string(id));
    }
  }
  // A new load in a reused slot waits on another MSHR and must not see the old error
  unsigned e = issue(b, 0, z);
  if (!wait_load(b, e)) return false;
  check(b, !b.ld(e).fault, "the slot's new load completes without error");
  // Nothing was installed for the failed line
  unsigned f = issue(b, 1, x + 16);
  if (!wait_load(b, f)) return false;
  check(b, !b.ld(f).history[0].hit && !b.ld(f).fault, "the failed line misses again and fills");
  check(b, b.l2().count(line_of(x), REQ_RS) == 2, "a second ReadShared for the failed line");
  check(b, b.err_log.empty(), "a load's fill error is not logged as imprecise");
  return b.final_check();
}

bool test_ownership_error(Ctx &c) {
  BenchConfig cfg;
  cfg.seed = c.seed;
  Bench b(cfg, c.argc, c.argv);
  uint64_t x = pa_of(110, 1), y = pa_of(111, 1);
  uint64_t before = b.ref().dw(x + 24);
  b.l2().error_once(line_of(x), REQ_RU);
  b.store(x + 24, 3, 0xdeadbeefcafef00dull);
  if (!b.run_until([&] { return b.sb_empty(); }, 2000, "store buffer to give up the line")) return false;
  check(b, b.ref().dw(x + 24) == before, "the failed store never reached the cache");
  unsigned l0 = issue(b, 0, x + 24);
  if (!wait_load(b, l0)) return false;

  // Upgrade failing on a line held in S
  b.l2().share_line(line_of(y));
  unsigned l1 = issue(b, 0, y);
  if (!wait_load(b, l1)) return false;
  check(b, b.ld(l1).history.back().state == ST_S, "line held in S");
  b.l2().error_once(line_of(y), REQ_UPG);
  b.store(y + 40, 2, 0x12345678);
  if (!b.run_until([&] { return b.sb_empty(); }, 2000, "store buffer to give up the upgrade")) return false;
  check(b, b.l2().count(line_of(y), REQ_UPG) == 1, "one Upgrade sent");

  // The lines stay usable
  b.store(x + 24, 3, 0x0102030405060708ull);
  b.store(y + 40, 2, 0x9abcdef0);
  if (!b.run_until([&] { return b.sb_empty(); }, 2000, "later stores")) return false;
  unsigned l2 = issue(b, 0, x + 24), l3 = issue(b, 1, y + 40);
  if (!wait_load(b, l2) || !wait_load(b, l3)) return false;
  b.run(20);
  check(b, b.err_log.size() == 2, "two imprecise errors logged, saw " + std::to_string(b.err_log.size()));
  return b.final_check();
}

bool test_snoop_hits_wbb(Ctx &c) {
  BenchConfig cfg;
  cfg.seed = c.seed;
  Bench b(cfg, c.argc, c.argv);
  for (int variant = 0; variant < 2; variant++) {
    unsigned set = 120 + variant;
    uint64_t x = pa_of(set, 0);
    uint64_t line = line_of(x);
    b.store(x + 16, 3, 0x5555aaaa5555aaaaull + variant);
    if (!b.run_until([&] { return b.sb_empty(); }, 2000, "store to drain")) return false;
    b.l2().hold_wb_ack(line, true);
    unsigned tag = 1;
    while (!b.l2().wb_seen(line) && tag < 16) {
      unsigned id = issue(b, 0, pa_of(set, tag++));
      if (!wait_load(b, id)) return false;
      b.run(3);
    }
    if (!check(b, b.l2().wb_seen(line), "dirty line evicted")) return false;
    int token = b.l2().force_snoop(line, variant ? SNP_SHARED : SNP_INVALID, variant ? -1 : 2, 0x7777000011112222ull);
    if (!b.run_until([&] { return b.l2().snoop_record(token).done; }, 500, "snoop of the write-back entry"))
      return false;
    const SnoopRecord &rec = b.l2().snoop_record(token);
    check(b, rec.with_data && rec.state == ST_I, "snoop answered from the write-back buffer with data and state I, got state " +
                                                     std::to_string(rec.state) + (rec.with_data ? " with data" : " without data"));
    unsigned w = issue(b, 1, x + 16);
    b.run(60);
    check(b, b.ld(w).st != Load::DONE, "load to the line waits for the WriteBackAck");
    check(b, b.ld(w).history.size() >= 1 && b.ld(w).history[0].result == MISS_FULL,
          "load to a line in the write-back buffer gets MISS_FULL: " + (b.ld(w).history.empty() ? std::string("no pass") : pass_text(b.ld(w).history[0])));
    b.l2().hold_wb_ack(line, false);
    unsigned w2 = issue(b, 0, x + 16);
    if (!wait_load(b, w) || !wait_load(b, w2)) return false;
    check(b, b.l2().count(line, REQ_RS) == 1, "one refetch after the ack");
  }
  return b.final_check();
}

bool test_upgrade_lost(Ctx &c) {
  BenchConfig cfg;
  cfg.seed = c.seed;
  Bench b(cfg, c.argc, c.argv);
  uint64_t x = pa_of(130, 4);
  uint64_t line = line_of(x);
  b.l2().share_line(line);
  unsigned l0 = issue(b, 0, x);
  if (!wait_load(b, l0)) return false;
  check(b, b.ld(l0).history.back().state == ST_S, "line held in S");
  b.l2().hold_line(line, true);
  b.store(x + 16, 3, 0xabcdef0123456789ull);
  if (!b.run_until([&] { return b.l2().upgrade_waiting(line); }, 500, "Upgrade at the L2")) return false;
  size_t left0 = b.line_left_log.size();
  int token = b.l2().force_snoop(line, SNP_INVALID, 5, 0x0f0e0d0c0b0a0908ull);
  if (!b.run_until([&] { return b.l2().snoop_record(token).done; }, 500, "snoop")) return false;
  const SnoopRecord &rec = b.l2().snoop_record(token);
  check(b, !rec.with_data && rec.state == ST_S, "the S copy is snooped out without data");
  bool left = false;
  for (size_t i = left0; i < b.line_left_log.size(); i++)
    if (b.line_left_log[i].first == line) left = true;
  check(b, left, "line_left raised by the snoop");
  b.l2().hold_line(line, false);
  if (!b.run_until([&] { return b.sb_empty(); }, 2000, "store to drain after GrantData")) return false;
  check(b, b.l2().stats().upgrade_data == 1, "the Upgrade was answered with GrantData");
  check(b, b.l2().count(line, REQ_UPG) == 1 && b.l2().count(line, REQ_RU) == 0, "no further ownership request");
  unsigned a = issue(b, 0, x + 40), d = issue(b, 1, x + 16);
  if (!wait_load(b, a) || !wait_load(b, d)) return false;
  check(b, b.ld(a).history[0].hit && b.ld(d).history[0].hit, "GrantData installed the line");
  return b.final_check();
}

// The L2 answers an Upgrade whose S copy it has just snooped out with a Grant
// without data, which the MSHR must report as a protocol error
bool test_upgrade_bare_grant(Ctx &c) {
  BenchConfig cfg;
  cfg.seed = c.seed;
  Bench b(cfg, c.argc, c.argv);
  b.allow_protocol_err = true;
  uint64_t x = pa_of(132, 4);
  uint64_t line = line_of(x);
  b.l2().share_line(line);
  unsigned l0 = issue(b, 0, x);
  if (!wait_load(b, l0)) return false;
  check(b, b.ld(l0).history.back().state == ST_S, "line held in S");
  b.l2().hold_line(line, true);
  b.store(x + 16, 3, 0x0123456789abcdefull);
  if (!b.run_until([&] { return b.l2().upgrade_waiting(line); }, 500, "Upgrade at the L2")) return false;
  int token = b.l2().force_snoop(line, SNP_INVALID);
  if (!b.run_until([&] { return b.l2().snoop_record(token).done; }, 500, "snoop")) return false;
  check(b, b.protocol_errs == 0, "no protocol error before the Grant");
  b.l2().bare_grant_once(line);
  b.l2().hold_line(line, false);
  if (!b.run_until([&] { return b.protocol_errs > 0; }, 2000, "protocol error on the Grant")) return false;
  b.run(20);
  check(b, b.protocol_errs == 1, "one protocol error, saw " + std::to_string(b.protocol_errs));
  return !b.failed();
}

// Granted hits touch the PLRU state of their set. Rounds of hits in random
// order, each followed by a miss, must evict the way that a tree PLRU of the
// same touches picks, and the lines it keeps must still hit.
bool test_plru_hit_touch(Ctx &c) {
  BenchConfig cfg;
  cfg.seed = c.seed;
  Bench b(cfg, c.argc, c.argv);
  const unsigned set = 77;
  const unsigned ways = 4;

  // Tree PLRU: the root names the half to evict, each half bit the way in it
  unsigned root = 0, half[2] = {0, 0};
  auto touch = [&](unsigned way) {
    root = (way >> 1) ^ 1;
    half[way >> 1] = (way & 1) ^ 1;
  };
  auto victim = [&] { return root * 2 + half[root]; };

  // Fills of an empty set take the lowest invalid way
  std::vector<unsigned> tag(ways);
  for (unsigned w = 0; w < ways; w++) {
    tag[w] = w + 1;
    unsigned id = issue(b, w & 1, pa_of(set, tag[w]));
    if (!wait_load(b, id)) return false;
    check(b, !b.ld(id).history[0].hit, "first load of tag " + std::to_string(tag[w]) + " misses");
    touch(w);
    b.run(20);
  }

  unsigned next_tag = ways + 1;
  for (unsigned round = 0; round < 8 && !b.failed(); round++) {
    std::vector<unsigned> order(ways);
    for (unsigned w = 0; w < ways; w++) order[w] = w;
    std::shuffle(order.begin(), order.end(), b.rng());
    unsigned hits = 1 + unsigned(b.rng()() % ways);
    for (unsigned k = 0; k < hits; k++) {
      unsigned w = order[k];
      unsigned id = issue(b, k & 1, pa_of(set, tag[w], k));
      if (!wait_load(b, id)) return false;
      check(b, b.ld(id).history[0].hit,
            "round " + std::to_string(round) + ": tag " + std::to_string(tag[w]) + " still present");
      touch(w);
      b.run(4);
    }
    unsigned w = victim();
    unsigned id = issue(b, round & 1, pa_of(set, next_tag));
    if (!wait_load(b, id)) return false;
    check(b, !b.ld(id).history[0].hit, "new tag " + std::to_string(next_tag) + " misses");
    tag[w] = next_tag++;
    touch(w);
    b.run(20);
  }

  // Every line the model keeps hits
  for (unsigned w = 0; w < ways; w++) {
    unsigned id = issue(b, w & 1, pa_of(set, tag[w]));
    if (!wait_load(b, id)) return false;
    check(b, b.ld(id).history[0].hit, "final: tag " + std::to_string(tag[w]) + " still present");
    touch(w);
  }
  return b.final_check();
}

bool test_urgent_drain(Ctx &c) {
  BenchConfig cfg;
  cfg.seed = c.seed;
  Bench b(cfg, c.argc, c.argv);
  uint64_t x = pa_of(140, 1, 3), poll = pa_of(141, 1, 3);
  if (!preload(b, {x, poll})) return false;
  uint64_t start = 0, drained = 0;
  uint64_t ok0 = b.sb_writes_ok;
  unsigned lost = 0;
  b.on_ls3 = [&](unsigned, Load &l, const Pass &p) {
    if (l.pa == poll && !p.granted) lost++;
  };
  for (unsigned k = 0; k < 200 && !b.failed(); k++) {
    if (k == 20) {
      b.store(x, 3, 0x0badc0de0badc0deull);
      start = b.cycle();
    }
    issue(b, 0, poll);
    b.step();
    if (start && !drained && b.sb_writes_ok > ok0) drained = b.cycle() - 1;
  }
  b.on_ls3 = nullptr;
  if (!b.run_until([&] { return b.loads_done(); }, 500, "polling loads")) return false;
  printf("  store committed at %llu, drained at %llu (%llu cycles), %u polling passes lost the bank\n",
         (unsigned long long)start, (unsigned long long)drained, (unsigned long long)(drained - start), lost);
  check(b, drained != 0, "the store drained under polling");
  check(b, drained >= start + 64, "loads kept the bank until the store became urgent");
  check(b, drained <= start + 64 + 16, "the urgent store drained within 16 cycles of its age limit");
  check(b, lost >= 1, "the urgent drain took the bank from a load");
  return b.final_check();
}

bool test_bank_conflict(Ctx &c) {
  BenchConfig cfg;
  cfg.seed = c.seed;
  Bench b(cfg, c.argc, c.argv);
  std::vector<uint64_t> lines;
  for (unsigned set = 0; set < 16; set++) lines.push_back(pa_of(set, 2));
  if (!preload(b, lines)) return false;
  unsigned same = 0, diff = 0, same_rows = 0, shared_rows = 0;
  std::vector<std::pair<unsigned, unsigned>> pairs;
  for (unsigned k = 0; k < 300 && !b.failed(); k++) {
    unsigned s0 = unsigned(b.rng()() % 16), s1 = unsigned(b.rng()() % 16);
    unsigned k0 = unsigned(b.rng()() % 8), k1 = (b.rng()() % 3 == 0) ? k0 : unsigned(b.rng()() % 8);
    if (b.rng()() % 4 == 0) s1 = s0;
    pairs.push_back({issue(b, 0, pa_of(s0, 2, k0)), issue(b, 1, pa_of(s1, 2, k1))});
    // The cycle after each pair is left to the replays of the losers
    b.step();
    b.step();
  }
  if (!b.run_until([&] { return b.loads_done(); }, 2000, "conflict loads")) return false;
  for (auto &pr : pairs) {
    const Pass &p0 = b.ld(pr.first).history[0], &p1 = b.ld(pr.second).history[0];
    bool conflict = ((b.ld(pr.first).pa >> 3) & 7) == ((b.ld(pr.second).pa >> 3) & 7);
    bool same_row = ((b.ld(pr.first).pa >> 3) & 0x7ff) == ((b.ld(pr.second).pa >> 3) & 0x7ff);
    if (conflict && same_row) {
      same_rows++;
      if (p1.granted) shared_rows++;
      check(b, p0.granted && p0.hit && (!p1.granted || p1.hit),
            "same set and bank: pipe 0 reads: " + pass_text(p0) + " / " + pass_text(p1));
    } else if (conflict) {
      same++;
      check(b, p0.granted && p0.hit && !p1.granted, "same bank: pipe 0 reads and pipe 1 replays: " + pass_text(p0) + " / " + pass_text(p1));
    } else {
      diff++;
      check(b, p0.granted && p1.granted && p0.hit && p1.hit, "different banks: both read: " + pass_text(p0) + " / " + pass_text(p1));
    }
    if (b.failures().size() > 6) break;
  }
  printf("  %u same-bank pairs in different sets, %u in the same set and bank (%u of them served to "
         "both pipes), %u different-bank pairs\n", same, same_rows, shared_rows, diff);

  return b.final_check();
}

// A store-buffer lookup hits the line that a load miss in the same set takes as its victim,
// with the allocation placed around the lookup response; no drain write may land in the
// evicted line, and the line must leave only by an allocation made before its pin
bool test_pin_alloc_race(Ctx &c) {
  BenchConfig cfg;
  cfg.seed = c.seed;
  Bench b(cfg, c.argc, c.argv);
  unsigned set = 160;
  for (int delta = -3; delta <= 4; delta++, set++) {
    // Ways filled in order A, B, C, D, so the tree PLRU names A
    for (unsigned tag = 0; tag < 4; tag++)
      if (!preload(b, {pa_of(set, tag)})) return false;
    b.run(4);
    uint64_t a = pa_of(set, 0);
    uint64_t t = b.cycle() + 4;
    // The load's LS3 (its allocation) lands at the lookup response (t + 2) plus delta
    uint64_t ls0 = t + 2 + delta - 3;
    unsigned id = b.load(pa_of(set, 4, 1), 3, 0, false);
    uint64_t wr0 = b.sb_writes_ok;
    while (b.cycle() < std::max(t, ls0) + 1) {
      if (b.cycle() == ls0) b.issue_now(0, id);
      if (b.cycle() == t) {
        b.store(a, 3, 0x6666000000000000ull + uint64_t(set));
        b.store(a + 8, 3, 0x7777000000000000ull + uint64_t(set));
      }
      b.step();
    }
    if (!wait_load(b, id)) return false;
    if (!b.run_until([&] { return b.sb_empty(); }, 3000, "store to drain")) return false;
    const Pass &p = b.ld(id).history[0];
    printf("  delta %+d: load %s at %llu, store lookup at %llu, %llu writes performed\n", delta,
           p.miss_sent ? miss_name(p.result) : "hit", (unsigned long long)(p.ls0 + 3), (unsigned long long)t,
           (unsigned long long)(b.sb_writes_ok - wr0));
    if (b.failed()) return false;
  }
  return b.final_check();
}

// An ownership request formed on a lookup miss waits at the port while a load's fill installs
// the same line; when it is taken it must not fetch a second copy
bool test_own_request_held(Ctx &c) {
  BenchConfig cfg;
  cfg.seed = c.seed;
  cfg.sb_active = 8;
  Bench b(cfg, c.argc, c.argv);
  uint64_t x = pa_of(200, 3);
  // Every MSHR busy, the line X first
  for (unsigned k = 0; k < 16; k++) b.load(k == 0 ? x : pa_of(201 + k, 3));
  b.run(30);
  // Stores to lines ahead of X in the store buffer hold the ownership port
  for (unsigned k = 0; k < 4; k++) b.store(pa_of(220 + k, 3), 3, 0x4444000000000000ull + k);
  b.run(6);
  b.store(x + 8, 3, 0x5555555555555555ull);
  if (!b.run_until([&] { return b.sb_empty() && b.loads_done(); }, 5000, "stores and loads")) return false;
  printf("  ReadShared %u, ReadUnique %u, Upgrade %u for the line\n", b.l2().count(line_of(x), REQ_RS),
         b.l2().count(line_of(x), REQ_RU), b.l2().count(line_of(x), REQ_UPG));
  check(b, b.l2().count(line_of(x), REQ_RU) == 0, "no ReadUnique for a line the L1 holds in E");
  return b.final_check();
}

// One physical line reached through two virtual colours: the L2 snoops the old copy out
bool test_colour_alias(Ctx &c) {
  BenchConfig cfg;
  cfg.seed = c.seed;
  Bench b(cfg, c.argc, c.argv);
  b.alias_mode = true;
  uint64_t p = pa_of(5, 3);
  uint64_t line = line_of(p);
  uint64_t va1 = p, va2 = p ^ (uint64_t{1} << 12);
  b.store(p + 8, 3, 0x1357924680aceb0dull, 0);
  if (!b.run_until([&] { return b.sb_empty(); }, 2000, "store under colour 0")) return false;
  size_t left0 = b.line_left_log.size();
  unsigned a = b.load_alias(va2 + 8, p + 8, 0);
  b.issue_now(0, a);
  if (!wait_load(b, a)) return false;
  check(b, b.l2().stats().colour_snoops == 1, "the L2 snooped the colour-0 copy out");
  bool left = false;
  for (size_t i = left0; i < b.line_left_log.size(); i++)
    if (b.line_left_log[i].first == line) left = true;
  check(b, left, "the colour-0 copy left the cache");

  // Both colours in one cycle on the absent line: they do not merge, the second waits for the
  // first fill and misses again
  int token = b.l2().force_snoop(line, SNP_INVALID);
  if (!b.run_until([&] { return b.l2().snoop_record(token).done; }, 500, "snoop")) return false;
  unsigned rs0 = b.l2().count(line, REQ_RS);
  uint64_t colour_snoops = b.l2().stats().colour_snoops;
  unsigned d = b.load_alias(va1, p, 0), e = b.load_alias(va2 + 16, p + 16, 1);
  b.issue_now(0, d);
  b.issue_now(1, e);
  if (!wait_load(b, d) || !wait_load(b, e)) return false;
  const Pass &pd = b.ld(d).history[0], &pe = b.ld(e).history[0];
  printf("  colour 0 load: %s; colour 1 load: %s\n", pass_text(pd).c_str(), pass_text(pe).c_str());
  check(b, pd.miss_sent && pe.miss_sent && pd.result != MISS_MERGE && pe.result != MISS_MERGE,
        "misses to one line under two colours do not merge");
  check(b, b.l2().count(line, REQ_RS) == rs0 + 2 && b.l2().stats().colour_snoops == colour_snoops + 1,
        "one ReadShared per colour and a colour snoop between them");
  printf("  %llu colour snoops in all\n", (unsigned long long)b.l2().stats().colour_snoops);
  return b.final_check();
}

// Both pipes on one doubleword in one cycle: one read of the row serves both pipes
bool test_bank_same_row(Ctx &c) {
  BenchConfig cfg;
  cfg.seed = c.seed;
  Bench b(cfg, c.argc, c.argv);
  std::vector<uint64_t> lines;
  for (unsigned set = 0; set < 8; set++) lines.push_back(pa_of(set, 2));
  if (!preload(b, lines)) return false;
  std::vector<std::pair<unsigned, unsigned>> pairs;
  for (unsigned k = 0; k < 16; k++) {
    uint64_t pa = pa_of(k % 8, 2, k / 2 % 8);
    pairs.push_back({issue(b, 0, pa), issue(b, 1, pa + (k & 1 ? 4 : 0), k & 1 ? 2 : 3)});
    b.step();
    b.step();
  }
  if (!b.run_until([&] { return b.loads_done(); }, 2000, "same-row loads")) return false;
  unsigned shared = 0;
  for (auto &pr : pairs) {
    const Pass &p0 = b.ld(pr.first).history[0], &p1 = b.ld(pr.second).history[0];
    check(b, p0.granted && p0.hit, "pipe 0 reads: " + pass_text(p0));
    check(b, p1.granted && p1.hit, "pipe 1 shares the row read: " + pass_text(p1));
    if (p1.granted) shared++;
  }
  printf("  %zu same-row pairs, pipe 1 granted in %u\n", pairs.size(), shared);
  return b.final_check();
}

// Random traffic over a small set of lines that fight for ways
struct RandomSetup {
  unsigned cycles = 20000;
  double load_rate = 0.7, store_rate = 0.12;
  bool errors = false;
};

bool random_traffic(Bench &b, const RandomSetup &r, const std::vector<uint64_t> &pool) {
  auto &rng = b.rng();
  for (unsigned k = 0; k < r.cycles && !b.failed(); k++) {
    for (int n = 0; n < 2; n++)
      if (std::uniform_real_distribution<double>(0, 1)(rng) < r.load_rate && b.loads_queued() < 4) {
        unsigned size = unsigned(rng() % 4);
        uint64_t off = (rng() % 64) & ~uint64_t((1u << size) - 1);
        b.load((pool[rng() % pool.size()] & ~uint64_t(63)) + off, size);
      }
    if (std::uniform_real_distribution<double>(0, 1)(rng) < r.store_rate) {
      unsigned size = unsigned(rng() % 4);
      uint64_t off = (rng() % 64) & ~uint64_t((1u << size) - 1);
      b.store((pool[rng() % pool.size()] & ~uint64_t(63)) + off, size, rng());
    }
    b.step();
  }
  return !b.failed();
}

std::vector<uint64_t> random_pool(Bench &b) {
  std::vector<uint64_t> pool;
  for (unsigned set = 0; set < 6; set++)
    for (unsigned tag = 0; tag < 7; tag++) pool.push_back(pa_of(set * 37 % 256, tag));
  for (unsigned k = 0; k < 16; k++) pool.push_back(pa_of(unsigned(b.rng()() % 256), unsigned(8 + b.rng()() % 64)));
  return pool;
}

BenchConfig random_config(uint64_t seed, bool errors) {
  std::mt19937_64 rng(seed * 977 + 5);
  BenchConfig cfg;
  cfg.seed = seed;
  cfg.l2.req_credits = 1 + rng() % 4;
  cfg.l2.wb_credits = 1 + rng() % 4;
  cfg.l2.snp_data_credits = 1 + rng() % 4;
  cfg.l2.rsp_use = 1 + rng() % 4;
  cfg.l2.snp_use = 1 + rng() % 2;
  cfg.l2.delay_rate = 0.1;
  cfg.l2.beat_gap = true;
  cfg.l2.shared_rate = 0.25;
  cfg.l2.modified_rate = 0.3;
  cfg.l2.wb_ack_latency = 4 + rng() % 30;
  cfg.l2.agent_rate = 0.005 + double(rng() % 6) * 0.005;
  cfg.l2.error_rate = errors ? 0.03 : 0.0;
  cfg.sb_active = 2 + rng() % 6;
  return cfg;
}

bool random_mixed(Ctx &c, bool relookup, bool show_next = false) {
  BenchConfig cfg = random_config(c.seed, false);
  printf("  credits req %u wb %u snp-data %u rsp %u snp %u, store lines %u\n", cfg.l2.req_credits,
         cfg.l2.wb_credits, cfg.l2.snp_data_credits, cfg.l2.rsp_use, cfg.l2.snp_use, cfg.sb_active);
  Bench b(cfg, c.argc, c.argv);
  if (relookup) b.own_timeout = 2;
  b.sb_show_next = show_next;
  std::vector<uint64_t> pool = random_pool(b);
  std::vector<uint64_t> lines;
  for (uint64_t pa : pool) lines.push_back(line_of(pa));
  b.l2().set_agent_lines(lines);
  RandomSetup r;
  r.cycles = 60000;
  r.store_rate = 0.05 + double(c.seed % 6) * 0.05;
  if (!random_traffic(b, r, pool)) return false;
  bool ok = b.final_check();
  if (show_next) {
    printf("  %zu ownership requests taken, %llu of them in their first cycle on the port\n", b.own_log.size(),
           (unsigned long long)b.own_first_cycle_takes);
    ok = check(b, b.own_first_cycle_takes > 0, "requests shown a cycle ahead are taken on arrival") && ok;
  }
  const L2Stats &s = b.l2().stats();
  printf("  %llu loads (%llu hit passes, %llu miss passes, %llu bank losses), %llu drain writes, "
         "%llu snoops (%llu with data), %llu agent writes, %llu WriteBacks (%llu dropped), %llu Upgrades "
         "(%llu lost), %llu errors\n",
         (unsigned long long)b.completed, (unsigned long long)b.hits, (unsigned long long)b.misses,
         (unsigned long long)b.conflicts, (unsigned long long)b.sb_writes_ok, (unsigned long long)s.snoops,
         (unsigned long long)s.snoop_data, (unsigned long long)s.agent_writes,
         (unsigned long long)s.requests[REQ_WB], (unsigned long long)s.dropped_wb,
         (unsigned long long)s.requests[REQ_UPG], (unsigned long long)s.upgrade_data, (unsigned long long)s.errors);
  return ok;
}

// The store buffer of the specification holds an ownership request until it is taken; the
// relookup variants instead withdraw a request that waited more than two cycles and look the
// line up again, which keeps them clear of the held-request fault (own_request_held)
bool test_random_mixed(Ctx &c) { return random_mixed(c, false); }
bool test_random_mixed_relookup(Ctx &c) { return random_mixed(c, true); }

// The same traffic with each ownership request shown as the next line a cycle ahead
bool test_random_mixed_next(Ctx &c) { return random_mixed(c, false, true); }

bool random_errors(Ctx &c, bool relookup) {
  BenchConfig cfg = random_config(c.seed, true);
  Bench b(cfg, c.argc, c.argv);
  if (relookup) b.own_timeout = 2;
  std::vector<uint64_t> pool = random_pool(b);
  std::vector<uint64_t> lines;
  for (uint64_t pa : pool) lines.push_back(line_of(pa));
  b.l2().set_agent_lines(lines);
  RandomSetup r;
  r.cycles = 40000;
  if (!random_traffic(b, r, pool)) return false;
  bool ok = b.final_check();
  unsigned faults = 0;
  for (size_t i = 0; i < b.load_count(); i++)
    if (b.ld(unsigned(i)).fault) faults++;
  printf("  %llu loads, %u completed with the fill error, %llu errors sent, %zu imprecise errors logged\n",
         (unsigned long long)b.completed, faults, (unsigned long long)b.l2().stats().errors, b.err_log.size());
  if (ok) check(b, b.l2().stats().errors > 0 && faults > 0, "errors were injected and seen");
  return !b.failed();
}

bool test_random_errors(Ctx &c) { return random_errors(c, false); }
bool test_random_errors_relookup(Ctx &c) { return random_errors(c, true); }

bool reset_mid_traffic(Ctx &c, bool relookup) {
  BenchConfig cfg = random_config(c.seed, false);
  Bench b(cfg, c.argc, c.argv);
  if (relookup) b.own_timeout = 2;
  std::vector<uint64_t> pool = random_pool(b);
  std::vector<uint64_t> lines;
  for (uint64_t pa : pool) lines.push_back(line_of(pa));
  b.l2().set_agent_lines(lines);
  RandomSetup r;
  r.cycles = 3000;
  for (int round = 0; round < 3; round++) {
    if (!random_traffic(b, r, pool)) return false;
    printf("  reset at cycle %llu with %u loads in flight\n", (unsigned long long)b.cycle(), b.loads_in_flight());
    b.reset(5 + round, true);
    if (b.failed()) return false;
    // First cycle out of reset: a load, a store lookup and an ownership request
    uint64_t x = pool[round];
    unsigned id = issue(b, 0, x + 8);
    b.store(pool[round + 10] + 16, 3, 0x1234567890abcdefull + round);
    b.run(12);
    check(b, b.rsp_credits_seen == 4 && b.snp_credits_seen == 2,
          "4 response and 2 snoop credits after reset, saw " + std::to_string(b.rsp_credits_seen) + " and " +
              std::to_string(b.snp_credits_seen));
    if (!wait_load(b, id, 3000)) return false;
    check(b, !b.ld(id).history[0].hit, "the cache is empty after reset");
  }
  if (!random_traffic(b, r, pool)) return false;
  return b.final_check();
}

bool test_reset_mid_traffic(Ctx &c) { return reset_mid_traffic(c, false); }
bool test_reset_mid_traffic_relookup(Ctx &c) { return reset_mid_traffic(c, true); }

// LS4 cycle of a pass that sent a miss
uint64_t ls4_of(const Pass &p) { return p.ls0 + 4; }

// One allocation per cycle: two misses to two lines of one set in one LS4 cycle, with the set
// empty and full, and an ownership request that meets a load miss to its line
bool test_dr14_one_allocation(Ctx &c) {
  BenchConfig cfg;
  cfg.seed = c.seed;
  Bench b(cfg, c.argc, c.argv);
  for (unsigned full = 0; full < 2; full++) {
    unsigned set = 90 + full;
    if (full)
      for (unsigned tag = 0; tag < 4; tag++)
        if (!preload(b, {pa_of(set, tag)})) return false;
    b.run(20);
    // A miss elsewhere keeps an MSHR busy, so that refusing the second request with MISS_FULL would
    // also be possible; the rule asks for a replay
    unsigned other = issue(b, 0, pa_of(95 + full, 13));
    b.run(2);
    uint64_t x = pa_of(set, 10, 1), y = pa_of(set, 11, 2);
    unsigned a = issue(b, 0, x), d = issue(b, 1, y);
    if (!wait_load(b, a) || !wait_load(b, d) || !wait_load(b, other)) return false;
    const Pass &pa0 = b.ld(a).history[0], &pd0 = b.ld(d).history[0];
    std::string tag = full ? "full set: " : "empty set: ";
    check(b, pa0.miss_sent && pa0.result == MISS_ALLOC, tag + "pipe 0 allocates: " + pass_text(pa0));
    check(b, pd0.miss_sent && pd0.result == MISS_RETRY && ls4_of(pd0) == ls4_of(pa0),
          tag + "pipe 1 to another line of the set replays: " + pass_text(pd0));
    check(b, b.l2().count(line_of(x), REQ_RS) == 1 && b.l2().count(line_of(y), REQ_RS) == 1,
          tag + "one ReadShared per line");
    // Both lines stay, in two ways
    unsigned e = issue(b, 0, x + 8), g = issue(b, 1, y + 8);
    if (!wait_load(b, e) || !wait_load(b, g)) return false;
    check(b, b.ld(e).history[0].hit && b.ld(g).history[0].hit, tag + "both lines are held afterwards");
    if (b.failed()) return false;
  }

  // A store to an absent line asks for ReadUnique while a load miss to that line reaches LS4.
  // The load is placed at offsets around the request so that one lands in its cycle.
  unsigned same_cycle = 0;
  for (int k = -3; k <= 6; k++) {
    unsigned set = 100 + unsigned(k + 3);
    uint64_t x = pa_of(set, 12);
    uint64_t t = b.cycle() + 4;
    size_t own0 = b.own_log.size();
    unsigned id = b.load(x + 16, 3, 0, false);
    while (b.cycle() < t + 8) {
      if (int64_t(b.cycle()) == int64_t(t) + k) b.issue_now(0, id);
      if (b.cycle() == t) b.store(x + 8, 3, 0x1414000000000000ull + set);
      b.step();
    }
    if (!wait_load(b, id)) return false;
    if (!b.run_until([&] { return b.sb_empty(); }, 3000, "store to drain")) return false;
    for (size_t i = own0; i < b.own_log.size(); i++)
      printf("  offset %+d: ownership request taken at %llu for MSHR %u, load LS4 at %llu (%s)\n", k,
             (unsigned long long)b.own_log[i].first, b.own_log[i].second,
             (unsigned long long)ls4_of(b.ld(id).history[0]), pass_text(b.ld(id).history[0]).c_str());
    unsigned reads = b.l2().count(line_of(x), REQ_RS) + b.l2().count(line_of(x), REQ_RU);
    check(b, reads == 1, "offset " + std::to_string(k) + ": one read of the line, saw " + std::to_string(reads));
    for (const Pass &p : b.ld(id).history) {
      if (!p.miss_sent) continue;
      for (size_t i = own0; i < b.own_log.size(); i++) {
        if (b.own_log[i].first != ls4_of(p)) continue;
        same_cycle++;
        check(b, p.result == MISS_MERGE && p.id == b.own_log[i].second,
              "offset " + std::to_string(k) + ": a load miss in the cycle of the ownership request joins its MSHR " +
                  std::to_string(b.own_log[i].second) + ": " + pass_text(p));
      }
    }
    if (b.failed()) return false;
  }
  printf("  %u load misses met the ownership request in its cycle\n", same_cycle);
  check(b, same_cycle >= 1, "no load miss met the ownership request in its cycle");
  return b.final_check();
}

// A drain lookup hits line A, the PLRU victim of its set, while a load miss to another line of
// the set proposes A's way; the load's LS4 is placed around the lookup
bool test_dr15_lookup_victim(Ctx &c) {
  BenchConfig cfg;
  cfg.seed = c.seed;
  Bench b(cfg, c.argc, c.argv);
  std::set<int> seen;
  unsigned set = 110;
  for (int delta = -3; delta <= 5; delta++, set++) {
    for (unsigned tag = 0; tag < 4; tag++)
      if (!preload(b, {pa_of(set, tag)})) return false;
    b.run(20);
    uint64_t a = pa_of(set, 0);
    size_t left0 = b.line_left_log.size(), look0 = b.lookup_log.size();
    uint64_t t = b.cycle() + 6;
    // The lookup is granted in the cycle of the store; the load's LS4 lands at t + 2 + delta
    uint64_t ls0 = t + 2 + delta - 4;
    unsigned id = b.load(pa_of(set, 4, 3), 3, 0, false);
    while (b.cycle() < std::max(t, ls0) + 1) {
      if (b.cycle() == ls0) b.issue_now(0, id);
      if (b.cycle() == t) b.store(a + 8, 3, 0x1515000000000000ull + set);
      b.step();
    }
    if (!wait_load(b, id)) return false;
    if (!b.run_until([&] { return b.sb_empty(); }, 3000, "store to drain")) return false;
    uint64_t look = 0;
    for (size_t i = look0; i < b.lookup_log.size() && !look; i++)
      if (b.lookup_log[i].second == line_of(a)) look = b.lookup_log[i].first;
    const Pass &p = b.ld(id).history[0];
    if (!check(b, look != 0 && p.miss_sent, "lookup and load miss seen")) return false;
    int rel = int(int64_t(ls4_of(p)) - int64_t(look));
    seen.insert(rel);
    // The eviction's line-left event comes three or four cycles after the allocation
    bool evicted_by_load = false;
    for (size_t i = left0; i < b.line_left_log.size(); i++)
      if (b.line_left_log[i].first == line_of(a)) evicted_by_load = true;
    evicted_by_load = evicted_by_load && p.result == MISS_ALLOC;
    std::string who = "LS4 at lookup " + std::string(rel >= 0 ? "+" : "") + std::to_string(rel) + ": " + pass_text(p);
    printf("  %s, A %s\n", who.c_str(), evicted_by_load ? "evicted" : "kept");
    if (rel <= 1) {
      // A's state is cleared before the lookup answer reads it: the lookup misses and A goes
      check(b, evicted_by_load, who + " (A is the proposed victim and no pin protects it yet)");
      check(b, b.l2().count(line_of(a), REQ_RU) == 1, who + " (the store asks for A again)");
    } else {
      // Answered in the LS3 or LS4 cycle, or pinned: A stays until its store is written, so the
      // lookup's hit stands and no new ownership request is made
      check(b, b.l2().count(line_of(a), REQ_RU) == 0, who + " (the store is written under E without a new request)");
    }
    if (b.failed()) return false;
  }
  for (int rel : {1, 2, 3})
    check(b, seen.count(rel) == 1, "LS4 at lookup +" + std::to_string(rel) + " not reached");
  return b.final_check();
}

// Loads to a missing line on both pipes every cycle, so that one reaches LS4 at every offset
// around the fill's beats. A merge is refused once the MSHR took the first beat.
bool test_dr16_merge_at_last_beat(Ctx &c) {
  BenchConfig cfg;
  cfg.seed = c.seed;
  Bench b(cfg, c.argc, c.argv);
  for (unsigned round = 0; round < 4; round++) {
    if (round == 2) b.l2().config().beat_gap = true;
    uint64_t pa = pa_of(120 + round, 6);
    unsigned first = issue(b, 0, pa);
    uint64_t t0 = b.cycle();
    size_t fd0 = b.fill_done_log.size();
    std::vector<unsigned> stream;
    b.run(20);
    uint64_t done_at = 0;
    while (b.cycle() < t0 + 300 && !b.failed()) {
      if (done_at == 0 && b.fill_done_log.size() > fd0) done_at = b.fill_done_log[fd0].first;
      if (done_at && b.cycle() > done_at + 4) break;
      stream.push_back(issue(b, 0, pa + 4 * 8 + (b.cycle() & 1) * 8));
      stream.push_back(issue(b, 1, pa + 6 * 8 + (b.cycle() & 1) * 8));
      b.step();
    }
    if (!b.run_until([&] { return b.loads_done(); }, 3000, "stream loads")) return false;
    unsigned m = b.ld(first).history[0].id;
    uint64_t n0 = b.first_notice(m, t0);
    uint64_t n1 = 0;
    for (auto &e : b.fill_next_log)
      if (e.first >= n0 && (e.second & 0xff) == m && (e.second >> 9 & 1)) {
        n1 = e.first;
        break;
      }
    if (!check(b, n0 != ~uint64_t{0} && n1 != 0, "fill notices seen")) return false;
    std::set<int64_t> offsets;
    for (unsigned id : stream) {
      const Pass &p = b.ld(id).history[0];
      if (!p.miss_sent) continue;
      int64_t rel = int64_t(ls4_of(p)) - int64_t(n1);
      offsets.insert(rel);
      std::string who = "LS4 at last beat " + std::string(rel >= 0 ? "+" : "") + std::to_string(rel) + ": " + pass_text(p);
      if (ls4_of(p) <= n0)
        check(b, (p.result == MISS_MERGE || p.result == MISS_LINE_BUSY) && p.id == m, who + " (waits on MSHR " + std::to_string(m) + ")");
      else
        check(b, p.result == MISS_RETRY, who + " (first beat taken at " + std::to_string(n0) + ": retry expected)");
    }
    printf("  round %u: beats taken at %llu and %llu, misses reached LS4 at last beat %+lld to %+lld\n", round,
           (unsigned long long)n0, (unsigned long long)n1, (long long)*offsets.begin(), (long long)*offsets.rbegin());
    for (int64_t rel = int64_t(n0) - int64_t(n1) - 2; rel <= 0; rel++)
      check(b, offsets.count(rel) == 1, "no miss reached LS4 at last beat " + std::to_string(rel));
    check(b, b.l2().count(line_of(pa), REQ_RS) == 1, "one ReadShared for the line");
    if (b.failed()) return false;
  }
  return b.final_check();
}

// Every MSHR busy: a miss is refused and must be woken with the last beat's arrival, so that its
// replay reaches LS4 four cycles after the fill_done that frees an MSHR
bool test_dr17_full_wake(Ctx &c) {
  BenchConfig cfg;
  cfg.seed = c.seed;
  Bench b(cfg, c.argc, c.argv);
  for (unsigned round = 0; round < 3; round++) {
    std::vector<unsigned> ids;
    for (unsigned k = 0; k < 16; k++) ids.push_back(b.load(pa_of(130 + k, 20 + round)));
    b.run(30);
    size_t wake0 = b.miss_wake_log.size(), next0 = b.fill_next_log.size(), done0 = b.fill_done_log.size();
    unsigned late = b.load(pa_of(150, 20 + round));
    if (!wait_load(b, late) || !b.run_until([&] { return b.loads_done(); }, 3000, "loads")) return false;
    const Load &l = b.ld(late);
    const Pass &p0 = l.history[0];
    check(b, p0.miss_sent && p0.result == MISS_FULL, "the load with every MSHR busy is refused: " + pass_text(p0));
    // A miss wake in the cycle of every last-beat notice
    for (size_t i = next0; i < b.fill_next_log.size(); i++) {
      if (!(b.fill_next_log[i].second >> 9 & 1)) continue;
      uint64_t cyc = b.fill_next_log[i].first;
      check(b, std::find(b.miss_wake_log.begin() + wake0, b.miss_wake_log.end(), cyc) != b.miss_wake_log.end(),
            "no miss wake with the last-beat notice at " + std::to_string(cyc));
    }
    // The refused load allocates on its replay, four cycles after the first fill_done
    const Pass *alloc = nullptr;
    for (auto &p : l.history)
      if (p.miss_sent && p.result == MISS_ALLOC) alloc = &p;
    if (!check(b, alloc != nullptr && b.fill_done_log.size() > done0, "the refused load allocates later")) return false;
    uint64_t free_at = b.fill_done_log[done0].first;
    int64_t gap = int64_t(ls4_of(*alloc)) - int64_t(free_at);
    printf("  round %u: first fill_done at %llu, refused load allocates in LS4 at %llu (%+lld)\n", round,
           (unsigned long long)free_at, (unsigned long long)ls4_of(*alloc), (long long)gap);
    check(b, gap >= 1 && gap <= 4, "refused load allocates " + std::to_string(gap) +
                                       " cycles after the fill_done, expected 1 to 4");
    if (b.failed()) return false;
  }
  return b.final_check();
}

// A store's ownership request for line X is registered by the allocator from two cycles before to
// two after the cycle f in which an MSHR writes its last fill beat, and decided one cycle later. The
// MSHR fills X in E or in S, or line Y of the same set. A held miss keeps MSHR 0 busy, so the fill's
// MSHR and the stale id differ. The request comes either on the port alone, as from the head engine,
// or as the next line a cycle ahead, as from the store buffer.
struct OwnSweep {
  uint64_t fill_done = 0;
  unsigned mshr = 0;
};

const char *own_variant_name(unsigned variant) {
  return variant == 0 ? "X filled in E" : variant == 1 ? "X filled in S" : "Y filled";
}

std::string cycle_text(int64_t rel) { return std::string("f") + (rel >= 0 ? "+" : "") + std::to_string(rel); }

bool own_sweep_run(Ctx &c, unsigned variant, bool next_path, bool calibrate, int offset, OwnSweep &timing) {
  BenchConfig cfg;
  cfg.seed = c.seed;
  Bench b(cfg, c.argc, c.argv);
  unsigned set = 70 + variant;
  uint64_t x = pa_of(set, 2), y = pa_of(set, 3), z = pa_of(90, 1);
  uint64_t filled = variant == 2 ? y : x;
  uint64_t value = 0x0badc0de00000000ull + uint64_t(variant) * 16 + uint64_t(offset + 2);
  if (variant == 1) b.l2().share_line(line_of(x));
  b.l2().hold_line(line_of(z), true);
  b.sb_show_next = next_path;
  b.sb_own_not_before = calibrate ? ~uint64_t{0} : timing.fill_done - 1 + uint64_t(int64_t(offset));

  // Miss that fills, and the store, whose lookup misses X
  unsigned held = issue(b, 0, z);
  b.step();
  unsigned load = issue(b, 0, filled + 8);
  b.store(x + 40, 3, value);
  size_t done0 = b.fill_done_log.size();
  if (!b.run_until([&] { return b.ld(load).history.size() > 0; }, 100, "the load's miss")) return false;
  const Pass &miss = b.ld(load).history[0];
  if (!check(b, miss.miss_sent && miss.result == MISS_ALLOC && miss.id != 0,
             "the fill's load allocates an MSHR other than 0: " + pass_text(miss)))
    return false;
  unsigned m = miss.id;
  auto done_of_m = [&] {
    for (size_t i = done0; i < b.fill_done_log.size(); i++)
      if ((b.fill_done_log[i].second & 0xff) == m) return b.fill_done_log[i].first;
    return ~uint64_t{0};
  };
  if (!b.run_until([&] { return done_of_m() != ~uint64_t{0}; }, 500, "the fill_done of MSHR " + std::to_string(m)))
    return false;
  uint64_t done_at = done_of_m();
  if (calibrate) {
    timing.fill_done = done_at;
    timing.mshr = m;
    b.sb_own_not_before = 0;
  } else if (!check(b, done_at == timing.fill_done && m == timing.mshr,
                    "fill_done of MSHR " + std::to_string(m) + " at " + std::to_string(done_at) +
                        ", calibrated MSHR " + std::to_string(timing.mshr) + " at " + std::to_string(timing.fill_done))) {
    return false;
  }

  // Drain, then read the stored bytes back
  if (!b.run_until([&] { return b.sb_empty(); }, 3000, "the store to drain")) return false;
  b.l2().hold_line(line_of(z), false);
  unsigned reload = issue(b, 1, x + 40);
  if (!wait_load(b, reload) || !wait_load(b, held)) return false;
  check(b, b.ref().dw(x + 40) == value, "the store's bytes reached the cache");
  check(b, b.ld(reload).history.back().hit, "the store's line hits after the drain");
  if (calibrate) return b.final_check();

  // Registration and decision relative to the last beat's cycle
  uint64_t f = done_at - 1;
  uint64_t registered = ~uint64_t{0};
  for (auto &e : b.own_registered_log)
    if (e.second == line_of(x)) {
      registered = e.first;
      break;
    }
  if (!check(b, registered == f + uint64_t(int64_t(offset)), "X registered at " + cycle_text(offset) + ", seen at " +
                                                           cycle_text(int64_t(registered) - int64_t(f))))
    return false;
  std::string outcome;
  for (auto &e : b.own_log) outcome += " " + std::to_string(e.second) + "@" + cycle_text(int64_t(e.first) - int64_t(f));
  printf("  %s, %s, X registered at %s: taken with MSHR@cycle%s\n", own_variant_name(variant),
         next_path ? "next line" : "port only", cycle_text(offset).c_str(), outcome.c_str());

  // Taken in the cycle after registration. Before the fill's MSHR has taken its last beat the
  // request waits on it, and from then on it is stale, because X was installed after the lookup.
  // Y's fill leaves X to a ReadUnique of its own.
  uint64_t decided = registered + 1;
  if (!check(b, !b.own_log.empty() && b.own_log[0].first == decided,
             "X taken at " + cycle_text(int64_t(decided) - int64_t(f))))
    return false;
  unsigned id = b.own_log[0].second;
  unsigned rs = b.l2().count(line_of(x), REQ_RS), ru = b.l2().count(line_of(x), REQ_RU);
  unsigned upg = b.l2().count(line_of(x), REQ_UPG);
  if (variant == 2) {
    check(b, id != m || decided >= f + 2, "X waits on Y's MSHR " + std::to_string(m));
    check(b, ru == 1 && upg == 0 && rs == 0 && b.own_log.size() == 1,
          "one ReadUnique for X, saw " + std::to_string(ru) + " ReadUnique, " + std::to_string(upg) + " Upgrade, " +
              std::to_string(rs) + " ReadShared and " + std::to_string(b.own_log.size()) + " requests taken");
    check(b, b.l2().count(line_of(y), REQ_RS) == 1, "one ReadShared for Y");
  } else {
    unsigned want = decided < f ? m : 0;
    check(b, id == want, "X taken with MSHR " + std::to_string(id) + ", expected " + std::to_string(want));
    // The load's allocation put X's way into the allocator's victim history, and only a stale
    // Upgrade uses that entry. So the first Upgrade after the new lookup in S is stale too, and the
    // second one goes to the L2.
    unsigned requests = variant == 1 ? 3 : 1;
    if (variant == 1)
      check(b, b.own_log.size() == 3 && b.own_log[1].second == 0, "the first Upgrade taken as stale");
    check(b, rs == 1 && ru == 0 && upg == (variant == 1 ? 1u : 0u) && b.own_log.size() == requests,
          "one ReadShared for X and " + std::string(variant == 1 ? "one Upgrade" : "no ownership request") +
              " on the link, saw " + std::to_string(rs) + " ReadShared, " + std::to_string(ru) + " ReadUnique, " +
              std::to_string(upg) + " Upgrade and " + std::to_string(b.own_log.size()) + " requests taken");
  }
  return b.final_check();
}

bool test_own_at_last_beat(Ctx &c) {
  bool ok = true;
  for (unsigned path = 0; path < 2 && ok; path++)
    for (unsigned variant = 0; variant < 3 && ok; variant++) {
      OwnSweep timing;
      ok = own_sweep_run(c, variant, path == 1, true, 0, timing);
      for (int offset = -2; offset <= 2 && ok; offset++)
        ok = own_sweep_run(c, variant, path == 1, false, offset, timing);
    }
  return ok;
}

bool bandwidth(Ctx &c, bool stream_miss) {
  BenchConfig cfg;
  cfg.seed = c.seed;
  Bench b(cfg, c.argc, c.argv);
  const unsigned lines = stream_miss ? 2048 : 512;
  uint64_t base = 0x20000000ull;
  unsigned loads = 0;
  for (unsigned i = 0; i < lines; i++) {
    if (stream_miss) {
      b.load(base + uint64_t(i) * 64 + (i % 8) * 8);
      loads++;
    } else {
      for (unsigned dw = 0; dw < 8; dw++, loads++) b.load(base + uint64_t(i) * 64 + dw * 8);
    }
  }
  uint64_t start = b.cycle();
  if (!b.run_until([&] { return b.loads_done(); }, 200000, "stream")) return false;
  uint64_t end = b.cycle();
  const L2Stats &s = b.l2().stats();
  double total = double(end - start);
  double sustained = double(s.fill_bytes) / double(s.last_fill - s.first_read + 1);
  double beats = double(s.fill_bytes) / double(s.last_fill - s.first_fill + 1);
  printf("  %s: %u loads over %u lines in %.0f cycles; fill %llu bytes: %.2f B/cycle from first "
         "request to last beat, %.2f B/cycle first to last beat, %.2f B/cycle over the run; loads %.2f "
         "B/cycle\n",
         stream_miss ? "streaming miss, one load per line" : "unit stride", loads, lines, total,
         (unsigned long long)s.fill_bytes, sustained, beats, double(s.fill_bytes) / total, 8.0 * loads / total);
  uint64_t passes = b.hits + b.misses + b.conflicts + b.races;
  printf("  %.2f passes per load: %llu hit (%llu from the fill beat), %llu bank or tag port lost, %llu "
         "fill_race, %llu miss (%llu FULL, %llu RETRY)\n",
         double(passes) / loads, (unsigned long long)b.hits, (unsigned long long)b.from_fill_hits,
         (unsigned long long)b.conflicts,
         (unsigned long long)b.races, (unsigned long long)b.misses, (unsigned long long)b.fulls,
         (unsigned long long)b.retries);
  check(b, s.fill_bytes == uint64_t(lines) * 64, "every line filled once");
  if (stream_miss)
    check(b, sustained >= 0.8 * 32, "fill bandwidth " + std::to_string(sustained) + " B/cycle below the 25.6 target");
  return b.final_check(400000);
}

bool test_bw_stream_miss(Ctx &c) { return bandwidth(c, true); }
bool test_bw_unit_stride(Ctx &c) { return bandwidth(c, false); }

// A fill made before a reset of 20 cycles is older than the 16-cycle victim rule, so a miss to an
// empty set that reaches LS4 in the first cycles after the reset allocates at once
bool test_reset_fresh_victim(Ctx &c) {
  BenchConfig cfg;
  cfg.seed = c.seed;
  Bench b(cfg, c.argc, c.argv);
  for (unsigned set = 20; set < 24; set++) {
    if (!preload(b, {pa_of(set, 1)})) return false;
    b.run(4);
    b.reset(20, false);
    if (b.failed()) return false;
    unsigned id = issue(b, 0, pa_of(set, 2, 3));
    if (!wait_load(b, id)) return false;
    const Pass &first = b.ld(id).history[0];
    printf("  set %u: first pass after reset at %llu, %s\n", set, (unsigned long long)first.ls0,
           pass_text(first).c_str());
    check(b, first.miss_sent && first.result == MISS_ALLOC,
          "set " + std::to_string(set) + ": a miss to an empty set allocates on its first pass: " +
              pass_text(first));
    if (b.failed()) return false;
  }
  return b.final_check();
}

// The same physical line seen through another colour (VA[13:12])
uint64_t under(uint64_t pa, unsigned colour) { return (pa & ~uint64_t{0x3000}) | (uint64_t(colour) << 12); }

// A miss is allocated while its line is dirty in the cache under another colour, and that copy is
// then evicted while no request credit is free. The miss's read must wait for the WriteBackAck of
// the copy, for a load (ReadShared) and for a store (ReadUnique). The load variant goes on with a
// store through the new colour and another hart's write to the line, and both must reach memory.
bool test_alias_read_waits_wb_ack(Ctx &c) {
  BenchConfig cfg;
  cfg.seed = c.seed;
  cfg.l2.req_credits = 1;
  Bench b(cfg, c.argc, c.argv);
  b.alias_mode = true;
  const unsigned colour2 = 2;
  for (unsigned variant = 0; variant < 2; variant++) {
    // Line L under colour 1 (sets 0x40 to 0x7f), dirty, with the other three ways filled
    unsigned set = 0x4d + 2 * variant;
    uint64_t pa = pa_of(set, 1);
    uint64_t line = line_of(pa);
    uint64_t other = pa_of(0x10 + variant, 9);
    b.store(pa + 8, 3, 0x0123456789abcdefull + variant);
    if (!b.run_until([&] { return b.sb_empty(); }, 3000, "store through colour 1")) return false;
    if (!preload(b, {pa_of(set, 2), pa_of(set, 3), pa_of(set, 4)})) return false;
    b.run(40);

    // The only request credit goes to an unrelated read and stays with the L2
    b.l2().hold_wb_ack(line, true);
    b.l2().hold_req_credits(true);
    unsigned lo = issue(b, 0, other);
    if (!b.run_until([&] { return b.l2().count(line_of(other), REQ_RS) == 1; }, 200, "unrelated read"))
      return false;
    unsigned reads = b.l2().count(line, REQ_RS) + b.l2().count(line, REQ_RU);

    // Miss to L under colour 2 while the colour-1 copy is still in the cache
    int la = -1;
    if (variant == 0) {
      la = int(b.load_alias(under(pa, colour2) + 16, pa + 16, 0));
      b.issue_now(0, unsigned(la));
      if (!b.run_until([&] { return !b.ld(unsigned(la)).history.empty(); }, 50, "colour-2 miss"))
        return false;
      const Pass &first = b.ld(unsigned(la)).history[0];
      if (!check(b, first.miss_sent && first.result == MISS_ALLOC,
                 "colour-2 load allocates an MSHR: " + pass_text(first)))
        return false;
    } else {
      b.store(pa + 24, 3, 0x5a5a5a5a0f0f0f0full, int(colour2));
      if (!b.run_until(
              [&] {
                SbLine *s = b.sb_find(line);
                return s && s->st == SbLine::OWN_WAIT;
              },
              300, "colour-2 ownership request"))
        return false;
    }

    // Misses in the colour-1 set until L is evicted into the write-back buffer
    bool left = false;
    for (unsigned tag = 5; tag < 10 && !left; tag++) {
      b.load(pa_of(set, tag));
      b.run(30);
      for (auto &e : b.line_left_log)
        if (e.first == line) left = true;
    }
    if (!check(b, left, "line " + hex(line) + " evicted from its colour-1 set")) return false;
    b.run(10);

    // The WriteBack goes out first, and L's read waits for its ack
    b.l2().hold_req_credits(false);
    if (!b.run_until([&] { return b.l2().wb_seen(line); }, 300, "WriteBack of L")) return false;
    b.run(300);
    check(b, b.l2().count(line, REQ_RS) + b.l2().count(line, REQ_RU) == reads,
          "no read of line " + hex(line) + " while its WriteBack waits for the WriteBackAck");
    b.l2().hold_wb_ack(line, false);
    if (variant == 0) {
      if (!wait_load(b, unsigned(la), 1000)) return false;
    } else if (!b.run_until([&] { return b.sb_empty(); }, 1000, "colour-2 store")) {
      return false;
    }
    if (!wait_load(b, lo, 1000)) return false;
    check(b, b.l2().count(line, REQ_RS) + b.l2().count(line, REQ_RU) == reads + 1,
          "one read of line " + hex(line) + " after the WriteBackAck");
    if (b.failed()) return false;

    if (variant == 0) {
      // A store through colour 2, then another hart's write of another doubleword
      b.store(pa + 40, 3, 0x0fedcba987654321ull, int(colour2));
      if (!b.run_until([&] { return b.sb_empty(); }, 2000, "colour-2 store")) return false;
      int token = b.l2().force_snoop(line, SNP_INVALID, 3, 0x7777000011112222ull);
      if (!b.run_until([&] { return b.l2().snoop_record(token).done; }, 500, "other hart's write"))
        return false;
      unsigned lb = b.load_alias(under(pa, colour2) + 24, pa + 24, 1);
      b.issue_now(1, lb);
      if (!wait_load(b, lb)) return false;
    }
  }
  return b.final_check();
}

// Random traffic in which every load and store picks the colour of its line at random, with slow
// WriteBackAcks, so misses meet evictions of their lines under other colours in every order
bool test_random_alias(Ctx &c) {
  BenchConfig cfg = random_config(c.seed, false);
  cfg.l2.wb_ack_latency = 20 + c.seed * 37 % 120;
  Bench b(cfg, c.argc, c.argv);
  b.alias_mode = true;
  std::vector<uint64_t> pool;
  for (unsigned set = 0; set < 4; set++)
    for (unsigned tag = 0; tag < 6; tag++) pool.push_back(pa_of(set * 29 % 64 + 0x40, tag));
  std::vector<uint64_t> lines;
  for (uint64_t pa : pool) lines.push_back(line_of(pa));
  b.l2().set_agent_lines(lines);
  auto &rng = b.rng();
  auto pick = [&](unsigned size) {
    uint64_t off = (rng() % 64) & ~uint64_t((1u << size) - 1);
    return (pool[rng() % pool.size()] & ~uint64_t(63)) + off;
  };
  auto colour = [&] { return unsigned(rng() % 4); };
  for (unsigned k = 0; k < 40000 && !b.failed(); k++) {
    for (int n = 0; n < 2; n++)
      if (std::uniform_real_distribution<double>(0, 1)(rng) < 0.6 && b.loads_queued() < 4) {
        uint64_t pa = pick(3);
        b.load_alias((pa & ~uint64_t{0x3000}) | (uint64_t(colour()) << 12), pa, -1, true);
      }
    if (std::uniform_real_distribution<double>(0, 1)(rng) < 0.15) {
      unsigned size = unsigned(rng() % 4);
      b.store(pick(size), size, rng(), int(colour()));
    }
    b.step();
  }
  if (b.failed()) return false;
  bool ok = b.final_check();
  const L2Stats &s = b.l2().stats();
  printf("  %llu loads, %llu drain writes, %llu WriteBacks (%llu dropped), %llu colour snoops, "
         "%llu snoops, %llu agent writes\n",
         (unsigned long long)b.completed, (unsigned long long)b.sb_writes_ok,
         (unsigned long long)s.requests[REQ_WB], (unsigned long long)s.dropped_wb,
         (unsigned long long)s.colour_snoops, (unsigned long long)s.snoops,
         (unsigned long long)s.agent_writes);
  return ok;
}

// Loads to three sets of twelve lines each, so that nearly every miss evicts, beside a few stores,
// a SnpShared or SnpInvalid of one of those lines about every ten cycles and an L2 that answers in
// 2 to 12 cycles. Fills then often land on a way whose eviction waited in the queue behind a snoop
bool test_evict_snoop_churn(Ctx &c) {
  BenchConfig cfg;
  cfg.seed = c.seed;
  cfg.l2.latency = 2;
  cfg.l2.delay_rate = 0.05;
  cfg.l2.delay_max = 10;
  cfg.l2.modified_rate = 0.3;
  Bench b(cfg, c.argc, c.argv);
  std::vector<uint64_t> pool;
  for (unsigned set = 0; set < 3; set++)
    for (unsigned tag = 0; tag < 12; tag++) pool.push_back(pa_of(set, tag));
  auto &rng = b.rng();
  unsigned snoops = 0;
  for (unsigned k = 0; k < 40000 && !b.failed(); k++) {
    for (int n = 0; n < 2; n++)
      if (b.loads_queued() < 4 && rng() % 10 < 7) b.load(pool[rng() % pool.size()] + 8 * (rng() % 8));
    if (rng() % 100 < 3) b.store(pool[rng() % pool.size()] + 8 * (rng() % 8), 3, rng());
    if (rng() % 10 == 0) {
      b.l2().force_snoop(line_of(pool[rng() % pool.size()]), rng() % 2 ? SNP_SHARED : SNP_INVALID);
      snoops++;
    }
    b.step();
  }
  if (b.failed()) return false;
  bool ok = b.final_check();
  const L2Stats &s = b.l2().stats();
  printf("  %llu loads (%llu miss passes), %u snoops forced, %llu sent (%llu with data), %llu WriteBacks\n",
         (unsigned long long)b.completed, (unsigned long long)b.misses, snoops, (unsigned long long)s.snoops,
         (unsigned long long)s.snoop_data, (unsigned long long)s.requests[REQ_WB]);
  return ok;
}

// A dirty line under colour 1 is evicted around the cycle that the L2's colour snoop for a
// colour-2 ReadShared of it arrives, at every offset of a sweep. The colour-2 copy is then granted,
// stored to and evicted again while the first write-back entry still waits for its WriteBackAck,
// and another hart's write snoops the line. Only the second entry holds the store, so it must
// answer that snoop, and the L2 must end with both writes.
bool test_wbb_snoop_after_regrant(Ctx &c) {
  BenchConfig cfg;
  cfg.seed = c.seed;
  cfg.l2.req_credits = 1;
  Bench b(cfg, c.argc, c.argv);
  b.alias_mode = true;
  const unsigned colour2 = 2;
  unsigned from_entry = 0;
  for (int offset = -12; offset <= 12; offset++) {
    unsigned low = unsigned(offset + 12) * 3 % 64;
    unsigned set1 = 0x40 | low, set2 = 0x80 | low;
    uint64_t pa = pa_of(set1, 1);
    uint64_t line = line_of(pa);
    std::string at = "offset " + std::to_string(offset) + ": ";

    // L dirty under colour 1 with the other ways full, and three other lines in its colour-2 set
    b.store(pa + 8, 3, 0x1111000000000000ull + unsigned(offset + 12));
    if (!b.run_until([&] { return b.sb_empty(); }, 3000, at + "store through colour 1")) return false;
    if (!preload(b, {pa_of(set1, 2), pa_of(set1, 3), pa_of(set1, 4), pa_of(set2, 2), pa_of(set2, 3),
                     pa_of(set2, 4)}))
      return false;
    b.run(40);

    // The colour-2 read reaches the L2, which holds it and keeps the only request credit, so the
    // WriteBack of the colour-1 copy cannot overtake the colour snoop
    b.l2().hold_wb_ack(line, true);
    b.l2().hold_line(line, true);
    b.l2().hold_req_credits(true);
    unsigned reads = b.l2().count(line, REQ_RS);
    unsigned la = b.load_alias(under(pa, colour2) + 16, pa + 16, 0);
    b.issue_now(0, la);
    if (!b.run_until([&] { return b.l2().count(line, REQ_RS) == reads + 1; }, 200,
                     at + "colour-2 read"))
      return false;
    b.run(5);

    // The L2 starts the read and sends the colour snoop, and a miss in the colour-1 set evicts L
    int tokens = b.l2().snoop_tokens();
    unsigned le;
    uint64_t released;
    if (offset < 0) {
      le = issue(b, 1, pa_of(set1, 5));
      b.run(uint64_t(-offset));
      released = b.cycle();
      b.l2().hold_line(line, false);
    } else {
      released = b.cycle();
      b.l2().hold_line(line, false);
      b.run(uint64_t(offset));
      le = issue(b, 1, pa_of(set1, 5));
    }
    if (!wait_load(b, la, 2000)) return false;
    int colour_snoop = -1;
    for (int t = tokens; t < b.l2().snoop_tokens(); t++)
      if (b.l2().snoop_record(t).line == line) colour_snoop = t;
    if (!check(b, colour_snoop >= 0, at + "colour snoop of line " + hex(line))) return false;
    const SnoopRecord &first = b.l2().snoop_record(colour_snoop);
    bool entry = first.with_data && first.state == ST_I;
    from_entry += entry;
    printf("  offset %3d: colour snoop sent %lld cycles after the release, evicting load at LS0 %+lld, "
           "answered %s\n",
           offset, (long long)(first.sent - released),
           b.ld(le).history.empty() ? 0ll : (long long)(b.ld(le).history[0].ls0 - first.sent),
           entry ? "from the write-back buffer" : "from the cache");

    // GrantAck and the colour-1 WriteBack go out, and a store through colour 2 makes L dirty again
    b.l2().hold_req_credits(false);
    if (!wait_load(b, le, 2000)) return false;
    b.store(pa + 40, 3, 0x2222000000000000ull + unsigned(offset + 12), int(colour2));
    if (!b.run_until([&] { return b.sb_empty(); }, 3000, at + "store through colour 2")) return false;

    // An unrelated read takes the only credit, and misses in the colour-2 set evict L again, so its
    // second WriteBack waits in the write-back buffer
    b.l2().hold_req_credits(true);
    uint64_t unrelated = pa_of(0xc0 | low, 9);
    unsigned lu = issue(b, 0, unrelated);
    if (!b.run_until([&] { return b.l2().count(line_of(unrelated), REQ_RS) == 1; }, 200,
                     at + "unrelated read"))
      return false;
    size_t left0 = b.line_left_log.size();
    bool left = false;
    std::vector<unsigned> fillers;
    for (unsigned tag = 5; tag < 10 && !left; tag++) {
      fillers.push_back(b.load(pa_of(set2, tag)));
      b.run(30);
      for (size_t i = left0; i < b.line_left_log.size(); i++)
        if (b.line_left_log[i].first == line) left = true;
    }
    if (!check(b, left, at + "line " + hex(line) + " evicted from its colour-2 set")) return false;
    b.run(10);

    // Another hart's write. The L2 model fails the snoop if its answer leaves the store behind.
    int token = b.l2().force_snoop(line, SNP_INVALID, 3, 0x3333000000000000ull + unsigned(offset + 12));
    if (!b.run_until([&] { return b.l2().snoop_record(token).done; }, 500, at + "other hart's write"))
      return false;
    const SnoopRecord &rec = b.l2().snoop_record(token);
    check(b, rec.with_data && rec.state == ST_I,
          at + "snoop of the colour-2 copy answered from the write-back buffer, got state " +
              std::to_string(rec.state) + (rec.with_data ? " with data" : " without data"));
    if (b.failed()) return false;

    b.l2().hold_req_credits(false);
    b.l2().hold_wb_ack(line, false);
    if (!wait_load(b, lu, 2000)) return false;
    for (unsigned id : fillers)
      if (!wait_load(b, id, 2000)) return false;
    unsigned lb = b.load_alias(under(pa, colour2) + 40, pa + 40, 1);
    b.issue_now(1, lb);
    if (!wait_load(b, lb)) return false;
    unsigned lc = b.load_alias(under(pa, colour2) + 24, pa + 24, 0);
    b.issue_now(0, lc);
    if (!wait_load(b, lc)) return false;
  }
  printf("  %u of 25 colour snoops answered from the write-back buffer\n", from_entry);
  check(b, from_entry > 0, "some colour snoop met the colour-1 copy in the write-back buffer");
  return b.final_check();
}

}  // namespace

int main(int argc, char **argv) {
  std::map<std::string, std::function<bool(Ctx &)>> tests = {
      {"hit_both_pipes", test_hit_both_pipes},
      {"miss_fill_replay", test_miss_fill_replay},
      {"dr1_same_cycle", test_dr1_same_cycle},
      {"dr1_back_to_back", test_dr1_back_to_back},
      {"fill_race", test_fill_race},
      {"dirty_victims_min_credit", test_dirty_victims},
      {"dr2_snoop_between_writes", test_dr2_snoop_between_writes},
      {"snoop_around_drain_write", test_snoop_around_drain_write},
      {"fill_error_by_id", test_fill_error_by_id},
      {"ownership_error", test_ownership_error},
      {"snoop_hits_wbb", test_snoop_hits_wbb},
      {"upgrade_lost", test_upgrade_lost},
      {"upgrade_bare_grant", test_upgrade_bare_grant},
      {"plru_hit_touch", test_plru_hit_touch},
      {"urgent_drain", test_urgent_drain},
      {"bank_conflict", test_bank_conflict},
      {"pin_alloc_race", test_pin_alloc_race},
      {"own_request_held", test_own_request_held},
      {"colour_alias", test_colour_alias},
      {"bank_same_row", test_bank_same_row},
      {"dr14_one_allocation", test_dr14_one_allocation},
      {"dr15_lookup_victim", test_dr15_lookup_victim},
      {"dr16_merge_at_last_beat", test_dr16_merge_at_last_beat},
      {"dr17_full_wake", test_dr17_full_wake},
      {"own_at_last_beat", test_own_at_last_beat},
      {"random_mixed", test_random_mixed},
      {"random_mixed_relookup", test_random_mixed_relookup},
      {"random_mixed_next", test_random_mixed_next},
      {"random_errors", test_random_errors},
      {"random_errors_relookup", test_random_errors_relookup},
      {"reset_mid_traffic", test_reset_mid_traffic},
      {"reset_mid_traffic_relookup", test_reset_mid_traffic_relookup},
      {"bw_stream_miss", test_bw_stream_miss},
      {"bw_unit_stride", test_bw_unit_stride},
      {"reset_fresh_victim", test_reset_fresh_victim},
      {"alias_read_waits_wb_ack", test_alias_read_waits_wb_ack},
      {"random_alias", test_random_alias},
      {"evict_snoop_churn", test_evict_snoop_churn},
      {"wbb_snoop_after_regrant", test_wbb_snoop_after_regrant},
  };
  std::string name;
  uint64_t seed = 1;
  for (int i = 1; i < argc; i++) {
    if (!strcmp(argv[i], "--test") && i + 1 < argc) name = argv[++i];
    else if (!strcmp(argv[i], "--seed") && i + 1 < argc) seed = strtoull(argv[++i], nullptr, 0);
    else if (!strcmp(argv[i], "--list")) {
      for (auto &t : tests) printf("%s\n", t.first.c_str());
      return 0;
    }
  }
  auto it = tests.find(name);
  if (it == tests.end()) {
    printf("FAIL %s: no such test\n", name.c_str());
    return 2;
  }
  Ctx ctx{argc, argv, seed};
  bool ok = false;
  std::string reason;
  try {
    ok = it->second(ctx);
  } catch (const std::exception &e) {
    reason = e.what();
  }
  std::string label = name + " seed " + std::to_string(seed);
  if (ok) {
    printf("PASS %s\n", label.c_str());
    return 0;
  }
  printf("FAIL %s%s%s\n", label.c_str(), reason.empty() ? "" : ": ", reason.c_str());
  return 1;
}
