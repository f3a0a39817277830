// Second hart of the directed lists: one doubleword write at a time, each under its own unique hold
#ifndef GL_DIRECTED_WRITER_H
#define GL_DIRECTED_WRITER_H

#include <cstdint>
#include <deque>
#include <string>

#include "l2_model.h"

namespace gl {

class DirectedWriter : public L2Agent {
 public:
  void write(uint64_t pa, uint64_t value) { queue_.push_back({pa, value}); }
  bool idle() const { return queue_.empty() && !waiting_ && !holding_; }

  // The line is given back in the cycle after the grant, with the write made just before
  void clock(L2Model &l2) override {
    if (holding_) {
      l2.agent_write(current_.pa, 8, current_.value);
      l2.agent_release(line_of(current_.pa));
      holding_ = false;
      writes_++;
      return;
    }
    if (waiting_ || queue_.empty()) return;
    current_ = queue_.front();
    queue_.pop_front();
    waiting_ = true;
    l2.agent_acquire(line_of(current_.pa), true, [this]() {
      waiting_ = false;
      holding_ = true;
    });
  }

  void reset() override {
    queue_.clear();
    waiting_ = false;
    holding_ = false;
  }

  std::string summary() const override { return "directed writer: " + std::to_string(writes_) + " writes"; }

 private:
  struct Write {
    uint64_t pa = 0;
    uint64_t value = 0;
  };
  std::deque<Write> queue_;
  Write current_;
  bool waiting_ = false;
  bool holding_ = false;
  uint64_t writes_ = 0;
};

}  // namespace gl

#endif
