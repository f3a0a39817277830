// Cycle-level model of the store-set predictor's port behaviour
#pragma once

#include <array>
#include <cstdint>

namespace mdp {

// A bench built at a reduced size of gl_mdp passes the same sizes here
#ifndef MDP_SSIT_DEPTH
#define MDP_SSIT_DEPTH 1024
#endif
#ifndef MDP_LFST_DEPTH
#define MDP_LFST_DEPTH 64
#endif
#ifndef MDP_STQ_SLOTS
#define MDP_STQ_SLOTS 48
#endif

constexpr unsigned kLoadLanes = 2;
constexpr unsigned kSsitEntries = MDP_SSIT_DEPTH;
constexpr unsigned kRowIds = 8;
constexpr unsigned kLfstEntries = MDP_LFST_DEPTH;
// The STQ slots that the bench uses, and the slots of the port
constexpr unsigned kStqDepth = MDP_STQ_SLOTS;
constexpr unsigned kStqPortSlots = 48;
constexpr unsigned kLdqDepth = 64;
constexpr unsigned kDecTags = 32;

// One cycle of inputs; only the fields behind a valid bit are read
struct Inputs {
  bool enable = true;

  bool dec_ld_valid[kLoadLanes] = {};
  uint64_t dec_ld_pc[kLoadLanes] = {};
  unsigned dec_ld_tag[kLoadLanes] = {};
  bool dec_st_valid = false;
  uint64_t dec_st_pc = 0;
  unsigned dec_st_tag = 0;

  bool disp_ld_valid[kLoadLanes] = {};
  uint64_t disp_ld_pc[kLoadLanes] = {};
  unsigned disp_ld_tag[kLoadLanes] = {};
  unsigned disp_ldq_idx[kLoadLanes] = {};
  bool disp_st_valid = false;
  bool disp_st_older[kLoadLanes] = {};
  uint64_t disp_st_pc = 0;
  unsigned disp_st_tag = 0;
  unsigned disp_stq_idx = 0;
  unsigned disp_st_rob = 0;

  bool wake_valid = false;
  unsigned wake_idx = 0;

  bool violation_valid = false;
  unsigned violation_ldq_idx = 0;
  unsigned violation_stq_idx = 0;

  bool flush_valid = false;
  unsigned flush_rob = 0;
  bool flush_inclusive = false;
  unsigned rob_head = 0;
};

struct Outputs {
  bool ld_block[kLoadLanes] = {};
  bool wait[kLoadLanes] = {};
  unsigned wait_idx[kLoadLanes] = {};
  // Set-resolved flags by STQ slot, and the address of this cycle that resolves its store at once
  std::array<bool, kStqDepth> resolved{};
  bool set_wake_valid = false;
  unsigned set_wake_idx = 0;

  // The LDQ's rule: a load waiting on this slot is released in this cycle
  bool released(unsigned slot) const { return resolved[slot] || (set_wake_valid && set_wake_idx == slot); }
};

// Events the model saw, for the coverage checks of the tests
struct Stats {
  uint64_t waits_lfst = 0;
  uint64_t waits_group = 0;
  uint64_t waits_masked_by_wake = 0;
  uint64_t blocks = 0;
  uint64_t trains_new = 0;
  uint64_t trains_dispatch_set = 0;
  uint64_t trains_join = 0;
  uint64_t trains_merge = 0;
  uint64_t trains_same_row = 0;
  uint64_t trains_dropped = 0;
  uint64_t lfst_squashed = 0;
  uint64_t lfst_resolved = 0;
  uint64_t clears = 0;
  uint64_t chained_stores = 0;
  uint64_t resolved_by_chain = 0;
  uint64_t relinks_marked = 0;
  uint64_t lfst_relinked = 0;
  uint64_t waits_survivor = 0;
  uint64_t chained_survivor = 0;
};

unsigned ssit_index(uint64_t pc);

class Model {
 public:
  explicit Model(unsigned clear_period) : clear_period_(clear_period) { reset(); }

  // Synchronous reset: the valid state goes, the id rows and slot tables stay
  void reset();

  // Outputs in the current cycle for these inputs
  Outputs outputs(const Inputs &in) const;

  // End of the cycle
  void step(const Inputs &in);

  bool entry_valid(uint64_t pc) const { return ssit_valid_[ssit_index(pc)]; }
  int entry_id(uint64_t pc) const { return ssit_id_[ssit_index(pc)]; }
  bool training() const { return phase_ != 0; }
  bool has_pred(unsigned slot) const { return slots_[slot].pred_valid; }
  unsigned pred(unsigned slot) const { return slots_[slot].pred; }
  bool relink(unsigned slot) const { return slots_[slot].relink; }
  // The slot that the set's LFST entry names, or -1 when the entry is not valid
  int lfst_slot(unsigned ssid) const { return lfst_[ssid].valid ? static_cast<int>(lfst_[ssid].slot) : -1; }
  const Stats &stats() const { return stats_; }

 private:
  struct Set {
    bool valid = false;
    int id = 0;
  };
  struct Lfst {
    bool valid = false;
    unsigned slot = 0;
    unsigned rob = 0;
  };
  struct Gate {
    bool valid = false;
    int id = 0;
  };
  // Store chain state of one STQ slot, with the store's dispatch set and ROB id
  struct Slot {
    bool pred_valid = false;
    unsigned pred = 0;
    bool addressed = false;
    bool resolved = true;
    Set set;
    unsigned rob = 0;
    bool relink = false;
  };

  Set set_for_dispatch(unsigned tag) const { return tag_set_[tag]; }
  static bool squashed(const Inputs &in, unsigned rob);
  bool live(const Lfst &entry, const Outputs &out) const { return entry.valid && !out.released(entry.slot); }
  // The dependence a dispatch of this set takes: the live LFST entry, else the
  // lowest marked survivor of the set not yet put back, else none (-1)
  int dependence(int id, const Outputs &out) const;
  int survivor(int id, const Outputs &out) const;

  unsigned clear_period_;
  uint64_t cycles_since_reset_ = 0;

  std::array<bool, kSsitEntries> ssit_valid_{};
  std::array<int, kSsitEntries> ssit_id_{};
  std::array<Set, kDecTags> tag_set_{};
  std::array<Lfst, kLfstEntries> lfst_{};
  std::array<unsigned, kStqDepth> store_index_{};
  std::array<unsigned, kLdqDepth> load_index_{};
  std::array<Slot, kStqDepth> slots_{};

  // Gate pipeline: lookups of the last cycle and of the cycle before
  Gate gate_next_[kLoadLanes];
  Gate gate_now_[kLoadLanes];

  // Training in progress: 0 idle, then 1 to 4 as in the specification
  unsigned phase_ = 0;
  unsigned train_store_ = 0;
  unsigned train_load_ = 0;
  Set train_store_set_;
  Set train_load_set_;
  Set train_dispatch_set_;
  int train_id_ = 0;
  unsigned alloc_id_ = 0;

  Stats stats_;
};

}  // namespace mdp
