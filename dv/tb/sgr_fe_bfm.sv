// Front-end model: discriminator pulses, injection answers and the hit list
module sgr_fe_bfm
  import sgr_tb_pkg::*;
#(
  parameter int unsigned REGION_COLS = 4,
  parameter int unsigned REGION_ROWS = 4
) (
  input  logic                                 i_clk,
  input  logic                                 i_rst_n,
  input  longint unsigned                      i_cycle,
  input  longint                               i_crossing,
  input  int unsigned                          i_phase,
  output logic [REGION_COLS*REGION_ROWS*16-1:0] o_disc,
  input  logic [REGION_COLS*REGION_ROWS*16-1:0] i_inject
);

  localparam int unsigned PIXELS = REGION_COLS * REGION_ROWS * 16;
  localparam int unsigned PHASES = 9;
  localparam int unsigned TOT_MAX = 15;

  // Hits of the driven waveform, in leading-edge order
  tb_hit_t hits[$];

  // Pulse edges still to come, keyed by cycle. A positive entry p+1 raises
  // pixel p, a negative one lowers it.
  int changes[longint unsigned][$];

  // Per-pixel state. A hit crossing of -1 means none since reset.
  int unsigned pulse_count[PIXELS] = '{default: 0};
  int unsigned pixels_high = 0;
  longint hit_crossing[PIXELS] = '{default: -1};
  bit crossings_recorded = 1'b0;
  bit masked[PIXELS] = '{default: 1'b0};

  // Hits whose pixel is still high
  int open_hit[int];

  // Edges of the coming cycle, counted at the falling clock edge and
  // recorded as hits once that cycle's crossing and phase are known
  int rising[$];
  int falling[$];
  longint unsigned prepared_cycle = 1;

  int unsigned inject_length = 18;
  longint unsigned last_edge_cycle = 0;
  longint unsigned now_cycle = 0;
  longint now_crossing = -1;
  int unsigned now_phase = 0;

  // Pulses change only at the rising clock edge, together with the
  // design's registers. Every column of a hierarchical build is evaluated
  // again whenever i_disc changes.
  logic [PIXELS-1:0] drive;
  logic [PIXELS-1:0] drive_next;
  bit drive_changed = 1'b0;

  // An injected pixel fires in the cycle of its o_inject pulse, and its
  // pulse count holds it from the next cycle on. The answer is taken on the
  // edges of o_inject rather than by an assignment, because Verilator sees
  // a combinational loop through the columns in an assignment and then
  // evaluates every column twice more for each change of i_disc. A pulse
  // must therefore return to zero before the next one, which is checked.
  logic [PIXELS-1:0] inject_answer;
  logic inject_any;

  assign inject_any = |i_inject;
  assign o_disc = drive | inject_answer;

  always @(posedge inject_any or negedge inject_any) inject_answer = i_inject;

  initial begin
    drive = '0;
    drive_next = '0;
    inject_answer = '0;
  end

  function automatic int unsigned pixel_index(int unsigned col, int unsigned row, int unsigned pixel);
    /*verilator no_inline_task*/
    return 16 * (col * REGION_ROWS + row) + pixel;
  endfunction

  // Cycle of a crossing and phase, assuming a regular strobe from now on
  function automatic longint unsigned cycle_of(longint crossing, int unsigned phase);
    return longint'(now_cycle) + (crossing - now_crossing) * PHASES + longint'(phase) - longint'(now_phase);
  endfunction

  // Stimulus
  task automatic set_inject_length(int unsigned length);
    inject_length = length;
  endtask

  task automatic set_mask(int unsigned col, int unsigned row, int unsigned pixel, bit on);
    int unsigned index = pixel_index(col, row, pixel);
    masked[index] = on;
  endtask

  task automatic clear_masks();
    masked = '{default: 1'b0};
  endtask

  task automatic pulse_at_cycle(int unsigned index, longint unsigned start, int unsigned length);
    /*verilator no_inline_task*/
    if (length == 0) return;
    if (start <= now_cycle || start <= prepared_cycle)
      $fatal(1, "fe_bfm: pulse on pixel %0d at cycle %0d is not in the future (now %0d, prepared up to %0d)", index,
             start, now_cycle, prepared_cycle);
    changes[start].push_back(int'(index) + 1);
    changes[start+length].push_back(-(int'(index) + 1));
    if (start + length > last_edge_cycle) last_edge_cycle = start + length;
  endtask

  // One pulse on one pixel from the given crossing and phase, length in cycles
  task automatic drive_pulse(int unsigned col, int unsigned row, int unsigned pixel, longint crossing,
                             int unsigned phase, int unsigned length);
    /*verilator no_inline_task*/
    if (col >= REGION_COLS || row >= REGION_ROWS || pixel >= 16 || phase >= PHASES)
      $fatal(1, "fe_bfm: bad pulse col %0d row %0d pixel %0d phase %0d", col, row, pixel, phase);
    pulse_at_cycle(pixel_index(col, row, pixel), cycle_of(crossing, phase), length);
  endtask

  // A cluster: one pulse per set bit of the hitmap, each with its own phase and length
  task automatic drive_cluster(int unsigned col, int unsigned row, bit [15:0] hitmap, longint crossing,
                               int unsigned phase[16], int unsigned length[16]);
    /*verilator no_inline_task*/
    for (int p = 0; p < 16; p++) if (hitmap[p]) drive_pulse(col, row, p, crossing, phase[p], length[p]);
  endtask

  task automatic clear_hits();
    hits.delete();
  endtask

  function automatic bit idle();
    return changes.size() == 0 && pixels_high == 0;
  endfunction

  // Pulse counts, so that overlapping pulses on one pixel are one pulse
  function automatic bit count_up(int index);
    pulse_count[index]++;
    if (pulse_count[index] != 1) return 1'b0;
    pixels_high++;
    drive_next[index] = 1'b1;
    drive_changed = 1'b1;
    return 1'b1;
  endfunction

  function automatic bit count_down(int index);
    if (pulse_count[index] == 0)
      $fatal(1, "fe_bfm: pulse count underflow on pixel %0d at cycle %0d", index, now_cycle);
    pulse_count[index]--;
    if (pulse_count[index] != 0) return 1'b0;
    pixels_high--;
    drive_next[index] = 1'b0;
    drive_changed = 1'b1;
    return 1'b1;
  endfunction

  // A leading edge in the current cycle
  function automatic void record_hit(int index);
    // crossing 0 is never recorded
    if (now_crossing < 1 || masked[index]) return;

    // at most one hit per pixel and crossing, and a second pulse adds no ToT
    if (hit_crossing[index] == now_crossing) return;
    hit_crossing[index] = now_crossing;
    crossings_recorded = 1'b1;
    begin
      tb_hit_t hit;
      hit.col = index / 16 / REGION_ROWS;
      hit.row = (index / 16) % REGION_ROWS;
      hit.pixel = index % 16;
      hit.crossing = longint'(now_crossing);
      hit.phase = now_phase;
      hit.tot = 0;
      hit.cycle = now_cycle;
      hits.push_back(hit);
      open_hit[index] = hits.size() - 1;
    end
  endfunction

  function automatic void end_hit(int index);
    if (open_hit.exists(index)) open_hit.delete(index);
  endfunction

  // Edges of the next cycle, rising first so that back-to-back pulses merge
  always @(negedge i_clk) begin
    longint unsigned next_cycle;
    next_cycle = i_cycle + 1;
    prepared_cycle = next_cycle;
    if (changes.exists(next_cycle)) begin
      foreach (changes[next_cycle][n]) begin
        if (changes[next_cycle][n] > 0 && count_up(changes[next_cycle][n] - 1))
          rising.push_back(changes[next_cycle][n] - 1);
      end
      foreach (changes[next_cycle][n]) begin
        if (changes[next_cycle][n] < 0 && count_down(-changes[next_cycle][n] - 1))
          falling.push_back(-changes[next_cycle][n] - 1);
      end
      changes.delete(next_cycle);
    end
  end

  always @(posedge i_clk) begin
    if (drive_changed) begin
      drive <= drive_next;
      drive_changed = 1'b0;
    end
  end

  // Hits and ToT, just after the edge that starts the cycle
  always @(posedge i_clk) begin
    #1;
    now_cycle = i_cycle;
    now_crossing = i_crossing;
    now_phase = i_phase;

    if (now_crossing < 0 && crossings_recorded) begin
      hit_crossing = '{default: -1};
      crossings_recorded = 1'b0;
    end

    // injection answers
    if (i_rst_n === 1'b1 && inject_answer !== i_inject)
      $fatal(1, "fe_bfm: o_inject changed at cycle %0d without returning to zero, which the model does not follow",
             now_cycle);
    // Both loops stay rolled, because unrolled they copy the body once per pixel
    if (|i_inject) begin
      /*verilator unroll_disable*/
      for (int unsigned word = 0; word < PIXELS / 16; word++) begin
        if (i_inject[16*word+:16] != 16'd0) begin
          /*verilator unroll_disable*/
          for (int unsigned p = 0; p < 16; p++) begin
            if (i_inject[16*word+p]) begin
              automatic int index = int'(16 * word + p);
              automatic int ended[$] = falling.find_first_index(x) with (x == index);

              // a pulse that ends in this cycle keeps the pixel high, so its hit goes on
              if (count_up(index)) begin
                if (ended.size() != 0) falling.delete(ended[0]);
                else record_hit(index);
              end
              changes[now_cycle+((inject_length == 0) ? 1 : inject_length)].push_back(-(index + 1));
            end
          end
        end
      end
    end

    foreach (rising[n]) record_hit(rising[n]);
    foreach (falling[n]) end_hit(falling[n]);
    rising.delete();
    falling.delete();

    // ToT counts phase-0 cycles while high
    if (now_phase == 0 && now_crossing >= 0) begin
      foreach (open_hit[index]) begin
        if (hits[open_hit[index]].tot < TOT_MAX) hits[open_hit[index]].tot++;
      end
    end
  end

endmodule
