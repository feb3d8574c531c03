# Layout, equivalence and gate-level hooks

PNR_BUILD = $(BUILD)/pnr
PNR_UNITS ?= lnd_ctrl_unit lnd_port lnd_xbar lnd_slice
PNR_THREADS ?= 4
PNR_SETS ?= 16

# Wall budget of each equivalence proof in seconds
export PNR_EQ_WALL ?= 3600

# Parameters of each unit at the reduced size
PNR_PARAMS_lnd_slice = SetsPerSlice=$(PNR_SETS)

# Gate-level simulation from unknown state: the PDK's cell models without their timing
GATE_CELL_MODELS = $(sort $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*RVT*.v)) \
  $(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v
GATE_SIM_CMD ?= poppy sim -nospecify
GATE_NETLIST = $(PNR_BUILD)/gate/lnd_llc_netlist.v
GATE_SEED ?= 1
GATE_TOP_ARGS ?= +test=random +txns=40

.PHONY: pnr-units pnr-links pnr-gate-reset pnr-gate-random $(addprefix pnr-,$(PNR_UNITS))

pnr-units: $(addprefix pnr-,$(PNR_UNITS))

# One unit: synthesis, layout, figures and equivalence proof
$(addprefix pnr-,$(PNR_UNITS)): pnr-%:
	sh tools/pnr_unit.sh $* $(PNR_BUILD)/$* $(PNR_THREADS) $(PNR_PARAMS_$*)

# Split of the worst paths over each link between units, in the whole block at full size with
# the unit borders kept, from which the link times of the constraints are taken
pnr-links:
	@mkdir -p $(PNR_BUILD)/links
	@echo "pnr links: whole block with the unit borders kept, log in $(PNR_BUILD)/links/synth.log"
	gatesyn tools/link_split.tcl $(RTL_FILES) syn/$(TOP).sdc $(PNR_THREADS) SetsPerSlice=1024 \
	  > $(PNR_BUILD)/links/synth.log 2>&1 || (tail -20 $(PNR_BUILD)/links/synth.log; exit 1)
	@grep -E '^(cells|registers|area|worst slack|total negative slack) ' $(PNR_BUILD)/links/synth.log
	python3 tools/link_split.py $(PNR_BUILD)/links/synth.log

# Netlist of the whole block at the reduced size, renamed for its simulation wrapper
$(GATE_NETLIST): $(shell cat $(RTL_FILES)) syn/$(TOP).sdc
	@mkdir -p $(PNR_BUILD)/gate
	@echo "pnr gate: synthesis of $(TOP) at $(PNR_SETS) sets per slice"
	$(SYNTH_CMD) $(TOP) $(RTL_FILES) syn/$(TOP).sdc $(PNR_BUILD)/gate/synth $(PNR_THREADS) \
	  SetsPerSlice=$(PNR_SETS) > $(PNR_BUILD)/gate/synth.log 2>&1 \
	  || (tail -20 $(PNR_BUILD)/gate/synth.log; exit 1)
	@grep -E '^(cells|registers|area|worst slack) ' $(PNR_BUILD)/gate/synth.log
	sed 's/^module $(TOP)(/module $(TOP)_netlist(/' $(PNR_BUILD)/gate/synth/$(TOP).v > $(GATE_NETLIST)
	@grep -q '^module $(TOP)_netlist(' $(GATE_NETLIST) || (echo "pnr gate: netlist not renamed"; exit 1)

# Reset from unknown state on the netlist
pnr-gate-reset: $(GATE_NETLIST)
	@echo "pnr gate: reset from unknown state"
	$(GATE_SIM_CMD) -f dv/gate/tb_gate_reset.f $(GATE_NETLIST) $(GATE_CELL_MODELS) \
	  --top tb_gate_reset --seed $(GATE_SEED) > $(PNR_BUILD)/gate/reset.log 2>&1; \
	  code=$$?; grep 'tb_gate_reset\|ERROR\|passed,' $(PNR_BUILD)/gate/reset.log; \
	  grep -q '^[1-9][0-9]* passed, 0 failed' $(PNR_BUILD)/gate/reset.log && exit $$code; exit 1

# One top-level test on the netlist
pnr-gate-random: $(GATE_NETLIST)
	@echo "pnr gate: top-level test $(GATE_TOP_ARGS) on the netlist"
	$(GATE_SIM_CMD) -f dv/gate/tb_top_gate.f $(GATE_NETLIST) $(GATE_CELL_MODELS) \
	  --top tb_top --seed $(GATE_SEED) +seed=$(GATE_SEED) $(GATE_TOP_ARGS) \
	  > $(PNR_BUILD)/gate/top.log 2>&1; \
	  code=$$?; grep 'tb_top\|ERROR\|passed,' $(PNR_BUILD)/gate/top.log | tail -20; \
	  grep -q '^[1-9][0-9]* passed, 0 failed' $(PNR_BUILD)/gate/top.log && exit $$code; exit 1
