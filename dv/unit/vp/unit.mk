# Unit testbench of the value table, the prefetch engine and the AT update queue: make unit-vp

VPU_DIR := $(abspath $(patsubst %/,%,$(dir $(lastword $(MAKEFILE_LIST)))))
VPU_ROOT := $(abspath $(VPU_DIR)/../../..)
BUILD_DIR ?= build
VERILATOR ?= verilator
VPU_BUILD := $(abspath $(BUILD_DIR))/unit_vp
VPU_BIN := $(VPU_BUILD)/vp_tb
VPU_TESTS_DIR := $(abspath $(VPU_DIR)/../../tests)
KNOWN_FAILURES ?= $(VPU_TESTS_DIR)/known_failures.txt
VPU_JOBS ?= $(shell nproc)
VPU_TIMEOUT ?= 300

# Packages first, then the address pipes, the MSHR allocator and the predictor's own units
VPU_PKGS := rtl/common/gl_pkg.sv rtl/agu/gl_agu_pkg.sv rtl/mshr/gl_mshr_pkg.sv rtl/vp/gl_vt_pkg.sv \
  rtl/vp/gl_at_pkg.sv
VPU_RTL := $(VPU_PKGS) rtl/agu/gl_agu.sv rtl/agu/gl_agu_check.sv rtl/agu/gl_agu_dtlb.sv \
  rtl/agu/gl_agu_pma.sv rtl/agu/gl_agu_walk.sv rtl/mshr/gl_mshr_alloc.sv \
  rtl/common/gl_ram_1r1w.sv rtl/vp/gl_vt.sv rtl/vp/gl_vpf.sv rtl/vp/gl_at_update.sv

# Test name and seed; the seed matters only to the random test
VPU_TESTS := \
  pf_hit_fill:1 \
  store_race:1 \
  snoop_race:1 \
  flush_keeps_prefetches:1 \
  satp_cancels:1 \
  mshr_gate:1 \
  pf_drops:1 \
  demand_fill_one_entry:1 \
  update_beside_fill:1 \
  update_beside_fill_rows:1 \
  update_beside_dropped_fill:1 \
  same_row_read_write:1 \
  update_queue_full:1 \
  held_back_prefetch:1 \
  random:1 \
  random:2 \
  random:3

VPU_VERILATOR_FLAGS := --binary -j $(VPU_JOBS) --top-module gl_vp_unit_tb --assert \
  --x-assign unique --x-initial unique -Wno-fatal -Wno-lint -Wno-style \
  -Mdir $(VPU_BUILD) -o vp_tb

.PHONY: unit-vp unit-vp-build

unit-vp-build: $(VPU_BIN)

$(VPU_BIN): $(VPU_DIR)/gl_vp_unit_tb.sv $(addprefix $(VPU_ROOT)/,$(VPU_RTL))
	@mkdir -p $(VPU_BUILD)
	cd $(VPU_ROOT) && $(VERILATOR) $(VPU_VERILATOR_FLAGS) $(VPU_RTL) $(VPU_DIR)/gl_vp_unit_tb.sv

# A failing test listed in known_failures.txt (as vp_name:seed, apart from the other benches'
# tests of the same name) is printed as XFAIL, and any other
# failure, crash, missing result line or time-out fails the target
unit-vp: $(VPU_BIN)
	@for t in $(VPU_TESTS); do \
	  name=$${t%%:*}; seed=$${t##*:}; \
	  echo "vp_$$t $(VPU_BIN) +test=$$name +seed=$$seed +verilator+rand+reset+2 +verilator+seed+$$seed $(UNIT_PLUSARGS)"; \
	done | sh $(VPU_TESTS_DIR)/run_tests.sh unit-vp $(VPU_BUILD)/logs $(KNOWN_FAILURES) $(VPU_JOBS) $(VPU_TIMEOUT)
