# Line and branch coverage of rtl/ over the top-level test list and the unit benches: make coverage

COV_DIR := $(abspath $(patsubst %/,%,$(dir $(lastword $(MAKEFILE_LIST)))))
COV_ROOT := $(abspath $(COV_DIR)/../..)
BUILD_DIR ?= build
VERILATOR ?= verilator
VERILATOR_COVERAGE ?= verilator_coverage
COV_BUILD := $(abspath $(BUILD_DIR))/cov
COV_JOBS ?= 2

# The requirement's figure, for lines and for branches, in percent
COV_TARGET := 90

COV_EXCLUSIONS := $(COV_DIR)/exclusions.txt
COV_CONTROL := $(COV_BUILD)/exclusions.vlt
COV_LIST := $(COV_BUILD)/tests.list
COV_DATA := $(COV_BUILD)/data
COV_MERGED := $(COV_BUILD)/merged.dat

# Each bench with the folder of its runner's results and the prefix that the runner gives its test names.
# COV_RUN can name fewer benches to run again, and the report still merges the data of all of them
COV_BENCHES := tb-tests unit-dc unit-mdp unit-vp
COV_RUN ?= $(COV_BENCHES)
COV_RESULTS_tb-tests := tests
COV_RESULTS_unit-dc := unit_dc/logs
COV_RESULTS_unit-mdp := unit_mdp/logs
COV_RESULTS_unit-vp := unit_vp/logs
COV_PREFIX_unit-vp := vp_

# The benches of harness.mk and the unit makefiles, built under build/cov with line and branch points
# and the exclusions. Every test names its own data file, either in a copy of the test list or
# through UNIT_PLUSARGS, in which $$t is the runner's test name without the prefix
COV_MAKE := $(MAKE) --no-print-directory -f $(COV_ROOT)/Makefile BUILD_DIR=$(COV_BUILD) TB_LIST=$(COV_LIST) \
  TB_JOBS=$(COV_JOBS) DCU_JOBS=$(COV_JOBS) MDU_JOBS=$(COV_JOBS) VPU_JOBS=$(COV_JOBS) \
  VERILATOR="$(VERILATOR) --coverage-line $(COV_CONTROL)"

.PHONY: cov-control cov-tests cov-report

# The control file is rewritten only when the exclusions move, and then the benches are rebuilt,
# since their make rules do not know the file
cov-control:
	@mkdir -p $(COV_BUILD)
	@cd $(COV_ROOT) && awk -f $(COV_DIR)/exclude.awk $(COV_EXCLUSIONS) > $(COV_CONTROL).tmp
	@if cmp -s $(COV_CONTROL).tmp $(COV_CONTROL); then rm $(COV_CONTROL).tmp; \
	  else mv $(COV_CONTROL).tmp $(COV_CONTROL); rm -f $(COV_BUILD)/tb*/tb_top $(COV_BUILD)/unit_*/*_tb; fi

# A bench with a failing test still leaves the others to run and be reported, and fails the target
# at the end. Old results go first, so that a bench that stops early leaves none to be merged
cov-tests: cov-control
	@awk -v data=$(COV_DATA)/tb-tests '/^#/ || NF < 3 { print; next } \
	  { print $$0 " +verilator+coverage+file+" data "/" $$1 ".dat" }' $(TB_LIST) > $(COV_LIST)
	@$(foreach bench,$(COV_RUN), \
	  rm -rf $(COV_DATA)/$(bench) $(COV_BUILD)/failed-$(bench) $(COV_BUILD)/$(COV_RESULTS_$(bench))/results.txt; \
	  mkdir -p $(COV_DATA)/$(bench); \
	  $(COV_MAKE) $(bench) UNIT_PLUSARGS='+verilator+coverage+file+$(COV_DATA)/$(bench)/$$$$t.dat' || \
	    touch $(COV_BUILD)/failed-$(bench);)

# Passing tests only, so that a run that went wrong adds nothing to the figure
cov-report:
	@set -e; cd $(COV_ROOT); passed=""; \
	  $(foreach bench,$(COV_BENCHES),passed="$$passed $$(awk -v data=$(COV_DATA)/$(bench) \
	    -v prefix=$(COV_PREFIX_$(bench)) '$$1 == "PASS" { sub("^" prefix, "", $$2); print data "/" $$2 ".dat" }' \
	    $(COV_BUILD)/$(COV_RESULTS_$(bench))/results.txt)";) \
	  $(VERILATOR_COVERAGE) --write $(COV_MERGED) $$passed; \
	  rm -rf $(COV_BUILD)/annotated; \
	  $(VERILATOR_COVERAGE) --annotate $(COV_BUILD)/annotated --annotate-min 1 $(COV_MERGED) > /dev/null; \
	  awk -v target=$(COV_TARGET) -f $(COV_DIR)/report.awk $(COV_MERGED); \
	  failed=$$(cd $(COV_BUILD) && ls failed-* 2>/dev/null | sed 's/^failed-//'); \
	  if [ -n "$$failed" ]; then echo "coverage: tests failed in" $$failed; exit 1; fi
