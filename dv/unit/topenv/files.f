dv/tb/testbench.vlt
dv/tb/sgr_tb_pkg.sv
dv/model/sgr_ref_model.sv
dv/tb/sgr_scoreboard.sv
dv/tb/sgr_pll_model.sv
dv/tb/sgr_fe_bfm.sv
dv/unit/topenv/tb_topenv.sv
