// Bit packer of the hit encoder. A record code is cut into chunks of at most
// one word, and each chunk is placed at the current fill position of the word
// being built. The fill position runs one stage ahead of the data, so the
// variable shift is split over two stages (bytes, then bits) and the last
// stage only ORs the chunk into the accumulator. A restart drops a partial
// word that no end item has flushed.
module sgr_encoder_pack
  import sgr_pkg::*;
#(
    parameter int unsigned CODE_W   = 3 * WORD_W,
    parameter int unsigned LENGTH_W = $clog2(CODE_W + 1)
) (
    input  logic                i_clk,
    input  logic                i_rst_n,
    input  logic                i_advance,
    input  logic                i_restart,
    input  logic                i_valid,
    input  logic                i_end,
    input  logic [  CODE_W-1:0] i_code,
    input  logic [LENGTH_W-1:0] i_length,
    output logic                o_hold,
    output logic                o_busy,
    output logic                o_word_valid,
    output logic [  WORD_W-1:0] o_word
);

  localparam int unsigned CHUNKS = CODE_W / WORD_W;
  localparam int unsigned CHUNK_W = $clog2(CHUNKS);
  localparam int unsigned FILL_W = $clog2(WORD_W);
  localparam int unsigned CHUNK_LENGTH_W = FILL_W + 1;
  localparam int unsigned BYTE_W = 8;
  localparam int unsigned BYTE_SHIFT_W = 2 * WORD_W - BYTE_W;
  localparam int unsigned PLACED_W = 2 * WORD_W;

  // Chunk selection
  logic [CHUNK_W-1:0] chunk_index_r;
  logic [LENGTH_W-1:0] remaining;
  logic last_chunk;
  logic [CHUNK_LENGTH_W-1:0] chunk_length;
  logic [WORD_W-1:0] chunk;

  always_comb begin
    remaining = i_length - LENGTH_W'(WORD_W * chunk_index_r);
    last_chunk = (remaining <= LENGTH_W'(WORD_W));
    chunk_length = last_chunk ? CHUNK_LENGTH_W'(remaining) : CHUNK_LENGTH_W'(WORD_W);
    chunk = '0;
    for (int c = 0; c < CHUNKS; c++) begin
      if (chunk_index_r == CHUNK_W'(c)) begin
        chunk = i_code[CODE_W-1-WORD_W*c-:WORD_W];
      end
    end
  end

  assign o_hold = i_valid && !i_end && !last_chunk;

  // Fill position
  logic [FILL_W-1:0] fill_r;
  logic [CHUNK_LENGTH_W-1:0] fill_sum;

  assign fill_sum = CHUNK_LENGTH_W'(fill_r) + chunk_length;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_restart) begin
      chunk_index_r <= '0;
      fill_r <= '0;
    end else if (i_advance && i_valid) begin
      if (i_end) begin
        chunk_index_r <= '0;
        fill_r <= '0;
      end else begin
        chunk_index_r <= last_chunk ? '0 : chunk_index_r + 1'b1;
        fill_r <= fill_sum[FILL_W-1:0];
      end
    end
  end

  // Stage A: chunk, its offset and what it does to the word
  logic chunk_valid_r;
  logic chunk_flush_r;
  logic chunk_done_r;
  logic [FILL_W-1:0] chunk_offset_r;
  logic [WORD_W-1:0] chunk_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      chunk_valid_r <= 1'b0;
    end else if (i_advance) begin
      chunk_valid_r <= i_valid && (!i_end || fill_r != '0);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_advance) begin
      chunk_flush_r <= i_end;
      chunk_done_r <= fill_sum[FILL_W];
      chunk_offset_r <= fill_r;
      chunk_r <= i_end ? '0 : chunk;
    end
  end

  // Stage B: shift by whole bytes
  logic byte_valid_r;
  logic byte_flush_r;
  logic byte_done_r;
  logic [$clog2(BYTE_W)-1:0] byte_bits_r;
  logic [BYTE_SHIFT_W-1:0] byte_data_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      byte_valid_r <= 1'b0;
    end else if (i_advance) begin
      byte_valid_r <= chunk_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_advance) begin
      byte_flush_r <= chunk_flush_r;
      byte_done_r <= chunk_done_r;
      byte_bits_r <= chunk_offset_r[$clog2(BYTE_W)-1:0];
      byte_data_r <= {chunk_r, (BYTE_SHIFT_W - WORD_W)'(0)} >>
          (BYTE_W * chunk_offset_r[FILL_W-1:$clog2(
          BYTE_W
      )]);
    end
  end

  // Stage C: shift by the remaining bits
  logic placed_valid_r;
  logic placed_flush_r;
  logic placed_done_r;
  logic [PLACED_W-1:0] placed_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      placed_valid_r <= 1'b0;
    end else if (i_advance) begin
      placed_valid_r <= byte_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_advance) begin
      placed_flush_r <= byte_flush_r;
      placed_done_r <= byte_done_r;
      placed_r <= {byte_data_r, BYTE_W'(0)} >> byte_bits_r;
    end
  end

  // Accumulator
  logic [WORD_W-1:0] accumulator_r;
  logic [WORD_W-1:0] merged;

  assign merged = accumulator_r | placed_r[PLACED_W-1-:WORD_W];
  assign o_word_valid = placed_valid_r && (placed_flush_r || placed_done_r);
  assign o_word = merged;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_restart) begin
      accumulator_r <= '0;
    end else if (i_advance && placed_valid_r) begin
      if (placed_flush_r) begin
        accumulator_r <= '0;
      end else if (placed_done_r) begin
        accumulator_r <= placed_r[WORD_W-1:0];
      end else begin
        accumulator_r <= merged;
      end
    end
  end

  assign o_busy = i_valid || chunk_valid_r || byte_valid_r || placed_valid_r;

  // Assertions
`ifndef SYNTHESIS
  a_length_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_valid && !i_end |-> i_length != '0 && i_length <= LENGTH_W'(CODE_W));
  a_flush_clean :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_advance && placed_valid_r && placed_flush_r |-> placed_r == '0);
  a_end_realigns :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_advance && i_valid && i_end |=> fill_r == '0 && chunk_index_r == '0);
  a_restart_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_restart |-> !i_valid && !chunk_valid_r && !byte_valid_r && !placed_valid_r);
  a_chunk_index_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(chunk_index_r) < CHUNKS);
`endif

endmodule
