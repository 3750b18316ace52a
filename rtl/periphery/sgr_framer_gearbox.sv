// 66-to-8 gearbox for one lane. Four frames are sent every 33 cycles, so
// frame j of a period starts 2j bits into a lane byte. Each frame is
// pre-placed at its fixed offset one cycle ahead, then ORed under the bits
// still waiting, and the buffer moves up by one byte every cycle.
module sgr_framer_gearbox
  import sgr_pkg::*;
(
    input  logic              i_clk,
    input  logic              i_rst_n,
    input  logic              i_place,
    input  logic [       1:0] i_place_index,
    input  logic [WORD_W+1:0] i_frame,
    input  logic              i_insert,
    output logic [       7:0] o_byte
);

  localparam int unsigned FRAME_W = WORD_W + 2;
  localparam int unsigned BYTE_W = 8;
  localparam int unsigned LEFTOVER_W = BYTE_W - 2;
  localparam int unsigned BUFFER_W = FRAME_W + LEFTOVER_W;

  logic [BUFFER_W-1:0] placed_r;
  logic [BUFFER_W-1:0] placed_nxt;
  logic [BUFFER_W-1:0] buffer_r;
  logic [BUFFER_W-1:0] merged;

  // Frame j starts (66 j) mod 8 = 2 j bits down from the top
  always_comb begin
    placed_nxt = '0;
    for (int j = 0; j < FRAMES_PER_GEARBOX; j++) begin
      if (i_place_index == 2'(j)) begin
        placed_nxt = {i_frame, LEFTOVER_W'(0)} >> ((j * FRAME_W) % BYTE_W);
      end
    end
  end

  assign merged = i_insert ? (buffer_r | placed_r) : buffer_r;
  assign o_byte = merged[BUFFER_W-1-:BYTE_W];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      placed_r <= '0;
      buffer_r <= '0;
    end else begin
      if (i_place) begin
        placed_r <= placed_nxt;
      end
      buffer_r <= merged << BYTE_W;
    end
  end

  // Assertions
`ifndef SYNTHESIS
  // Shadow fill level, in bits, of the buffer after its first frame
  logic started_r;
  int unsigned fill_r;
  int unsigned fill_merged;
  logic [1:0] index_r;

  assign fill_merged = i_insert ? fill_r + FRAME_W : fill_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      started_r <= 1'b0;
      fill_r <= 0;
      index_r <= '0;
    end else begin
      if (i_place) begin
        index_r <= i_place_index;
      end
      if (i_insert) begin
        started_r <= 1'b1;
      end
      if (i_insert || started_r) begin
        fill_r <= fill_merged - BYTE_W;
      end
    end
  end

  a_insert_placed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_insert |-> $past(i_place));
  a_insert_offset :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_insert |-> fill_r == (int'(index_r) * FRAME_W) % BYTE_W);
  a_no_overlap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_insert |-> (buffer_r & placed_r) == '0);
  a_no_gap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_insert || started_r) |-> fill_merged >= BYTE_W && fill_merged <= BUFFER_W);
`endif

endmodule
