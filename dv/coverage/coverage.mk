# Line, branch and cover-point coverage of the simulations of make test, reported by make coverage

COV_DIR := $(abspath $(patsubst %/,%,$(dir $(lastword $(MAKEFILE_LIST)))))
COV_ROOT := $(abspath $(COV_DIR)/../..)
BUILD_DIR ?= build
VERILATOR ?= verilator
VERILATOR_COVERAGE ?= verilator_coverage
COV_BUILD := $(abspath $(BUILD_DIR))/cov

# The requirement's figure, for lines and for branches, in percent
COV_TARGET := 90

COV_EXCLUSIONS := $(COV_DIR)/exclusions.txt
COV_KNOWN := $(COV_DIR)/known_uncovered.txt
COV_CONTROL := $(COV_BUILD)/exclusions.vlt
COV_DATA := $(COV_BUILD)/data
COV_MERGED := $(COV_BUILD)/merged.dat

# Checkers with the cover properties, one per unit, each bound to its unit's module. A bench that
# lacks the module leaves its checker out
COV_CHECKERS := $(sort $(wildcard $(COV_DIR)/gl_*_cover.sv))
COV_FLAGS := --coverage-line --coverage-user
COV_SOURCES := $(COV_CONTROL) $(COV_CHECKERS)
COV_VERILATOR := $(VERILATOR) $(COV_FLAGS) $(COV_SOURCES)

# Every harness of harness.mk is built with the points and every test writes its own data file
TB_COVER_FLAGS := $(COV_FLAGS)
TB_COVER_SOURCES := $(COV_SOURCES)
TB_COVER_DATA := $(COV_DATA)/tb-tests

# Each bench with the folder of its runner's results and the prefix that the runner gives its test
# names; a unit bench's data files are named by its test name without the prefix
COV_BENCHES := tb-tests unit-dc unit-mdp unit-vp
COV_RESULTS_tb-tests := tests
COV_RESULTS_unit-dc := unit_dc/logs
COV_RESULTS_unit-mdp := unit_mdp/logs
COV_RESULTS_unit-vp := unit_vp/logs
COV_PREFIX_unit-vp := vp_

.PHONY: cov-report cov-force $(addprefix cov-data-,$(COV_BENCHES))

# The control file is rewritten only when the exclusions move, so that the benches that read it
# rebuild only then. The harness builds' own make remakes it too, so each make writes a temporary
# file of its own and renames it into place
$(COV_CONTROL): $(COV_EXCLUSIONS) cov-force
	@mkdir -p $(dir $@)
	@tmp=$@.tmp.$$$$; cd $(COV_ROOT) && awk -f $(COV_DIR)/exclude.awk $(COV_EXCLUSIONS) > $$tmp && \
	  if cmp -s $$tmp $@; then rm $$tmp; else mv $$tmp $@; fi

# A unit bench's data files of an earlier run go before it runs
$(addprefix cov-data-,$(COV_BENCHES)):
	@rm -rf $(COV_DATA)/$(@:cov-data-%=%) && mkdir -p $(COV_DATA)/$(@:cov-data-%=%)

# Passing tests only, so that a run that went wrong adds nothing. A bench without results, a passing
# test without its data file, a figure below the target and a cover point that no test reached (unless
# known_uncovered.txt gives its reason) each fail the report
cov-report:
	@set -e; cd $(COV_ROOT); files=""; \
	  $(foreach bench,$(COV_BENCHES), \
	    results=$(abspath $(BUILD_DIR))/$(COV_RESULTS_$(bench))/results.txt; \
	    if [ ! -s $$results ]; then echo "coverage: $(bench) left no results ($$results)"; exit 1; fi; \
	    list=$$(awk -v data=$(COV_DATA)/$(bench) -v prefix=$(COV_PREFIX_$(bench)) \
	      '$$1 == "PASS" { sub("^" prefix, "", $$2); print data "/" $$2 ".dat" }' $$results); \
	    for file in $$list; do \
	      [ -s $$file ] || { echo "coverage: $$file is missing, so $(bench) did not write its data"; exit 1; }; \
	    done; \
	    echo "coverage: $(bench) $$(echo $$list | wc -w) passing tests"; \
	    files="$$files $$list";) \
	  $(VERILATOR_COVERAGE) --write $(COV_MERGED) $$files; \
	  rm -rf $(COV_BUILD)/annotated; \
	  $(VERILATOR_COVERAGE) --annotate $(COV_BUILD)/annotated --annotate-min 1 $(COV_MERGED) > /dev/null; \
	  status=0; \
	  awk -v target=$(COV_TARGET) -f $(COV_DIR)/report.awk $(COV_MERGED) || status=1; \
	  echo; \
	  awk -f $(COV_DIR)/cover.awk $(COV_CHECKERS) $(COV_KNOWN) $(COV_MERGED) || status=1; \
	  exit $$status
