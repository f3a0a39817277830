// Reference model of the load value predictor, kept from the core-side ports
#ifndef GL_VP_MODEL_H
#define GL_VP_MODEL_H

#include <cstdint>
#include <deque>
#include <functional>
#include <map>
#include <optional>
#include <set>
#include <string>
#include <unordered_map>
#include <vector>

#include "core_model.h"
#include "scoreboard.h"

namespace gl {

struct VpStats {
  // committed plain loads, and those that carried a used prediction
  uint64_t loads = 0;
  uint64_t used = 0;
  uint64_t correct = 0;
  // used and correct, by the cycle of dispatch: in D+3 with the value of its own cycle, or later
  uint64_t correct_d3 = 0;
  uint64_t correct_later = 0;

  uint64_t lookups = 0;
  uint64_t predictions = 0;
  uint64_t latency_sum = 0;
  uint64_t older_version = 0;
  uint64_t aliased_skipped = 0;
  unsigned aliased_pcs = 0;
  // checked predictions looked up while another PC of the same index and another key was in flight
  uint64_t index_shared = 0;
  uint64_t confident_lookups = 0;
  uint64_t confident_unpredicted = 0;
  unsigned max_in_flight = 0;

  // corner cases seen at the ports
  uint64_t store_races = 0;
  // used and wrong, with an older store or atomic to the predicted doubleword still in flight
  // when the load was looked up
  uint64_t wrong_store_in_flight = 0;
  uint64_t used_faulted = 0;
  uint64_t used_crossing = 0;
  // used on a doubleword that a store, an atomic or the second hart wrote shortly before the
  // load committed, so the value table must have taken the write or dropped the old value
  uint64_t used_written = 0;
  uint64_t flush_splits = 0;
  uint64_t mode_changes = 0;
  // address-table sweep after a mid-run reset: lookups made in it at model confidence 7, and
  // predictions whose lookup came after it
  uint64_t sweep_confident = 0;
  uint64_t after_sweep = 0;
  uint64_t atomic_writes = 0;
  uint64_t agent_writes = 0;
  // training records that a full update queue may have discarded, and predictions that matched only
  // an address short by such records
  uint64_t possible_discards = 0;
  uint64_t short_after_discard = 0;
};

class VpModel {
 public:
  explicit VpModel(FailureLog &failures) : failures_(failures) {}

  // Byte of memory at a virtual address that no hart wrote during the run: the L2 image through
  // the current translation. Empty when the address has no backing
  std::function<std::optional<uint8_t>(uint64_t va)> backing;
  // Current translation, and the L2 image by physical address
  std::function<std::optional<uint64_t>(uint64_t va)> translate;
  std::function<uint8_t(uint64_t pa)> physical;

  // A write by the second hart, before it reaches the L2 image
  void external_write(uint64_t pa, unsigned size, uint64_t value);

  // After the driver has sampled the outputs of the cycle
  void clock(uint64_t cycle, const LsuInputs &in, const LsuOutputs &out);
  // A reset of the LSU clears the tables and every instruction in flight
  void reset();
  // First cycle with i_rst_n high, which starts the address table's sweep
  void reset_end(uint64_t cycle);

  const VpStats &stats() const { return stats_; }
  // No load or store in flight between dispatch and commit
  bool quiet() const { return loads_.empty() && stores_.empty(); }
  uint64_t last_load_pc() const { return last_load_pc_; }
  // Figures by name, for --target; false when the name is not ours or nothing was measured
  bool figure(const std::string &name, double &value) const;
  // Share of committed loads with a PC in [begin, end) that carried a used prediction, in percent
  bool range_coverage(uint64_t begin, uint64_t end, double &value) const;
  std::string figures() const;
  std::string summary() const;

 private:
  static constexpr unsigned HISTORY = 64;
  static constexpr uint64_t RECENT_CYCLES = 256;
  static constexpr uint64_t VA_MASK = (uint64_t{1} << 48) - 1;
  static constexpr uint64_t SWEEP_CYCLES = 128;
  static constexpr unsigned UPDATE_QUEUE = 8;
  static constexpr unsigned UPDATE_DRAIN_FROM = 4;

  struct Version {
    uint64_t last = 0;
    int64_t stride = 0;
    unsigned confidence = 0;
  };

  struct PcEntry {
    uint64_t commits = 0;
    std::deque<Version> versions;  // after commits (commits - size + 1) to commits
    std::deque<uint64_t> discarded;  // commit numbers whose record may have been lost
  };

  struct Candidate {
    uint64_t addr;
    uint64_t version;
    unsigned short_by = 0;
  };

  struct Lookup {
    uint64_t cycle = 0;
    unsigned lane = 0;
    uint64_t pc = 0;
    unsigned size = 8;
    bool sign = false;
    uint64_t position = 0;
    uint64_t newest = 0;
    std::vector<Candidate> candidates;
    bool answered = false;
    uint64_t value = 0;
    bool store_in_flight = false;
    bool index_shared = false;
  };

  struct Load {
    uint8_t rob = 0;
    uint8_t ldq = 0;
    uint64_t pc = 0;
    unsigned size = 8;
    bool atomic = false;
    bool has_dest = false;
    bool pred_used = false;
    uint64_t pred_value = 0;
    uint64_t dispatch_delay = 0;
    int lookup = -1;  // decode tag, while its lookup record lasts
    std::vector<Candidate> candidates;
    bool issued = false;
    uint64_t va = 0;
    bool wb_seen = false;
    uint64_t wb_value = 0;
    bool store_in_flight = false;
  };

  struct Store {
    uint8_t rob = 0;
    uint8_t stq = 0;
    unsigned size = 8;
    uint8_t atomic = 0;
    uint8_t amo_op = 0;
    uint64_t dispatched = 0;
    bool addr_known = false;
    uint64_t va = 0;
    bool data_known = false;
    uint64_t data = 0;
  };

  struct Write {
    uint64_t cycle;
    uint64_t pa;
    unsigned size;
    uint64_t old_bytes;
  };

  // An AMO or SC writes the cache at the ROB head, before it commits
  struct HeadWrite {
    uint8_t rob;
    uint64_t va;
    unsigned size;
    uint64_t value;
  };

  void fail(const std::string &message);
  unsigned distance(uint8_t rob) const { return uint8_t(rob - head_); }

  void flush(uint8_t rob, bool inclusive);
  void commit(const LsuInputs &in);
  void train(const Load &load, bool maybe_discarded);
  void dispatch(const LsuInputs &in, const LsuOutputs &out);
  void lookup(const LsuInputs &in);
  void issue(const LsuInputs &in, const LsuOutputs &out);
  void results(const LsuOutputs &out);
  void check_predictions(const LsuOutputs &out);
  void watch_mode(const LsuInputs &in);
  void note_pc(uint64_t pc);
  void watch_head(const LsuOutputs &out);
  std::optional<uint64_t> amo_value(const Store &store) const;

  std::optional<uint8_t> byte_now(uint64_t va) const;
  bool written_recently(uint64_t va) const;
  std::optional<uint64_t> read_at(uint64_t va, unsigned size, uint64_t through_cycle) const;
  void write(uint64_t va, unsigned size, uint64_t value);
  void write_physical(uint64_t pa, unsigned size, uint64_t value);

  FailureLog &failures_;
  uint64_t cycle_ = 0;
  uint64_t last_load_pc_ = 0;
  uint8_t head_ = 0;
  bool mode_known_ = false;
  uint64_t sweep_end_ = 0;
  unsigned queue_bound_ = 0;  // most records the AT update queue can hold
  bool mid_run_reset_ = false;
  uint64_t satp_ = 0;
  uint8_t priv_ = 0;

  std::unordered_map<uint64_t, PcEntry> table_;
  std::map<uint64_t, std::pair<uint64_t, uint64_t>> committed_by_pc_;  // loads, used
  std::set<uint64_t> pcs_;
  std::set<uint64_t> aliased_;
  std::map<uint8_t, Lookup> lookups_;  // by decode tag
  std::deque<std::pair<uint8_t, uint64_t>> window_;  // decode tag and PC, looked up, not dispatched
  std::deque<Load> loads_;
  std::deque<Store> stores_;

  std::unordered_map<uint64_t, uint8_t> written_;  // by physical address
  std::unordered_map<uint64_t, uint64_t> last_write_;  // cycle, by physical doubleword
  std::deque<Write> recent_;
  std::optional<HeadWrite> head_write_;
  VpStats stats_;
};

}  // namespace gl

#endif
