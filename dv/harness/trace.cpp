// Commit-trace reader
#include "trace.h"

#include <elf.h>

#include <cstring>
#include <fstream>
#include <sstream>

namespace gl {

namespace {

constexpr unsigned REGISTER_COUNT = 32;
constexpr unsigned REGISTERS_PER_LINE = 4;
constexpr uint64_t EXIT_SYSCALL = 93;
constexpr unsigned REG_A0 = 10;
constexpr unsigned REG_A7 = 17;

// Major opcodes
constexpr uint32_t OP_LOAD = 0x03;
constexpr uint32_t OP_MISC_MEM = 0x0f;
constexpr uint32_t OP_IMM = 0x13;
constexpr uint32_t OP_AUIPC = 0x17;
constexpr uint32_t OP_IMM_32 = 0x1b;
constexpr uint32_t OP_STORE = 0x23;
constexpr uint32_t OP_AMO = 0x2f;
constexpr uint32_t OP_OP = 0x33;
constexpr uint32_t OP_LUI = 0x37;
constexpr uint32_t OP_OP_32 = 0x3b;
constexpr uint32_t OP_BRANCH = 0x63;
constexpr uint32_t OP_JALR = 0x67;
constexpr uint32_t OP_JAL = 0x6f;
constexpr uint32_t OP_SYSTEM = 0x73;

[[noreturn]] void fail(const std::string &file, size_t line, const std::string &what) {
  std::ostringstream message;
  message << file;
  if (line != 0) message << ":" << line;
  message << ": " << what;
  throw TraceError(message.str());
}

std::string hex(uint64_t value) {
  std::ostringstream text;
  text << "0x" << std::hex << value;
  return text.str();
}

uint32_t bits(uint32_t word, unsigned high, unsigned low) {
  return (word >> low) & ((1u << (high - low + 1)) - 1);
}

int64_t sign_extend(uint64_t value, unsigned width) {
  uint64_t shift = 64 - width;
  return static_cast<int64_t>(value << shift) >> shift;
}

int64_t imm_i(uint32_t w) { return sign_extend(bits(w, 31, 20), 12); }
int64_t imm_s(uint32_t w) { return sign_extend((bits(w, 31, 25) << 5) | bits(w, 11, 7), 12); }
int64_t imm_b(uint32_t w) {
  uint32_t value = (bits(w, 31, 31) << 12) | (bits(w, 7, 7) << 11) | (bits(w, 30, 25) << 5) |
                   (bits(w, 11, 8) << 1);
  return sign_extend(value, 13);
}
int64_t imm_u(uint32_t w) { return sign_extend(w & 0xfffff000u, 32); }
int64_t imm_j(uint32_t w) {
  uint32_t value = (bits(w, 31, 31) << 20) | (bits(w, 19, 12) << 12) | (bits(w, 20, 20) << 11) |
                   (bits(w, 30, 21) << 1);
  return sign_extend(value, 21);
}

uint64_t size_mask(unsigned size) { return size >= 8 ? ~0ull : (1ull << (8 * size)) - 1; }

// Hex field of exactly the given digit count
bool parse_hex(const std::string &text, size_t pos, size_t digits, uint64_t &value) {
  if (pos + digits > text.size()) return false;
  value = 0;
  for (size_t i = 0; i < digits; i++) {
    char c = text[pos + i];
    unsigned digit;
    if (c >= '0' && c <= '9')
      digit = c - '0';
    else if (c >= 'a' && c <= 'f')
      digit = c - 'a' + 10;
    else if (c >= 'A' && c <= 'F')
      digit = c - 'A' + 10;
    else
      return false;
    value = (value << 4) | digit;
  }
  return true;
}

size_t skip_spaces(const std::string &text, size_t pos) {
  while (pos < text.size() && text[pos] == ' ') pos++;
  return pos;
}

struct CpuState {
  uint64_t pc = 0;
  std::array<uint64_t, REGISTER_COUNT> x{};
  size_t line = 0;
};

// Register line: " x0/zero  0000000000000000 x1/ra    0000000000000000 ..."
void parse_register_line(const std::string &file, size_t line_number, const std::string &line,
                         unsigned first, CpuState &state) {
  size_t pos = 0;
  for (unsigned i = 0; i < REGISTERS_PER_LINE; i++) {
    unsigned index = first + i;
    pos = skip_spaces(line, pos);
    std::string prefix = "x" + std::to_string(index) + "/";
    if (line.compare(pos, prefix.size(), prefix) != 0)
      fail(file, line_number, "expected register x" + std::to_string(index) + ": " + line);
    pos += prefix.size();
    while (pos < line.size() && line[pos] != ' ') pos++;
    pos = skip_spaces(line, pos);
    uint64_t value;
    if (!parse_hex(line, pos, 16, value))
      fail(file, line_number, "bad value of x" + std::to_string(index) + ": " + line);
    pos += 16;
    state.x[index] = value;
  }
  if (skip_spaces(line, pos) != line.size())
    fail(file, line_number, "trailing text on register line: " + line);
}

// in_asm line: "0x0000000000010000:  c4c18113          addi ..."
bool parse_asm_line(const std::string &line, uint64_t &pc, uint32_t &word) {
  if (line.compare(0, 2, "0x") != 0) return false;
  size_t colon = line.find(':');
  if (colon == std::string::npos || colon < 3 || colon > 18) return false;
  if (!parse_hex(line, 2, colon - 2, pc)) return false;
  size_t pos = skip_spaces(line, colon + 1);
  uint64_t value;
  if (!parse_hex(line, pos, 8, value)) return false;
  if (pos + 8 < line.size() && line[pos + 8] != ' ') return false;
  word = static_cast<uint32_t>(value);
  return true;
}

class ElfFile {
 public:
  explicit ElfFile(const std::string &path) : path_(path) {
    std::ifstream in(path, std::ios::binary);
    if (!in) fail(path, 0, "cannot open ELF file");
    bytes_.assign(std::istreambuf_iterator<char>(in), std::istreambuf_iterator<char>());
  }

  template <typename T>
  T at(uint64_t offset) const {
    if (offset + sizeof(T) > bytes_.size()) fail(path_, 0, "truncated ELF file");
    T value;
    std::memcpy(&value, bytes_.data() + offset, sizeof(T));
    return value;
  }

  const uint8_t *data(uint64_t offset, uint64_t length) const {
    if (offset + length > bytes_.size()) fail(path_, 0, "truncated ELF file");
    return reinterpret_cast<const uint8_t *>(bytes_.data()) + offset;
  }

 private:
  std::string path_;
  std::vector<char> bytes_;
};

std::string base_name(const std::string &path) {
  size_t slash = path.find_last_of('/');
  std::string name = slash == std::string::npos ? path : path.substr(slash + 1);
  size_t dot = name.rfind('.');
  return dot == std::string::npos ? name : name.substr(0, dot);
}

const Segment *segment_of(const Program &program, uint64_t addr, unsigned size) {
  for (const Segment &segment : program.segments)
    if (addr >= segment.vaddr && addr + size <= segment.vaddr + segment.memsz) return &segment;
  return nullptr;
}

uint32_t fetch(const Program &program, uint64_t pc, const std::string &file, size_t line) {
  const Segment *segment = segment_of(program, pc, 4);
  if (segment == nullptr || !segment->executable)
    fail(file, line, "pc " + hex(pc) + " is outside the executable segments");
  uint32_t word;
  std::memcpy(&word, segment->bytes.data() + (pc - segment->vaddr), 4);
  return word;
}

// Next pc the instruction allows; 0 when any pc is allowed
bool next_pc_legal(const TraceRecord &record, uint64_t next_pc) {
  uint32_t opcode = record.insn & 0x7f;
  switch (opcode) {
    case OP_BRANCH:
      return next_pc == record.pc + 4 || next_pc == record.pc + record.imm;
    case OP_JAL:
      return next_pc == record.pc + record.imm;
    case OP_JALR:
      return next_pc == ((record.rs1_value + record.imm) & ~1ull);
    default:
      return next_pc == record.pc + 4;
  }
}

void fill_from_states(TraceRecord &record, const CpuState &before) {
  record.rs1_value = before.x[record.rs1];
  record.rs2_value = before.x[record.rs2];
  if (record.is_memory()) {
    record.addr = before.x[record.rs1] + record.imm;
    record.store_data = record.writes_memory() ? before.x[record.rs2] & size_mask(record.size) : 0;
  }
}

void finish_record(TraceRecord &record, const CpuState &before, const CpuState &after,
                   const std::string &file) {
  record.next_pc = after.pc;
  if (record.writes_rd) {
    record.rd_value = after.x[record.rd];
    record.rd_value_known = true;
  }

  // Registers other than rd keep their values, and control flow is consistent
  for (unsigned r = 1; r < REGISTER_COUNT; r++) {
    if (before.x[r] == after.x[r]) continue;
    if (record.writes_rd && r == record.rd) continue;
    if (record.cls == InstClass::ecall && r == REG_A0) continue;
    fail(file, after.line,
         "x" + std::to_string(r) + " changed across the instruction at " + hex(record.pc));
  }
  if (!next_pc_legal(record, after.pc))
    fail(file, after.line, "pc " + hex(after.pc) + " cannot follow the instruction at " +
                               hex(record.pc));

  if (record.cls == InstClass::sc) {
    if (!record.writes_rd)
      fail(file, after.line, "SC with rd x0 at " + hex(record.pc) + ": its outcome is not in the log");
    if (record.rd_value > 1)
      fail(file, after.line, "SC result " + hex(record.rd_value) + " at " + hex(record.pc));
    record.sc_success = record.rd_value == 0;
  }
}

}  // namespace

const char *class_name(InstClass cls) {
  switch (cls) {
    case InstClass::other: return "other";
    case InstClass::load: return "load";
    case InstClass::store: return "store";
    case InstClass::amo: return "amo";
    case InstClass::lr: return "lr";
    case InstClass::sc: return "sc";
    case InstClass::fence: return "fence";
    case InstClass::fence_i: return "fence.i";
    case InstClass::ecall: return "ecall";
  }
  return "?";
}

const char *amo_name(AmoOp op) {
  switch (op) {
    case AmoOp::none: return "none";
    case AmoOp::swap: return "swap";
    case AmoOp::add: return "add";
    case AmoOp::bit_xor: return "xor";
    case AmoOp::bit_and: return "and";
    case AmoOp::bit_or: return "or";
    case AmoOp::min: return "min";
    case AmoOp::max: return "max";
    case AmoOp::minu: return "minu";
    case AmoOp::maxu: return "maxu";
  }
  return "?";
}

bool TraceRecord::reads_memory() const {
  return cls == InstClass::load || cls == InstClass::amo || cls == InstClass::lr;
}

bool TraceRecord::writes_memory() const {
  return cls == InstClass::store || cls == InstClass::amo || cls == InstClass::sc;
}

// Memory image

void MemoryImage::map(uint64_t base, uint64_t size) {
  if (size == 0) return;
  for (uint64_t page = base / PAGE_BYTES; page <= (base + size - 1) / PAGE_BYTES; page++)
    pages_.try_emplace(page, Page{});
}

bool MemoryImage::contains(uint64_t addr, unsigned size) const {
  for (unsigned i = 0; i < size; i++)
    if (pages_.count((addr + i) / PAGE_BYTES) == 0) return false;
  return true;
}

uint8_t MemoryImage::byte(uint64_t addr) const {
  auto page = pages_.find(addr / PAGE_BYTES);
  if (page == pages_.end()) throw TraceError("read of unmapped address " + hex(addr));
  return page->second[addr % PAGE_BYTES];
}

void MemoryImage::set_byte(uint64_t addr, uint8_t value) {
  auto page = pages_.find(addr / PAGE_BYTES);
  if (page == pages_.end()) throw TraceError("write of unmapped address " + hex(addr));
  page->second[addr % PAGE_BYTES] = value;
}

uint64_t MemoryImage::read(uint64_t addr, unsigned size) const {
  uint64_t value = 0;
  for (unsigned i = 0; i < size; i++) value |= static_cast<uint64_t>(byte(addr + i)) << (8 * i);
  return value;
}

void MemoryImage::write(uint64_t addr, unsigned size, uint64_t value) {
  for (unsigned i = 0; i < size; i++) set_byte(addr + i, static_cast<uint8_t>(value >> (8 * i)));
}

std::vector<uint64_t> MemoryImage::pages() const {
  std::vector<uint64_t> list;
  for (const auto &entry : pages_) list.push_back(entry.first * PAGE_BYTES);
  return list;
}

// Decode

TraceRecord decode(uint64_t pc, uint32_t insn) {
  TraceRecord r;
  r.pc = pc;
  r.insn = insn;
  r.rd = bits(insn, 11, 7);
  r.rs1 = bits(insn, 19, 15);
  r.rs2 = bits(insn, 24, 20);
  uint32_t opcode = bits(insn, 6, 0);
  uint32_t funct3 = bits(insn, 14, 12);
  uint32_t funct7 = bits(insn, 31, 25);
  bool rd_used = false, rs1_used = false, rs2_used = false;
  auto bad = [&]() { throw TraceError("unknown instruction " + hex(insn) + " at " + hex(pc)); };

  switch (opcode) {
    case OP_LOAD: {
      static const uint8_t sizes[8] = {1, 2, 4, 8, 1, 2, 4, 0};
      if (sizes[funct3] == 0) bad();
      r.cls = InstClass::load;
      r.size = sizes[funct3];
      r.sign = funct3 < 4 && funct3 != 3;
      r.imm = imm_i(insn);
      rd_used = rs1_used = true;
      break;
    }
    case OP_STORE:
      if (funct3 > 3) bad();
      r.cls = InstClass::store;
      r.size = 1u << funct3;
      r.imm = imm_s(insn);
      rs1_used = rs2_used = true;
      break;
    case OP_AMO: {
      if (funct3 != 2 && funct3 != 3) bad();
      r.size = funct3 == 2 ? 4 : 8;
      r.sign = true;
      r.aq = bits(insn, 26, 26);
      r.rl = bits(insn, 25, 25);
      rd_used = rs1_used = rs2_used = true;
      switch (bits(insn, 31, 27)) {
        case 0x02:
          if (r.rs2 != 0) bad();
          r.cls = InstClass::lr;
          rs2_used = false;
          break;
        case 0x03: r.cls = InstClass::sc; break;
        case 0x01: r.cls = InstClass::amo; r.amo = AmoOp::swap; break;
        case 0x00: r.cls = InstClass::amo; r.amo = AmoOp::add; break;
        case 0x04: r.cls = InstClass::amo; r.amo = AmoOp::bit_xor; break;
        case 0x0c: r.cls = InstClass::amo; r.amo = AmoOp::bit_and; break;
        case 0x08: r.cls = InstClass::amo; r.amo = AmoOp::bit_or; break;
        case 0x10: r.cls = InstClass::amo; r.amo = AmoOp::min; break;
        case 0x14: r.cls = InstClass::amo; r.amo = AmoOp::max; break;
        case 0x18: r.cls = InstClass::amo; r.amo = AmoOp::minu; break;
        case 0x1c: r.cls = InstClass::amo; r.amo = AmoOp::maxu; break;
        default: bad();
      }
      break;
    }
    case OP_MISC_MEM:
      if (funct3 == 0)
        r.cls = InstClass::fence;
      else if (funct3 == 1)
        r.cls = InstClass::fence_i;
      else
        bad();
      r.imm = bits(insn, 31, 20);
      break;
    case OP_SYSTEM:
      if (funct3 == 0) {
        if (insn != 0x00000073) bad();
        r.cls = InstClass::ecall;
      } else if (funct3 == 4) {
        bad();
      } else {
        // CSR access; the immediate forms carry uimm in rs1
        r.imm = bits(insn, 31, 20);
        rd_used = true;
        rs1_used = funct3 < 4;
      }
      break;
    case OP_IMM:
    case OP_IMM_32:
      r.imm = imm_i(insn);
      rd_used = rs1_used = true;
      break;
    case OP_OP:
    case OP_OP_32:
      if (funct7 != 0x00 && funct7 != 0x20 && funct7 != 0x01) bad();
      rd_used = rs1_used = rs2_used = true;
      break;
    case OP_LUI:
    case OP_AUIPC:
      r.imm = imm_u(insn);
      rd_used = true;
      break;
    case OP_JAL:
      r.imm = imm_j(insn);
      rd_used = true;
      break;
    case OP_JALR:
      if (funct3 != 0) bad();
      r.imm = imm_i(insn);
      rd_used = rs1_used = true;
      break;
    case OP_BRANCH:
      if (funct3 == 2 || funct3 == 3) bad();
      r.imm = imm_b(insn);
      rs1_used = rs2_used = true;
      break;
    default:
      bad();
  }

  if (!rd_used) r.rd = 0;
  if (!rs1_used) r.rs1 = 0;
  if (!rs2_used) r.rs2 = 0;
  r.writes_rd = rd_used && r.rd != 0;
  r.reads_rs1 = rs1_used;
  r.reads_rs2 = rs2_used;
  return r;
}

uint64_t extend(uint64_t raw, unsigned size, bool sign) {
  raw &= size_mask(size);
  return sign && size < 8 ? static_cast<uint64_t>(sign_extend(raw, 8 * size)) : raw;
}

uint64_t amo_result(AmoOp op, unsigned size, uint64_t old_raw, uint64_t operand) {
  uint64_t a = extend(old_raw, size, true);
  uint64_t b = extend(operand, size, true);
  uint64_t ua = extend(old_raw, size, false);
  uint64_t ub = extend(operand, size, false);
  uint64_t result = 0;
  switch (op) {
    case AmoOp::swap: result = b; break;
    case AmoOp::add: result = a + b; break;
    case AmoOp::bit_xor: result = a ^ b; break;
    case AmoOp::bit_and: result = a & b; break;
    case AmoOp::bit_or: result = a | b; break;
    case AmoOp::min: result = static_cast<int64_t>(a) < static_cast<int64_t>(b) ? a : b; break;
    case AmoOp::max: result = static_cast<int64_t>(a) > static_cast<int64_t>(b) ? a : b; break;
    case AmoOp::minu: result = ua < ub ? ua : ub; break;
    case AmoOp::maxu: result = ua > ub ? ua : ub; break;
    case AmoOp::none: throw TraceError("amo_result without an AMO operation");
  }
  return result & size_mask(size);
}

void apply_write(MemoryImage &memory, const TraceRecord &record) {
  switch (record.cls) {
    case InstClass::store:
      memory.write(record.addr, record.size, record.store_data);
      break;
    case InstClass::sc:
      if (record.sc_success) memory.write(record.addr, record.size, record.store_data);
      break;
    case InstClass::amo: {
      uint64_t old_raw = memory.read(record.addr, record.size);
      memory.write(record.addr, record.size,
                   amo_result(record.amo, record.size, old_raw, record.store_data));
      break;
    }
    default:
      break;
  }
}

// Program

MemoryImage Program::initial_image() const {
  MemoryImage image;
  for (const Segment &segment : segments) {
    image.map(segment.vaddr, segment.memsz);
    for (uint64_t i = 0; i < segment.memsz; i++)
      image.set_byte(segment.vaddr + i, segment.bytes[i]);
  }
  return image;
}

MemoryImage Program::final_image() const {
  MemoryImage image = initial_image();
  for (const TraceRecord &record : trace) apply_write(image, record);
  return image;
}

uint64_t Program::symbol(const std::string &label) const {
  auto entry = symbols.find(label);
  if (entry == symbols.end()) throw TraceError(elf_path + ": no symbol " + label);
  return entry->second;
}

Program load_elf(const std::string &elf_path) {
  Program program;
  program.name = base_name(elf_path);
  program.elf_path = elf_path;
  ElfFile elf(elf_path);

  auto header = elf.at<Elf64_Ehdr>(0);
  if (std::memcmp(header.e_ident, ELFMAG, SELFMAG) != 0 || header.e_ident[EI_CLASS] != ELFCLASS64 ||
      header.e_ident[EI_DATA] != ELFDATA2LSB || header.e_machine != EM_RISCV)
    fail(elf_path, 0, "not a little-endian RV64 ELF file");
  program.entry = header.e_entry;

  // Loadable segments
  for (unsigned i = 0; i < header.e_phnum; i++) {
    auto phdr = elf.at<Elf64_Phdr>(header.e_phoff + uint64_t{i} * header.e_phentsize);
    if (phdr.p_type != PT_LOAD || phdr.p_memsz == 0) continue;
    if (phdr.p_filesz > phdr.p_memsz) fail(elf_path, 0, "segment file size over memory size");
    Segment segment;
    segment.vaddr = phdr.p_vaddr;
    segment.memsz = phdr.p_memsz;
    segment.executable = phdr.p_flags & PF_X;
    segment.writable = phdr.p_flags & PF_W;
    segment.bytes.assign(segment.memsz, 0);
    const uint8_t *source = elf.data(phdr.p_offset, phdr.p_filesz);
    std::copy(source, source + phdr.p_filesz, segment.bytes.begin());
    program.segments.push_back(std::move(segment));
  }
  if (program.segments.empty()) fail(elf_path, 0, "no loadable segment");

  // Symbol table
  for (unsigned i = 0; i < header.e_shnum; i++) {
    auto shdr = elf.at<Elf64_Shdr>(header.e_shoff + uint64_t{i} * header.e_shentsize);
    if (shdr.sh_type != SHT_SYMTAB) continue;
    auto strtab = elf.at<Elf64_Shdr>(header.e_shoff + uint64_t{shdr.sh_link} * header.e_shentsize);
    for (uint64_t offset = 0; offset + sizeof(Elf64_Sym) <= shdr.sh_size; offset += sizeof(Elf64_Sym)) {
      auto symbol = elf.at<Elf64_Sym>(shdr.sh_offset + offset);
      if (symbol.st_name == 0) continue;
      const char *name = reinterpret_cast<const char *>(elf.data(strtab.sh_offset + symbol.st_name, 1));
      program.symbols.emplace(name, symbol.st_value);
    }
  }
  return program;
}

Program load_program(const std::string &elf_path, const std::string &log_path) {
  Program program = load_elf(elf_path);
  program.log_path = log_path;

  std::ifstream log(log_path);
  if (!log) fail(log_path, 0, "cannot open log");

  CpuState before, state;
  bool have_before = false;
  TraceRecord pending;
  std::string line;
  size_t line_number = 0;

  auto next_line = [&]() {
    if (!std::getline(log, line)) fail(log_path, line_number, "log ends inside a CPU state");
    line_number++;
  };

  while (std::getline(log, line)) {
    line_number++;
    if (line.empty() || line == "----------------" || line.compare(0, 3, "IN:") == 0) continue;

    uint64_t asm_pc;
    uint32_t asm_word;
    if (parse_asm_line(line, asm_pc, asm_word)) {
      uint32_t word = fetch(program, asm_pc, log_path, line_number);
      if (word != asm_word)
        fail(log_path, line_number, "in_asm word " + hex(asm_word) + " differs from ELF word " +
                                        hex(word) + " at " + hex(asm_pc));
      continue;
    }

    if (line.compare(0, 4, " pc ") != 0) fail(log_path, line_number, "cannot parse: " + line);

    // CPU state: pc line then eight lines of four registers
    state = CpuState{};
    state.line = line_number;
    size_t pos = skip_spaces(line, 3);
    if (!parse_hex(line, pos, 16, state.pc) || skip_spaces(line, pos + 16) != line.size())
      fail(log_path, line_number, "bad pc line: " + line);
    for (unsigned first = 0; first < REGISTER_COUNT; first += REGISTERS_PER_LINE) {
      next_line();
      parse_register_line(log_path, line_number, line, first, state);
    }
    if (state.x[0] != 0) fail(log_path, line_number, "x0 is not zero");

    if (have_before) {
      if (pending.cls == InstClass::ecall && before.x[REG_A7] == EXIT_SYSCALL)
        fail(log_path, state.line, "state after the exit ecall");
      finish_record(pending, before, state, log_path);
      program.trace.push_back(pending);
    }

    try {
      pending = decode(state.pc, fetch(program, state.pc, log_path, state.line));
    } catch (const TraceError &error) {
      fail(log_path, state.line, error.what());
    }
    fill_from_states(pending, state);
    before = state;
    have_before = true;
  }

  if (!have_before) fail(log_path, line_number, "no CPU state in log");
  if (pending.cls != InstClass::ecall || before.x[REG_A7] != EXIT_SYSCALL)
    fail(log_path, before.line, "log does not end with the exit ecall");
  program.trace.push_back(pending);
  program.exit_status = before.x[REG_A0];
  return program;
}

}  // namespace gl
