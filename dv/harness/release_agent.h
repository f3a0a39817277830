// Second hart that releases the flags and locks a test program spins on
#ifndef GL_RELEASE_AGENT_H
#define GL_RELEASE_AGENT_H

#include <cstdint>
#include <random>
#include <string>
#include <vector>

#include "l2_model.h"

namespace gl {

// One flag (or lock) word that starts at old_value in the L2 and that the agent later sets to
// new_value, the value the program saw under QEMU. An optional data doubleword is written first, so
// a load ordered after the flag by acquire must see it
struct ReleaseRound {
  uint64_t flag_pa = 0;
  unsigned flag_size = 4;
  uint64_t flag_old = 0;
  uint64_t flag_new = 0;
  bool has_data = false;
  uint64_t data_pa = 0;
  uint64_t data_old = 0;
  uint64_t data_new = 0;
};

struct AgentWrite {
  uint64_t cycle = 0;
  uint64_t pa = 0;
  unsigned size = 0;
  uint64_t old_value = 0;
  uint64_t new_value = 0;
};

struct ReleaseAgentConfig {
  unsigned delay_min = 10;  // cycles the L1 owns the flag line before the agent asks for it
  unsigned delay_max = 90;
  unsigned hold = 4;
  uint64_t acquire_bound = 200;  // agent's request to grant of the flag line
  uint64_t stale_bound = 200;    // agent's flag write to the last read of the old value
  uint64_t seed = 11;
};

class ReleaseAgent : public L2Agent {
 public:
  ReleaseAgent(const ReleaseAgentConfig &config, std::vector<ReleaseRound> rounds, FailureLog &failures);

  void clock(L2Model &l2) override;
  void reset() override;
  std::string summary() const override;

  // Old values into the L2's memory before the run
  void preset(PhysMemory &memory) const;

  // A value an atomic that started in cycle `since` read at pa is legal if an agent write after that
  // replaced it
  bool older_value(uint64_t pa, unsigned size, uint64_t raw, uint64_t since, uint64_t now);
  bool done() const { return next_round_ >= rounds_.size(); }

 private:
  enum class Step { wait_owner, delay, data, flag };

  void ask(L2Model &l2, uint64_t pa, bool data);
  void fail(uint64_t cycle, const std::string &message) { failures_.fail(cycle, "agent", message); }

  ReleaseAgentConfig config_;
  std::vector<ReleaseRound> rounds_;
  FailureLog &failures_;
  std::mt19937_64 rng_;
  size_t next_round_ = 0;
  Step step_ = Step::wait_owner;
  bool waiting_ = false;
  bool holding_ = false;
  uint64_t held_line_ = 0;
  uint64_t release_at_ = 0;
  uint64_t due_ = 0;
  uint64_t asked_ = 0;
  uint64_t max_acquire_ = 0;
  uint64_t stale_reads_ = 0;
  std::vector<AgentWrite> writes_;
};

}  // namespace gl

#endif
