// Load and store queue occupancy seen at the ports
#ifndef GL_OCCUPANCY_H
#define GL_OCCUPANCY_H

#include <algorithm>
#include <cstdint>

#include "core_model.h"

namespace gl {

// Dispatches minus commits. A flush squashes entries that the ports do not count, so the peaks are
// kept only for runs without one
class QueueOccupancy {
 public:
  void clock(const LsuInputs &in, const LsuOutputs &out) {
    if (in.flush_valid) flushed_ = true;
    if (flushed_) return;
    for (unsigned lane = 0; lane < DEC_LOADS; lane++) {
      if (in.disp_ld_valid[lane] && out.disp_ld_ready) loads_++;
      if (in.commit_ld_valid[lane]) loads_--;
    }
    if (in.disp_st_valid && out.disp_st_ready) stores_++;
    if (in.commit_st_valid && out.commit_st_ready) stores_--;
    load_peak_ = std::max(load_peak_, loads_);
    store_peak_ = std::max(store_peak_, stores_);
  }

  void restart() { *this = QueueOccupancy(); }
  bool known() const { return !flushed_; }
  int64_t load_peak() const { return load_peak_; }
  int64_t store_peak() const { return store_peak_; }

 private:
  bool flushed_ = false;
  int64_t loads_ = 0;
  int64_t stores_ = 0;
  int64_t load_peak_ = 0;
  int64_t store_peak_ = 0;
};

}  // namespace gl

#endif
