// Transaction-level model of the LSU
#include "ref_model.h"

#include <cinttypes>
#include <cstdio>
#include <stdexcept>

#include "io_device.h"

namespace gl {

namespace {

std::string hex(uint64_t value) {
  char text[24];
  std::snprintf(text, sizeof text, "0x%" PRIx64, value);
  return text;
}

bool sign_extended_from(uint64_t addr, unsigned bit) {
  uint64_t upper = addr >> bit;
  uint64_t ones = ~uint64_t{0} >> bit;
  return upper == 0 || upper == ones;
}

}  // namespace

MemAccess access_of(const TraceRecord &record) {
  MemAccess access;
  switch (record.cls) {
    case InstClass::load: access.kind = AccessKind::load; break;
    case InstClass::store: access.kind = AccessKind::store; break;
    case InstClass::amo: access.kind = AccessKind::amo; break;
    case InstClass::lr: access.kind = AccessKind::lr; break;
    case InstClass::sc: access.kind = AccessKind::sc; break;
    default: throw std::invalid_argument("record at " + hex(record.pc) + " is not a memory access");
  }
  access.addr = record.addr;
  access.size = record.size;
  access.sign = record.sign;
  access.data = record.store_data;
  access.amo = record.amo;
  access.sc_success = record.sc_success;
  return access;
}

RefModel::RefModel(const Pma &pma, const PhysMemory &initial, const PhysMemory &page_tables)
    : pma_(pma), page_tables_(page_tables), memory_(initial) {}

void RefModel::reset(const PhysMemory &initial) {
  memory_ = initial;
  io_.clear();
  committed_ = 0;
  fifo_pops_ = 0;
}

bool RefModel::reads_fifo(const MemAccess &access) const {
  if (access.kind != AccessKind::load || (access.addr % 8) + access.size > 8) return false;
  Translation translation = translate(access.addr, false);
  return translation.cause == CAUSE_NONE && translation.region == Pma::Kind::io && is_fifo(translation.pa);
}

Translation RefModel::translate(uint64_t addr, bool write, bool permissions) const {
  Translation result;
  uint8_t page_fault = write ? CAUSE_ST_PAGE : CAUSE_LD_PAGE;
  uint8_t access_fault = write ? CAUSE_ST_ACCESS : CAUSE_LD_ACCESS;
  SatpMode mode = satp_mode(privilege_.satp);
  bool translated = privilege_.priv != 3 && (mode == SatpMode::sv39 || mode == SatpMode::sv48);

  if (!translated) {
    result.pa = addr & PA_MASK;
    if (addr >> 48) {
      result.cause = access_fault;
      return result;
    }
  } else {
    if (!sign_extended_from(addr, mode == SatpMode::sv39 ? 38 : 47)) {
      result.cause = page_fault;
      return result;
    }
    WalkResult leaf = walk(page_tables_, pma_, privilege_.satp, (addr >> PAGE_SHIFT) & ((uint64_t{1} << 36) - 1));
    if (leaf.access_fault) {
      result.cause = access_fault;
      return result;
    }
    if (leaf.page_fault) {
      result.cause = page_fault;
      return result;
    }
    uint8_t perm = leaf.perm;
    bool user_page = perm & PTE_U;
    bool allowed = true;
    if (privilege_.priv == 0 && !user_page) allowed = false;
    if (privilege_.priv == 1 && user_page && !privilege_.sum) allowed = false;
    if (!(perm & PTE_A)) allowed = false;
    if (write) {
      if (!(perm & PTE_W) || !(perm & PTE_D)) allowed = false;
    } else if (!(perm & PTE_R) && !((perm & PTE_X) && privilege_.mxr)) {
      allowed = false;
    }
    if (!allowed && permissions) {
      result.cause = page_fault;
      return result;
    }
    result.pa = leaf.pa(addr);
  }

  result.region = pma_.kind(result.pa);
  if (result.region == Pma::Kind::none) result.cause = access_fault;
  return result;
}

Expectation RefModel::expect(const MemAccess &access) const {
  Expectation result;
  bool store_like = access.kind == AccessKind::store || access.kind == AccessKind::sc || access.kind == AccessKind::amo;
  bool atomic = access.kind == AccessKind::amo || access.kind == AccessKind::lr || access.kind == AccessKind::sc;
  result.tval = access.addr;
  result.has_value = access.kind != AccessKind::store;

  // Doubleword crossing first; atomics must also be naturally aligned
  bool crosses = (access.addr % 8) + access.size > 8;
  if (crosses || (atomic && access.addr % access.size != 0)) {
    result.exception = true;
    result.cause = store_like ? CAUSE_ST_MISALIGNED : CAUSE_LD_MISALIGNED;
    return result;
  }

  Translation translation = translate(access.addr, store_like);
  if (translation.cause == CAUSE_NONE && access.kind == AccessKind::amo) {
    // An AMO also needs read permission; its fault is still a store/AMO fault
    Translation read = translate(access.addr, false);
    if (read.cause != CAUSE_NONE) translation.cause = read.cause == CAUSE_LD_PAGE ? CAUSE_ST_PAGE : CAUSE_ST_ACCESS;
  }
  if (translation.cause != CAUSE_NONE) {
    result.exception = true;
    result.cause = translation.cause;
    return result;
  }
  result.pa = translation.pa;
  result.io = translation.region == Pma::Kind::io;
  if (result.io && atomic) {
    result.exception = true;
    result.cause = CAUSE_ST_ACCESS;
    if (access.kind == AccessKind::lr) result.cause = CAUSE_LD_ACCESS;
    return result;
  }

  uint64_t raw = memory_.read(result.pa, access.size);
  if (access.kind == AccessKind::load && result.io && is_fifo(result.pa))
    raw = extend(fifo_entry(fifo_pops_) >> (8 * (result.pa % 8)), access.size, false);
  switch (access.kind) {
    case AccessKind::load:
      result.value = extend(raw, access.size, access.sign);
      result.fill_error_fault_allowed = !result.io;
      break;
    case AccessKind::lr:
      result.value = extend(raw, access.size, true);
      result.fill_error_fault_allowed = true;
      break;
    case AccessKind::amo:
      result.value = extend(raw, access.size, true);
      break;
    case AccessKind::sc:
      result.value = access.sc_success ? 0 : 1;
      break;
    case AccessKind::store:
      break;
  }
  return result;
}

Expectation RefModel::commit(const MemAccess &access) {
  Expectation result = expect(access);
  if (result.exception) return result;
  committed_++;

  if (result.io && access.kind == AccessKind::load && is_fifo(result.pa)) fifo_pops_++;
  if (result.io) {
    NcAccess io;
    io.write = access.writes();
    io.addr = result.pa;
    io.size = access.size;
    if (io.write) {
      io.data = access.data;
      io.mask = uint8_t(((1u << access.size) - 1u) << (result.pa % 8));
    }
    io_.push_back(io);
  }

  if (!access.writes()) return result;
  uint64_t value = access.data;
  if (access.kind == AccessKind::amo) value = amo_result(access.amo, access.size, memory_.read(result.pa, access.size), access.data);
  memory_.write(result.pa, access.size, value);
  return result;
}

uint64_t RefModel::read_value(const MemAccess &access) const {
  if (reads_fifo(access)) {
    uint64_t offset = translate(access.addr, false).pa % 8;
    return extend(fifo_entry(fifo_pops_) >> (8 * offset), access.size, access.sign);
  }
  uint64_t raw = 0;
  for (unsigned i = 0; i < access.size; i++) {
    Translation translation = translate(access.addr + i, false);
    if (translation.cause != CAUSE_NONE)
      throw std::runtime_error("reference model: no translation for " + hex(access.addr + i));
    raw |= uint64_t{memory_.byte(translation.pa)} << (8 * i);
  }
  bool sign = access.kind == AccessKind::load ? access.sign : true;
  if (access.kind == AccessKind::sc) return access.sc_success ? 0 : 1;
  return extend(raw, access.size, sign);
}

uint64_t RefModel::apply(const MemAccess &access) {
  uint64_t value = access.kind == AccessKind::store ? 0 : read_value(access);
  committed_++;
  if (reads_fifo(access)) fifo_pops_++;
  bool crosses = (access.addr % 8) + access.size > 8;
  if (!crosses) {
    Translation translation = translate(access.addr, access.writes());
    if (translation.region == Pma::Kind::io && translation.cause == CAUSE_NONE) {
      NcAccess io;
      io.write = access.writes();
      io.addr = translation.pa;
      io.size = access.size;
      if (io.write) {
        io.data = access.data;
        io.mask = uint8_t(((1u << access.size) - 1u) << (translation.pa % 8));
      }
      io_.push_back(io);
    }
  }
  if (!access.writes()) return value;

  uint64_t raw = access.data;
  if (access.kind == AccessKind::amo) {
    uint64_t old_raw = 0;
    for (unsigned i = 0; i < access.size; i++) {
      Translation translation = translate(access.addr + i, false);
      old_raw |= uint64_t{memory_.byte(translation.pa)} << (8 * i);
    }
    raw = amo_result(access.amo, access.size, old_raw, access.data);
  }
  for (unsigned i = 0; i < access.size; i++) {
    Translation translation = translate(access.addr + i, true);
    if (translation.cause != CAUSE_NONE)
      throw std::runtime_error("reference model: no write translation for " + hex(access.addr + i));
    memory_.set_byte(translation.pa, uint8_t(raw >> (8 * i)));
  }
  return value;
}

void load_segments(PhysMemory &memory, const Program &program, const RefModel &mapping) {
  for (const Segment &segment : program.segments) {
    uint64_t page_pa = 0;
    uint64_t page_va = ~uint64_t{0};
    for (uint64_t i = 0; i < segment.memsz; i++) {
      uint64_t va = segment.vaddr + i;
      if ((va >> PAGE_SHIFT) != page_va) {
        page_va = va >> PAGE_SHIFT;
        Translation translation = mapping.translate(va, false);
        if (translation.cause != CAUSE_NONE || translation.region == Pma::Kind::none)
          throw std::invalid_argument("segment byte " + hex(va) + " has no memory or I/O mapping");
        page_pa = translation.pa - (va & 0xfff);
      }
      memory.set_byte(page_pa + (va & 0xfff), segment.bytes[i]);
    }
  }
}

}  // namespace gl
