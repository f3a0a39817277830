# Gate-level runs of the synthesized netlist, outside make ci: make gls-test, make gls-reset, make gls

GLS_DIR := $(abspath $(patsubst %/,%,$(dir $(lastword $(MAKEFILE_LIST)))))
GLS_ROOT := $(abspath $(GLS_DIR)/../..)
GLS_BUILD := $(abspath $(BUILD_DIR))/gls
GLS_NETLIST ?= $(abspath $(BUILD_DIR))/synth/results/asap7/gl_lsu/base/1_2_yosys.v
GLS_CELLS := $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GLS_MODELS := $(addprefix $(GLS_DIR)/,fakeram_256x64.sv fakeregfile_128x64.sv fakeregfile_64x64.sv gl_regfile_model.sv)
# Top-level tests of dv/tests/tests.list to run on the netlist, and the reset lengths of the run from X
GLS_TESTS ?= dir_smoke vp_stride_sum_d8
GLS_RESET_CYCLES ?= 8 1
GLS_JOBS ?= 1
GLS_TIMEOUT ?= 3600

# The netlist harness is the top-level harness on a wrapper that gives the netlist the RTL ports.
# Verilator cannot read the sequential cell file (its flops are UDP tables), so the flow's dff.v and
# our asap7_flops.sv stand in for it.
GLS_TB := $(GLS_BUILD)/tb/tb_top
GLS_WRAPPER := $(GLS_BUILD)/gl_lsu_gate.sv
GLS_VERILATOR_CELLS = $(foreach group,AO INVBUF OA SIMPLE,$(wildcard $(GLS_CELLS)/asap7sc7p5t_$(group)_RVT_*.v)) \
  $(GLS_CELLS)/dff.v $(GLS_DIR)/asap7_flops.sv $(GLS_CELLS)/empty.v
# The whole netlist in one Verilator run needs more memory than a 24 GB machine has, and so does
# --hierarchical, whose every block run parses the whole netlist again. The netlist is split into one
# file per module instead, and each unit below gl_lsu becomes a library of its own (--lib-create),
# built one at a time from its own files. The top then only reads gl_lsu and the unit wrappers.
GLS_SPLIT := $(GLS_BUILD)/netlist
GLS_UNIT_DIR := $(GLS_BUILD)/units
GLS_UNIT_FLAGS := --cc --x-assign unique --x-initial unique -Wno-fatal -Wno-lint -Wno-style \
  --output-split 20000 --output-split-cfuncs 20000
# The unit libraries are compiled at -O0, which needs far less memory and time than -O1 on code of
# this size
GLS_UNIT_OPT ?= OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0
GLS_VERILATOR_FLAGS := $(filter-out --top-module gl_lsu -j $(TB_BUILD_JOBS),$(TB_VERILATOR_FLAGS)) \
  --build-jobs $(GLS_JOBS) --top-module gl_lsu_gate --prefix Vgl_lsu
GLS_DEFINES := $(shell sed -n 's/^+define+/+define+/p' $(GLS_ROOT)/rtl/builds/gl_lsu_vp1_vpf1_mdp1.f)

.PHONY: gls gls-test gls-reset gls-netlist gls-harness

gls: gls-reset gls-test

gls-netlist:
	@test -s $(GLS_NETLIST) || { echo "gls: no netlist at $(GLS_NETLIST) (run make synth or set GLS_NETLIST)" >&2; exit 1; }
	@test -d $(GLS_CELLS) || { echo "gls: no ASAP7 cell models in $(GLS_CELLS)" >&2; exit 1; }

gls-reset: gls-netlist
	$(GLS_DIR)/reset.sh $(GLS_NETLIST) $(GLS_BUILD)/reset $(GLS_RESET_CYCLES)

$(GLS_WRAPPER): $(GLS_ROOT)/rtl/top/gl_lsu.sv $(GLS_DIR)/netlist_wrapper.sh
	@mkdir -p $(dir $@)
	$(GLS_DIR)/netlist_wrapper.sh gl_lsu $< > $@.tmp && mv $@.tmp $@

$(GLS_SPLIT)/units.txt: $(GLS_NETLIST) $(GLS_DIR)/netlist_split.sh
	$(GLS_DIR)/netlist_split.sh $< gl_lsu $(GLS_SPLIT)

# Unit libraries
$(GLS_UNIT_DIR)/units.done: $(GLS_SPLIT)/units.txt $(GLS_MODELS) $(GLS_DIR)/asap7_flops.sv
	@rm -f $@
	@mkdir -p $(GLS_UNIT_DIR)
	@set -e; for unit in $$(cat $<); do \
	  start=$$(date +%s); \
	  rm -rf $(GLS_UNIT_DIR)/$$unit; \
	  $(VERILATOR) $(GLS_UNIT_FLAGS) --lib-create $$unit --top-module $$unit -Mdir $(GLS_UNIT_DIR)/$$unit \
	    -y $(GLS_SPLIT) +libext+.v $(GLS_SPLIT)/$$unit.v $(GLS_MODELS) $(GLS_VERILATOR_CELLS) \
	    > $(GLS_UNIT_DIR)/$$unit.log 2>&1 \
	    && $(MAKE) -s -C $(GLS_UNIT_DIR)/$$unit -f V$$unit.mk -j $(GLS_JOBS) lib$$unit.a $(GLS_UNIT_OPT) \
	    >> $(GLS_UNIT_DIR)/$$unit.log 2>&1 \
	    || { tail -n 20 $(GLS_UNIT_DIR)/$$unit.log; echo "gls: unit $$unit failed, see $(GLS_UNIT_DIR)/$$unit.log" >&2; exit 1; }; \
	  echo "gls: unit $$unit built in $$(($$(date +%s) - start)) s"; \
	done
	@touch $@

GLS_UNIT_FILES = $(foreach unit,$(shell cat $(GLS_SPLIT)/units.txt),$(GLS_UNIT_DIR)/$(unit)/$(unit).sv $(GLS_UNIT_DIR)/$(unit)/lib$(unit).a)

$(GLS_TB): $(GLS_UNIT_DIR)/units.done $(GLS_WRAPPER) $(TB_SOURCES) $(TB_HEADERS)
	@mkdir -p $(dir $@)
	@start=$$(date +%s); \
	cd $(GLS_ROOT) && $(VERILATOR) $(GLS_VERILATOR_FLAGS) -Mdir $(dir $@) $(GLS_DEFINES) \
	  rtl/common/gl_pkg.sv rtl/agu/gl_agu_pkg.sv $(GLS_WRAPPER) $(GLS_SPLIT)/gl_lsu.v $(GLS_UNIT_FILES) $(GLS_VERILATOR_CELLS) \
	  -CFLAGS -I$(HARNESS_DIR) $(TB_SOURCES) > $(GLS_BUILD)/tb.log 2>&1 \
	  || { tail -n 20 $(GLS_BUILD)/tb.log; echo "gls: harness build failed, see $(GLS_BUILD)/tb.log" >&2; exit 1; }; \
	echo "gls: harness built in $$(($$(date +%s) - start)) s"

gls-harness: gls-netlist $(GLS_TB)

# The tests keep their tests.list line under the name gls_NAME, so that a known failure of the netlist
# run is listed apart from the RTL one
GLS_PROGRAMS := $(shell awk -v only=" $(GLS_TESTS) " '!/^\#/ && NF >= 3 && $$2 != "-" && index(only, " " $$1 " ") { print $$2 }' \
  $(TB_LIST) 2>/dev/null | sort -u)

gls-test: gls-harness $(GLS_PROGRAMS:%=$(BUILD_DIR)/%.elf) $(GLS_PROGRAMS:%=$(BUILD_DIR)/%.log)
	@awk -v bin=$(GLS_TB) -v dir=$(abspath $(BUILD_DIR)) -v only=" $(GLS_TESTS) " ' \
	  /^#/ || NF < 3 || index(only, " " $$1 " ") == 0 { next } \
	  { files = $$2 == "-" ? "" : " --elf " dir "/" $$2 ".elf --log " dir "/" $$2 ".log"; options = ""; \
	    for (i = 4; i <= NF; i++) \
	      if ($$i == "--tb") { print "gls: " $$1 " needs the harness of another build" > "/dev/stderr"; exit 1 } \
	      else options = options " " $$i; \
	    found++; \
	    print "gls_" $$1, bin " --name gls_" $$1 " --seed " $$3 files options " +verilator+rand+reset+2 +verilator+seed+" $$3 } \
	  END { if (found != split(only, names, " ")) { print "gls: a test of GLS_TESTS is missing from tests.list or needs another build" > "/dev/stderr"; exit 1 } }' \
	  $(TB_LIST) > $(GLS_BUILD)/tests.txt
	@sh $(RUN_TESTS) gls-test $(GLS_BUILD)/tests $(KNOWN_FAILURES) 1 $(GLS_TIMEOUT) < $(GLS_BUILD)/tests.txt
