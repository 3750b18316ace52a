// Pixel front end of a region. It finds the leading edges in the synchronized
// discriminator samples, takes the phase of each from a local counter that the
// crossing marker restarts, and counts every pulse's ToT on the phase-0 cycles.
// At each crossing marker the edges of the crossing that ends are handed to the
// buffer as one record, together with the ToT counts and the pulses that are
// still running, so the buffer can finish their ToT later.
module sgr_region_front
  import sgr_pkg::*;
(
    input  logic                                     i_clk,
    input  logic                                     i_rst_n,
    input  logic                                     i_bx_start,
    input  stamp_t                                   i_stamp,
    input  logic                                     i_clear,
    input  hitmap_t                                  i_sample,
    input  hitmap_t                                  i_mask,
    output logic                                     o_close,
    output stamp_t                                   o_close_stamp,
    output hitmap_t                                  o_hitmap,
    output logic    [REGION_PIXELS-1:0][PHASE_W-1:0] o_phase,
    output logic    [REGION_PIXELS-1:0][  TOT_W-1:0] o_tot,
    output hitmap_t                                  o_tot_step,
    output hitmap_t                                  o_continue,
    output hitmap_t                                  o_done
);

  localparam phase_t LAST_PHASE = phase_t'(PHASES - 1);
  localparam tot_t NEAR_FULL_TOT = tot_t'(TOT_MAX - 1);

  logic running_r;
  phase_t phase_count_r;
  phase_t phase_now;

  hitmap_t history_r;
  hitmap_t edges_r;
  hitmap_t tracking_r;
  hitmap_t rise;
  hitmap_t blocked;
  hitmap_t tot_step;
  hitmap_t saturate;

  logic [REGION_PIXELS-1:0][PHASE_W-1:0] phase_r;
  logic [REGION_PIXELS-1:0][TOT_W-1:0] tot_r;

  // Crossing timing
  assign phase_now = i_bx_start ? '0 : phase_count_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      running_r <= 1'b0;
      phase_count_r <= '0;
    end else begin
      phase_count_r <= (phase_now == LAST_PHASE) ? LAST_PHASE : phase_now + 1'b1;
      if (i_bx_start) begin
        running_r <= 1'b1;
      end
    end
  end

  // Leading edges
  // A pixel fires at most once per crossing, so a second edge in the same
  // crossing is dropped. Before the first marker no edge counts, and the
  // sample taken at that marker becomes the history.
  assign blocked = i_bx_start ? '0 : edges_r;
  assign rise = i_sample & ~history_r & ~i_mask & ~blocked & {REGION_PIXELS{running_r && !i_clear}};

  // ToT counting
  assign tot_step = tracking_r & i_sample & {REGION_PIXELS{i_bx_start}};

  always_comb begin
    saturate = '0;
    if (i_bx_start) begin
      for (int p = 0; p < REGION_PIXELS; p++) begin
        saturate[p] = tot_step[p] && (tot_r[p] == NEAR_FULL_TOT);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      history_r <= '1;
      edges_r <= '0;
      tracking_r <= '0;
    end else begin
      history_r  <= i_sample;
      tracking_r <= (tracking_r & i_sample & ~saturate) | rise;
      if (i_clear) begin
        edges_r <= '0;
      end else if (i_bx_start) begin
        edges_r <= rise;
      end else begin
        edges_r <= edges_r | rise;
      end
    end
  end

  // Per-pixel phase and ToT
  // The ToT counts are not reset. A pixel only steps or saturates while it
  // is tracked, and its edge has loaded the count by then.
  always_ff @(posedge i_clk) begin
    if (|rise || |tot_step) begin
      for (int p = 0; p < REGION_PIXELS; p++) begin
        if (rise[p]) begin
          phase_r[p] <= phase_now;
          tot_r[p]   <= tot_t'(i_bx_start);
        end else if (tot_step[p]) begin
          tot_r[p] <= tot_r[p] + 1'b1;
        end
      end
    end
  end

  // Record of the crossing that ends
  // Marker stamps are consecutive, so the crossing that ends has the marker's
  // stamp minus one.
  assign o_close = i_bx_start && |edges_r && !i_clear;
  assign o_close_stamp = i_stamp - 1'b1;
  assign o_hitmap = edges_r;
  assign o_phase = phase_r;
  assign o_tot = tot_r;
  assign o_tot_step = tot_step;
  assign o_continue = tracking_r & i_sample & ~saturate;
  assign o_done = tracking_r & (~i_sample | saturate);

  // Assertions
`ifndef SYNTHESIS
  a_edge_once_per_crossing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_bx_start |-> (rise & edges_r) == '0);
  a_close_at_marker :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_close |-> running_r);
`endif

endmodule
