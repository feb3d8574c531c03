# Layout of one unit in ASAP7

# Unit and its netlist, given by the caller
export DESIGN_NAME ?= lnd_ctrl_unit
export DESIGN_NICKNAME = $(DESIGN_NAME)
export PLATFORM = asap7
export SDC_FILE = $(dir $(DESIGN_CONFIG))constraint.sdc
export SYNTH_NETLIST_FILES ?= $(error SYNTH_NETLIST_FILES must name the unit's netlist)

# Slow and fast corners, each with the RAM macros
export CORNER = WC
export CORNERS = WC BC
export ADDITIONAL_LIBS = $(sort $(wildcard $(PLATFORM_DIR)/lib/NLDM/fakeram7_*.lib) \
  $(wildcard $(PLATFORM_DIR)/lib/NLDM/fakeregfile_*.lib))

# Abstracts of the RAM macros with their M4 supply rails ending 72 nm short of the pins.
# Several of the platform's abstracts end them 24 nm from the pins, which no way into a pin
# can clear. They are written once for each make call, on first use.
export MACRO_LEF_DIR ?= $(WORK_HOME)/macro_lef
export ADDITIONAL_LEFS = $(eval ADDITIONAL_LEFS := $(shell python3 \
  $(dir $(DESIGN_CONFIG))macro_abstracts.py $(PLATFORM_DIR)/lef $(MACRO_LEF_DIR)))$(ADDITIONAL_LEFS)
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export GDS_ALLOW_EMPTY = fake.*

# Floorplan
export CORE_UTILIZATION ?= 40
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY ?= 0.55
export MACRO_PLACE_HALO = 2 2

# Put crossbar pins on every track of the die edge, because its 17,362 pins
# need more places than every second track gives
ifeq ($(DESIGN_NAME),lnd_xbar)
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks
endif

# Repair hold to 20 ps above zero, because the final extraction of a slice
# left 15 endpoints 2.5 ps short at BC when repair stopped at zero
export HOLD_SLACK_MARGIN ?= 20

# Time reset recovery and removal from the clock tree on
export PRE_CTS_TCL = $(dir $(DESIGN_CONFIG))reset_timing.tcl

# Move the port clock onto the built tree, then repair timing in that hook instead of in the
# clock tree step, which would pad every input for the whole insertion delay
export SKIP_CTS_REPAIR_TIMING = 1
export POST_CTS_TCL = $(dir $(DESIGN_CONFIG))port_clock.tcl

# Figures of each corner after the final extraction
export POST_FINAL_REPORT_TCL = $(dir $(DESIGN_CONFIG))corner_report.tcl
