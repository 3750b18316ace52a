// Pipelined adder tree. A register follows every LEVELS_PER_STAGE adder
// levels, and the result is padded out to exactly LATENCY cycles so the
// parent can line it up with other pipelines whatever N is.
module sgr_column_sum #(
    parameter int unsigned N                = 4,
    parameter int unsigned IN_W             = 1,
    parameter int unsigned OUT_W            = 8,
    parameter int unsigned LEVELS_PER_STAGE = 2,
    parameter int unsigned LATENCY          = 2
) (
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic [    N-1:0][IN_W-1:0] i_values,
    output logic [OUT_W-1:0]           o_sum
);

  localparam int unsigned LEVELS = (N > 1) ? $clog2(N) : 0;
  localparam int unsigned LEAVES = 1 << LEVELS;
  localparam int unsigned TREE_STAGES = (LEVELS + LEVELS_PER_STAGE - 1) / LEVELS_PER_STAGE;
  localparam int unsigned PAD_STAGES = LATENCY - TREE_STAGES;

  if (LATENCY < TREE_STAGES || LATENCY == 0) begin : g_bad_latency
    $error("sgr_column_sum: LATENCY %0d below the %0d stages of the tree", LATENCY, TREE_STAGES);
  end

  for (genvar level = 0; level <= LEVELS; level++) begin : g_level
    localparam int unsigned NODES = LEAVES >> level;
    localparam bit REGISTERED = (level > 0) && ((level % LEVELS_PER_STAGE == 0) || (level == LEVELS));

    logic [NODES-1:0][OUT_W-1:0] node;

    if (level == 0) begin : g_leaves
      always_comb begin
        node = '0;
        for (int unsigned i = 0; i < N; i++) begin
          node[i] = OUT_W'(i_values[i]);
        end
      end
    end else if (REGISTERED) begin : g_registered
      always_ff @(posedge i_clk) begin
        if (!i_rst_n) begin
          node <= '0;
        end else begin
          for (int unsigned i = 0; i < NODES; i++) begin
            node[i] <= g_level[level-1].node[2*i] + g_level[level-1].node[2*i+1];
          end
        end
      end
    end else begin : g_combinational
      always_comb begin
        for (int unsigned i = 0; i < NODES; i++) begin
          node[i] = g_level[level-1].node[2*i] + g_level[level-1].node[2*i+1];
        end
      end
    end
  end

  sgr_column_delay #(
      .WIDTH (OUT_W),
      .STAGES(PAD_STAGES)
  ) u_pad (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_data (g_level[LEVELS].node[0]),
      .o_data (o_sum)
  );

  // Assertions
`ifndef SYNTHESIS
  a_zero_in_zero_out :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_values == '0) [* LATENCY + 1] |-> o_sum == '0);
`endif

endmodule
