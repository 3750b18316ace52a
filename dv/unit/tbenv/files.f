dv/tb/testbench.vlt
dv/tb/sgr_tb_pkg.sv
dv/tb/sgr_pll_model.sv
dv/tb/sgr_cmd_bfm.sv
dv/tb/sgr_lane_rx.sv
dv/unit/tbenv/tb_link_tx.sv
dv/unit/tbenv/tb_tbenv.sv
