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
  logic frame_valid;
  frame_cmd_t frame;

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
  end

  // Every input is free, reset included, apart from a reset in the first cycle
  m_reset_first :
  assume property (@(posedge i_clk) !init_r || !i_rst_n);

`ifdef REACH_TRIGGER
  // Reachability of a trigger after lock. A cover search to the 130 cycles
  // that lock takes is too slow, so we assert that no trigger is ever acted
  // on and expect the bounded check to refute it. The input is a stream of
  // sync frames that may leave the pattern in any cycle.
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

  a_reach_no_trigger :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(frame_valid && frame.trig_pattern != '0));
`endif

  sgr_cmd_decoder u_decoder (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_cmd_data      (i_cmd_data),
      .i_cmd_valid     (i_cmd_valid),
      .i_timing        (i_timing),
      .o_frame_valid   (frame_valid),
      .o_frame         (frame),
      .o_reg_cmd       (),
      .o_gpulse_valid  (),
      .o_gpulse_targets(),
      .o_locked        (),
      .o_cmd_error     (),
      .o_lock_loss     ()
  );

endmodule
