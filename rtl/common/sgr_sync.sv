// Two-flop synchronizer for asynchronous single-bit inputs
module sgr_sync #(
    parameter int unsigned WIDTH  = 1,
    parameter int unsigned STAGES = 2
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic [WIDTH-1:0] i_data,
    output logic [WIDTH-1:0] o_data
);

  logic [STAGES-1:0][WIDTH-1:0] stage_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage_r <= '0;
    end else begin
      stage_r <= {stage_r[STAGES-2:0], i_data};
    end
  end

  assign o_data = stage_r[STAGES-1];

  // Assertions
`ifndef SYNTHESIS
  // Cycles out of reset, so the check needs no sequence
  logic [STAGES-1:0] running_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      running_r <= '0;
    end else begin
      running_r <= {running_r[STAGES-2:0], 1'b1};
    end
  end

  a_fixed_delay :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) &running_r |-> o_data == $past(
      i_data, STAGES
  ));
`endif

endmodule
