// Store-set rules of spec_ordering.rst, one cycle at a time
#include "mdp_model.h"

namespace mdp {

// The low bits of the 10-bit hash at a reduced size
unsigned ssit_index(uint64_t pc) { return static_cast<unsigned>(((pc >> 1) ^ (pc >> 11)) & 0x3ff & (kSsitEntries - 1)); }

static unsigned row_of(unsigned index) { return index / kRowIds; }

void Model::reset() {
  cycles_since_reset_ = 0;
  ssit_valid_.fill(false);
  for (auto &set : tag_set_) set = Set{};
  for (auto &entry : lfst_) entry = Lfst{};
  for (auto &slot : slots_) slot = Slot{};
  for (unsigned lane = 0; lane < kLoadLanes; lane++) {
    gate_next_[lane] = Gate{};
    gate_now_[lane] = Gate{};
  }
  phase_ = 0;
  alloc_id_ = 0;
}

bool Model::squashed(const Inputs &in, unsigned rob) {
  if (!in.flush_valid) return false;
  unsigned flush_age = (in.flush_rob - in.rob_head) & 0xff;
  unsigned age = (rob - in.rob_head) & 0xff;
  return flush_age < age || (in.flush_inclusive && rob == in.flush_rob);
}

int Model::survivor(int id, const Outputs &out) const {
  for (unsigned k = 0; k < kStqDepth; k++) {
    const Slot &slot = slots_[k];
    if (slot.relink && !out.released(k) && slot.set.id == id) return static_cast<int>(k);
  }
  return -1;
}

int Model::dependence(int id, const Outputs &out) const {
  const Lfst &entry = lfst_[id];
  if (live(entry, out)) return static_cast<int>(entry.slot);
  return survivor(id, out);
}

Outputs Model::outputs(const Inputs &in) const {
  Outputs out;
  for (unsigned slot = 0; slot < kStqDepth; slot++) out.resolved[slot] = slots_[slot].resolved;
  out.set_wake_valid = in.wake_valid && !slots_[in.wake_idx].pred_valid;
  out.set_wake_idx = in.wake_idx;

  for (unsigned lane = 0; lane < kLoadLanes; lane++) {
    const Gate &gate = gate_now_[lane];
    out.ld_block[lane] = in.enable && gate.valid && lfst_[gate.id].valid;
  }

  Set store_set = set_for_dispatch(in.disp_st_tag);
  for (unsigned lane = 0; lane < kLoadLanes; lane++) {
    if (!in.disp_ld_valid[lane] || in.flush_valid) continue;
    Set set = set_for_dispatch(in.disp_ld_tag[lane]);
    if (!set.valid || !in.enable) continue;
    bool group = in.disp_st_valid && in.disp_st_older[lane] && store_set.valid && store_set.id == set.id;
    int slot = dependence(set.id, out);
    if (group) {
      out.wait[lane] = true;
      out.wait_idx[lane] = in.disp_stq_idx;
    } else if (slot >= 0) {
      out.wait[lane] = true;
      out.wait_idx[lane] = static_cast<unsigned>(slot);
    }
  }
  return out;
}

void Model::step(const Inputs &in) {
  Outputs out = outputs(in);
  for (unsigned lane = 0; lane < kLoadLanes; lane++) {
    if (out.ld_block[lane]) stats_.blocks++;
  }

  // Lookups see the table as it stands at the start of their cycle
  Set looked_up_ld[kLoadLanes];
  for (unsigned lane = 0; lane < kLoadLanes; lane++) {
    unsigned index = ssit_index(in.dec_ld_pc[lane]);
    looked_up_ld[lane] = Set{ssit_valid_[index], ssit_id_[index]};
  }
  unsigned st_index = ssit_index(in.dec_st_pc);
  Set looked_up_st{ssit_valid_[st_index], ssit_id_[st_index]};

  // Training reads and writes
  bool train_write_store = false;
  bool train_write_load = false;
  if (phase_ == 1) {
    train_store_set_ = Set{ssit_valid_[train_store_], ssit_id_[train_store_]};
    phase_ = 2;
  } else if (phase_ == 2) {
    train_load_set_ = Set{ssit_valid_[train_load_], ssit_id_[train_load_]};
    phase_ = 3;
  } else if (phase_ == 3) {
    const Set &s = train_store_set_;
    const Set &l = train_load_set_;
    if (s.valid && l.valid) {
      train_id_ = s.id < l.id ? s.id : l.id;
      stats_.trains_merge++;
    } else if (s.valid) {
      train_id_ = s.id;
      stats_.trains_join++;
    } else if (l.valid) {
      train_id_ = l.id;
      stats_.trains_join++;
    } else if (train_dispatch_set_.valid) {
      train_id_ = train_dispatch_set_.id;
      stats_.trains_dispatch_set++;
    } else {
      train_id_ = static_cast<int>(alloc_id_);
      alloc_id_ = (alloc_id_ + 1) % kLfstEntries;
      stats_.trains_new++;
    }
    train_write_store = true;
    if (row_of(train_store_) == row_of(train_load_)) {
      train_write_load = true;
      stats_.trains_same_row++;
      phase_ = 0;
    } else {
      phase_ = 4;
    }
  } else if (phase_ == 4) {
    train_write_load = true;
    phase_ = 0;
  }

  // A new violation is taken only while no training runs
  if (in.violation_valid) {
    bool idle = (phase_ == 0) && !train_write_store && !train_write_load;
    if (idle) {
      train_store_ = store_index_[in.violation_stq_idx];
      train_load_ = load_index_[in.violation_ldq_idx];
      train_dispatch_set_ = slots_[in.violation_stq_idx].set;
      phase_ = 1;
    } else {
      stats_.trains_dropped++;
    }
  }

  // Periodic clear, then the training writes of this cycle
  if (cycles_since_reset_ % clear_period_ == clear_period_ - 1) {
    ssit_valid_.fill(false);
    stats_.clears++;
  }
  if (train_write_store) {
    ssit_valid_[train_store_] = true;
    ssit_id_[train_store_] = train_id_;
  }
  if (train_write_load) {
    ssit_valid_[train_load_] = true;
    ssit_id_[train_load_] = train_id_;
  }

  // Dispatch: slot tables, and the store's LFST entry after the clears below
  Set store_set = set_for_dispatch(in.disp_st_tag);
  bool store_fire = in.disp_st_valid && !in.flush_valid;
  if (store_fire) store_index_[in.disp_stq_idx] = ssit_index(in.disp_st_pc);
  for (unsigned lane = 0; lane < kLoadLanes; lane++) {
    if (in.disp_ld_valid[lane] && !in.flush_valid) {
      load_index_[in.disp_ldq_idx[lane]] = ssit_index(in.disp_ld_pc[lane]);
      if (out.wait[lane]) {
        Set set = set_for_dispatch(in.disp_ld_tag[lane]);
        bool group = in.disp_st_valid && in.disp_st_older[lane] && store_set.valid && store_set.id == set.id;
        if (group) {
          stats_.waits_group++;
        } else if (live(lfst_[set.id], out)) {
          stats_.waits_lfst++;
        } else {
          stats_.waits_survivor++;
        }
      } else if (in.enable) {
        Set set = set_for_dispatch(in.disp_ld_tag[lane]);
        const Lfst &entry = lfst_[set.id];
        if (set.valid && entry.valid && out.released(entry.slot)) stats_.waits_masked_by_wake++;
      }
    }
  }

  // Store chains: a slot resolves once its address is known and its predecessor
  // has resolved; a predecessor seen resolved is dropped
  std::array<Slot, kStqDepth> next = slots_;
  for (unsigned k = 0; k < kStqDepth; k++) {
    const Slot &slot = slots_[k];
    bool address_known = slot.addressed || (in.wake_valid && in.wake_idx == k);
    bool pred_done = !slot.pred_valid || slots_[slot.pred].resolved;
    next[k].addressed = address_known;
    next[k].pred_valid = !pred_done;
    if (!slot.resolved && address_known && pred_done && slot.pred_valid) stats_.resolved_by_chain++;
    if (address_known && pred_done) next[k].resolved = true;
  }

  // Relink bits: cleared by resolution, then by a flush that squashes the slot,
  // then set for the youngest survivor of a chain whose young end is squashed
  for (unsigned k = 0; k < kStqDepth; k++) {
    if (slots_[k].resolved) next[k].relink = false;
  }
  if (in.flush_valid) {
    std::array<bool, kStqDepth> gone{};
    for (unsigned k = 0; k < kStqDepth; k++) gone[k] = squashed(in, slots_[k].rob);
    for (unsigned k = 0; k < kStqDepth; k++) {
      if (!gone[k]) continue;
      next[k].relink = false;
      next[k].pred_valid = false;
      next[k].resolved = true;
    }
    for (unsigned k = 0; k < kStqDepth; k++) {
      unsigned t = slots_[k].pred;
      if (gone[k] && slots_[k].pred_valid && !gone[t] && !slots_[t].resolved) {
        if (!next[t].relink) stats_.relinks_marked++;
        next[t].relink = true;
      }
    }
  }

  // One relink a cycle outside flushes, lowest slot first
  bool relink_write = false;
  unsigned relink_slot = 0;
  if (!in.flush_valid) {
    for (unsigned k = 0; k < kStqDepth; k++) {
      if (slots_[k].relink && !slots_[k].resolved) {
        relink_slot = k;
        const Slot &slot = slots_[k];
        bool taken = store_fire && store_set.valid && store_set.id == slot.set.id;
        relink_write = !out.released(k) && !lfst_[slot.set.id].valid && !taken;
        next[k].relink = false;
        break;
      }
    }
  }

  if (store_fire) {
    int pred = store_set.valid ? dependence(store_set.id, out) : -1;
    bool chained = pred >= 0;
    next[in.disp_stq_idx] = Slot{chained, chained ? static_cast<unsigned>(pred) : 0u, false, false, store_set,
                                 in.disp_st_rob, false};
    if (chained) stats_.chained_stores++;
    if (chained && !live(lfst_[store_set.id], out)) stats_.chained_survivor++;
  }
  std::array<Slot, kStqDepth> before = slots_;
  slots_ = next;

  // LFST: squash and resolution, the relink, then the dispatched store
  for (auto &entry : lfst_) {
    if (!entry.valid) continue;
    if (squashed(in, entry.rob)) {
      entry.valid = false;
      stats_.lfst_squashed++;
    } else if (!live(entry, out)) {
      entry.valid = false;
      stats_.lfst_resolved++;
    }
  }
  if (relink_write) {
    const Slot &slot = before[relink_slot];
    lfst_[slot.set.id] = Lfst{true, relink_slot, slot.rob};
    stats_.lfst_relinked++;
  }
  if (store_fire && store_set.valid) {
    lfst_[store_set.id] = Lfst{true, in.disp_stq_idx, in.disp_st_rob};
  }

  // Decode-tag table, visible to dispatch from the next cycle
  for (unsigned lane = 0; lane < kLoadLanes; lane++) {
    if (in.dec_ld_valid[lane]) tag_set_[in.dec_ld_tag[lane]] = looked_up_ld[lane];
  }
  if (in.dec_st_valid) tag_set_[in.dec_st_tag] = looked_up_st;

  // Gate two cycles after the lookup
  for (unsigned lane = 0; lane < kLoadLanes; lane++) {
    gate_now_[lane] = gate_next_[lane];
    gate_next_[lane] = Gate{in.dec_ld_valid[lane] && looked_up_ld[lane].valid, looked_up_ld[lane].id};
  }

  cycles_since_reset_++;
}

}  // namespace mdp
