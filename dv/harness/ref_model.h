// Transaction-level model of the LSU: what each committed access returns, raises and writes
#ifndef GL_REF_MODEL_H
#define GL_REF_MODEL_H

#include <cstdint>
#include <string>
#include <vector>

#include "l2_model.h"
#include "tlb_model.h"
#include "trace.h"

namespace gl {

enum Cause : uint8_t {
  CAUSE_NONE = 0,
  CAUSE_LD_MISALIGNED = 4,
  CAUSE_LD_ACCESS = 5,
  CAUSE_ST_MISALIGNED = 6,
  CAUSE_ST_ACCESS = 7,
  CAUSE_LD_PAGE = 13,
  CAUSE_ST_PAGE = 15
};

enum class AccessKind : uint8_t { load, store, amo, lr, sc };

// One memory instruction, from a trace record or a directed list
struct MemAccess {
  AccessKind kind = AccessKind::load;
  uint64_t addr = 0;    // effective address, all 64 bits
  unsigned size = 8;    // bytes
  bool sign = false;
  uint64_t data = 0;    // store data or AMO operand, at the access size
  AmoOp amo = AmoOp::none;
  bool sc_success = true;

  bool writes() const { return kind == AccessKind::store || kind == AccessKind::amo || (kind == AccessKind::sc && sc_success); }
  bool reads() const { return kind == AccessKind::load || kind == AccessKind::amo || kind == AccessKind::lr; }
};

MemAccess access_of(const TraceRecord &record);

struct Privilege {
  uint64_t satp = 0;
  unsigned priv = 3;  // 0 U, 1 S, 3 M
  bool sum = false;
  bool mxr = false;
};

struct Translation {
  uint8_t cause = CAUSE_NONE;  // page or access fault of the translation and PMA steps
  uint64_t pa = 0;
  Pma::Kind region = Pma::Kind::none;
};

struct Expectation {
  bool exception = false;
  uint8_t cause = CAUSE_NONE;
  uint64_t tval = 0;
  uint64_t pa = 0;
  bool io = false;
  bool has_value = false;  // load, LR, AMO, SC
  uint64_t value = 0;      // sized and extended as written to rd
  // A load that waited for a fill may instead take an access fault when its fill carried an error
  bool fill_error_fault_allowed = false;
};

class RefModel {
 public:
  // page_tables is read for walks only; the model keeps its own copy of data memory
  RefModel(const Pma &pma, const PhysMemory &initial, const PhysMemory &page_tables);

  void reset(const PhysMemory &initial);
  void set_privilege(const Privilege &privilege) { privilege_ = privilege; }
  const Privilege &privilege() const { return privilege_; }

  // Without permissions only the leaf is needed, as for a look at memory outside the program
  Translation translate(uint64_t addr, bool write, bool permissions = true) const;
  // Expectation against the current memory, with no change to it
  Expectation expect(const MemAccess &access) const;
  // Expectation, then the access's memory effect when it raises nothing
  Expectation commit(const MemAccess &access);

  // Architectural effect as the trace shows it, byte by byte, also for an access that crosses a
  // doubleword (the core emulates those with byte accesses). Returns the value rd receives and
  // throws std::runtime_error when a byte has no translation
  uint64_t read_value(const MemAccess &access) const;
  uint64_t apply(const MemAccess &access);

  const PhysMemory &memory() const { return memory_; }
  // A write to memory outside the program, such as a PTE that a trap handler repairs
  void write_physical(uint64_t pa, unsigned size, uint64_t value) { memory_.write(pa, size, value); }
  const std::vector<NcAccess> &io_accesses() const { return io_; }
  uint64_t committed() const { return committed_; }
  // Reads of the device FIFO committed so far, each of which pops one entry
  uint64_t fifo_pops() const { return fifo_pops_; }
  bool reads_fifo(const MemAccess &access) const;

 private:
  Pma pma_;
  const PhysMemory &page_tables_;
  PhysMemory memory_;
  Privilege privilege_;
  std::vector<NcAccess> io_;
  uint64_t committed_ = 0;
  uint64_t fifo_pops_ = 0;
};

// Writes the program's segments through the page mapping: PA = translate(VA)
void load_segments(PhysMemory &memory, const Program &program, const RefModel &mapping);

}  // namespace gl

#endif
