// Priority arbiter over the gathered requests of one column, lowest row
// first, one grant per cycle. The requests are kept in groups of GROUP_ROWS
// with a registered candidate (lowest request) and a busy flag per group.
// A grant takes the candidate of the lowest busy group and only that group
// looks for its next candidate, so the loop holds one small find-first.
module sgr_column_arbiter
  import sgr_pkg::*;
#(
    parameter int unsigned REGION_ROWS = 80,
    parameter int unsigned GROUP_ROWS  = 16
) (
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  logic                   i_flush,
    input  logic                   i_load,
    input  logic [REGION_ROWS-1:0] i_requests,
    input  logic                   i_enable,
    output logic                   o_busy,
    output logic                   o_grant,
    output logic [      ROW_W-1:0] o_row
);

  localparam int unsigned GROUPS = (REGION_ROWS + GROUP_ROWS - 1) / GROUP_ROWS;
  localparam int unsigned INDEX_W = $clog2(GROUP_ROWS);
  localparam int unsigned GROUP_W = (GROUPS > 1) ? $clog2(GROUPS) : 1;
  localparam int unsigned PADDED_ROWS = GROUPS * GROUP_ROWS;

  if (GROUP_ROWS != (1 << INDEX_W) || GROUPS * GROUP_ROWS > (1 << ROW_W)) begin : g_bad_group
    $error("sgr_column_arbiter: GROUP_ROWS must be a power of two within the row range");
  end

  logic [GROUPS-1:0][GROUP_ROWS-1:0] requests_r;
  logic [GROUPS-1:0][INDEX_W-1:0] candidate_r;
  logic [GROUPS-1:0] busy_r;

  logic [GROUPS-1:0][GROUP_ROWS-1:0] load_requests;
  logic [GROUP_W-1:0] winner;
  logic [GROUP_ROWS-1:0] winner_rest;
  logic [INDEX_W-1:0] winner_next;

  function automatic logic [INDEX_W-1:0] first_set(input logic [GROUP_ROWS-1:0] bits);
    logic [INDEX_W-1:0] index;
    index = '0;
    for (int i = GROUP_ROWS - 1; i >= 0; i--) begin
      if (bits[i]) begin
        index = INDEX_W'(i);
      end
    end
    return index;
  endfunction

  assign load_requests = PADDED_ROWS'(i_requests);

  // Lowest busy group
  always_comb begin
    winner = '0;
    for (int i = GROUPS - 1; i >= 0; i--) begin
      if (busy_r[i]) begin
        winner = GROUP_W'(i);
      end
    end
  end

  assign o_busy = |busy_r;
  assign o_grant = i_enable && o_busy;
  assign o_row = ROW_W'({winner, candidate_r[winner]});

  // Next candidate of the winning group
  assign winner_rest = requests_r[winner] & ~(GROUP_ROWS'(1) << candidate_r[winner]);
  assign winner_next = first_set(winner_rest);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      busy_r <= '0;
      requests_r <= '0;
      candidate_r <= '0;
    end else if (i_load) begin
      requests_r <= load_requests;
      for (int unsigned i = 0; i < GROUPS; i++) begin
        busy_r[i] <= |load_requests[i];
        candidate_r[i] <= first_set(load_requests[i]);
      end
    end else if (o_grant) begin
      busy_r[winner] <= |winner_rest;
      requests_r[winner] <= winner_rest;
      candidate_r[winner] <= winner_next;
    end
  end

  // Assertions
`ifndef SYNTHESIS
  a_candidate_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !o_grant || requests_r[winner][candidate_r[winner]]);
  a_no_load_while_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) !i_load || !o_busy);
  a_candidate_lowest :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !o_grant || (requests_r[winner] & ((GROUP_ROWS'(1) << candidate_r[winner]) - 1'b1)) == '0);
`endif

endmodule
