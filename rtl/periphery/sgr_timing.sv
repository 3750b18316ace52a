// Crossing timing. We register the strobe once, so o_timing in a cycle
// describes the port cycle before it: phase 0 to 8, the 32-bit crossing count
// and whether crossing 0 has started. The phase counter runs on its own and a
// strobe realigns it, so a strobe at the wrong phase or a missing strobe is
// flagged but never stops the count.
module sgr_timing
  import sgr_pkg::*;
(
    input  logic    i_clk,
    input  logic    i_rst_n,
    input  logic    i_bx_strobe,
    output timing_t o_timing,
    output logic    o_strobe_error
);

  localparam phase_t LAST_PHASE = phase_t'(PHASES - 1);

  logic running_r;
  logic bx_start_r;
  phase_t phase_r;
  bx_t bx_r;
  logic strobe_error_r;

  logic running_nxt;
  logic bx_start_nxt;
  phase_t phase_nxt;
  bx_t bx_nxt;
  logic strobe_error_nxt;
  logic wrap;

  // Next state from the strobe of this port cycle
  always_comb begin
    wrap = running_r && (phase_r == LAST_PHASE);
    running_nxt = running_r;
    bx_start_nxt = 1'b0;
    phase_nxt = phase_r;
    bx_nxt = bx_r;
    strobe_error_nxt = 1'b0;

    if (i_bx_strobe) begin
      running_nxt = 1'b1;
      bx_start_nxt = 1'b1;
      phase_nxt = '0;
      bx_nxt = running_r ? bx_r + 1'b1 : '0;
      strobe_error_nxt = running_r && !wrap;
    end else if (wrap) begin
      bx_start_nxt = 1'b1;
      phase_nxt = '0;
      bx_nxt = bx_r + 1'b1;
      strobe_error_nxt = 1'b1;
    end else if (running_r) begin
      phase_nxt = phase_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      running_r <= 1'b0;
      bx_start_r <= 1'b0;
      phase_r <= '0;
      bx_r <= '0;
      strobe_error_r <= 1'b0;
    end else begin
      running_r <= running_nxt;
      bx_start_r <= bx_start_nxt;
      phase_r <= phase_nxt;
      bx_r <= bx_nxt;
      strobe_error_r <= strobe_error_nxt;
    end
  end

  always_comb begin
    o_timing = '0;
    o_timing.running = running_r;
    o_timing.bx_start = bx_start_r;
    o_timing.phase = phase_r;
    o_timing.bx = bx_r;
  end

  assign o_strobe_error = strobe_error_r;

  // Assertions
`ifndef SYNTHESIS
  a_phase_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) phase_r <= LAST_PHASE);
  a_start_is_phase_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) bx_start_r |-> phase_r == '0);
  a_count_steps :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    running_r && bx_start_nxt |=> bx_r == $past(
      bx_r
  ) + 1'b1);
  a_idle_before_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !running_r |-> bx_r == '0 && phase_r == '0 && !bx_start_r);
`endif

endmodule
