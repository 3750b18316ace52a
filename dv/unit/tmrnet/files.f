rtl/pkg/sgr_pkg.sv
build/tmrnet/sgr_config_syn.v
build/tmrnet/sgr_config_merge.v
dv/unit/tmrnet/tb_tmrnet.sv
