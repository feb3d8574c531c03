# Lindy-LLC build and test

include tools/tools.mk

export TMPDIR := /tmp
export SIM_CMD SIM_SEED_OPT SIM_PARAM_OPT

TOP := lnd_llc
RTL_FILES := rtl/lnd_llc.f
BUILD := build
JOBS ?= $(shell nproc)

# Lint waivers, each with its reason
#   UNUSEDPARAM, unused-package-parameter: the package holds figures and
#     codes that some units do not use
#   unused-but-set-variable: some signals are read only by the bound checkers
VERILATOR_LINT := verilator -Wall --lint-only -Wno-UNUSEDPARAM
SLANG_LINT := slang -Weverything -Werror -Wno-unused-package-parameter \
  -Wno-unused-but-set-variable

.PHONY: all lint test elab model mutants clean

all: lint test elab

lint:
	@echo "lint: Verilator -Wall on $(TOP) at 1024 and 16 sets"
	$(VERILATOR_LINT) --top-module $(TOP) -f $(RTL_FILES)
	$(VERILATOR_LINT) --top-module $(TOP) -f $(RTL_FILES) -GSetsPerSlice=16
	@echo "lint: slang on $(TOP)"
	$(SLANG_LINT) --top $(TOP) -f $(RTL_FILES)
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
MUTANT_UNITS ?= evict,data_array,xbar,part_ctrl

mutants:
	python3 dv/mutants/run.py --units $(MUTANT_UNITS)
