// Second hart that writes and reads
#include "agent.h"

#include <sstream>

namespace gl {

namespace {

// Agent values carry this pattern in their top bytes, so a log shows where a value came from
constexpr uint64_t AGENT_VALUE = 0xa6a6'0000'0000'0000ull;

}  // namespace

WriterAgent::WriterAgent(const WriterAgentConfig &config, RvwmoChecker &checker, FailureLog &failures,
                         std::vector<uint64_t> lines)
    : config_(config), checker_(checker), failures_(failures), lines_(std::move(lines)), rng_(config.seed) {
  reset();
}

void WriterAgent::reset() {
  waiting_ = false;
  holding_ = false;
  next_ = config_.period;
  next_step_ = 0;
}

uint64_t WriterAgent::newest_line(const L2Model &l2, uint64_t &granted) const {
  uint64_t newest = lines_.front();
  granted = 0;
  for (uint64_t line : lines_) {
    uint64_t cycle = l2.l1_grant_cycle(line);
    if (cycle > granted) {
      granted = cycle;
      newest = line;
    }
  }
  return newest;
}

AgentStep WriterAgent::random_step(const L2Model &l2) {
  AgentStep step;
  step.line = lines_[rng_() % lines_.size()];
  uint64_t granted = 0;
  if (roll(config_.newest_rate)) {
    uint64_t line = newest_line(l2, granted);
    if (granted) step.line = line;
  }
  step.gap = 2 * config_.period;
  if (roll(config_.write_rate)) {
    unsigned count = 1 + unsigned(rng_() % 3);
    for (unsigned i = 0; i < count; i++) {
      uint64_t pa = (step.line << LINE_SHIFT) + 8 * (rng_() % 8);
      step.writes.push_back({pa, [this](uint64_t) { return AGENT_VALUE | ++value_; }});
    }
  } else {
    step.unique = !roll(config_.shared_rate);
  }
  return step;
}

void WriterAgent::clock(L2Model &l2) {
  uint64_t now = l2.cycle();
  if (holding_ && now >= release_at_) {
    l2.agent_release(step_.line);
    holding_ = false;
  }
  if (waiting_ || holding_) return;

  if (!script_.empty()) {
    if (now < next_) return;
    step_ = script_[next_step_];
    if (++next_step_ == script_.size()) {
      next_step_ = 0;
      round_++;
    }
  } else {
    if (lines_.empty()) return;
    uint64_t granted = 0;
    uint64_t newest = newest_line(l2, granted);
    bool react = false;
    if (l2.fills_outstanding() > 0 && granted > reacted_ && granted + 16 >= now) {
      reacted_ = granted;
      react = roll(config_.react_rate);
    }
    if (!react && now < next_) return;
    step_ = random_step(l2);
    if (react) {
      for (auto &write : step_.writes) write.first = (newest << LINE_SHIFT) | (write.first & (LINE_BYTES - 1));
      step_.line = newest;
    } else if (roll(config_.absent_rate)) {
      if (l2.agent_probe_absent(step_.line, uint8_t(rng_() % 4), rng_() % 2)) probes_++;
      next_ = now + 1 + rng_() % (step_.gap + 1);
      return;
    }
  }
  if (next_ <= now) next_ = now + 1 + rng_() % (step_.gap + 1);

  waiting_ = true;
  L2Model *model = &l2;
  l2.agent_acquire(step_.line, step_.unique || !step_.writes.empty(), [this, model]() { perform(*model); });
}

// Writes go into the L2's memory in the cycle of the grant, which is their place in the coherence order
void WriterAgent::perform(L2Model &l2) {
  waiting_ = false;
  holding_ = true;
  release_at_ = l2.cycle() + rng_() % (config_.hold_max + 1);
  steps_++;
  for (auto &write : step_.writes) {
    if (!checker_.may_write(write.first)) {
      checker_.count_held_write();
      continue;
    }
    uint64_t value = write.second(round_);
    l2.agent_write(write.first, 8, value);
    checker_.agent_write(write.first, value);
    writes_++;
  }
  for (uint64_t pa : step_.reads) {
    std::string refused = checker_.agent_read(pa, l2.memory().read(pa, 8));
    if (!refused.empty()) failures_.fail(l2.cycle(), "rvwmo", refused);
    reads_++;
  }
}

std::string WriterAgent::summary() const {
  std::ostringstream text;
  text << "writer agent: " << steps_ << " steps, " << writes_ << " writes, " << reads_ << " reads, " << probes_
       << " absent-line snoops";
  return text.str();
}

}  // namespace gl
