// Commit trace of a test program, read from its ELF and its QEMU CPU-state log
#ifndef GL_TRACE_H
#define GL_TRACE_H

#include <array>
#include <cstdint>
#include <map>
#include <stdexcept>
#include <string>
#include <unordered_map>
#include <vector>

namespace gl {

// Any file the reader cannot take whole; the message names file and line
class TraceError : public std::runtime_error {
 public:
  using std::runtime_error::runtime_error;
};

enum class InstClass : uint8_t {
  other,
  load,
  store,
  amo,
  lr,
  sc,
  fence,
  fence_i,
  ecall
};

enum class AmoOp : uint8_t {
  none,
  swap,
  add,
  bit_xor,
  bit_and,
  bit_or,
  min,
  max,
  minu,
  maxu
};

const char *class_name(InstClass cls);
const char *amo_name(AmoOp op);

// One committed instruction
//
// | field            | meaning                                              |
// |------------------|------------------------------------------------------|
// | pc, insn         | address and 32-bit word (from the ELF)               |
// | cls, amo         | class, AMO operation (none unless cls is amo)        |
// | rd, rs1, rs2     | register numbers, valid where the flags below say so |
// | imm              | sign-extended immediate (fence: bits 31:20)          |
// | size, sign       | access bytes (0: no access), load sign-extends       |
// | aq, rl           | ordering bits of an AMO, LR or SC                    |
// | addr             | effective address, rs1 + imm                         |
// | rs1_value        | rs1 before the instruction                           |
// | rs2_value        | rs2 before the instruction                           |
// | store_data       | rs2 cut to the access size (store, SC, AMO operand)  |
// | rd_value         | rd after the instruction (load: the extended value)  |
// | rd_value_known   | false for rd = x0 and for the final ecall            |
// | sc_success       | SC wrote memory (rd_value = 0)                       |
// | next_pc          | pc of the following record (0 after the last)        |
struct TraceRecord {
  uint64_t pc = 0;
  uint32_t insn = 0;
  InstClass cls = InstClass::other;
  AmoOp amo = AmoOp::none;
  uint8_t rd = 0;
  uint8_t rs1 = 0;
  uint8_t rs2 = 0;
  bool writes_rd = false;
  bool reads_rs1 = false;
  bool reads_rs2 = false;
  int64_t imm = 0;
  uint8_t size = 0;
  bool sign = false;
  bool aq = false;
  bool rl = false;
  uint64_t addr = 0;
  uint64_t rs1_value = 0;
  uint64_t rs2_value = 0;
  uint64_t store_data = 0;
  uint64_t rd_value = 0;
  bool rd_value_known = false;
  bool sc_success = false;
  uint64_t next_pc = 0;

  bool is_memory() const { return size != 0; }
  bool reads_memory() const;
  bool writes_memory() const;
};

// Loadable segment, zero-filled past its file bytes
struct Segment {
  uint64_t vaddr = 0;
  uint64_t memsz = 0;
  bool executable = false;
  bool writable = false;
  std::vector<uint8_t> bytes;  // memsz bytes
};

// Sparse byte memory in 4 KiB pages; an access outside a mapped page throws
class MemoryImage {
 public:
  static constexpr uint64_t PAGE_BYTES = 4096;

  void map(uint64_t base, uint64_t size);
  bool contains(uint64_t addr, unsigned size) const;
  uint8_t byte(uint64_t addr) const;
  void set_byte(uint64_t addr, uint8_t value);
  uint64_t read(uint64_t addr, unsigned size) const;
  void write(uint64_t addr, unsigned size, uint64_t value);
  std::vector<uint64_t> pages() const;
  bool operator==(const MemoryImage &other) const { return pages_ == other.pages_; }

 private:
  using Page = std::array<uint8_t, PAGE_BYTES>;
  std::unordered_map<uint64_t, Page> pages_;
};

struct Program {
  std::string name;
  std::string elf_path;
  std::string log_path;
  uint64_t entry = 0;
  std::vector<Segment> segments;
  std::map<std::string, uint64_t> symbols;
  std::vector<TraceRecord> trace;
  uint64_t exit_status = 0;

  MemoryImage initial_image() const;
  MemoryImage final_image() const;
  uint64_t symbol(const std::string &label) const;
};

// ELF and log together; throws TraceError on anything it cannot parse
Program load_program(const std::string &elf_path, const std::string &log_path);

// ELF alone (segments, symbols, entry), for a run without a trace
Program load_elf(const std::string &elf_path);

// Fields that follow from the word alone; throws on an unknown encoding
TraceRecord decode(uint64_t pc, uint32_t insn);

uint64_t extend(uint64_t raw, unsigned size, bool sign);

// Value an AMO writes back, both operands raw at the access size
uint64_t amo_result(AmoOp op, unsigned size, uint64_t old_raw, uint64_t operand);

// Applies a record's memory write (store, AMO, successful SC) to an image
void apply_write(MemoryImage &memory, const TraceRecord &record);

}  // namespace gl

#endif
