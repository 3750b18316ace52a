# Record store of the cluster builder with its four register files, hardened
# as a macro of the cluster builder
export DESIGN_NAME = sgr_cluster_store
export DESIGN_NICKNAME = cluster_store
# The record is the column, row, region record and 16 fine codes of FINE_W 4
export VERILOG_TOP_PARAMS = DATA_W 222 MERGE_MAX 4

include $(dir $(DESIGN_CONFIG))../common.mk

# Register file macros
# The RAM wrapper maps the 64-entry store to fakeregfile_64x64 macros only
# when SGR_RAM_MACROS is defined, so the flow's synthesis defines it. The
# macro library has one typical corner, and common.mk adds ADDITIONAL_LIBS to
# both the WC and the BC corner, so both corners time the macros with it.
export VERILOG_DEFINES = -D SGR_RAM_MACROS
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeregfile_64x64.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeregfile_64x64.lib

# Macro placement
# The macros have all their pins on one edge, so two sit on the left core
# edge mirrored and two on the right edge unmirrored, with the pins facing
# the logic between them.
export MACRO_PLACEMENT_TCL = $(SGR_ROOT)/syn/pnr/cluster_store/macro_place.tcl
export SGR_MACRO_COUNT = 4
export CORE_UTILIZATION = 40

# Block power grid
# The cluster builder routes and straps its power on M6 and above over the
# store, so the store keeps to M5 and brings its power pins out on M5. The
# register files take their power from the M5 stripes through their M4 pins.
export PDN_TCL = $(SGR_ROOT)/syn/pnr/cluster_store/pdn.tcl
export MAX_ROUTING_LAYER = M5

# Hold margin
# As in the region, repair aims 10 ps above zero so that the wires of
# detailed routing cannot take a repaired input path below zero.
export HOLD_SLACK_MARGIN = 10
