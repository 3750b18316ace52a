# Region instances as the hardened macro
setparam -unset BUFFER_DEPTH -unset MAX_LATENCY -unset FINE_W t:sgr_region
read_liberty -lib -overwrite -setattr liberty_cell $::env(SGR_REGION_LIB)
hierarchy -check -top $::env(DESIGN_NAME)
