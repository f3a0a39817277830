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
    if (event.answered >= end) continue;
    if (line_left(events, event, lr)) {
      left_++;
      continue;
    }
    if (reported++ < 4)
      fail(cycle, "snoop of line " + std::to_string(event.line) + " sent in cycle " + std::to_string(event.sent) +
                      " answered in cycle " + std::to_string(event.answered) + " in state " +
                      std::to_string(event.found) + (event.with_data ? " with data" : " without data") +
                      ", inside the hold-off of the LR started in cycle " + std::to_string(lr) +
                      ", and the L1 still held the line");
  }
}

// A line-left event of the reserved line also ends the hold-off. The event itself is internal, so
// we take as its sign that the L1 no longer held the line when the snoop looked it up: a WriteBack
// of the line since the LR, a snoop answered from the write-back buffer (its WriteBack is then
// dropped), or a snoop that found the line absent while a fetch into its set since the LR explains
// a clean eviction
bool HoldOffMonitor::line_left(const std::vector<LineEvent> &events, const LineEvent &snoop, uint64_t lr) const {
  bool after = false;
  for (const LineEvent &other : events) {
    if (other.line != snoop.line || !other.writeback) continue;
    if (other.answered >= lr && other.answered <= snoop.answered) return true;
    if (other.answered > snoop.answered && !after) {
      after = true;
      if (snoop.with_data && other.dropped) return true;
    }
  }
  if (snoop.found != 0 || snoop.with_data) return false;
  auto set = lr_sets_.find(snoop.line);
  if (set == lr_sets_.end()) return false;
  auto fetches = fetches_.find(set->second);
  if (fetches == fetches_.end()) return false;
  for (const auto &fetch : fetches->second)
    if (fetch.first >= lr && fetch.second != snoop.line) return true;
  return false;
}

std::string HoldOffMonitor::summary() const {
  std::ostringstream text;
  text << "hold-off: " << snoops_ << " snoops, " << held_ << " arrived during an LR hold-off (" << left_
       << " answered early after the line left), longest answer " << longest_ << " cycles";
  return text.str();
}

}  // namespace gl
