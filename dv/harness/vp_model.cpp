// Load value predictor reference model
#include "vp_model.h"

#include <algorithm>
#include <cinttypes>
#include <cstdio>
#include <set>
#include <sstream>

#include "trace.h"

namespace gl {

namespace {

constexpr unsigned PREDICTION_LATENCY = 3;
constexpr unsigned MAX_CONFIDENCE = 7;
constexpr uint64_t HISTORY_CYCLES = 8;

// i_disp_*_atomic codes
constexpr uint8_t ATOMIC_LR = 1;
constexpr uint8_t ATOMIC_SC = 2;
constexpr uint8_t ATOMIC_AMO = 3;

std::string hex(uint64_t value) {
  char text[24];
  std::snprintf(text, sizeof text, "0x%" PRIx64, value);
  return text;
}

unsigned bytes_of(uint8_t code) { return 1u << (code & 3); }

uint64_t mask_of(unsigned size) { return size >= 8 ? ~uint64_t{0} : (uint64_t{1} << (8 * size)) - 1; }

int64_t sign_extend(uint64_t value, unsigned bits) {
  uint64_t sign = uint64_t{1} << (bits - 1);
  value &= (sign << 1) - 1;
  return int64_t((value ^ sign) - sign);
}

bool fits_doubleword(uint64_t addr, unsigned size) { return (addr % 8) + size <= 8; }

// Address-table index {row, bank} and the 12-bit key of the in-flight count, as specified
unsigned at_index(uint64_t pc) {
  unsigned bank = (pc >> 2) & 3;
  unsigned row = ((((pc >> 1) & 1) << 6) | ((pc >> 4) & 0x3f)) ^ ((pc >> 10) & 0x7f);
  return (row << 2) | bank;
}

unsigned at_key(uint64_t pc) {
  unsigned tag = unsigned(((pc >> 10) ^ (pc >> 26) ^ (pc >> 42)) & 0xffff);
  return (at_index(pc) << 3) | (tag & 7);
}

// gl_pkg amo_op_e code to the trace's operation
AmoOp amo_of(uint8_t code) { return code <= 8 ? AmoOp(code + 1) : AmoOp::none; }

}  // namespace

void VpModel::fail(const std::string &message) { failures_.fail(cycle_, "vp", message); }

void VpModel::reset() {
  table_.clear();
  lookups_.clear();
  window_.clear();
  loads_.clear();
  stores_.clear();
  pcs_.clear();
  aliased_.clear();
  written_.clear();
  last_write_.clear();
  recent_.clear();
  head_write_.reset();
  last_load_pc_ = 0;
  queue_bound_ = 0;
  mode_known_ = false;
  mid_run_reset_ = true;
}

void VpModel::reset_end(uint64_t cycle) { sweep_end_ = cycle + SWEEP_CYCLES; }

void VpModel::clock(uint64_t cycle, const LsuInputs &in, const LsuOutputs &out) {
  cycle_ = cycle;
  head_ = in.rob_head;

  check_predictions(out);
  results(out);
  issue(in, out);
  watch_head(out);
  watch_mode(in);
  if (in.flush_valid) flush(in.flush_rob_id, in.flush_inclusive);
  commit(in);
  if (!in.flush_valid) {
    dispatch(in, out);
    lookup(in);
  }
  while (!recent_.empty() && recent_.front().cycle + HISTORY_CYCLES < cycle_) recent_.pop_front();
}

// Committed memory image

std::optional<uint8_t> VpModel::byte_now(uint64_t va) const {
  std::optional<uint64_t> pa = translate ? translate(va) : std::optional<uint64_t>(va);
  if (pa) {
    auto found = written_.find(*pa);
    if (found != written_.end()) return found->second;
  }
  if (!backing) return std::nullopt;
  return backing(va);
}

// Value at va as it stood after the commits of cycle through_cycle
std::optional<uint64_t> VpModel::read_at(uint64_t va, unsigned size, uint64_t through_cycle) const {
  uint8_t bytes[8];
  for (unsigned i = 0; i < size; i++) {
    std::optional<uint8_t> byte = byte_now(va + i);
    if (!byte) return std::nullopt;
    bytes[i] = *byte;
  }
  for (auto write = recent_.rbegin(); write != recent_.rend(); ++write) {
    if (write->cycle <= through_cycle) break;
    for (unsigned i = 0; i < size; i++) {
      std::optional<uint64_t> byte = translate ? translate(va + i) : std::optional<uint64_t>(va + i);
      if (byte && *byte >= write->pa && *byte < write->pa + write->size)
        bytes[i] = uint8_t(write->old_bytes >> (8 * (*byte - write->pa)));
    }
  }
  uint64_t value = 0;
  for (unsigned i = 0; i < size; i++) value |= uint64_t{bytes[i]} << (8 * i);
  return value;
}

bool VpModel::written_recently(uint64_t va) const {
  std::optional<uint64_t> pa = translate ? translate(va & ~uint64_t{7}) : std::optional<uint64_t>(va & ~uint64_t{7});
  if (!pa) return false;
  auto found = last_write_.find(*pa);
  return found != last_write_.end() && found->second + RECENT_CYCLES >= cycle_;
}

// Stores of this hart are kept by physical address, so that a write of the second hart to the same
// bytes replaces them and a change of translation finds them under the new mapping's pages
void VpModel::write(uint64_t va, unsigned size, uint64_t value) {
  for (unsigned i = 0; i < size; i++) {
    std::optional<uint64_t> pa = translate ? translate(va + i) : std::optional<uint64_t>(va + i);
    if (!pa) {
      fail("store at " + hex(va) + " commits without a translation");
      return;
    }
    uint64_t old_byte = byte_now(va + i).value_or(0);
    written_[*pa] = uint8_t(value >> (8 * i));
    last_write_[*pa & ~uint64_t{7}] = cycle_;
    recent_.push_back({cycle_, *pa, 1, old_byte});
  }
}

void VpModel::write_physical(uint64_t pa, unsigned size, uint64_t value) {
  for (unsigned i = 0; i < size; i++) {
    auto found = written_.find(pa + i);
    uint8_t old_byte = found != written_.end() ? found->second : physical ? physical(pa + i) : 0;
    written_[pa + i] = uint8_t(value >> (8 * i));
    last_write_[(pa + i) & ~uint64_t{7}] = cycle_;
    recent_.push_back({cycle_, pa + i, 1, old_byte});
  }
}

void VpModel::external_write(uint64_t pa, unsigned size, uint64_t value) {
  stats_.agent_writes++;
  write_physical(pa, size, value);
}

// Predictions: confidence, address and value against the model

void VpModel::check_predictions(const LsuOutputs &out) {
  for (unsigned lane = 0; lane < DEC_LOADS; lane++) {
    if (!out.pred_valid[lane]) continue;
    uint8_t tag = out.pred_tag[lane];
    auto found = lookups_.find(tag);
    if (found == lookups_.end() || found->second.lane != lane) {
      fail("prediction for decode tag " + std::to_string(tag) + " on lane " + std::to_string(lane) +
           " without a lookup of that tag on that lane");
      continue;
    }
    Lookup &lookup = found->second;
    stats_.predictions++;
    stats_.latency_sum += cycle_ - lookup.cycle;
    if (lookup.cycle + PREDICTION_LATENCY != cycle_ || lookup.answered) {
      fail("prediction for decode tag " + std::to_string(tag) + " on lane " + std::to_string(lane) + " comes " +
           std::to_string(cycle_ - lookup.cycle) + " cycles after its lookup, not exactly three" +
           (lookup.answered ? " (a second prediction)" : ""));
      continue;
    }
    lookup.answered = true;
    lookup.value = out.pred_value[lane];

    if (lookup.cycle < sweep_end_) {
      fail("prediction for pc " + hex(lookup.pc) + " looked up in cycle " + std::to_string(lookup.cycle) +
           ", before the address-table sweep ends in cycle " + std::to_string(sweep_end_));
      continue;
    }
    if (mid_run_reset_) stats_.after_sweep++;

    // An atomic in the STQ through P2 withholds every prediction. One dispatched by the lookup cycle
    // and not committed before this cycle was there; the store rule depends on when the STQ learns the
    // address and is left to the value check below
    auto atomic = std::find_if(stores_.begin(), stores_.end(), [&](const Store &store) {
      return store.atomic && store.dispatched <= lookup.cycle;
    });
    if (atomic != stores_.end()) {
      fail("prediction for pc " + hex(lookup.pc) + " looked up in cycle " + std::to_string(lookup.cycle) +
           " while the atomic of rob id " + std::to_string(atomic->rob) + " was in the STQ");
      continue;
    }

    if (aliased_.count(lookup.pc)) {
      stats_.aliased_skipped++;
      continue;
    }
    if (lookup.index_shared) stats_.index_shared++;

    std::ostringstream detail;
    detail << "prediction " << hex(out.pred_value[lane]) << " for pc " << hex(lookup.pc) << " looked up in cycle "
           << lookup.cycle << " as instance " << lookup.position;
    if (lookup.candidates.empty()) {
      const PcEntry *entry = table_.count(lookup.pc) ? &table_.at(lookup.pc) : nullptr;
      detail << ": no address-table version at confidence 7 (" << (entry ? entry->commits : 0)
             << " commits seen, latest confidence at most "
             << (entry && !entry->versions.empty() ? entry->versions.back().confidence : 0) << ")";
      fail(detail.str());
      continue;
    }

    bool matched = false;
    bool fits = false;
    uint64_t newest = lookup.candidates.back().version;
    for (const Candidate &candidate : lookup.candidates) {
      if (!fits_doubleword(candidate.addr, lookup.size)) continue;
      fits = true;
      for (uint64_t through : {cycle_ - 3, cycle_ - 2}) {
        std::optional<uint64_t> raw = read_at(candidate.addr, lookup.size, through);
        if (raw && extend(*raw, lookup.size, lookup.sign) == out.pred_value[lane]) matched = true;
      }
      if (head_write_ && !matched) {
        uint64_t value = 0;
        bool known = true;
        for (unsigned i = 0; i < lookup.size; i++) {
          uint64_t byte = candidate.addr + i;
          std::optional<uint8_t> now = byte_now(byte);
          if (byte >= head_write_->va && byte < head_write_->va + head_write_->size)
            now = uint8_t(head_write_->value >> (8 * (byte - head_write_->va)));
          known = known && now.has_value();
          value |= uint64_t{now.value_or(0)} << (8 * i);
        }
        if (known && extend(value, lookup.size, lookup.sign) == out.pred_value[lane]) matched = true;
      }
      if (matched) {
        if (candidate.version != newest) stats_.older_version++;
        if (candidate.short_by) stats_.short_after_discard++;
        break;
      }
    }
    if (matched) continue;
    if (!fits) {
      detail << ": every model address crosses a doubleword";
    } else {
      detail << " does not match the committed image at";
      for (const Candidate &candidate : lookup.candidates) {
        std::optional<uint64_t> raw = read_at(candidate.addr, lookup.size, cycle_ - 3);
        detail << " " << hex(candidate.addr) << " (after commit " << candidate.version << ": "
               << (raw ? hex(extend(*raw, lookup.size, lookup.sign)) : std::string("no backing")) << ")";
      }
    }
    fail(detail.str());
  }

  for (auto &entry : lookups_) {
    Lookup &lookup = entry.second;
    if (lookup.cycle + PREDICTION_LATENCY != cycle_ || lookup.answered) continue;
    bool confident = !lookup.candidates.empty() && lookup.candidates.back().version == lookup.newest &&
                     fits_doubleword(lookup.candidates.back().addr, lookup.size);
    if (confident) stats_.confident_unpredicted++;
  }
}

// Writebacks and exceptions of loads in flight

void VpModel::results(const LsuOutputs &out) {
  auto find = [this](uint8_t rob) -> Load * {
    for (Load &load : loads_)
      if (load.rob == rob) return &load;
    return nullptr;
  };
  for (unsigned pipe = 0; pipe < LD_PIPES; pipe++) {
    if (out.wb_valid[pipe]) {
      if (Load *load = find(out.wb_rob_id[pipe])) {
        load->wb_seen = true;
        load->wb_value = out.wb_data[pipe];
      }
    }
    if (out.ld_cmpl_valid[pipe] && out.ld_cmpl_exc[pipe]) {
      Load *load = find(out.ld_cmpl_rob_id[pipe]);
      if (load && load->pred_used) stats_.used_faulted++;
    }
  }
}

void VpModel::issue(const LsuInputs &in, const LsuOutputs &out) {
  for (unsigned pipe = 0; pipe < LD_PIPES; pipe++) {
    if (!in.ld_issue_valid[pipe] || !out.ld_issue_ready[pipe]) continue;
    for (Load &load : loads_) {
      if (load.ldq != in.ld_issue_ldq_idx[pipe] || load.issued) continue;
      load.issued = true;
      load.va = in.ld_issue_base[pipe] + uint64_t(sign_extend(in.ld_issue_imm[pipe], 12));
      if (load.pred_used && !fits_doubleword(load.va, load.size)) stats_.used_crossing++;
      break;
    }
  }
  for (Store &store : stores_) {
    if (in.st_issue_valid && out.st_issue_ready && store.stq == in.st_issue_stq_idx && !store.addr_known) {
      store.addr_known = true;
      store.va = in.st_issue_base + uint64_t(sign_extend(in.st_issue_imm, 12));
    }
    if (in.st_data_valid && out.st_data_ready && store.stq == in.st_data_stq_idx && !store.data_known) {
      store.data_known = true;
      store.data = in.st_data;
    }
  }
}

// The value an AMO or SC at the head writes, accepted as well as the committed one until it commits
void VpModel::watch_head(const LsuOutputs &out) {
  if (head_write_ && std::none_of(stores_.begin(), stores_.end(),
                                  [&](const Store &store) { return store.rob == head_write_->rob; }))
    head_write_.reset();
  if (!out.head_started) return;
  for (const Store &store : stores_) {
    if (store.rob != out.head_started_rob_id || !store.addr_known || !store.data_known) continue;
    if (store.atomic != ATOMIC_AMO && store.atomic != ATOMIC_SC) continue;
    std::optional<uint64_t> value = store.atomic == ATOMIC_AMO ? amo_value(store) : store.data & mask_of(store.size);
    if (value) head_write_ = HeadWrite{store.rob, store.va, store.size, *value};
  }
}

std::optional<uint64_t> VpModel::amo_value(const Store &store) const {
  std::optional<uint64_t> old = read_at(store.va, store.size, cycle_);
  if (!old) return std::nullopt;
  return amo_result(amo_of(store.amo_op), store.size, *old, store.data & mask_of(store.size)) & mask_of(store.size);
}

// Two load PCs that share an in-flight key add to each other's counts, which makes their
// predictions legal but unpredictable to this model, so their checks are skipped and counted. PCs
// that share only the index replace each other's entry, which can only lower the design's
// confidence below the model's, so they stay checked
void VpModel::note_pc(uint64_t pc) {
  if (!pcs_.insert(pc).second) return;
  for (uint64_t other : pcs_) {
    if (other == pc || at_key(other) != at_key(pc)) continue;
    aliased_.insert(other);
    aliased_.insert(pc);
  }
  stats_.aliased_pcs = unsigned(aliased_.size());
}

// satp and privilege, which clear the value table when they change

void VpModel::watch_mode(const LsuInputs &in) {
  if (mode_known_ && (in.satp != satp_ || in.priv != priv_)) stats_.mode_changes++;
  mode_known_ = true;
  satp_ = in.satp;
  priv_ = in.priv;
}

void VpModel::flush(uint8_t rob, bool inclusive) {
  unsigned point = distance(rob);
  auto squashed = [&](uint8_t id) { return inclusive ? distance(id) >= point : distance(id) > point; };

  std::set<uint64_t> cut;
  std::set<uint64_t> kept;
  for (const Load &load : loads_) (squashed(load.rob) ? cut : kept).insert(load.pc);
  for (uint64_t pc : cut)
    if (kept.count(pc)) {
      stats_.flush_splits++;
      break;
    }

  loads_.erase(std::remove_if(loads_.begin(), loads_.end(), [&](const Load &load) { return squashed(load.rob); }),
               loads_.end());
  stores_.erase(
      std::remove_if(stores_.begin(), stores_.end(), [&](const Store &store) { return squashed(store.rob); }),
      stores_.end());
  window_.clear();
}

// Commit: training and the committed image

void VpModel::commit(const LsuInputs &in) {
  // Update queue bound. Below four records the queue may not drain at all, and from four up it
  // drains at least one a cycle. When it can be full, the second record of a cycle may be discarded
  unsigned queued = queue_bound_;
  unsigned draining = queued >= UPDATE_DRAIN_FROM ? 1 : 0;
  unsigned room = UPDATE_QUEUE - queued + draining;
  unsigned records = 0;

  bool sc_success = false;
  for (unsigned lane = 0; lane < LD_PIPES; lane++) {
    if (!in.commit_ld_valid[lane]) continue;
    if (loads_.empty()) {
      fail("load commit with no load in flight");
      return;
    }
    Load load = loads_.front();
    loads_.pop_front();
    if (load.atomic) {
      sc_success = load.wb_seen && load.wb_value == 0;
      continue;
    }
    if (!load.issued) fail("load at pc " + hex(load.pc) + " commits without an issue");
    last_load_pc_ = load.pc;
    stats_.loads++;
    committed_by_pc_[load.pc].first++;
    if (load.pred_used) {
      stats_.used++;
      committed_by_pc_[load.pc].second++;
      if (written_recently(load.va)) stats_.used_written++;
      if (load.wb_seen && load.wb_value == load.pred_value) {
        stats_.correct++;
        (load.dispatch_delay == PREDICTION_LATENCY ? stats_.correct_d3 : stats_.correct_later)++;
      } else if (load.store_in_flight) stats_.wrong_store_in_flight++;
    }
    records++;
    train(load, records > room);
  }
  queue_bound_ = queued + std::min(records, room) - draining;

  if (!in.commit_st_valid) return;
  if (stores_.empty()) {
    fail("store commit with no store in flight");
    return;
  }
  Store store = stores_.front();
  stores_.pop_front();
  if (!store.addr_known || (!store.data_known && store.atomic != ATOMIC_LR)) {
    fail("store commits before its address and data were sent");
    return;
  }

  uint64_t value = store.data & mask_of(store.size);
  if (store.atomic == ATOMIC_LR || (store.atomic == ATOMIC_SC && !sc_success)) return;
  if (store.atomic == ATOMIC_AMO) {
    std::optional<uint64_t> result = amo_value(store);
    if (!result) {
      fail("AMO at " + hex(store.va) + " has no backing memory in the model");
      return;
    }
    value = *result;
  }
  if (store.atomic) stats_.atomic_writes++;

  auto same = [&](const std::vector<Candidate> &candidates) {
    return std::any_of(candidates.begin(), candidates.end(),
                       [&](const Candidate &candidate) { return candidate.addr / 8 == store.va / 8; });
  };
  bool raced = false;
  for (Load &load : loads_) {
    if (!load.pred_used || !same(load.candidates)) continue;
    load.store_in_flight = true;
    raced |= !load.wb_seen;
  }
  if (raced) stats_.store_races++;
  for (const auto &slot : window_) {
    auto found = lookups_.find(slot.first);
    if (found != lookups_.end() && same(found->second.candidates)) found->second.store_in_flight = true;
  }
  write(store.va, store.size, value);
}

// Training table of the specification, with the confidence an upper bound: rules that depend on
// timing (a byte from the STQ) are left out, so they can only lower the design's confidence
void VpModel::train(const Load &load, bool maybe_discarded) {
  note_pc(load.pc);
  PcEntry &entry = table_[load.pc];
  if (maybe_discarded) {
    stats_.possible_discards++;
    entry.discarded.push_back(entry.commits + 1);
  }
  while (!entry.discarded.empty() && entry.discarded.front() + HISTORY <= entry.commits) entry.discarded.pop_front();
  uint64_t va = load.va & VA_MASK;
  bool wrong = load.pred_used && (!load.wb_seen || load.wb_value != load.pred_value);

  Version next;
  if (entry.versions.empty()) {
    next.last = va;
  } else {
    const Version &previous = entry.versions.back();
    int64_t difference = sign_extend(va - previous.last, 48);
    next = previous;
    if (difference >= INT16_MIN && difference <= INT16_MAX && difference == previous.stride) {
      next.confidence = std::min(previous.confidence + 1, MAX_CONFIDENCE);
    } else {
      next.stride = sign_extend(uint64_t(difference), 16);
      next.confidence = 0;
    }
    next.last = va;
  }
  if (wrong) next.confidence = 0;

  entry.versions.push_back(next);
  while (entry.versions.size() > HISTORY) entry.versions.pop_front();
  entry.commits++;
}

void VpModel::dispatch(const LsuInputs &in, const LsuOutputs &out) {
  for (unsigned lane = 0; lane < DEC_LOADS; lane++) {
    if (!in.disp_ld_valid[lane]) continue;
    Load load;
    load.rob = in.disp_ld_rob_id[lane];
    load.ldq = out.disp_ldq_idx[lane];
    load.pc = in.disp_ld_pc[lane];
    load.size = bytes_of(in.disp_ld_size[lane]);
    load.atomic = in.disp_ld_atomic[lane] != 0;
    load.has_dest = in.disp_ld_has_dest[lane];
    load.pred_used = in.disp_ld_pred_used[lane];
    load.pred_value = in.disp_ld_pred_value[lane];
    uint8_t tag = in.disp_ld_dec_tag[lane];
    auto slot = std::find_if(window_.begin(), window_.end(), [&](const auto &entry) { return entry.first == tag; });
    if (slot != window_.end()) window_.erase(slot);
    auto found = lookups_.find(tag);
    if (found != lookups_.end() && found->second.pc == load.pc) {
      load.candidates = found->second.candidates;
      load.store_in_flight = found->second.store_in_flight;
      load.dispatch_delay = cycle_ - found->second.cycle;
    }

    // A used prediction is the value o_pred_value gave for this lookup, from D+3 on
    if (load.pred_used) {
      if (found == lookups_.end() || found->second.pc != load.pc || !found->second.answered)
        fail("load at pc " + hex(load.pc) + " dispatched with a used prediction that was never made");
      else if (found->second.value != load.pred_value)
        fail("load at pc " + hex(load.pc) + " dispatched " + std::to_string(load.dispatch_delay) +
             " cycles after its lookup with the value " + hex(load.pred_value) + ", predicted " +
             hex(found->second.value));
    }
    loads_.push_back(load);
  }
  if (in.disp_st_valid) {
    Store store;
    store.rob = in.disp_st_rob_id;
    store.stq = out.disp_stq_idx;
    store.size = bytes_of(in.disp_st_size);
    store.atomic = in.disp_st_atomic;
    store.amo_op = in.disp_st_amo_op;
    store.dispatched = cycle_;
    stores_.push_back(store);
  }
}

// Lookups: the instance's position among every instance of its PC since reset gives the address
// for each recent version of the entry, whichever version the design had written by then
void VpModel::lookup(const LsuInputs &in) {
  // The store lane's tag is retired before the load lanes record theirs, because an atomic can be
  // looked up on a load lane and the store lane under one tag
  if (in.dec_st_valid) lookups_.erase(in.dec_st_tag);
  for (unsigned lane = 0; lane < DEC_LOADS; lane++) {
    if (!in.dec_ld_valid[lane]) continue;
    Lookup lookup;
    lookup.cycle = cycle_;
    lookup.lane = lane;
    lookup.pc = in.dec_ld_pc[lane];
    lookup.size = bytes_of(in.dec_ld_size[lane]);
    lookup.sign = in.dec_ld_signed[lane];
    note_pc(lookup.pc);

    uint64_t in_flight = 0;
    auto neighbour = [&](uint64_t pc) {
      return pc != lookup.pc && at_index(pc) == at_index(lookup.pc) && at_key(pc) != at_key(lookup.pc);
    };
    for (const Load &load : loads_) {
      in_flight += load.pc == lookup.pc;
      lookup.index_shared |= neighbour(load.pc);
    }
    for (const auto &entry : window_) {
      in_flight += entry.second == lookup.pc;
      lookup.index_shared |= neighbour(entry.second);
    }
    auto found = table_.find(lookup.pc);
    uint64_t commits = found == table_.end() ? 0 : found->second.commits;
    lookup.position = commits + in_flight;
    if (found != table_.end()) {
      const PcEntry &entry = found->second;
      uint64_t version = entry.commits - entry.versions.size() + 1;
      for (const Version &state : entry.versions) {
        if (state.confidence == MAX_CONFIDENCE) {
          uint64_t steps = lookup.position - version + 1;
          lookup.candidates.push_back({(state.last + uint64_t(state.stride) * steps) & VA_MASK, version});

          // A discarded record after this version leaves the entry here and drops out of the in-flight
          // count, so the design may predict one stride short for each
          unsigned lost = unsigned(std::count_if(entry.discarded.begin(), entry.discarded.end(),
                                                 [&](uint64_t commit) { return commit > version; }));
          for (unsigned shorter = 1; shorter <= lost && shorter < steps; shorter++)
            lookup.candidates.push_back(
                {(state.last + uint64_t(state.stride) * (steps - shorter)) & VA_MASK, version, shorter});
        }
        version++;
      }
      lookup.newest = entry.commits;
      if (!entry.versions.empty() && entry.versions.back().confidence == MAX_CONFIDENCE) {
        stats_.confident_lookups++;
        if (mid_run_reset_ && cycle_ < sweep_end_) stats_.sweep_confident++;
        stats_.max_in_flight = std::max<unsigned>(stats_.max_in_flight, unsigned(in_flight));
      }
    }
    stats_.lookups++;
    uint8_t tag = in.dec_ld_tag[lane];
    lookups_[tag] = lookup;
    window_.push_back({tag, lookup.pc});
  }
}

// Figures

bool VpModel::figure(const std::string &name, double &value) const {
  const VpStats &s = stats_;
  if (name == "vp_coverage" && s.loads) value = 100.0 * double(s.used) / double(s.loads);
  else if (name == "vp_accuracy" && s.used) value = 100.0 * double(s.correct) / double(s.used);
  else if (name == "pred_latency" && s.predictions) value = double(s.latency_sum) / double(s.predictions);
  else if (name == "vp_used") value = double(s.used);
  else if (name == "vp_correct_d3") value = double(s.correct_d3);
  else if (name == "vp_correct_later") value = double(s.correct_later);
  else if (name == "vp_store_races") value = double(s.store_races);
  else if (name == "vp_wrong_store_in_flight") value = double(s.wrong_store_in_flight);
  else if (name == "vp_used_faulted") value = double(s.used_faulted);
  else if (name == "vp_used_crossing") value = double(s.used_crossing);
  else if (name == "vp_used_written") value = double(s.used_written);
  else if (name == "vp_flush_splits") value = double(s.flush_splits);
  else if (name == "vp_mode_changes") value = double(s.mode_changes);
  else if (name == "vp_atomic_writes") value = double(s.atomic_writes);
  else if (name == "vp_max_in_flight") value = double(s.max_in_flight);
  else if (name == "vp_index_shared") value = double(s.index_shared);
  else if (name == "vp_sweep_confident") value = double(s.sweep_confident);
  else if (name == "vp_after_sweep") value = double(s.after_sweep);
  else return false;
  return true;
}

bool VpModel::range_coverage(uint64_t begin, uint64_t end, double &value) const {
  uint64_t loads = 0;
  uint64_t used = 0;
  for (auto it = committed_by_pc_.lower_bound(begin); it != committed_by_pc_.end() && it->first < end; ++it) {
    loads += it->second.first;
    used += it->second.second;
  }
  if (!loads) return false;
  value = 100.0 * double(used) / double(loads);
  return true;
}

std::string VpModel::figures() const {
  const VpStats &s = stats_;
  char text[200];
  std::string coverage = "n/a";
  std::string accuracy = "n/a";
  if (s.loads) {
    std::snprintf(text, sizeof text, "%.2f%%", 100.0 * double(s.used) / double(s.loads));
    coverage = text;
  }
  if (s.used) {
    std::snprintf(text, sizeof text, "%.3f%%", 100.0 * double(s.correct) / double(s.used));
    accuracy = text;
  }
  std::snprintf(text, sizeof text,
                " vp_loads=%" PRIu64 " vp_used=%" PRIu64 " vp_correct=%" PRIu64 " vp_correct_d3=%" PRIu64
                " vp_correct_later=%" PRIu64 " vp_coverage=%s vp_accuracy=%s",
                s.loads, s.used, s.correct, s.correct_d3, s.correct_later, coverage.c_str(), accuracy.c_str());
  return text;
}

std::string VpModel::summary() const {
  const VpStats &s = stats_;
  char text[1600];
  std::snprintf(text, sizeof text,
                "vp model: %" PRIu64 " lookups, %" PRIu64 " at model confidence 7 (%" PRIu64 " of them not predicted), %" PRIu64
                " predictions (%" PRIu64 " from an older table version, %" PRIu64 " unchecked for %u PCs that share a key, %" PRIu64
                " beside another key of the same index), largest in-flight count %u; confident lookups in the"
                " sweep after a mid-run reset %" PRIu64 ", predictions after a mid-run reset's sweep %" PRIu64 "; committed loads %" PRIu64
                " used %" PRIu64 " correct %" PRIu64 " (%" PRIu64 " of the wrong ones with an older store to the"
                " doubleword in flight at lookup); store races %" PRIu64 ", used and faulted %" PRIu64
                ", used and crossing %" PRIu64 ", flushes splitting a load's instances %" PRIu64
                ", satp or privilege changes %" PRIu64 ", atomic writes %" PRIu64 ", second-hart writes %" PRIu64
                ", used on a doubleword written in the %" PRIu64 " cycles before %" PRIu64
                "; update records the queue bound allows to be discarded %" PRIu64
                ", predictions matched only short of them %" PRIu64,
                s.lookups, s.confident_lookups, s.confident_unpredicted, s.predictions, s.older_version, s.aliased_skipped,
                s.aliased_pcs, s.index_shared, s.max_in_flight, s.sweep_confident, s.after_sweep,
                s.loads, s.used, s.correct, s.wrong_store_in_flight, s.store_races, s.used_faulted, s.used_crossing, s.flush_splits,
                s.mode_changes, s.atomic_writes, s.agent_writes, RECENT_CYCLES, s.used_written, s.possible_discards,
                s.short_after_discard);
  return text;
}

}  // namespace gl
