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

`ifdef COVER_STREAM
  // Covers only: a stream of sync frames that may leave the pattern in any
  // cycle. Lock takes 128 nibbles, so this keeps the cover search small.
  localparam logic [15:0] SYNC_BITS = {
    sgr_symbol_pkg::SYMBOL_TABLE[SYM_SYNC], sgr_symbol_pkg::SYMBOL_TABLE[SYM_SYNC_SECOND]
  };

  // Left undriven, so the proof drives it freely in every cycle
  logic stream_free;
  logic [1:0] nibble_index_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      nibble_index_r <= '0;
    end else begin
      nibble_index_r <= nibble_index_r + 1'b1;
    end
  end

  m_stream :
  assume property (@(posedge i_clk) i_cmd_valid && i_timing.running && i_timing.bx == '0
      && (stream_free || i_cmd_data == SYNC_BITS[4*(3-nibble_index_r)+:4]));
`endif

  sgr_cmd_decoder u_decoder (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_cmd_data      (i_cmd_data),
      .i_cmd_valid     (i_cmd_valid),
      .i_timing        (i_timing),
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
