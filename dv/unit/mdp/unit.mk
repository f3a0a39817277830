# Store-set predictor unit testbench (gl_mdp): make unit-mdp

MDU_DIR := $(abspath $(patsubst %/,%,$(dir $(lastword $(MAKEFILE_LIST)))))
MDU_ROOT := $(abspath $(MDU_DIR)/../../..)
BUILD_DIR ?= build
VERILATOR ?= verilator
MDU_BUILD := $(abspath $(BUILD_DIR))/unit_mdp
MDU_BIN := $(MDU_BUILD)/mdp_tb
MDU_TESTS_DIR := $(abspath $(MDU_DIR)/../../tests)
KNOWN_FAILURES ?= $(MDU_TESTS_DIR)/known_failures.txt
MDU_JOBS ?= $(shell nproc)
MDU_TIMEOUT ?= 300

# The bench shortens the periodic clear of the valid bits from 2^20 cycles to 256
MDU_CLEAR_PERIOD := 256

MDU_RTL := rtl/common/gl_pkg.sv rtl/mdp/gl_mdp_pkg.sv rtl/common/gl_ram_1r1w.sv rtl/mdp/gl_mdp.sv
MDU_SOURCES := $(addprefix $(MDU_DIR)/,mdp_tests.cpp mdp_model.cpp)
MDU_HEADERS := $(wildcard $(MDU_DIR)/*.h)

# Test name and seed
MDU_TESTS := \
  alloc:1 \
  merge:1 \
  lfst:1 \
  clear:1 \
  gate:1 \
  disable:1 \
  chain:1 \
  squash:1 \
  reuse:1 \
  clear_train:1 \
  rewind:1 \
  rewind_sets:1 \
  wake_at_dispatch:1 \
  rewind_reuse:1 \
  rewind_dispatch:1 \
  train_flush:1 \
  disable_chain:1 \
  atomic_one_tag:1 \
  random:1 \
  random:2 \
  random:3 \
  random_reset:4 \
  random_reset:5 \
  random_atomic:6 \
  random_atomic:7

MDU_COMMON_FLAGS := --cc --exe --build -j $(MDU_JOBS) --top-module gl_mdp \
  -GCLEAR_PERIOD=$(MDU_CLEAR_PERIOD) \
  --assert --x-assign unique --x-initial unique -O2 \
  -Wno-fatal -Wno-lint -Wno-style \
  -CFLAGS "-std=c++17 -O1 -I$(MDU_DIR) -DMDP_CLEAR_PERIOD=$(MDU_CLEAR_PERIOD)" \
  -o mdp_tb
MDU_VERILATOR_FLAGS := $(MDU_COMMON_FLAGS) -Mdir $(MDU_BUILD)

# make unit-mdp-reduced: the same tests on the reduced size of the layout (GL_PARAMS_gl_mdp in
# syn/config.mk), with the model built at the same size
MDU_REDUCED_SSIT_DEPTH := 256
MDU_REDUCED_LFST_DEPTH := 16
MDU_REDUCED_STQ_SLOTS := 24
MDU_REDUCED_BUILD := $(abspath $(BUILD_DIR))/unit_mdp_reduced
MDU_REDUCED_BIN := $(MDU_REDUCED_BUILD)/mdp_tb
MDU_REDUCED_FLAGS := $(MDU_COMMON_FLAGS) -Mdir $(MDU_REDUCED_BUILD) \
  -GSSIT_DEPTH=$(MDU_REDUCED_SSIT_DEPTH) -GLFST_DEPTH=$(MDU_REDUCED_LFST_DEPTH) \
  -GSTQ_SLOTS=$(MDU_REDUCED_STQ_SLOTS) \
  -CFLAGS "-DMDP_SSIT_DEPTH=$(MDU_REDUCED_SSIT_DEPTH) -DMDP_LFST_DEPTH=$(MDU_REDUCED_LFST_DEPTH)" \
  -CFLAGS "-DMDP_STQ_SLOTS=$(MDU_REDUCED_STQ_SLOTS)"

.PHONY: unit-mdp unit-mdp-build unit-mdp-reduced

unit-mdp-build: $(MDU_BIN)

$(MDU_BIN): $(MDU_SOURCES) $(MDU_HEADERS) $(MDU_DIR)/unit.mk $(addprefix $(MDU_ROOT)/,$(MDU_RTL))
	@mkdir -p $(MDU_BUILD)
	cd $(MDU_ROOT) && $(VERILATOR) $(MDU_VERILATOR_FLAGS) $(MDU_RTL) $(MDU_SOURCES)

# Same runner and known-failures list as the other benches
unit-mdp: $(MDU_BIN)
	@for t in $(MDU_TESTS); do \
	  name=$${t%%:*}; seed=$${t##*:}; \
	  echo "$$t $(MDU_BIN) --test $$name --seed $$seed +verilator+rand+reset+2 +verilator+seed+$$seed $(UNIT_PLUSARGS)"; \
	done | sh $(MDU_TESTS_DIR)/run_tests.sh unit-mdp $(MDU_BUILD)/logs $(KNOWN_FAILURES) $(MDU_JOBS) $(MDU_TIMEOUT)

$(MDU_REDUCED_BIN): $(MDU_SOURCES) $(MDU_HEADERS) $(MDU_DIR)/unit.mk $(addprefix $(MDU_ROOT)/,$(MDU_RTL))
	@mkdir -p $(MDU_REDUCED_BUILD)
	cd $(MDU_ROOT) && $(VERILATOR) $(MDU_REDUCED_FLAGS) $(MDU_RTL) $(MDU_SOURCES)

unit-mdp-reduced: $(MDU_REDUCED_BIN)
	@for t in $(MDU_TESTS); do \
	  name=$${t%%:*}; seed=$${t##*:}; \
	  echo "$$t $(MDU_REDUCED_BIN) --test $$name --seed $$seed +verilator+rand+reset+2 +verilator+seed+$$seed"; \
	done | sh $(MDU_TESTS_DIR)/run_tests.sh unit-mdp-reduced $(MDU_REDUCED_BUILD)/logs $(KNOWN_FAILURES) \
	  $(MDU_JOBS) $(MDU_TIMEOUT)
