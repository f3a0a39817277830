// L2 model for the cache-cluster bench
#include "dc_l2_model.h"

#include <algorithm>
#include <cstdio>
#include <sstream>

namespace dcu {

namespace {
constexpr uint64_t NEVER = ~uint64_t{0};

const char *state_name(unsigned s) {
  static const char *names[] = {"I", "S", "E", "M"};
  return s < 4 ? names[s] : "?";
}

std::string hex(uint64_t v) {
  char buf[32];
  snprintf(buf, sizeof buf, "0x%llx", (unsigned long long)v);
  return buf;
}
}  // namespace

const char *req_name(unsigned op) {
  static const char *names[] = {"ReadShared", "ReadUnique", "Upgrade", "WriteBack",
                                "ReadNC",     "WriteNC",    "GrantAck"};
  return op < 7 ? names[op] : "?";
}

L2Model::L2Model(const L2Config &config, Memory &ref, FailFn fail)
    : cfg_(config), ref_(ref), fail_fn_(std::move(fail)), rng_(config.seed),
      last_error_(MSHRS, NEVER) {
  mem_.copy_from(ref);
}

void L2Model::fail(const std::string &m) { fail_fn_("L2: " + m); }

bool L2Model::roll(double p) {
  if (p <= 0.0) return false;
  return std::uniform_real_distribution<double>(0.0, 1.0)(rng_) < p;
}

unsigned L2Model::delay() {
  if (!roll(cfg_.delay_rate)) return 0;
  return 1 + unsigned(rng_() % cfg_.delay_max);
}

unsigned L2Model::count(uint64_t line, uint8_t op) const {
  auto it = counts_.find(line);
  return it == counts_.end() ? 0 : it->second[op];
}

void L2Model::hold_line(uint64_t line, bool hold) { dir(line).held = hold; }
void L2Model::hold_wb_ack(uint64_t line, bool hold) { dir(line).wb_ack_hold = hold; }
void L2Model::error_once(uint64_t line, int req_op) { error_once_.push_back({line, req_op}); }

int L2Model::force_snoop(uint64_t line, uint8_t op, int write_dw, uint64_t value) {
  int token = int(snoop_log_.size());
  SnoopRecord rec;
  rec.line = line;
  rec.op = op;
  snoop_log_.push_back(rec);
  Forced f;
  f.line = line;
  f.op = op;
  f.token = token;
  f.write_dw = write_dw;
  f.value = value;
  forced_.push_back(f);
  return token;
}

bool L2Model::upgrade_waiting(uint64_t line) const {
  for (auto &m : mshr_)
    if (m.state != MshrState::FREE && m.op == REQ_UPG && m.line == line) return true;
  return false;
}

bool L2Model::error_sent(unsigned id, uint64_t since) const {
  return id < MSHRS && last_error_[id] != NEVER && last_error_[id] >= since;
}

uint64_t L2Model::last_invalidate(uint64_t line) const {
  auto it = last_inv_.find(line);
  return it == last_inv_.end() ? NEVER : it->second;
}

bool L2Model::snoop_active_on_set(unsigned set, uint64_t within) const {
  auto snooped_set = [](const Snoop &s) { return unsigned(s.colour & 3) << 6 | unsigned(s.line & 0x3f); };
  for (auto &s : snoops_)
    if (s.busy && snooped_set(s) == set) return true;
  for (auto &s : snoop_queue_)
    if (snooped_set(s) == set) return true;
  auto it = set_snoop_done_.find(set);
  return it != set_snoop_done_.end() && it->second + within >= cycle_;
}

bool L2Model::line_busy(const Dir &d) const {
  return d.ack_pending || d.granting || d.snoop_busy || d.agent_held || d.held ||
         d.wb_pending != 0;
}

void L2Model::set_reset(bool active) {
  if (active) {
    reset_ = true;
    lsu_req_ = lsu_wb_ = lsu_snpdat_ = 0;
    rsp_got_ = rsp_spent_ = snp_got_ = snp_spent_ = 0;
    req_ret_.clear();
    wb_ret_.clear();
    snpdat_ret_.clear();
    req_buf_.clear();
    for (auto &m : mshr_) m = Mshr{};
    for (auto &w : wb_) w = Wb{};
    dir_.clear();
    queues_.clear();
    for (auto &s : snoops_) s = Snoop{};
    snoop_queue_.clear();
    for (auto &f : forced_) snoop_log_[f.token].done = true;
    for (auto &g : last_grant_) g = {0, false};
    last_wb_ack_.clear();
    forced_.clear();
    jobs_.clear();
    have_current_ = false;
    agent_holds_.clear();
    agent_ops_ = 0;
    out_ = L2Out{};
    return;
  }
  if (!reset_) return;
  reset_ = false;
  for (unsigned i = 0; i < cfg_.req_credits; i++) req_ret_.push_back(cycle_);
  for (unsigned i = 0; i < cfg_.wb_credits; i++) wb_ret_.push_back(cycle_);
  for (unsigned i = 0; i < cfg_.snp_data_credits; i++) snpdat_ret_.push_back(cycle_);
}

void L2Model::clock(const L2In &in) {
  if (reset_) {
    cycle_++;
    out_ = L2Out{};
    return;
  }

  // Transfers at this edge
  if (in.rsp_credit) {
    rsp_got_++;
    if (rsp_got_ - rsp_spent_ > LSU_RSP_CREDITS) fail("response credit returned beyond the LSU's 4");
  }
  if (in.snp_credit) {
    snp_got_++;
    if (snp_got_ - snp_spent_ > LSU_SNP_CREDITS) fail("snoop credit returned beyond the LSU's 2");
  }
  if (in.req_valid) take_request(in);
  if (in.dat_valid) take_data(in);
  if (out_.req_credit) lsu_req_++;
  if (out_.dat_wb_credit) lsu_wb_++;
  if (out_.dat_snp_credit) lsu_snpdat_++;
  cycle_++;

  // Internal steps
  pop_request();
  for (unsigned i = 0; i < WB_ENTRIES; i++) {
    Wb &w = wb_[i];
    if (w.busy && w.complete && !w.ack_scheduled && !dir(w.line).wb_ack_hold) {
      Job j;
      j.ready = cycle_ + cfg_.wb_ack_latency + delay();
      j.seq = job_seq_++;
      j.wb = int(i);
      Msg m;
      m.op = RSP_WB_ACK;
      m.id = uint8_t(WB_BASE + i);
      j.msgs.push_back(m);
      jobs_.push_back(j);
      w.ack_scheduled = true;
    }
  }
  advance_lines();
  agent_step();

  // Outputs for the next cycle
  out_ = L2Out{};
  send_response();
  send_snoop();
  return_credits();
}

void L2Model::take_request(const L2In &in) {
  if (lsu_req_ <= 0)
    fail("request " + std::string(req_name(in.req_op)) + " sent without a credit");
  else
    lsu_req_--;
  if (in.req_op > REQ_ACK) {
    fail("unknown request op " + std::to_string(in.req_op));
    return;
  }
  uint64_t line = in.req_addr >> 6;
  if (in.req_op != REQ_ACK) {
    counts_[line][in.req_op]++;
    if ((in.req_op == REQ_RS || in.req_op == REQ_RU) && stats_.first_read == 0)
      stats_.first_read = cycle_;
  }
  stats_.requests[in.req_op]++;
  if (req_buf_.size() >= cfg_.req_credits) fail("request buffer overflow");
  // No read of a line may arrive between the line's WriteBack and its WriteBackAck. A read that
  // arrives before the WriteBack was sent before its line was evicted, which is a legal race.
  if (in.req_op == REQ_RS || in.req_op == REQ_RU || in.req_op == REQ_UPG)
    for (unsigned i = 0; i < WB_ENTRIES; i++)
      if (wb_[i].busy && wb_[i].line == line)
        fail(std::string(req_name(in.req_op)) + " for line " + hex(line) + " on MSHR " +
             std::to_string(in.req_id) + " while WriteBack " + std::to_string(WB_BASE + i) +
             " of the line waits for its WriteBackAck");
  req_buf_.push_back({in, cycle_ + 1 + delay()});
  if (in.req_op == REQ_WB) {
    if (in.req_id < WB_BASE || in.req_id >= WB_BASE + WB_ENTRIES) {
      fail("WriteBack with id " + std::to_string(in.req_id));
      return;
    }
    Wb &w = wb_[in.req_id - WB_BASE];
    if (w.busy) fail("WriteBack id " + std::to_string(in.req_id) + " reused before its ack");
    w = Wb{};
    w.busy = true;
    w.req = true;
    w.line = line;
    w.colour = in.req_colour;
    wb_lines_seen_.insert(line);
    if (in.req_addr & 0x3f) fail("WriteBack address not line aligned");
  }
}

void L2Model::pop_request() {
  if (req_buf_.empty() || req_buf_.front().ready > cycle_) return;
  L2In in = req_buf_.front().msg;
  uint64_t arrival = req_buf_.front().ready;
  req_buf_.pop_front();
  req_ret_.push_back(cycle_ + delay());
  uint64_t line = in.req_addr >> 6;

  switch (in.req_op) {
    case REQ_ACK: {
      if (in.req_id >= MSHRS || mshr_[in.req_id].state != MshrState::WAIT_ACK) {
        fail("GrantAck for id " + std::to_string(in.req_id) + " with no grant outstanding");
        return;
      }
      Mshr &m = mshr_[in.req_id];
      dir(m.line).ack_pending = false;
      m = Mshr{};
      return;
    }
    case REQ_RS:
    case REQ_RU:
    case REQ_UPG: {
      if (in.req_id >= MSHRS) {
        fail(std::string(req_name(in.req_op)) + " with id " + std::to_string(in.req_id));
        return;
      }
      if (in.req_addr & 0x3f) fail("read address not line aligned");
      if (mshr_[in.req_id].state != MshrState::FREE)
        fail("MSHR id " + std::to_string(in.req_id) + " reused before its GrantAck");
      for (unsigned i = 0; i < MSHRS; i++)
        if (i != in.req_id && mshr_[i].state != MshrState::FREE && mshr_[i].line == line)
          fail(std::string(req_name(in.req_op)) + " for line " + hex(line) + " on MSHR " +
               std::to_string(in.req_id) + " while MSHR " + std::to_string(i) + " has " +
               req_name(mshr_[i].op) + " for it");
      Mshr &m = mshr_[in.req_id];
      m.state = MshrState::QUEUED;
      m.line = line;
      m.op = in.req_op;
      m.colour = in.req_colour;
      m.arrival = arrival - 1;
      LineOp op;
      op.kind = OpKind::L1_REQ;
      op.mshr = in.req_id;
      queues_[line].push_back(op);
      return;
    }
    case REQ_WB: {
      Wb &w = wb_[in.req_id - WB_BASE];
      w.popped = true;
      Dir &d = dir(line);
      bool owner = d.l1 == ST_E && d.colour == w.colour;
      if (d.colour_drop[w.colour & 3]) {
        d.colour_drop[w.colour & 3]--;
        w.drop = true;
      } else if (d.future_drop) {
        d.future_drop--;
        w.drop = true;
      } else if (!w.drop && !owner) {
        // A snoop that met the eviction in the cache took the data, and the line has been granted
        // again under another colour since
        if (d.l1 == ST_I || d.colour == w.colour)
          fail("WriteBack of line " + hex(line) + " that the L1 does not own (directory " +
               state_name(d.l1) + ")");
        w.drop = true;
      }
      if (owner && !w.drop) d.l1 = ST_I;
      d.wb_pending++;
      try_complete_wb(in.req_id - WB_BASE);
      return;
    }
    default:
      fail("uncached request " + std::string(req_name(in.req_op)) + " in the cluster bench");
  }
}

void L2Model::take_data(const L2In &in) {
  if (in.dat_op == DAT_WB) {
    if (lsu_wb_ <= 0)
      fail("WriteBack data without a credit");
    else
      lsu_wb_--;
    wb_ret_.push_back(cycle_ + 1 + delay());
    if (in.dat_id < WB_BASE || in.dat_id >= WB_BASE + WB_ENTRIES) {
      fail("WriteBack data with id " + std::to_string(in.dat_id));
      return;
    }
    unsigned idx = in.dat_id - WB_BASE;
    Wb &w = wb_[idx];
    if (!w.busy || !w.req) {
      fail("WriteBack data for id " + std::to_string(in.dat_id) + " before its request");
      return;
    }
    unsigned b = in.dat_beat ? 1 : 0;
    if (w.beat[b]) fail("WriteBack beat repeated");
    if (b == 1 && !w.beat[0]) fail("WriteBack beat 1 before beat 0");
    w.beat[b] = true;
    for (unsigned i = 0; i < 4; i++) w.data[b * 4 + i] = in.dat_data[i];
    try_complete_wb(idx);
    return;
  }
  if (in.dat_op != DAT_SNP_ACK && in.dat_op != DAT_SNP_DATA) {
    fail("data message with op " + std::to_string(in.dat_op));
    return;
  }
  if (lsu_snpdat_ <= 0)
    fail("snoop response without a credit");
  else
    lsu_snpdat_--;
  snpdat_ret_.push_back(cycle_ + 1 + delay());
  if (in.dat_id >= SNOOP_IDS || !snoops_[in.dat_id].busy || !snoops_[in.dat_id].sent) {
    fail("snoop response for id " + std::to_string(in.dat_id) + " with no snoop outstanding");
    return;
  }
  Snoop &s = snoops_[in.dat_id];
  if (in.dat_op == DAT_SNP_ACK) {
    if (s.beat_seen[0]) fail("snoop ack after snoop data beat");
    s.beat_seen[0] = s.beat_seen[1] = true;
    snoop_log_[s.token].state = in.dat_state;
    snoop_log_[s.token].with_data = false;
    finish_snoop(in.dat_id);
    return;
  }
  unsigned b = in.dat_beat ? 1 : 0;
  if (s.beat_seen[b]) fail("snoop data beat repeated");
  if (b == 1 && !s.beat_seen[0]) fail("snoop data beat 1 before beat 0");
  if (b == 1 && snoop_log_[s.token].state != in.dat_state) fail("snoop data beats disagree on state");
  s.beat_seen[b] = true;
  snoop_log_[s.token].state = in.dat_state;
  snoop_log_[s.token].with_data = true;
  for (unsigned i = 0; i < 4; i++) s.data[b * 4 + i] = in.dat_data[i];
  if (b == 1) finish_snoop(in.dat_id);
}

void L2Model::try_complete_wb(unsigned idx) {
  Wb &w = wb_[idx];
  if (!w.busy || !w.popped || !w.beat[0] || !w.beat[1] || w.complete) return;
  w.complete = true;
  if (w.drop) {
    stats_.dropped_wb++;
    return;
  }
  Line &r = ref_.line(w.line);
  Line &m = mem_.line(w.line);
  for (unsigned dw = 0; dw < 8; dw++) {
    uint64_t want = 0;
    for (unsigned b = 0; b < 8; b++) want |= uint64_t(r[dw * 8 + b]) << (8 * b);
    if (want != w.data[dw]) {
      fail("WriteBack of line " + hex(w.line) + " doubleword " + std::to_string(dw) + " is " +
           hex(w.data[dw]) + ", reference " + hex(want));
      break;
    }
  }
  for (unsigned dw = 0; dw < 8; dw++)
    for (unsigned b = 0; b < 8; b++) m[dw * 8 + b] = uint8_t(w.data[dw] >> (8 * b));
}

void L2Model::finish_snoop(unsigned id) {
  Snoop &s = snoops_[id];
  SnoopRecord &rec = snoop_log_[s.token];
  Dir &d = dir(s.line);
  uint8_t st = rec.state;
  std::string what = std::string(s.op == SNP_INVALID ? "SnpInvalid" : "SnpShared") + " of line " +
                     hex(s.line);

  bool wb_inflight = false;
  for (auto &w : wb_)
    if (w.busy && w.line == s.line && !w.complete) wb_inflight = true;

  if (rec.with_data) {
    Line &r = ref_.line(s.line);
    for (unsigned dw = 0; dw < 8; dw++) {
      uint64_t want = 0;
      for (unsigned b = 0; b < 8; b++) want |= uint64_t(r[dw * 8 + b]) << (8 * b);
      if (want != s.data[dw]) {
        fail(what + ": snoop data doubleword " + std::to_string(dw) + " is " + hex(s.data[dw]) +
             ", reference " + hex(want));
        break;
      }
    }
    Line &m = mem_.line(s.line);
    for (unsigned dw = 0; dw < 8; dw++)
      for (unsigned b = 0; b < 8; b++) m[dw * 8 + b] = uint8_t(s.data[dw] >> (8 * b));
    stats_.snoop_data++;
    if (st == ST_I) {
      // While the directory shows the L1 as owner, the answer came from the entry of that grant's
      // copy, whose WriteBack has not been taken. Entries of the line under other colours are
      // older copies, already answered or filled over.
      bool owned = d.l1 == ST_E;
      bool found = false;
      for (auto &w : wb_)
        if (w.busy && w.line == s.line) {
          if (!owned || w.colour == d.colour) found = true;
          if (!w.complete) w.drop = true;
        }
      // The LSU keeps the entry until the WriteBackAck reaches it, so a snoop sent around the
      // ack can still be answered from it; only a WriteBack not yet seen needs dropping
      auto ack = last_wb_ack_.find(s.line);
      bool acked = ack != last_wb_ack_.end() && ack->second + 40 >= rec.sent;
      if (!found && owned)
        d.colour_drop[d.colour & 3]++;
      else if (!found && !acked)
        d.future_drop++;
    } else if (st != ST_M) {
      fail(what + ": data with state " + state_name(st));
    }
  } else {
    if (st == ST_M) fail(what + ": state M without data");
    // No dirty copy was found, so the L2 copy must be the latest
    if (!wb_inflight) {
      Line &r = ref_.line(s.line);
      Line &m = mem_.line(s.line);
      if (r != m) fail(what + ": answered " + state_name(st) + " without data but the L2 copy is stale (dirty data lost)");
    }
  }
  if (!(rec.with_data && st == ST_I)) {
    bool ok = (d.l1 == ST_I && st == ST_I) || (d.l1 == ST_S && (st == ST_I || st == ST_S)) ||
              (d.l1 == ST_E && st != ST_S);
    if (!ok) fail(what + ": found " + state_name(st) + " but the directory has " + state_name(d.l1));
  }

  if (s.op == SNP_INVALID)
    d.l1 = ST_I;
  else if (st == ST_I)
    d.l1 = ST_I;
  else if (d.l1 == ST_E)
    d.l1 = ST_S;
  d.snoop_busy = false;
  rec.done = true;
  rec.answered = cycle_;
  set_snoop_done_[unsigned(s.colour & 3) << 6 | unsigned(s.line & 0x3f)] = cycle_;

  if (s.agent) {
    agent_granted(s.line, s.agent_unique, -1, 0, true);
  } else if (s.token >= 0 && s.write_dw >= 0) {
    agent_granted(s.line, true, s.write_dw, s.write_value, false);
  }
  s = Snoop{};
}

void L2Model::agent_granted(uint64_t line, bool unique, int write_dw, uint64_t value, bool hold) {
  Dir &d = dir(line);
  if (unique && (write_dw >= 0 || (hold && roll(cfg_.agent_write)))) {
    if (write_dw < 0) {
      write_dw = int(rng_() % 8);
      value = rng_();
    }
    uint8_t mask = hold ? uint8_t(rng_() | 1) : 0xff;
    uint64_t pa = (line << 6) | (unsigned(write_dw) << 3);
    mem_.write_dw(pa, value, mask);
    ref_.write_dw(pa, value, mask);
    if (trace)
      printf("  [%llu] agent write %s mask %02x value %s\n", (unsigned long long)cycle_, hex(pa).c_str(), mask,
             hex(value).c_str());
    stats_.agent_writes++;
  }
  if (hold) {
    d.agent_held = true;
    unsigned span = cfg_.hold_max > cfg_.hold_min ? cfg_.hold_max - cfg_.hold_min : 1;
    agent_holds_.push_back({line, cycle_ + cfg_.hold_min + rng_() % span});
  }
}

void L2Model::agent_step() {
  for (size_t i = 0; i < agent_holds_.size();) {
    if (agent_holds_[i].release <= cycle_) {
      dir(agent_holds_[i].line).agent_held = false;
      agent_ops_--;
      agent_holds_.erase(agent_holds_.begin() + long(i));
    } else {
      i++;
    }
  }
  if (agent_stopped_ || agent_lines_.empty() || agent_ops_ >= 2 || !roll(cfg_.agent_rate)) return;
  uint64_t line = agent_lines_[rng_() % agent_lines_.size()];
  for (auto &op : queues_[line])
    if (op.kind == OpKind::AGENT) return;
  if (dir(line).agent_held) return;
  LineOp op;
  op.kind = OpKind::AGENT;
  op.unique = roll(cfg_.agent_unique);
  queues_[line].push_back(op);
  agent_ops_++;
}

void L2Model::queue_snoop(uint64_t line, uint8_t op, uint8_t colour, Snoop proto) {
  proto.line = line;
  proto.op = op;
  proto.colour = colour;
  if (proto.token < 0) {
    proto.token = int(snoop_log_.size());
    SnoopRecord rec;
    rec.line = line;
    rec.op = op;
    snoop_log_.push_back(rec);
  }
  snoop_queue_.push_back(proto);
}

bool L2Model::start_op(uint64_t line, Dir &d, LineOp &op) {
  if (op.kind == OpKind::L1_REQ) {
    Mshr &m = mshr_[op.mshr];
    if (d.l1 != ST_I && d.colour != m.colour) {
      Snoop s;
      s.colour_snoop = true;
      queue_snoop(line, SNP_INVALID, d.colour, s);
      d.snoop_busy = true;
      stats_.colour_snoops++;
      return false;
    }
    if (m.op == REQ_UPG && d.l1 == ST_E) fail("Upgrade for line " + hex(line) + " that the L1 owns");
    Job j;
    j.grant = true;
    j.mshr = op.mshr;
    j.seq = job_seq_++;
    j.ready = std::max(m.arrival + cfg_.latency, cycle_) + delay();
    jobs_.push_back(j);
    d.granting = true;
    m.state = MshrState::SCHEDULED;
    return true;
  }
  bool snoop = false;
  uint8_t sop = op.unique ? SNP_INVALID : SNP_SHARED;
  if (d.l1 == ST_I)
    snoop = roll(cfg_.absent_probe);
  else if (op.unique || d.l1 == ST_E)
    snoop = true;
  if (snoop) {
    Snoop s;
    s.agent = true;
    s.agent_unique = op.unique;
    queue_snoop(line, sop, d.l1 == ST_I ? uint8_t((line >> 6) & 3) : d.colour, s);
    d.snoop_busy = true;
  } else {
    agent_granted(line, op.unique, -1, 0, true);
  }
  return true;
}

void L2Model::advance_lines() {
  for (size_t i = 0; i < forced_.size();) {
    Forced &f = forced_[i];
    Dir &d = dir(f.line);
    if (d.ack_pending || d.granting || d.snoop_busy) {
      i++;
      continue;
    }
    Snoop s;
    s.token = f.token;
    s.write_dw = f.write_dw;
    s.write_value = f.value;
    queue_snoop(f.line, f.op, d.l1 == ST_I ? uint8_t((f.line >> 6) & 3) : d.colour, s);
    d.snoop_busy = true;
    forced_.erase(forced_.begin() + long(i));
  }
  for (auto it = queues_.begin(); it != queues_.end();) {
    Dir &d = dir(it->first);
    if (!it->second.empty() && !line_busy(d)) {
      if (start_op(it->first, d, it->second.front())) it->second.pop_front();
    }
    if (it->second.empty())
      it = queues_.erase(it);
    else
      ++it;
  }
}

void L2Model::build_grant(Job &job) {
  Mshr &m = mshr_[job.mshr];
  Dir &d = dir(m.line);
  bool error = false;
  for (size_t i = 0; i < error_once_.size(); i++)
    if (error_once_[i].first == m.line && (error_once_[i].second < 0 || error_once_[i].second == m.op)) {
      error = true;
      error_once_.erase(error_once_.begin() + long(i));
      break;
    }
  if (!error) error = roll(cfg_.error_rate);
  job.error = error;

  bool data = true;
  uint8_t state;
  bool bare = m.op == REQ_UPG && bare_grant_once_.erase(m.line) != 0;
  if (m.op == REQ_UPG && ((d.l1 == ST_S && d.colour == m.colour) || bare)) {
    data = false;
    state = roll(cfg_.modified_rate) ? ST_M : ST_E;
  } else if (m.op == REQ_UPG) {
    stats_.upgrade_data++;
    state = roll(cfg_.modified_rate) ? ST_M : ST_E;
  } else if (m.op == REQ_RS) {
    state = (shared_lines_.count(m.line) || roll(cfg_.shared_rate)) ? ST_S : ST_E;
  } else {
    state = roll(cfg_.modified_rate) ? ST_M : ST_E;
  }
  job.grant_state = state;
  job.data = data;
  Line &l = mem_.line(m.line);
  for (unsigned beat = 0; beat < (data ? 2u : 1u); beat++) {
    Msg msg;
    msg.op = data ? RSP_GRANT_DATA : RSP_GRANT;
    msg.id = uint8_t(job.mshr);
    msg.state = state;
    msg.error = error;
    msg.beat = beat != 0;
    if (data && !error)
      for (unsigned w = 0; w < 4; w++)
        for (unsigned b = 0; b < 8; b++) msg.data[w] |= uint64_t(l[beat * 32 + w * 8 + b]) << (8 * b);
    job.msgs.push_back(msg);
  }
}

void L2Model::send_response() {
  unsigned held = rsp_got_ - rsp_spent_;
  if (held + cfg_.rsp_use <= LSU_RSP_CREDITS) return;
  int pick = -1;
  if (have_current_ && !cfg_.beat_gap) {
    for (size_t i = 0; i < jobs_.size(); i++)
      if (jobs_[i].seq == current_seq_) pick = int(i);
  } else {
    for (size_t i = 0; i < jobs_.size(); i++) {
      Job &j = jobs_[i];
      if (j.ready > cycle_ || j.gap_until > cycle_) continue;
      if (pick < 0 || j.ready < jobs_[pick].ready ||
          (j.ready == jobs_[pick].ready && j.seq < jobs_[pick].seq))
        pick = int(i);
    }
  }
  if (pick < 0) return;
  if (cfg_.delay_rate > 0 && !have_current_ && roll(cfg_.delay_rate / 4)) return;
  Job &job = jobs_[pick];
  if (job.grant && job.next == 0) build_grant(job);
  Msg &msg = job.msgs[job.next++];
  out_.rsp_valid = true;
  out_.rsp_op = msg.op;
  out_.rsp_id = msg.id;
  out_.rsp_state = msg.state;
  out_.rsp_error = msg.error;
  out_.rsp_beat = msg.beat;
  for (unsigned w = 0; w < 4; w++) out_.rsp_data[w] = msg.data[w];
  rsp_spent_++;
  if (msg.op == RSP_GRANT_DATA && !msg.error) {
    stats_.fill_bytes += 32;
    if (stats_.first_fill == 0) stats_.first_fill = cycle_;
    stats_.last_fill = cycle_;
  }
  if (msg.error && job.grant) last_error_[job.mshr] = cycle_;

  if (job.next < job.msgs.size()) {
    have_current_ = true;
    current_seq_ = job.seq;
    if (cfg_.beat_gap && roll(0.5)) job.gap_until = cycle_ + 1 + rng_() % 4;
    return;
  }
  have_current_ = false;
  if (job.grant) {
    Mshr &m = mshr_[job.mshr];
    Dir &d = dir(m.line);
    d.granting = false;
    d.ack_pending = true;
    m.state = MshrState::WAIT_ACK;
    last_grant_[job.mshr] = {cycle_, job.error};
    if (job.error) {
      stats_.errors++;
    } else {
      d.l1 = job.grant_state == ST_S ? ST_S : ST_E;
      d.colour = m.colour;
    }
  } else if (job.wb >= 0) {
    Wb &w = wb_[job.wb];
    dir(w.line).wb_pending--;
    last_wb_ack_[w.line] = cycle_;
    w = Wb{};
  }
  jobs_.erase(jobs_.begin() + pick);
}

void L2Model::send_snoop() {
  if (snoop_queue_.empty()) return;
  unsigned held = snp_got_ - snp_spent_;
  if (held + cfg_.snp_use <= LSU_SNP_CREDITS) return;
  if (roll(cfg_.delay_rate)) return;
  int id = -1;
  for (unsigned i = 0; i < SNOOP_IDS; i++)
    if (!snoops_[i].busy) {
      id = int(i);
      break;
    }
  if (id < 0) return;
  Snoop s = snoop_queue_.front();
  snoop_queue_.pop_front();
  s.busy = true;
  s.sent = true;
  snoops_[id] = s;
  snp_spent_++;
  out_.snp_valid = true;
  out_.snp_op = s.op;
  out_.snp_id = uint8_t(id);
  out_.snp_line = s.line;
  out_.snp_colour = s.colour;
  snoop_log_[s.token].sent = cycle_;
  if (s.op == SNP_INVALID) last_inv_[s.line] = cycle_;
  stats_.snoops++;
}

void L2Model::return_credits() {
  if (!req_credit_hold_ && !req_ret_.empty() && req_ret_.front() <= cycle_) {
    req_ret_.pop_front();
    out_.req_credit = true;
  }
  if (!wb_ret_.empty() && wb_ret_.front() <= cycle_) {
    wb_ret_.pop_front();
    out_.dat_wb_credit = true;
  }
  if (!snpdat_ret_.empty() && snpdat_ret_.front() <= cycle_) {
    snpdat_ret_.pop_front();
    out_.dat_snp_credit = true;
  }
}

bool L2Model::idle() const {
  if (!req_buf_.empty() || !jobs_.empty() || !snoop_queue_.empty() || !forced_.empty()) return false;
  if (!agent_holds_.empty() || agent_ops_ != 0) return false;
  for (auto &m : mshr_)
    if (m.state != MshrState::FREE) return false;
  for (auto &w : wb_)
    if (w.busy) return false;
  for (auto &s : snoops_)
    if (s.busy) return false;
  for (auto &q : queues_)
    if (!q.second.empty()) return false;
  return true;
}

void L2Model::start_final_flush() {
  agent_stopped_ = true;
  for (auto &kv : dir_)
    if (kv.second.l1 != ST_I) force_snoop(kv.first, SNP_INVALID);
}

std::string L2Model::describe() const {
  std::ostringstream os;
  os << "L2 cycle " << cycle_ << ": buf " << req_buf_.size() << " jobs " << jobs_.size()
     << " snoopq " << snoop_queue_.size() << " forced " << forced_.size() << " rsp credits "
     << (rsp_got_ - rsp_spent_) << " snp credits " << (snp_got_ - snp_spent_) << " lsu credits req "
     << lsu_req_ << " wb " << lsu_wb_ << " snpdat " << lsu_snpdat_ << "\n";
  for (unsigned i = 0; i < MSHRS; i++)
    if (mshr_[i].state != MshrState::FREE)
      os << "  mshr " << i << " " << req_name(mshr_[i].op) << " line " << hex(mshr_[i].line)
         << " state " << int(mshr_[i].state) << "\n";
  for (unsigned i = 0; i < WB_ENTRIES; i++)
    if (wb_[i].busy)
      os << "  wb " << i << " line " << hex(wb_[i].line) << " popped " << wb_[i].popped << " beats "
         << wb_[i].beat[0] << wb_[i].beat[1] << " complete " << wb_[i].complete << "\n";
  for (unsigned i = 0; i < SNOOP_IDS; i++)
    if (snoops_[i].busy) os << "  snoop " << i << " line " << hex(snoops_[i].line) << "\n";
  for (auto &q : queues_)
    if (!q.second.empty()) os << "  queue line " << hex(q.first) << " ops " << q.second.size() << "\n";
  return os.str();
}

}  // namespace dcu
