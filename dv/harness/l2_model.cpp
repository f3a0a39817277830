// Private L2 model
#include "l2_model.h"

#include <algorithm>
#include <cinttypes>
#include <cstdio>
#include <sstream>

#include "io_device.h"

namespace gl {

namespace {

std::string hex(uint64_t value) {
  char text[24];
  std::snprintf(text, sizeof text, "0x%" PRIx64, value);
  return text;
}

std::string line_text(uint64_t line_addr) { return "line " + hex(line_addr << LINE_SHIFT); }

// L1 set of a line held under a colour: VA[13:12] above PA[11:6]
unsigned l1_set(uint64_t line_addr, uint8_t colour) { return (unsigned(colour & 3) << 6) | unsigned(line_addr & 0x3f); }

uint8_t size_mask(unsigned size, unsigned offset) {
  return uint8_t(((1u << (1u << size)) - 1u) << offset);
}

}  // namespace

const char *state_name(LineState state) {
  static const char *names[] = {"I", "S", "E", "M"};
  return names[unsigned(state) & 3];
}

const char *req_name(unsigned op) {
  static const char *names[] = {"ReadShared", "ReadUnique", "Upgrade", "WriteBack",
                                "ReadNC",     "WriteNC",    "GrantAck", "req7"};
  return names[op & 7];
}

const char *rsp_name(unsigned op) {
  static const char *names[] = {"Grant", "GrantData", "WriteBackAck", "NcData", "NcAck", "rsp5", "rsp6", "rsp7"};
  return names[op & 7];
}

// Physical memory

PhysMemory::Line PhysMemory::line(uint64_t line_addr) const {
  auto found = lines_.find(line_addr);
  if (found == lines_.end()) return Line{};
  return found->second;
}

void PhysMemory::write_line(uint64_t line_addr, const Line &data) { lines_[line_addr] = data; }

uint8_t PhysMemory::byte(uint64_t pa) const {
  auto found = lines_.find(line_of(pa));
  return found == lines_.end() ? 0 : found->second[pa % LINE_BYTES];
}

void PhysMemory::set_byte(uint64_t pa, uint8_t value) {
  auto found = lines_.find(line_of(pa));
  if (found == lines_.end()) found = lines_.emplace(line_of(pa), Line{}).first;
  found->second[pa % LINE_BYTES] = value;
}

uint64_t PhysMemory::read(uint64_t pa, unsigned size) const {
  uint64_t value = 0;
  for (unsigned i = 0; i < size; i++) value |= uint64_t{byte(pa + i)} << (8 * i);
  return value;
}

void PhysMemory::write(uint64_t pa, unsigned size, uint64_t value) {
  for (unsigned i = 0; i < size; i++) set_byte(pa + i, uint8_t(value >> (8 * i)));
}

void PhysMemory::write_masked(uint64_t dw_pa, uint64_t data, uint8_t mask) {
  for (unsigned i = 0; i < 8; i++)
    if (mask & (1u << i)) set_byte(dw_pa + i, uint8_t(data >> (8 * i)));
}

std::vector<uint64_t> PhysMemory::lines() const {
  std::vector<uint64_t> result;
  result.reserve(lines_.size());
  for (const auto &entry : lines_) result.push_back(entry.first);
  std::sort(result.begin(), result.end());
  return result;
}

// Snoop agent

SnoopAgent::SnoopAgent(const SnoopAgentConfig &config, std::vector<uint64_t> lines)
    : config_(config), lines_(std::move(lines)), rng_(config.seed) {
  reset();
}

void SnoopAgent::reset() {
  waiting_ = false;
  holding_ = false;
  next_ = config_.period;
}

void SnoopAgent::clock(L2Model &l2) {
  uint64_t now = l2.cycle();
  if (holding_ && now >= release_at_) {
    l2.agent_release(line_);
    holding_ = false;
  }
  if (waiting_ || holding_ || now < next_ || lines_.empty()) return;

  uint64_t period = config_.period ? config_.period : 1;
  next_ = now + period / 2 + rng_() % (period + 1);
  uint64_t line_addr = lines_[rng_() % lines_.size()];
  if (std::uniform_real_distribution<double>(0, 1)(rng_) < config_.absent_rate) {
    if (l2.agent_probe_absent(line_addr, uint8_t(rng_() % 4), rng_() % 2)) absent_probes_++;
    return;
  }

  bool unique = std::uniform_real_distribution<double>(0, 1)(rng_) >= config_.shared_rate;
  unsigned span = config_.hold_max > config_.hold_min ? config_.hold_max - config_.hold_min : 0;
  unsigned hold = config_.hold_min + unsigned(rng_() % (span + 1));
  line_ = line_addr;
  waiting_ = true;
  L2Model *model = &l2;
  l2.agent_acquire(line_addr, unique, [this, model, hold]() {
    waiting_ = false;
    holding_ = true;
    release_at_ = model->cycle() + hold;
    acquisitions_++;
  });
}

std::string SnoopAgent::summary() const {
  std::ostringstream text;
  text << "agent: " << acquisitions_ << " acquisitions, " << absent_probes_ << " absent-line snoops";
  return text.str();
}

// L2 model

L2Model::L2Model(const L2Config &config, const Pma &pma, FailureLog &failures)
    : config_(config), pma_(pma), failures_(failures), rng_(config.seed) {
  if (config_.rsp_credit_use < 1 || config_.rsp_credit_use > LSU_RSP_CREDITS) config_.rsp_credit_use = LSU_RSP_CREDITS;
  if (config_.snp_credit_use < 1 || config_.snp_credit_use > LSU_SNP_CREDITS) config_.snp_credit_use = LSU_SNP_CREDITS;
  if (config_.req_credits < 1) config_.req_credits = 1;
  if (config_.wb_credits < 1) config_.wb_credits = 1;
  if (config_.snp_data_credits < 1) config_.snp_data_credits = 1;
  mshr_line_.fill(-1);
  set_reset(true);
}

void L2Model::fail(const std::string &message) { failures_.fail(cycle_, "l2", message); }

bool L2Model::roll(double rate) {
  if (rate <= 0.0) return false;
  return std::uniform_real_distribution<double>(0, 1)(rng_) < rate;
}

unsigned L2Model::extra_delay() {
  if (!roll(config_.delay_rate) || config_.delay_max == 0) return 0;
  return 1 + unsigned(rng_() % config_.delay_max);
}

L2Model::DirEntry &L2Model::dir(uint64_t line_addr) { return dir_[line_addr]; }

const L2Model::DirEntry *L2Model::find_dir(uint64_t line_addr) const {
  auto found = dir_.find(line_addr);
  return found == dir_.end() ? nullptr : &found->second;
}

LineState L2Model::l1_state(uint64_t line_addr) const {
  const DirEntry *entry = find_dir(line_addr);
  return entry ? entry->state : LineState::I;
}

uint64_t L2Model::l1_grant_cycle(uint64_t line_addr) const {
  const DirEntry *entry = find_dir(line_addr);
  return entry && entry->state != LineState::I ? entry->grant_cycle : 0;
}

size_t L2Model::l1_lines() const {
  size_t count = 0;
  for (const auto &entry : dir_)
    if (entry.second.state != LineState::I) count++;
  return count;
}

void L2Model::set_reset(bool in_reset) {
  if (in_reset) {
    if (!in_reset_) reset_started_ = false;
    in_reset_ = true;
    out_ = L2ToLsu{};
    lsu_req_credits_ = lsu_wb_credits_ = lsu_snp_data_credits_ = 0;
    rsp_credits_ = snp_credits_ = 0;
    req_return_ = wb_return_ = snp_data_return_ = Credit{};
    req_buffer_.clear();
    dir_.clear();
    waiting_.clear();
    mshr_line_.fill(-1);
    mshr_granted_.fill(false);
    writebacks_.clear();
    wb_arrived_.clear();
    buffer_answers_ = 0;
    nc_busy_ = false;
    snoops_.clear();
    snoop_queue_.clear();
    jobs_.clear();
    current_job_ = -1;
    fills_outstanding_ = 0;
    final_flush_ = false;
    agent_stopped_ = false;
    if (agent_) agent_->reset();
    return;
  }
  if (!in_reset_) return;
  in_reset_ = false;
  owe_credit(req_return_, config_.req_credits);
  owe_credit(wb_return_, config_.wb_credits);
  owe_credit(snp_data_return_, config_.snp_data_credits);
}

void L2Model::owe_credit(Credit &credit, unsigned count) {
  for (unsigned i = 0; i < count; i++) credit.at.push_back(cycle_ + 1 + extra_delay());
  std::sort(credit.at.begin(), credit.at.end());
}

bool L2Model::pick_error(uint8_t rsp_op, uint8_t req_op, uint64_t line_addr) {
  uint64_t nth = rsp_count_[rsp_op]++;
  if (req_op == REQ_READ_UNIQUE || req_op == REQ_UPGRADE) {
    const std::vector<uint64_t> &lines = config_.ownership_error_lines;
    if (std::find(lines.begin(), lines.end(), line_addr) != lines.end() &&
        ownership_error_lines_done_.insert(line_addr).second) {
      ownership_count_++;
      return true;
    }
    uint64_t grant = ownership_count_++;
    if (std::find(config_.ownership_errors.begin(), config_.ownership_errors.end(), grant) !=
        config_.ownership_errors.end())
      return true;
  }
  for (const DirectedError &directed : config_.directed_errors) {
    if (directed.op != rsp_op) continue;
    if (directed.req_op >= 0 && directed.req_op != req_op) continue;
    if (directed.nth >= 0 && uint64_t(directed.nth) == nth) return true;
    if (directed.line >= 0 && uint64_t(directed.line) == line_addr) return true;
  }
  if (config_.error_req_op >= 0 && config_.error_req_op != req_op) return false;
  return roll(config_.error_rate[rsp_op]);
}

bool L2Model::fill_error_between(uint64_t line_addr, uint64_t from, uint64_t to) const {
  for (const ErrorEvent &event : error_log_)
    if (event.rsp_op == RSP_GRANT_DATA && event.line == line_addr && event.cycle >= from && event.cycle <= to)
      return true;
  return false;
}

bool L2Model::idle() const {
  if (!req_buffer_.empty() || !jobs_.empty() || !snoops_.empty() || !snoop_queue_.empty()) return false;
  // A write-back entry that answered a snoop still owes its WriteBack
  if (!writebacks_.empty() || buffer_answers_ > 0 || nc_busy_) return false;
  if (!req_return_.at.empty() || !wb_return_.at.empty() || !snp_data_return_.at.empty()) return false;
  for (const auto &entry : waiting_)
    if (!entry.second.empty()) return false;
  for (int64_t line_addr : mshr_line_)
    if (line_addr >= 0) return false;
  return true;
}

// Edge

void L2Model::clock(const LsuToL2 &in) {
  if (in_reset_) {
    // The first reset cycle may still show outputs from before the reset edge
    if (reset_started_ && (in.req_valid || in.dat_valid || in.rsp_credit || in.snp_credit))
      fail("LSU drives the L2 link during reset (req " + std::to_string(in.req_valid) + ", data " +
           std::to_string(in.dat_valid) + ", credits " + std::to_string(in.rsp_credit) +
           std::to_string(in.snp_credit) + ")");
    reset_started_ = true;
    cycle_++;
    out_ = L2ToLsu{};
    return;
  }

  // Credits the LSU returned at this edge
  if (in.rsp_credit) {
    rsp_credits_++;
    if (rsp_credits_ > int(LSU_RSP_CREDITS)) fail("LSU returned more response credits than it has buffers");
  }
  if (in.snp_credit) {
    snp_credits_++;
    if (snp_credits_ > int(LSU_SNP_CREDITS)) fail("LSU returned more snoop credits than it has buffers");
  }

  if (in.req_valid) take_request(in);
  if (in.dat_valid) take_data(in);
  bool fill_beat = out_.rsp_valid && out_.rsp_op == RSP_GRANT_DATA;
  if (fills_outstanding_ > 0 || fill_beat) {
    stats_.miss_busy_cycles++;
    stats_.fills_in_flight += fills_outstanding_;
    stats_.max_fills_in_flight = std::max(stats_.max_fills_in_flight, fills_outstanding_);
  }

  // Credits we drove in the cycle that just ended are the LSU's from now on
  if (out_.req_credit) lsu_req_credits_++;
  if (out_.dat_wb_credit) lsu_wb_credits_++;
  if (out_.dat_snp_credit) lsu_snp_data_credits_++;

  cycle_++;
  stats_.cycles++;

  // Request buffer: one message leaves per cycle and frees its credit
  if (!req_buffer_.empty() && req_buffer_.front().ready <= cycle_) {
    const LsuToL2 &left = req_buffer_.front().msg;
    bool hold = !credit_held_ && config_.credit_hold_line >= 0 && left.req_op != REQ_GRANT_ACK &&
                line_of(left.req_addr & PA_MASK) == uint64_t(config_.credit_hold_line);
    req_buffer_.pop_front();
    if (hold) {
      credit_held_ = true;
      req_return_.at.push_back(cycle_ + config_.credit_hold_cycles);
      std::sort(req_return_.at.begin(), req_return_.at.end());
    } else {
      owe_credit(req_return_);
    }
  }

  advance_lines();
  if (agent_ && !agent_stopped_) agent_->clock(*this);
  advance_lines();
  if (final_flush_ && snoops_.empty() && snoop_queue_.empty()) list_flush_lines();

  out_ = L2ToLsu{};
  return_credits();
  send_response();
  send_snoop();
}

void L2Model::return_credits() {
  auto pulse = [this](Credit &credit) {
    if (credit.at.empty() || credit.at.front() > cycle_) return false;
    credit.at.pop_front();
    return true;
  };
  out_.req_credit = pulse(req_return_);
  out_.dat_wb_credit = pulse(wb_return_);
  out_.dat_snp_credit = pulse(snp_data_return_);
}

// Requests

void L2Model::take_request(const LsuToL2 &in) {
  uint8_t op = in.req_op;
  uint8_t id = in.req_id;
  uint64_t addr = in.req_addr & PA_MASK;
  uint64_t line_addr = line_of(addr);
  std::string what = std::string(req_name(op)) + " id " + std::to_string(id) + " addr " + hex(addr);

  if (--lsu_req_credits_ < 0) {
    fail(what + " sent without a request credit");
    lsu_req_credits_ = 0;
  }
  req_buffer_.push_back({in, cycle_ + 1 + extra_delay()});
  if (req_buffer_.size() > config_.req_credits) fail(what + " overflows the request buffer");
  if (op > REQ_GRANT_ACK) {
    fail("request with undefined op " + std::to_string(op));
    return;
  }
  stats_.requests[op]++;

  switch (op) {
    case REQ_READ_SHARED:
    case REQ_READ_UNIQUE:
    case REQ_UPGRADE: {
      if (id >= MSHR_COUNT) return fail(what + ": id is not an MSHR");
      if (addr % LINE_BYTES) return fail(what + ": address is not line aligned");
      if (pma_.kind(addr) != Pma::Kind::memory) return fail(what + ": cacheable request outside the memory region");
      if (mshr_line_[id] >= 0) return fail(what + ": MSHR id still in use by " + line_text(mshr_line_[id]));
      for (unsigned other = 0; other < MSHR_COUNT; other++)
        if (mshr_line_[other] == int64_t(line_addr) && !mshr_granted_[other])
          return fail(what + ": MSHR " + std::to_string(other) + " already has a request for this line");
      // A miss to a line in the write-back buffer waits for the WriteBackAck. A read driven in the
      // cycle of the WriteBackAck was decided before the LSU could see it, so it breaks the rule too
      DirEntry &entry = dir(line_addr);
      if (!entry.wb_ids.empty()) {
        std::string ids;
        for (uint8_t wb_id : entry.wb_ids) ids += (ids.empty() ? "" : ", ") + std::to_string(wb_id);
        return fail(what + " colour " + std::to_string(in.req_colour & 3) + ": the line's WriteBack id " + ids +
                    (entry.wb_ids.size() > 1 ? " have" : " has") + " not been acknowledged");
      }
      if (entry.wb_ack_cycle == cycle_)
        return fail(what + " colour " + std::to_string(in.req_colour & 3) +
                    ": sent in the cycle of the line's WriteBackAck");
      mshr_line_[id] = int64_t(line_addr);
      mshr_granted_[id] = false;
      Pending pending;
      pending.op = op;
      pending.id = id;
      pending.colour = in.req_colour & 3;
      pending.arrival = cycle_;
      waiting_[line_addr].push_back(pending);
      if (op != REQ_UPGRADE) fills_outstanding_++;
      return;
    }

    case REQ_WRITEBACK: {
      if (id < WB_ID_BASE || id >= WB_ID_BASE + WB_ENTRIES) return fail(what + ": id is not a write-back entry");
      if (addr % LINE_BYTES) return fail(what + ": address is not line aligned");
      if (pma_.kind(addr) != Pma::Kind::memory) return fail(what + ": WriteBack outside the memory region");
      auto found = writebacks_.find(id);
      if (found != writebacks_.end() && found->second.request_taken)
        return fail(what + ": write-back entry still in use");
      // A request for the line may be outstanding: an alias under another colour can be evicted. A
      // second copy of the line can only be made under another colour, by a read sent before the
      // first copy was evicted, because any later read waits for the first WriteBackAck
      DirEntry &entry = dir(line_addr);
      uint8_t colour = in.req_colour & 3;
      for (uint8_t other : entry.wb_ids)
        if (writebacks_[other].colour == colour)
          return fail(what + " colour " + std::to_string(colour) + ": WriteBack id " + std::to_string(other) +
                      " of this line under the same colour has not been acknowledged");

      if (!entry.wb_ids.empty()) stats_.overlapping_writebacks++;

      // Data beats may have arrived at this same edge; they wait in the entry
      WriteBack &writeback = writebacks_[id];
      writeback.line = line_addr;
      writeback.request_taken = true;
      writeback.colour = colour;
      entry.wb_ids.push_back(id);
      wb_arrived_.insert(id);
      unsigned taken = 0;
      for (const auto &each : writebacks_) taken += each.second.request_taken;
      stats_.max_writebacks = std::max(stats_.max_writebacks, taken);
      if (writeback.beat_seen[0] && writeback.beat_seen[1]) finish_writeback(id);
      return;
    }

    case REQ_READ_NC:
    case REQ_WRITE_NC: {
      if (id != NC_ID) return fail(what + ": uncached request with id other than 24");
      if (pma_.kind(addr) != Pma::Kind::io) return fail(what + ": uncached request outside the I/O region");
      unsigned size = in.req_size & 3;
      unsigned offset = addr % 8;
      if (offset + (1u << size) > 8) return fail(what + ": uncached access crosses a doubleword");
      if (nc_busy_) return fail(what + ": id 24 reused before its response");
      nc_busy_ = true;
      NcAccess access;
      access.cycle = cycle_;
      access.write = op == REQ_WRITE_NC;
      access.addr = addr;
      access.size = 1u << size;
      uint64_t dw = addr & ~uint64_t{7};
      RspJob job;
      job.req_op = op;
      job.line = line_addr;
      job.nc = true;
      job.addr = addr;
      RspMessage message;
      message.id = id;
      message.error = pick_error(op == REQ_WRITE_NC ? RSP_NC_ACK : RSP_NC_DATA, op, line_addr);
      access.error = message.error;
      if (op == REQ_WRITE_NC) {
        uint8_t expected_mask = size_mask(size, offset);
        if (in.req_wmask != expected_mask)
          fail(what + ": WriteNC mask " + hex(in.req_wmask) + " does not match size and offset (" +
               hex(expected_mask) + ")");
        memory_.write_masked(dw, in.req_wdata, in.req_wmask);
        access.data = in.req_wdata;
        access.mask = in.req_wmask;
        message.op = RSP_NC_ACK;
      } else {
        message.op = RSP_NC_DATA;
        message.data[0] = device_ && is_fifo(dw) ? device_->read(message.error) : memory_.read(dw, 8);
        access.data = message.data[0];
      }
      nc_log_.push_back(access);
      job.messages.push_back(message);
      job.ready = cycle_ + config_.io_latency;
      schedule(job, 0);
      return;
    }

    case REQ_GRANT_ACK: {
      if (id >= MSHR_COUNT) return fail(what + ": id is not an MSHR");
      if (mshr_line_[id] < 0 || !mshr_granted_[id]) return fail(what + ": no grant awaits an acknowledgement on this MSHR");
      DirEntry &entry = dir(uint64_t(mshr_line_[id]));
      if (!entry.ack_pending || entry.ack_id != id) fail(what + ": directory holds no grant for this MSHR");
      entry.ack_pending = false;
      entry.busy = false;
      mshr_line_[id] = -1;
      mshr_granted_[id] = false;
      return;
    }
  }
}

// Data channel: WriteBack beats and snoop responses

void L2Model::take_data(const LsuToL2 &in) {
  unsigned beat = in.dat_beat ? 1 : 0;
  std::string what = "data op " + std::to_string(in.dat_op) + " id " + std::to_string(in.dat_id) + " beat " +
                     std::to_string(beat);

  if (in.dat_op == DAT_WB) {
    if (--lsu_wb_credits_ < 0) {
      fail(what + ": WriteBack data without a credit");
      lsu_wb_credits_ = 0;
    }
    owe_credit(wb_return_);
    if (!wb_arrived_.count(in.dat_id) && !(in.req_valid && in.req_op == REQ_WRITEBACK && in.req_id == in.dat_id))
      return fail(what + ": WriteBack data before its WriteBack request");
    WriteBack &writeback = writebacks_[in.dat_id];
    if (writeback.beat_seen[beat]) return fail(what + ": WriteBack beat sent twice");
    writeback.beat_seen[beat] = true;
    for (unsigned word = 0; word < 4; word++)
      for (unsigned byte = 0; byte < 8; byte++)
        writeback.data[beat * BEAT_BYTES + word * 8 + byte] = uint8_t(in.dat_data[word] >> (8 * byte));
    if (writeback.request_taken && writeback.beat_seen[0] && writeback.beat_seen[1]) finish_writeback(in.dat_id);
    return;
  }

  if (in.dat_op != DAT_SNP_ACK && in.dat_op != DAT_SNP_DATA) return fail(what + ": undefined data op");
  if (--lsu_snp_data_credits_ < 0) {
    fail(what + ": snoop response without a credit");
    lsu_snp_data_credits_ = 0;
  }
  owe_credit(snp_data_return_);
  auto found = snoops_.find(in.dat_id);
  if (found == snoops_.end() || !found->second.sent) return fail(what + ": response to no outstanding snoop");
  Snoop &snoop = found->second;
  if (in.dat_op == DAT_SNP_ACK) {
    if (snoop.beat_seen[0] || snoop.beat_seen[1]) return fail(what + ": snoop answered without data after a data beat");
    snoop.state = in.dat_state & 3;
    snoop.with_data = false;
    finish_snoop(in.dat_id);
    return;
  }
  if (snoop.beat_seen[beat]) return fail(what + ": snoop data beat sent twice");
  if ((snoop.beat_seen[0] || snoop.beat_seen[1]) && snoop.state != (in.dat_state & 3))
    fail(what + ": the two snoop data beats report different states");
  snoop.beat_seen[beat] = true;
  snoop.state = in.dat_state & 3;
  snoop.with_data = true;
  for (unsigned word = 0; word < 4; word++)
    for (unsigned byte = 0; byte < 8; byte++)
      snoop.data[beat * BEAT_BYTES + word * 8 + byte] = uint8_t(in.dat_data[word] >> (8 * byte));
  if (snoop.beat_seen[0] && snoop.beat_seen[1]) finish_snoop(in.dat_id);
}

void L2Model::finish_writeback(uint8_t id) {
  WriteBack &writeback = writebacks_[id];
  if (writeback.done) return;
  writeback.done = true;
  line_events_.push_back({writeback.line, cycle_, cycle_, true});
  DirEntry &entry = dir(writeback.line);
  std::string what = "WriteBack id " + std::to_string(id) + " of " + line_text(writeback.line);

  // A copy granted under another colour since the snoop that took this line is not the WriteBack's
  bool owner = (entry.state == LineState::E || entry.state == LineState::M) && entry.colour == writeback.colour;
  auto answer = std::find_if(entry.buffer_answers.begin(), entry.buffer_answers.end(),
                             [&](const BufferAnswer &each) { return each.colour == writeback.colour; });
  if (owner) {
    memory_.write_line(writeback.line, writeback.data);
    entry.state = LineState::I;

    // A snoop of this line, sent or still queued, may be answered from the write-back buffer
    for (auto &snoop : snoops_)
      if (snoop.second.line == writeback.line && snoop.second.colour == writeback.colour) snoop.second.wb_during = true;
    for (Snoop &snoop : snoop_queue_)
      if (snoop.line == writeback.line && snoop.colour == writeback.colour) snoop.wb_during = true;
  } else if (answer != entry.buffer_answers.end()) {
    if (answer->data != writeback.data)
      fail(what + ": dropped WriteBack data differs from the snoop response that took the line");
    entry.buffer_answers.erase(answer);
    buffer_answers_--;
    line_events_.back().dropped = true;
    stats_.dropped_writebacks++;
  } else if (entry.state == LineState::I || entry.colour == writeback.colour) {
    fail(what + ": the directory holds the line in " + state_name(entry.state) +
         (entry.state == LineState::I ? " and no snoop took it from the write-back buffer" : ", which is clean"));
  } else {
    fail(what + " colour " + std::to_string(writeback.colour) + ": the directory holds the line under colour " +
         std::to_string(entry.colour) + " and no snoop took it from the write-back buffer");
  }

  RspJob job;
  job.req_op = REQ_WRITEBACK;
  job.line = writeback.line;
  job.wb_id = id;
  RspMessage message;
  message.op = RSP_WB_ACK;
  message.id = id;
  message.error = pick_error(RSP_WB_ACK, REQ_WRITEBACK, writeback.line);
  job.messages.push_back(message);
  job.ready = cycle_ + std::max(1u, config_.latency / 3) + config_.wback_ack_delay;
  if (config_.wback_error_behind_own) job.held_until = job.ready + 100;
  schedule(job, 0);
}

// Snoops

void L2Model::queue_snoop(uint8_t op, uint64_t line_addr, uint8_t colour, Origin origin) {
  Snoop snoop;
  snoop.op = op;
  snoop.line = line_addr;
  snoop.colour = colour;
  snoop.origin = origin;
  snoop.ready = cycle_ + extra_delay();
  snoop_queue_.push_back(snoop);
}

void L2Model::send_snoop() {
  if (snoop_queue_.empty()) return;
  if (snp_credits_ <= int(LSU_SNP_CREDITS - config_.snp_credit_use)) return;
  if (snoop_queue_.front().ready > cycle_) return;
  int id = -1;
  for (unsigned candidate = 0; candidate < SNOOP_IDS; candidate++)
    if (!snoops_.count(uint8_t(candidate))) {
      id = int(candidate);
      break;
    }
  if (id < 0) return;
  Snoop snoop = snoop_queue_.front();
  snoop_queue_.pop_front();
  snoop.sent = true;
  snoop.sent_cycle = cycle_;
  snoops_[uint8_t(id)] = snoop;
  snp_credits_--;
  out_.snp_valid = true;
  out_.snp_op = snoop.op;
  out_.snp_id = uint8_t(id);
  out_.snp_line = snoop.line;
  out_.snp_colour = snoop.colour;
  stats_.snoops++;
}

void L2Model::finish_snoop(uint8_t id) {
  Snoop snoop = snoops_[id];
  snoops_.erase(id);
  line_events_.push_back({snoop.line, snoop.sent_cycle, cycle_, false, uint8_t(snoop.state & 3), snoop.with_data});
  DirEntry &entry = dir(snoop.line);
  LineState found = LineState(snoop.state);
  LineState before = entry.state;
  std::string what = std::string(snoop.op == SNP_INVALID ? "SnpInvalid" : "SnpShared") + " id " +
                     std::to_string(id) + " of " + line_text(snoop.line) + " (directory " + state_name(before) +
                     ", found " + state_name(found) + (snoop.with_data ? ", with data)" : ", no data)");
  if (snoop.with_data) stats_.snoops_with_data++;

  switch (before) {
    case LineState::I:
      if (found != LineState::I) fail(what + ": the L1 holds a line the L2 never granted it");
      if (snoop.with_data) {
        if (!snoop.wb_during) fail(what + ": data for a line the L1 does not own");
        else if (memory_.line(snoop.line) != snoop.data)
          fail(what + ": snoop data differs from the WriteBack of the same line");
      }
      break;
    case LineState::S:
      if (found == LineState::E || found == LineState::M) fail(what + ": the L1 owns a line granted shared");
      if (snoop.with_data) fail(what + ": data returned for a clean shared line");
      break;
    case LineState::E:
    case LineState::M:
      if (found == LineState::S) fail(what + ": the L1 reports S for a line granted E or M");
      if (found == LineState::M && !snoop.with_data) fail(what + ": a modified line answered without its data");
      if (found == LineState::E && snoop.with_data) fail(what + ": data returned for a clean exclusive line");
      if (snoop.with_data) {
        if (snoop.wb_during) {
          if (memory_.line(snoop.line) != snoop.data) fail(what + ": snoop data differs from the WriteBack");
        } else {
          memory_.write_line(snoop.line, snoop.data);
          // State I with data comes from the write-back buffer, whose WriteBack under this colour is
          // then dropped. State M comes from the cache and leaves no WriteBack behind
          if (found == LineState::I) {
            entry.buffer_answers.push_back({snoop.colour, snoop.data});
            buffer_answers_++;
          }
        }
      }
      break;
  }

  if (snoop.op == SNP_INVALID || found == LineState::I)
    entry.state = LineState::I;
  else if (entry.state != LineState::I)
    entry.state = LineState::S;

  switch (snoop.origin) {
    case Origin::request:
    case Origin::absent_probe:
      entry.busy = false;
      break;
    case Origin::final_flush: {
      entry.busy = false;
      unsigned set = l1_set(snoop.line, snoop.colour);
      if (found != LineState::I) flush_present_[set]++;
      next_flush_snoop(set);
      break;
    }
    case Origin::agent: {
      if (agent_stopped_) {
        entry.busy = false;
        auto queue = waiting_.find(snoop.line);
        if (queue != waiting_.end() && !queue->second.empty() && queue->second.front().agent) queue->second.pop_front();
        break;
      }
      entry.agent_held = true;
      auto queue = waiting_.find(snoop.line);
      if (queue != waiting_.end() && !queue->second.empty() && queue->second.front().agent) {
        auto granted = queue->second.front().granted;
        queue->second.pop_front();
        if (granted) granted();
      }
      break;
    }
  }
}

// Per-line ordering of requests and agent operations

void L2Model::advance_lines() {
  for (auto it = waiting_.begin(); it != waiting_.end();) {
    std::deque<Pending> &queue = it->second;
    while (!queue.empty()) {
      DirEntry &entry = dir(it->first);
      if (entry.busy || entry.ack_pending || entry.agent_held) break;
      if (!start_pending(it->first, entry, queue.front())) break;
    }
    if (queue.empty())
      it = waiting_.erase(it);
    else
      ++it;
  }
}

bool L2Model::start_pending(uint64_t line_addr, DirEntry &entry, Pending &head) {
  // A stopped agent's requests are dropped when they come up; one whose snoop is out ends when
  // the snoop is answered
  if (head.agent && agent_stopped_) {
    waiting_[line_addr].pop_front();
    return true;
  }
  if (head.agent) {
    bool needs_snoop = head.unique ? entry.state != LineState::I
                                   : (entry.state == LineState::E || entry.state == LineState::M);
    entry.busy = true;
    if (needs_snoop) {
      queue_snoop(head.unique ? SNP_INVALID : SNP_SHARED, line_addr, entry.colour, Origin::agent);
      stats_.agent_snoops++;
      return false;  // popped when the snoop finishes
    }
    entry.agent_held = true;
    auto granted = head.granted;
    waiting_[line_addr].pop_front();
    if (granted) granted();
    return false;
  }

  std::string what = std::string(req_name(head.op)) + " id " + std::to_string(head.id) + " of " + line_text(line_addr);
  if (entry.state != LineState::I && entry.colour != head.colour) {
    entry.busy = true;
    queue_snoop(SNP_INVALID, line_addr, entry.colour, Origin::request);
    stats_.colour_snoops++;
    return false;
  }

  // The entry that answered still waits for its WriteBackAck, so the L1 may not read the line yet
  for (const BufferAnswer &answer : entry.buffer_answers)
    if (answer.colour == head.colour)
      fail(what + " colour " + std::to_string(head.colour) +
           ": a write-back entry of the line under this colour answered a snoop and its WriteBack has not arrived");

  RspJob job;
  job.req_op = head.op;
  job.line = line_addr;
  job.grant = true;
  job.colour = head.colour;
  job.counts_fill = head.op != REQ_UPGRADE;
  bool with_data = true;
  switch (head.op) {
    case REQ_READ_SHARED:
      if (entry.state == LineState::M) fail(what + ": the L1 asks again for a line it holds modified");
      job.grant_state = roll(config_.grant_exclusive) ? LineState::E : LineState::S;
      break;
    case REQ_READ_UNIQUE:
      if (entry.state == LineState::M) fail(what + ": the L1 asks again for a line it holds modified");
      job.grant_state = roll(config_.grant_modified) ? LineState::M : LineState::E;
      break;
    default:
      if (entry.state == LineState::E || entry.state == LineState::M)
        fail(what + ": Upgrade for a line the L1 already owns (" + state_name(entry.state) + ")");
      with_data = entry.state == LineState::I;
      if (with_data) stats_.upgrade_data++;
      job.grant_state = roll(config_.grant_modified) ? LineState::M : LineState::E;
      break;
  }

  uint8_t rsp_op = with_data ? RSP_GRANT_DATA : RSP_GRANT;
  bool error = pick_error(rsp_op, head.op, line_addr);
  for (unsigned beat = 0; beat < (with_data ? 2u : 1u); beat++) {
    RspMessage message;
    message.op = rsp_op;
    message.id = head.id;
    message.state = uint8_t(job.grant_state);
    message.error = error;
    message.beat = beat != 0;
    job.messages.push_back(message);
  }
  job.ready = std::max(cycle_, head.arrival + config_.latency);
  entry.busy = true;
  waiting_[line_addr].pop_front();
  schedule(job, extra_delay());
  return true;
}

void L2Model::schedule(RspJob job, unsigned latency) {
  job.ready += latency;
  job.seq = job_seq_++;
  jobs_.push_back(job);
}

void L2Model::send_response() {
  if (rsp_credits_ <= int(LSU_RSP_CREDITS - config_.rsp_credit_use)) return;

  // Unexpected NcAck
  if (cycle_ >= config_.protocol_error_at && protocol_error_sent_ == UINT64_MAX && current_job_ < 0 && !nc_busy_) {
    protocol_error_sent_ = cycle_;
    rsp_credits_--;
    out_.rsp_valid = true;
    out_.rsp_op = RSP_NC_ACK;
    out_.rsp_id = NC_ID;
    out_.rsp_state = 0;
    out_.rsp_error = false;
    out_.rsp_beat = false;
    out_.rsp_data = Beat{};
    return;
  }

  int pick = -1;
  if (current_job_ >= 0 && !config_.beat_gap) {
    pick = current_job_;
  } else {
    for (size_t i = 0; i < jobs_.size(); i++) {
      if (jobs_[i].ready > cycle_) continue;
      if (jobs_[i].held_until > cycle_) continue;
      if (pick < 0 || jobs_[i].ready < jobs_[size_t(pick)].ready ||
          (jobs_[i].ready == jobs_[size_t(pick)].ready && jobs_[i].seq < jobs_[size_t(pick)].seq))
        pick = int(i);
    }
  }
  if (pick < 0) return;

  RspJob &job = jobs_[size_t(pick)];
  RspMessage &message = job.messages[job.next];
  if (message.op == RSP_GRANT_DATA) {
    PhysMemory::Line data = memory_.line(job.line);
    unsigned base = message.beat ? BEAT_BYTES : 0;
    for (unsigned word = 0; word < 4; word++) {
      uint64_t value = 0;
      for (unsigned byte = 0; byte < 8; byte++) value |= uint64_t{data[base + word * 8 + byte]} << (8 * byte);
      message.data[word] = value;
    }
    if (!message.error) stats_.fill_bytes += BEAT_BYTES;
  }
  if (message.error && job.next == 0) {
    ErrorEvent event;
    event.cycle = cycle_;
    event.rsp_op = message.op;
    event.req_op = job.req_op;
    event.id = message.id;
    event.line = job.line;
    event.addr = job.nc ? job.addr : job.line << LINE_SHIFT;
    error_log_.push_back(event);
    stats_.errors_injected++;
  }

  rsp_credits_--;
  out_.rsp_valid = true;
  out_.rsp_op = message.op;
  out_.rsp_id = message.id;
  out_.rsp_state = message.state;
  out_.rsp_error = message.error;
  out_.rsp_beat = message.beat;
  out_.rsp_data = message.data;
  stats_.responses[message.op]++;
  job.next++;

  if (job.next < job.messages.size()) {
    current_job_ = pick;
    if (config_.beat_gap) job.ready = cycle_ + 1 + extra_delay();
    return;
  }

  // Last message of the job
  current_job_ = -1;
  bool ownership = job.req_op == REQ_READ_UNIQUE || job.req_op == REQ_UPGRADE;
  if (job.grant && ownership && job.messages.back().error)
    for (RspJob &held : jobs_)
      if (held.held_until > cycle_) {
        held.held_until = 0;
        held.ready = 0;
        held.messages.back().error = true;
      }
  if (job.grant) {
    DirEntry &entry = dir(job.line);
    bool error = job.messages.back().error;
    bool data = job.messages.back().op == RSP_GRANT_DATA;
    if (!error) {
      entry.state = job.grant_state;
      entry.colour = job.colour;
      entry.grant_cycle = cycle_;
    } else if (data) {
      entry.state = LineState::I;
    }
    entry.ack_pending = true;
    entry.ack_id = message.id;
    mshr_granted_[message.id] = true;
    if (job.counts_fill) fills_outstanding_--;
  }
  if (job.wb_id >= 0) {
    auto found = writebacks_.find(uint8_t(job.wb_id));
    if (found != writebacks_.end()) {
      DirEntry &entry = dir(found->second.line);
      auto listed = std::find(entry.wb_ids.begin(), entry.wb_ids.end(), found->first);
      if (listed != entry.wb_ids.end()) entry.wb_ids.erase(listed);
      entry.wb_ack_cycle = cycle_;
      writebacks_.erase(found);
    }
    wb_arrived_.erase(uint8_t(job.wb_id));
  }
  if (job.nc) nc_busy_ = false;
  jobs_.erase(jobs_.begin() + pick);
}

// Agent calls

void L2Model::agent_acquire(uint64_t line_addr, bool unique, std::function<void()> granted) {
  Pending pending;
  pending.agent = true;
  pending.unique = unique;
  pending.granted = std::move(granted);
  pending.arrival = cycle_;
  waiting_[line_addr].push_back(std::move(pending));
}

void L2Model::agent_release(uint64_t line_addr) {
  DirEntry &entry = dir(line_addr);
  if (!entry.agent_held) return fail("agent releases " + line_text(line_addr) + " that it does not hold");
  entry.agent_held = false;
  entry.busy = false;
}

void L2Model::agent_write(uint64_t pa, unsigned size, uint64_t value) {
  DirEntry &entry = dir(line_of(pa));
  if (!entry.agent_held || entry.state != LineState::I)
    return fail("agent writes " + hex(pa) + " without holding the line unique");
  if (on_agent_write) on_agent_write(pa, size, value);
  memory_.write(pa, size, value);
}

bool L2Model::agent_probe_absent(uint64_t line_addr, uint8_t colour, bool invalidate) {
  DirEntry &entry = dir(line_addr);
  if (entry.state != LineState::I || entry.busy || entry.ack_pending || entry.agent_held || !entry.wb_ids.empty() ||
      !entry.buffer_answers.empty())
    return false;
  auto queue = waiting_.find(line_addr);
  if (queue != waiting_.end() && !queue->second.empty()) return false;
  for (int64_t mshr : mshr_line_)
    if (mshr == int64_t(line_addr)) return false;
  entry.busy = true;
  queue_snoop(invalidate ? SNP_INVALID : SNP_SHARED, line_addr, colour & 3, Origin::absent_probe);
  stats_.absent_snoops++;
  return true;
}

// End of test

void L2Model::stop_agent() {
  agent_stopped_ = true;
  for (auto &entry : dir_) {
    if (entry.second.agent_held) {
      entry.second.agent_held = false;
      entry.second.busy = false;
    }
  }
}

void L2Model::start_final_flush() {
  final_flush_ = true;
  stop_agent();
  for (auto &entry : dir_)
    if (entry.second.state != LineState::I && (entry.second.busy || entry.second.ack_pending))
      fail("final flush finds " + line_text(entry.first) + " busy");
  list_flush_lines();
}

// Lines granted after a listing, such as a prefetch that got its MSHR late, are listed in the next
// round, which starts once every snoop of the last one is answered. A line still being granted
// waits for a later round
void L2Model::list_flush_lines() {
  std::vector<std::pair<uint64_t, uint64_t>> listed;
  for (auto &entry : dir_) {
    if (entry.second.state == LineState::I || entry.second.busy || entry.second.ack_pending) continue;
    entry.second.busy = true;
    listed.push_back({entry.second.grant_cycle, entry.first});
  }
  if (listed.empty()) return;
  std::sort(listed.begin(), listed.end(), std::greater<>());
  for (auto &queue : flush_queue_) queue.clear();
  flush_present_.fill(0);
  for (const auto &line : listed) flush_queue_[l1_set(line.second, dir(line.second).colour)].push_back(line.second);
  stats_.flush_rounds++;
  stats_.flush_lines_listed += listed.size();
  for (unsigned set = 0; set < L1_SETS; set++) next_flush_snoop(set);
}

// A set of the L1 holds at most four lines, so once four were found present the lines left in its
// queue cannot be in the L1 and need no snoop
void L2Model::next_flush_snoop(unsigned set) {
  std::deque<uint64_t> &queue = flush_queue_[set];
  if (flush_present_[set] >= L1_WAYS) {
    for (uint64_t line : queue) {
      DirEntry &entry = dir(line);
      entry.state = LineState::I;
      entry.busy = false;
      stats_.flush_lines_skipped++;
    }
    queue.clear();
  }
  if (queue.empty()) return;
  uint64_t line = queue.front();
  queue.pop_front();
  queue_snoop(SNP_INVALID, line, dir(line).colour, Origin::final_flush);
  stats_.flush_snoops++;
}

bool L2Model::flush_done() const { return snoops_.empty() && snoop_queue_.empty() && l1_lines() == 0; }

std::string L2Model::summary() const {
  std::ostringstream text;
  text << "l2: " << stats_.requests[REQ_READ_SHARED] << " ReadShared, " << stats_.requests[REQ_READ_UNIQUE]
       << " ReadUnique, " << stats_.requests[REQ_UPGRADE] << " Upgrade (" << stats_.upgrade_data << " with data), "
       << stats_.requests[REQ_WRITEBACK] << " WriteBack (" << stats_.dropped_writebacks << " dropped, "
       << stats_.overlapping_writebacks << " beside another of their line), "
       << stats_.requests[REQ_READ_NC] << " ReadNC, " << stats_.requests[REQ_WRITE_NC] << " WriteNC; "
       << stats_.snoops << " snoops (" << stats_.colour_snoops << " colour, " << stats_.agent_snoops << " agent, "
       << stats_.absent_snoops << " absent, " << stats_.snoops_with_data << " with data, " << stats_.flush_snoops
       << " in the final flush, which listed " << stats_.flush_lines_listed << " lines in " << stats_.flush_rounds
       << " rounds and skipped " << stats_.flush_lines_skipped << "); "
       << stats_.errors_injected << " errors injected; fills in flight "
       << (stats_.miss_busy_cycles ? double(stats_.fills_in_flight) / double(stats_.miss_busy_cycles) : 0.0)
       << " on average, " << stats_.max_fills_in_flight << " at most";
  if (agent_) text << "; " << agent_->summary();
  return text.str();
}

}  // namespace gl
