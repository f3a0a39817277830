# One-line RTL mutants of dv/mutants/mutants.tsv, each run on a copy of the tree
MUT_DIR := $(abspath $(patsubst %/,%,$(dir $(lastword $(MAKEFILE_LIST)))))
MUT_BUILD ?= $(abspath $(BUILD_DIR))/mut

.PHONY: mutants mutants-dc

mutants:
	MUT_BUILD=$(MUT_BUILD) $(MUT_DIR)/run.sh all

mutants-dc:
	MUT_BUILD=$(MUT_BUILD)-dc $(MUT_DIR)/run.sh dc mshr l2if
