// PRBS-31 generator, x^31 + x^28 + 1, eight bits a cycle with the first in
// bit 7. Each new bit is s[30] XOR s[27] and shifts in at s[0]. The state
// waits at all ones while the generator is stopped, so the sequence restarts
// from its beginning in the first cycle that it runs.
module sgr_framer_prbs (
    input  logic       i_clk,
    input  logic       i_rst_n,
    input  logic       i_run,
    output logic [7:0] o_byte
);

  localparam int unsigned PRBS_W = 31;
  localparam int unsigned TAP = 28;
  localparam int unsigned BYTE_W = 8;

  logic [PRBS_W-1:0] state_r;
  logic [BYTE_W-1:0] next_bits;

  // Eight steps at once. Both taps of step i still lie in the old state
  // because eight is less than the 28-bit tap, so there is no chain.
  always_comb begin
    for (int i = 0; i < BYTE_W; i++) begin
      next_bits[BYTE_W-1-i] = state_r[PRBS_W-1-i] ^ state_r[TAP-1-i];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= '1;
    end else if (i_run) begin
      state_r <= {state_r[PRBS_W-1-BYTE_W:0], next_bits};
    end else begin
      state_r <= '1;
    end
  end

  assign o_byte = next_bits;

  // Assertions
`ifndef SYNTHESIS
  a_state_not_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) state_r != '0);
  a_restart_from_ones :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_run |=> state_r == '1);
`endif

endmodule
