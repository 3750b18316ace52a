-Wno-SPECIFYIGN
rtl/pkg/sgr_pkg.sv
-f build/tmrnet/cells.f
build/tmrnet/sgr_config_syn.v
build/tmrnet/sgr_config_merge.v
dv/unit/tmrnet/tb_tmrnet.sv
