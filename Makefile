# Gladiolus-LSU build and test entry points
BUILD_DIR ?= build
BUILDS := $(sort $(wildcard rtl/builds/gl_lsu_*.f))
VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys
JOBS ?= $(shell nproc)

export TMPDIR := /tmp

.PHONY: all ci lint elab test formal coverage model synth budgets pnr clean
all: lint elab test

# Verilator -Wall and slang on every build, one job each. Waivers sit beside the code they cover
LINT_TARGETS := $(patsubst rtl/builds/gl_lsu_%.f,lint-%,$(BUILDS))
.PHONY: $(LINT_TARGETS)
lint: $(LINT_TARGETS) lint-format lint-reduced
	@echo "lint: $(words $(BUILDS)) builds clean"

# Verilator -Wall on each unit at the reduced size that make pnr lays it out at (GL_PARAMS_<unit> in
# syn/config.mk). Alone, a unit leaves package parameters unused, so that warning is off
REDUCED_UNITS := $(shell sed -n 's/^ *GL_PARAMS_\(gl_[a-z0-9_]*\) *=.*/\1/p' syn/config.mk)
.PHONY: lint-reduced
lint-reduced:
	@for unit in $(REDUCED_UNITS); do \
	  params=$$(sed -n "s/^ *GL_PARAMS_$$unit *= *//p" syn/config.mk | \
	    awk '{ for (i = 1; i < NF; i += 2) printf " -G%s=%s", $$i, $$(i + 1) }'); \
	  echo "lint $$unit$$params"; \
	  $(VERILATOR) --lint-only -Wall -Wno-UNUSEDPARAM --top-module $$unit $$params -f rtl/gl_lsu.f || exit 1; \
	done; echo "lint: $(words $(REDUCED_UNITS)) units clean at their layout sizes"

# Verible's formatting (column limit 100) on every RTL file
VERIBLE_FORMAT ?= verible-verilog-format
RTL_SOURCES := $(sort $(shell find rtl -name '*.sv'))
.PHONY: lint-format
lint-format:
	@command -v $(VERIBLE_FORMAT) >/dev/null || { echo "lint: $(VERIBLE_FORMAT) not found"; exit 1; }
	@bad=0; for file in $(RTL_SOURCES); do \
	  $(VERIBLE_FORMAT) --verify $$file >/dev/null 2>&1 || { echo "not in Verible format: $$file"; bad=1; }; \
	done; [ $$bad = 0 ] && echo "lint: $(words $(RTL_SOURCES)) RTL files in Verible format"

$(LINT_TARGETS): lint-%:
	@echo "lint rtl/builds/gl_lsu_$*.f"
	@$(VERILATOR) --lint-only -Wall --top-module gl_lsu -f rtl/builds/gl_lsu_$*.f
	@out=$$($(SLANG) --top gl_lsu -f rtl/builds/gl_lsu_$*.f 2>&1) || { echo "$$out"; exit 1; }; \
	  if echo "$$out" | grep -q "warning:"; then echo "$$out"; exit 1; fi

# Yosys on every build, one job each: the checks of syn/elab.ys, and each predictor unit present with
# its flops exactly when the build's options call for it
ELAB_TARGETS := $(patsubst rtl/builds/gl_lsu_%.f,elab-%,$(BUILDS))
.PHONY: $(ELAB_TARGETS)
elab: $(ELAB_TARGETS)
	@echo "elab: $(words $(BUILDS)) builds clean"

$(ELAB_TARGETS): elab-%:
	@mkdir -p $(BUILD_DIR)/elab
	@YOSYS=$(YOSYS) syn/elab.sh rtl/builds/gl_lsu_$*.f $(BUILD_DIR)/elab/$*.log

# Plusargs that the unit benches add to every test, with which make test names each data file
UNIT_PLUSARGS ?=

# Harnesses built side by side in make test, each with its share of the compile jobs
TB_BUILD_SIDE ?= 3
TB_BUILD_JOBS ?= $(shell echo $$(( ($(JOBS) + 2) / 3 )))

include dv/tests/programs.mk
include dv/coverage/coverage.mk
include dv/harness/harness.mk
include dv/unit/dc/unit.mk
include dv/unit/mdp/unit.mk
include dv/unit/vp/unit.mk
include dv/mutants/mutants.mk
include dv/gls/gls.mk

# The unit benches carry the coverage points like the harnesses, and each test writes its own data
# file, named by the runner's test name without its prefix
$(DCU_BIN) $(MDU_BIN) $(VPU_BIN): VERILATOR = $(COV_VERILATOR)
$(DCU_BIN) $(MDU_BIN) $(VPU_BIN): $(COV_SOURCES)
unit-dc: cov-data-unit-dc
unit-mdp: cov-data-unit-mdp
unit-vp: cov-data-unit-vp
unit-dc unit-mdp unit-vp: UNIT_PLUSARGS = +verilator+coverage+file+$(COV_DATA)/$@/$$t.dat

# Self-checking unit and top-level tests, then the measured targets
test: vp-model-check unit-dc unit-mdp unit-mdp-reduced unit-vp tb-tests
	@$(MAKE) --no-print-directory BUILD_DIR=$(BUILD_DIR) test-summary

# The CI entry point named in the README. Lint, elab and formal leave most cores idle, so they share
# one make. The tests with their coverage come next, and the mutants last
ci:
	$(MAKE) lint elab formal
	$(MAKE) coverage
	$(MAKE) mutants

# SymbiYosys runs of dv/formal, two at a time so that other jobs keep their cores
FORMAL_JOBS ?= 2
formal:
	FORMAL_JOBS=$(FORMAL_JOBS) dv/formal/run.sh $(BUILD_DIR)/formal

# make test, then line and branch coverage of rtl/ against the 90% of the requirements and the cover
# points of dv/coverage over its passing tests. The report is a make of its own so that it runs after
# the tests under make -j too
coverage: test
	@$(MAKE) --no-print-directory BUILD_DIR=$(BUILD_DIR) cov-report

model:
	model/run.sh $(BUILD_DIR)/model

synth:
	syn/run_synth.sh $(BUILD_DIR)/synth

# Unit port budgets for make pnr, measured on the netlist that make synth left
SYNTH_DIR ?= $(BUILD_DIR)/synth
budgets:
	syn/unit_budgets.sh $(SYNTH_DIR) $(BUILD_DIR)/unit_budgets.log

# Unit layouts, all units or a list (make pnr UNITS="gl_regs gl_l2if")
pnr:
	UNITS="$(UNITS)" SYNTH_DIR=$(SYNTH_DIR) syn/run_pnr.sh $(BUILD_DIR)/pnr

clean:
	rm -rf $(BUILD_DIR)
