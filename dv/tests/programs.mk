# Test programs, their QEMU commit logs and the trace reader check

PROGRAMS_DIR := $(patsubst %/,%,$(dir $(lastword $(MAKEFILE_LIST))))
PROGRAMS_CASES := $(PROGRAMS_DIR)/cases
PROGRAMS_HARNESS := $(PROGRAMS_DIR)/../harness

BUILD_DIR ?= build

RISCV_CC ?= riscv64-unknown-elf-gcc
QEMU_RISCV ?= qemu-riscv64
HOST_CXX ?= g++

PROGRAM_CFLAGS := -march=rv64ima_zicsr -mabi=lp64 -O2 -nostdlib -static -ffreestanding \
  -fno-tree-loop-distribute-patterns -fno-asynchronous-unwind-tables -Wall -Wextra -Werror
PROGRAM_LDFLAGS := -T $(PROGRAMS_CASES)/link.ld -Wl,--no-warn-rwx-segments
PROGRAM_START := $(PROGRAMS_CASES)/crt0.S
PROGRAM_HEADERS := $(wildcard $(PROGRAMS_CASES)/*.h $(PROGRAMS_CASES)/*.inc)

# QEMU logs the register state before every instruction; in_asm adds the
# word of each newly translated instruction, which the reader compares with the ELF
QEMU_LOG_FLAGS := -one-insn-per-tb -d in_asm,cpu,nochain

PROGRAM_SOURCES := $(filter-out $(PROGRAM_START), \
  $(wildcard $(PROGRAMS_CASES)/*.c $(PROGRAMS_CASES)/*.S))
PROGRAM_NAMES := $(sort $(basename $(notdir $(PROGRAM_SOURCES))))
PROGRAM_ELFS := $(PROGRAM_NAMES:%=$(BUILD_DIR)/%.elf)
PROGRAM_LOGS := $(PROGRAM_NAMES:%=$(BUILD_DIR)/%.log)
PROGRAM_CHECKS := $(PROGRAM_NAMES:%=$(BUILD_DIR)/%.check)

TRACE_DUMP := $(BUILD_DIR)/trace_dump
TRACE_SOURCES := $(PROGRAMS_HARNESS)/trace.cpp $(PROGRAMS_HARNESS)/trace.h

.PHONY: programs programs-check

programs: $(PROGRAM_ELFS) $(PROGRAM_LOGS)

programs-check: $(PROGRAM_CHECKS)
	@echo "programs-check: $(words $(PROGRAM_CHECKS)) programs passed"

$(BUILD_DIR):
	mkdir -p $@

$(BUILD_DIR)/%.elf: $(PROGRAMS_CASES)/%.c $(PROGRAM_START) $(PROGRAMS_CASES)/link.ld $(PROGRAM_HEADERS) | $(BUILD_DIR)
	$(RISCV_CC) $(PROGRAM_CFLAGS) -I$(PROGRAMS_CASES) $(PROGRAM_LDFLAGS) $(PROGRAM_START) $< -lgcc -o $@

$(BUILD_DIR)/%.elf: $(PROGRAMS_CASES)/%.S $(PROGRAM_START) $(PROGRAMS_CASES)/link.ld $(PROGRAM_HEADERS) | $(BUILD_DIR)
	$(RISCV_CC) $(PROGRAM_CFLAGS) -I$(PROGRAMS_CASES) $(PROGRAM_LDFLAGS) $(PROGRAM_START) $< -lgcc -o $@

# A program that fails its own check exits with a non-zero status
$(BUILD_DIR)/%.log: $(BUILD_DIR)/%.elf
	@rm -f $@ $@.tmp
	$(QEMU_RISCV) $(QEMU_LOG_FLAGS) -D $@.tmp $< || { echo "$*: exit status $$?"; exit 1; }
	@mv $@.tmp $@

$(TRACE_DUMP): $(PROGRAMS_HARNESS)/trace_dump.cpp $(TRACE_SOURCES) | $(BUILD_DIR)
	$(HOST_CXX) -std=c++17 -O2 -Wall -Wextra -Werror -o $@ $(PROGRAMS_HARNESS)/trace_dump.cpp $(PROGRAMS_HARNESS)/trace.cpp

$(BUILD_DIR)/%.check: $(BUILD_DIR)/%.log $(BUILD_DIR)/%.elf $(TRACE_DUMP)
	@rm -f $@
	$(TRACE_DUMP) --check -n 0 $(BUILD_DIR)/$*.elf $< > $@.tmp || { cat $@.tmp; exit 1; }
	@mv $@.tmp $@
	@head -2 $@ | tail -1 | sed 's/^/$*: /'
