// Monitoring counters, 16-bit and saturating, each adding its own increment
// every cycle. A clear in the same cycle as an increment wins.
module sgr_config_counters
  import sgr_pkg::*;
#(
    parameter int unsigned COUNTERS = N_COUNTERS,
    parameter int unsigned INCR_W   = EVENT_COUNT_W
) (
    input  logic                               i_clk,
    input  logic                               i_rst_n,
    input  logic                               i_clear,
    input  logic [COUNTERS-1:0][   INCR_W-1:0] i_incr,
    output logic [COUNTERS-1:0][COUNTER_W-1:0] o_counters
);

  localparam logic [COUNTER_W-1:0] COUNTER_MAX = '1;

  logic [COUNTERS-1:0][COUNTER_W-1:0] count_r;
  logic [COUNTERS-1:0][  COUNTER_W:0] sum;

  always_comb begin
    for (int unsigned i = 0; i < COUNTERS; i++) begin
      sum[i] = {1'b0, count_r[i]} + (COUNTER_W + 1)'(i_incr[i]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      count_r <= '0;
    end else begin
      for (int unsigned i = 0; i < COUNTERS; i++) begin
        count_r[i] <= sum[i][COUNTER_W] ? COUNTER_MAX : sum[i][COUNTER_W-1:0];
      end
    end
  end

  assign o_counters = count_r;

  // Assertions
`ifndef SYNTHESIS
  for (genvar i = 0; i < COUNTERS; i++) begin : g_check
    a_monotonic :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_clear |=> count_r[i] >= $past(
        count_r[i]
    ));
    a_saturate :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !i_clear && (count_r[i] == COUNTER_MAX) |=> count_r[i] == COUNTER_MAX);
    a_clear :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_clear |=> count_r[i] == '0);
    a_exact :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !i_clear && !sum[i][COUNTER_W] |=> count_r[i] == $past(
        sum[i][COUNTER_W-1:0]
    ));
  end
`endif

endmodule
