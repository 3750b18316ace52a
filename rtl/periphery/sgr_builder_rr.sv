// Round-robin arbiter, lowest request above the last grant first
module sgr_builder_rr #(
    parameter int unsigned WIDTH = 8
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic [WIDTH-1:0] i_request,
    input  logic             i_accept,
    output logic [WIDTH-1:0] o_grant
);

  logic [WIDTH-1:0] above_r;
  logic [WIDTH-1:0] masked;

  assign masked = i_request & above_r;
  assign o_grant = (masked != '0) ? (masked & (~masked + 1'b1)) : (i_request & (~i_request + 1'b1));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      above_r <= '0;
    end else if (i_accept && o_grant != '0) begin
      above_r <= ~(o_grant | (o_grant - 1'b1));
    end
  end

  // Assertions
`ifndef SYNTHESIS
  a_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_grant & (o_grant - 1'b1)) == '0);
  a_grant_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_grant & ~i_request) == '0);
  a_grant_when_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_request == '0 || o_grant != '0);
`endif

endmodule
