// Hit encoder. Each record becomes a variable-length code (relative address,
// hitmap tree, phase, ToT and, in fine-time events, the fine codes) that is
// assembled over four stages and packed MSB first into 64-bit data words. In a
// cluster-format event the cluster marks add a split bit to a cluster's first
// member, a follow bit to every member and a short neighbour position in place
// of the address of later members, and the first record of every event carries
// the format bit. A header waits until the pipeline has drained, so the padded
// last word of the previous event leaves first, and then goes straight to the
// output as its own control word with the fine-time flag that holds for the
// event. A header also drops the partial word of an event that a clear cut
// short, because its zero fill would read as records.
module sgr_hit_encoder
  import sgr_pkg::*;
#(
    parameter int unsigned FINE_W = 4
) (
    input  logic                                          i_clk,
    input  logic                                          i_rst_n,
    input  logic                                          i_item_valid,
    input  enc_item_t                                     i_item,
    input  logic          [REGION_PIXELS-1:0][FINE_W-1:0] i_item_fine,
    input  cluster_mark_t                                 i_item_mark,
    input  logic                                          i_fine_enable,
    output logic                                          o_item_ready,
    output logic                                          o_word_valid,
    output link_word_t                                    o_word,
    input  logic                                          i_word_ready
);

  localparam int unsigned ADDR_CODE_W = 2 + COL_W + ROW_W;
  localparam int unsigned ADDR_LENGTH_W = $clog2(ADDR_CODE_W + 1);
  localparam int unsigned ADDR_STEP_W = 3;
  localparam int unsigned ADDR_NEAR_W = 1 + ADDR_STEP_W;
  localparam int unsigned ADDR_NEXT_W = 2 + ADDR_STEP_W + ROW_W;
  localparam int unsigned NEAR_CODE_W = 3;
  localparam int unsigned POSITION_NEAR_W = 1 + NEAR_CODE_W;
  localparam int unsigned POSITION_FAR_W = 1 + COL_W + ROW_W;
  localparam int unsigned POSITION_LENGTH_W = $clog2(POSITION_FAR_W + 1);
  localparam int unsigned LOCATION_W = ADDR_CODE_W + 1;
  localparam int unsigned LOCATION_LENGTH_W = $clog2(LOCATION_W + 1);
  localparam int unsigned PREFIX_W = 1 + LOCATION_W;
  localparam int unsigned PREFIX_LENGTH_W = $clog2(PREFIX_W + 1);
  localparam int unsigned TREE_CODE_W = 30;
  localparam int unsigned TREE_LENGTH_W = 5;
  localparam int unsigned NIBBLES_W = REGION_PIXELS * 4;
  localparam int unsigned PIXEL_COUNT_W = $clog2(REGION_PIXELS + 1);
  localparam int unsigned PHASE_CODE_W = 1 + NIBBLES_W;
  localparam int unsigned PHASE_LENGTH_W = $clog2(PHASE_CODE_W + 1);
  localparam int unsigned HEAD_W = PREFIX_W + TREE_CODE_W;
  localparam int unsigned HEAD_LENGTH_W = $clog2(HEAD_W + 1);
  localparam int unsigned TAIL_W = PHASE_CODE_W + NIBBLES_W;
  localparam int unsigned TAIL_LENGTH_W = $clog2(TAIL_W + 1);
  localparam int unsigned FINE_CODE_W = REGION_PIXELS * FINE_W;

  // Never below one bit, so that a FINE_W 0 build stops on the top's range
  // check alone and not on zero-width casts in the fine compactor and length
  localparam int unsigned FINE_PACK_W = (FINE_W > 0) ? FINE_W : 1;
  localparam int unsigned FINE_FIELD_W = FINE_CODE_W + 1;
  localparam int unsigned FINE_LENGTH_W = $clog2(REGION_PIXELS * FINE_PACK_W + 2);

  localparam int unsigned PLAIN_W = HEAD_W + TAIL_W;
  localparam int unsigned OFFSET_W = $clog2(PLAIN_W + 1);
  localparam int unsigned RECORD_W = PLAIN_W + FINE_FIELD_W;
  localparam int unsigned CODE_WORDS = (RECORD_W + WORD_W - 1) / WORD_W;
  localparam int unsigned CODE_W = CODE_WORDS * WORD_W;
  localparam int unsigned CODE_LENGTH_W = $clog2(CODE_W + 1);
  localparam int unsigned OUT_DEPTH = 2;

  logic advance;
  logic front_advance;
  logic pack_hold;
  logic pack_busy;
  logic pipe_empty;
  logic take;
  logic take_header;
  logic take_body;

  // Input
  assign front_advance = advance && !pack_hold;
  assign take = i_item_valid && o_item_ready;
  assign take_header = take && (i_item.kind == ENC_HEADER);
  assign take_body = take && (i_item.kind != ENC_HEADER);
  assign o_item_ready = i_rst_n && front_advance && (i_item.kind != ENC_HEADER || pipe_empty);

  // Event format, fixed at the header
  logic fine_mode_r;
  logic cluster_mode_r;
  logic event_start_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fine_mode_r <= 1'b0;
      cluster_mode_r <= 1'b0;
    end else if (take_header) begin
      fine_mode_r <= i_fine_enable;
      cluster_mode_r <= i_item.cluster;
    end
  end

  // Cluster role of the record
  logic take_record;
  logic opens;
  logic follows;

  assign take_record = take_body && (i_item.kind == ENC_RECORD);
  assign opens = !cluster_mode_r || i_item_mark.first;
  assign follows = cluster_mode_r && !i_item_mark.last;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      event_start_r <= 1'b1;
    end else if (take_header) begin
      event_start_r <= 1'b1;
    end else if (take_record) begin
      event_start_r <= 1'b0;
    end
  end

  // Address relative to the last record that opened a cluster
  logic [COL_W-1:0] prev_col_r;
  logic [ROW_W-1:0] prev_row_r;
  logic [COL_W-1:0] col_step;
  logic [ROW_W-1:0] row_step;
  logic [ADDR_CODE_W-1:0] addr_code;
  logic [ADDR_LENGTH_W-1:0] addr_length;

  always_comb begin
    col_step = i_item.record.col - prev_col_r - 1'b1;
    row_step = i_item.record.row - prev_row_r - 1'b1;
    if (i_item.record.col == prev_col_r && i_item.record.row > prev_row_r &&
        row_step < ROW_W'(8)) begin
      addr_code   = {1'b0, row_step[ADDR_STEP_W-1:0], (ADDR_CODE_W - ADDR_NEAR_W)'(0)};
      addr_length = ADDR_LENGTH_W'(ADDR_NEAR_W);
    end else if (i_item.record.col > prev_col_r && col_step < COL_W'(8)) begin
      addr_code = {
        2'b10, col_step[ADDR_STEP_W-1:0], i_item.record.row, (ADDR_CODE_W - ADDR_NEXT_W)'(0)
      };
      addr_length = ADDR_LENGTH_W'(ADDR_NEXT_W);
    end else begin
      addr_code   = {2'b11, i_item.record.col, i_item.record.row};
      addr_length = ADDR_LENGTH_W'(ADDR_CODE_W);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      prev_col_r <= '0;
      prev_row_r <= '0;
    end else if (take_header) begin
      prev_col_r <= '0;
      prev_row_r <= '0;
    end else if (take_record && opens) begin
      prev_col_r <= i_item.record.col;
      prev_row_r <= i_item.record.row;
    end
  end

  // Position relative to the member before
  logic [COL_W-1:0] member_col_r;
  logic [ROW_W-1:0] member_row_r;
  logic [COL_W:0] col_wide;
  logic [ROW_W:0] row_wide;
  logic [COL_W:0] member_col_wide;
  logic [ROW_W:0] member_row_wide;
  logic col_same;
  logic col_after;
  logic col_before;
  logic row_same;
  logic row_after;
  logic row_before;
  logic [NEAR_CODE_W-1:0] near_code;
  logic near;
  logic [POSITION_FAR_W-1:0] position_code;
  logic [POSITION_LENGTH_W-1:0] position_length;

  always_comb begin
    col_wide = {1'b0, i_item.record.col};
    row_wide = {1'b0, i_item.record.row};
    member_col_wide = {1'b0, member_col_r};
    member_row_wide = {1'b0, member_row_r};
    col_same = (col_wide == member_col_wide);
    col_after = (col_wide == member_col_wide + 1'b1);
    col_before = (col_wide + 1'b1 == member_col_wide);
    row_same = (row_wide == member_row_wide);
    row_after = (row_wide == member_row_wide + 1'b1);
    row_before = (row_wide + 1'b1 == member_row_wide);

    near = 1'b1;
    near_code = '0;
    unique case (1'b1)
      col_same && row_after: near_code = 3'b000;
      col_after && row_before: near_code = 3'b001;
      col_after && row_same: near_code = 3'b010;
      col_after && row_after: near_code = 3'b011;
      col_same && row_before: near_code = 3'b100;
      col_before && row_before: near_code = 3'b101;
      col_before && row_same: near_code = 3'b110;
      col_before && row_after: near_code = 3'b111;
      default: near = 1'b0;
    endcase

    if (near) begin
      position_code   = {1'b0, near_code, (POSITION_FAR_W - POSITION_NEAR_W)'(0)};
      position_length = POSITION_LENGTH_W'(POSITION_NEAR_W);
    end else begin
      position_code   = {1'b1, i_item.record.col, i_item.record.row};
      position_length = POSITION_LENGTH_W'(POSITION_FAR_W);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      member_col_r <= '0;
      member_row_r <= '0;
    end else if (take_record) begin
      member_col_r <= i_item.record.col;
      member_row_r <= i_item.record.row;
    end
  end

  // Shared phase
  phase_t first_phase;
  logic   phase_shared;

  always_comb begin
    first_phase = '0;
    for (int p = REGION_PIXELS - 1; p >= 0; p--) begin
      if (i_item.record.data.hitmap[p]) begin
        first_phase = i_item.record.data.phase[p];
      end
    end
    phase_shared = 1'b1;
    for (int p = 0; p < REGION_PIXELS; p++) begin
      if (i_item.record.data.hitmap[p] && i_item.record.data.phase[p] != first_phase) begin
        phase_shared = 1'b0;
      end
    end
  end

  // Stage 1
  logic s1_valid_r;
  logic s1_end_r;
  logic [ADDR_CODE_W-1:0] s1_addr_code_r;
  logic [ADDR_LENGTH_W-1:0] s1_addr_length_r;
  logic [POSITION_FAR_W-1:0] s1_position_code_r;
  logic [POSITION_LENGTH_W-1:0] s1_position_length_r;
  logic s1_opens_r;
  logic s1_follows_r;
  logic s1_split_r;
  logic s1_format_r;
  logic s1_cluster_r;
  logic s1_shared_r;
  phase_t s1_phase_r;
  logic s1_fine_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
    end else if (front_advance) begin
      s1_valid_r <= take_body;
    end
  end

  always_ff @(posedge i_clk) begin
    if (front_advance) begin
      s1_end_r <= (i_item.kind == ENC_END);
      s1_addr_code_r <= addr_code;
      s1_addr_length_r <= addr_length;
      s1_position_code_r <= position_code;
      s1_position_length_r <= position_length;
      s1_opens_r <= opens;
      s1_follows_r <= follows;
      s1_split_r <= cluster_mode_r && i_item_mark.split;
      s1_format_r <= event_start_r;
      s1_cluster_r <= cluster_mode_r;
      s1_shared_r <= phase_shared;
      s1_phase_r <= first_phase;
      s1_fine_r <= fine_mode_r;
    end
  end

  // Tree code and pixel fields, stages 1 and 2
  logic [TREE_CODE_W-1:0] tree_code;
  logic [TREE_LENGTH_W-1:0] tree_length;
  logic [NIBBLES_W-1:0] phase_nibbles;
  logic [NIBBLES_W-1:0] tot_nibbles;
  logic [PIXEL_COUNT_W-1:0] pixel_count;
  logic [PIXEL_COUNT_W-1:0] phase_count_unused;
  logic [FINE_CODE_W-1:0] fine_codes;
  logic [PIXEL_COUNT_W-1:0] fine_count_unused;

  sgr_encoder_tree #(
      .CODE_W  (TREE_CODE_W),
      .LENGTH_W(TREE_LENGTH_W)
  ) u_tree (
      .i_clk   (i_clk),
      .i_enable(front_advance),
      .i_hitmap(i_item.record.data.hitmap),
      .o_code  (tree_code),
      .o_length(tree_length)
  );

  sgr_encoder_compact #(
      .FIELD_W(PHASE_W)
  ) u_phase_compact (
      .i_clk   (i_clk),
      .i_enable(front_advance),
      .i_hitmap(i_item.record.data.hitmap),
      .i_fields(i_item.record.data.phase),
      .o_data  (phase_nibbles),
      .o_count (phase_count_unused)
  );

  sgr_encoder_compact #(
      .FIELD_W(TOT_W)
  ) u_tot_compact (
      .i_clk   (i_clk),
      .i_enable(front_advance),
      .i_hitmap(i_item.record.data.hitmap),
      .i_fields(i_item.record.data.tot),
      .o_data  (tot_nibbles),
      .o_count (pixel_count)
  );

  sgr_encoder_compact #(
      .FIELD_W(FINE_PACK_W)
  ) u_fine_compact (
      .i_clk   (i_clk),
      .i_enable(front_advance),
      .i_hitmap(i_item.record.data.hitmap),
      .i_fields(i_item_fine),
      .o_data  (fine_codes),
      .o_count (fine_count_unused)
  );

  // Location and format bit
  logic [LOCATION_W-1:0] location;
  logic [LOCATION_LENGTH_W-1:0] location_length;
  logic [PREFIX_W-1:0] prefix;
  logic [PREFIX_LENGTH_W-1:0] prefix_length;

  always_comb begin
    if (s1_opens_r) begin
      location = {s1_addr_code_r, 1'b0} | ({s1_split_r, ADDR_CODE_W'(0)} >> s1_addr_length_r);
      location_length = LOCATION_LENGTH_W'(s1_addr_length_r) + LOCATION_LENGTH_W'(s1_cluster_r);
    end else begin
      location = {s1_position_code_r, (LOCATION_W - POSITION_FAR_W)'(0)};
      location_length = LOCATION_LENGTH_W'(s1_position_length_r);
    end

    if (s1_format_r) begin
      prefix = {s1_cluster_r, location};
      prefix_length = PREFIX_LENGTH_W'(location_length) + 1'b1;
    end else begin
      prefix = {location, 1'b0};
      prefix_length = PREFIX_LENGTH_W'(location_length);
    end
  end

  // Stage 2
  logic s2_valid_r;
  logic s2_end_r;
  logic [PREFIX_W-1:0] s2_prefix_r;
  logic [PREFIX_LENGTH_W-1:0] s2_prefix_length_r;
  logic s2_follows_r;
  logic s2_cluster_r;
  logic s2_shared_r;
  phase_t s2_phase_r;
  logic s2_fine_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s2_valid_r <= 1'b0;
    end else if (front_advance) begin
      s2_valid_r <= s1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (front_advance) begin
      s2_end_r <= s1_end_r;
      s2_prefix_r <= prefix;
      s2_prefix_length_r <= prefix_length;
      s2_follows_r <= s1_follows_r;
      s2_cluster_r <= s1_cluster_r;
      s2_shared_r <= s1_shared_r;
      s2_phase_r <= s1_phase_r;
      s2_fine_r <= s1_fine_r;
    end
  end

  // Head (prefix and tree), tail (phase and ToT) and fine codes with the follow bit
  logic [HEAD_W-1:0] head;
  logic [HEAD_LENGTH_W-1:0] head_length;
  logic [PHASE_CODE_W-1:0] phase_code;
  logic [PHASE_LENGTH_W-1:0] phase_length;
  logic [TAIL_W-1:0] tail;
  logic [TAIL_LENGTH_W-1:0] tail_length;
  logic [OFFSET_W-1:0] fine_offset;
  logic [FINE_FIELD_W-1:0] fine;
  logic [FINE_LENGTH_W-1:0] fine_length;

  always_comb begin
    head = {s2_prefix_r, TREE_CODE_W'(0)} | ({tree_code, PREFIX_W'(0)} >> s2_prefix_length_r);
    head_length = HEAD_LENGTH_W'(s2_prefix_length_r) + HEAD_LENGTH_W'(tree_length);

    if (s2_shared_r) begin
      phase_code   = {1'b0, s2_phase_r, (PHASE_CODE_W - 1 - PHASE_W)'(0)};
      phase_length = PHASE_LENGTH_W'(1 + PHASE_W);
    end else begin
      phase_code   = {1'b1, phase_nibbles};
      phase_length = PHASE_LENGTH_W'(1) + PHASE_LENGTH_W'(PHASE_W * pixel_count);
    end
    tail = {phase_code, NIBBLES_W'(0)} | ({tot_nibbles, PHASE_CODE_W'(0)} >> phase_length);
    tail_length = TAIL_LENGTH_W'(phase_length) + TAIL_LENGTH_W'(TOT_W * pixel_count);

    // The fine field's offset is summed here so that stage 3 only shifts
    fine_offset = OFFSET_W'(head_length) + OFFSET_W'(tail_length);
    if (s2_fine_r) begin
      fine = {fine_codes, 1'b0};
      fine_length = FINE_LENGTH_W'(FINE_W * pixel_count);
    end else begin
      fine = '0;
      fine_length = '0;
    end
    // The follow bit rides at the end of the fine field, so stage 3 places it
    // with the same shift and no extra length term
    if (s2_cluster_r) begin
      fine = fine | ((FINE_FIELD_W'(s2_follows_r) << (FINE_FIELD_W - 1)) >> fine_length);
      fine_length = fine_length + 1'b1;
    end
  end

  // Stage 3
  logic s3_valid_r;
  logic s3_end_r;
  logic [HEAD_W-1:0] s3_head_r;
  logic [HEAD_LENGTH_W-1:0] s3_head_length_r;
  logic [TAIL_W-1:0] s3_tail_r;
  logic [OFFSET_W-1:0] s3_fine_offset_r;
  logic [FINE_FIELD_W-1:0] s3_fine_r;
  logic [FINE_LENGTH_W-1:0] s3_fine_length_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s3_valid_r <= 1'b0;
    end else if (front_advance) begin
      s3_valid_r <= s2_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (front_advance) begin
      s3_end_r <= s2_end_r;
      s3_head_r <= head;
      s3_head_length_r <= head_length;
      s3_tail_r <= tail;
      s3_fine_offset_r <= fine_offset;
      s3_fine_r <= fine;
      s3_fine_length_r <= fine_length;
    end
  end

  // Whole record code, left-aligned in CODE_WORDS words
  logic [CODE_W-1:0] record_code;
  logic [CODE_LENGTH_W-1:0] record_length;

  always_comb begin
    logic [RECORD_W-1:0] joined;
    joined = {s3_head_r, (TAIL_W + FINE_FIELD_W)'(0)} |
        ({s3_tail_r, (HEAD_W + FINE_FIELD_W)'(0)} >> s3_head_length_r) |
        ({s3_fine_r, PLAIN_W'(0)} >> s3_fine_offset_r);
    record_code = {joined, (CODE_W - RECORD_W)'(0)};
    record_length = CODE_LENGTH_W'(s3_fine_offset_r) + CODE_LENGTH_W'(s3_fine_length_r);
  end

  // Stage 4
  logic s4_valid_r;
  logic s4_end_r;
  logic [CODE_W-1:0] s4_code_r;
  logic [CODE_LENGTH_W-1:0] s4_length_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s4_valid_r <= 1'b0;
    end else if (front_advance) begin
      s4_valid_r <= s3_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (front_advance) begin
      s4_end_r <= s3_end_r;
      s4_code_r <= record_code;
      s4_length_r <= record_length;
    end
  end

  // Packing
  logic pack_word_valid;
  logic [WORD_W-1:0] pack_word;

  sgr_encoder_pack #(
      .CODE_W  (CODE_W),
      .LENGTH_W(CODE_LENGTH_W)
  ) u_pack (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_advance   (advance),
      .i_restart   (take_header),
      .i_valid     (s4_valid_r),
      .i_end       (s4_end_r),
      .i_code      (s4_code_r),
      .i_length    (s4_length_r),
      .o_hold      (pack_hold),
      .o_busy      (pack_busy),
      .o_word_valid(pack_word_valid),
      .o_word      (pack_word)
  );

  assign pipe_empty = !s1_valid_r && !s2_valid_r && !s3_valid_r && !pack_busy;

  // Output words
  logic out_push;
  link_word_t out_word;
  logic [$clog2(OUT_DEPTH):0] out_count_unused;
  logic out_next_valid_unused;
  link_word_t out_next_unused;

  assign out_push = take_header || (advance && pack_word_valid);

  always_comb begin
    header_t header;
    header = i_item.header;
    header.fine = i_fine_enable;
    if (take_header) begin
      out_word.control = 1'b1;
      out_word.word = header;
    end else begin
      out_word.control = 1'b0;
      out_word.word = pack_word;
    end
  end

  sgr_fifo #(
      .WIDTH($bits(link_word_t)),
      .DEPTH(OUT_DEPTH)
  ) u_out_fifo (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(1'b0),
      .i_valid(out_push),
      .i_data(out_word),
      .o_ready(advance),
      .o_valid(o_word_valid),
      .o_data(o_word),
      .i_ready(i_word_ready),
      .o_next_valid(out_next_valid_unused),
      .o_next_data(out_next_unused),
      .o_count(out_count_unused)
  );

  // Assertions
`ifndef SYNTHESIS
  a_item_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_item_valid && !o_item_ready |=> i_item_valid && $stable(
      {i_item, i_item_fine}
  ));
  a_word_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_word_valid && !i_word_ready |=> o_word_valid && $stable(
      o_word
  ));
  a_header_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    take_header |-> pipe_empty && !pack_word_valid);
  a_header_type :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    take_header |-> i_item.header.ctrl_type == CTRL_HEADER);
  a_one_push :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) out_push |-> advance);
  a_record_length :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    s4_valid_r && !s4_end_r |-> s4_length_r <= CODE_LENGTH_W'(RECORD_W));
  a_plain_length :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    s4_valid_r && !s4_end_r && !fine_mode_r |-> s4_length_r <= CODE_LENGTH_W'(PLAIN_W + 1));
  a_mode_per_event :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) s2_valid_r |-> s2_fine_r == fine_mode_r);
  a_fine_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    s3_valid_r |-> (s3_fine_r << s3_fine_length_r) == '0);
  a_header_flag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) take_header |=> fine_mode_r == $past(
      i_fine_enable
  ));
  a_record_has_pixels :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    take && i_item.kind == ENC_RECORD |-> i_item.record.data.hitmap != '0);
  a_kind_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_item_valid |-> i_item.kind inside {ENC_HEADER, ENC_RECORD, ENC_END});

  // Marks of a cluster-format event: a cluster opens only after the previous
  // one closed, keeps one split mark, and every cluster is closed at the end
  // item. An event cut by a clear may leave its last cluster open.
  logic cluster_open_r;
  logic cluster_split_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || take_header) begin
      cluster_open_r  <= 1'b0;
      cluster_split_r <= 1'b0;
    end else if (take_record && cluster_mode_r) begin
      cluster_open_r  <= !i_item_mark.last;
      cluster_split_r <= i_item_mark.split;
    end
  end

  a_first_after_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    take_record && cluster_mode_r |-> i_item_mark.first == !cluster_open_r);
  a_split_per_cluster :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    take_record && cluster_mode_r && !i_item_mark.first |-> i_item_mark.split == cluster_split_r);
  a_end_closes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    take_body && i_item.kind == ENC_END && cluster_mode_r |-> !cluster_open_r);
  a_cluster_per_event :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    s2_valid_r |-> s2_cluster_r == cluster_mode_r);
  a_prefix_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    s2_valid_r && !s2_end_r |-> s2_prefix_length_r <= PREFIX_LENGTH_W'(PREFIX_W) &&
        (s2_prefix_r << s2_prefix_length_r) == '0);
  a_format_bit_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    s1_valid_r && !s1_end_r && s1_format_r |-> !s2_valid_r && !s3_valid_r);
  a_plain_roles :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    s1_valid_r && !s1_cluster_r |-> s1_opens_r && !s1_follows_r && !s1_split_r);
`endif

endmodule
