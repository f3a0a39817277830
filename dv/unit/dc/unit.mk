# Cache-cluster unit testbench (gl_dc, gl_mshr, gl_l2if): make unit-dc

DCU_DIR := $(abspath $(patsubst %/,%,$(dir $(lastword $(MAKEFILE_LIST)))))
DCU_ROOT := $(abspath $(DCU_DIR)/../../..)
BUILD_DIR ?= build
VERILATOR ?= verilator
DCU_BUILD := $(abspath $(BUILD_DIR))/unit_dc
DCU_BIN := $(DCU_BUILD)/dc_tb
DCU_TESTS_DIR := $(abspath $(DCU_DIR)/../../tests)
KNOWN_FAILURES ?= $(DCU_TESTS_DIR)/known_failures.txt
DCU_JOBS ?= $(or $(JOBS),$(shell nproc))
DCU_TIMEOUT ?= 600

# Packages first, then every module of the three units and the shared library
DCU_PKGS := rtl/common/gl_pkg.sv rtl/dc/gl_dc_pkg.sv rtl/mshr/gl_mshr_pkg.sv
DCU_RTL := $(DCU_PKGS) $(filter-out $(DCU_PKGS),$(patsubst $(DCU_ROOT)/%,%,$(sort $(foreach d,common dc mshr l2if,$(wildcard $(DCU_ROOT)/rtl/$(d)/*.sv)))))
DCU_SOURCES := $(addprefix $(DCU_DIR)/,dc_tests.cpp dc_bench.cpp dc_l2_model.cpp)
DCU_HEADERS := $(wildcard $(DCU_DIR)/*.h)

# Test name and seed
DCU_TESTS := \
  hit_both_pipes:1 \
  miss_fill_replay:1 \
  dr1_same_cycle:1 \
  dr1_back_to_back:1 \
  fill_race:1 \
  dirty_victims_min_credit:1 \
  dr2_snoop_between_writes:1 \
  snoop_around_drain_write:1 \
  fill_error_by_id:1 \
  ownership_error:1 \
  snoop_hits_wbb:1 \
  upgrade_lost:1 \
  urgent_drain:1 \
  bank_conflict:1 \
  bank_same_row:1 \
  pin_alloc_race:1 \
  own_request_held:1 \
  colour_alias:1 \
  upgrade_bare_grant:1 \
  plru_hit_touch:1 \
  plru_hit_touch:2 \
  dr14_one_allocation:1 \
  dr15_lookup_victim:1 \
  dr16_merge_at_last_beat:1 \
  dr17_full_wake:1 \
  own_at_last_beat:1 \
  random_mixed:1 \
  random_mixed:2 \
  random_mixed:3 \
  random_mixed:4 \
  random_mixed_relookup:1 \
  random_mixed_relookup:2 \
  random_mixed_relookup:3 \
  random_mixed_relookup:4 \
  random_mixed_relookup:5 \
  random_mixed_relookup:6 \
  random_mixed_next:1 \
  random_mixed_next:2 \
  random_mixed_next:3 \
  random_mixed_next:4 \
  random_errors:5 \
  random_errors:6 \
  random_errors_relookup:5 \
  random_errors_relookup:6 \
  random_errors_relookup:7 \
  reset_mid_traffic:7 \
  reset_mid_traffic:8 \
  reset_mid_traffic_relookup:7 \
  reset_mid_traffic_relookup:8 \
  reset_mid_traffic_relookup:9 \
  reset_fresh_victim:1 \
  alias_read_waits_wb_ack:1 \
  random_alias:1 \
  random_alias:2 \
  random_alias:3 \
  wbb_snoop_after_regrant:1 \
  bw_stream_miss:1 \
  bw_unit_stride:1 \
  evict_snoop_churn:1 \
  evict_snoop_churn:2 \
  evict_snoop_churn:3 \
  evict_snoop_churn:4

# Compiled like the top-level harness: -O1, and -O0 for the run-once code
DCU_OPT ?= OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1
DCU_VERILATOR_FLAGS := --cc --exe --build -j $(DCU_JOBS) --top-module gl_dc_cluster_tb \
  --assert --x-assign unique --x-initial unique -O2 \
  -Wno-fatal -Wno-lint -Wno-style \
  -CFLAGS "-std=c++17 -I$(DCU_DIR)" -MAKEFLAGS "$(DCU_OPT)" \
  -Mdir $(DCU_BUILD) -o dc_tb

.PHONY: unit-dc unit-dc-build

unit-dc-build: $(DCU_BIN)

$(DCU_BIN): $(DCU_SOURCES) $(DCU_HEADERS) $(DCU_DIR)/gl_dc_cluster_tb.sv $(addprefix $(DCU_ROOT)/,$(DCU_RTL))
	@mkdir -p $(DCU_BUILD)
	cd $(DCU_ROOT) && $(VERILATOR) $(DCU_VERILATOR_FLAGS) $(DCU_RTL) $(DCU_DIR)/gl_dc_cluster_tb.sv $(DCU_SOURCES)

# Tests run in parallel. A failing test listed in known_failures.txt (as name:seed) is printed as
# XFAIL, and any other failure, crash, missing result line or time-out fails the target
unit-dc: $(DCU_BIN)
	@for t in $(DCU_TESTS); do \
	  name=$${t%%:*}; seed=$${t##*:}; \
	  echo "$$t $(DCU_BIN) --test $$name --seed $$seed +verilator+rand+reset+2 +verilator+seed+$$seed $(UNIT_PLUSARGS)"; \
	done | sh $(DCU_TESTS_DIR)/run_tests.sh unit-dc $(DCU_BUILD)/logs $(KNOWN_FAILURES) $(DCU_JOBS) $(DCU_TIMEOUT)
