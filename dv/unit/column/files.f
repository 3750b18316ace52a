rtl/pkg/sgr_pkg.sv
dv/unit/column/tb_column_pkg.sv
rtl/common/sgr_fifo.sv
rtl/common/sgr_reset_pipe.sv
rtl/matrix/sgr_column_delay.sv
rtl/matrix/sgr_column_sum.sv
rtl/matrix/sgr_column_tally.sv
rtl/matrix/sgr_column_arbiter.sv
rtl/matrix/sgr_column_base.sv
rtl/matrix/sgr_column.sv
rtl/matrix/sgr_matrix.sv
dv/unit/column/tb_region_stub.sv
dv/unit/column/tb_column.sv
