# Lindy-LLC build and test

include tools/tools.mk

export TMPDIR := /tmp
export SIM_CMD SIM_SEED_OPT SIM_PARAM_OPT SIM_RANDOM_INIT_OPT SIM_CACHE_OPT SIM_STATUS_OPT \
  SIM_REFUSED_WORD

TOP := lnd_llc
RTL_FILES := rtl/lnd_llc.f
DMC_TOP := lnd_dmc
DMC_FILES := rtl/lnd_dmc.f
BUILD := build
JOBS ?= $(shell nproc)

# Lint waivers, each with its reason
#   UNUSEDPARAM, unused-package-parameter: the package holds figures and
#     codes that some units do not use
#   unused-but-set-variable: some signals are read only by the bound checkers
#   unused-subroutine: the RAM wrapper's bit-flip task is called only by testbenches
#   unused-def (controller only): the controller's RAM shapes use few of the macro models
#     that rtl/macros.f lists for both blocks
VERILATOR_LINT := verilator -Wall --lint-only -Wno-UNUSEDPARAM -f rtl/macros.f
SLANG_LINT := slang -Weverything -Werror -Wno-unused-package-parameter \
  -Wno-unused-but-set-variable -Wno-unused-subroutine -f rtl/macros.f

.PHONY: all lint $(LINT_CHECKS) test test-vlt coverage elab format model mutants synth pnr clean formal formal-faults

all: lint test elab

# The lint checks of both blocks run side by side, each with its output kept together
LINT_CHECKS := lint-verilator-1024 lint-verilator-16 lint-slang lint-dmc-verilator lint-dmc-slang \
  lint-format

lint:
	@$(MAKE) --no-print-directory -j $(JOBS) --output-sync=target $(LINT_CHECKS)
	@echo "lint: passed"

lint-verilator-1024:
	@echo "lint: Verilator -Wall on $(TOP) at 1024 sets"
	$(VERILATOR_LINT) --top-module $(TOP) -f $(RTL_FILES)

lint-verilator-16:
	@echo "lint: Verilator -Wall on $(TOP) at 16 sets"
	$(VERILATOR_LINT) --top-module $(TOP) -f $(RTL_FILES) -GSetsPerSlice=16

lint-slang:
	@echo "lint: slang on $(TOP)"
	$(SLANG_LINT) --top $(TOP) -f $(RTL_FILES)

lint-dmc-verilator:
	@echo "lint: Verilator -Wall on $(DMC_TOP)"
	$(VERILATOR_LINT) --top-module $(DMC_TOP) -f $(DMC_FILES)

lint-dmc-slang:
	@echo "lint: slang on $(DMC_TOP)"
	$(SLANG_LINT) -Wno-unused-def --top $(DMC_TOP) -f $(DMC_FILES)

lint-format:
	@echo "lint: Verible formatting of the RTL and testbench"
	@for file in $(shell git ls-files 'rtl/*.sv' 'dv/*.sv'); do \
	  verible-verilog-format --verify $$file > /dev/null 2>&1 || { echo "not formatted: $$file"; exit 1; }; \
	done

format:
	verible-verilog-format --inplace $(shell git ls-files 'rtl/*.sv' 'dv/*.sv')

# ONLY narrows a run to the tests whose names match a regular expression
ONLY ?=
ONLY_OPT := $(if $(ONLY),--only '$(ONLY)')

test:
	python3 dv/regress.py --tool sim -j $(JOBS) $(ONLY_OPT)

# The same tests under Verilator, without coverage
test-vlt:
	python3 dv/regress.py --tool vlt --out $(BUILD)/vlt -j $(JOBS) $(ONLY_OPT)

# Line, branch and cover-point coverage of every Verilator test, merged into one data file
COVERAGE := $(BUILD)/coverage

coverage:
	rm -rf $(COVERAGE)/coverage $(COVERAGE)/merged.dat
	@status=0; \
	python3 dv/regress.py --tool vlt --coverage --out $(COVERAGE) -j $(JOBS) || status=1; \
	verilator_coverage --write $(COVERAGE)/merged.dat $(COVERAGE)/coverage/*.dat || status=1; \
	python3 dv/coverage/report.py $(COVERAGE)/merged.dat --missed $(COVERAGE)/missed.txt || status=1; \
	python3 dv/coverage/check_points.py $(COVERAGE)/merged.dat || status=1; \
	exit $$status

elab:
	@mkdir -p $(BUILD)/elab
	@echo "elab: elaborating $(TOP) and refusing latches, loops, undriven and multiply driven nets"
	$(ELAB_CMD) --top $(TOP) -f $(RTL_FILES) > $(BUILD)/elab/elab.log 2>&1 \
	  || (cat $(BUILD)/elab/elab.log; exit 1)
	@tail -5 $(BUILD)/elab/elab.log
	@echo "elab: elaborating $(DMC_TOP) and refusing latches, loops, undriven and multiply driven nets"
	$(ELAB_CMD) --top $(DMC_TOP) -f $(DMC_FILES) > $(BUILD)/elab/elab_dmc.log 2>&1 \
	  || (cat $(BUILD)/elab/elab_dmc.log; exit 1)
	@tail -5 $(BUILD)/elab/elab_dmc.log
	@echo "elab: passed"

model:
	MODEL_BUILD_DIR=$(CURDIR)/$(BUILD)/murphi sh dv/murphi/run.sh

# Full-size synthesis at the slow corner; SYNTH_TOP=lnd_slice takes one slice, and
# SYNTH_TOP=lnd_dmc the DRAM controller
SYNTH_TOP ?= $(TOP)
SYNTH_FILES := $(if $(filter lnd_dmc%,$(SYNTH_TOP)),$(DMC_FILES),$(RTL_FILES))
SYNTH_PARAMS ?= $(if $(filter lnd_dmc%,$(SYNTH_TOP)),,SetsPerSlice=1024)

synth:
	@mkdir -p $(BUILD)/synth/$(SYNTH_TOP)
	@echo "synth: $(SYNTH_TOP) with $(SYNTH_PARAMS), reports in $(BUILD)/synth/$(SYNTH_TOP)"
	{ $(SYNTH_CMD) $(SYNTH_TOP) $(SYNTH_FILES) syn/$(SYNTH_TOP).sdc $(BUILD)/synth/$(SYNTH_TOP) \
	  $(JOBS) $(SYNTH_PARAMS) 2>&1; echo $$? > $(BUILD)/synth/$(SYNTH_TOP)/status; } \
	  | tee $(BUILD)/synth/$(SYNTH_TOP)/synth.log
	@exit $$(cat $(BUILD)/synth/$(SYNTH_TOP)/status)

# Layout of each unit at 16 sets per slice with its equivalence proof, then gate-level tests of
# the block's netlist; give -k to go on past a failed unit
include tools/pnr.mk

pnr: pnr-units pnr-gate-reset pnr-gate-random

clean:
	rm -rf $(BUILD)

# Proofs at small sizes, at most four at a time
FORMAL_JOBS ?= $(shell n=$$(nproc); [ $$n -gt 4 ] && n=4; echo $$n)

formal:
	python3 dv/formal/run.py -j $(FORMAL_JOBS)

# Each planted fault of dv/formal/faults.tsv, applied to a copy, must fail its proof
formal-faults:
	python3 dv/formal/run.py --faults -j $(FORMAL_JOBS)

# Mutants whose units pass their own tests, from the cache's table and the controller's in one
# pool; these are deliberate test bugs
MUTANT_UNITS ?= evict,data_array,xbar,part_ctrl,port,tag_pipe,mshr,maint,maint_walk,stash,part_count
DMC_MUTANT_UNITS ?= dmc_port,dmc_cdc,dmc_regs,dmc_dispatch,dmc_queue,dmc_sched,dmc_dfi,dmc_maint,dmc_seq

mutants:
	python3 dv/mutants/run.py --table dv/mutants/mutants.tsv --table dv/mutants/dmc_mutants.tsv \
	  -j $(JOBS) --units $(MUTANT_UNITS),$(DMC_MUTANT_UNITS)
