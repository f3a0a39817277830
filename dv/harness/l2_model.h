// Private L2 model: backing memory, L1 directory, link protocol checks, I/O device, second-hart slot
#ifndef GL_L2_MODEL_H
#define GL_L2_MODEL_H

#include <array>
#include <cstdint>
#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <random>
#include <set>
#include <string>
#include <unordered_map>
#include <vector>

#include "scoreboard.h"

namespace gl {

constexpr unsigned LINE_BYTES = 64;
constexpr unsigned BEAT_BYTES = 32;
constexpr unsigned LINE_SHIFT = 6;
constexpr unsigned MSHR_COUNT = 16;
constexpr unsigned WB_ID_BASE = 16;
constexpr unsigned WB_ENTRIES = 8;
constexpr unsigned NC_ID = 24;
constexpr unsigned SNOOP_IDS = 16;
constexpr unsigned LSU_RSP_CREDITS = 4;
constexpr unsigned LSU_SNP_CREDITS = 2;
constexpr unsigned L1_SETS = 256;
constexpr unsigned L1_WAYS = 4;
constexpr uint64_t PA_MASK = (uint64_t{1} << 56) - 1;

inline uint64_t line_of(uint64_t pa) { return pa >> LINE_SHIFT; }

// Physical memory attributes, as the gl_lsu parameters give them
struct Pma {
  uint64_t mem_base = 0x0;
  uint64_t mem_mask = 0x3f'ffff'ffffull;
  uint64_t io_base = 0x40'0000'0000ull;
  uint64_t io_mask = 0x00'3fff'ffffull;

  enum class Kind { none, memory, io };
  Kind kind(uint64_t pa) const {
    if ((pa & ~mem_mask & PA_MASK) == mem_base && pa <= PA_MASK) return Kind::memory;
    if ((pa & ~io_mask & PA_MASK) == io_base && pa <= PA_MASK) return Kind::io;
    return Kind::none;
  }
};

// Sparse byte memory by physical line; lines never written read as zero
class PhysMemory {
 public:
  using Line = std::array<uint8_t, LINE_BYTES>;

  Line line(uint64_t line_addr) const;
  void write_line(uint64_t line_addr, const Line &data);
  uint8_t byte(uint64_t pa) const;
  void set_byte(uint64_t pa, uint8_t value);
  uint64_t read(uint64_t pa, unsigned size) const;
  void write(uint64_t pa, unsigned size, uint64_t value);
  void write_masked(uint64_t dw_pa, uint64_t data, uint8_t mask);
  std::vector<uint64_t> lines() const;
  bool has_line(uint64_t line_addr) const { return lines_.count(line_addr) != 0; }
  void clear() { lines_.clear(); }

 private:
  std::unordered_map<uint64_t, Line> lines_;
};

enum class LineState : uint8_t { I = 0, S = 1, E = 2, M = 3 };
const char *state_name(LineState state);

enum ReqOp : uint8_t {
  REQ_READ_SHARED = 0,
  REQ_READ_UNIQUE = 1,
  REQ_UPGRADE = 2,
  REQ_WRITEBACK = 3,
  REQ_READ_NC = 4,
  REQ_WRITE_NC = 5,
  REQ_GRANT_ACK = 6
};
enum RspOp : uint8_t { RSP_GRANT = 0, RSP_GRANT_DATA = 1, RSP_WB_ACK = 2, RSP_NC_DATA = 3, RSP_NC_ACK = 4 };
enum SnpOp : uint8_t { SNP_SHARED = 0, SNP_INVALID = 1 };
enum DatOp : uint8_t { DAT_WB = 0, DAT_SNP_ACK = 1, DAT_SNP_DATA = 2 };
constexpr unsigned RSP_OPS = 5;
const char *req_name(unsigned op);
const char *rsp_name(unsigned op);

using Beat = std::array<uint64_t, 4>;

// LSU outputs sampled in a cycle; they transfer at the rising edge that ends it
struct LsuToL2 {
  bool req_valid = false;
  uint8_t req_op = 0;
  uint8_t req_id = 0;
  uint64_t req_addr = 0;
  uint8_t req_colour = 0;
  uint8_t req_size = 0;
  uint64_t req_wdata = 0;
  uint8_t req_wmask = 0;
  bool rsp_credit = false;
  bool snp_credit = false;
  bool dat_valid = false;
  uint8_t dat_op = 0;
  uint8_t dat_id = 0;
  uint8_t dat_state = 0;
  bool dat_beat = false;
  Beat dat_data{};
};

// L2 outputs held for a whole cycle
struct L2ToLsu {
  bool req_credit = false;
  bool rsp_valid = false;
  uint8_t rsp_op = 0;
  uint8_t rsp_id = 0;
  uint8_t rsp_state = 0;
  bool rsp_error = false;
  bool rsp_beat = false;
  Beat rsp_data{};
  bool snp_valid = false;
  uint8_t snp_op = 0;
  uint8_t snp_id = 0;
  uint64_t snp_line = 0;
  uint8_t snp_colour = 0;
  bool dat_wb_credit = false;
  bool dat_snp_credit = false;
};

// An error to put on one response: the nth response of that op (counted from 0 over the run), or
// every response for one line
struct DirectedError {
  uint8_t op = RSP_GRANT_DATA;
  int64_t nth = -1;
  int64_t line = -1;
  // Only responses to this request op (-1: any); tells a load's ReadShared from an ownership request
  int req_op = -1;
};

struct L2Config {
  unsigned latency = 30;      // request arrival to first response message
  unsigned io_latency = 12;   // ReadNC / WriteNC
  unsigned req_credits = 4;   // request buffer slots the LSU may fill
  unsigned wb_credits = 4;    // WriteBack data beats
  unsigned snp_data_credits = 4;
  unsigned rsp_credit_use = LSU_RSP_CREDITS;  // response credits the L2 spends at most (1..4)
  unsigned snp_credit_use = LSU_SNP_CREDITS;  // snoop credits the L2 spends at most (1..2)
  double delay_rate = 0.0;    // chance of an extra delay on a response, a credit return or a snoop
  unsigned delay_max = 8;
  bool beat_gap = false;      // allow gaps and other responses between the two GrantData beats
  double grant_exclusive = 1.0;  // chance that a ReadShared nobody else holds gets E (else S)
  double grant_modified = 0.0;   // chance that an ownership grant is M (else E)
  std::array<double, RSP_OPS> error_rate{};  // per response op
  int error_req_op = -1;                     // random errors only on responses to this request op
  std::vector<DirectedError> directed_errors;
  // Ownership grants (Grant or GrantData for a ReadUnique or Upgrade) that carry the error flag,
  // counted from 0 over the run
  std::vector<uint64_t> ownership_errors;
  // Lines whose first ownership grant carries the error flag
  std::vector<uint64_t> ownership_error_lines;
  // WriteBackAcks wait behind the next ownership grant with an error, for up to 100 cycles, and go
  // right after its last message with an error of their own
  bool wback_error_behind_own = false;
  // From this cycle on, one NcAck is sent while no uncached access is outstanding, a message that no
  // state of the LSU expects
  uint64_t protocol_error_at = UINT64_MAX;
  uint64_t seed = 1;

  // Slow write-back acknowledgement and one held request credit
  unsigned wback_ack_delay = 0;          // cycles added to every WriteBackAck
  int64_t credit_hold_line = -1;         // the first request for this line
  unsigned credit_hold_cycles = 0;       // returns its request credit this late
};

// One response the L2 sent with its error flag set
struct ErrorEvent {
  uint64_t cycle = 0;
  uint8_t rsp_op = 0;
  uint8_t req_op = 0;
  uint8_t id = 0;
  uint64_t line = 0;  // line address, or NC byte address >> 6
  uint64_t addr = 0;  // line base address, or the NC byte address
};

// One uncached access as the device saw it
struct NcAccess {
  uint64_t cycle = 0;
  bool write = false;
  uint64_t addr = 0;
  unsigned size = 0;
  uint64_t data = 0;  // read: doubleword returned; write: wdata
  uint8_t mask = 0;
  bool error = false;
};

// A snoop answered, or a WriteBack taken, for one line
struct LineEvent {
  uint64_t line = 0;
  uint64_t sent = 0;
  uint64_t answered = 0;
  bool writeback = false;
  uint8_t found = 0;       // snoop: the state the L1 reported
  bool with_data = false;  // snoop: answered with the line's data
  bool dropped = false;    // WriteBack: a snoop took its data from the write-back buffer first
};

class IoDevice;

struct L2Stats {
  uint64_t cycles = 0;
  uint64_t fill_bytes = 0;
  uint64_t miss_busy_cycles = 0;  // cycles with a ReadShared or ReadUnique not yet fully answered
  uint64_t fills_in_flight = 0;   // sum over those cycles of the requests outstanding
  unsigned max_fills_in_flight = 0;
  unsigned max_writebacks = 0;    // WriteBack requests taken and not yet acknowledged
  uint64_t requests[7] = {};
  uint64_t responses[RSP_OPS] = {};
  uint64_t snoops = 0;
  uint64_t snoops_with_data = 0;
  uint64_t colour_snoops = 0;
  uint64_t agent_snoops = 0;
  uint64_t absent_snoops = 0;
  uint64_t flush_snoops = 0;
  uint64_t flush_lines_skipped = 0;
  uint64_t flush_lines_listed = 0;
  uint64_t flush_rounds = 0;
  uint64_t dropped_writebacks = 0;
  uint64_t overlapping_writebacks = 0;  // taken while another WriteBack of the line was not acknowledged
  uint64_t upgrade_data = 0;
  uint64_t errors_injected = 0;
  double fill_bandwidth() const {
    return miss_busy_cycles ? double(fill_bytes) / double(miss_busy_cycles) : 0.0;
  }
};

class L2Model;

// A second hart on the L2: it runs once a cycle and uses the agent calls of L2Model
class L2Agent {
 public:
  virtual ~L2Agent() = default;
  virtual void clock(L2Model &l2) = 0;
  virtual void reset() {}
  virtual std::string summary() const { return {}; }
};

// Default agent: now and then it takes a line from its list (the harness prefers lines the program
// never writes), holds it for a while and gives it back unchanged, so the L1 is snooped out while
// load values stay those of the trace
struct SnoopAgentConfig {
  unsigned period = 200;        // mean cycles between acquisitions
  unsigned hold_min = 4;
  unsigned hold_max = 60;
  double shared_rate = 0.3;     // take the line shared (SnpShared) instead of unique
  double absent_rate = 0.1;     // snoop a line the L1 does not hold
  uint64_t seed = 7;
};

class SnoopAgent : public L2Agent {
 public:
  SnoopAgent(const SnoopAgentConfig &config, std::vector<uint64_t> lines);
  void clock(L2Model &l2) override;
  void reset() override;
  std::string summary() const override;

 private:
  SnoopAgentConfig config_;
  std::vector<uint64_t> lines_;
  std::mt19937_64 rng_;
  uint64_t next_ = 0;
  bool waiting_ = false;
  bool holding_ = false;
  uint64_t line_ = 0;
  uint64_t release_at_ = 0;
  uint64_t acquisitions_ = 0;
  uint64_t absent_probes_ = 0;
};

class L2Model {
 public:
  L2Model(const L2Config &config, const Pma &pma, FailureLog &failures);

  PhysMemory &memory() { return memory_; }
  const PhysMemory &memory() const { return memory_; }
  const L2Config &config() const { return config_; }
  void add_ownership_error_line(uint64_t line_addr) { config_.ownership_error_lines.push_back(line_addr); }
  void hold_request_credit(uint64_t line_addr, unsigned cycles) {
    config_.credit_hold_line = int64_t(line_addr);
    config_.credit_hold_cycles = cycles;
  }
  bool request_credit_held() const { return credit_held_; }
  void set_agent(std::unique_ptr<L2Agent> agent) { agent_ = std::move(agent); }
  L2Agent *agent() { return agent_.get(); }

  // Reset follows the LSU's: every transaction and credit is dropped and the directory is emptied
  // (the L1 loses its lines); credits go back out one a cycle once reset ends
  void set_reset(bool in_reset);

  // Outputs for the current cycle, then the transfer at the rising edge
  const L2ToLsu &outputs() const { return out_; }
  void clock(const LsuToL2 &in);

  uint64_t cycle() const { return cycle_; }
  const L2Stats &stats() const { return stats_; }
  const std::vector<ErrorEvent> &errors() const { return error_log_; }
  const std::vector<NcAccess> &nc_log() const { return nc_log_; }
  const std::vector<LineEvent> &line_events() const { return line_events_; }
  // Cycle of the unexpected NcAck of protocol_error_at, UINT64_MAX until it is sent
  uint64_t protocol_error_sent() const { return protocol_error_sent_; }
  void set_device(IoDevice *device) { device_ = device; }

  // True when nothing is in flight on the link, credit returns included
  bool idle() const;
  // The agent stops taking lines and gives back the ones it holds, so the link can go idle
  void stop_agent();
  // Snoops out every line the directory lists for the L1, newest grant first in each L1 set, and
  // stops in a set once four lines there were found present. Lines granted later are listed again
  // in rounds; flush_done() once all are answered and the directory lists none
  void start_final_flush();
  bool flush_done() const;
  LineState l1_state(uint64_t line_addr) const;
  size_t l1_lines() const;
  unsigned fills_outstanding() const { return fills_outstanding_; }
  // Cycle of the grant under which the L1 holds a line, 0 when it does not
  uint64_t l1_grant_cycle(uint64_t line_addr) const;

  // Fill error on line_addr sent to the LSU in [from, to]
  bool fill_error_between(uint64_t line_addr, uint64_t from, uint64_t to) const;

  // Agent calls. acquire queues behind L1 requests to the line, snoops the L1 as needed and calls
  // granted once the agent holds it; the L1's requests to the line wait until release
  void agent_acquire(uint64_t line_addr, bool unique, std::function<void()> granted);
  void agent_release(uint64_t line_addr);
  // Only while held unique; changes memory under the program, so the caller owns the consequences
  void agent_write(uint64_t pa, unsigned size, uint64_t value);
  // Told of every agent write before it changes memory
  std::function<void(uint64_t pa, unsigned size, uint64_t value)> on_agent_write;
  // Sends a snoop for a line the directory says the L1 does not hold; false if it does or is busy
  bool agent_probe_absent(uint64_t line_addr, uint8_t colour, bool invalidate);
  std::mt19937_64 &rng() { return rng_; }

  std::string summary() const;

 private:
  struct BufferAnswer {
    uint8_t colour = 0;
    PhysMemory::Line data{};
  };

  struct DirEntry {
    LineState state = LineState::I;
    uint8_t colour = 0;
    bool ack_pending = false;
    uint8_t ack_id = 0;
    bool busy = false;            // a request, snoop or agent hold owns the line
    bool agent_held = false;
    // Snoops answered from the write-back buffer whose WriteBack has not finished yet. Each keeps the
    // data it returned, which the agent may since have overwritten
    std::vector<BufferAnswer> buffer_answers;
    std::vector<uint8_t> wb_ids;  // WriteBacks taken and not yet acknowledged
    uint64_t wb_ack_cycle = UINT64_MAX;  // cycle whose response was the line's last WriteBackAck
    uint64_t grant_cycle = 0;
  };

  enum class Origin { request, agent, absent_probe, final_flush };

  struct Pending {
    bool agent = false;
    bool unique = false;
    std::function<void()> granted;
    uint8_t op = 0;
    uint8_t id = 0;
    uint8_t colour = 0;
    uint64_t arrival = 0;
  };

  struct Snoop {
    uint8_t op = 0;
    uint64_t line = 0;
    uint8_t colour = 0;
    Origin origin = Origin::request;
    bool sent = false;
    uint64_t ready = 0;
    uint64_t sent_cycle = 0;
    bool beat_seen[2] = {false, false};
    uint8_t state = 0;
    bool with_data = false;
    bool wb_during = false;
    PhysMemory::Line data{};
  };

  struct RspMessage {
    uint8_t op = 0;
    uint8_t id = 0;
    uint8_t state = 0;
    bool error = false;
    bool beat = false;
    Beat data{};
  };

  struct RspJob {
    uint64_t ready = 0;
    uint64_t seq = 0;
    std::vector<RspMessage> messages;
    size_t next = 0;
    uint8_t req_op = 0;
    uint64_t line = 0;
    bool grant = false;        // ends a Grant or GrantData: directory update and GrantAck wait
    LineState grant_state = LineState::I;
    uint8_t colour = 0;
    bool counts_fill = false;  // ReadShared or ReadUnique
    int wb_id = -1;            // WriteBackAck frees this entry
    bool nc = false;
    uint64_t addr = 0;         // NC byte address
    uint64_t held_until = 0;   // a WriteBackAck waiting behind an ownership error
  };

  struct WriteBack {
    uint64_t line = 0;
    bool request_taken = false;
    uint8_t colour = 0;
    bool beat_seen[2] = {false, false};
    PhysMemory::Line data{};
    bool done = false;
  };

  struct Credit {
    unsigned pending = 0;  // returns owed to the LSU
    std::deque<uint64_t> at;  // cycles at which a return becomes due
  };

  void fail(const std::string &message);
  bool roll(double rate);
  unsigned extra_delay();
  DirEntry &dir(uint64_t line_addr);
  const DirEntry *find_dir(uint64_t line_addr) const;
  bool pick_error(uint8_t rsp_op, uint8_t req_op, uint64_t line_addr);

  void take_request(const LsuToL2 &in);
  void process_request(const Pending &request, uint64_t addr, uint64_t wdata, uint8_t wmask,
                       uint8_t size);
  void take_data(const LsuToL2 &in);
  void finish_writeback(uint8_t id);
  void finish_snoop(uint8_t id);
  void advance_lines();
  bool start_pending(uint64_t line_addr, DirEntry &entry, Pending &head);
  void queue_snoop(uint8_t op, uint64_t line_addr, uint8_t colour, Origin origin);
  void list_flush_lines();
  void next_flush_snoop(unsigned set);
  void schedule(RspJob job, unsigned latency);
  void send_response();
  void send_snoop();
  void return_credits();
  void owe_credit(Credit &credit, unsigned count = 1);

  L2Config config_;
  Pma pma_;
  FailureLog &failures_;
  PhysMemory memory_;
  std::mt19937_64 rng_;
  std::unique_ptr<L2Agent> agent_;
  uint64_t cycle_ = 0;
  bool in_reset_ = false;
  bool reset_started_ = false;
  L2ToLsu out_;
  L2Stats stats_;

  // Credits: what the LSU may spend on us, and what we may spend on it
  int lsu_req_credits_ = 0;
  int lsu_wb_credits_ = 0;
  int lsu_snp_data_credits_ = 0;
  int rsp_credits_ = 0;
  int snp_credits_ = 0;
  int rsp_credits_seen_ = 0;
  int snp_credits_seen_ = 0;
  Credit req_return_, wb_return_, snp_data_return_;

  // Request buffer, popped one a cycle
  struct Buffered {
    LsuToL2 msg;
    uint64_t ready = 0;
  };
  std::deque<Buffered> req_buffer_;

  std::unordered_map<uint64_t, DirEntry> dir_;
  std::map<uint64_t, std::deque<Pending>> waiting_;  // by line
  std::array<int64_t, MSHR_COUNT> mshr_line_;        // -1 free, else line until GrantAck
  std::array<bool, MSHR_COUNT> mshr_granted_{};
  std::map<uint8_t, WriteBack> writebacks_;          // by request id
  std::set<uint8_t> wb_arrived_;
  unsigned buffer_answers_ = 0;  // over all lines
  bool nc_busy_ = false;
  std::map<uint8_t, Snoop> snoops_;                  // sent, by snoop id
  std::deque<Snoop> snoop_queue_;                    // not yet sent
  std::vector<RspJob> jobs_;
  uint64_t job_seq_ = 0;
  int current_job_ = -1;
  unsigned fills_outstanding_ = 0;
  std::array<uint64_t, RSP_OPS> rsp_count_{};
  uint64_t ownership_count_ = 0;
  std::vector<ErrorEvent> error_log_;
  std::set<uint64_t> ownership_error_lines_done_;
  uint64_t protocol_error_sent_ = UINT64_MAX;
  std::vector<NcAccess> nc_log_;
  std::vector<LineEvent> line_events_;
  IoDevice *device_ = nullptr;
  bool final_flush_ = false;
  std::array<std::deque<uint64_t>, L1_SETS> flush_queue_;  // lines still to snoop, by L1 set
  std::array<unsigned, L1_SETS> flush_present_{};
  bool agent_stopped_ = false;
  bool credit_held_ = false;
};

}  // namespace gl

#endif
