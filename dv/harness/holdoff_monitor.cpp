// Snoop latency and the LR snoop hold-off
#include "holdoff_monitor.h"

#include <algorithm>
#include <sstream>

namespace gl {

void HoldOffMonitor::finish(const std::vector<LineEvent> &events, uint64_t cycle) {
  unsigned reported = 0;
  for (const LineEvent &event : events) {
    if (event.writeback) continue;
    snoops_++;
    uint64_t latency = event.answered - event.sent;
    longest_ = std::max(longest_, latency);
    if (latency > config_.latency_bound && reported++ < 4)
      fail(cycle, "snoop of line " + std::to_string(event.line) + " sent in cycle " + std::to_string(event.sent) +
                      " answered after " + std::to_string(latency) + " cycles, bound " +
                      std::to_string(config_.latency_bound));

    // The latest LR to the line that started before the snoop came
    auto starts = lr_starts_.find(event.line);
    if (starts == lr_starts_.end()) continue;
    uint64_t lr = 0;
    bool found = false;
    for (uint64_t start : starts->second)
      if (start + config_.start_slack <= event.sent) {
        lr = start;
        found = true;
      }
    if (!found || event.sent >= lr + config_.holdoff) continue;

    // No hold-off starts while another snoop of the line waits
    bool waiting = false;
    for (const LineEvent &other : events)
      if (!other.writeback && other.line == event.line && other.sent < lr + config_.start_slack &&
          other.answered + config_.start_slack >= lr)
        waiting = true;
    if (waiting) continue;

    // The SC of the reservation may end the hold-off early
    uint64_t end = lr + config_.holdoff - config_.end_slack;
    auto sc = sc_starts_.find(event.line);
    if (sc != sc_starts_.end())
      for (uint64_t start : sc->second)
        if (start > lr) {
          end = std::min(end, start);
          break;
        }
    held_++;
    if (event.answered < end && reported++ < 4)
      fail(cycle, "snoop of line " + std::to_string(event.line) + " sent in cycle " + std::to_string(event.sent) +
                      " answered in cycle " + std::to_string(event.answered) + ", inside the hold-off of the LR " +
                      "started in cycle " + std::to_string(lr));
  }
}

std::string HoldOffMonitor::summary() const {
  std::ostringstream text;
  text << "hold-off: " << snoops_ << " snoops, " << held_ << " arrived during an LR hold-off, longest answer "
       << longest_ << " cycles";
  return text.str();
}

}  // namespace gl
