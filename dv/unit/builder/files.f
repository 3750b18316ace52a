rtl/pkg/sgr_pkg.sv
rtl/common/sgr_fifo.sv
rtl/periphery/sgr_builder_rr.sv
rtl/periphery/sgr_builder_sum.sv
rtl/periphery/sgr_builder_merge.sv
rtl/periphery/sgr_event_builder.sv
dv/unit/builder/tb_builder.sv
