// Core clock and bunch-crossing strobe, with crossing numbering as the chip sees it
module sgr_pll_model
  import sgr_tb_pkg::*;
#(
  parameter int unsigned HALF_PERIOD_PS = 1389,
  parameter int unsigned STROBE_OFFSET  = 0
) (
  input  logic            i_rst_n,
  output logic            o_clk,
  output logic            o_bx_strobe,
  output longint unsigned o_cycle,
  output longint          o_crossing,
  output int unsigned     o_phase
);

  timeunit 1ps;
  timeprecision 1ps;

  localparam int unsigned PHASES = 9;

  // Strobe schedule
  int unsigned     to_next_strobe = (STROBE_OFFSET + PHASES - 1) % PHASES;
  int unsigned     skip_strobes = 0;
  longint unsigned extra_strobes[$];
  int unsigned     strobes_sent = 0;

  // Numbering state, updated at each rising edge for the cycle that starts there
  longint unsigned cycle = 0;
  longint          crossing = -1;
  int unsigned     phase = (PHASES - STROBE_OFFSET % PHASES) % PHASES;
  bit              started = 1'b0;
  bit [TB_RESET_DELAY-1:0] reset_stages = '0;

  initial begin
    o_clk = 1'b0;
    o_bx_strobe = 1'b0;
    o_cycle = 0;
    o_crossing = -1;
    o_phase = phase;
    forever begin
      #(HALF_PERIOD_PS);
      o_clk = ~o_clk;
    end
  end

  // Strobes from the next cycle on fall on cycles with cycle mod 9 = offset
  task automatic set_strobe_offset(input int unsigned offset);
    to_next_strobe = (offset % PHASES + PHASES - 1 - int'(cycle % longint'(PHASES))) % PHASES;
  endtask

  // The next regular strobe comes `cycles` later and the rhythm continues from there
  task automatic delay_strobe(input int unsigned cycles);
    to_next_strobe += cycles;
  endtask

  task automatic skip_strobe();
    skip_strobes++;
  endtask

  // One extra strobe `cycles_from_now` cycles after the current one, rhythm unchanged
  task automatic add_strobe(input int unsigned cycles_from_now);
    extra_strobes.push_back(cycle + longint'(cycles_from_now));
  endtask

  function automatic int unsigned cycles_to_next_strobe();
    return to_next_strobe + 1;
  endfunction

  // The logic runs in cycle c when i_rst_n was high in cycle
  // c - TB_RESET_DELAY. The phase counter restarts at every strobe and wraps
  // by itself after phase 8, and each phase 0 after crossing 0 starts the
  // next crossing.
  initial begin
    forever begin
      @(posedge o_clk);
      step();
    end
  end

  function automatic void step();
    bit strobe;
    bit running;

    cycle++;

    strobe = 1'b0;
    if (to_next_strobe == 0) begin
      to_next_strobe = PHASES - 1;
      if (skip_strobes != 0) begin
        skip_strobes--;
      end else begin
        strobe = 1'b1;
      end
    end else begin
      to_next_strobe--;
    end
    foreach (extra_strobes[i]) begin
      if (extra_strobes[i] == cycle) begin
        strobe = 1'b1;
      end
    end
    for (int i = extra_strobes.size() - 1; i >= 0; i--) begin
      if (extra_strobes[i] <= cycle) begin
        extra_strobes.delete(i);
      end
    end
    if (strobe) begin
      strobes_sent++;
    end

    reset_stages = {reset_stages[TB_RESET_DELAY-2:0], i_rst_n === 1'b1};
    running = reset_stages[TB_RESET_DELAY-1];

    if (strobe) begin
      phase = 0;
    end else begin
      phase = (phase + 1) % PHASES;
    end

    if (!running) begin
      started = 1'b0;
      crossing = -1;
    end else if (!started) begin
      if (strobe) begin
        started = 1'b1;
        crossing = 0;
      end
    end else if (phase == 0) begin
      crossing++;
    end

    o_bx_strobe <= strobe;
    o_cycle <= cycle;
    o_crossing <= crossing;
    o_phase <= phase;
  endfunction

endmodule
