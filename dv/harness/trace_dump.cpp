// Prints a program's trace summary and first records, and checks load values
#include <cinttypes>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <string>

#include "trace.h"

namespace {

struct Counts {
  uint64_t instructions = 0;
  uint64_t loads = 0;
  uint64_t stores = 0;
  uint64_t amos = 0;
  uint64_t lrs = 0;
  uint64_t scs = 0;
  uint64_t sc_failures = 0;
  uint64_t fences = 0;
  uint64_t misaligned = 0;
  uint64_t doubleword_crossing = 0;
};

Counts count(const gl::Program &program) {
  Counts counts;
  for (const gl::TraceRecord &r : program.trace) {
    counts.instructions++;
    switch (r.cls) {
      case gl::InstClass::load: counts.loads++; break;
      case gl::InstClass::store: counts.stores++; break;
      case gl::InstClass::amo: counts.amos++; break;
      case gl::InstClass::lr: counts.lrs++; break;
      case gl::InstClass::sc:
        counts.scs++;
        if (!r.sc_success) counts.sc_failures++;
        break;
      case gl::InstClass::fence:
      case gl::InstClass::fence_i: counts.fences++; break;
      default: break;
    }
    if (r.is_memory() && r.addr % r.size != 0) counts.misaligned++;
    if (r.is_memory() && (r.addr % 8) + r.size > 8) counts.doubleword_crossing++;
  }
  return counts;
}

void print_record(size_t index, const gl::TraceRecord &r) {
  std::printf("%8zu %08" PRIx64 " %08x %-7s", index, r.pc, r.insn, gl::class_name(r.cls));
  std::printf(" rd=x%-2u rs1=x%-2u rs2=x%-2u imm=%" PRId64, r.rd, r.rs1, r.rs2, r.imm);
  if (r.is_memory()) {
    std::printf(" size=%u%s addr=%08" PRIx64, r.size, r.sign ? "s" : "u", r.addr);
    if (r.cls == gl::InstClass::amo) std::printf(" op=%s", gl::amo_name(r.amo));
    if (r.writes_memory()) std::printf(" data=%016" PRIx64, r.store_data);
  }
  if (r.rd_value_known) std::printf(" rd_value=%016" PRIx64, r.rd_value);
  if (r.cls == gl::InstClass::sc) std::printf(" %s", r.sc_success ? "success" : "failure");
  std::printf("\n");
}

// Replays the trace over the initial image and compares every value read
uint64_t check(const gl::Program &program, uint64_t &checked) {
  gl::MemoryImage memory = program.initial_image();
  uint64_t mismatches = 0;
  checked = 0;
  for (size_t i = 0; i < program.trace.size(); i++) {
    const gl::TraceRecord &r = program.trace[i];
    if (r.is_memory() && !memory.contains(r.addr, r.size)) {
      std::printf("record %zu pc %08" PRIx64 ": access to %08" PRIx64 " outside the image\n", i,
                  r.pc, r.addr);
      mismatches++;
      continue;
    }
    if (r.reads_memory()) {
      uint64_t expect = gl::extend(memory.read(r.addr, r.size), r.size, r.sign);
      if (r.rd_value_known) {
        checked++;
        if (r.rd_value != expect) {
          mismatches++;
          if (mismatches <= 20)
            std::printf("record %zu pc %08" PRIx64 " addr %08" PRIx64 ": loaded %016" PRIx64
                        ", memory holds %016" PRIx64 "\n",
                        i, r.pc, r.addr, r.rd_value, expect);
        }
      }
    }
    gl::apply_write(memory, r);
  }

  if (!(memory == program.final_image())) {
    std::printf("final image differs from the replay\n");
    mismatches++;
  }
  return mismatches;
}

void usage() {
  std::fprintf(stderr, "usage: trace_dump [--check] [-n COUNT] PROGRAM.elf PROGRAM.log\n");
  std::exit(2);
}

}  // namespace

int main(int argc, char **argv) {
  bool run_check = false;
  size_t shown = 20;
  std::string elf_path, log_path;
  for (int i = 1; i < argc; i++) {
    if (std::strcmp(argv[i], "--check") == 0)
      run_check = true;
    else if (std::strcmp(argv[i], "-n") == 0 && i + 1 < argc)
      shown = std::strtoull(argv[++i], nullptr, 0);
    else if (argv[i][0] == '-')
      usage();
    else if (elf_path.empty())
      elf_path = argv[i];
    else if (log_path.empty())
      log_path = argv[i];
    else
      usage();
  }
  if (log_path.empty()) usage();

  try {
    gl::Program program = gl::load_program(elf_path, log_path);
    Counts counts = count(program);
    std::printf("program %s\n", program.name.c_str());
    std::printf("instructions %" PRIu64 " loads %" PRIu64 " stores %" PRIu64 " amos %" PRIu64
                " lr %" PRIu64 " sc %" PRIu64 " (failed %" PRIu64 ") fences %" PRIu64
                " misaligned %" PRIu64 " doubleword-crossing %" PRIu64 "\n",
                counts.instructions, counts.loads, counts.stores, counts.amos, counts.lrs,
                counts.scs, counts.sc_failures, counts.fences, counts.misaligned,
                counts.doubleword_crossing);
    std::printf("exit status %" PRIu64 "\n", program.exit_status);
    for (size_t i = 0; i < shown && i < program.trace.size(); i++) print_record(i, program.trace[i]);

    if (run_check) {
      uint64_t checked = 0;
      uint64_t mismatches = check(program, checked);
      std::printf("check: %" PRIu64 " values read, %" PRIu64 " mismatches\n", checked, mismatches);
      if (program.exit_status != 0) {
        std::printf("check: program exit status %" PRIu64 "\n", program.exit_status);
        return 1;
      }
      if (checked == 0) {
        std::printf("check: no value read from memory\n");
        return 1;
      }
      if (mismatches != 0) return 1;
    }
  } catch (const std::exception &error) {
    std::fprintf(stderr, "trace_dump: %s\n", error.what());
    return 1;
  }
  return 0;
}
