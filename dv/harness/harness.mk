# Verilated gl_lsu testbench and the runner of dv/tests/tests.list

HARNESS_DIR := $(abspath $(patsubst %/,%,$(dir $(lastword $(MAKEFILE_LIST)))))
HARNESS_ROOT := $(abspath $(HARNESS_DIR)/../..)
TESTS_DIR := $(abspath $(HARNESS_DIR)/../tests)

BUILD_DIR ?= build
VERILATOR ?= verilator
TB_FILELIST ?= rtl/gl_lsu.f
TB_BUILD := $(abspath $(BUILD_DIR))/tb
TB_BIN := $(TB_BUILD)/tb_top
# A second harness on the build without the store-set predictor; a test picks it with --tb mdp0
TB_MDP0_FILELIST ?= rtl/builds/gl_lsu_vp1_vpf1_mdp0.f
TB_MDP0_BUILD := $(abspath $(BUILD_DIR))/tb_mdp0
TB_MDP0_BIN := $(TB_MDP0_BUILD)/tb_top
# A third on the build with value prediction but without the prefetch engine (--tb vpf0)
TB_VPF0_FILELIST ?= rtl/builds/gl_lsu_vp1_vpf0_mdp1.f
TB_VPF0_BUILD := $(abspath $(BUILD_DIR))/tb_vpf0
TB_VPF0_BIN := $(TB_VPF0_BUILD)/tb_top

# A third on the default build with a short store-set clear period, so that a test can run past
# the clear in seconds (--tb clear); the product keeps 2^20
TB_CLEAR_FILELIST ?= rtl/gl_lsu.f
TB_CLEAR_PERIOD ?= 16384
TB_CLEAR_BUILD := $(abspath $(BUILD_DIR))/tb_clear
TB_CLEAR_BIN := $(TB_CLEAR_BUILD)/tb_top
TB_LIST ?= $(TESTS_DIR)/tests.list
TB_RESULTS := $(abspath $(BUILD_DIR))/tests
KNOWN_FAILURES ?= $(TESTS_DIR)/known_failures.txt
RUN_TESTS := $(TESTS_DIR)/run_tests.sh
# Names of tests to run (all when empty)
TB_TESTS ?=
# Parallel compiles and parallel test runs; the wall-clock limit per test is a safety net behind
# the cycle limit and watchdog of the testbench
TB_JOBS ?= $(shell nproc)
TB_TIMEOUT ?= 900

ifndef PROGRAMS_DIR
include $(TESTS_DIR)/programs.mk
endif
TB_PROGRAMS := $(shell awk '!/^\#/ && NF >= 3 && $$2 != "-" { print $$2 }' $(TB_LIST) 2>/dev/null | sort -u)

TB_SOURCES := $(addprefix $(HARNESS_DIR)/,tb_top.cpp l2_model.cpp tlb_model.cpp ref_model.cpp scoreboard.cpp trace.cpp \
  core_model.cpp release_agent.cpp holdoff_monitor.cpp agent.cpp rvwmo.cpp vp_model.cpp)
TB_HEADERS := $(wildcard $(HARNESS_DIR)/*.h)
TB_RTL := $(shell cd $(HARNESS_ROOT) && find rtl -name '*.sv' -o -name '*.svh' -o -name '*.f')

# Lint has its own target, so warnings do not stop the simulation build. The C++ is compiled at
# -O1 and the run-once code at -O0: that builds in a third of the time of -O2, and the tests run
# as fast
TB_OPT ?= OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1
TB_VERILATOR_FLAGS := --cc --exe --build -j $(TB_JOBS) --top-module gl_lsu \
  --assert --x-assign unique --x-initial unique -O2 \
  -Wno-fatal -Wno-lint -Wno-style \
  -CFLAGS "-std=c++17 -DGL_HAVE_CORE_MODEL" -MAKEFLAGS "$(TB_OPT)" \
  -o tb_top

.PHONY: harness tb-tests test-summary

harness: $(TB_BIN) $(TB_MDP0_BIN) $(TB_VPF0_BIN) $(TB_CLEAR_BIN)

$(TB_BIN): $(TB_SOURCES) $(TB_HEADERS) $(addprefix $(HARNESS_ROOT)/,$(TB_RTL))
	@mkdir -p $(TB_BUILD)
	cd $(HARNESS_ROOT) && $(VERILATOR) $(TB_VERILATOR_FLAGS) -Mdir $(TB_BUILD) -f $(TB_FILELIST) \
	  -CFLAGS -I$(HARNESS_DIR) $(TB_SOURCES)

$(TB_MDP0_BIN): $(TB_SOURCES) $(TB_HEADERS) $(addprefix $(HARNESS_ROOT)/,$(TB_RTL))
	@mkdir -p $(TB_MDP0_BUILD)
	cd $(HARNESS_ROOT) && $(VERILATOR) $(TB_VERILATOR_FLAGS) -Mdir $(TB_MDP0_BUILD) -f $(TB_MDP0_FILELIST) \
	  -CFLAGS -I$(HARNESS_DIR) $(TB_SOURCES)

$(TB_VPF0_BIN): $(TB_SOURCES) $(TB_HEADERS) $(addprefix $(HARNESS_ROOT)/,$(TB_RTL))
	@mkdir -p $(TB_VPF0_BUILD)
	cd $(HARNESS_ROOT) && $(VERILATOR) $(TB_VERILATOR_FLAGS) -Mdir $(TB_VPF0_BUILD) -f $(TB_VPF0_FILELIST) \
	  -CFLAGS -I$(HARNESS_DIR) $(TB_SOURCES)


$(TB_CLEAR_BIN): $(TB_SOURCES) $(TB_HEADERS) $(addprefix $(HARNESS_ROOT)/,$(TB_RTL))
	@mkdir -p $(TB_CLEAR_BUILD)
	cd $(HARNESS_ROOT) && $(VERILATOR) $(TB_VERILATOR_FLAGS) -GMDP_CLEAR_PERIOD=$(TB_CLEAR_PERIOD) \
	  -Mdir $(TB_CLEAR_BUILD) -f $(TB_CLEAR_FILELIST) -CFLAGS -I$(HARNESS_DIR) $(TB_SOURCES)

# One line per test in tests.list: name, program (- for a directed test), seed, options. The runner
# prints XFAIL for a failing test listed in known_failures.txt and fails on any other failure
tb-tests: $(TB_BIN) $(TB_MDP0_BIN) $(TB_VPF0_BIN) $(TB_CLEAR_BIN) $(TB_PROGRAMS:%=$(BUILD_DIR)/%.elf) $(TB_PROGRAMS:%=$(BUILD_DIR)/%.log)
	@awk -v bin=$(TB_BIN) -v dir=$(abspath $(BUILD_DIR)) -v only=" $(TB_TESTS) " ' \
	  /^#/ || NF < 3 { next } \
	  only != "  " && index(only, " " $$1 " ") == 0 { next } \
	  { files = $$2 == "-" ? "" : " --elf " dir "/" $$2 ".elf --log " dir "/" $$2 ".log"; \
	    harness = bin; options = ""; \
	    for (i = 4; i <= NF; i++) \
	      if ($$i == "--tb") harness = dir "/tb_" $$(++i) "/tb_top"; else options = options " " $$i; \
	    print $$1, harness " --name " $$1 " --seed " $$3 files options \
	      " +verilator+rand+reset+2 +verilator+seed+" $$3 }' $(TB_LIST) | \
	  sh $(RUN_TESTS) tb-tests $(TB_RESULTS) $(KNOWN_FAILURES) $(TB_JOBS) $(TB_TIMEOUT)

# Closing summary of both benches and the measured targets
test-summary:
	@sh $(TESTS_DIR)/summary.sh $(TB_RESULTS) $(abspath $(BUILD_DIR))/unit_dc/logs \
	  $(abspath $(BUILD_DIR))/unit_mdp/logs

# The predictor model's own checks, on hand-made port sequences
VP_MODEL_CHECK := $(abspath $(BUILD_DIR))/vp_model_check
VP_MODEL_CHECK_SOURCES := $(addprefix $(HARNESS_DIR)/,vp_model_check.cpp vp_model.cpp scoreboard.cpp ref_model.cpp \
  l2_model.cpp tlb_model.cpp trace.cpp)

.PHONY: vp-model-check
vp-model-check: $(VP_MODEL_CHECK)
	$(VP_MODEL_CHECK)

$(VP_MODEL_CHECK): $(VP_MODEL_CHECK_SOURCES) $(TB_HEADERS)
	@mkdir -p $(dir $@)
	$(HOST_CXX) -std=c++17 -O1 -Wall -Wextra -Werror -I$(HARNESS_DIR) -o $@ $(VP_MODEL_CHECK_SOURCES)
