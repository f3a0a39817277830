// gl_mdp unit testbench: directed and random tests against mdp::Model
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vgl_mdp.h"
#include "mdp_model.h"
#include "verilated.h"
#if VM_COVERAGE
#include "verilated_cov.h"
#endif

#ifndef MDP_CLEAR_PERIOD
#error "MDP_CLEAR_PERIOD must match the CLEAR_PERIOD the bench was built with"
#endif

using mdp::Inputs;
using mdp::kLoadLanes;
using mdp::Outputs;

namespace {

constexpr unsigned kClearPeriod = MDP_CLEAR_PERIOD;
constexpr uint64_t kCycleLimit = 200000;

// Drives the DUT and the model with the same inputs and compares every output
class Bench {
 public:
  explicit Bench(uint64_t seed) : model_(kClearPeriod) {
    context_.randReset(2);
    context_.randSeed(static_cast<int>(seed));
    dut_ = std::make_unique<Vgl_mdp>(&context_);
  }

  ~Bench() {
    dut_->final();
#if VM_COVERAGE
    context_.coveragep()->write(Verilated::defaultContextp()->coverageFilename());
#endif
  }

  Inputs in;
  Outputs out;

  uint64_t cycle() const { return cycle_; }
  const mdp::Model &model() const { return model_; }
  unsigned errors() const { return errors_; }

  void fail(const std::string &what) {
    if (errors_ < 20) std::printf("cycle %llu: %s\n", static_cast<unsigned long long>(cycle_), what.c_str());
    errors_++;
  }

  void reset(unsigned cycles) {
    for (unsigned c = 0; c < cycles; c++) {
      in = Inputs{};
      apply();
      dut_->i_rst_n = 0;
      dut_->eval();
      clock();
      model_.reset();
      cycle_++;
    }
    dut_->i_rst_n = 1;
    in = Inputs{};
  }

  // One cycle with the inputs in `in`: compare, clock, then clear the inputs
  void tick() {
    apply();
    dut_->i_rst_n = 1;
    dut_->eval();
    read(out);
    Outputs expected = model_.outputs(in);
    for (unsigned lane = 0; lane < kLoadLanes; lane++) {
      if (out.ld_block[lane] != expected.ld_block[lane]) {
        fail("o_ld_block[" + std::to_string(lane) + "] is " + std::to_string(out.ld_block[lane]) + ", model " +
             std::to_string(expected.ld_block[lane]));
      }
      if (!in.disp_ld_valid[lane] || in.flush_valid) continue;
      if (out.wait[lane] != expected.wait[lane]) {
        fail("o_disp_ld_wait[" + std::to_string(lane) + "] is " + std::to_string(out.wait[lane]) + ", model " +
             std::to_string(expected.wait[lane]));
      } else if (out.wait[lane] && out.wait_idx[lane] != expected.wait_idx[lane]) {
        fail("o_disp_ld_wait_idx[" + std::to_string(lane) + "] is " + std::to_string(out.wait_idx[lane]) +
             ", model " + std::to_string(expected.wait_idx[lane]));
      }
    }
    for (unsigned slot = 0; slot < mdp::kStqDepth; slot++) {
      if (out.resolved[slot] != expected.resolved[slot]) {
        fail("set-resolved flag of slot " + std::to_string(slot) + " is " + std::to_string(out.resolved[slot]) +
             ", model " + std::to_string(expected.resolved[slot]));
      }
    }
    for (unsigned slot = mdp::kStqDepth; slot < mdp::kStqPortSlots; slot++) {
      if (!((dut_->o_st_set >> (7 + slot)) & 1)) fail("slot " + std::to_string(slot) + " past STQ_SLOTS not resolved");
    }
    if (out.set_wake_valid != expected.set_wake_valid) {
      fail("set wake is " + std::to_string(out.set_wake_valid) + ", model " + std::to_string(expected.set_wake_valid));
    } else if (out.set_wake_valid && out.set_wake_idx != expected.set_wake_idx) {
      fail("set wake slot is " + std::to_string(out.set_wake_idx) + ", model " + std::to_string(expected.set_wake_idx));
    }
    clock();
    model_.step(in);
    in = Inputs{};
    in.enable = enable_;
    cycle_++;
    if (context_.gotFinish()) fail("an assertion stopped the simulation");
  }

  void idle(unsigned cycles) {
    for (unsigned c = 0; c < cycles; c++) tick();
  }

  void set_enable(bool enable) {
    enable_ = enable;
    in.enable = enable;
  }

 private:
  void apply() {
    Vgl_mdp &d = *dut_;
    d.i_enable = in.enable;
    d.i_dec_ld_valid = 0;
    d.i_disp_ld_valid = 0;
    d.i_disp_st_older = 0;
    for (unsigned lane = 0; lane < kLoadLanes; lane++) {
      d.i_dec_ld_valid |= in.dec_ld_valid[lane] << lane;
      d.i_dec_ld_pc[lane] = in.dec_ld_pc[lane];
      d.i_dec_ld_tag[lane] = in.dec_ld_tag[lane];
      d.i_disp_ld_valid |= in.disp_ld_valid[lane] << lane;
      d.i_disp_ld_pc[lane] = in.disp_ld_pc[lane];
      d.i_disp_ld_tag[lane] = in.disp_ld_tag[lane];
      d.i_disp_ldq_idx[lane] = in.disp_ldq_idx[lane];
      d.i_disp_st_older |= in.disp_st_older[lane] << lane;
    }
    d.i_dec_st_valid = in.dec_st_valid;
    d.i_dec_st_pc = in.dec_st_pc;
    d.i_dec_st_tag = in.dec_st_tag;
    d.i_disp_st_valid = in.disp_st_valid;
    d.i_disp_st_pc = in.disp_st_pc;
    d.i_disp_st_tag = in.disp_st_tag;
    d.i_disp_stq_idx = in.disp_stq_idx;
    d.i_disp_st_rob_id = in.disp_st_rob;
    d.i_st_addr_wake_valid = in.wake_valid;
    d.i_st_addr_wake_idx = in.wake_idx;
    d.i_violation_valid = in.violation_valid;
    d.i_violation_ldq_idx = in.violation_ldq_idx;
    d.i_violation_stq_idx = in.violation_stq_idx;
    d.i_flush_valid = in.flush_valid;
    d.i_flush_rob_id = in.flush_rob;
    d.i_flush_inclusive = in.flush_inclusive;
    d.i_rob_head = in.rob_head;
  }

  void read(Outputs &o) {
    for (unsigned lane = 0; lane < kLoadLanes; lane++) {
      o.ld_block[lane] = (dut_->o_ld_block >> lane) & 1;
      o.wait[lane] = (dut_->o_disp_ld_wait >> lane) & 1;
      o.wait_idx[lane] = dut_->o_disp_ld_wait_idx[lane];
    }
    // o_st_set packs the flags above the wake valid bit and the 6-bit wake slot
    uint64_t set = dut_->o_st_set;
    for (unsigned slot = 0; slot < mdp::kStqDepth; slot++) o.resolved[slot] = (set >> (7 + slot)) & 1;
    o.set_wake_valid = (set >> 6) & 1;
    o.set_wake_idx = set & 0x3f;
  }

  void clock() {
    dut_->i_clk = 1;
    dut_->eval();
    context_.timeInc(1);
    dut_->i_clk = 0;
    dut_->eval();
    context_.timeInc(1);
  }

  VerilatedContext context_;
  std::unique_ptr<Vgl_mdp> dut_;
  mdp::Model model_;
  uint64_t cycle_ = 0;
  unsigned errors_ = 0;
  bool enable_ = true;
};

// A small in-order front end for the directed tests: decode tags, slots and
// ROB ids handed out in program order
struct Op {
  bool store = false;
  uint64_t pc = 0;
  unsigned tag = 0;
  unsigned slot = 0;
  unsigned rob = 0;
  // An atomic's LDQ slot; its STQ slot is in slot
  unsigned load_slot = 0;
};

class Front {
 public:
  explicit Front(Bench &bench) : b_(bench) {}

  Op decode_load(uint64_t pc, unsigned lane = 0) {
    Op op{false, pc, next_tag(), 0, 0};
    b_.in.dec_ld_valid[lane] = true;
    b_.in.dec_ld_pc[lane] = pc;
    b_.in.dec_ld_tag[lane] = op.tag;
    return op;
  }

  Op decode_store(uint64_t pc) {
    Op op{true, pc, next_tag(), 0, 0};
    b_.in.dec_st_valid = true;
    b_.in.dec_st_pc = pc;
    b_.in.dec_st_tag = op.tag;
    return op;
  }

  // An atomic looked up on a load lane and on the store lane under one tag
  Op decode_atomic(uint64_t pc, unsigned lane) {
    Op op{true, pc, next_tag(), 0, 0};
    b_.in.dec_ld_valid[lane] = true;
    b_.in.dec_ld_pc[lane] = pc;
    b_.in.dec_ld_tag[lane] = op.tag;
    b_.in.dec_st_valid = true;
    b_.in.dec_st_pc = pc;
    b_.in.dec_st_tag = op.tag;
    return op;
  }

  // Both parts under one ROB id and the lookup's tag. The store part is not
  // older than its own load lane.
  void dispatch_atomic(Op &op, unsigned lane) {
    dispatch_store(op);
    op.load_slot = take_load_slot(op, lane, false);
  }

  void dispatch_store(Op &op) {
    op.slot = stq_tail_;
    op.rob = rob_++;
    stq_tail_ = (stq_tail_ + 1) % mdp::kStqDepth;
    b_.in.disp_st_valid = true;
    b_.in.disp_st_pc = op.pc;
    b_.in.disp_st_tag = op.tag;
    b_.in.disp_stq_idx = op.slot;
    b_.in.disp_st_rob = op.rob;
  }

  // Lane 1 only with lane 0 and after it; a store in the same group counts as
  // older when asked
  void dispatch_load(Op &op, unsigned lane = 0, bool store_older = false) {
    op.rob = rob_++;
    op.slot = take_load_slot(op, lane, store_older);
  }

  // The next LDQ slot, dispatched on this lane
  unsigned take_load_slot(const Op &op, unsigned lane, bool store_older) {
    unsigned slot = ldq_tail_;
    ldq_tail_ = (ldq_tail_ + 1) % mdp::kLdqDepth;
    b_.in.disp_ld_valid[lane] = true;
    b_.in.disp_ld_pc[lane] = op.pc;
    b_.in.disp_ld_tag[lane] = op.tag;
    b_.in.disp_ldq_idx[lane] = slot;
    b_.in.disp_st_older[lane] = store_older;
    return slot;
  }

  void wake(const Op &store) {
    b_.in.wake_valid = true;
    b_.in.wake_idx = store.slot;
  }

  // Flush from this instruction, inclusive; the STQ tail moves back to its slot
  // when it is a store
  void flush_from(const Op &op, unsigned rob_head) {
    b_.in.flush_valid = true;
    b_.in.flush_rob = op.rob;
    b_.in.flush_inclusive = true;
    b_.in.rob_head = rob_head;
    if (op.store) stq_tail_ = op.slot;
    rob_ = op.rob;
  }

  // Stores of an untrained PC up to this STQ slot, one a cycle, each given its
  // address when asked
  void fill_to(unsigned slot, bool address) {
    std::deque<Op> decoded, dispatched;
    while (stq_tail_ != slot || !decoded.empty() || !dispatched.empty()) {
      if (!dispatched.empty()) {
        wake(dispatched.front());
        dispatched.pop_front();
      }
      if (!decoded.empty()) {
        dispatch_store(decoded.front());
        dispatched.push_back(decoded.front());
        decoded.pop_front();
        if (!address) dispatched.clear();
      }
      unsigned pending = static_cast<unsigned>(decoded.size());
      if ((stq_tail_ + pending) % mdp::kStqDepth != slot) decoded.push_back(decode_store(kFillerPc));
      b_.tick();
    }
  }

  // Stores of these PCs decoded and dispatched one a cycle; the last dispatch
  // is left for the next tick
  std::vector<Op> stores(const std::vector<uint64_t> &pcs) {
    std::vector<Op> ops;
    for (uint64_t pc : pcs) {
      ops.push_back(decode_store(pc));
      b_.tick();
      dispatch_store(ops.back());
    }
    return ops;
  }

  std::vector<Op> stores(uint64_t pc, unsigned count) { return stores(std::vector<uint64_t>(count, pc)); }

  // A load decoded in this tick and dispatched in the next; the bench's outputs
  // then hold its answer
  Op load(uint64_t pc) {
    Op op = decode_load(pc);
    b_.tick();
    dispatch_load(op);
    b_.tick();
    return op;
  }

  unsigned stq_tail() const { return stq_tail_; }

  // The LDQ tail moves back to a squashed load's slot
  void reuse_ldq_from(const Op &load) { ldq_tail_ = load.slot; }

  // Report a violation and let its training finish
  void violate(const Op &store, const Op &load) {
    b_.in.violation_valid = true;
    b_.in.violation_stq_idx = store.slot;
    b_.in.violation_ldq_idx = load.slot;
    b_.tick();
    b_.idle(5);
  }

  // Decode and dispatch a store and a load of these PCs, a cycle apart
  void train_pair(uint64_t store_pc, uint64_t load_pc) {
    Op s = decode_store(store_pc);
    Op l = decode_load(load_pc);
    b_.tick();
    dispatch_store(s);
    b_.tick();
    dispatch_load(l);
    b_.tick();
    violate(s, l);
    wake(s);
    b_.tick();
  }

 private:
  unsigned next_tag() {
    unsigned tag = tag_;
    tag_ = (tag_ + 1) % mdp::kDecTags;
    return tag;
  }

  Bench &b_;
  unsigned tag_ = 0;
  unsigned rob_ = 0;
  unsigned ldq_tail_ = 0;
  unsigned stq_tail_ = 0;
  static constexpr uint64_t kFillerPc = 0x6f00;
};

struct Check {
  Bench &b;
  void expect(bool condition, const std::string &what) {
    if (!condition) b.fail("expected " + what);
  }
  // The answer to the load dispatched in this lane in the last cycle
  // Whether the LDQ would release a load waiting on this slot in the last cycle
  void expect_released(unsigned slot, bool released, const std::string &what) {
    if (b.out.released(slot) != released) {
      b.fail("expected " + what + ": slot " + std::to_string(slot) + (released ? " released" : " still waited on"));
    }
  }
  void expect_wait(unsigned lane, bool wait, unsigned slot, const std::string &what) {
    if (b.out.wait[lane] != wait) {
      b.fail("expected " + what + ": o_disp_ld_wait[" + std::to_string(lane) + "] " + std::to_string(wait));
    } else if (wait && b.out.wait_idx[lane] != slot) {
      b.fail("expected " + what + ": wait on slot " + std::to_string(slot) + ", seen " +
             std::to_string(b.out.wait_idx[lane]));
    }
  }
};

// Store then load of one set: the load waits on the store's slot
bool dispatch_and_expect(Bench &b, Front &f, uint64_t store_pc, uint64_t load_pc, bool wait, const std::string &what,
                         Op *store_out = nullptr) {
  Check c{b};
  Op s = f.decode_store(store_pc);
  Op l = f.decode_load(load_pc);
  b.tick();
  f.dispatch_store(s);
  b.tick();
  f.dispatch_load(l);
  b.tick();
  c.expect_wait(0, wait, s.slot, what);
  if (store_out) {
    *store_out = s;
  } else {
    f.wake(s);
    b.tick();
  }
  return b.out.wait[0] == wait;
}

// PCs of the directed tests. Store A and loads A and B share id row 0, the
// others sit in rows of their own.
constexpr uint64_t kStoreA = 0x1000;
constexpr uint64_t kLoadA = 0x1004;
constexpr uint64_t kStoreB = 0x2400;
constexpr uint64_t kLoadB = 0x3800;
constexpr uint64_t kStoreC = 0x5a10;
constexpr uint64_t kLoadC = 0x7c20;
constexpr uint64_t kAtomic = 0x4a30;

void test_alloc(Bench &b) {
  Front f(b);
  Check c{b};
  dispatch_and_expect(b, f, kStoreA, kLoadA, false, "no wait before training");
  f.train_pair(kStoreA, kLoadA);
  c.expect(b.model().entry_valid(kStoreA) && b.model().entry_valid(kLoadA), "both entries valid after training");
  c.expect(b.model().entry_id(kStoreA) == 0 && b.model().entry_id(kLoadA) == 0, "the first new set to be id 0");
  dispatch_and_expect(b, f, kStoreA, kLoadA, true, "the load to wait after one violation");

  // A pair in different rows takes the next id
  f.train_pair(kStoreC, kLoadB);
  c.expect(b.model().entry_id(kStoreC) == 1 && b.model().entry_id(kLoadB) == 1, "the second new set to be id 1");
  dispatch_and_expect(b, f, kStoreC, kLoadB, true, "the second pair to wait");
  dispatch_and_expect(b, f, kStoreA, kLoadB, false, "no wait across sets");
}

void test_merge(Bench &b) {
  Front f(b);
  Check c{b};
  f.train_pair(kStoreA, kLoadA);  // set 0
  f.train_pair(kStoreB, kLoadB);  // set 1
  f.train_pair(kStoreB, kLoadA);  // both valid: the smaller id, 0
  c.expect(b.model().entry_id(kStoreB) == 0, "store B to move to set 0");
  c.expect(b.model().entry_id(kLoadB) == 1, "load B to stay in set 1");
  dispatch_and_expect(b, f, kStoreB, kLoadA, true, "load A to wait on store B after the merge");
  dispatch_and_expect(b, f, kStoreB, kLoadB, false, "load B no longer to wait on store B");

  // One side valid: the other joins its set
  f.train_pair(kStoreC, kLoadB);
  c.expect(b.model().entry_id(kStoreC) == 1, "store C to join set 1");
  dispatch_and_expect(b, f, kStoreC, kLoadB, true, "load B to wait on store C");

  // The last dispatched store of a set is the one waited on
  Op s1 = f.decode_store(kStoreA);
  b.tick();
  f.dispatch_store(s1);
  Op s2 = f.decode_store(kStoreB);
  b.tick();
  f.dispatch_store(s2);
  Op l = f.decode_load(kLoadA);
  b.tick();
  f.dispatch_load(l);
  b.tick();
  c.expect_wait(0, true, s2.slot, "load A to wait on the later store of set 0");
  f.wake(s1);
  b.tick();
  f.wake(s2);
  b.tick();
}

void test_lfst(Bench &b) {
  Front f(b);
  Check c{b};
  f.train_pair(kStoreA, kLoadA);

  // Cleared when the address arrives
  Op s;
  dispatch_and_expect(b, f, kStoreA, kLoadA, true, "a wait while the store has no address", &s);
  f.wake(s);
  b.tick();
  Op l = f.decode_load(kLoadA);
  b.tick();
  f.dispatch_load(l);
  b.tick();
  c.expect_wait(0, false, 0, "no wait once the address arrived");

  // An address arriving in the dispatch cycle clears the dependence too
  dispatch_and_expect(b, f, kStoreA, kLoadA, true, "a wait", &s);
  l = f.decode_load(kLoadA);
  b.tick();
  f.dispatch_load(l);
  f.wake(s);
  b.tick();
  c.expect_wait(0, false, 0, "no wait on a store whose address arrives in the same cycle");

  // Cleared by a flush that squashes the store, kept by one that does not
  dispatch_and_expect(b, f, kStoreA, kLoadA, true, "a wait", &s);
  b.in.flush_valid = true;
  b.in.flush_rob = s.rob;
  b.in.flush_inclusive = false;
  b.in.rob_head = s.rob;
  b.tick();
  l = f.decode_load(kLoadA);
  b.tick();
  f.dispatch_load(l);
  b.tick();
  c.expect_wait(0, true, s.slot, "a wait on a store that a younger flush left");
  b.in.flush_valid = true;
  b.in.flush_rob = s.rob;
  b.in.flush_inclusive = true;
  b.in.rob_head = s.rob;
  b.tick();
  l = f.decode_load(kLoadA);
  b.tick();
  f.dispatch_load(l);
  b.tick();
  c.expect_wait(0, false, 0, "no wait on a squashed store");

  // Same dispatch group: an older store is waited on, a younger one is not
  Op s2 = f.decode_store(kStoreA);
  Op l2 = f.decode_load(kLoadA);
  b.tick();
  f.dispatch_store(s2);
  f.dispatch_load(l2, 0, true);
  b.tick();
  c.expect_wait(0, true, s2.slot, "a wait on the older store of the same group");
  f.wake(s2);
  b.tick();
  Op s3 = f.decode_store(kStoreA);
  Op l3 = f.decode_load(kLoadA);
  b.tick();
  f.dispatch_store(s3);
  f.dispatch_load(l3, 0, false);
  b.tick();
  c.expect_wait(0, false, 0, "no wait on the younger store of the same group");
  f.wake(s3);
  b.tick();

  // Both load lanes of one group
  Op s4 = f.decode_store(kStoreA);
  b.tick();
  f.dispatch_store(s4);
  Op la = f.decode_load(kLoadA, 0);
  Op lb = f.decode_load(kLoadB, 1);
  b.tick();
  b.tick();
  f.dispatch_load(la, 0);
  f.dispatch_load(lb, 1);
  b.tick();
  c.expect_wait(0, true, s4.slot, "lane 0 to wait");
  c.expect_wait(1, false, 0, "lane 1 of another set not to wait");
  f.wake(s4);
  b.tick();
}

void test_clear(Bench &b) {
  Front f(b);
  Check c{b};
  f.train_pair(kStoreA, kLoadA);
  c.expect(b.model().entry_valid(kLoadA), "trained entry");
  // Step to the cycle before the clear takes effect
  uint64_t period = kClearPeriod;
  // The first cycle after reset is cycle 3 of the bench
  while ((b.cycle() - 3) % period != period - 2) b.tick();
  Op s = f.decode_store(kStoreA);
  b.tick();
  f.dispatch_store(s);
  Op before = f.decode_load(kLoadA);  // decoded in the last cycle of the period
  b.tick();
  Op after = f.decode_load(kLoadA, 1);  // decoded in the first cycle of the next
  b.tick();
  f.dispatch_load(before, 0);
  f.dispatch_load(after, 1);
  b.tick();
  c.expect_wait(0, true, s.slot, "a lookup before the clear to keep its set");
  c.expect_wait(1, false, 0, "a lookup after the clear to find no set");
  f.wake(s);
  b.tick();
  c.expect(!b.model().entry_valid(kStoreA) && !b.model().entry_valid(kLoadA), "the clear to empty the table");
}

void test_gate(Bench &b) {
  Front f(b);
  Check c{b};
  f.train_pair(kStoreA, kLoadA);

  // No live store: no block
  f.decode_load(kLoadA);
  b.tick();
  b.tick();
  b.tick();
  c.expect(!b.out.ld_block[0], "no block without a live store");

  // The store dispatched in D+1 is seen in D+2
  Op s = f.decode_store(kStoreA);
  b.tick();
  f.decode_load(kLoadA, 1);
  b.tick();
  f.dispatch_store(s);
  b.tick();
  b.tick();
  c.expect(b.out.ld_block[1], "block in D+2 for the load of a live set");
  b.tick();
  c.expect(!b.out.ld_block[1], "the block only in D+2");

  // Disabled at run time: no block and no wait
  b.set_enable(false);
  f.decode_load(kLoadA);
  b.tick();
  b.tick();
  b.tick();
  c.expect(!b.out.ld_block[0], "no block while disabled");
  b.set_enable(true);
  f.wake(s);
  b.tick();

  // The lookup of another set is not blocked
  Op s2 = f.decode_store(kStoreA);
  b.tick();
  f.dispatch_store(s2);
  f.decode_load(kLoadC);
  b.tick();
  b.tick();
  b.tick();
  c.expect(!b.out.ld_block[0], "no block for an untrained load");
  f.wake(s2);
  b.tick();
}

void test_disable(Bench &b) {
  Front f(b);
  Check c{b};
  b.set_enable(false);
  f.train_pair(kStoreA, kLoadA);
  dispatch_and_expect(b, f, kStoreA, kLoadA, false, "no wait while disabled");
  b.set_enable(true);
  dispatch_and_expect(b, f, kStoreA, kLoadA, true, "training done while disabled to count once enabled");
}

// Two stores of one set get their addresses in reverse order: the load named
// on the younger one is released two cycles after the older one's address
void test_chain(Bench &b) {
  Front f(b);
  Check c{b};
  f.train_pair(kStoreA, kLoadA);

  std::vector<Op> s = f.stores(kStoreA, 2);
  f.load(kLoadA);
  c.expect_wait(0, true, s[1].slot, "the load to wait on the last store");

  f.wake(s[1]);
  b.tick();
  c.expect_released(s[1].slot, false, "the younger store's address alone not to release the load");
  for (int k = 0; k < 4; k++) {
    b.tick();
    c.expect_released(s[1].slot, false, "no release while the older store has no address");
  }
  f.load(kLoadA);
  c.expect_wait(0, true, s[1].slot, "the LFST entry to stay live until its store is set-resolved");

  f.wake(s[0]);
  b.tick();
  c.expect_released(s[0].slot, true, "the older store, with no predecessor, released in its address cycle");
  c.expect_released(s[1].slot, false, "the younger store one cycle later");
  b.tick();
  c.expect_released(s[1].slot, false, "the younger store resolving at the end of this cycle");
  b.tick();
  c.expect_released(s[1].slot, true, "the younger store set-resolved");
  f.load(kLoadA);
  c.expect_wait(0, false, 0, "no wait once the set is resolved");

  // In address order the last store resolves in its own address cycle plus one
  std::vector<Op> t = f.stores(kStoreA, 2);
  b.tick();
  f.wake(t[0]);
  b.tick();
  f.wake(t[1]);
  b.tick();
  c.expect_released(t[1].slot, false, "the last store waiting for its predecessor's flag");
  b.tick();
  c.expect_released(t[1].slot, true, "the last store one cycle after its address");
}

// Store A and load A trained, three stores of the set in flight and a load
// waiting on the last
std::vector<Op> chain_of_three(Bench &b, Front &f) {
  Check c{b};
  f.train_pair(kStoreA, kLoadA);
  std::vector<Op> s = f.stores(kStoreA, 3);
  f.load(kLoadA);
  c.expect_wait(0, true, s[2].slot, "the load to wait on the last store");
  return s;
}

// A flush squashes the middle and last stores of a chain and the load. The
// entry goes back to the first store, and the stores dispatched again into the
// squashed slots chain behind it.
void test_squash(Bench &b) {
  Front f(b);
  Check c{b};
  std::vector<Op> s = chain_of_three(b, f);

  f.flush_from(s[1], s[0].rob);
  b.tick();
  b.tick();
  std::vector<Op> t = f.stores(kStoreA, 2);
  f.load(kLoadA);
  c.expect(t[0].slot == s[1].slot && t[1].slot == s[2].slot, "the squashed slots to be reused");
  c.expect(b.model().has_pred(t[0].slot) && b.model().pred(t[0].slot) == s[0].slot,
           "the first store dispatched again chained behind the surviving store");
  c.expect_wait(0, true, t[1].slot, "the load dispatched again to wait on the new last store");

  f.wake(t[1]);
  b.tick();
  f.wake(t[0]);
  b.tick();
  for (int k = 0; k < 3; k++) {
    b.tick();
    c.expect_released(t[1].slot, false, "the new chain held while the surviving store has no address");
  }
  f.wake(s[0]);
  b.tick();
  c.expect_released(s[0].slot, true, "the surviving store resolved by its own address");
  b.tick();
  b.tick();
  c.expect_released(t[0].slot, true, "the new middle store resolved behind it");
  b.tick();
  c.expect_released(t[1].slot, true, "the new last store resolved a cycle later");
}

// A predecessor that commits and whose slot is dispatched again must neither
// release nor block the store that named it
void test_reuse(Bench &b) {
  Front f(b);
  Check c{b};
  f.train_pair(kStoreA, kLoadA);

  // Move the STQ to slot 46 with stores of no set
  f.fill_to(mdp::kStqDepth - 2, true);

  std::vector<Op> s = f.stores(kStoreA, 2);
  f.load(kLoadA);
  c.expect_wait(0, true, s[1].slot, "the load to wait on the second store");

  // The first store resolves and commits
  f.wake(s[0]);
  b.tick();
  b.tick();

  // Fill slots 0 to 45, then reuse the first store's slot for a store of the set
  f.fill_to(s[0].slot, false);
  std::vector<Op> n = f.stores(kStoreA, 1);
  b.tick();
  c.expect(n[0].slot == s[0].slot, "the first store's slot to be reused");
  c.expect(b.model().has_pred(n[0].slot) && b.model().pred(n[0].slot) == s[1].slot,
           "the store in the reused slot to be chained behind the second store");
  c.expect_released(s[1].slot, false, "the second store to wait for its own address");

  f.wake(s[1]);
  b.tick();
  c.expect_released(s[1].slot, true, "the second store released by its address, not held by the reused slot");
  f.wake(n[0]);
  b.tick();
  b.tick();
  b.tick();
  c.expect_released(n[0].slot, true, "the store in the reused slot resolved behind the second store");
}

// After the periodic clear a pair is trained back into the set that its store
// was dispatched with, so the stores of the set still in flight keep holding
// the load. A store dispatched with no set still takes a new id.
void test_clear_train(Bench &b) {
  Front f(b);
  Check c{b};
  f.train_pair(kStoreA, kLoadA);  // set 0
  f.train_pair(kStoreC, kLoadB);  // set 1

  // Two stores of set 0 in flight across the clear
  std::vector<Op> s = f.stores(kStoreA, 2);
  b.tick();
  uint64_t period = kClearPeriod;
  while ((b.cycle() - 3) % period != 0) b.tick();
  c.expect(!b.model().entry_valid(kStoreA) && !b.model().entry_valid(kLoadA), "the clear to empty the table");

  Op l = f.load(kLoadA);
  c.expect_wait(0, false, 0, "no wait for a load looked up after the clear");
  f.violate(s[1], l);
  c.expect(b.model().entry_valid(kStoreA) && b.model().entry_id(kStoreA) == 0, "the store back in set 0");
  c.expect(b.model().entry_valid(kLoadA) && b.model().entry_id(kLoadA) == 0, "the load in set 0");

  // The load waits on the younger store, which waits for the older one
  f.load(kLoadA);
  c.expect_wait(0, true, s[1].slot, "the load to wait on the store in flight since before the clear");
  f.wake(s[1]);
  b.tick();
  b.tick();
  c.expect_released(s[1].slot, false, "the younger store still chained behind the older one");
  f.wake(s[0]);
  b.tick();
  b.tick();
  b.tick();
  c.expect_released(s[1].slot, true, "the chain resolved");

  // A store dispatched with no set: the next new id, 2
  std::vector<Op> t = f.stores(kStoreB, 1);
  l = f.load(kLoadC);
  f.violate(t[0], l);
  c.expect(b.model().entry_id(kStoreB) == 2 && b.model().entry_id(kLoadC) == 2, "a new set, id 2");
  f.wake(t[0]);
  b.tick();
}

// A flush squashes the young end of a chain: the LFST entry goes back to the
// youngest survivor, and a load or store dispatched after that waits for it
void test_rewind(Bench &b) {
  Front f(b);
  Check c{b};
  std::vector<Op> s = chain_of_three(b, f);

  // A load looked up in the flush cycle and dispatched in the next one comes
  // before the rewind lands at the end of that cycle, and finds the survivor
  f.flush_from(s[1], s[0].rob);
  Op early = f.decode_load(kLoadA);
  b.tick();
  c.expect(b.model().relink(s[0].slot), "the surviving store marked");
  f.dispatch_load(early);
  b.tick();
  c.expect_wait(0, true, s[0].slot, "a wait on the surviving store in the cycle of the rewind");
  c.expect(b.model().lfst_slot(0) == static_cast<int>(s[0].slot), "the entry back on the surviving store");

  f.load(kLoadA);
  c.expect_wait(0, true, s[0].slot, "a load dispatched after the rewind to wait on the surviving store");

  f.wake(s[0]);
  b.tick();
  b.tick();

  // A survivor that has resolved is not put back
  std::vector<Op> u = f.stores(kStoreA, 2);
  b.tick();
  f.wake(u[0]);
  b.tick();
  b.tick();
  f.flush_from(u[1], u[0].rob);
  b.tick();
  c.expect(!b.model().relink(u[0].slot), "no mark on a resolved survivor");
  b.tick();
  f.load(kLoadA);
  c.expect_wait(0, false, 0, "no wait once the only survivor has resolved");
}

// Two sets squashed by one flush are put back one a cycle, and a second flush
// that squashes a marked survivor drops its mark
void test_rewind_sets(Bench &b) {
  Front f(b);
  Check c{b};
  f.train_pair(kStoreA, kLoadA);  // set 0
  f.train_pair(kStoreC, kLoadB);  // set 1

  std::vector<Op> s = f.stores({kStoreA, kStoreC, kStoreA, kStoreC, kStoreA, kStoreC});
  b.tick();
  f.flush_from(s[4], s[0].rob);
  b.tick();
  c.expect(b.model().relink(s[2].slot) && b.model().relink(s[3].slot), "both survivors marked");
  c.expect(!b.model().relink(s[0].slot) && !b.model().relink(s[1].slot), "only the youngest survivors marked");
  b.tick();
  c.expect(b.model().lfst_slot(0) == static_cast<int>(s[2].slot), "set 0 back first, from the lower slot");
  c.expect(b.model().lfst_slot(1) == -1, "set 1 not yet");
  b.tick();
  c.expect(b.model().lfst_slot(1) == static_cast<int>(s[3].slot), "set 1 back a cycle later");

  // Again, with a second flush while set 1 is still marked
  f.flush_from(s[2], s[0].rob);
  b.tick();
  c.expect(b.model().relink(s[0].slot) && b.model().relink(s[1].slot), "the older stores marked");
  f.flush_from(s[1], s[0].rob);
  b.tick();
  c.expect(!b.model().relink(s[1].slot), "the second flush to drop the squashed mark");
  b.tick();
  b.tick();
  c.expect(b.model().lfst_slot(0) == static_cast<int>(s[0].slot), "set 0 back on its oldest store");
  c.expect(b.model().lfst_slot(1) == -1, "set 1 left empty");
  f.load(kLoadB);
  c.expect_wait(0, false, 0, "no wait for set 1");
  f.load(kLoadA);
  c.expect_wait(0, true, s[0].slot, "set 0 waits on its survivor");
  f.wake(s[0]);
  b.tick();
}

// Loads and stores dispatched after a flush and before the rewind of their set
// take the marked survivor, in each set of the flush, and a survivor whose
// address arrives in the dispatch cycle is not waited on
void test_rewind_dispatch(Bench &b) {
  Front f(b);
  Check c{b};
  f.train_pair(kStoreA, kLoadA);  // set 0
  f.train_pair(kStoreC, kLoadB);  // set 1

  std::vector<Op> s = f.stores({kStoreA, kStoreC, kStoreA, kStoreC});
  b.tick();
  f.flush_from(s[2], s[0].rob);
  Op load_a = f.decode_load(kLoadA, 0);
  Op load_b = f.decode_load(kLoadB, 1);
  Op store_a = f.decode_store(kStoreA);
  b.tick();
  c.expect(b.model().relink(s[0].slot) && b.model().relink(s[1].slot), "both survivors marked");

  // Cycle after the flush: two loads, then a younger store of set 0
  f.dispatch_load(load_a, 0);
  f.dispatch_load(load_b, 1);
  f.dispatch_store(store_a);
  Op late_b = f.decode_load(kLoadB);
  b.tick();
  c.expect_wait(0, true, s[0].slot, "the load of set 0 to wait on its survivor");
  c.expect_wait(1, true, s[1].slot, "the load of set 1 to wait on its survivor");
  c.expect(b.model().has_pred(store_a.slot) && b.model().pred(store_a.slot) == s[0].slot,
           "the store of set 0 chained behind the survivor");
  c.expect(b.model().lfst_slot(0) == static_cast<int>(store_a.slot), "set 0 naming the new store");
  c.expect(b.model().lfst_slot(1) == -1, "set 1 not yet put back");

  // Set 1 is put back at the end of this cycle
  f.dispatch_load(late_b);
  b.tick();
  c.expect_wait(0, true, s[1].slot, "a load of set 1 in the cycle of its rewind to wait on the survivor");
  c.expect(b.model().lfst_slot(1) == static_cast<int>(s[1].slot), "set 1 back on its survivor");

  f.wake(s[0]);
  b.tick();
  f.wake(s[1]);
  b.tick();
  f.wake(store_a);
  b.idle(3);
  c.expect_released(store_a.slot, true, "the new store resolved behind the survivor");

  // A survivor resolving in the dispatch cycle is not waited on
  std::vector<Op> u = f.stores(kStoreA, 2);
  b.tick();
  f.flush_from(u[1], u[0].rob);
  Op load = f.decode_load(kLoadA);
  b.tick();
  c.expect(!b.model().has_pred(u[0].slot) && b.model().relink(u[0].slot), "the survivor marked, with no predecessor");
  f.dispatch_load(load);
  f.wake(u[0]);
  b.tick();
  c.expect_wait(0, false, 0, "no wait on a survivor whose address arrives in the dispatch cycle");
  b.idle(2);
}

// A store's address in the dispatch cycle of a load that names it clears the
// dependence only when the store has no predecessor left. A store of the set
// dispatched in the cycle in which the entry is cleared takes the entry.
void test_wake_at_dispatch(Bench &b) {
  Front f(b);
  Check c{b};
  f.train_pair(kStoreA, kLoadA);

  std::vector<Op> s = f.stores(kStoreA, 2);
  Op l = f.decode_load(kLoadA);
  b.tick();
  f.dispatch_load(l);
  f.wake(s[1]);
  b.tick();
  c.expect_wait(0, true, s[1].slot, "a wait on a chained store whose address arrives in the dispatch cycle");

  f.wake(s[0]);
  l = f.decode_load(kLoadA);
  b.tick();
  c.expect_released(s[1].slot, false, "the chained store not resolved in its predecessor's address cycle");
  f.dispatch_load(l);
  Op next = f.decode_store(kStoreA);
  Op after = f.decode_load(kLoadA);
  b.tick();
  c.expect_wait(0, true, s[1].slot, "a wait in the cycle in which the chain reaches the store");
  c.expect_released(s[1].slot, false, "the chained store resolving only at the end of this cycle");
  f.dispatch_store(next);
  b.tick();
  c.expect_released(s[1].slot, true, "the chained store set-resolved");
  c.expect(!b.model().has_pred(next.slot), "no predecessor for a store dispatched as its entry is cleared");
  c.expect(b.model().lfst_slot(0) == static_cast<int>(next.slot), "the dispatch write to win over the clear");
  f.dispatch_load(after);
  b.tick();
  c.expect_wait(0, true, next.slot, "a wait on the store that took the entry");
  f.wake(next);
  b.tick();
  c.expect_released(next.slot, true, "the store without a predecessor released by its address");

  // A chained store that has dropped its predecessor resolves in its address cycle
  std::vector<Op> t = f.stores(kStoreA, 2);
  b.tick();
  f.wake(t[0]);
  b.tick();
  b.tick();
  c.expect(!b.model().has_pred(t[1].slot), "the predecessor dropped");
  l = f.decode_load(kLoadA);
  b.tick();
  f.dispatch_load(l);
  f.wake(t[1]);
  b.tick();
  c.expect_wait(0, false, 0, "no wait on a store that resolves in the dispatch cycle");
}

// Two stores of set 0, and a flush of the second set up for the next tick
std::vector<Op> flush_second_of_two(Bench &b, Front &f) {
  std::vector<Op> s = f.stores(kStoreA, 2);
  b.tick();
  f.flush_from(s[1], s[0].rob);
  return s;
}

// A flush squashes the young end of a chain. No load dispatched after it names a
// squashed slot, and a squashed slot reused by a store of the set chains behind
// the survivor. A survivor that resolves in the flush cycle or in the cycle of
// its rewind is not put back, and a store of the set that later reuses its slot
// takes no predecessor. A rewound entry carries the survivor's ROB id.
void test_rewind_reuse(Bench &b) {
  Front f(b);
  Check c{b};
  std::vector<Op> s = chain_of_three(b, f);

  f.flush_from(s[1], s[0].rob);
  Op early = f.decode_load(kLoadA);
  b.tick();
  Op late = f.decode_load(kLoadA);
  f.dispatch_load(early);
  b.tick();
  c.expect_wait(0, true, s[0].slot, "a wait on the survivor in the cycle after the flush");
  f.dispatch_load(late);
  b.tick();
  c.expect_wait(0, true, s[0].slot, "a wait on the survivor, not on a squashed slot");

  std::vector<Op> n = f.stores(kStoreA, 1);
  b.tick();
  c.expect(n[0].slot == s[1].slot, "the squashed slot reused");
  c.expect(b.model().has_pred(n[0].slot) && b.model().pred(n[0].slot) == s[0].slot,
           "the store in the reused slot chained behind the survivor");
  f.load(kLoadA);
  c.expect_wait(0, true, n[0].slot, "a wait on the store in the reused slot");
  f.wake(n[0]);
  b.tick();
  b.tick();
  c.expect_released(n[0].slot, false, "the store in the reused slot held by the survivor");
  f.wake(s[0]);
  b.tick();
  c.expect_released(s[0].slot, true, "the survivor released by its address");
  b.tick();
  b.tick();
  c.expect_released(n[0].slot, true, "the store in the reused slot resolved behind the survivor");

  // Survivor resolving in the flush cycle
  std::vector<Op> u = flush_second_of_two(b, f);
  f.wake(u[0]);
  b.tick();
  b.tick();
  c.expect(b.model().lfst_slot(0) == -1, "no rewind to a survivor resolved in the flush cycle");
  f.load(kLoadA);
  c.expect_wait(0, false, 0, "no wait after it");

  // Survivor resolving in the cycle of its rewind
  std::vector<Op> v = flush_second_of_two(b, f);
  f.decode_load(kLoadA);
  b.tick();
  c.expect(b.model().relink(v[0].slot), "the survivor marked");
  f.wake(v[0]);
  b.tick();
  c.expect(b.model().lfst_slot(0) == -1, "no rewind to a survivor resolved in the rewind cycle");
  b.tick();
  c.expect(!b.out.ld_block[0], "no prediction withheld for a survivor resolved in the rewind cycle");
  f.load(kLoadA);
  c.expect_wait(0, false, 0, "no wait after it");

  // Its slot reused by a store of the set
  f.fill_to(v[0].slot, true);
  std::vector<Op> w = f.stores(kStoreA, 1);
  b.tick();
  c.expect(w[0].slot == v[0].slot, "the survivor's slot reused");
  c.expect(!b.model().has_pred(w[0].slot), "no predecessor for the store in the survivor's slot");
  f.load(kLoadA);
  c.expect_wait(0, true, w[0].slot, "a wait on the store in the survivor's slot");
  f.wake(w[0]);
  b.tick();
  c.expect_released(w[0].slot, true, "that store released by its own address");

  // The rewound entry survives a flush of an instruction younger than its store
  std::vector<Op> x = flush_second_of_two(b, f);
  Op other = f.decode_load(kLoadC);
  b.tick();
  b.tick();
  c.expect(b.model().lfst_slot(0) == static_cast<int>(x[0].slot), "the entry back on the survivor");
  f.dispatch_load(other);
  b.tick();
  c.expect(other.rob == x[1].rob, "the load to reuse the squashed store's ROB id");
  f.flush_from(other, x[0].rob);
  b.tick();
  f.load(kLoadA);
  c.expect_wait(0, true, x[0].slot, "the entry kept by a flush younger than the survivor");
  f.wake(x[0]);
  b.tick();
}

// A flush in the search cycle, or in the report cycle, squashes the pair, and
// the slots are dispatched again with other PCs in the next cycle. Training
// joins the PCs that violated.
void test_train_flush(Bench &b) {
  Front f(b);
  Check c{b};

  for (int report_flush = 0; report_flush < 2; report_flush++) {
    uint64_t store_pc = report_flush ? kStoreC : kStoreA;
    uint64_t load_pc = report_flush ? kLoadB : kLoadA;
    Op s = f.decode_store(store_pc);
    Op l = f.decode_load(load_pc);
    b.tick();
    f.dispatch_store(s);
    b.tick();
    f.dispatch_load(l);
    b.tick();

    if (!report_flush) {
      f.flush_from(s, s.rob);
      f.reuse_ldq_from(l);
    }
    Op s2 = f.decode_store(kStoreB);
    Op l2 = f.decode_load(kLoadC);
    b.tick();
    if (report_flush) {
      f.flush_from(s, s.rob);
      f.reuse_ldq_from(l);
    } else {
      f.dispatch_store(s2);
      f.dispatch_load(l2);
    }
    b.in.violation_valid = true;
    b.in.violation_stq_idx = s.slot;
    b.in.violation_ldq_idx = l.slot;
    b.tick();
    if (report_flush) {
      f.dispatch_store(s2);
      f.dispatch_load(l2);
      b.tick();
    }
    c.expect(s2.slot == s.slot && l2.slot == l.slot, "both slots dispatched again");
    f.wake(s2);
    b.tick();
    b.idle(5);

    dispatch_and_expect(b, f, store_pc, load_pc, true, "the pair that violated to be trained");
    dispatch_and_expect(b, f, kStoreB, kLoadC, false, "the instructions in the reused slots not to be trained");
    c.expect(!b.model().entry_valid(kStoreB) && !b.model().entry_valid(kLoadC), "no entry for the reused slots");
  }
}

// With the enable low, stores still chain and write the LFST, and a load already
// waiting stays parked until its store is set-resolved. Once the enable is set
// again the entries written meanwhile hold loads.
void test_disable_chain(Bench &b) {
  Front f(b);
  Check c{b};
  f.train_pair(kStoreA, kLoadA);

  std::vector<Op> s = f.stores(kStoreA, 1);
  Op parked = f.decode_load(kLoadA);
  b.tick();
  f.dispatch_load(parked);
  b.tick();
  c.expect_wait(0, true, s[0].slot, "a wait while enabled");

  b.set_enable(false);
  std::vector<Op> t = f.stores(kStoreA, 2);
  b.tick();
  c.expect(b.model().has_pred(t[0].slot) && b.model().pred(t[0].slot) == s[0].slot,
           "a store dispatched while disabled to take a predecessor");
  f.load(kLoadA);
  c.expect_wait(0, false, 0, "no wait while disabled");
  c.expect_released(s[0].slot, false, "the parked load not released by the enable");

  b.set_enable(true);
  f.load(kLoadA);
  c.expect_wait(0, true, t[1].slot, "a wait on the entry written while disabled");
  f.wake(t[1]);
  b.tick();
  f.wake(t[0]);
  b.tick();
  b.idle(3);
  c.expect_released(t[1].slot, false, "the chain from the disabled time held by the first store");
  f.wake(s[0]);
  b.tick();
  c.expect_released(s[0].slot, true, "the parked load released by its store");
  b.idle(3);
  c.expect_released(t[1].slot, true, "the chain resolved");
}

// Atomics looked up on load lane 0 or 1 and on the store lane under one decode
// tag, and dispatched with that tag on both, among loads and stores of their set.
// Dispatch comes in D+3, D+1 and D+2, so both the decode-tag table and the
// lookups still in their read stage answer.
void test_atomic_one_tag(Bench &b) {
  Front f(b);
  Check c{b};

  // Untrained, with a younger load on lane 1
  Op first = f.decode_atomic(kAtomic, 0);
  Op other = f.decode_load(kLoadC, 1);
  b.idle(3);
  f.dispatch_atomic(first, 0);
  f.dispatch_load(other, 1, true);
  b.tick();
  c.expect_wait(0, false, 0, "no wait for an atomic of no set");
  c.expect_wait(1, false, 0, "no wait for a load of no set behind it");
  c.expect(!b.model().has_pred(first.slot), "no predecessor for an atomic of no set");
  f.wake(first);
  b.tick();

  // Set 0, which the atomic joins through a load that ran ahead of it
  f.train_pair(kStoreA, kLoadA);
  Op trained = f.decode_atomic(kAtomic, 0);
  Op ahead = f.decode_load(kLoadA, 1);
  b.tick();
  f.dispatch_atomic(trained, 0);
  f.dispatch_load(ahead, 1, true);
  b.tick();
  c.expect_wait(1, false, 0, "no wait on an atomic of no set");
  f.violate(trained, ahead);
  f.wake(trained);
  b.tick();
  c.expect(b.model().entry_valid(kAtomic) && b.model().entry_id(kAtomic) == 0, "the atomic's PC in set 0");

  // Lane 0, dispatched in D+3 behind a store of the set
  std::vector<Op> x = f.stores(kStoreA, 1);
  Op lane0 = f.decode_atomic(kAtomic, 0);
  b.idle(3);
  f.dispatch_atomic(lane0, 0);
  b.tick();
  c.expect(b.model().has_pred(lane0.slot) && b.model().pred(lane0.slot) == x[0].slot,
           "the atomic chained behind the store");
  c.expect(b.model().lfst_slot(0) == static_cast<int>(lane0.slot), "the set to name the atomic");
  f.load(kLoadA);
  c.expect_wait(0, true, lane0.slot, "a younger load of the set to wait on the atomic");
  f.wake(lane0);
  b.tick();
  c.expect_released(lane0.slot, false, "the atomic held by the store before it");
  f.wake(x[0]);
  b.tick();
  c.expect_released(x[0].slot, true, "the store released by its address");
  b.idle(2);
  c.expect_released(lane0.slot, true, "the atomic resolved behind the store");
  f.load(kLoadA);
  c.expect_wait(0, false, 0, "no wait once the atomic has resolved");

  // Lane 1 behind a load of no set, dispatched in D+1 behind a store of the set
  std::vector<Op> y = f.stores(kStoreA, 1);
  Op load = f.decode_load(kLoadC, 0);
  Op lane1 = f.decode_atomic(kAtomic, 1);
  b.tick();
  f.dispatch_load(load, 0);
  f.dispatch_atomic(lane1, 1);
  b.tick();
  c.expect_wait(0, false, 0, "no wait for the load of no set ahead of the atomic");
  c.expect(b.model().has_pred(lane1.slot) && b.model().pred(lane1.slot) == y[0].slot,
           "the atomic on lane 1 chained behind the store");
  c.expect(b.model().lfst_slot(0) == static_cast<int>(lane1.slot), "the set to name the atomic on lane 1");

  // Lane 0 with a younger load of the set in its group, dispatched in D+2,
  // then a store of the set
  Op grouped = f.decode_atomic(kAtomic, 0);
  Op behind = f.decode_load(kLoadA, 1);
  b.idle(2);
  f.dispatch_atomic(grouped, 0);
  f.dispatch_load(behind, 1, true);
  b.tick();
  c.expect_wait(1, true, grouped.slot, "the younger load of the group to wait on the atomic");
  c.expect(b.model().has_pred(grouped.slot) && b.model().pred(grouped.slot) == lane1.slot,
           "the atomic chained behind the atomic before it");
  std::vector<Op> z = f.stores(kStoreA, 1);
  b.tick();
  c.expect(b.model().has_pred(z[0].slot) && b.model().pred(z[0].slot) == grouped.slot,
           "the store chained behind the atomic");

  // A flush from the last atomic puts the entry back on the atomic before it
  f.flush_from(grouped, y[0].rob);
  b.tick();
  c.expect(b.model().relink(lane1.slot), "the surviving atomic marked");
  b.tick();
  c.expect(b.model().lfst_slot(0) == static_cast<int>(lane1.slot), "the entry back on the surviving atomic");
  f.load(kLoadA);
  c.expect_wait(0, true, lane1.slot, "a load after the flush to wait on the surviving atomic");

  f.wake(lane1);
  b.tick();
  f.wake(y[0]);
  b.tick();
  b.idle(2);
  c.expect_released(lane1.slot, true, "the surviving atomic resolved behind the store");
  f.load(kLoadA);
  c.expect_wait(0, false, 0, "no wait once the set has resolved");
}

// Random traffic with flushes, violations, enable changes and resets, and with
// atomics when asked
void test_random(Bench &b, uint64_t seed, bool with_resets, bool with_atomics = false) {
  std::mt19937_64 rng(seed);
  auto chance = [&](double p) { return std::uniform_real_distribution<double>(0, 1)(rng) < p; };
  auto pick = [&](size_t n) { return static_cast<size_t>(rng() % n); };

  // Few PCs so that sets form and merge. Several share row 0, and load 0x1c0806
  // and store 0x1c0004 share one entry.
  const std::vector<uint64_t> load_pcs = {0x1004, 0x1008, 0x100c, 0x3800, 0x7c20, 0x9002, 0x1c0806, 0x44a0, 0x52c8, 0x6060};
  const std::vector<uint64_t> store_pcs = {0x1000, 0x2400, 0x5a10, 0x100e, 0x1c0004, 0x8888};
  const std::vector<uint64_t> atomic_pcs = {0x4a30, 0x1012};

  struct Inst {
    bool store;
    uint64_t pc;
    unsigned tag;
    uint64_t decoded;
    unsigned slot = 0;
    unsigned rob = 0;
    bool addressed = false;
    uint64_t addressed_at = 0;
    // Loads: the store slot named at dispatch, while the load is held
    bool waiting = false;
    unsigned wait_slot = 0;
    uint64_t ready_since = 0;
    // Atomics: a store with a load lane, its LDQ slot and the store lane's tag
    bool atomic = false;
    unsigned load_slot = 0;
    unsigned store_tag = 0;
  };
  std::deque<Inst> front;            // decoded, not yet dispatched, program order
  std::deque<Inst> window;           // dispatched, program order
  unsigned tag = 0, rob = 0, ldq_tail = 0, stq_tail = 0, ldq_count = 0, stq_count = 0;
  const uint64_t cycles = 30000;
  uint64_t atomics = 0, atomics_one_tag = 0;

  for (uint64_t n = 0; n < cycles && b.errors() == 0; n++) {
    Inputs &in = b.in;
    if (with_resets && chance(0.0005)) {
      b.reset(1 + pick(3));
      front.clear();
      window.clear();
      ldq_tail = stq_tail = ldq_count = stq_count = 0;
      continue;
    }
    if (chance(0.002)) b.set_enable(!in.enable);
    unsigned head = window.empty() ? rob : window.front().rob;
    in.rob_head = head & 0xff;

    // Decode up to two loads and a store, in a random program order
    if (front.size() < 12 && chance(0.7)) {
      unsigned loads = 0;
      bool store = false;
      unsigned count = 1 + pick(3);
      for (unsigned k = 0; k < count; k++) {
        // An atomic takes a load lane and the store lane, mostly under one tag
        if (with_atomics && !store && loads < 2 && chance(0.15)) {
          Inst inst{true, atomic_pcs[pick(atomic_pcs.size())], tag, b.cycle()};
          tag = (tag + 1) % mdp::kDecTags;
          inst.atomic = true;
          inst.store_tag = inst.tag;
          if (chance(0.25)) {
            inst.store_tag = tag;
            tag = (tag + 1) % mdp::kDecTags;
          }
          in.dec_ld_valid[loads] = true;
          in.dec_ld_pc[loads] = inst.pc;
          in.dec_ld_tag[loads] = inst.tag;
          in.dec_st_valid = true;
          in.dec_st_pc = inst.pc;
          in.dec_st_tag = inst.store_tag;
          loads++;
          store = true;
          front.push_back(inst);
          continue;
        }
        bool is_store = !store && (loads == 2 || chance(0.4));
        if (!is_store && loads == 2) break;
        Inst inst{is_store, is_store ? store_pcs[pick(store_pcs.size())] : load_pcs[pick(load_pcs.size())], tag,
                  b.cycle()};
        tag = (tag + 1) % mdp::kDecTags;
        if (is_store) {
          in.dec_st_valid = true;
          in.dec_st_pc = inst.pc;
          in.dec_st_tag = inst.tag;
          store = true;
        } else {
          in.dec_ld_valid[loads] = true;
          in.dec_ld_pc[loads] = inst.pc;
          in.dec_ld_tag[loads] = inst.tag;
          loads++;
        }
        front.push_back(inst);
      }
    }

    // Flush from a random dispatched instruction
    bool flush = !window.empty() && chance(0.01);
    bool flush_inclusive = chance(0.5);
    size_t flush_at = 0;
    if (flush) {
      flush_at = pick(window.size());
      in.flush_valid = true;
      in.flush_rob = window[flush_at].rob & 0xff;
      in.flush_inclusive = flush_inclusive;
    }

    // Dispatch in program order from instructions decoded at least a cycle ago
    std::vector<Inst> group;
    unsigned group_loads = 0;
    bool group_store = false;
    if (chance(0.8)) {
      for (size_t k = 0; k < front.size() && group.size() < 3; k++) {
        Inst inst = front[k];
        if (inst.decoded + 1 + pick(2) > b.cycle()) break;
        if (inst.store && (group_store || stq_count + 1 > mdp::kStqDepth)) break;
        bool takes_load = !inst.store || inst.atomic;
        if (takes_load && (group_loads == 2 || ldq_count + group_loads + 1 > mdp::kLdqDepth)) break;
        if (inst.store) group_store = true;
        if (takes_load) group_loads++;
        group.push_back(inst);
      }
    }
    unsigned lane = 0;
    for (Inst &inst : group) {
      inst.rob = rob++;
      if (inst.atomic) {
        inst.slot = stq_tail;
        inst.load_slot = (ldq_tail + lane) % mdp::kLdqDepth;
        in.disp_st_valid = true;
        in.disp_st_pc = inst.pc;
        in.disp_st_tag = inst.store_tag;
        in.disp_stq_idx = inst.slot;
        in.disp_st_rob = inst.rob & 0xff;
        in.disp_ld_valid[lane] = true;
        in.disp_ld_pc[lane] = inst.pc;
        in.disp_ld_tag[lane] = inst.tag;
        in.disp_ldq_idx[lane] = inst.load_slot;
        lane++;
        if (!flush) {
          atomics++;
          if (inst.store_tag == inst.tag) atomics_one_tag++;
        }
      } else if (inst.store) {
        inst.slot = stq_tail;
        in.disp_st_valid = true;
        in.disp_st_pc = inst.pc;
        in.disp_st_tag = inst.tag;
        in.disp_stq_idx = inst.slot;
        in.disp_st_rob = inst.rob & 0xff;
      } else {
        inst.slot = (ldq_tail + lane) % mdp::kLdqDepth;
        in.disp_ld_valid[lane] = true;
        in.disp_ld_pc[lane] = inst.pc;
        in.disp_ld_tag[lane] = inst.tag;
        in.disp_ldq_idx[lane] = inst.slot;
        lane++;
      }
    }
    // Older-store bits: a load is younger than the group's store if it follows
    // it, and an atomic's store part is not older than its own load lane
    lane = 0;
    bool store_seen = false;
    for (Inst &inst : group) {
      if (inst.atomic) {
        in.disp_st_older[lane++] = false;
        store_seen = true;
      } else if (inst.store) {
        store_seen = true;
      } else {
        in.disp_st_older[lane++] = store_seen;
      }
    }

    // Addresses, one per cycle, for stores still without one
    std::vector<size_t> unaddressed;
    for (size_t k = 0; k < window.size(); k++) {
      if (window[k].store && !window[k].addressed) unaddressed.push_back(k);
    }
    if (!unaddressed.empty() && chance(0.3)) {
      size_t k = unaddressed[pick(unaddressed.size())];
      in.wake_valid = true;
      in.wake_idx = window[k].slot;
      window[k].addressed = true;
      window[k].addressed_at = b.cycle();
    }

    // Retire from the head in program order, loads at random and at most one
    // store a cycle, which must have had its address in an earlier cycle
    size_t retire = 0;
    if (!flush) {
      bool store_retired = false;
      while (retire < window.size() && chance(0.5)) {
        const Inst &inst = window[retire];
        if (inst.store && (store_retired || !inst.addressed || inst.addressed_at >= b.cycle())) break;
        if (inst.store) store_retired = true;
        retire++;
      }
    }

    // Violations between a dispatched store and a dispatched load
    std::vector<size_t> stores, loads;
    for (size_t k = 0; k < window.size(); k++) (window[k].store ? stores : loads).push_back(k);
    if (!stores.empty() && !loads.empty() && chance(0.05)) {
      in.violation_valid = true;
      in.violation_stq_idx = window[stores[pick(stores.size())]].slot;
      in.violation_ldq_idx = window[loads[pick(loads.size())]].slot;
    }

    b.tick();

    // Independent of the model: a held load is released only once its store has
    // an address, and within a chain's length once every store up to its own has one
    for (size_t k = 0; k < window.size(); k++) {
      Inst &load = window[k];
      if (load.store || !load.waiting) continue;
      bool all_addressed = true;
      const Inst *named = nullptr;
      for (size_t j = 0; j < k; j++) {
        if (!window[j].store) continue;
        if (window[j].slot == load.wait_slot) named = &window[j];
        if (!named || named == &window[j]) all_addressed = all_addressed && window[j].addressed;
      }
      if (b.out.released(load.wait_slot)) {
        if (named && !named->addressed) b.fail("a load released before the store it names has an address");
        load.waiting = false;
        continue;
      }
      if (!all_addressed) {
        load.ready_since = b.cycle();
      } else if (b.cycle() - load.ready_since > mdp::kStqDepth + 2) {
        b.fail("a load still held long after every store up to the one it names has an address");
        load.waiting = false;
      }
    }
    // The LDQ drops the wait of an atomic, which runs at the ROB head
    for (unsigned lane = 0, k = 0; k < group.size(); k++) {
      if (group[k].store && !group[k].atomic) continue;
      if (!group[k].atomic && b.out.wait[lane] && !flush) {
        group[k].waiting = true;
        group[k].wait_slot = b.out.wait_idx[lane];
        group[k].ready_since = b.cycle();
      }
      lane++;
    }

    // A flush drops this cycle's group, everything decoded and the squashed
    // part of the window, and the queue tails move back
    if (flush) {
      size_t first = flush_at + (flush_inclusive ? 0 : 1);
      bool tail_set_ld = false, tail_set_st = false;
      for (size_t k = first; k < window.size(); k++) {
        Inst &inst = window[k];
        if (inst.store) {
          if (!tail_set_st) stq_tail = inst.slot;
          tail_set_st = true;
          stq_count--;
        }
        if (!inst.store || inst.atomic) {
          if (!tail_set_ld) ldq_tail = inst.atomic ? inst.load_slot : inst.slot;
          tail_set_ld = true;
          ldq_count--;
        }
      }
      window.erase(window.begin() + static_cast<long>(first), window.end());
      front.clear();
    } else {
      for (Inst &inst : group) {
        if (inst.store) {
          stq_tail = (stq_tail + 1) % mdp::kStqDepth;
          stq_count++;
        }
        if (!inst.store || inst.atomic) {
          ldq_tail = (ldq_tail + 1) % mdp::kLdqDepth;
          ldq_count++;
        }
        window.push_back(inst);
        front.pop_front();
      }
    }

    for (size_t k = 0; k < retire; k++) {
      if (window.front().store) stq_count--;
      if (!window.front().store || window.front().atomic) ldq_count--;
      window.pop_front();
    }
  }

  if (with_atomics) {
    std::printf("atomics dispatched %llu, under one tag %llu\n", static_cast<unsigned long long>(atomics),
                static_cast<unsigned long long>(atomics_one_tag));
    if (atomics_one_tag == 0 || atomics_one_tag == atomics) {
      b.fail("a random run without atomics under one tag and under two");
    }
  }
}

}  // namespace

int main(int argc, char **argv) {
  std::string test = "random";
  uint64_t seed = 1;
  for (int k = 1; k < argc; k++) {
    if (!std::strcmp(argv[k], "--test") && k + 1 < argc) test = argv[++k];
    if (!std::strcmp(argv[k], "--seed") && k + 1 < argc) seed = std::strtoull(argv[++k], nullptr, 0);
  }
  Verilated::commandArgs(argc, argv);
  std::string name = test + ":" + std::to_string(seed);

  Bench bench(seed);
  bench.reset(3);
  std::map<std::string, std::function<void()>> tests = {
      {"alloc", [&] { test_alloc(bench); }},
      {"merge", [&] { test_merge(bench); }},
      {"lfst", [&] { test_lfst(bench); }},
      {"clear", [&] { test_clear(bench); }},
      {"gate", [&] { test_gate(bench); }},
      {"disable", [&] { test_disable(bench); }},
      {"chain", [&] { test_chain(bench); }},
      {"squash", [&] { test_squash(bench); }},
      {"reuse", [&] { test_reuse(bench); }},
      {"clear_train", [&] { test_clear_train(bench); }},
      {"rewind", [&] { test_rewind(bench); }},
      {"rewind_sets", [&] { test_rewind_sets(bench); }},
      {"wake_at_dispatch", [&] { test_wake_at_dispatch(bench); }},
      {"rewind_reuse", [&] { test_rewind_reuse(bench); }},
      {"rewind_dispatch", [&] { test_rewind_dispatch(bench); }},
      {"train_flush", [&] { test_train_flush(bench); }},
      {"disable_chain", [&] { test_disable_chain(bench); }},
      {"atomic_one_tag", [&] { test_atomic_one_tag(bench); }},
      {"random", [&] { test_random(bench, seed, false); }},
      {"random_reset", [&] { test_random(bench, seed, true); }},
      {"random_atomic", [&] { test_random(bench, seed, true, true); }},
  };
  auto found = tests.find(test);
  if (found == tests.end()) {
    std::printf("FAIL %s: no such test\n", name.c_str());
    return 1;
  }
  found->second();

  const mdp::Stats &s = bench.model().stats();
  std::printf("%s: %llu cycles, waits %llu (group %llu), blocks %llu, sets new %llu joined %llu merged %llu "
              "(same row %llu, dropped %llu), LFST cleared by resolution %llu and squash %llu, table clears %llu, "
              "chained stores %llu, resolved through a chain %llu, trained into the store's dispatch set %llu, "
              "relinks marked %llu and written %llu, loads waiting on a survivor %llu, stores chained to one %llu\n",
              name.c_str(), static_cast<unsigned long long>(bench.cycle()),
              static_cast<unsigned long long>(s.waits_lfst + s.waits_group + s.waits_survivor),
              static_cast<unsigned long long>(s.waits_group), static_cast<unsigned long long>(s.blocks),
              static_cast<unsigned long long>(s.trains_new), static_cast<unsigned long long>(s.trains_join),
              static_cast<unsigned long long>(s.trains_merge), static_cast<unsigned long long>(s.trains_same_row),
              static_cast<unsigned long long>(s.trains_dropped), static_cast<unsigned long long>(s.lfst_resolved),
              static_cast<unsigned long long>(s.lfst_squashed), static_cast<unsigned long long>(s.clears),
              static_cast<unsigned long long>(s.chained_stores), static_cast<unsigned long long>(s.resolved_by_chain),
              static_cast<unsigned long long>(s.trains_dispatch_set),
              static_cast<unsigned long long>(s.relinks_marked), static_cast<unsigned long long>(s.lfst_relinked),
              static_cast<unsigned long long>(s.waits_survivor), static_cast<unsigned long long>(s.chained_survivor));
  if (bench.errors() == 0 && test.rfind("random", 0) == 0) {
    // A random run must reach every rule it is meant to test
    if (s.waits_lfst == 0 || s.waits_group == 0 || s.blocks == 0 || s.trains_new == 0 || s.trains_join == 0 ||
        s.trains_merge == 0 || s.trains_same_row == 0 || s.lfst_resolved == 0 || s.lfst_squashed == 0 ||
        s.clears == 0 || s.chained_stores == 0 || s.resolved_by_chain == 0 || s.trains_dispatch_set == 0 ||
        s.lfst_relinked == 0) {
      bench.fail("a random run that missed one of the rules above");
    }
  }
  if (bench.cycle() > kCycleLimit) bench.fail("cycle limit exceeded");
  if (bench.errors() != 0) {
    std::printf("FAIL %s: %u mismatches\n", name.c_str(), bench.errors());
    return 1;
  }
  std::printf("PASS %s\n", name.c_str());
  return 0;
}
