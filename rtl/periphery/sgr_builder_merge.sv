// Merge tree of the event builder. Each column feeds a two-entry buffer at the
// builder edge through a registered ready, so no handshake runs to a column and
// back in one cycle. In each group of columns a round-robin arbiter moves one
// buffered record of the current slot per cycle into a two-entry group FIFO,
// and a second round-robin arbiter takes one record per cycle from the group
// FIFOs. During a flush every column head is popped and dropped.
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
  localparam int unsigned BUFFER_DEPTH = 2;
  localparam int unsigned BUFFER_COUNT_W = $clog2(BUFFER_DEPTH) + 1;
  localparam int unsigned RECORD_BITS = $bits(col_record_t);

  logic [REGION_COLS-1:0] col_ready_r;
  logic [REGION_COLS-1:0] buffer_ready;
  logic [REGION_COLS-1:0] buffer_valid;
  logic [REGION_COLS-1:0] buffer_match;
  logic [REGION_COLS-1:0] buffer_pop;
  col_record_t [REGION_COLS-1:0] buffer_record;
  logic [GROUPS-1:0] group_valid;
  logic [GROUPS-1:0] group_pop;
  logic [GROUPS-1:0] group_empty;
  logic [GROUPS-1:0] group_busy_r;
  col_record_t [GROUPS-1:0] group_record;

  // Column buffers
  for (genvar x = 0; x < REGION_COLS; x++) begin : g_column
    logic push;
    logic [BUFFER_COUNT_W-1:0] count;
    logic [BUFFER_COUNT_W-1:0] count_nxt;

    assign push = i_col_valid[x] && col_ready_r[x];

    sgr_fifo #(
        .WIDTH(RECORD_BITS),
        .DEPTH(BUFFER_DEPTH)
    ) u_buffer (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_flush(i_flush),
        .i_valid(push),
        .i_data (i_col_record[x]),
        .o_ready(buffer_ready[x]),
        .o_valid(buffer_valid[x]),
        .o_data (buffer_record[x]),
        .i_ready(buffer_pop[x]),
        .o_count(count)
    );

    assign buffer_match[x] = buffer_valid[x] && (buffer_record[x].slot == i_slot);

    // The column sees ready one cycle late, so one entry stays free for that cycle
    always_comb begin
      count_nxt = count + BUFFER_COUNT_W'(push) - BUFFER_COUNT_W'(buffer_pop[x]);
      if (i_flush) begin
        count_nxt = '0;
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        col_ready_r[x] <= 1'b1;
      end else begin
        col_ready_r[x] <= (count_nxt < BUFFER_COUNT_W'(BUFFER_DEPTH));
      end
    end
  end

  assign o_col_ready = col_ready_r;

  // Column groups
  for (genvar g = 0; g < GROUPS; g++) begin : g_group
    localparam int unsigned FIRST = g * GROUP_COLS;
    localparam int unsigned WIDTH = (FIRST + GROUP_COLS <= REGION_COLS) ? GROUP_COLS :
        REGION_COLS - FIRST;

    logic [WIDTH-1:0] grant;
    logic fifo_ready;
    logic push;
    col_record_t push_record;
    logic [$clog2(GROUP_DEPTH):0] fifo_count;

    sgr_builder_rr #(
        .WIDTH(WIDTH)
    ) u_arbiter (
        .i_clk    (i_clk),
        .i_rst_n  (i_rst_n),
        .i_request(i_enable ? buffer_match[FIRST+:WIDTH] : '0),
        .i_accept (fifo_ready && !i_flush),
        .o_grant  (grant)
    );

    always_comb begin
      push_record = '0;
      for (int unsigned k = 0; k < WIDTH; k++) begin
        if (grant[k]) begin
          push_record = push_record | buffer_record[FIRST+k];
        end
      end
    end

    assign push = (grant != '0) && fifo_ready && !i_flush;
    assign buffer_pop[FIRST+:WIDTH] = i_flush ? buffer_valid[FIRST+:WIDTH] :
        (fifo_ready ? grant : '0);

    sgr_fifo #(
        .WIDTH(RECORD_BITS),
        .DEPTH(GROUP_DEPTH)
    ) u_fifo (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_flush(i_flush),
        .i_valid(push),
        .i_data (push_record),
        .o_ready(fifo_ready),
        .o_valid(group_valid[g]),
        .o_data (group_record[g]),
        .i_ready(group_pop[g]),
        .o_count(fifo_count)
    );

    assign group_empty[g] = (fifo_count == '0);

    // A record of the current slot still in a column FIFO is behind a full
    // buffer or lands in one the cycle after it is seen, so the buffers and the
    // group FIFO cover it once the column has passed the slot
    always_ff @(posedge i_clk) begin
      if (!i_rst_n || i_flush) begin
        group_busy_r[g] <= 1'b0;
      end else begin
        group_busy_r[g] <= (buffer_match[FIRST+:WIDTH] != '0) || !group_empty[g];
      end
    end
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
  logic flush_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      flush_r <= 1'b0;
    end else begin
      flush_r <= i_flush;
    end
  end

  a_buffer_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ((i_col_valid & col_ready_r) & ~buffer_ready) == '0);
  a_pop_current_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_flush || (buffer_pop & ~buffer_match) == '0);
  a_pop_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (buffer_pop & ~buffer_valid) == '0);
  a_pop_enabled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_enable || i_flush || buffer_pop == '0);
  a_one_per_cycle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (group_pop & (group_pop - 1'b1)) == '0);
  a_merged_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(o_valid && i_ready && i_enable) || o_record.slot == i_slot);
  a_flush_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !flush_r || o_col_ready == '1);
`endif

endmodule
