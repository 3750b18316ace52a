rtl/pkg/sgr_pkg.sv
rtl/common/sgr_tmr_reg.sv
rtl/periphery/sgr_config_counters.sv
rtl/periphery/sgr_config_pixcfg.sv
rtl/periphery/sgr_config.sv
dv/unit/config/tb_config.sv
