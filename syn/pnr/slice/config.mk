# Matrix slice of 4 x 8 regions, each region placed as the hardened macro
export DESIGN_NAME = sgr_matrix
export DESIGN_NICKNAME = slice
export VERILOG_TOP_PARAMS = REGION_COLS 4 REGION_ROWS 8 BUFFER_DEPTH 12 MAX_LATENCY 511

include $(dir $(DESIGN_CONFIG))../common.mk

# Region abstract from the region run
# The region is not in ADDITIONAL_LIBS because synthesis would then read its
# timing model before the RTL, and the parameters that the columns pass to
# each region instance have no place on a liberty cell. Synthesis instead
# blackboxes the region from its RTL, and region_macro.tcl drops the
# parameters and links the instances to the timing model.
REGION_RESULTS = $(SGR_ROOT)/build/pnr/region/results/asap7/region/base
export SGR_REGION_LIB = $(REGION_RESULTS)/sgr_region_WC.lib
export SYNTH_BLACKBOXES = sgr_region
export SYNTH_CANONICALIZE_TCL = $(SGR_ROOT)/syn/pnr/slice/region_macro.tcl
export ADDITIONAL_LEFS = $(REGION_RESULTS)/sgr_region.lef
export ADDITIONAL_GDS = $(REGION_RESULTS)/6_final.gds
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(REGION_RESULTS)/sgr_region_WC.lib
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(REGION_RESULTS)/sgr_region_BC.lib

# Power grid over the region macros, which bring their power out on M5
# That grid puts an M5 and M6 ring around the core, about 1.7 um wide,
# which does not fit the flow's default core margin of 1 um.
export PDN_TCL = $(PLATFORM_DIR)/openRoad/pdn/BLOCKS_grid_strategy.tcl
export CORE_MARGIN = 2

export SGR_ASYNC_INPUTS = i_disc*

export CORE_UTILIZATION = 40
export PLACE_DENSITY = 0.60
