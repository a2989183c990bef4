PNR_CONFIG_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))

export PLATFORM = asap7
export DESIGN_NAME = fbd_top
export DESIGN_NICKNAME = fbd_top

# the gate netlist comes from synthesis outside the flow
export SYNTH_NETLIST_FILES ?= $(RESULTS_DIR)/1_2_yosys.v
export SDC_FILE = $(abspath $(PNR_CONFIG_DIR)/../fbd_top.sdc)

# every macro that the RAM wrappers can select
PNR_MACROS = fakeram7_256x256 fakeram7_64x256 fakeram_256x128 fakeram7_2048x39 \
	fakeram_256x64 fakeram7_128x64 fakeram7_256x32 fakeregfile_128x64 fakeregfile_64x64
export ADDITIONAL_LEFS = $(foreach macro,$(PNR_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(PNR_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*

# slow corner drives the repairs, and both corners are reported
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# The macros hold about 70% of the cell area, so the core is sized for them.
export CORE_UTILIZATION = 45
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export MACRO_PLACE_HALO = 5 5

# register file pins reached on M4 alone
export POST_PDN_TCL = $(PNR_CONFIG_DIR)/macro_pin_access.tcl

# the machine is shared with other jobs
export NUM_CORES := $(shell cores=$$(nproc); echo $$((cores < 4 ? cores : 4)))

# Recovery and removal are left out until the reset trees are buffered.
export PRE_FLOORPLAN_TCL = $(PNR_CONFIG_DIR)/data_pins_only.tcl
export PRE_GLOBAL_PLACE_TCL = $(PNR_CONFIG_DIR)/data_pins_only.tcl
export PRE_RESIZE_TCL = $(PNR_CONFIG_DIR)/data_pins_only.tcl

# The preset and clear arcs are timed from the clock tree on, once the reset
# trees are buffered, so that the repairs there size the core reset assertion.
export PRE_CTS_TCL = $(PNR_CONFIG_DIR)/reset_arcs.tcl
export PRE_GLOBAL_ROUTE_TCL = $(PNR_CONFIG_DIR)/reset_arcs.tcl

# limits and hold repaired again on extracted wires after detailed routing
export POST_DETAIL_ROUTE_TCL = $(PNR_CONFIG_DIR)/routed_repair.tcl

# Hold is repaired with 30 ps to spare on the global routes, because extraction
# after detailed routing puts paths from macro outputs up to about 30 ps below
# their estimate. The routed repair mends what is still left.
export HOLD_SLACK_MARGIN = 30

# slack per corner, wiring and area for the report, with the core soft reset
export POST_FINAL_REPORT_TCL = $(PNR_CONFIG_DIR)/corner_report.tcl
export CORE_RESET_REPORT = 1
