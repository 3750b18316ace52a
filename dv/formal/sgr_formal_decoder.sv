// Proof harness of the command decoder
module sgr_formal_decoder
  import sgr_pkg::*;
(
    input logic          i_clk,
    input logic          i_rst_n,
    input logic    [3:0] i_cmd_data,
    input logic          i_cmd_valid,
    input timing_t       i_timing
);

  logic init_r = 1'b1;

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
  end

  // Every input is free, reset included, apart from a reset in the first cycle
  m_reset_first :
  assume property (@(posedge i_clk) !init_r || !i_rst_n);

  logic rst_n;
  logic [3:0] cmd_data;
  logic cmd_valid;
  timing_t timing;

`ifdef COVER
  // Sync frames from reset until the decoder locks and free nibbles after.
  // Lock takes about 130 cycles, beyond the reach of a cover search over free
  // nibbles, so the stream is built rather than assumed, which leaves the
  // solver a fixed prefix.
  localparam logic [15:0] SYNC_BITS = {
    sgr_symbol_pkg::SYMBOL_TABLE[SYM_SYNC], sgr_symbol_pkg::SYMBOL_TABLE[SYM_SYNC_SECOND]
  };

  logic [1:0] nibble_index_r;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      nibble_index_r <= '0;
    end else begin
      nibble_index_r <= nibble_index_r + 1'b1;
    end
  end

  assign rst_n = !init_r;
  assign cmd_data = u_decoder.locked_r ? i_cmd_data : SYNC_BITS[4*(3-nibble_index_r)+:4];
  assign cmd_valid = 1'b1;

  always_comb begin
    timing = '0;
    timing.running = 1'b1;
  end
`else
  assign rst_n = i_rst_n;
  assign cmd_data = i_cmd_data;
  assign cmd_valid = i_cmd_valid;
  assign timing = i_timing;
`endif

  sgr_cmd_decoder u_decoder (
      .i_clk           (i_clk),
      .i_rst_n         (rst_n),
      .i_cmd_data      (cmd_data),
      .i_cmd_valid     (cmd_valid),
      .i_timing        (timing),
      .o_frame_valid   (),
      .o_frame         (),
      .o_reg_cmd       (),
      .o_gpulse_valid  (),
      .o_gpulse_targets(),
      .o_locked        (),
      .o_cmd_error     (),
      .o_lock_loss     ()
  );

endmodule
