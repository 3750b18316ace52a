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

  // Per-pixel state of every pixel that is high
  int pulse_count[int];
  int open_hit[int];
  longint hit_crossing[int];
  bit masked[int];

  int unsigned inject_length = 18;
  longint unsigned last_edge_cycle = 0;
  longint unsigned now_cycle = 0;
  longint now_crossing = -1;
  int unsigned now_phase = 0;

  logic [PIXELS-1:0] drive;

  assign o_disc = drive | i_inject;

  initial drive = '0;

  function automatic int unsigned pixel_index(int unsigned col, int unsigned row, int unsigned pixel);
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
    if (on) masked[index] = 1'b1;
    else if (masked.exists(index)) masked.delete(index);
  endtask

  task automatic clear_masks();
    masked.delete();
  endtask

  task automatic pulse_at_cycle(int unsigned index, longint unsigned start, int unsigned length);
    if (length == 0) return;
    if (start <= now_cycle) $fatal(1, "fe_bfm: pulse on pixel %0d at cycle %0d is not in the future (now %0d)",
                                   index, start, now_cycle);
    changes[start].push_back(int'(index) + 1);
    changes[start+length].push_back(-(int'(index) + 1));
    if (start + length > last_edge_cycle) last_edge_cycle = start + length;
  endtask

  // One pulse on one pixel from the given crossing and phase, length in cycles
  task automatic drive_pulse(int unsigned col, int unsigned row, int unsigned pixel, longint crossing,
                             int unsigned phase, int unsigned length);
    if (col >= REGION_COLS || row >= REGION_ROWS || pixel >= 16 || phase >= PHASES)
      $fatal(1, "fe_bfm: bad pulse col %0d row %0d pixel %0d phase %0d", col, row, pixel, phase);
    pulse_at_cycle(pixel_index(col, row, pixel), cycle_of(crossing, phase), length);
  endtask

  // A cluster: one pulse per set bit of the hitmap, each with its own phase and length
  task automatic drive_cluster(int unsigned col, int unsigned row, bit [15:0] hitmap, longint crossing,
                               int unsigned phase[16], int unsigned length[16]);
    for (int p = 0; p < 16; p++) if (hitmap[p]) drive_pulse(col, row, p, crossing, phase[p], length[p]);
  endtask

  task automatic clear_hits();
    hits.delete();
  endtask

  function automatic bit idle();
    return changes.size() == 0 && pulse_count.size() == 0;
  endfunction

  // Pixel edges
  function automatic void raise(int index);
    if (!pulse_count.exists(index)) pulse_count[index] = 0;
    pulse_count[index]++;
    if (pulse_count[index] != 1) return;
    drive[index] = 1'b1;
    // crossing 0 is never recorded
    if (now_crossing < 1 || masked.exists(index)) return;

    // at most one hit per pixel and crossing, and a second pulse adds no ToT
    if (hit_crossing.exists(index) && hit_crossing[index] == now_crossing) return;
    hit_crossing[index] = now_crossing;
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

  function automatic void lower(int index);
    if (!pulse_count.exists(index) || pulse_count[index] == 0)
      $fatal(1, "fe_bfm: pulse count underflow on pixel %0d at cycle %0d", index, now_cycle);
    pulse_count[index]--;
    if (pulse_count[index] != 0) return;
    pulse_count.delete(index);
    drive[index] = 1'b0;
    if (open_hit.exists(index)) open_hit.delete(index);
  endfunction

  // Per cycle, just after the edge that starts it
  always @(posedge i_clk) begin
    #1;
    now_cycle = i_cycle;
    now_crossing = i_crossing;
    now_phase = i_phase;

    if (now_crossing < 0 && hit_crossing.size() != 0) hit_crossing.delete();

    // injection answers
    if (|i_inject) begin
      for (int unsigned word = 0; word < PIXELS / 16; word++) begin
        if (i_inject[16*word+:16] != 16'd0) begin
          for (int unsigned p = 0; p < 16; p++) begin
            if (i_inject[16*word+p]) begin
              automatic int index = int'(16 * word + p);
              raise(index);
              changes[now_cycle+((inject_length == 0) ? 1 : inject_length)].push_back(-(index + 1));
            end
          end
        end
      end
    end

    // scheduled edges, rising first so that back-to-back pulses merge
    if (changes.exists(now_cycle)) begin
      foreach (changes[now_cycle][n]) if (changes[now_cycle][n] > 0) raise(changes[now_cycle][n] - 1);
      foreach (changes[now_cycle][n]) if (changes[now_cycle][n] < 0) lower(-changes[now_cycle][n] - 1);
      changes.delete(now_cycle);
    end

    // ToT counts phase-0 cycles while high
    if (now_phase == 0 && now_crossing >= 0) begin
      foreach (open_hit[index]) begin
        if (hits[open_hit[index]].tot < TOT_MAX) hits[open_hit[index]].tot++;
      end
    end
  end

endmodule
