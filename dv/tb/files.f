dv/tb/testbench.vlt
-f rtl/sgr_top.f
+incdir+dv/tests
dv/tb/sgr_tb_pkg.sv
dv/model/sgr_ref_model.sv
dv/tb/sgr_scoreboard.sv
dv/tb/sgr_pll_model.sv
dv/tb/sgr_cmd_bfm.sv
dv/tb/sgr_lane_rx.sv
dv/tb/sgr_fe_bfm.sv
dv/tb/sgr_cover.sv
dv/tb/tb_top.sv
