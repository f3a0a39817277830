# Verilated gl_lsu testbench and the runner of dv/tests/tests.list

HARNESS_DIR := $(abspath $(patsubst %/,%,$(dir $(lastword $(MAKEFILE_LIST)))))
HARNESS_ROOT := $(abspath $(HARNESS_DIR)/../..)
TESTS_DIR := $(abspath $(HARNESS_DIR)/../tests)

BUILD_DIR ?= build
VERILATOR ?= verilator
# One harness per build of rtl/builds, plus the default build with a short store-set clear period so
# that a test can run past the clear in seconds (the product keeps 2^20). A test picks one with --tb NAME
# and runs on the default build without it. Each harness builds only when a selected test names it
TB_CLEAR_PERIOD ?= 16384
TB_BUILDS := vp0_vpf0_mdp0 vp0_vpf0_mdp1 vp0_vpf1_mdp0 vp0_vpf1_mdp1 vp1_vpf0_mdp0
TB_VARIANTS := default mdp0 vpf0 clear $(TB_BUILDS)
TB_FILELIST_default := rtl/gl_lsu.f
TB_FILELIST_mdp0 := rtl/builds/gl_lsu_vp1_vpf1_mdp0.f
TB_FILELIST_vpf0 := rtl/builds/gl_lsu_vp1_vpf0_mdp1.f
TB_FILELIST_clear := rtl/gl_lsu.f
$(foreach build,$(TB_BUILDS),$(eval TB_FILELIST_$(build) := rtl/builds/gl_lsu_$(build).f))
TB_PARAMS_clear := -GMDP_CLEAR_PERIOD=$(TB_CLEAR_PERIOD)
tb_dir = $(abspath $(BUILD_DIR))/$(if $(filter default,$(1)),tb,tb_$(1))
tb_bin = $(call tb_dir,$(1))/tb_top
TB_BIN := $(call tb_bin,default)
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
TB_BUILD_JOBS ?= $(TB_JOBS)
TB_VERILATOR_FLAGS := --cc --exe --build -j $(TB_BUILD_JOBS) --top-module gl_lsu \
  --assert --x-assign unique --x-initial unique -O2 \
  -Wno-fatal -Wno-lint -Wno-style \
  -CFLAGS "-std=c++17 -DGL_HAVE_CORE_MODEL" -MAKEFLAGS "$(TB_OPT)" \
  -o tb_top

# Coverage points: Verilator flags, sources read after the RTL (the bound checkers and the control
# file), and the folder where every test writes its data file. All are empty unless the Makefile sets
# them, so a build through this file alone has no coverage points
TB_COVER_FLAGS ?=
TB_COVER_SOURCES ?=
TB_COVER_DATA ?=

# Harnesses that the selected tests name, and the default one whenever a test runs without --tb
TB_USED := $(sort $(shell awk -v only=" $(TB_TESTS) " ' \
  /^\#/ || NF < 3 { next } \
  only != "  " && index(only, " " $$1 " ") == 0 { next } \
  { tb = "default"; for (i = 4; i < NF; i++) if ($$i == "--tb") tb = $$(i + 1); print tb }' $(TB_LIST) 2>/dev/null))

.PHONY: harness harnesses tb-harnesses tb-tests test-summary

harness: $(TB_BIN)

# Harnesses build TB_BUILD_SIDE at a time, each with TB_BUILD_JOBS compile jobs. Nine Verilator builds
# side by side, each running its own compilers, would outgrow the memory of a CI machine
TB_BUILD_SIDE ?= 1
tb_build_serial = $(if $(1),$(MAKE) --no-print-directory -j$(TB_BUILD_SIDE) -f $(firstword $(MAKEFILE_LIST)) $(1),:)

harnesses:
	@$(call tb_build_serial,$(foreach variant,$(TB_VARIANTS),$(call tb_bin,$(variant))))

# The parent make writes the coverage sources before the harness builds' make starts and reads them
tb-harnesses: $(TB_COVER_SOURCES)
	@$(call tb_build_serial,$(foreach variant,$(filter $(TB_VARIANTS),$(TB_USED)),$(call tb_bin,$(variant))))

define TB_RULE
$(call tb_bin,$(1)): $(TB_SOURCES) $(TB_HEADERS) $(addprefix $(HARNESS_ROOT)/,$(TB_RTL)) $(TB_COVER_SOURCES)
	@mkdir -p $(call tb_dir,$(1))
	cd $(HARNESS_ROOT) && $(VERILATOR) $(TB_VERILATOR_FLAGS) $(TB_COVER_FLAGS) $(TB_PARAMS_$(1)) \
	  -Mdir $(call tb_dir,$(1)) -f $(TB_FILELIST_$(1)) $(TB_COVER_SOURCES) -CFLAGS -I$(HARNESS_DIR) $(TB_SOURCES)
endef
$(foreach variant,$(TB_VARIANTS),$(eval $(call TB_RULE,$(variant))))

# One line per test in tests.list: name, program (- for a directed test), seed, options. The runner
# prints XFAIL for a failing test listed in known_failures.txt, fails on any other failure, and fails
# before running anything when a test names a harness that was not built. Data files of an earlier
# run go first, so that none of them can stand in for a test of this run
tb-tests: tb-harnesses $(TB_PROGRAMS:%=$(BUILD_DIR)/%.elf) $(TB_PROGRAMS:%=$(BUILD_DIR)/%.log)
	@$(if $(TB_COVER_DATA),rm -rf $(TB_COVER_DATA) && mkdir -p $(TB_COVER_DATA))
	@awk -v bin=$(TB_BIN) -v dir=$(abspath $(BUILD_DIR)) -v only=" $(TB_TESTS) " -v data="$(TB_COVER_DATA)" ' \
	  /^#/ || NF < 3 { next } \
	  only != "  " && index(only, " " $$1 " ") == 0 { next } \
	  { files = $$2 == "-" ? "" : " --elf " dir "/" $$2 ".elf --log " dir "/" $$2 ".log"; \
	    harness = bin; options = ""; \
	    for (i = 4; i <= NF; i++) \
	      if ($$i == "--tb") { i++; if ($$i != "default") harness = dir "/tb_" $$i "/tb_top" } \
	      else options = options " " $$i; \
	    if (data != "") options = options " +verilator+coverage+file+" data "/" $$1 ".dat"; \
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
