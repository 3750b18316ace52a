// Reset synchronizer for the synchronous reset of the whole block
module sgr_reset_sync #(
    parameter int unsigned STAGES = 2
) (
    input  logic i_clk,
    input  logic i_rst_n,
    output logic o_rst_n
);

  logic [STAGES-1:0] stage_r;

  always_ff @(posedge i_clk) begin
    stage_r <= {stage_r[STAGES-2:0], i_rst_n};
  end

  assign o_rst_n = stage_r[STAGES-1];

  // Assertions
`ifndef SYNTHESIS
  a_fixed_delay :
  assert property (@(posedge i_clk) ##STAGES o_rst_n == $past(i_rst_n, STAGES));
`endif

endmodule
