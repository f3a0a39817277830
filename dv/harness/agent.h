// Second hart on the L2 that writes and reads the program's data
#ifndef GL_AGENT_H
#define GL_AGENT_H

#include <cstdint>
#include <functional>
#include <random>
#include <string>
#include <vector>

#include "l2_model.h"
#include "rvwmo.h"

namespace gl {

// One step: the agent takes a line, writes or reads doublewords of it, holds it and lets it go
struct AgentStep {
  uint64_t line = 0;
  bool unique = true;
  std::vector<std::pair<uint64_t, std::function<uint64_t(uint64_t round)>>> writes;
  std::vector<uint64_t> reads;
  unsigned gap = 0;  // most cycles to wait before the next step
};

struct WriterAgentConfig {
  unsigned period = 100;  // mean cycles between random steps
  unsigned hold_max = 20;
  double write_rate = 0.7;
  double shared_rate = 0.2;
  double absent_rate = 0.05;
  // Chance that a step takes the line most recently granted to the L1, whose loads are likely
  // still in flight
  double newest_rate = 0.5;
  // Chance of an extra step on a line granted in the last few cycles while other fills are
  // outstanding, when loads of that line may have run ahead of older loads still waiting
  double react_rate = 1.0;
  uint64_t seed = 11;
};

class WriterAgent : public L2Agent {
 public:
  // Random steps over whole lines that the checker watches, unless a script is set, which is
  // then repeated round after round
  WriterAgent(const WriterAgentConfig &config, RvwmoChecker &checker, FailureLog &failures,
              std::vector<uint64_t> lines);
  void set_script(std::vector<AgentStep> script) { script_ = std::move(script); }

  void clock(L2Model &l2) override;
  void reset() override;
  std::string summary() const override;

 private:
  AgentStep random_step(const L2Model &l2);
  uint64_t newest_line(const L2Model &l2, uint64_t &granted) const;
  void perform(L2Model &l2);
  bool roll(double rate) { return std::uniform_real_distribution<double>(0, 1)(rng_) < rate; }

  WriterAgentConfig config_;
  RvwmoChecker &checker_;
  FailureLog &failures_;
  std::vector<uint64_t> lines_;
  std::vector<AgentStep> script_;
  std::mt19937_64 rng_;

  AgentStep step_;
  size_t next_step_ = 0;
  uint64_t round_ = 1;
  uint64_t value_ = 0;
  uint64_t next_ = 0;
  uint64_t reacted_ = 0;
  bool waiting_ = false;
  bool holding_ = false;
  uint64_t release_at_ = 0;
  uint64_t steps_ = 0;
  uint64_t writes_ = 0;
  uint64_t reads_ = 0;
  uint64_t probes_ = 0;
};

}  // namespace gl

#endif
