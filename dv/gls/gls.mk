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
GLS_JOBS ?= 2
GLS_TIMEOUT ?= 3600

# The netlist harness is the top-level harness on a wrapper that gives the netlist the RTL ports.
# Verilator cannot read the sequential cell file (its flops are UDP tables), so the flow's dff.v and
# our asap7_flops.sv stand in for it.
GLS_TB := $(GLS_BUILD)/tb/tb_top
GLS_WRAPPER := $(GLS_BUILD)/gl_lsu_gate.sv
GLS_VERILATOR_CELLS = $(foreach group,AO INVBUF OA SIMPLE,$(wildcard $(GLS_CELLS)/asap7sc7p5t_$(group)_RVT_*.v)) \
  $(GLS_CELLS)/dff.v $(GLS_DIR)/asap7_flops.sv $(GLS_CELLS)/empty.v
# Each unit of the netlist is verilated on its own (hierarchical blocks), because the whole netlist in
# one Verilator run needs more memory than the machine has. Each block run still parses the whole
# netlist and takes about 5 GB, and GLS_JOBS of them run at a time, so keep GLS_JOBS at 2 on a 24 GB
# machine.
GLS_HIER := $(GLS_BUILD)/hier_blocks.vlt
GLS_VERILATOR_FLAGS := $(filter-out --top-module gl_lsu -j $(TB_JOBS),$(TB_VERILATOR_FLAGS)) \
  --build-jobs $(GLS_JOBS) --verilate-jobs 1 --top-module gl_lsu_gate --prefix Vgl_lsu --hierarchical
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

# Every module of the netlist but the top is a unit
$(GLS_HIER): $(GLS_NETLIST)
	@mkdir -p $(dir $@)
	@{ echo '`verilator_config'; \
	  sed -n 's/^module \\\([^ ]*\) .*/hier_block -module "\1"/p' $< | grep -v '"gl_lsu"'; } > $@.tmp
	@test $$(grep -c hier_block $@.tmp) -gt 0 || { echo "gls: no unit modules in $<" >&2; exit 1; }
	@mv $@.tmp $@

$(GLS_TB): $(GLS_NETLIST) $(GLS_WRAPPER) $(GLS_HIER) $(GLS_MODELS) $(GLS_DIR)/asap7_flops.sv $(TB_SOURCES) $(TB_HEADERS)
	@mkdir -p $(dir $@)
	@start=$$(date +%s); \
	cd $(GLS_ROOT) && $(VERILATOR) $(GLS_VERILATOR_FLAGS) -Mdir $(dir $@) $(GLS_DEFINES) $(GLS_HIER) \
	  rtl/common/gl_pkg.sv $(GLS_WRAPPER) $(GLS_NETLIST) $(GLS_MODELS) $(GLS_VERILATOR_CELLS) \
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
