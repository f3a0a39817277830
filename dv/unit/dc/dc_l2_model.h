// L2 model for the cache-cluster bench: memory, L1 directory with colours, credits, snoops, errors
#ifndef DC_L2_MODEL_H
#define DC_L2_MODEL_H

#include <cstdint>
#include <deque>
#include <functional>
#include <map>
#include <random>
#include <set>
#include <string>
#include <vector>

#include "dc_mem.h"

namespace dcu {

enum ReqOp : uint8_t { REQ_RS = 0, REQ_RU = 1, REQ_UPG = 2, REQ_WB = 3, REQ_RNC = 4, REQ_WNC = 5, REQ_ACK = 6 };
enum RspOp : uint8_t { RSP_GRANT = 0, RSP_GRANT_DATA = 1, RSP_WB_ACK = 2 };
enum SnpOp : uint8_t { SNP_SHARED = 0, SNP_INVALID = 1 };
enum DatOp : uint8_t { DAT_WB = 0, DAT_SNP_ACK = 1, DAT_SNP_DATA = 2 };
enum State : uint8_t { ST_I = 0, ST_S = 1, ST_E = 2, ST_M = 3 };

constexpr unsigned MSHRS = 16;
constexpr unsigned WB_BASE = 16;
constexpr unsigned WB_ENTRIES = 8;
constexpr unsigned SNOOP_IDS = 16;
constexpr unsigned LSU_RSP_CREDITS = 4;
constexpr unsigned LSU_SNP_CREDITS = 2;

const char *req_name(unsigned op);

// LSU outputs of one cycle, transferred at the edge that ends it
struct L2In {
  bool req_valid = false;
  uint8_t req_op = 0, req_id = 0, req_colour = 0;
  uint64_t req_addr = 0;
  bool rsp_credit = false, snp_credit = false;
  bool dat_valid = false;
  uint8_t dat_op = 0, dat_id = 0, dat_state = 0;
  bool dat_beat = false;
  uint64_t dat_data[4] = {};
};

// L2 outputs held for one cycle
struct L2Out {
  bool req_credit = false;
  bool rsp_valid = false;
  uint8_t rsp_op = 0, rsp_id = 0, rsp_state = 0;
  bool rsp_error = false, rsp_beat = false;
  uint64_t rsp_data[4] = {};
  bool snp_valid = false;
  uint8_t snp_op = 0, snp_id = 0, snp_colour = 0;
  uint64_t snp_line = 0;
  bool dat_wb_credit = false, dat_snp_credit = false;
};

struct L2Config {
  unsigned latency = 30;        // request on the link to first response message
  unsigned req_credits = 4;     // request buffer slots
  unsigned wb_credits = 4;      // write-back data beats
  unsigned snp_data_credits = 4;
  unsigned rsp_use = LSU_RSP_CREDITS;  // response credits spent at most at a time
  unsigned snp_use = LSU_SNP_CREDITS;
  double delay_rate = 0.0;      // extra delay on a response, a credit return or a snoop
  unsigned delay_max = 6;
  bool beat_gap = false;        // other messages or idle cycles between GrantData beats
  double shared_rate = 0.0;     // ReadShared answered S
  double modified_rate = 0.0;   // ownership answered M
  double error_rate = 0.0;      // random GrantData/Grant errors on L1 reads
  unsigned wb_ack_latency = 8;
  // Second hart: takes lines, snooping the L1, and may write them
  double agent_rate = 0.0;      // chance per cycle to start an acquisition
  double agent_unique = 0.6;
  double agent_write = 0.5;
  double absent_probe = 0.1;    // snoop even when the directory says the L1 has nothing
  unsigned hold_min = 2, hold_max = 40;
  uint64_t seed = 1;
};

// Snoop answer as seen on the link
struct SnoopRecord {
  uint64_t line = 0;
  uint8_t op = 0;
  uint8_t state = 0;
  bool with_data = false;
  uint64_t sent = 0, answered = 0;
  bool done = false;
};

struct L2Stats {
  uint64_t requests[7] = {};
  uint64_t fill_bytes = 0;
  uint64_t first_fill = 0, last_fill = 0;
  uint64_t first_read = 0;
  uint64_t snoops = 0, snoop_data = 0, agent_writes = 0, dropped_wb = 0, errors = 0;
  uint64_t upgrade_data = 0, colour_snoops = 0;
};

class L2Model {
 public:
  using FailFn = std::function<void(const std::string &)>;
  L2Model(const L2Config &config, Memory &ref, FailFn fail);

  Memory &memory() { return mem_; }
  L2Config &config() { return cfg_; }
  const L2Out &out() const { return out_; }
  const L2Stats &stats() const { return stats_; }
  uint64_t cycle() const { return cycle_; }

  void set_reset(bool active);
  void clock(const L2In &in);

  // Requests seen per line and op, from the link
  unsigned count(uint64_t line, uint8_t op) const;
  // Directed controls
  void hold_line(uint64_t line, bool hold);           // requests to the line wait while held
  void hold_wb_ack(uint64_t line, bool hold);         // WriteBackAck for the line waits while held
  void hold_req_credits(bool hold) { req_credit_hold_ = hold; }   // request credits are kept while held
  void share_line(uint64_t line) { shared_lines_.insert(line); }
  void error_once(uint64_t line, int req_op);         // next grant for the line (and op, -1 any)
  // Protocol fault: the next Upgrade of the line gets a Grant without data, whatever the directory shows
  void bare_grant_once(uint64_t line) { bare_grant_once_.insert(line); }
  int force_snoop(uint64_t line, uint8_t op, int write_dw = -1, uint64_t value = 0);
  const SnoopRecord &snoop_record(int token) const { return snoop_log_[token]; }
  int snoop_tokens() const { return int(snoop_log_.size()); }
  bool wb_seen(uint64_t line) const { return wb_lines_seen_.count(line) != 0; }
  bool upgrade_waiting(uint64_t line) const;
  // Error responses sent to MSHR id since a cycle
  bool error_sent(unsigned id, uint64_t since) const;
  uint64_t last_invalidate(uint64_t line) const;
  // Last grant completed to an MSHR id: cycle of its last message and its error flag
  uint64_t last_grant_cycle(unsigned id) const { return last_grant_[id].first; }
  bool last_grant_error(unsigned id) const { return last_grant_[id].second; }
  bool snoop_active_on_set(unsigned set, uint64_t within) const;

  void stop_agent() { agent_stopped_ = true; }
  bool trace = false;
  void set_agent_lines(const std::vector<uint64_t> &lines) { agent_lines_ = lines; }
  bool idle() const;
  // Snoops out every line the directory gives to the L1; true once all are answered
  void start_final_flush();
  std::string describe() const;
  std::vector<uint64_t> touched_lines() const { return mem_.keys(); }

 private:
  enum class MshrState { FREE, QUEUED, SCHEDULED, WAIT_ACK };
  struct Mshr {
    MshrState state = MshrState::FREE;
    uint64_t line = 0;
    uint8_t op = 0, colour = 0;
    uint64_t arrival = 0;
  };
  struct Dir {
    uint8_t l1 = ST_I;     // I, S, or E for owned (E or M)
    uint8_t colour = 0;
    bool ack_pending = false;
    bool granting = false;   // grant scheduled, not yet fully sent
    bool snoop_busy = false;
    bool agent_held = false;
    bool held = false;       // test hold
    bool wb_ack_hold = false;
    unsigned wb_pending = 0;
    unsigned future_drop = 0;
    unsigned colour_drop[4] = {};   // WriteBacks still to come from entries that answered a snoop
  };
  enum class OpKind { L1_REQ, AGENT };
  struct LineOp {
    OpKind kind = OpKind::L1_REQ;
    unsigned mshr = 0;
    bool unique = false;
  };
  struct Snoop {
    bool busy = false;
    uint8_t op = 0, colour = 0;
    uint64_t line = 0;
    int token = -1;
    bool agent = false, colour_snoop = false;
    bool agent_unique = false;
    int write_dw = -1;
    uint64_t write_value = 0;
    bool sent = false;
    bool beat_seen[2] = {false, false};
    uint64_t data[8] = {};
  };
  struct Wb {
    bool busy = false;
    uint64_t line = 0;
    uint8_t colour = 0;
    bool req = false, popped = false;
    bool beat[2] = {false, false};
    uint64_t data[8] = {};
    bool drop = false;
    bool complete = false;
    bool ack_scheduled = false;
  };
  struct Msg {
    uint8_t op = 0, id = 0, state = 0;
    bool error = false, beat = false;
    uint64_t data[4] = {};
  };
  struct Job {
    uint64_t ready = 0, seq = 0;
    bool grant = false;       // L1 read: content decided at first send
    unsigned mshr = 0;
    int wb = -1;
    std::vector<Msg> msgs;
    size_t next = 0;
    uint64_t gap_until = 0;
    uint8_t grant_state = 0;
    bool error = false;
    bool data = false;
  };
  struct Forced {
    uint64_t line = 0;
    uint8_t op = 0;
    int token = -1;
    int write_dw = -1;
    uint64_t value = 0;
  };
  struct Pending {
    L2In msg;
    uint64_t ready = 0;
  };

  void fail(const std::string &m);
  bool roll(double p);
  unsigned delay();
  Dir &dir(uint64_t line) { return dir_[line]; }
  void take_request(const L2In &in);
  void pop_request();
  void take_data(const L2In &in);
  void finish_snoop(unsigned id);
  void try_complete_wb(unsigned idx);
  void advance_lines();
  bool start_op(uint64_t line, Dir &d, LineOp &op);
  void queue_snoop(uint64_t line, uint8_t op, uint8_t colour, Snoop proto);
  void build_grant(Job &job);
  void send_response();
  void send_snoop();
  void return_credits();
  void agent_step();
  void agent_granted(uint64_t line, bool unique, int write_dw, uint64_t value, bool hold);
  bool line_busy(const Dir &d) const;

  L2Config cfg_;
  Memory &ref_;
  Memory mem_;
  FailFn fail_fn_;
  std::mt19937_64 rng_;
  uint64_t cycle_ = 0;
  bool reset_ = false;
  L2Out out_;
  L2Stats stats_;

  int lsu_req_ = 0, lsu_wb_ = 0, lsu_snpdat_ = 0;  // credits the LSU holds on us
  unsigned rsp_got_ = 0, rsp_spent_ = 0, snp_got_ = 0, snp_spent_ = 0;
  std::deque<uint64_t> req_ret_, wb_ret_, snpdat_ret_;

  std::deque<Pending> req_buf_;
  Mshr mshr_[MSHRS];
  Wb wb_[WB_ENTRIES];
  std::map<uint64_t, Dir> dir_;
  std::map<uint64_t, std::deque<LineOp>> queues_;
  std::map<uint64_t, std::array<unsigned, 7>> counts_;
  std::set<uint64_t> shared_lines_;
  std::set<uint64_t> wb_lines_seen_;
  std::vector<std::pair<uint64_t, int>> error_once_;
  std::set<uint64_t> bare_grant_once_;
  std::vector<uint64_t> last_error_;  // by MSHR id
  std::pair<uint64_t, bool> last_grant_[MSHRS] = {};
  std::map<uint64_t, uint64_t> last_inv_;
  std::map<uint64_t, uint64_t> last_wb_ack_;
  Snoop snoops_[SNOOP_IDS];
  std::deque<Snoop> snoop_queue_;
  std::vector<SnoopRecord> snoop_log_;
  std::vector<Job> jobs_;
  uint64_t job_seq_ = 0;
  struct AgentHold {
    uint64_t line;
    uint64_t release;
  };
  std::vector<AgentHold> agent_holds_;
  unsigned agent_ops_ = 0;
  std::vector<uint64_t> agent_lines_;
  std::deque<Forced> forced_;
  std::map<unsigned, uint64_t> set_snoop_done_;
  uint64_t current_seq_ = 0;
  bool have_current_ = false;
  bool agent_stopped_ = false;
  bool req_credit_hold_ = false;
};

}  // namespace dcu

#endif
