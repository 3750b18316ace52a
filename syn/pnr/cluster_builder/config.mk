# Cluster builder at the 40 rows of the rate point, its record store on four
# register file macros. At the full 80 rows it synthesizes to about 52,000
# cells in make synth (the row tables grow with the rows), more than we lay
# out whole, and at 40 rows to about 39,600.
export DESIGN_NAME = sgr_cluster_builder
export DESIGN_NICKNAME = cluster_builder
export VERILOG_TOP_PARAMS = FINE_W 4 REGION_ROWS 40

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
export MACRO_PLACEMENT_TCL = $(SGR_ROOT)/syn/pnr/cluster_builder/macro_place.tcl
export SGR_MACRO_COUNT = 4
export CORE_UTILIZATION = 40
