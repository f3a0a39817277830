// RVWMO checker
#include "rvwmo.h"

#include <algorithm>
#include <cinttypes>
#include <cstdio>
#include <sstream>

#include "core_model.h"
#include "trace.h"

namespace gl {

namespace {

// A load issued in cycle t cannot read a copy that a snoop took before an agent write done before
// t - ISSUE_MARGIN; the margin covers the edge between the core's and the L2's half of a cycle
constexpr uint64_t ISSUE_MARGIN = 2;

// FENCE predecessor and successor bits
constexpr unsigned FENCE_R = 2;

std::string hex(uint64_t value) {
  char text[24];
  std::snprintf(text, sizeof text, "0x%" PRIx64, value);
  return text;
}

uint64_t bytes_of(uint64_t value, unsigned offset, unsigned size) {
  uint64_t raw = value >> (8 * offset);
  return size == 8 ? raw : raw & ((uint64_t{1} << (8 * size)) - 1);
}

}  // namespace

void RvwmoChecker::add(uint64_t pa, uint64_t initial, bool agent_writes) {
  Doubleword &dw = doublewords_[pa & ~uint64_t{7}];
  dw.initial = initial;
  dw.agent_writes = agent_writes;
}

bool RvwmoChecker::watched(uint64_t pa) const {
  auto found = doublewords_.find(pa & ~uint64_t{7});
  return found != doublewords_.end() && found->second.agent_writes;
}

std::vector<uint64_t> RvwmoChecker::doublewords() const {
  std::vector<uint64_t> list;
  for (const auto &entry : doublewords_) list.push_back(entry.first);
  std::sort(list.begin(), list.end());
  return list;
}

uint64_t RvwmoChecker::contents(const Doubleword &dw, size_t agents, std::array<size_t, 8> *writer) const {
  uint64_t value = dw.initial;
  if (writer) writer->fill(NONE);
  for (size_t i = 0; i < dw.versions.size(); i++) {
    const Version &version = dw.versions[i];
    if (version.agent && version.index >= agents) continue;
    for (unsigned byte = 0; byte < 8; byte++) {
      if (!(version.mask >> byte & 1)) continue;
      uint64_t lane = uint64_t{0xff} << (8 * byte);
      value = (value & ~lane) | (version.data & lane);
      if (writer) (*writer)[byte] = i;
    }
  }
  return value;
}

// Agent side

bool RvwmoChecker::may_write(uint64_t pa) const {
  auto found = doublewords_.find(pa & ~uint64_t{7});
  if (found == doublewords_.end() || !found->second.agent_writes) return false;
  for (const Version &version : found->second.versions)
    if (!version.agent && version.time >= last_empty_) return false;
  return true;
}

void RvwmoChecker::agent_write(uint64_t pa, uint64_t value) {
  Doubleword &dw = doublewords_[pa & ~uint64_t{7}];
  Version version;
  version.agent = true;
  version.index = write_times_.size();
  version.time = time_;
  version.mask = 0xff;
  version.data = value;
  dw.versions.push_back(version);
  write_times_.push_back(time_);
  stats_.agent_writes++;
}

// The agent reads at the L2 after its snoop. It must see every own store known to be written
// under ownership, and may see any later committed one
std::string RvwmoChecker::agent_read(uint64_t pa, uint64_t value) {
  stats_.agent_reads++;
  const Doubleword &dw = doublewords_[pa & ~uint64_t{7}];
  std::vector<size_t> own;
  for (size_t i = 0; i < dw.versions.size(); i++)
    if (!dw.versions[i].agent) own.push_back(i);
  size_t drained = 0;
  while (drained < own.size() && dw.versions[own[drained]].time < last_empty_) drained++;

  std::string legal;
  for (size_t visible = drained; visible <= own.size(); visible++) {
    uint64_t expected = dw.initial;
    for (size_t i = 0; i < dw.versions.size(); i++) {
      const Version &version = dw.versions[i];
      if (!version.agent && i >= (visible < own.size() ? own[visible] : SIZE_MAX)) continue;
      for (unsigned byte = 0; byte < 8; byte++)
        if (version.mask >> byte & 1) {
          uint64_t lane = uint64_t{0xff} << (8 * byte);
          expected = (expected & ~lane) | (version.data & lane);
        }
    }
    if (expected == value) return {};
    legal += " " + hex(expected);
  }
  return "agent read " + hex(value) + " at " + hex(pa) + ", legal after " + std::to_string(drained) + " of " +
         std::to_string(own.size()) + " own stores:" + legal;
}

// Core side

std::string RvwmoChecker::commit(const CommitEvent &event, uint64_t pa) {
  const TraceRecord &record = *event.record;
  auto floor_of = [&](bool reads, uint8_t reg) { return reads && reg != 0 ? reg_floor_[reg] : size_t{0}; };

  switch (record.cls) {
    case InstClass::fence: {
      unsigned pred = (record.insn >> 24) & 0xf;
      unsigned succ = (record.insn >> 20) & 0xf;
      if ((pred & FENCE_R) && (succ & FENCE_R)) fence_floor_ = std::max(fence_floor_, loads_floor_);
      return {};
    }

    case InstClass::store: {
      auto found = doublewords_.find(pa & ~uint64_t{7});
      if (found == doublewords_.end()) return {};
      unsigned offset = pa & 7;
      Version version;
      version.time = event.commit_cycle;
      version.mask = uint8_t(((1u << record.size) - 1) << offset);
      version.data = record.store_data << (8 * offset);
      found->second.versions.push_back(version);
      for (unsigned byte = 0; byte < 8; byte++)
        if (version.mask >> byte & 1) found->second.read_floor[byte] = 0;
      return {};
    }

    case InstClass::load:
    case InstClass::lr:
    case InstClass::amo: {
      stats_.loads++;
      size_t floor = std::max({fence_floor_, floor_of(record.reads_rs1, record.rs1)});
      size_t order = floor;
      std::string refused;
      if (record.cls == InstClass::load && record.writes_rd && watched(pa) && (pa & 7) + record.size <= 8)
        refused = check_load(event, pa, floor, order);
      loads_floor_ = std::max(loads_floor_, order);
      if (event.handler) handler_floor_ = std::max(handler_floor_, order);
      if (record.writes_rd && record.rd != 0) reg_floor_[record.rd] = order;
      return refused;
    }

    default:
      break;
  }

  // The emulation of a misaligned load merges its byte loads into rd
  if (record.writes_rd && record.rd != 0) {
    if (event.handler) {
      reg_floor_[record.rd] = handler_floor_;
      handler_floor_ = 0;
    } else {
      reg_floor_[record.rd] = std::max(floor_of(record.reads_rs1, record.rs1), floor_of(record.reads_rs2, record.rs2));
    }
  }
  return {};
}

// The load takes its place after `order` agent writes in the global memory order. The earliest
// place that gives its value is taken, because later loads only need a place no earlier than
// their predecessors'
std::string RvwmoChecker::check_load(const CommitEvent &event, uint64_t pa, size_t floor, size_t &order) {
  const TraceRecord &record = *event.record;
  Doubleword &dw = doublewords_[pa & ~uint64_t{7}];
  unsigned offset = pa & 7;
  stats_.watched_loads++;

  // Bounds from time: writes to this doubleword finished before the issue, none after the writeback
  size_t seen = 0;
  size_t ceiling = write_times_.size();
  for (const Version &version : dw.versions) {
    if (!version.agent) continue;
    if (version.time + ISSUE_MARGIN < event.issue_cycle) seen = version.index + 1;
    if (version.time > event.wb_cycle && ceiling == write_times_.size()) ceiling = version.index;
  }

  // Read-read coherence with the latest earlier load of each byte
  size_t coherence = 0;
  for (unsigned byte = offset; byte < offset + record.size; byte++) coherence = std::max(coherence, dw.read_floor[byte]);
  size_t start = std::max({floor, seen, coherence});
  if (std::max(floor, coherence) > seen) stats_.ordered_loads++;

  // Candidate places: the start, then just after each later agent write to this doubleword
  std::vector<size_t> places = {start};
  for (const Version &version : dw.versions)
    if (version.agent && version.index + 1 > start) places.push_back(version.index + 1);

  std::string legal;
  for (size_t place : places) {
    if (place > ceiling) break;
    std::array<size_t, 8> writer;
    uint64_t raw = bytes_of(contents(dw, place, &writer), offset, record.size);
    uint64_t value = extend(raw, record.size, record.sign);
    if (value == event.value) {
      order = place;
      bool from_agent = false;
      for (unsigned byte = offset; byte < offset + record.size; byte++) {
        size_t index = writer[byte];
        bool agent = index != NONE && dw.versions[index].agent;
        from_agent |= agent;
        dw.read_floor[byte] = std::max(dw.read_floor[byte], agent ? dw.versions[index].index + 1 : size_t{0});
      }
      if (from_agent) stats_.agent_values++;
      return {};
    }
    legal += " " + hex(value);
  }

  std::ostringstream text;
  text << "RVWMO: load at pc " << hex(record.pc) << " pa " << hex(pa) << " returned " << hex(event.value)
       << "; legal values" << (legal.empty() ? " none" : legal) << " (after " << start << " agent writes: fence or dependency "
       << floor << ", issue " << seen << ", read-read coherence " << coherence << "; none after " << ceiling << ")";
  return text.str();
}

uint8_t RvwmoChecker::final_byte(uint64_t pa) const {
  auto found = doublewords_.find(pa & ~uint64_t{7});
  if (found == doublewords_.end()) return 0;
  return uint8_t(contents(found->second, SIZE_MAX) >> (8 * (pa & 7)));
}

std::string RvwmoChecker::summary() const {
  std::ostringstream text;
  text << "rvwmo: " << stats_.loads << " loads, " << stats_.watched_loads << " of watched doublewords, "
       << stats_.agent_values << " returned an agent value, " << stats_.ordered_loads
       << " placed by an earlier load; agent " << stats_.agent_writes << " writes (" << stats_.writes_held
       << " held back), " << stats_.agent_reads << " reads";
  return text.str();
}

}  // namespace gl
