# OpenROAD flow configuration for the default build on ASAP7, whole or one unit
GL_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

# GL_UNIT names the unit module that make pnr lays out. Left empty, the flow
# synthesizes the whole LSU for make synth.
GL_UNIT ?=
GL_TOP := $(if $(GL_UNIT),$(GL_UNIT),gl_lsu)

export PLATFORM = asap7
export DESIGN_NAME = $(GL_TOP)
export DESIGN_NICKNAME = $(GL_TOP)

# File list
# The RTL lists are read here rather than copied. A "-f" line is followed into
# the named list, "+define+" lines become slang defines, and any other line
# that is not a source file stops the flow.
gl_list_words = $(shell sed -e 's|//.*||' -e 's|^[[:space:]]*-f[[:space:]]*|-f:|' $(1))
gl_expand = $(foreach word,$(call gl_list_words,$(1)),$(if $(filter -f:%,$(word)),$(call gl_expand,$(GL_ROOT)/$(patsubst -f:%,%,$(word))),$(word)))

GL_FILE_LIST ?= $(GL_ROOT)/rtl/gl_lsu.f
GL_LIST := $(call gl_expand,$(GL_FILE_LIST))
GL_SOURCES := $(filter %.sv %.v,$(GL_LIST))
GL_DEFINES := $(patsubst +define+%,%,$(filter +define+%,$(GL_LIST)))
GL_UNKNOWN := $(filter-out %.sv %.v +define+%,$(GL_LIST))
ifneq ($(GL_UNKNOWN),)
  $(error unhandled file list entries: $(GL_UNKNOWN))
endif
ifeq ($(GL_SOURCES),)
  $(error no sources read from $(GL_FILE_LIST))
endif

export VERILOG_FILES = $(addprefix $(GL_ROOT)/,$(GL_SOURCES))
export VERILOG_DEFINES = -D SYNTHESIS -D GL_ASAP7_MACROS $(foreach define,$(GL_DEFINES),-D $(define))

# Synthesis
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc

# Units keep their own hierarchy so that the area report can split them. A
# unit not in this build (a predictor left out) is dropped from the list.
GL_UNITS = gl_agu gl_ldq gl_stq gl_sbuf gl_dc gl_mshr gl_l2if gl_regs gl_mdp gl_at gl_vt gl_vpf
export GL_UNITS_PRESENT = $(foreach unit,$(GL_UNITS),$(if $(filter %/$(unit).sv,$(GL_SOURCES)),$(unit)))
export ADDER_MAP_FILE :=
export SDC_FILE = $(GL_ROOT)/syn/constraint.sdc
ifeq ($(GL_UNIT),)
  export SYNTH_HIERARCHICAL = 1
  export SYNTH_CANONICALIZE_TCL = $(GL_ROOT)/syn/keep_units.tcl
else
  ifeq ($(filter $(GL_UNIT),$(GL_UNITS_PRESENT)),)
    $(error GL_UNIT $(GL_UNIT) is not a unit of this build: $(GL_UNITS_PRESENT))
  endif
  export GL_UNIT
  export GL_BUDGETS ?= $(GL_ROOT)/syn/unit_budgets.txt
endif

# The load queue keeps 64 entries of 87 bits in flops (5,568 bits), and Yosys
# lists that array as a memory because it is indexed. It has about a hundred
# read ports, one per entry and more, so it cannot be a macro. The flow's
# inferred-memory limit is raised just past it, so any larger array still
# stops the flow.
export SYNTH_MEMORY_MAX_BITS = 6144

# SRAM macros
GL_MACROS = fakeram_256x64 fakeregfile_128x64 fakeregfile_64x64
export ADDITIONAL_LEFS = $(foreach macro,$(GL_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export GDS_ALLOW_EMPTY = fake.*

# Macro libraries per corner
# The macro libraries come in one typical corner, so each corner reads a copy
# with every delay, slew and timing check scaled, written into the work folder
# by make gl_macro_libs.
# Scale: medians of SS/TT (1.41 to 1.49) and FF/TT (0.70 to 0.74) over the ASAP7 RVT DFFHQNx1 clock-to-QN and BUFx2 delay tables
GL_MACRO_SCALE_WC = 1.5
GL_MACRO_SCALE_BC = 0.7
GL_MACRO_LIB_DIR = $(or $(WORK_HOME),.)/macro_libs
GL_MACRO_LIBS_WC = $(GL_MACROS:%=$(GL_MACRO_LIB_DIR)/%_WC.lib)
GL_MACRO_LIBS_BC = $(GL_MACROS:%=$(GL_MACRO_LIB_DIR)/%_BC.lib)
export ADDITIONAL_LIBS = $(GL_MACRO_LIBS_WC)

.PHONY: gl_macro_libs
gl_macro_libs: $(GL_MACRO_LIBS_WC) $(GL_MACRO_LIBS_BC)

$(GL_MACRO_LIB_DIR)/%_WC.lib: $(GL_ROOT)/syn/scale_macro_lib.py
	mkdir -p $(@D)
	python3 $< $(GL_MACRO_SCALE_WC) $(PLATFORM_DIR)/lib/NLDM/$*.lib $@

$(GL_MACRO_LIB_DIR)/%_BC.lib: $(GL_ROOT)/syn/scale_macro_lib.py
	mkdir -p $(@D)
	python3 $< $(GL_MACRO_SCALE_BC) $(PLATFORM_DIR)/lib/NLDM/$*.lib $@

# Corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(GL_MACRO_LIBS_WC)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(GL_MACRO_LIBS_BC)

# Floorplan
export MACRO_PLACE_HALO = 2 2

# Unit layouts
ifneq ($(GL_UNIT),)
  # gl_l2if has about 1,500 port bits on 480 um2 of logic, so its die is
  # sized for the pins rather than the cells.
  GL_UTILIZATION_gl_l2if = 10
  # The load queue at 4 entries keeps every one of its 3,325 port bits, more
  # than the die of 40% utilization has places for on its edge.
  GL_UTILIZATION_gl_ldq = 30
  export CORE_UTILIZATION = $(or $(GL_UTILIZATION_$(GL_UNIT)),40)
  export PLACE_DENSITY = 0.60
  # Hold is repaired to 10 ps past zero because the repair sees estimated
  # wires, and the final check at BC sees extracted ones.
  export HOLD_SLACK_MARGIN = 10
  export POST_FINAL_REPORT_TCL = $(GL_ROOT)/syn/corner_report.tcl

  # Reduced sizes
  # A unit too large to lay out beside other work is given smaller values of
  # its own size parameters here, as a Tcl dict (NAME VALUE ...). A unit over
  # 40,000 cells without such parameters is listed in GL_UNITS_TOO_LARGE, and
  # make pnr reports it as not laid out.
  GL_PARAMS_gl_mdp = SSIT_DEPTH 256 LFST_DEPTH 16 STQ_SLOTS 24
  GL_PARAMS_gl_stq = ENTRIES 12
  GL_PARAMS_gl_sbuf = LINES 2
  GL_PARAMS_gl_mshr = MSHRS 2 WBB_ENTRIES 1
  GL_PARAMS_gl_dc = SETS 8
  GL_PARAMS_gl_ldq = ENTRIES 4
  export VERILOG_TOP_PARAMS = $(GL_PARAMS_$(GL_UNIT))
endif
export GL_UNITS_TOO_LARGE =
