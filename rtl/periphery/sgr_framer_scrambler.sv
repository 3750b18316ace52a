// Self-synchronizing x^58 + x^39 + 1 scrambler for one lane, one 64-bit
// payload per strobe. The sync bits pass unscrambled. The state holds the
// last 58 scrambled bits, s[0] the newest, and is all ones after reset.
module sgr_framer_scrambler
  import sgr_pkg::*;
(
    input  logic              i_clk,
    input  logic              i_rst_n,
    input  logic              i_valid,
    input  logic [WORD_W+1:0] i_frame,
    output logic [WORD_W+1:0] o_frame
);

  localparam int unsigned SYNC_W = 2;
  localparam int unsigned FRAME_W = SYNC_W + WORD_W;
  localparam int unsigned STATE_W = 58;
  localparam int unsigned TAP = 39;

  logic [STATE_W-1:0] state_r;
  logic [STATE_W-1:0] state_nxt;
  logic [FRAME_W-1:0] frame_r;
  logic [ WORD_W-1:0] scrambled;

  // Bit p of the result is the p-th payload bit sent, so payload[63] is p = 0.
  // Both taps reach back at least 39 bits, which is more than half the word,
  // so unrolled every bit is at most two recurrence levels deep (an XOR of
  // nine terms) and never a chain along the word.
  function automatic logic [WORD_W-1:0] scramble(input logic [WORD_W-1:0] payload,
                                                 input logic [STATE_W-1:0] state);
    logic [WORD_W-1:0] sent;
    logic near;
    logic far;
    for (int p = 0; p < WORD_W; p++) begin
      near = (p >= TAP) ? sent[p-TAP] : state[TAP-1-p];
      far = (p >= STATE_W) ? sent[p-STATE_W] : state[STATE_W-1-p];
      sent[p] = payload[WORD_W-1-p] ^ near ^ far;
    end
    return sent;
  endfunction

  assign scrambled = scramble(i_frame[WORD_W-1:0], state_r);

  // Newest scrambled bits into the state
  always_comb begin
    for (int m = 0; m < STATE_W; m++) begin
      state_nxt[m] = scrambled[WORD_W-1-m];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= '1;
      frame_r <= '0;
    end else if (i_valid) begin
      state_r <= state_nxt;
      for (int p = 0; p < WORD_W; p++) begin
        frame_r[WORD_W-1-p] <= scrambled[p];
      end
      frame_r[FRAME_W-1-:SYNC_W] <= i_frame[FRAME_W-1-:SYNC_W];
    end
  end

  assign o_frame = frame_r;

  // Assertions
`ifndef SYNTHESIS
  a_sync_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_valid |-> (i_frame[FRAME_W-1-:SYNC_W] == SYNC_DATA) || (i_frame[FRAME_W-1-:SYNC_W] == SYNC_CTRL));
`endif

endmodule
