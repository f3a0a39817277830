// Error log of the register block, read and cleared during the run as software would
#ifndef GL_ERROR_LOG_H
#define GL_ERROR_LOG_H

#include <cinttypes>
#include <cstdint>
#include <cstdio>
#include <string>
#include <vector>

#include "l2_model.h"
#include "scoreboard.h"

namespace gl {

class ErrorLogWatch {
 public:
  // The specification orders errors by their report cycle but does not say how many cycles a report
  // takes to reach the log, so an error reported this close before a clear may or may not be logged
  static constexpr uint64_t CLEAR_SLACK = 6;

  void start(uint64_t cycle) { clears_.push_back(cycle); }

  // ERR_STATUS as read in cycle taken, with o_err_irq of that cycle
  void status(uint64_t taken, uint64_t value, bool irq, FailureLog &failures) {
    reads_++;
    if (irq != ((value & 3) != 0))
      failures.fail(taken, "error log", std::string("o_err_irq is ") + (irq ? "high" : "low") + " while ERR_STATUS reads " +
                                            std::to_string(value));
    if (value & ~uint64_t{3}) failures.fail(taken, "error log", "ERR_STATUS sets bits that are not listed");
    if (value & 2) protocol_seen_.push_back(taken);
    if (value & 1) entries_.push_back({taken, clears_.back(), 0, 0});
  }
  void address(uint64_t value) { entries_.back().addr = value; }
  void info(uint64_t value) { entries_.back().info = value; }
  void cleared(uint64_t taken, uint64_t bits) {
    clears_.push_back(taken);
    if (bits & 2) protocol_cleared_.push_back(taken);
  }

  // Every entry read must be the first error reported since the clear before it, and an error
  // reported after the last clear must be in the log at the end (final_status, final_addr, final_info)
  void finish(const ImpreciseErrors &imprecise, const std::vector<ErrorEvent> &errors, uint64_t protocol_sent,
              uint64_t final_cycle, uint64_t final_status, uint64_t final_addr, uint64_t final_info,
              FailureLog &failures) {
    if (final_status & 1) entries_.push_back({final_cycle, clears_.back(), final_addr, final_info});
    std::vector<bool> used(imprecise.reports.size(), false);
    auto info_of = [](const ErrorEvent &event) -> uint64_t {
      return event.rsp_op == RSP_WB_ACK ? 2 : event.rsp_op == RSP_NC_ACK ? 3 : 1;
    };

    for (const Entry &entry : entries_) {
      // Reports that the log must prefer: not yet logged, at or after the clear, earlier than the pick
      int pick = -1;
      for (size_t i = 0; i < imprecise.reports.size(); i++) {
        const ImpreciseErrors::Report &report = imprecise.reports[i];
        const ErrorEvent &event = errors[report.index];
        if (used[i] || report.cycle + CLEAR_SLACK < entry.cleared || report.cycle > entry.read) continue;
        if (event.addr != entry.addr || info_of(event) != entry.info) continue;
        bool earlier = false;
        for (size_t j = 0; j < imprecise.reports.size(); j++)
          earlier |= !used[j] && imprecise.reports[j].cycle >= entry.cleared && imprecise.reports[j].cycle < report.cycle;
        if (earlier) continue;
        if (pick < 0 || report.cycle < imprecise.reports[size_t(pick)].cycle) pick = int(i);
      }
      if (pick < 0) {
        std::string expected;
        for (size_t i = 0; i < imprecise.reports.size(); i++) {
          const ImpreciseErrors::Report &report = imprecise.reports[i];
          if (used[i] || report.cycle + CLEAR_SLACK < entry.cleared || report.cycle > entry.read) continue;
          const ErrorEvent &event = errors[report.index];
          expected += " " + hex(event.addr) + " source " + std::to_string(info_of(event)) + " reported in cycle " +
                      std::to_string(report.cycle) + (report.atomic ? " (flushed atomic)" : "");
        }
        failures.fail(entry.read, "error log",
                      "ERR_ADDR " + hex(entry.addr) + " ERR_INFO " + std::to_string(entry.info) +
                          " logged after the clear in cycle " + std::to_string(entry.cleared) +
                          " is not the first error reported since; reported then:" +
                          (expected.empty() ? std::string(" none") : expected));
        continue;
      }
      used[size_t(pick)] = true;
      logged_++;

      // Decided by the lag: a flushed atomic's error came first on the link and was reported later
      const ImpreciseErrors::Report &chosen = imprecise.reports[size_t(pick)];
      for (const ImpreciseErrors::Report &other : imprecise.reports)
        if (other.atomic && !chosen.atomic && other.cycle >= entry.cleared &&
            errors[other.index].cycle < errors[chosen.index].cycle && other.cycle > chosen.cycle) {
          lag_decided_++;
          break;
        }
    }

    // Nothing reported after the last clear may be missing from the log
    if (!(final_status & 1))
      for (size_t i = 0; i < imprecise.reports.size(); i++)
        if (!used[i] && imprecise.reports[i].cycle >= clears_.back()) {
          const ErrorEvent &event = errors[imprecise.reports[i].index];
          failures.fail(final_cycle, "error log",
                        "error at " + hex(event.addr) + " reported in cycle " + std::to_string(imprecise.reports[i].cycle) +
                            ", after the last clear in cycle " + std::to_string(clears_.back()) + ", is not logged");
          break;
        }

    // The sticky protocol bit: set only after the unexpected message, then cleared once for good
    bool seen_after = false;
    for (uint64_t cycle : protocol_seen_) {
      if (cycle <= protocol_sent) {
        failures.fail(cycle, "error log", "ERR_STATUS.PROTOCOL set with no unexpected message on the link");
        break;
      }
      bool after_clear = !protocol_cleared_.empty() && cycle > protocol_cleared_.front();
      if (after_clear) {
        failures.fail(cycle, "error log", "ERR_STATUS.PROTOCOL set again after its clear");
        break;
      }
      seen_after = true;
    }
    if (final_status & 2) {
      if (protocol_sent == UINT64_MAX) failures.fail(final_cycle, "error log", "ERR_STATUS.PROTOCOL set at the end");
      else if (!protocol_cleared_.empty()) failures.fail(final_cycle, "error log", "ERR_STATUS.PROTOCOL set again at the end");
      seen_after = true;
    }
    if (protocol_sent != UINT64_MAX && !seen_after)
      failures.fail(final_cycle, "error log",
                    "no read found ERR_STATUS.PROTOCOL set after the unexpected message of cycle " +
                        std::to_string(protocol_sent));
  }

  uint64_t logged() const { return logged_; }
  uint64_t lag_decided() const { return lag_decided_; }
  uint64_t clears() const { return clears_.empty() ? 0 : clears_.size() - 1; }
  uint64_t reads() const { return reads_; }

 private:
  struct Entry {
    uint64_t read;
    uint64_t cleared;
    uint64_t addr;
    uint64_t info;
  };

  static std::string hex(uint64_t value) {
    char text[24];
    std::snprintf(text, sizeof text, "0x%" PRIx64, value);
    return text;
  }

  std::vector<uint64_t> clears_;
  std::vector<Entry> entries_;
  std::vector<uint64_t> protocol_seen_;
  std::vector<uint64_t> protocol_cleared_;
  uint64_t logged_ = 0;
  uint64_t lag_decided_ = 0;
  uint64_t reads_ = 0;
};

}  // namespace gl

#endif
