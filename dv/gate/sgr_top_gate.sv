// Stands in for sgr_top in the top-level testbench and holds the netlist
module sgr_top
  import sgr_pkg::*;
#(
    parameter int unsigned REGION_COLS = 4,
    parameter int unsigned REGION_ROWS = 4,
    parameter int unsigned BUFFER_DEPTH = 12,
    parameter int unsigned N_LANES = 1,
    parameter int unsigned MAX_LATENCY = 511,
    parameter int unsigned FINE_W = 4
) (
    input  logic                                             i_clk,
    input  logic                                             i_rst_n,
    input  logic                                             i_bx_strobe,
    input  logic [                                      3:0] i_cmd_data,
    input  logic                                             i_cmd_valid,
    input  logic [REGION_COLS*REGION_ROWS*REGION_PIXELS-1:0] i_disc,
    input  logic [REGION_COLS*REGION_ROWS*REGION_PIXELS-1:0] i_tdc_hit,
    input  logic [REGION_COLS*REGION_ROWS*REGION_PIXELS*FINE_W-1:0] i_tdc_code,
    output logic [REGION_COLS*REGION_ROWS*REGION_PIXELS-1:0] o_inject,
    output logic [                            N_LANES*8-1:0] o_lane_data
);

  // The netlist is synthesized for one parameter set only
  if (REGION_COLS != 4 || REGION_ROWS != 4 || BUFFER_DEPTH != 12 || N_LANES != 1
      || MAX_LATENCY != 511 || FINE_W != 4) begin : g_bad_parameters
    $error("sgr_top netlist: synthesized for 4 x 4 regions, depth 12, one lane, latency 511, FINE_W 4");
  end

  sgr_top_netlist u_netlist (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_bx_strobe(i_bx_strobe),
      .i_cmd_data (i_cmd_data),
      .i_cmd_valid(i_cmd_valid),
      .i_disc     (i_disc),
      .i_tdc_hit  (i_tdc_hit),
      .i_tdc_code (i_tdc_code),
      .o_inject   (o_inject),
      .o_lane_data(o_lane_data)
  );

endmodule
