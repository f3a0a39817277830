// L2 TLB model
#include "tlb_model.h"

#include <cinttypes>
#include <cstdio>
#include <stdexcept>

namespace gl {

namespace {

constexpr uint64_t PPN_MASK = (uint64_t{1} << 44) - 1;

std::string hex(uint64_t value) {
  char text[24];
  std::snprintf(text, sizeof text, "0x%" PRIx64, value);
  return text;
}

unsigned levels_of(SatpMode mode) { return mode == SatpMode::sv48 ? 4 : 3; }

}  // namespace

WalkResult walk(const PhysMemory &memory, const Pma &pma, uint64_t satp, uint64_t vpn) {
  WalkResult result;
  SatpMode mode = satp_mode(satp);
  if (mode != SatpMode::sv39 && mode != SatpMode::sv48) {
    result.page_fault = true;
    return result;
  }
  unsigned levels = levels_of(mode);

  // Sv39 VAs sign-extend bit 38 through bit 47
  if (mode == SatpMode::sv39) {
    uint64_t upper = vpn >> 26;  // VA[47:38]
    if (upper != 0 && upper != 0x3ff) {
      result.page_fault = true;
      return result;
    }
  }

  uint64_t table = (satp & PPN_MASK) << PAGE_SHIFT;
  for (int level = int(levels) - 1; level >= 0; level--) {
    uint64_t index = (vpn >> (9 * level)) & 0x1ff;
    uint64_t pte_pa = table + index * 8;
    result.pte_pa = pte_pa;
    if (pma.kind(pte_pa) != Pma::Kind::memory) {
      result.access_fault = true;
      return result;
    }
    uint64_t pte = memory.read(pte_pa, 8);
    bool valid = pte & PTE_V;
    bool readable = pte & PTE_R;
    bool writable = pte & PTE_W;
    bool executable = pte & PTE_X;
    if (!valid || (!readable && writable) || (pte >> 54) != 0) {
      result.page_fault = true;
      return result;
    }
    uint64_t ppn = (pte >> 10) & PPN_MASK;
    if (readable || executable) {
      uint64_t low_ppn = (uint64_t{1} << (9 * level)) - 1;
      if (level > 2 || (ppn & low_ppn) != 0) {
        result.page_fault = true;
        return result;
      }
      result.ppn = ppn;
      result.level = unsigned(level);
      result.perm = uint8_t(pte & 0xff);
      return result;
    }
    if (level == 0) {
      result.page_fault = true;
      return result;
    }
    table = ppn << PAGE_SHIFT;
  }
  result.page_fault = true;
  return result;
}

// Builder

PageTableBuilder::PageTableBuilder(PhysMemory &memory, const PageMapConfig &config)
    : memory_(memory), config_(config) {
  if (config_.leaf_level > 2) throw std::invalid_argument("page level above 1 GiB");
  if (config_.pa_offset % level_bytes(config_.leaf_level))
    throw std::invalid_argument("PA offset " + hex(config_.pa_offset) + " is not a multiple of the page size");
  next_table_ = config_.table_base;
  root_ = new_table();
}

uint64_t PageTableBuilder::new_table() {
  uint64_t table = next_table_;
  next_table_ += 4096;
  for (uint64_t offset = 0; offset < 4096; offset += 8) memory_.write(table + offset, 8, 0);
  return table;
}

uint64_t PageTableBuilder::leaf_pte_pa(uint64_t va, unsigned level, bool create) {
  unsigned levels = levels_of(config_.mode);
  uint64_t vpn = (va >> PAGE_SHIFT) & ((uint64_t{1} << 36) - 1);
  uint64_t table = root_;
  for (int current = int(levels) - 1; current > int(level); current--) {
    uint64_t pte_pa = table + ((vpn >> (9 * current)) & 0x1ff) * 8;
    uint64_t pte = memory_.read(pte_pa, 8);
    if (!(pte & PTE_V)) {
      if (!create) throw std::invalid_argument("no page table for " + hex(va));
      uint64_t next = new_table();
      pte = ((next >> PAGE_SHIFT) << 10) | PTE_V;
      memory_.write(pte_pa, 8, pte);
    } else if (pte & (PTE_R | PTE_X)) {
      throw std::invalid_argument("mapping " + hex(va) + " under an existing superpage");
    }
    table = ((pte >> 10) & PPN_MASK) << PAGE_SHIFT;
  }
  return table + ((vpn >> (9 * level)) & 0x1ff) * 8;
}

void PageTableBuilder::map_page(uint64_t va, uint64_t pa, unsigned level, uint8_t perm) {
  uint64_t span = level_bytes(level);
  if (va % span || pa % span) throw std::invalid_argument("unaligned page " + hex(va) + " -> " + hex(pa));
  uint8_t bits = PTE_V | (perm & (PTE_R | PTE_W | PTE_X));
  if (config_.user) bits |= PTE_U;
  if (config_.global) bits |= PTE_G;
  if (config_.accessed) bits |= PTE_A;
  if (config_.dirty) bits |= PTE_D;
  uint64_t pte_pa = leaf_pte_pa(va, level, true);
  memory_.write(pte_pa, 8, ((pa >> PAGE_SHIFT) << 10) | bits);
  leaves_[va] = level;
}

void PageTableBuilder::map_range(uint64_t begin, uint64_t end, uint8_t perm) {
  uint64_t span = page_bytes();
  for (uint64_t va = begin & ~(span - 1); va < end; va += span)
    if (!mapped(va)) map_page(va, va + config_.pa_offset, config_.leaf_level, perm);
}

bool PageTableBuilder::mapped(uint64_t va) const {
  auto found = leaves_.upper_bound(va);
  if (found == leaves_.begin()) return false;
  --found;
  return va < found->first + level_bytes(found->second);
}

uint64_t PageTableBuilder::mapped_leaf_pa(uint64_t va, const char *what) {
  auto found = leaves_.upper_bound(va);
  if (found == leaves_.begin()) throw std::invalid_argument(std::string(what) + " on unmapped " + hex(va));
  --found;
  return leaf_pte_pa(found->first, found->second, false);
}

uint64_t PageTableBuilder::set_bits(uint64_t va, uint8_t bits) {
  uint64_t pte_pa = mapped_leaf_pa(va, "set_bits");
  memory_.write(pte_pa, 8, memory_.read(pte_pa, 8) | bits);
  return pte_pa;
}

void PageTableBuilder::clear_bits(uint64_t va, uint8_t bits) {
  uint64_t pte_pa = mapped_leaf_pa(va, "clear_bits");
  memory_.write(pte_pa, 8, memory_.read(pte_pa, 8) & ~uint64_t{bits});
}

void PageTableBuilder::move_page(uint64_t va, uint64_t shift) {
  if (shift % page_bytes()) throw std::invalid_argument("move by " + hex(shift) + " is not a multiple of the page size");
  uint64_t pte_pa = mapped_leaf_pa(va, "move_page");
  uint64_t pte = memory_.read(pte_pa, 8);
  uint64_t ppn = (((pte >> 10) & PPN_MASK) + (shift >> PAGE_SHIFT)) & PPN_MASK;
  memory_.write(pte_pa, 8, (pte & ~(PPN_MASK << 10)) | (ppn << 10));
}

// Walk port

TlbModel::TlbModel(const TlbConfig &config, const PhysMemory &memory, const Pma &pma, FailureLog &failures)
    : config_(config), memory_(memory), pma_(pma), failures_(failures), rng_(config.seed) {
  if (config_.latency_min < 1) config_.latency_min = 1;
  if (config_.latency_max < config_.latency_min) config_.latency_max = config_.latency_min;
}

void TlbModel::set_reset(bool in_reset) {
  bool entering = in_reset && !in_reset_;
  if (entering) reset_started_ = false;
  in_reset_ = in_reset;
  if (!in_reset) return;
  out_ = TlbToLsu{};
  if (entering && config_.answer_at_reset) {
    for (unsigned id = 0; id < 2; id++) {
      if (!slot_[id].busy) continue;
      answer(id);
      stats_.answered_at_reset++;
      break;
    }
  }
  slot_[0] = slot_[1] = Slot{};
}

void TlbModel::clock(const LsuToTlb &in) {
  if (in_reset_) {
    if (reset_started_ && in.req_valid) failures_.fail(cycle_, "tlb", "LSU requests a walk during reset");
    reset_started_ = true;
    out_ = TlbToLsu{};
    cycle_++;
    return;
  }

  if (in.req_valid && out_.req_ready) {
    unsigned id = in.req_id & 1;
    if (in.req_id > 1) failures_.fail(cycle_, "tlb", "walk id " + std::to_string(in.req_id) + " out of range");
    if (slot_[id].busy) {
      failures_.fail(cycle_, "tlb", "walk id " + std::to_string(id) + " reused while its walk is in flight (vpn " +
                                        hex(slot_[id].vpn) + ", new vpn " + hex(in.req_vpn) + ")");
    } else {
      Slot &slot = slot_[id];
      slot.busy = true;
      slot.vpn = in.req_vpn & ((uint64_t{1} << 36) - 1);
      slot.seq = seq_++;
      unsigned span = config_.latency_max - config_.latency_min;
      slot.ready = cycle_ + config_.latency_min + (span ? rng_() % (span + 1) : 0);
      stats_.walks++;
    }
  }

  cycle_++;
  if (slot_[0].busy && slot_[1].busy) stats_.both_outstanding++;

  out_ = TlbToLsu{};
  out_.req_ready = config_.ready_rate >= 1.0 || std::uniform_real_distribution<double>(0, 1)(rng_) < config_.ready_rate;

  int pick = -1;
  for (int id = 0; id < 2; id++) {
    if (!slot_[id].busy || slot_[id].ready > cycle_) continue;
    if (pick < 0 || rng_() % 2) pick = id;
  }
  if (pick < 0) return;
  Slot &slot = slot_[pick];
  Slot &other = slot_[pick ^ 1];
  if (other.busy && other.seq < slot.seq) stats_.out_of_order++;

  answer(unsigned(pick));
}

void TlbModel::answer(unsigned id) {
  Slot &slot = slot_[id];
  WalkResult result = walk(memory_, pma_, satp_, slot.vpn);
  out_.rsp_valid = true;
  out_.rsp_id = uint8_t(id);
  out_.page_fault = result.page_fault;
  out_.access_fault = result.access_fault;
  out_.ppn = result.ppn;
  out_.level = uint8_t(result.level);
  out_.perm = result.perm;
  if (result.page_fault) stats_.page_faults++;
  if (result.access_fault) stats_.access_faults++;
  slot.busy = false;
}

}  // namespace gl
