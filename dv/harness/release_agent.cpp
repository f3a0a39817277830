// Second hart that releases flags and locks
#include "release_agent.h"

#include <cinttypes>
#include <cstdio>
#include <sstream>

namespace gl {

namespace {

std::string hex(uint64_t value) {
  char text[24];
  std::snprintf(text, sizeof text, "0x%" PRIx64, value);
  return text;
}

}  // namespace

ReleaseAgent::ReleaseAgent(const ReleaseAgentConfig &config, std::vector<ReleaseRound> rounds, FailureLog &failures)
    : config_(config), rounds_(std::move(rounds)), failures_(failures), rng_(config.seed) {}

void ReleaseAgent::reset() {
  next_round_ = 0;
  step_ = Step::wait_owner;
  waiting_ = false;
  holding_ = false;
  writes_.clear();
}

void ReleaseAgent::preset(PhysMemory &memory) const {
  for (const ReleaseRound &round : rounds_) {
    memory.write(round.flag_pa, round.flag_size, round.flag_old);
    if (round.has_data) memory.write(round.data_pa, 8, round.data_old);
  }
}

void ReleaseAgent::ask(L2Model &l2, uint64_t pa, bool data) {
  const ReleaseRound &round = rounds_[next_round_];
  waiting_ = true;
  asked_ = l2.cycle();
  L2Model *model = &l2;
  l2.agent_acquire(line_of(pa), true, [this, model, pa, data, round]() {
    uint64_t now = model->cycle();
    uint64_t latency = now - asked_;
    max_acquire_ = std::max(max_acquire_, latency);
    if (!data && latency > config_.acquire_bound)
      fail(now, "flag line granted " + std::to_string(latency) + " cycles after the agent asked, bound " +
                    std::to_string(config_.acquire_bound));
    unsigned size = data ? 8 : round.flag_size;
    uint64_t value = data ? round.data_new : round.flag_new;
    AgentWrite write;
    write.cycle = now;
    write.pa = pa;
    write.size = size;
    write.old_value = model->memory().read(pa, size);
    write.new_value = value;
    writes_.push_back(write);
    model->agent_write(pa, size, value);
    waiting_ = false;
    holding_ = true;
    held_line_ = line_of(pa);
    release_at_ = now + config_.hold;
  });
}

void ReleaseAgent::clock(L2Model &l2) {
  uint64_t now = l2.cycle();
  if (holding_ && now >= release_at_) {
    l2.agent_release(held_line_);
    holding_ = false;
    if (step_ == Step::data) {
      step_ = Step::flag;
      ask(l2, rounds_[next_round_].flag_pa, false);
    } else {
      next_round_++;
      step_ = Step::wait_owner;
    }
    return;
  }
  if (waiting_ || holding_ || done()) return;

  const ReleaseRound &round = rounds_[next_round_];
  switch (step_) {
    case Step::wait_owner: {
      LineState state = l2.l1_state(line_of(round.flag_pa));
      if (state != LineState::E && state != LineState::M) return;
      unsigned span = config_.delay_max > config_.delay_min ? config_.delay_max - config_.delay_min : 0;
      due_ = now + config_.delay_min + rng_() % (span + 1);
      step_ = Step::delay;
      return;
    }
    case Step::delay:
      if (now < due_) return;
      step_ = round.has_data ? Step::data : Step::flag;
      ask(l2, round.has_data ? round.data_pa : round.flag_pa, round.has_data);
      return;
    case Step::data:
    case Step::flag:
      return;
  }
}

bool ReleaseAgent::older_value(uint64_t pa, unsigned size, uint64_t raw, uint64_t since, uint64_t now) {
  for (const AgentWrite &write : writes_) {
    if (write.pa != pa || write.size != size || write.cycle <= since || write.old_value != raw) continue;
    stale_reads_++;
    if (now > write.cycle + config_.stale_bound) {
      fail(now, "an atomic still returns the old value of " + hex(pa) + " " +
                    std::to_string(now - write.cycle) + " cycles after the agent's write, bound " +
                    std::to_string(config_.stale_bound));
      return false;
    }
    return true;
  }
  // The old value before the agent's first write to this word
  for (const ReleaseRound &round : rounds_) {
    if (round.flag_pa != pa || round.flag_size != size || raw != round.flag_old) continue;
    bool written = false;
    for (const AgentWrite &write : writes_) written |= write.pa == pa;
    if (!written) {
      stale_reads_++;
      return true;
    }
  }
  return false;
}

std::string ReleaseAgent::summary() const {
  std::ostringstream text;
  text << "release agent: " << next_round_ << " of " << rounds_.size() << " rounds, " << writes_.size()
       << " writes, longest wait for a line " << max_acquire_ << " cycles, " << stale_reads_
       << " atomics read an old value and ran again";
  return text.str();
}

}  // namespace gl
