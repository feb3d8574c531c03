# Team tools: simulator, synthesis, router and equivalence checker

# Simulator, one thread a run, because the runners start one run per core and more threads than
# cores doubled the CPU time of make test. A run ends at its twentieth error, which fails it
# anyway, rather than print errors until its watchdog.
SIM_CMD ?= poppy sim --threads 1 --build-threads 1 --stop-after-errors 20
SIM_SEED_OPT ?= --seed
SIM_PARAM_OPT ?= -G
SIM_RANDOM_INIT_OPT ?= --two-state=random:1 --two-state-module lnd_llc

# Folder option of the simulator's cache of compiled work, which the regression runner names. It
# rebuilds what a changed source touches, and saves about one CPU second of every run after a
# testbench's first.
SIM_CACHE_OPT ?= --cache

# Status file of a run, whose first word tells a refused source from a failed run
SIM_STATUS_OPT ?= --status
SIM_REFUSED_WORD ?= refused

# Elaboration check: no latch, loop, undriven or multiply driven net. The RAM macro models
# declare the macros' ports and are trusted, not checked.
ELAB_CMD ?= gatesyn lint --rules chip --no-latches $(addprefix --ours ,$(shell cat rtl/macros.f))

# Synthesis: TOP FILE_LIST SDC OUT_DIR THREADS, then parameters NAME=VALUE
SYNTH_CMD ?= gatesyn tools/synth.tcl
