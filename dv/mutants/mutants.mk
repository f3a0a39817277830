# One-line RTL mutants of dv/mutants/mutants.tsv, each run on a copy of the tree
MUT_DIR := $(abspath $(patsubst %/,%,$(dir $(lastword $(MAKEFILE_LIST)))))
MUT_BUILD ?= $(abspath $(BUILD_DIR))/mut
# Rows run side by side, and each row's build gets an equal share of the cores
MUT_JOBS ?= $(shell nproc)
MUT_ENV = MUT_JOBS=$(MUT_JOBS) $(if $(MUT_BUILD_JOBS),MUT_BUILD_JOBS=$(MUT_BUILD_JOBS)) \
  $(if $(MUT_OPT),MUT_OPT="$(MUT_OPT)") $(if $(MUT_TIMEOUT),MUT_TIMEOUT=$(MUT_TIMEOUT)) \
  $(if $(MUT_OUTPUT_GROUPS),MUT_OUTPUT_GROUPS=$(MUT_OUTPUT_GROUPS))

.PHONY: mutants mutants-dc mutants-vp

mutants:
	MUT_BUILD=$(MUT_BUILD) $(MUT_ENV) $(MUT_DIR)/run.sh all

mutants-dc:
	MUT_BUILD=$(MUT_BUILD)-dc $(MUT_ENV) $(MUT_DIR)/run.sh dc mshr l2if

mutants-vp:
	MUT_BUILD=$(MUT_BUILD)-vp $(MUT_ENV) $(MUT_DIR)/run.sh at vt vpf
