// Pixel front end of a region. A hit is a TDC conversion, which the region
// has lined up with the synchronized discriminator sample of the cycle the hit
// is dated to. Each hit takes its phase from a local counter that the crossing
// marker restarts and keeps its fine code until the record closes, and its
// ToT counts the phase-0 cycles while its discriminator pulse lasts. A hit
// whose sample is still low waits one cycle and takes the pulse that starts
// in the next, as an edge in the synchronizer's setup window gives. At each
// crossing marker the hits of the crossing that ends are handed to the buffer
// as one record, with the pulses that are still running.
module sgr_region_front
  import sgr_pkg::*;
#(
    parameter int unsigned FINE_W = 4
) (
    input  logic                                     i_clk,
    input  logic                                     i_rst_n,
    input  logic                                     i_bx_start,
    input  stamp_t                                   i_stamp,
    input  logic                                     i_clear,
    input  hitmap_t                                  i_sample,
    input  hitmap_t                                  i_conversion,
    input  logic    [REGION_PIXELS-1:0][ FINE_W-1:0] i_code,
    input  hitmap_t                                  i_mask,
    output logic                                     o_close,
    output stamp_t                                   o_close_stamp,
    output hitmap_t                                  o_hitmap,
    output logic    [REGION_PIXELS-1:0][PHASE_W-1:0] o_phase,
    output logic    [REGION_PIXELS-1:0][  TOT_W-1:0] o_tot,
    output logic    [REGION_PIXELS-1:0][ FINE_W-1:0] o_fine,
    output hitmap_t                                  o_tot_step,
    output hitmap_t                                  o_continue,
    output hitmap_t                                  o_done
);

  localparam phase_t LAST_PHASE = phase_t'(PHASES - 1);
  localparam tot_t NEAR_FULL_TOT = tot_t'(TOT_MAX - 1);

  logic running_r;
  logic accepting;
  phase_t phase_count_r;
  phase_t phase_now;

  hitmap_t hits_r;
  hitmap_t tracking_r;
  hitmap_t waiting_r;
  hitmap_t hit;
  hitmap_t starting;
  hitmap_t counting;
  hitmap_t blocked;
  hitmap_t tot_step;
  hitmap_t saturate;

  logic [REGION_PIXELS-1:0][PHASE_W-1:0] phase_r;
  logic [REGION_PIXELS-1:0][TOT_W-1:0] tot_r;
  logic [REGION_PIXELS-1:0][FINE_W-1:0] fine_r;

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

  // Hits
  // A pixel fires at most once per crossing, so a second conversion in the
  // same crossing is dropped with its code. Hits count from the first marker
  // on, that marker's own cycle included.
  assign accepting = (running_r || i_bx_start) && !i_clear;
  assign blocked = i_bx_start ? '0 : hits_r;
  assign hit = i_conversion & ~i_mask & ~blocked & {REGION_PIXELS{accepting}};

  // ToT counting
  // A new hit ends the count of the pixel's previous hit, and the phase-0
  // cycle of the new hit belongs to the new one. It also cancels a wait, so a
  // hit of the next crossing in the cycle after takes the pulse.
  assign starting = waiting_r & i_sample & ~hit;
  assign counting = tracking_r | starting;
  assign tot_step = counting & i_sample & ~hit & {REGION_PIXELS{i_bx_start}};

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
      hits_r <= '0;
      tracking_r <= '0;
      waiting_r <= '0;
    end else begin
      tracking_r <= (counting & i_sample & ~saturate & ~hit) | (hit & i_sample);
      waiting_r  <= hit & ~i_sample;
      if (i_clear) begin
        hits_r <= '0;
      end else if (i_bx_start) begin
        hits_r <= hit;
      end else begin
        hits_r <= hits_r | hit;
      end
    end
  end

  // Per-pixel phase, ToT and fine code
  // These registers are not reset. A hit loads all three before its pixel
  // can step, saturate or be stored as fired.
  always_ff @(posedge i_clk) begin
    if (|hit || |tot_step) begin
      for (int p = 0; p < REGION_PIXELS; p++) begin
        if (hit[p]) begin
          phase_r[p] <= phase_now;
          tot_r[p]   <= tot_t'(i_bx_start && i_sample[p]);
          fine_r[p]  <= i_code[p];
        end else if (tot_step[p]) begin
          tot_r[p] <= tot_r[p] + 1'b1;
        end
      end
    end
  end

  // Record of the crossing that ends
  // Marker stamps are consecutive, so the crossing that ends has the marker's
  // stamp minus one. A phase-8 hit whose pulse starts on the marker is handed
  // over as continuing, so it keeps a pointer to the new entry.
  assign o_close = i_bx_start && |hits_r && !i_clear;
  assign o_close_stamp = i_stamp - 1'b1;
  assign o_hitmap = hits_r;
  assign o_phase = phase_r;
  assign o_tot = tot_r;
  assign o_fine = fine_r;
  assign o_tot_step = tot_step;
  assign o_continue = counting & i_sample & ~saturate & ~hit;
  assign o_done = tracking_r & (~i_sample | saturate | hit);

  // Assertions
`ifndef SYNTHESIS
  a_hit_once_per_crossing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_bx_start |-> (hit & hits_r) == '0);
  a_close_at_marker :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_close |-> running_r);
  a_pulse_continues_or_ends :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_continue & o_done) == '0 &&
      (o_continue | o_done) == counting);
  a_no_step_on_hit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (tot_step & hit) == '0);
  a_wait_only_after_hit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (waiting_r & tracking_r) == '0 && (waiting_r & ~hits_r) == '0);
`endif

endmodule
