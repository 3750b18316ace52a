// Front-end model: discriminator pulses, fine TDC conversions, injection answers and the hit list
module sgr_fe_bfm
  import sgr_tb_pkg::*;
#(
  parameter int unsigned REGION_COLS = 4,
  parameter int unsigned REGION_ROWS = 4,
  parameter int unsigned FINE_W = 4
) (
  input  logic                                 i_clk,
  input  logic                                 i_rst_n,
  input  longint unsigned                      i_cycle,
  input  longint                               i_crossing,
  input  int unsigned                          i_phase,
  output logic [REGION_COLS*REGION_ROWS*16-1:0] o_disc,
  output logic [REGION_COLS*REGION_ROWS*16-1:0] o_tdc_hit,
  output logic [REGION_COLS*REGION_ROWS*16*FINE_W-1:0] o_tdc_code,
  input  logic [REGION_COLS*REGION_ROWS*16-1:0] i_inject
);

  localparam int unsigned PIXELS = REGION_COLS * REGION_ROWS * 16;
  localparam int unsigned PHASES = 9;
  localparam int unsigned TOT_MAX = 15;

  // Never below one bit, so that a FINE_W 0 build stops on the design's range
  // checks alone
  localparam int unsigned FINE_SLICE_W = (FINE_W > 0) ? FINE_W : 1;

  // Hits of the driven conversions, in conversion order. A hit is dated one
  // cycle before its conversion pulse and carries the code driven with it.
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

  // Mask changes keyed by the first hit date they apply to, so that the hit
  // list can follow a configuration load to the cycle
  bit mask_changes[longint unsigned][int];

  // Hits whose discriminator pulse is still running, so that their ToT counts
  int open_hit[int];

  // Hits of this cycle whose pulse starts in the conversion's cycle. They
  // join open_hit after this cycle's count, because their own cycle is low.
  int starting_hit[int];

  // Last rising and falling cycle of each pixel's discriminator
  longint unsigned rose_at[int];
  longint unsigned fell_at[int];

  // Conversions still to come, keyed by cycle
  typedef struct {
    int index;
    int unsigned code;
  } conversion_t;

  conversion_t conversions[longint unsigned][$];
  conversion_t converting[$];

  // Per-edge choices of a scheduled pulse, keyed by its start cycle and pixel:
  // a code for its conversion, or no conversion at all
  int unsigned edge_code[longint unsigned][int];
  bit edge_quiet[longint unsigned][int];

  // Edges that convert in their first high cycle, as an edge inside the
  // synchronizer's setup window does, so that the hit's own cycle is low
  bit edge_early[longint unsigned][int];

  // Per mille of scheduled edges that convert early. The choice has a
  // generator of its own, so that the tests' random stream stays the same.
  int unsigned early_permille = 0;
  longint unsigned early_state = 64'hBB67_AE85_84CA_A73B;

  // Codes chosen for a pixel's next conversions, used before random ones
  int unsigned chosen_codes[int][$];

  // Random codes come from a generator of their own, so that they leave the
  // tests' random stream untouched
  longint unsigned code_state = 64'h9E37_79B9_7F4A_7C15;

  // Crossing and phase of the previous cycle, the cycle a conversion dates its hit to
  longint previous_crossing = -1;
  int unsigned previous_phase = 0;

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

  // Conversion pulses and held codes change at the same edge
  logic [PIXELS-1:0] tdc_hit_next;
  logic [PIXELS*FINE_W-1:0] tdc_code_next;
  bit tdc_changed = 1'b0;
  int pulsed[$];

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
    int unsigned code_seed;
    drive = '0;
    drive_next = '0;
    inject_answer = '0;
    o_tdc_hit = '0;
    o_tdc_code = '0;
    tdc_hit_next = '0;
    tdc_code_next = '0;
    if ($value$plusargs("seed=%d", code_seed)) begin
      set_code_seed(code_seed);
      early_state ^= longint'(code_seed) * 64'h9E37_79B9_7F4A_7C15;
      if (early_state == 0) early_state = 1;
    end
    void'($value$plusargs("early_conversion_permille=%d", early_permille));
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
    mask_changes.delete();
  endtask

  // A mask value for the hits dated to the given cycle and later
  task automatic set_mask_from(int unsigned col, int unsigned row, int unsigned pixel, bit on, longint unsigned date);
    if (date <= now_cycle)
      $fatal(1, "fe_bfm: mask change of pixel %0d of region (%0d,%0d) from cycle %0d is not in the future (now %0d)",
             pixel, col, row, date, now_cycle);
    mask_changes[date][int'(pixel_index(col, row, pixel))] = on;
  endtask

  // Fine TDC codes. Every leading edge that the model drives, a scheduled
  // pulse or an injection answer, gets a conversion pulse one cycle after
  // its first high cycle, or in it when the edge converts early. Its code
  // is, in order of preference: the code given with the pulse, the next
  // code queued for the pixel with queue_code, or a random one from the
  // seed. A code stays on o_tdc_code until the pixel's next conversion.
  task automatic set_code_seed(longint unsigned seed);
    code_state = seed * 64'h9E37_79B9_7F4A_7C15 + 64'h6A09_E667_F3BC_C909;
    if (code_state == 0) code_state = 1;
  endtask

  task automatic queue_code(int unsigned col, int unsigned row, int unsigned pixel, int unsigned code);
    chosen_codes[int'(pixel_index(col, row, pixel))].push_back(code);
  endtask

  function automatic int unsigned random_code();
    code_state ^= code_state << 13;
    code_state ^= code_state >> 7;
    code_state ^= code_state << 17;
    return int'(code_state >> 32) & ((1 << FINE_W) - 1);
  endfunction

  function automatic int unsigned next_code(int index);
    if (chosen_codes.exists(index) && chosen_codes[index].size() != 0) return chosen_codes[index].pop_front();
    return random_code();
  endfunction

  function automatic bit random_early();
    if (early_permille == 0) return 1'b0;
    early_state ^= early_state << 13;
    early_state ^= early_state >> 7;
    early_state ^= early_state << 17;
    return (early_state >> 32) % 1000 < early_permille;
  endfunction

  // Directed conversions. A conversion pulse in cycle c on its own, with or
  // without a discriminator pulse around it, makes a hit of cycle c - 1
  // under the usual rules (one per pixel and crossing, masks, never in
  // crossing 0). A negative code picks one as for an edge.
  task automatic convert_at_cycle(int unsigned index, longint unsigned cycle, int code = -1);
    /*verilator no_inline_task*/
    conversion_t conversion;
    if (cycle <= now_cycle || cycle <= prepared_cycle)
      $fatal(1, "fe_bfm: conversion on pixel %0d at cycle %0d is not in the future (now %0d, prepared up to %0d)",
             index, cycle, now_cycle, prepared_cycle);
    conversion.index = int'(index);
    conversion.code = (code < 0) ? next_code(int'(index)) : int'(code);
    conversions[cycle].push_back(conversion);
    if (cycle > last_edge_cycle) last_edge_cycle = cycle;
  endtask

  task automatic convert(int unsigned col, int unsigned row, int unsigned pixel, longint crossing, int unsigned phase,
                         int code = -1);
    /*verilator no_inline_task*/
    convert_at_cycle(pixel_index(col, row, pixel), cycle_of(crossing, phase), code);
  endtask

  // Pulse whose leading edge gets a given code, or with quiet set no
  // conversion. With early set the conversion comes in the first high cycle.
  task automatic pulse_with_code(int unsigned index, longint unsigned start, int unsigned length, int code = -1,
                                 bit quiet = 1'b0, bit early = 1'b0);
    /*verilator no_inline_task*/
    pulse_at_cycle(index, start, length);
    if (length == 0) return;
    if (quiet) edge_quiet[start][int'(index)] = 1'b1;
    else if (code >= 0) edge_code[start][int'(index)] = int'(code);
    if (early) edge_early[start][int'(index)] = 1'b1;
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

  // Pixel clusters at any position of the matrix, in pixel coordinates
  // (x = 4 col + p mod 4, y = 4 row + p div 4), so that they can cross region
  // boundaries. Pixels that fall outside the matrix are left out.
  localparam int unsigned SHAPE_PIXELS = 9;

  task automatic drive_pixel(int x, int y, longint crossing, int unsigned phase, int unsigned length);
    /*verilator no_inline_task*/
    if (x < 0 || y < 0 || x >= int'(REGION_COLS * 4) || y >= int'(REGION_ROWS * 4)) return;
    drive_pulse(x / 4, y / 4, 4 * (y % 4) + x % 4, crossing, phase, length);
  endtask

  // A block of width x height pixels from (x, y), at most SHAPE_PIXELS of
  // them. Pixel k of the block is (x + k mod width, y + k div width) and has
  // its own phase and pulse length. A 2 x 2 or 3 x 3 block, or a line of up
  // to eight pixels along a row (height 1) or a column (width 1).
  task automatic drive_block(int x, int y, int unsigned width, int unsigned height, longint crossing,
                             int unsigned phase[SHAPE_PIXELS], int unsigned length[SHAPE_PIXELS]);
    /*verilator no_inline_task*/
    if (width == 0 || height == 0 || width * height > SHAPE_PIXELS)
      $fatal(1, "fe_bfm: block of %0d x %0d pixels, at most %0d", width, height, SHAPE_PIXELS);
    for (int unsigned k = 0; k < width * height; k++)
      drive_pixel(x + int'(k % width), y + int'(k / width), crossing, phase[k], length[k]);
  endtask

  // Two pixels that meet only at the corner of four regions: the corner pixel
  // of region (col, row) and the diagonal one of region (col + 1, row + 1),
  // or with up set of region (col + 1, row - 1)
  task automatic drive_corner_pair(int unsigned col, int unsigned row, bit up, longint crossing,
                                   int unsigned phase[2], int unsigned length[2]);
    /*verilator no_inline_task*/
    int x = 4 * int'(col) + 3;
    int y = up ? 4 * int'(row) : 4 * int'(row) + 3;
    if (col + 1 >= REGION_COLS || (up ? row == 0 : row + 1 >= REGION_ROWS))
      $fatal(1, "fe_bfm: corner pair at region (%0d,%0d) up %0d leaves the matrix", col, row, up);
    drive_pixel(x, y, crossing, phase[0], length[0]);
    drive_pixel(x + 1, up ? y - 1 : y + 1, crossing, phase[1], length[1]);
  endtask

  task automatic clear_hits();
    hits.delete();
  endtask

  function automatic bit idle();
    return changes.size() == 0 && pixels_high == 0 && conversions.size() == 0 && converting.size() == 0 &&
        open_hit.size() == 0;
  endfunction

  function automatic bit high_at_previous(int index);
    if (pulse_count[index] != 0) return rose_at.exists(index) && rose_at[index] < now_cycle;
    return fell_at.exists(index) && fell_at[index] == now_cycle;
  endfunction

  // A leading edge in the given cycle asks for a conversion in the next one,
  // or in the same one when it converts early
  function automatic void leading_edge(int index, longint unsigned cycle, bit early = 1'b0);
    conversion_t conversion;
    rose_at[index] = cycle;
    if (edge_quiet.exists(cycle) && edge_quiet[cycle].exists(index)) return;
    conversion.index = index;
    if (edge_code.exists(cycle) && edge_code[cycle].exists(index)) conversion.code = edge_code[cycle][index];
    else conversion.code = next_code(index);
    conversions[cycle+(early ? 0 : 1)].push_back(conversion);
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

  // A conversion in the current cycle, a hit of the previous one
  function automatic void record_hit(conversion_t conversion);
    int index = conversion.index;

    // crossing 0 is never recorded, and masked pixels ignore conversions
    if (previous_crossing < 1 || masked[index]) return;

    // at most one hit per pixel and crossing, and the later conversion's code is dropped
    if (hit_crossing[index] == previous_crossing) return;
    hit_crossing[index] = previous_crossing;
    crossings_recorded = 1'b1;
    begin
      tb_hit_t hit;
      hit.col = index / 16 / REGION_ROWS;
      hit.row = (index / 16) % REGION_ROWS;
      hit.pixel = index % 16;
      hit.crossing = longint'(previous_crossing);
      hit.phase = previous_phase;
      hit.tot = 0;
      hit.cycle = now_cycle - 1;
      hit.code = conversion.code & ((1 << FINE_W) - 1);
      hit.late_pulse = !high_at_previous(index) && pulse_count[index] != 0;
      hits.push_back(hit);

      // The ToT counts in the pulse that holds the hit's cycle or, when the
      // pixel is low there, in the pulse that starts in this cycle
      if (high_at_previous(index)) open_hit[index] = hits.size() - 1;
      else begin
        if (open_hit.exists(index)) open_hit.delete(index);
        if (hit.late_pulse) starting_hit[index] = hits.size() - 1;
      end
    end
  endfunction

  // Edges of the next cycle, rising first so that back-to-back pulses merge
  always @(negedge i_clk) begin
    longint unsigned next_cycle;
    next_cycle = i_cycle + 1;
    prepared_cycle = next_cycle;
    if (changes.exists(next_cycle)) begin
      foreach (changes[next_cycle][n]) begin
        if (changes[next_cycle][n] > 0 && count_up(changes[next_cycle][n] - 1)) begin
          automatic int index = changes[next_cycle][n] - 1;
          automatic bit early = edge_early.exists(next_cycle) && edge_early[next_cycle].exists(index);
          leading_edge(index, next_cycle, early || random_early());
        end
      end
      foreach (changes[next_cycle][n]) begin
        if (changes[next_cycle][n] < 0 && count_down(-changes[next_cycle][n] - 1))
          fell_at[-changes[next_cycle][n]-1] = next_cycle;
      end
      changes.delete(next_cycle);
    end
    if (edge_code.exists(next_cycle)) edge_code.delete(next_cycle);
    if (edge_quiet.exists(next_cycle)) edge_quiet.delete(next_cycle);
    if (edge_early.exists(next_cycle)) edge_early.delete(next_cycle);

    // conversion pulses last one cycle, codes are held
    foreach (pulsed[n]) tdc_hit_next[pulsed[n]] = 1'b0;
    if (pulsed.size() != 0) tdc_changed = 1'b1;
    pulsed.delete();
    // Two conversions of one pixel in a cycle are one pulse with the code
    // driven last, so only that one goes on to the hit list
    if (conversions.exists(next_cycle)) begin
      foreach (conversions[next_cycle][n]) begin
        automatic int index = conversions[next_cycle][n].index;
        automatic int earlier = -1;
        foreach (converting[k]) if (converting[k].index == index) earlier = k;
        tdc_hit_next[index] = 1'b1;
        tdc_code_next[FINE_SLICE_W*index+:FINE_SLICE_W] =
            FINE_SLICE_W'(conversions[next_cycle][n].code);
        if (earlier >= 0) converting.delete(earlier);
        else pulsed.push_back(index);
        converting.push_back(conversions[next_cycle][n]);
      end
      tdc_changed = 1'b1;
      conversions.delete(next_cycle);
    end
  end

  always @(posedge i_clk) begin
    if (drive_changed) begin
      drive <= drive_next;
      drive_changed = 1'b0;
    end
    if (tdc_changed) begin
      o_tdc_hit <= tdc_hit_next;
      o_tdc_code <= tdc_code_next;
      tdc_changed = 1'b0;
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

              // a pulse that ends in this cycle keeps the pixel high, so its hit goes on
              if (count_up(index)) begin
                if (fell_at.exists(index) && fell_at[index] == now_cycle) fell_at.delete(index);
                else leading_edge(index, now_cycle);
              end
              changes[now_cycle+((inject_length == 0) ? 1 : inject_length)].push_back(-(index + 1));
            end
          end
        end
      end
    end

    // masks in force for the hits dated to the previous cycle
    if (mask_changes.size() != 0) begin
      automatic longint unsigned due[$];
      foreach (mask_changes[date]) if (date < now_cycle) due.push_back(date);
      foreach (due[n]) begin
        foreach (mask_changes[due[n]][index]) masked[index] = mask_changes[due[n]][index];
        mask_changes.delete(due[n]);
      end
    end

    // Conversions of this cycle are hits of the previous one
    foreach (converting[n]) record_hit(converting[n]);
    converting.delete();

    // ToT counts the phase-0 cycles of the previous cycle's open hits, and a
    // hit closes with its discriminator pulse
    begin
      automatic int closed[$];
      foreach (open_hit[index]) begin
        if (previous_phase == 0 && previous_crossing >= 0 && hits[open_hit[index]].tot < TOT_MAX)
          hits[open_hit[index]].tot++;
        if (pulse_count[index] == 0) closed.push_back(index);
      end
      foreach (closed[n]) open_hit.delete(closed[n]);
      foreach (starting_hit[index]) open_hit[index] = starting_hit[index];
      starting_hit.delete();
    end

    previous_crossing = now_crossing;
    previous_phase = now_phase;
  end

endmodule
