// Merge tree of the event builder. In each group of columns an arbiter looks
// at the column FIFO heads and sends a registered pop to one column per cycle,
// and the record is taken into a two-entry group FIFO in the next cycle. A
// column being popped is requested again at once only when the entry behind
// its head belongs to the current slot. A second arbiter takes one record per
// cycle from the group FIFOs. Plain events merge round-robin at both levels.
// Raster events stay on the lowest column (and group) that is still open, and
// a column closes once it has passed the slot with no record of it left.
module sgr_builder_merge
  import sgr_pkg::*;
#(
    parameter int unsigned REGION_COLS = 96,
    parameter int unsigned GROUP_COLS  = 8,
    parameter int unsigned FINE_W      = 4
) (
    input  logic                                                           i_clk,
    input  logic                                                           i_rst_n,
    input  logic                                                           i_flush,
    input  logic                                                           i_enable,
    input  logic                                                           i_raster,
    input  logic                                                           i_load,
    input  logic        [  REGION_COLS-1:0]                                i_occupied,
    input  logic        [  REGION_COLS-1:0]                                i_passed,
    input  logic                                                           i_passed_valid,
    input  slot_t                                                          i_slot,
    input  logic        [  REGION_COLS-1:0]                                i_col_valid,
    input  col_record_t [  REGION_COLS-1:0]                                i_col_record,
    input  logic        [  REGION_COLS-1:0][REGION_PIXELS-1:0][FINE_W-1:0] i_col_fine,
    input  logic        [  REGION_COLS-1:0]                                i_col_next_valid,
    input  slot_t       [  REGION_COLS-1:0]                                i_col_next_slot,
    output logic        [  REGION_COLS-1:0]                                o_col_ready,
    output logic                                                           o_pending,
    output logic                                                           o_empty,
    output logic                                                           o_valid,
    output col_record_t                                                    o_record,
    output logic        [REGION_PIXELS-1:0][       FINE_W-1:0]             o_fine,
    input  logic                                                           i_ready
);

  localparam int unsigned GROUPS = (REGION_COLS + GROUP_COLS - 1) / GROUP_COLS;
  localparam int unsigned GROUP_DEPTH = 2;
  localparam int unsigned GROUP_COUNT_W = $clog2(GROUP_DEPTH) + 1;
  localparam int unsigned RECORD_BITS = $bits(col_record_t);
  localparam int unsigned FINE_BITS = REGION_PIXELS * FINE_W;
  localparam int unsigned ENTRY_BITS = RECORD_BITS + FINE_BITS;

  logic [REGION_COLS-1:0] col_ready_r;
  logic [REGION_COLS-1:0] head_match;
  logic [REGION_COLS-1:0] next_match;
  logic drain_r;
  logic [REGION_COLS-1:0] col_open_r;
  logic [REGION_COLS-1:0] col_done;
  logic [GROUPS-1:0] group_live;
  logic [GROUPS-1:0] group_filled;
  logic [GROUPS-1:0] group_valid;
  logic [GROUPS-1:0] group_pop;
  logic [GROUPS-1:0] group_empty;
  logic [GROUPS-1:0] group_busy_r;
  col_record_t [GROUPS-1:0] group_record;
  logic [GROUPS-1:0][REGION_PIXELS-1:0][FINE_W-1:0] group_fine;

  for (genvar x = 0; x < REGION_COLS; x++) begin : g_column
    assign head_match[x] = i_col_valid[x] && (i_col_record[x].slot == i_slot);
    assign next_match[x] = i_col_next_valid[x] && (i_col_next_slot[x] == i_slot);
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

  // Open columns of a raster event. A column is done once it has passed the
  // slot and neither its head nor, while that head is popped, the entry
  // behind it holds a record of the slot. Columns without a count never open.
  for (genvar x = 0; x < REGION_COLS; x++) begin : g_open
    logic slot_left;

    assign slot_left   = col_ready_r[x] ? next_match[x] : head_match[x];
    assign col_done[x] = i_passed_valid && i_passed[x] && !slot_left;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      col_open_r <= '0;
    end else if (i_load) begin
      col_open_r <= i_occupied;
    end else begin
      col_open_r <= col_open_r & ~col_done;
    end
  end

  // Column groups
  for (genvar g = 0; g < GROUPS; g++) begin : g_group
    localparam int unsigned FIRST = g * GROUP_COLS;
    localparam int unsigned WIDTH = (FIRST + GROUP_COLS <= REGION_COLS) ? GROUP_COLS :
        REGION_COLS - FIRST;

    logic [WIDTH-1:0] popping;
    logic [WIDTH-1:0] request;
    logic [WIDTH-1:0] live;
    logic [WIDTH-1:0] current;
    logic [WIDTH-1:0] raster_request;
    logic [WIDTH-1:0] arbiter_request;
    logic [WIDTH-1:0] grant;
    logic room;
    logic [GROUP_COUNT_W-1:0] load;
    logic taken;
    logic take_valid;
    col_record_t take_record;
    logic [REGION_PIXELS-1:0][FINE_W-1:0] take_fine;
    logic push;
    logic fifo_ready;
    logic [GROUP_COUNT_W-1:0] fifo_count;
    logic group_next_valid_unused;
    logic [ENTRY_BITS-1:0] group_next_unused;

    assign popping = col_ready_r[FIRST+:WIDTH];

    // Requests. A column being popped still shows the head that leaves, so
    // it asks again only for the entry behind it.
    assign request = (popping & next_match[FIRST+:WIDTH]) | (~popping & head_match[FIRST+:WIDTH]);

    // Raster order: only the lowest open column may ask. A column done in
    // this cycle is skipped already, so the next one is popped without a gap.
    // With no column open, stray records (a count upset to zero) go round-robin.
    assign live = col_open_r[FIRST+:WIDTH] & ~col_done[FIRST+:WIDTH];
    assign current = live & (~live + 1'b1);
    assign raster_request = (live != '0) ? (request & current) : request;
    assign arbiter_request = i_raster ? raster_request : request;

    // Room counts the record the group level takes this cycle, so that a
    // two-entry FIFO keeps one record per cycle going
    assign load = fifo_count + GROUP_COUNT_W'(popping != '0) - GROUP_COUNT_W'(group_pop[g]);
    assign room = (load < GROUP_COUNT_W'(GROUP_DEPTH));

    sgr_builder_rr #(
        .WIDTH(WIDTH)
    ) u_arbiter (
        .i_clk    (i_clk),
        .i_rst_n  (i_rst_n),
        .i_request(arbiter_request),
        .i_accept (i_enable && room && !i_flush),
        .o_grant  (grant)
    );

    assign taken = i_enable && room && !i_flush && (grant != '0);

    // Registered pops, one column per cycle, or every column while flushing
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        col_ready_r[FIRST+:WIDTH] <= '0;
      end else if (i_flush) begin
        col_ready_r[FIRST+:WIDTH] <= '1;
      end else begin
        col_ready_r[FIRST+:WIDTH] <= taken ? grant : '0;
      end
    end

    // Record taken one cycle after its pop
    always_comb begin
      take_record = '0;
      take_fine   = '0;
      for (int unsigned k = 0; k < WIDTH; k++) begin
        if (popping[k]) begin
          take_record = take_record | i_col_record[FIRST+k];
          take_fine   = take_fine | i_col_fine[FIRST+k];
        end
      end
    end

    assign take_valid = ((popping & i_col_valid[FIRST+:WIDTH]) != '0) && !drain_r;
    assign push = take_valid && !i_flush;

    sgr_fifo #(
        .WIDTH(ENTRY_BITS),
        .DEPTH(GROUP_DEPTH)
    ) u_fifo (
        .i_clk(i_clk),
        .i_rst_n(i_rst_n),
        .i_flush(i_flush),
        .i_valid(push),
        .i_data({take_record, take_fine}),
        .o_ready(fifo_ready),
        .o_valid(group_filled[g]),
        .o_data({group_record[g], group_fine[g]}),
        .i_ready(group_pop[g]),
        .o_next_valid(group_next_valid_unused),
        .o_next_data(group_next_unused),
        .o_count(fifo_count)
    );

    assign group_empty[g] = (fifo_count == '0);

    // A group is live while it has an open column or a record on its way
    assign group_live[g]  = (col_open_r[FIRST+:WIDTH] != '0) || (popping != '0) || !group_empty[g];

    // Once every column has passed the slot, any record of it left is at a
    // column head, on its way in or in the group FIFO
    always_ff @(posedge i_clk) begin
      if (!i_rst_n || i_flush) begin
        group_busy_r[g] <= 1'b0;
      end else begin
        group_busy_r[g] <= (head_match[FIRST+:WIDTH] != '0) || (popping != '0) || !group_empty[g];
      end
    end

    // Assertions
`ifndef SYNTHESIS
    a_pop_onehot :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      drain_r || (popping & (popping - 1'b1)) == '0);
    a_push_room :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !push || fifo_ready);
    a_pop_matches :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      !take_valid || take_record.slot == i_slot);
    a_raster_pop_lowest :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(i_raster && taken && live != '0) || grant == current);
`endif
  end

  // Group level. In raster order the lowest live group is served, and a
  // higher group only fills its own FIFO meanwhile.
  logic [GROUPS-1:0] group_current;
  logic [GROUPS-1:0] group_grant;

  assign group_current = group_live & (~group_live + 1'b1);
  assign group_valid   = i_raster ? (group_filled & group_current) : group_filled;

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
    o_fine   = '0;
    for (int unsigned g = 0; g < GROUPS; g++) begin
      if (group_grant[g]) begin
        o_record = o_record | group_record[g];
        o_fine   = o_fine | group_fine[g];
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
  hitmap_t unfired_coded;
  logic merge_take;
  logic [REGION_COLS-1:0] below_out;
  logic [REGION_COLS-1:0] occupied_r;
  logic out_occupied;
  logic [COL_W-1:0] last_col_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      enable_d_r <= 1'b0;
    end else begin
      enable_d_r <= i_enable;
    end
  end

  // Columns below the record leaving, and whether its column was counted
  assign merge_take = o_valid && i_ready && i_enable;

  always_comb begin
    out_occupied = 1'b0;
    for (int unsigned x = 0; x < REGION_COLS; x++) begin
      below_out[x] = (COL_W'(x) < o_record.col);
      if (COL_W'(x) == o_record.col) begin
        out_occupied = occupied_r[x];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      occupied_r <= '0;
      last_col_r <= '0;
    end else if (i_load) begin
      occupied_r <= i_occupied;
      last_col_r <= '0;
    end else if (merge_take && out_occupied) begin
      last_col_r <= o_record.col;
    end
  end

  // Fine codes of pixels that did not fire
  always_comb begin
    for (int unsigned p = 0; p < REGION_PIXELS; p++) begin
      unfired_coded[p] = !o_record.data.hitmap[p] && (o_fine[p] != '0);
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
  a_unfired_fine_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_valid || unfired_coded == '0);
  // Raster order: every lower column is done when a record leaves, and the
  // counted columns leave in increasing order
  a_raster_lower_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(i_raster && merge_take) || (col_open_r & below_out) == '0);
  a_raster_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(i_raster && merge_take && out_occupied) || o_record.col >= last_col_r);
  a_raster_group :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(i_raster && o_valid) || (group_grant & ~group_current) == '0);
`endif

endmodule
