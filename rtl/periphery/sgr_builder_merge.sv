// Merge tree of the event builder. In each group of columns a round-robin
// arbiter looks at the column FIFO heads and sends a registered pop to one
// column per cycle, and the record is taken into a two-entry group FIFO in
// the next cycle. A column whose head is being popped can be popped again
// right away before we see the record behind it, so one column alone still
// gives one record per cycle. Such a record may belong to a later slot, and
// then it waits in the group's park register until its slot comes. A second
// round-robin arbiter takes one record per cycle from the group FIFOs.
module sgr_builder_merge
  import sgr_pkg::*;
#(
    parameter int unsigned REGION_COLS = 96,
    parameter int unsigned GROUP_COLS  = 8
) (
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    input  logic                          i_flush,
    input  logic                          i_enable,
    input  slot_t                         i_slot,
    input  logic        [REGION_COLS-1:0] i_col_valid,
    input  col_record_t [REGION_COLS-1:0] i_col_record,
    output logic        [REGION_COLS-1:0] o_col_ready,
    output logic                          o_pending,
    output logic                          o_empty,
    output logic                          o_valid,
    output col_record_t                   o_record,
    input  logic                          i_ready
);

  localparam int unsigned GROUPS = (REGION_COLS + GROUP_COLS - 1) / GROUP_COLS;
  localparam int unsigned GROUP_DEPTH = 2;
  localparam int unsigned GROUP_COUNT_W = $clog2(GROUP_DEPTH) + 1;
  localparam int unsigned RECORD_BITS = $bits(col_record_t);

  logic [REGION_COLS-1:0] col_ready_r;
  logic [REGION_COLS-1:0] head_match;
  logic drain_r;
  logic [GROUPS-1:0] group_valid;
  logic [GROUPS-1:0] group_pop;
  logic [GROUPS-1:0] group_empty;
  logic [GROUPS-1:0] group_busy_r;
  col_record_t [GROUPS-1:0] group_record;

  for (genvar x = 0; x < REGION_COLS; x++) begin : g_column
    assign head_match[x] = i_col_valid[x] && (i_col_record[x].slot == i_slot);
  end

  // Pops issued during a flush drain the columns, and their records are dropped
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      drain_r <= 1'b0;
    end else begin
      drain_r <= i_flush;
    end
  end

  assign o_col_ready = col_ready_r;

  // Column groups
  for (genvar g = 0; g < GROUPS; g++) begin : g_group
    localparam int unsigned FIRST = g * GROUP_COLS;
    localparam int unsigned WIDTH = (FIRST + GROUP_COLS <= REGION_COLS) ? GROUP_COLS :
        REGION_COLS - FIRST;
    localparam int unsigned INDEX_W = (WIDTH > 1) ? $clog2(WIDTH) : 1;

    logic [WIDTH-1:0] popping;
    logic [WIDTH-1:0] parked_here;
    logic [WIDTH-1:0] request;
    logic [WIDTH-1:0] grant;
    logic room;
    logic [GROUP_COUNT_W-1:0] load;
    logic park_match;
    logic speculate_ok;
    logic speculative_r;
    logic unpark_r;
    logic park_valid_r;
    logic [INDEX_W-1:0] park_index_r;
    col_record_t park_record_r;
    logic [INDEX_W-1:0] pop_index;
    logic taken;
    logic take_valid;
    col_record_t take_record;
    logic take_match;
    logic push;
    logic park;
    logic fifo_ready;
    logic [GROUP_COUNT_W-1:0] fifo_count;

    assign popping = col_ready_r[FIRST+:WIDTH];

    // Requests. A column whose head is being popped this cycle may be popped
    // again only while the park register is free, because the record behind
    // that head is unseen and can belong to a later slot.
    assign park_match = park_valid_r && (park_record_r.slot == i_slot);
    assign speculate_ok = !park_valid_r;
    // Room counts the record the group level takes this cycle, so that a
    // two-entry FIFO keeps one record per cycle going
    assign load = fifo_count + GROUP_COUNT_W'(popping != '0) + GROUP_COUNT_W'(unpark_r) -
        GROUP_COUNT_W'(group_pop[g]);
    assign room = (load < GROUP_COUNT_W'(GROUP_DEPTH));

    always_comb begin
      for (int unsigned k = 0; k < WIDTH; k++) begin
        parked_here[k] = park_valid_r && (park_index_r == INDEX_W'(k));
        request[k] = parked_here[k] ? park_match && !unpark_r :
            head_match[FIRST+k] && (!popping[k] || speculate_ok);
      end
    end

    sgr_builder_rr #(
        .WIDTH(WIDTH)
    ) u_arbiter (
        .i_clk    (i_clk),
        .i_rst_n  (i_rst_n),
        .i_request(request),
        .i_accept (i_enable && room && !i_flush),
        .o_grant  (grant)
    );

    assign taken = i_enable && room && !i_flush && (grant != '0);

    always_comb begin
      pop_index = '0;
      for (int unsigned k = 0; k < WIDTH; k++) begin
        if (popping[k]) begin
          pop_index = INDEX_W'(k);
        end
      end
    end

    // Registered pops, one column per cycle, or every column while flushing
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        col_ready_r[FIRST+:WIDTH] <= '0;
        speculative_r <= 1'b0;
        unpark_r <= 1'b0;
      end else if (i_flush) begin
        col_ready_r[FIRST+:WIDTH] <= '1;
        speculative_r <= 1'b0;
        unpark_r <= 1'b0;
      end else begin
        col_ready_r[FIRST+:WIDTH] <= (taken && ((grant & parked_here) == '0)) ? grant : '0;
        speculative_r <= taken && ((grant & popping) != '0);
        unpark_r <= taken && ((grant & parked_here) != '0);
      end
    end

    // Record taken one cycle after its pop
    always_comb begin
      take_record = '0;
      for (int unsigned k = 0; k < WIDTH; k++) begin
        if (popping[k]) begin
          take_record = take_record | i_col_record[FIRST+k];
        end
      end
      take_valid = ((popping & i_col_valid[FIRST+:WIDTH]) != '0) && !drain_r;
      if (unpark_r) begin
        take_record = park_record_r;
        take_valid  = 1'b1;
      end
    end

    assign take_match = (take_record.slot == i_slot);
    assign push = take_valid && !i_flush && (take_match || !speculative_r);
    assign park = take_valid && !i_flush && !take_match && speculative_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n || i_flush) begin
        park_valid_r <= 1'b0;
        park_index_r <= '0;
      end else if (park) begin
        park_valid_r <= 1'b1;
        park_index_r <= pop_index;
      end else if (unpark_r) begin
        park_valid_r <= 1'b0;
      end
    end

    always_ff @(posedge i_clk) begin
      if (park) begin
        park_record_r <= take_record;
      end
    end

    sgr_fifo #(
        .WIDTH(RECORD_BITS),
        .DEPTH(GROUP_DEPTH)
    ) u_fifo (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_flush(i_flush),
        .i_valid(push),
        .i_data (take_record),
        .o_ready(fifo_ready),
        .o_valid(group_valid[g]),
        .o_data (group_record[g]),
        .i_ready(group_pop[g]),
        .o_count(fifo_count)
    );

    assign group_empty[g] = (fifo_count == '0);

    // Once every column has passed the slot, any record of it left is at a
    // column head, in the park register, on its way in or in the group FIFO
    always_ff @(posedge i_clk) begin
      if (!i_rst_n || i_flush) begin
        group_busy_r[g] <= 1'b0;
      end else begin
        group_busy_r[g] <= (head_match[FIRST+:WIDTH] != '0) || park_match || (popping != '0) ||
            unpark_r || !group_empty[g];
      end
    end

    // Assertions
`ifndef SYNTHESIS
    a_pop_onehot :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      drain_r || (popping & (popping - 1'b1)) == '0);
    a_push_room :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !push || fifo_ready);
    a_plain_pop_matches :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      !(take_valid && !speculative_r && !unpark_r) || take_match);
    a_no_pop_parked :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      drain_r || (popping & parked_here) == '0);
    a_park_free :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !park || !park_valid_r);
`endif
  end

  // Group level
  logic [GROUPS-1:0] group_grant;

  sgr_builder_rr #(
      .WIDTH(GROUPS)
  ) u_arbiter (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_request(group_valid),
      .i_accept (i_ready && !i_flush),
      .o_grant  (group_grant)
  );

  always_comb begin
    o_record = '0;
    for (int unsigned g = 0; g < GROUPS; g++) begin
      if (group_grant[g]) begin
        o_record = o_record | group_record[g];
      end
    end
  end

  assign o_valid   = (group_valid != '0) && !i_flush;
  assign group_pop = (i_ready && !i_flush) ? group_grant : '0;
  assign o_empty   = &group_empty;
  assign o_pending = (group_busy_r != '0);

  // Assertions
`ifndef SYNTHESIS
  logic enable_d_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      enable_d_r <= 1'b0;
    end else begin
      enable_d_r <= i_enable;
    end
  end

  // The columns clear one cycle after the builder, so nothing arrives while
  // the drain pops of the last flush cycle are still out
  a_nothing_after_flush :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(drain_r && !i_flush) || (i_col_valid & col_ready_r) == '0);
  a_pop_enabled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    col_ready_r == '0 || drain_r || enable_d_r);
  a_one_per_cycle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (group_pop & (group_pop - 1'b1)) == '0);
  a_merged_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(o_valid && i_ready && i_enable) || o_record.slot == i_slot);
  a_flush_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !drain_r || o_col_ready == '1);
`endif

endmodule
