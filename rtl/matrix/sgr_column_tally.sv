// Counts the bits of one column's regions that were high in the same cycle.
// Each readout segment counts its own regions next to them, and the segment
// counts run down the column through an accumulating chain, one adder per
// segment. The far segments start first, so every segment is padded to meet
// the chain in step, and the total appears exactly LATENCY cycles after the
// bits.
module sgr_column_tally #(
    parameter int unsigned REGION_ROWS  = 80,
    parameter int unsigned SEGMENT_ROWS = 20,
    parameter int unsigned COUNT_W      = 7,
    parameter int unsigned LATENCY      = 11
) (
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  logic [REGION_ROWS-1:0] i_bits,
    output logic [    COUNT_W-1:0] o_count
);

  localparam int unsigned SEGMENTS = (REGION_ROWS + SEGMENT_ROWS - 1) / SEGMENT_ROWS;
  localparam int unsigned CHAIN_LATENCY = SEGMENTS + 1;

  if (LATENCY < CHAIN_LATENCY) begin : g_bad_latency
    $error("sgr_column_tally: LATENCY %0d below the chain latency %0d", LATENCY, CHAIN_LATENCY);
  end

  function automatic logic [REGION_ROWS-1:0] tally_mask(input int unsigned segment);
    logic [REGION_ROWS-1:0] mask;
    for (int unsigned row = 0; row < REGION_ROWS; row++) begin
      mask[row] = (row / SEGMENT_ROWS) == segment;
    end
    return mask;
  endfunction

  for (genvar segment = 0; segment < SEGMENTS; segment++) begin : g_segment
    localparam logic [REGION_ROWS-1:0] MASK = tally_mask(segment);

    logic [COUNT_W-1:0] local_count_r;
    logic [COUNT_W-1:0] local_aligned;
    logic [COUNT_W-1:0] chain_r;

    // Segment count
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        local_count_r <= '0;
      end else begin
        local_count_r <= COUNT_W'($countones(i_bits & MASK));
      end
    end

    sgr_column_delay #(
        .WIDTH (COUNT_W),
        .STAGES(SEGMENTS - 1 - segment)
    ) u_align (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_data (local_count_r),
        .o_data (local_aligned)
    );

    // Accumulating chain towards the base
    if (segment == SEGMENTS - 1) begin : g_top
      always_ff @(posedge i_clk) begin
        if (!i_rst_n) begin
          chain_r <= '0;
        end else begin
          chain_r <= local_aligned;
        end
      end
    end else begin : g_below
      always_ff @(posedge i_clk) begin
        if (!i_rst_n) begin
          chain_r <= '0;
        end else begin
          chain_r <= local_aligned + g_segment[segment+1].chain_r;
        end
      end
    end
  end

  sgr_column_delay #(
      .WIDTH (COUNT_W),
      .STAGES(LATENCY - CHAIN_LATENCY)
  ) u_pad (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_data (g_segment[0].chain_r),
      .o_data (o_count)
  );

  // Assertions
`ifndef SYNTHESIS
  a_count_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_count <= COUNT_W'(REGION_ROWS));
`endif

endmodule
