rtl/pkg/sgr_pkg.sv
rtl/common/sgr_fifo.sv
rtl/periphery/sgr_encoder_tree.sv
rtl/periphery/sgr_encoder_compact.sv
rtl/periphery/sgr_encoder_pack.sv
rtl/periphery/sgr_hit_encoder.sv
dv/unit/encoder/tb_encoder.sv
