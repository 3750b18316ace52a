// Merge tree of the event builder. Each group of columns has a round-robin
// arbiter that pops one record of the current slot per cycle into a two-entry
// group FIFO, and a second round-robin arbiter takes one record per cycle from
// the group FIFOs. During a flush every column head is popped and dropped.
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
  localparam int unsigned RECORD_BITS = $bits(col_record_t);

  logic [REGION_COLS-1:0] head_match;
  logic [GROUPS-1:0] group_valid;
  logic [GROUPS-1:0] group_pop;
  logic [GROUPS-1:0] group_empty;
  col_record_t [GROUPS-1:0] group_record;

  // Column heads of the current slot
  for (genvar x = 0; x < REGION_COLS; x++) begin : g_head
    assign head_match[x] = i_enable && i_col_valid[x] && (i_col_record[x].slot == i_slot);
  end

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
        .i_request(head_match[FIRST+:WIDTH]),
        .i_accept (fifo_ready && !i_flush),
        .o_grant  (grant)
    );

    always_comb begin
      push_record = '0;
      for (int unsigned k = 0; k < WIDTH; k++) begin
        if (grant[k]) begin
          push_record = push_record | i_col_record[FIRST+k];
        end
      end
    end

    assign push = (grant != '0) && fifo_ready && !i_flush;
    assign o_col_ready[FIRST+:WIDTH] = i_flush ? i_col_valid[FIRST+:WIDTH] :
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

  // Heads of the current slot still waiting, as seen in the cycle before
  logic pending_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pending_r <= 1'b0;
    end else begin
      pending_r <= (head_match != '0);
    end
  end

  assign o_pending = pending_r;

  // Assertions
`ifndef SYNTHESIS
  a_pop_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_col_ready & ~i_col_valid) == '0);
  a_pop_current_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !i_flush |-> (o_col_ready & ~head_match) == '0);
  a_one_per_cycle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(group_pop));
  a_merged_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_valid && i_ready && i_enable |-> o_record.slot == i_slot);
`endif

endmodule
