// Checks of the predictor model on hand-made port sequences: each case must pass or fail as stated
#include <cstdio>
#include <cstring>
#include <string>

#include "vp_model.h"

using namespace gl;

namespace {

constexpr uint64_t PC = 0x10100;
constexpr uint64_t BASE = 0x20000;
constexpr uint64_t STORE_PC = 0x10200;
// Same address-table index as PC, another in-flight key
constexpr uint64_t NEIGHBOUR_PC = PC ^ 0x410;
constexpr uint64_t OTHER_PC = 0x10180;

class Bench {
 public:
  Bench() : model_(failures_) {
    model_.backing = [](uint64_t va) -> std::optional<uint8_t> { return uint8_t(va * 7 + 1); };
    model_.translate = [](uint64_t va) -> std::optional<uint64_t> { return va; };
    model_.physical = [](uint64_t pa) { return uint8_t(pa * 7 + 1); };
  }

  // One cycle with the given inputs and outputs
  void step(const LsuInputs &in, const LsuOutputs &out) {
    model_.clock(cycle_, in, out);
    cycle_++;
  }

  void idle() { idle(next_rob_); }

  void idle(uint8_t head) {
    LsuInputs in{};
    in.rob_head = head;
    step(in, ready());
  }

  LsuOutputs ready() const {
    LsuOutputs out{};
    out.ld_issue_ready[0] = out.ld_issue_ready[1] = true;
    out.st_issue_ready = out.st_data_ready = true;
    out.disp_ldq_idx[0] = uint8_t(next_rob_ % 64);
    out.disp_stq_idx = uint8_t(next_rob_ % 48);
    return out;
  }

  // Lookup, dispatch three cycles later, issue, writeback and commit of one load
  uint8_t lookup(uint64_t pc) { return lookup(pc, next_rob_); }

  uint8_t lookup(uint64_t pc, uint8_t head) {
    LsuInputs in{};
    in.rob_head = head;
    in.dec_ld_valid[0] = true;
    in.dec_ld_pc[0] = pc;
    in.dec_ld_size[0] = 3;
    in.dec_ld_tag[0] = tag_;
    step(in, ready());
    return tag_++ % 32;
  }

  // Lookup of an atomic on load lane 0 and the store lane under one decode tag
  uint8_t lookup_one_tag(uint64_t pc) {
    LsuInputs in{};
    in.rob_head = next_rob_;
    in.dec_ld_valid[0] = true;
    in.dec_ld_pc[0] = pc;
    in.dec_ld_size[0] = 3;
    in.dec_ld_tag[0] = tag_;
    in.dec_st_valid = true;
    in.dec_st_pc = pc;
    in.dec_st_tag = tag_;
    step(in, ready());
    return tag_++ % 32;
  }

  void run_load(uint64_t pc, uint64_t va, bool predict = false, uint64_t value = 0) {
    uint8_t tag = lookup(pc);
    idle();
    idle();
    uint8_t ldq = dispatch_load(next_rob_, next_rob_, pc, tag, predict, value, false);
    finish_load(next_rob_, ldq, va, memory(va));
    next_rob_++;
  }

  // Dispatch with the prediction arriving in the same cycle; returns the LDQ slot
  uint8_t dispatch_load(uint8_t head, uint8_t rob, uint64_t pc, uint8_t tag, bool predict, uint64_t value,
                        bool used) {
    LsuOutputs out = ready();
    if (predict) {
      out.pred_valid[0] = true;
      out.pred_tag[0] = tag;
      out.pred_value[0] = value;
    }
    LsuInputs in{};
    in.rob_head = head;
    in.disp_ld_valid[0] = true;
    in.disp_ld_rob_id[0] = rob;
    in.disp_ld_has_dest[0] = true;
    in.disp_ld_size[0] = 3;
    in.disp_ld_pc[0] = pc;
    in.disp_ld_dec_tag[0] = tag;
    in.disp_ld_pred_used[0] = used;
    in.disp_ld_pred_value[0] = used ? value : 0;
    step(in, out);
    return out.disp_ldq_idx[0];
  }

  // Issue, writeback and commit of a load at the ROB head
  void finish_load(uint8_t rob, uint8_t ldq, uint64_t va, uint64_t value) {
    LsuInputs in{};
    in.rob_head = rob;
    in.ld_issue_valid[0] = true;
    in.ld_issue_ldq_idx[0] = ldq;
    in.ld_issue_base[0] = va;
    step(in, ready());

    LsuOutputs out = ready();
    out.wb_valid[0] = true;
    out.wb_rob_id[0] = rob;
    out.wb_data[0] = value;
    in = LsuInputs{};
    in.rob_head = rob;
    step(in, out);

    in.commit_ld_valid[0] = true;
    step(in, ready());
  }

  // A store dispatched, issued and committed; returns the cycle of its commit
  uint64_t run_store(uint64_t va, uint64_t data) {
    uint8_t stq = dispatch_store(next_rob_);
    issue_store(next_rob_, stq, va, data);
    uint64_t commit = cycle_;
    commit_store(next_rob_, va, data);
    next_rob_++;
    return commit;
  }

  uint8_t dispatch_store(uint8_t rob, uint8_t atomic = 0) {
    LsuInputs in{};
    in.rob_head = rob;
    in.disp_st_valid = true;
    in.disp_st_atomic = atomic;
    in.disp_st_rob_id = rob;
    in.disp_st_size = 3;
    in.disp_st_pc = STORE_PC;
    LsuOutputs out = ready();
    step(in, out);
    return out.disp_stq_idx;
  }

  void issue_store(uint8_t head, uint8_t stq, uint64_t va, uint64_t data) {
    LsuInputs in{};
    in.rob_head = head;
    in.st_issue_valid = in.st_data_valid = true;
    in.st_issue_stq_idx = in.st_data_stq_idx = stq;
    in.st_issue_base = va;
    in.st_data = data;
    step(in, ready());
  }

  void commit_store(uint8_t head, uint64_t va, uint64_t data) {
    LsuInputs in{};
    in.rob_head = head;
    in.commit_st_valid = true;
    step(in, ready());
    stored_[va] = data;
  }

  // A store to the predicted doubleword that is older than the load, dispatched before the
  // lookup and committed between the load's dispatch and its writeback
  void run_race(uint64_t pc, uint64_t va, uint64_t data) {
    uint8_t store_rob = next_rob_++;
    uint8_t stq = dispatch_store(store_rob);
    uint8_t tag = lookup(pc, store_rob);
    idle(store_rob);
    idle(store_rob);
    uint8_t rob = next_rob_++;
    uint8_t ldq = dispatch_load(store_rob, rob, pc, tag, true, memory(va), true);
    issue_store(store_rob, stq, va, data);
    commit_store(store_rob, va, data);
    finish_load(rob, ldq, va, data);
  }

  uint64_t memory(uint64_t va) const {
    auto found = stored_.find(va);
    if (found != stored_.end()) return found->second;
    uint64_t value = 0;
    for (unsigned i = 0; i < 8; i++) value |= uint64_t(uint8_t((va + i) * 7 + 1)) << (8 * i);
    return value;
  }

  // Pairs of loads, PC on lane 1 at stride 8 from va, committed back to back a pair a cycle, or a load
  // a cycle
  void run_pairs(unsigned count, uint64_t va, bool together) {
    uint8_t first = next_rob_;
    auto rob_of = [&](unsigned pair, unsigned lane) { return uint8_t(first + 2 * pair + lane); };
    auto va_of = [&](unsigned pair, unsigned lane) { return lane ? va + 8 * pair : BASE + 0x1000; };

    for (unsigned pair = 0; pair < count; pair++) {
      LsuOutputs out = ready();
      LsuInputs in{};
      in.rob_head = first;
      for (unsigned lane = 0; lane < 2; lane++) {
        out.disp_ldq_idx[lane] = uint8_t(rob_of(pair, lane) % 64);
        in.disp_ld_valid[lane] = true;
        in.disp_ld_rob_id[lane] = rob_of(pair, lane);
        in.disp_ld_has_dest[lane] = true;
        in.disp_ld_size[lane] = 3;
        in.disp_ld_pc[lane] = lane ? PC : OTHER_PC;
        in.disp_ld_dec_tag[lane] = uint8_t(tag_++ % 32);
      }
      step(in, out);
    }

    for (unsigned pair = 0; pair < count; pair++) {
      LsuInputs in{};
      in.rob_head = first;
      for (unsigned pipe = 0; pipe < 2; pipe++) {
        in.ld_issue_valid[pipe] = true;
        in.ld_issue_ldq_idx[pipe] = uint8_t(rob_of(pair, pipe) % 64);
        in.ld_issue_base[pipe] = va_of(pair, pipe);
      }
      step(in, ready());
    }

    for (unsigned pair = 0; pair < count; pair++) {
      LsuOutputs out = ready();
      for (unsigned pipe = 0; pipe < 2; pipe++) {
        out.wb_valid[pipe] = true;
        out.wb_rob_id[pipe] = rob_of(pair, pipe);
        out.wb_data[pipe] = memory(va_of(pair, pipe));
      }
      LsuInputs in{};
      in.rob_head = first;
      step(in, out);
    }

    for (unsigned pair = 0; pair < count; pair++) {
      LsuInputs in{};
      in.rob_head = rob_of(pair, 0);
      in.commit_ld_valid[0] = true;
      in.commit_ld_valid[1] = together;
      step(in, ready());
      if (together) continue;
      in.rob_head = rob_of(pair, 1);
      in.commit_ld_valid[1] = false;
      step(in, ready());
    }
    next_rob_ = rob_of(count, 0);
  }

  uint64_t failures() const { return failures_.count(); }
  uint64_t cycle() const { return cycle_; }
  VpModel &model() { return model_; }

 private:
  FailureLog failures_;
  VpModel model_;
  uint64_t cycle_ = 100;
  uint8_t next_rob_ = 0;
  uint8_t tag_ = 0;
  std::map<uint64_t, uint64_t> stored_;
};

struct Result {
  const char *name;
  bool expect_failure;
  uint64_t failures;
};

// Eight commits at stride 8 bring the model's confidence to 7
void train(Bench &bench) {
  for (unsigned k = 0; k < 9; k++) bench.run_load(PC, BASE + 8 * k);
}

}  // namespace

int main() {
  std::vector<Result> results;
  {
    Bench bench;
    train(bench);
    bench.run_load(PC, BASE + 72, true, bench.memory(BASE + 72));
    results.push_back({"confident prediction of the committed value", false, bench.failures()});
  }
  {
    Bench bench;
    train(bench);
    bench.run_load(PC, BASE + 72, true, bench.memory(BASE + 80));
    results.push_back({"prediction from the wrong address", true, bench.failures()});
  }
  {
    Bench bench;
    for (unsigned k = 0; k < 5; k++) bench.run_load(PC, BASE + 8 * k);
    bench.run_load(PC, BASE + 40, true, bench.memory(BASE + 40));
    results.push_back({"prediction below confidence 7", true, bench.failures()});
  }
  {
    Bench bench;
    train(bench);
    uint64_t old = bench.memory(BASE + 72);
    bench.run_store(BASE + 72, 0x1234);
    bench.idle();
    bench.idle();
    bench.run_load(PC, BASE + 72, true, old);
    results.push_back({"value older than a store committed before the lookup", true, bench.failures()});
  }
  {
    Bench bench;
    train(bench);
    bench.run_store(BASE + 72, 0x1234);
    bench.run_load(PC, BASE + 72, true, 0x1234);
    results.push_back({"value of the last committed store", false, bench.failures()});
  }
  {
    Bench bench;
    train(bench);
    bench.run_store(BASE + 72, 0x1234);
    bench.model().external_write(BASE + 72, 8, 0x5678);
    bench.idle();
    bench.idle();
    bench.run_load(PC, BASE + 72, true, 0x1234);
    results.push_back({"own store that a later write of the second hart replaced", true, bench.failures()});
  }
  {
    Bench bench;
    train(bench);
    bench.run_store(BASE + 72, 0x1234);
    bench.model().external_write(BASE + 72, 8, 0x5678);
    bench.idle();
    bench.idle();
    bench.run_load(PC, BASE + 72, true, 0x5678);
    results.push_back({"value of the second hart's write", false, bench.failures()});
  }
  {
    Bench bench;
    train(bench);
    uint8_t tag = bench.lookup(PC);
    bench.idle();
    LsuInputs in{};
    LsuOutputs out = bench.ready();
    out.pred_valid[0] = true;
    out.pred_tag[0] = tag;
    out.pred_value[0] = bench.memory(BASE + 72);
    bench.step(in, out);
    results.push_back({"prediction two cycles after its lookup", true, bench.failures()});
  }

  {
    Bench bench;
    train(bench);
    bench.run_race(PC, BASE + 72, 0x1234);
    const VpStats &stats = bench.model().stats();
    bool counted = stats.store_races == 1 && stats.used == 1 && stats.correct == 0 && stats.wrong_store_in_flight == 1;
    results.push_back({"store committed between a predicted load's dispatch and writeback, counted as one race"
                       " and one wrong prediction with the store in flight",
                       false, bench.failures() + (counted ? 0 : 1)});
  }

  // An AMO dispatched before the lookup, still in flight at the prediction, then committed
  for (bool committed : {false, true}) {
    Bench bench;
    train(bench);
    constexpr uint8_t ATOMIC_AMO = 3;
    uint8_t amo_rob = 100;
    uint8_t stq = bench.dispatch_store(amo_rob, ATOMIC_AMO);
    if (committed) {
      LsuInputs in{};
      in.rob_head = amo_rob;
      in.st_issue_valid = in.st_data_valid = true;
      in.st_issue_stq_idx = in.st_data_stq_idx = stq;
      in.st_issue_base = BASE + 256;
      bench.step(in, bench.ready());
      in = LsuInputs{};
      in.rob_head = amo_rob;
      in.commit_st_valid = true;
      bench.step(in, bench.ready());
    }
    bench.run_load(PC, BASE + 72, true, bench.memory(BASE + 72));
    results.push_back({committed ? "prediction after the atomic committed" : "prediction with an atomic in the STQ",
                       !committed, bench.failures()});
  }

  // A load of another key in the same index, looked up and still in flight
  for (bool right : {true, false}) {
    Bench bench;
    train(bench);
    bench.lookup(NEIGHBOUR_PC);
    bench.run_load(PC, BASE + 72, true, bench.memory(right ? BASE + 72 : BASE + 80));
    bool counted = bench.model().stats().index_shared == 1;
    results.push_back({right ? "prediction beside a load of the same index and another key"
                             : "prediction that counts a load of the same index and another key",
                       !right, bench.failures() + (counted ? 0 : 1)});
  }

  // Atomic looked up on a load lane and the store lane under one tag, answered three cycles later
  for (bool right : {true, false}) {
    Bench bench;
    train(bench);
    uint8_t tag = bench.lookup_one_tag(PC);
    bench.idle();
    bench.idle();
    LsuOutputs out = bench.ready();
    out.pred_valid[0] = true;
    out.pred_tag[0] = tag;
    out.pred_value[0] = bench.memory(right ? BASE + 72 : BASE + 80);
    bench.step(LsuInputs{}, out);
    results.push_back({right ? "prediction for a lookup on a load lane and the store lane under one tag"
                             : "wrong prediction for a lookup on a load lane and the store lane under one tag",
                       !right, bench.failures()});
  }

  // Address-table sweep after reset
  for (bool after : {false, true}) {
    Bench bench;
    bench.model().reset_end(bench.cycle());
    train(bench);
    while (after && bench.cycle() < 100 + 128) bench.idle();
    bench.run_load(PC, BASE + 72, true, bench.memory(BASE + 72));
    results.push_back({after ? "prediction of a lookup after the address-table sweep"
                             : "prediction of a lookup during the address-table sweep",
                       !after, bench.failures()});
  }

  // Pairs of commits that can fill the update queue, so the second record of a cycle may be lost and
  // the design may predict one stride short
  for (bool together : {true, false}) {
    Bench bench;
    train(bench);
    bench.run_pairs(6, BASE + 72, together);
    bench.run_load(PC, BASE + 120, true, bench.memory(BASE + 112));
    bool counted = (bench.model().stats().short_after_discard == 1) == together;
    results.push_back({together ? "prediction one stride short after records the full queue may have discarded"
                                : "prediction one stride short with no record discarded",
                       !together, bench.failures() + (counted ? 0 : 1)});
  }

  int status = 0;
  for (const Result &result : results) {
    bool failed = result.failures != 0;
    bool good = failed == result.expect_failure;
    std::printf("%s %s: %s\n", good ? "ok  " : "BAD ", result.name,
                failed ? "model reported a failure" : "model accepted it");
    if (!good) status = 1;
  }
  std::printf("%s vp_model_check: %zu cases\n", status ? "FAIL" : "PASS", results.size());
  return status;
}
