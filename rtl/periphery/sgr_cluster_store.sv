// Record store of the cluster builder. Records sit in a 1R1W RAM and each
// cluster is a list through the next pointers. Closed clusters wait in the
// close queue, and the walk reads them one record a cycle, a cluster at a
// time, for as many records as its member count.
module sgr_cluster_store
  import sgr_pkg::*;
#(
    parameter int unsigned DATA_W = 64,
    parameter int unsigned MERGE_MAX = 4,
    localparam int unsigned ENTRY_W = $clog2(CLUSTER_STORE_DEPTH),
    localparam int unsigned COUNT_W = $clog2(CLUSTER_OPEN_RECORDS + 1)
) (
    input  logic                                       i_clk,
    input  logic                                       i_rst_n,
    input  logic                                       i_reset,
    input  logic                                       i_flush,
    // Record write
    output logic                                       o_full,
    output logic          [  ENTRY_W-1:0]              o_entry,
    input  logic                                       i_write,
    input  logic          [   DATA_W-1:0]              i_write_data,
    // List links
    input  logic          [MERGE_MAX-1:0]              i_link_valid,
    input  logic          [MERGE_MAX-1:0][ENTRY_W-1:0] i_link_entry,
    input  logic          [MERGE_MAX-1:0][ENTRY_W-1:0] i_link_next,
    // Closed clusters
    input  logic                                       i_close_valid,
    input  logic          [  ENTRY_W-1:0]              i_close_head,
    input  logic          [  ENTRY_W-1:0]              i_close_tail,
    input  logic          [  COUNT_W-1:0]              i_close_count,
    input  logic                                       i_close_split,
    output logic                                       o_close_ready,
    // Readout
    input  logic                                       i_read_room,
    output logic                                       o_idle,
    output logic                                       o_read_valid,
    output logic          [   DATA_W-1:0]              o_read_data,
    output cluster_mark_t                              o_read_mark,
    output logic                                       o_walk_error
);

  localparam int unsigned DEPTH = CLUSTER_STORE_DEPTH;
  localparam int unsigned QUEUE_W = 2 * ENTRY_W + COUNT_W + 1;

  // Free map and next pointers
  logic [DEPTH-1:0] used_r;
  logic [DEPTH-1:0][ENTRY_W-1:0] next_r;
  logic [DEPTH-1:0] unused;
  logic [DEPTH-1:0] alloc_onehot;
  logic [DEPTH-1:0] release_onehot;

  assign unused = ~used_r;
  assign alloc_onehot = unused & ~(unused - 1'b1);
  assign o_full = (used_r == '1);

  always_comb begin
    o_entry = '0;
    for (int e = 0; e < DEPTH; e++) begin
      if (alloc_onehot[e]) begin
        o_entry = o_entry | ENTRY_W'(e);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_reset || i_flush) begin
      used_r <= '0;
    end else begin
      used_r <= (used_r & ~release_onehot) | (i_write ? alloc_onehot : '0);
    end
  end

  for (genvar e = 0; e < DEPTH; e++) begin : g_next
    always_ff @(posedge i_clk) begin
      if (!i_rst_n || i_reset || i_flush) begin
        next_r[e] <= '0;
      end else begin
        for (int q = 0; q < MERGE_MAX; q++) begin
          if (i_link_valid[q] && i_link_entry[q] == ENTRY_W'(e)) begin
            next_r[e] <= i_link_next[q];
          end
        end
      end
    end
  end

  // Record RAM
  logic read_enable;
  logic [ENTRY_W-1:0] read_entry;

  sgr_ram_1r1w #(
      .WIDTH(DATA_W),
      .DEPTH(DEPTH)
  ) u_ram (
      .i_clk    (i_clk),
      .i_wr_en  (i_write),
      .i_wr_addr(o_entry),
      .i_wr_data(i_write_data),
      .i_rd_en  (read_enable),
      .i_rd_addr(read_entry),
      .o_rd_data(o_read_data)
  );

  // Close queue
  logic queue_valid;
  logic queue_pop;
  logic [ENTRY_W-1:0] queue_head;
  logic [ENTRY_W-1:0] queue_tail;
  logic [COUNT_W-1:0] queue_count;
  logic queue_split;
  logic [$clog2(DEPTH):0] queue_level;
  logic queue_next_valid_unused;
  logic [QUEUE_W-1:0] queue_next_unused;

  sgr_fifo #(
      .WIDTH(QUEUE_W),
      .DEPTH(DEPTH)
  ) u_queue (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(i_flush),
      .i_valid(i_close_valid),
      .i_data({i_close_head, i_close_tail, i_close_count, i_close_split}),
      .o_ready(o_close_ready),
      .o_valid(queue_valid),
      .o_data({queue_head, queue_tail, queue_count, queue_split}),
      .i_ready(queue_pop),
      .o_next_valid(queue_next_valid_unused),
      .o_next_data(queue_next_unused),
      .o_count(queue_level)
  );

  // List walk
  logic walk_active_r;
  logic [ENTRY_W-1:0] walk_entry_r;
  logic [ENTRY_W-1:0] walk_tail_r;
  logic [COUNT_W-1:0] walk_left_r;
  logic walk_first_r;
  logic walk_split_r;
  logic walk_last;
  logic read_valid_r;
  cluster_mark_t read_mark_r;
  logic walk_error_r;

  assign read_enable = walk_active_r && i_read_room && !i_flush;
  assign read_entry = walk_entry_r;
  assign walk_last = (walk_left_r == COUNT_W'(1));
  assign queue_pop = queue_valid && !i_flush && (!walk_active_r || (read_enable && walk_last));
  assign release_onehot = read_enable ? (DEPTH'(1) << walk_entry_r) : '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      walk_active_r <= 1'b0;
    end else if (queue_pop) begin
      walk_active_r <= 1'b1;
    end else if (read_enable && walk_last) begin
      walk_active_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      walk_entry_r <= '0;
      walk_tail_r  <= '0;
      walk_left_r  <= '0;
      walk_first_r <= 1'b0;
      walk_split_r <= 1'b0;
    end else if (queue_pop) begin
      walk_entry_r <= queue_head;
      walk_tail_r  <= queue_tail;
      walk_left_r  <= queue_count;
      walk_first_r <= 1'b1;
      walk_split_r <= queue_split;
    end else if (read_enable) begin
      walk_entry_r <= next_r[walk_entry_r];
      walk_left_r  <= walk_left_r - 1'b1;
      walk_first_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      read_valid_r <= 1'b0;
      read_mark_r  <= '0;
      walk_error_r <= 1'b0;
    end else begin
      read_valid_r <= read_enable;
      read_mark_r.first <= walk_first_r;
      read_mark_r.last <= walk_last;
      read_mark_r.split <= walk_split_r;
      walk_error_r <= read_enable && walk_last && (walk_entry_r != walk_tail_r);
    end
  end

  assign o_read_valid = read_valid_r;
  assign o_read_mark = read_mark_r;
  assign o_walk_error = walk_error_r;
  assign o_idle = !queue_valid && !walk_active_r && !read_valid_r;

  // Assertions
`ifndef SYNTHESIS
  a_write_has_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_write || !o_full);
  a_queue_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_close_valid || o_close_ready);
  a_queue_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    32'(queue_level) + 32'(walk_active_r) <= DEPTH);
  a_walk_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !walk_active_r || (walk_left_r != '0
        && walk_left_r <= COUNT_W'(CLUSTER_OPEN_RECORDS)));
  a_close_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !i_close_valid || (i_close_count != '0
        && i_close_count <= COUNT_W'(CLUSTER_OPEN_RECORDS)));
  a_link_distinct :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(i_link_valid[0] && i_link_valid[1]) || i_link_entry[0] != i_link_entry[1]);
`endif

endmodule
