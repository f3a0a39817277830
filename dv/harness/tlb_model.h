// L2 TLB model: Sv39/Sv48 page tables in L2 memory, their builder, and the walk port
#ifndef GL_TLB_MODEL_H
#define GL_TLB_MODEL_H

#include <cstdint>
#include <map>
#include <random>
#include <string>
#include <vector>

#include "l2_model.h"

namespace gl {

enum class SatpMode : uint8_t { bare = 0, sv39 = 8, sv48 = 9 };

// PTE bits [7:0]
enum PteBit : uint8_t {
  PTE_V = 0x01,
  PTE_R = 0x02,
  PTE_W = 0x04,
  PTE_X = 0x08,
  PTE_U = 0x10,
  PTE_G = 0x20,
  PTE_A = 0x40,
  PTE_D = 0x80
};

constexpr unsigned PAGE_SHIFT = 12;
inline uint64_t level_bytes(unsigned level) { return uint64_t{1} << (PAGE_SHIFT + 9 * level); }

inline uint64_t make_satp(SatpMode mode, uint16_t asid, uint64_t root_pa) {
  return (uint64_t(mode) << 60) | (uint64_t{asid} << 44) | ((root_pa >> PAGE_SHIFT) & ((uint64_t{1} << 44) - 1));
}
inline SatpMode satp_mode(uint64_t satp) { return SatpMode(satp >> 60); }

struct WalkResult {
  bool page_fault = false;
  bool access_fault = false;
  uint64_t ppn = 0;  // leaf PTE PPN
  unsigned level = 0;
  uint8_t perm = 0;
  uint64_t pte_pa = 0;

  // Physical address of va under this leaf (superpage low bits from va)
  uint64_t pa(uint64_t va) const {
    uint64_t span = level_bytes(level) - 1;
    return (((ppn << PAGE_SHIFT) & ~span) | (va & span)) & PA_MASK;
  }
};

// The RISC-V walk: invalid or reserved PTE, non-leaf at level 0, misaligned superpage, a leaf above
// 1 GiB or a non-canonical Sv39 VPN give a page fault; a PTE outside memory gives an access fault
WalkResult walk(const PhysMemory &memory, const Pma &pma, uint64_t satp, uint64_t vpn);

struct PageMapConfig {
  SatpMode mode = SatpMode::sv39;
  unsigned leaf_level = 0;               // 0 4 KiB, 1 2 MiB, 2 1 GiB
  uint64_t pa_offset = 0x8000'0000ull;   // PA = VA + offset, a multiple of the page size
  bool accessed = true;
  bool dirty = true;
  bool user = true;
  uint16_t asid = 1;
  bool global = false;
  uint64_t table_base = 0x20'0000'0000ull;  // page-table pages are taken from here up
};

// Writes page tables into memory. Mapped pages get V, R, W and the A, D, U and G bits the config
// asks for; set_bits, clear_bits and move_page then edit single leaves
class PageTableBuilder {
 public:
  PageTableBuilder(PhysMemory &memory, const PageMapConfig &config);

  const PageMapConfig &config() const { return config_; }
  uint64_t satp() const { return make_satp(config_.mode, config_.asid, root_); }
  uint64_t page_bytes() const { return level_bytes(config_.leaf_level); }

  // Maps every page touching [begin, end) to PA = VA + pa_offset
  void map_range(uint64_t begin, uint64_t end, uint8_t perm = PTE_R | PTE_W | PTE_X);
  // One leaf at any level, to any physical page (aliases, I/O windows)
  void map_page(uint64_t va, uint64_t pa, unsigned level, uint8_t perm);
  // Returns the PA of the leaf PTE it changed
  uint64_t set_bits(uint64_t va, uint8_t bits);
  void clear_bits(uint64_t va, uint8_t bits);
  // Points the leaf at a frame shift bytes higher, keeping its bits
  void move_page(uint64_t va, uint64_t shift);
  bool mapped(uint64_t va) const;
  uint64_t table_pages() const { return next_table_ - config_.table_base; }

 private:
  uint64_t leaf_pte_pa(uint64_t va, unsigned level, bool create);
  uint64_t mapped_leaf_pa(uint64_t va, const char *what);
  uint64_t new_table();

  PhysMemory &memory_;
  PageMapConfig config_;
  uint64_t root_ = 0;
  uint64_t next_table_ = 0;
  std::map<uint64_t, unsigned> leaves_;  // page base VA -> level
};

// LSU outputs on the walk port, sampled before the edge
struct LsuToTlb {
  bool req_valid = false;
  uint8_t req_id = 0;
  uint64_t req_vpn = 0;
};

struct TlbToLsu {
  bool req_ready = false;
  bool rsp_valid = false;
  uint8_t rsp_id = 0;
  bool page_fault = false;
  bool access_fault = false;
  uint64_t ppn = 0;
  uint8_t level = 0;
  uint8_t perm = 0;
};

struct TlbConfig {
  unsigned latency_min = 4;
  unsigned latency_max = 40;
  double ready_rate = 1.0;  // chance that ready is high in a cycle
  bool answer_at_reset = false;
  uint64_t seed = 3;
};

struct TlbStats {
  uint64_t walks = 0;
  uint64_t page_faults = 0;
  uint64_t access_faults = 0;
  uint64_t both_outstanding = 0;  // cycles with two walks in flight
  uint64_t out_of_order = 0;      // responses that overtook an older walk
  uint64_t answered_at_reset = 0;
};

// Walks at response time with the satp of that cycle, so a walk in flight across a satp change
// answers for the new tables; the LSU must treat it as stale. With answer_at_reset a walk in flight
// when a reset begins is answered in the first reset cycle, from the tables of the cycle before, as
// the response register of a model reset at the same edge would; the LSU must ignore it
class TlbModel {
 public:
  TlbModel(const TlbConfig &config, const PhysMemory &memory, const Pma &pma, FailureLog &failures);

  void set_satp(uint64_t satp) { satp_ = satp; }
  void set_reset(bool in_reset);
  const TlbToLsu &outputs() const { return out_; }
  void clock(const LsuToTlb &in);
  bool idle() const { return !slot_[0].busy && !slot_[1].busy; }
  const TlbStats &stats() const { return stats_; }

 private:
  struct Slot {
    bool busy = false;
    uint64_t vpn = 0;
    uint64_t ready = 0;
    uint64_t seq = 0;
  };

  void answer(unsigned id);

  TlbConfig config_;
  const PhysMemory &memory_;
  Pma pma_;
  FailureLog &failures_;
  std::mt19937_64 rng_;
  uint64_t satp_ = 0;
  uint64_t cycle_ = 0;
  uint64_t seq_ = 0;
  bool in_reset_ = true;
  bool reset_started_ = false;
  Slot slot_[2];
  TlbToLsu out_;
  TlbStats stats_;
};

}  // namespace gl

#endif
