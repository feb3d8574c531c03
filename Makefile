# Lindy-LLC build and test

include tools/tools.mk

export TMPDIR := /tmp
export SIM_CMD SIM_SEED_OPT SIM_PARAM_OPT

TOP := lnd_llc
RTL_FILES := rtl/lnd_llc.f
BUILD := build
JOBS ?= $(shell nproc)

# Lint waivers, each with its reason
#   UNUSEDPARAM: the package holds figures that some builds do not use
VERILATOR_LINT := verilator -Wall --lint-only -Wno-UNUSEDPARAM

.PHONY: all lint test elab model mutants clean

all: lint test elab

lint:
	@echo "lint: Verilator -Wall on $(TOP) at 1024 and 16 sets"
	$(VERILATOR_LINT) --top-module $(TOP) -f $(RTL_FILES)
	$(VERILATOR_LINT) --top-module $(TOP) -f $(RTL_FILES) -GSetsPerSlice=16
	@echo "lint: slang on $(TOP)"
	slang --top $(TOP) -f $(RTL_FILES) -Weverything
	@echo "lint: passed"

test:
	python3 dv/regress.py -j $(JOBS)

elab:
	@mkdir -p $(BUILD)/elab
	@echo "elab: elaborating $(TOP) and refusing latches, loops, undriven and multiply driven nets"
	$(ELAB_CMD) --top $(TOP) -f $(RTL_FILES) > $(BUILD)/elab/elab.log 2>&1 \
	  || (cat $(BUILD)/elab/elab.log; exit 1)
	@tail -5 $(BUILD)/elab/elab.log
	@echo "elab: passed"

model:
	bash dv/murphi/run.sh $(BUILD)/murphi

clean:
	rm -rf $(BUILD)

# Mutants whose units pass their own tests; these are deliberate test bugs
MUTANT_UNITS ?= evict,data_array

mutants:
	python3 dv/mutants/run.py --units $(MUTANT_UNITS)
