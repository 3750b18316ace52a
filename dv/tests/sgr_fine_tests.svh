// Fine-time tests, included in tb_top after the calibration tests

localparam int unsigned TOT_LIMIT = 15;
localparam int unsigned REGION_PIXELS = 16;
localparam bit [4:0] ADDR_CTRL = 5'h02;
localparam int unsigned FINE_BIT = 5;

// Every event of the epoch carries the flag of a mode that did not change
task automatic check_fine_flags(bit want);
  for (int n = epoch_first_event; n < u_rx.events.size(); n++)
    if (u_rx.events[n].fine != want)
      fail($sformatf("event %0d (count %0d) received in cycle %0d expected fine flag %0d, seen %0d",
                     n - epoch_first_event, u_rx.events[n].count, u_rx.events[n].header_cycle, want,
                     u_rx.events[n].fine));
endtask

// ==== Mode changes ====

// A write of CTRL as the link log shows it: its value and the decode of its
// last continuation
typedef struct {
  bit [15:0] value;
  longint unsigned decode_cycle;
} ctrl_write_t;

// Writes of CTRL in the link log of this epoch. Trigger frames can sit
// between a write and its continuations.
task automatic ctrl_writes(output ctrl_write_t writes[$]);
  writes.delete();
  for (int n = epoch_first_frame; n < u_cmd.log.size(); n++) begin
    ctrl_write_t write;
    int unsigned nibbles = 0;
    if (u_cmd.log[n].kind != FR_WRREG || u_cmd.log[n].second != tb_symbol(int'(ADDR_CTRL))) continue;
    for (int k = n + 1; k < u_cmd.log.size() && nibbles < 4; k++) begin
      if (u_cmd.log[k].kind != FR_CONT) continue;
      write.value = {write.value[11:0], 4'(tb_symbol_value(u_cmd.log[k].second))};
      write.decode_cycle = u_cmd.log[k].decode_cycle;
      nibbles++;
    end
    if (nibbles == 4) writes.push_back(write);
  end
endtask

// Decode cycle of every external trigger of the epoch, in trigger order
task automatic trigger_decodes(output longint unsigned decodes[$]);
  decodes.delete();
  for (int n = epoch_first_frame; n < u_cmd.log.size(); n++) begin
    if (u_cmd.log[n].kind != FR_TRIGGER) continue;
    for (int p = 0; p < 4; p++) if (u_cmd.log[n].pattern[p]) decodes.push_back(u_cmd.log[n].decode_cycle);
  end
endtask

// The flags in event order must follow the writes. Mode m is the value of
// the m-th write (0 is the reset value). A write decoded in cycle d reaches
// the encoder in d + 2. An event whose header was received before d was
// taken before that, and an event whose trigger was decoded after d was
// decided in d + 4 or later and taken later still. Headers are taken in
// event order, so the mode of successive events never goes back to an
// earlier write.

task automatic check_fine_order();
  ctrl_write_t writes[$];
  longint unsigned decodes[$];
  bit modes[$];
  int unsigned current = 0;
  int unsigned switches = 0;
  ctrl_writes(writes);
  trigger_decodes(decodes);
  modes.push_back(1'b0);
  foreach (writes[w]) modes.push_back(writes[w].value[FINE_BIT]);
  if (decodes.size() != u_rx.events.size() - epoch_first_event)
    fail($sformatf("expected one event for each of %0d triggers, received %0d", decodes.size(),
                   u_rx.events.size() - epoch_first_event));
  for (int n = epoch_first_event; n < u_rx.events.size(); n++) begin
    tb_event_t got = u_rx.events[n];
    int k = n - epoch_first_event;
    int unsigned earliest = 0;
    int unsigned latest = 0;
    int unsigned chosen;
    foreach (writes[w]) begin
      if (writes[w].decode_cycle < decodes[k]) earliest = w + 1;
      if (writes[w].decode_cycle < got.header_cycle) latest = w + 1;
    end
    chosen = (current > earliest) ? current : earliest;
    while (chosen <= latest && modes[chosen] != got.fine) chosen++;
    if (chosen > latest)
      fail($sformatf("event %0d (count %0d, trigger decoded in cycle %0d, header received in cycle %0d) has fine flag %0d, which no write from %0d to %0d in force gives",
                     k, got.count, decodes[k], got.header_cycle, got.fine, (current > earliest) ? current : earliest,
                     latest));
    if (chosen != current && n != epoch_first_event) switches++;
    current = chosen;
  end
  $display("fine_switch: %0d writes of CTRL, %0d events, the format changed %0d times in the stream",
           writes.size(), decodes.size(), switches);
endtask

// A frame of four triggers on crossings that each carry clusters in most
// regions, so that several large events queue behind each other
task automatic queued_burst(longint t, int unsigned latency);
  for (longint s = t - latency; s < t - latency + 4; s++) begin
    wait_crossing(s - 3);
    /*verilator unroll_disable*/
    for (int unsigned region = 0; region < REGION_COLS * REGION_ROWS; region++)
      if ($urandom_range(3) != 0) rate_cluster(region / REGION_ROWS, region % REGION_ROWS, s);
  end
  for (longint n = 0; n < 4; n++) u_cmd.trigger_at(longint'(t + n), tag_for(t + n));
endtask

// CTRL bit 5 toggled several times while traffic runs. Half of the writes
// start a frame ahead of a burst of four large events, so that they arrive
// while those events are queued and in flight, and the others land at random
// points of the traffic.
task automatic test_fine_switch();
  int unsigned latency = (MAX_LATENCY < 100) ? MAX_LATENCY : 100;
  int unsigned rounds = 8;
  longint start;
  bit mode = 1'b0;
  void'($value$plusargs("rounds=%d", rounds));
  void'($value$plusargs("latency=%d", latency));
  setup = $sformatf("%s latency %0d", setup, latency);
  chip_reset();
  lock_link();
  set_latency(latency);
  start = crossing + 8;
  fork
    random_traffic(start, start + 300 * rounds + 100, latency, 10, 50, 10);
    begin
      for (int round = 0; round < int'(rounds); round++) begin
        longint t = u_cmd.frame_crossing_of(start + 300 * round + latency + 40);
        mode = !mode;
        if (round % 2 == 0) begin
          queued_burst(t, latency);
          wait_crossing(t - 16);
          write_reg(ADDR_CTRL, 16'(N_LANES - 1) | (16'(mode) << FINE_BIT));
        end else begin
          wait_crossing(t + $urandom_range(0, 60));
          write_reg(ADDR_CTRL, 16'(N_LANES - 1) | (16'(mode) << FINE_BIT));
        end
      end
    end
  join
  wait_crossing(start + 300 * rounds + 100 + latency + 20);
  read_reg(ADDR_CTRL);
  read_counters();
  drain();
  check_epoch();
  check_fine_order();
  check_link_clean();
endtask

// ==== Hit timing ====

// A directed case: a discriminator waveform and conversions on one pixel,
// with the hits that the specification makes of them
typedef struct {
  string name;
  int unsigned col;
  int unsigned row;
  int unsigned pixel;
  longint unsigned disc_start[$];
  int unsigned disc_length[$];
  bit disc_converts[$];
  bit disc_early[$];
  longint unsigned conversion_cycle[$];
  int unsigned conversion_code[$];
  longint unsigned mask_from[$];
  bit mask_on[$];
} timing_case_t;

typedef struct {
  string name;
  int unsigned col;
  int unsigned row;
  int unsigned pixel;
  longint crossing;
  int unsigned phase;
  int unsigned tot;
  int unsigned code;
} timing_hit_t;

timing_case_t timing_cases[$];
longint timing_crossing;

localparam int unsigned ROUND_CROSSINGS = 24;
localparam int unsigned TRIGGERED_CROSSINGS = 8;

function automatic int unsigned code_mask();
  return (1 << FINE_W) - 1;
endfunction

function automatic int unsigned pick_code();
  return $urandom_range(code_mask());
endfunction

// Crossing and phase of a port cycle of this epoch, with a regular strobe
function automatic longint crossing_of_cycle(longint unsigned at);
  return (longint'(at) - longint'(epoch_crossing0_cycle)) / 9;
endfunction

function automatic int unsigned phase_of_cycle(longint unsigned at);
  return int'((longint'(at) - longint'(epoch_crossing0_cycle)) % 9);
endfunction

// Mask of a case's pixel for hits dated to cycle e. A mask entry holds from
// its first date until the next entry.
function automatic bit masked_at(timing_case_t tc, longint unsigned e);
  bit on = 1'b0;
  foreach (tc.mask_from[k]) if (tc.mask_from[k] <= e) on = tc.mask_on[k];
  return on;
endfunction

// Hits of a case by the rules of Hit timing. A conversion in cycle c is a
// hit of cycle e = c - 1 unless the pixel is masked for e or already has a
// hit in the crossing of e. A masked conversion is no hit, so it neither
// takes the crossing nor ends a count. The ToT counts the phase-0 cycles from
// e to the end of the discriminator run that holds e, or that starts in e + 1
// when e is low, up to the next hit's e.
function automatic void expected_hits(timing_case_t tc, ref timing_hit_t hits[$]);
  longint unsigned conversions[$];
  int unsigned codes[$];
  longint unsigned dates[$];
  int unsigned date_codes[$];
  longint last_crossing = -1;
  bit high[longint unsigned];

  foreach (tc.disc_start[n]) begin
    for (longint unsigned c = tc.disc_start[n]; c < tc.disc_start[n] + tc.disc_length[n]; c++) high[c] = 1'b1;
    if (tc.disc_converts[n]) begin
      conversions.push_back(tc.disc_start[n] + (tc.disc_early[n] ? 0 : 1));
      codes.push_back(tc.conversion_code[n]);
    end
  end
  foreach (tc.conversion_cycle[n]) begin
    conversions.push_back(tc.conversion_cycle[n]);
    codes.push_back(tc.conversion_code[tc.disc_start.size()+n]);
  end

  // conversions in cycle order
  for (int i = 0; i < conversions.size(); i++) begin
    for (int j = i + 1; j < conversions.size(); j++) begin
      if (conversions[j] < conversions[i]) begin
        longint unsigned cycle_swap = conversions[i];
        int unsigned code_swap = codes[i];
        conversions[i] = conversions[j];
        codes[i] = codes[j];
        conversions[j] = cycle_swap;
        codes[j] = code_swap;
      end
    end
  end

  foreach (conversions[n]) begin
    longint unsigned e = conversions[n] - 1;
    if (masked_at(tc, e)) continue;
    if (crossing_of_cycle(e) == last_crossing) continue;
    last_crossing = crossing_of_cycle(e);

    // reset, crossing 0 and the cycles before it are never recorded
    if (longint'(e) < longint'(cycle_of(1, 0))) continue;
    dates.push_back(e);
    date_codes.push_back(codes[n]);
  end

  foreach (dates[n]) begin
    timing_hit_t hit;
    longint unsigned stop = (n + 1 < dates.size()) ? dates[n+1] : 64'hFFFF_FFFF_FFFF_FFFF;
    longint unsigned from = (!high.exists(dates[n]) && high.exists(dates[n] + 1)) ? dates[n] + 1 : dates[n];
    hit.name = tc.name;
    hit.col = tc.col;
    hit.row = tc.row;
    hit.pixel = tc.pixel;
    hit.crossing = crossing_of_cycle(dates[n]);
    hit.phase = phase_of_cycle(dates[n]);
    hit.code = date_codes[n] & code_mask();
    hit.tot = 0;
    for (longint unsigned c = from; c < stop && high.exists(c); c++)
      if (phase_of_cycle(c) == 0 && hit.tot < TOT_LIMIT) hit.tot++;
    hits.push_back(hit);
  end
endfunction

// Drives a case on the front-end model
task automatic drive_case(timing_case_t tc);
  int unsigned index = 16 * (tc.col * REGION_ROWS + tc.row) + tc.pixel;
  foreach (tc.disc_start[n])
    u_fe.pulse_with_code(index, tc.disc_start[n], tc.disc_length[n], int'(tc.conversion_code[n]),
                         !tc.disc_converts[n], tc.disc_early[n]);
  foreach (tc.conversion_cycle[n])
    u_fe.convert_at_cycle(index, tc.conversion_cycle[n], int'(tc.conversion_code[tc.disc_start.size()+n]));
endtask

task automatic add_pulse(ref timing_case_t tc, input longint unsigned start, input int unsigned length,
                       input bit converts = 1'b1, input bit early = 1'b0);
  tc.disc_start.push_back(start);
  tc.disc_length.push_back(length);
  tc.disc_converts.push_back(converts);
  tc.disc_early.push_back(early);
  tc.conversion_code.push_back(pick_code());
endtask

// Conversions alone are added after every pulse of the case
task automatic add_conversion(ref timing_case_t tc, input longint unsigned at);
  tc.conversion_cycle.push_back(at);
  tc.conversion_code.push_back(pick_code());
endtask

function automatic timing_case_t new_case(string name, int unsigned slot);
  timing_case_t tc;
  int unsigned region = slot % (REGION_COLS * REGION_ROWS);
  tc.name = $sformatf("crossing %0d, %s", timing_crossing, name);
  tc.col = region / REGION_ROWS;
  tc.row = region % REGION_ROWS;
  tc.pixel = $urandom_range(15);
  return tc;
endfunction

// A case whose region already holds a case of the round moves to the next
// free pixel, because the round has more cases than a small matrix has regions
function automatic timing_case_t new_free_case(string name, int unsigned slot, int unsigned round_start);
  timing_case_t tc = new_case(name, slot);
  bit taken = 1'b1;
  for (int unsigned tries = 0; tries < REGION_PIXELS && taken; tries++) begin
    taken = 1'b0;
    for (int k = round_start; k < timing_cases.size(); k++)
      if (timing_cases[k].col == tc.col && timing_cases[k].row == tc.row && timing_cases[k].pixel == tc.pixel)
        taken = 1'b1;
    if (taken) tc.pixel = (tc.pixel + 1) % REGION_PIXELS;
  end
  if (taken)
    $fatal(1, "FAIL [%s seed %0d] cycle %0d: test setup: all %0d pixels of region column %0d row %0d hold a case of this round, none is left for case '%s'",
           setup, seed, cycle, REGION_PIXELS, tc.col, tc.row, tc.name);
  return tc;
endfunction

// The cases start in crossing s, each on a pixel of its own
task automatic timing_cases_at(longint s, int unsigned first_slot, output int unsigned slots);
  int unsigned slot = first_slot;
  int unsigned round_start = timing_cases.size();
  timing_case_t tc;
  longint unsigned base = cycle_of(s, 0);
  int unsigned lengths[7] = '{1, 2, 9, 10, 18, 19, 140};
  int unsigned late_lengths[5] = '{1, 8, 9, 10, 140};
  int unsigned late_phases[3] = '{0, 4, 8};
  timing_crossing = s;
  late_phases[1] = $urandom_range(1, 7);

  // a leading edge in the last cycle of the crossing, with pulses that end
  // before, at and after the next phase-0 cycles
  foreach (lengths[k]) begin
    tc = new_case($sformatf("phase-8 edge, %0d cycles", lengths[k]), slot++);
    add_pulse(tc, base + 8, lengths[k]);
    timing_cases.push_back(tc);
  end

  // one-cycle pulses with one-cycle gaps across a crossing boundary: the
  // edge in phase 8 falls in the crossing of the edge in phase 6 and makes
  // no hit, and the edge in the next crossing's phase 1 makes one
  tc = new_case("one-cycle pulses and gaps", slot++);
  for (int k = 0; k < 4; k++) add_pulse(tc, base + 4 + 2 * k, 1);
  timing_cases.push_back(tc);

  // a one-cycle pulse in phase 7, a gap in phase 8 and a pulse from phase 0
  // of the next crossing, so the two conversions are two cycles apart
  tc = new_case("pulse in phase 7, gap, pulse in phase 0", slot++);
  add_pulse(tc, base + 7, 1);
  add_pulse(tc, base + 9, 30);
  timing_cases.push_back(tc);

  // a long pulse ended by a one-cycle gap and a new pulse in phase 8 four
  // crossings on
  tc = new_case("40-cycle pulse, gap, pulse", slot++);
  add_pulse(tc, base + 3, 40);
  add_pulse(tc, base + 44, 20);
  timing_cases.push_back(tc);

  // conversions with no discriminator pulse, the second dated to phase 8
  tc = new_case("conversion without a pulse", slot++);
  add_conversion(tc, base + 5);
  timing_cases.push_back(tc);
  tc = new_case("conversion without a pulse in phase 8", slot++);
  add_conversion(tc, base + 9);
  timing_cases.push_back(tc);

  // a pulse without a conversion makes no hit
  tc = new_case("pulse without a conversion", slot++);
  add_pulse(tc, base + 2, 30, 1'b0);
  timing_cases.push_back(tc);

  // a conversion inside a pulse that made none counts the rest of the pulse
  tc = new_case("conversion inside a quiet pulse", slot++);
  add_pulse(tc, base + 1, 50, 1'b0);
  add_conversion(tc, base + 14);
  timing_cases.push_back(tc);

  // a second conversion in the crossing of the first is ignored with its code
  tc = new_case("second conversion in the crossing", slot++);
  add_pulse(tc, base + 1, 25);
  add_conversion(tc, base + 6);
  timing_cases.push_back(tc);

  // a long pulse cut short by a conversion of the same pixel two crossings on
  tc = new_case("later conversion ends the count", slot++);
  add_pulse(tc, base + 2, 60);
  add_conversion(tc, base + 21);
  timing_cases.push_back(tc);

  // Edges that convert in their first high cycle, so the pixel is low in
  // the hit's cycle e and high from e + 1. From phase 8, e + 1 is phase 0 of
  // the next crossing.
  foreach (late_phases[q]) begin
    foreach (late_lengths[k]) begin
      tc = new_free_case($sformatf("pulse from e + 1, e in cycle %0d phase %0d, %0d cycles", base + late_phases[q],
                                   late_phases[q], late_lengths[k]), slot++, round_start);
      add_pulse(tc, base + late_phases[q] + 1, late_lengths[k], 1'b1, 1'b1);
      timing_cases.push_back(tc);
    end
  end

  // a hit of the next crossing dated to e + 1 takes the pulse whole
  tc = new_free_case($sformatf("pulse from e + 1, e in cycle %0d phase 8, next crossing's hit dated to e + 1",
                               base + 8), slot++, round_start);
  add_pulse(tc, base + 9, 30, 1'b1, 1'b1);
  add_conversion(tc, base + 10);
  timing_cases.push_back(tc);

  tc = new_free_case($sformatf("pulse from e + 1, e in cycle %0d phase %0d, next crossing's hit in its phase 0",
                               base + late_phases[1], late_phases[1]), slot++, round_start);
  add_pulse(tc, base + late_phases[1] + 1, 18, 1'b1, 1'b1);
  add_conversion(tc, base + 10);
  timing_cases.push_back(tc);

  // low in e and e + 1, so a pulse from e + 2 is not the hit's
  tc = new_free_case($sformatf("low in e and e + 1, e in cycle %0d phase 3, pulse from e + 2", base + 3), slot++,
                     round_start);
  add_pulse(tc, base + 5, 20, 1'b0);
  add_conversion(tc, base + 4);
  timing_cases.push_back(tc);

  slots = slot - first_slot;
endtask

// Every expected hit with its phase, ToT and code, and no other pixel in the
// selected crossings, because the cases are the only traffic
task automatic check_timing_hits(timing_hit_t hits[$], longint first, longint last);
  bit read_out[int];
  for (int n = epoch_first_event; n < u_rx.events.size(); n++) begin
    tb_event_t got = u_rx.events[n];
    if (longint'(got.count) < first || longint'(got.count) > last) continue;
    if (got.overflow || got.dropped || got.incomplete || got.lost)
      fail($sformatf("event of crossing %0d has flags %s, but the cases must all be read out",
                     got.count, board_text.flags_text(got)));
    foreach (got.records[r]) begin
      for (int p = 0; p < 16; p++) begin
        int match = -1;
        if (!got.records[r].hitmap[p]) continue;
        foreach (hits[h])
          if (hits[h].col == got.records[r].col && hits[h].row == got.records[r].row && hits[h].pixel == p &&
              hits[h].crossing == longint'(got.count))
            match = h;
        if (match < 0)
          fail($sformatf("pixel %0d of region (%0d,%0d) read out in crossing %0d, where no case has a hit", p,
                         got.records[r].col, got.records[r].row, got.count));
        if (read_out.exists(match))
          fail($sformatf("%s: pixel %0d of region (%0d,%0d) in crossing %0d read out twice", hits[match].name, p,
                         hits[match].col, hits[match].row, hits[match].crossing));
        read_out[match] = 1'b1;
        if (got.records[r].phase[p] != hits[match].phase || got.records[r].tot[p] != hits[match].tot ||
            (got.fine && got.records[r].code[p] != TB_FINE_W_MAX'(hits[match].code)))
          fail($sformatf("%s: pixel %0d of region (%0d,%0d) in crossing %0d expected phase %0d ToT %0d code %0d, seen phase %0d ToT %0d code %0d (fine flag %0d)",
                         hits[match].name, p, hits[match].col, hits[match].row, hits[match].crossing,
                         hits[match].phase, hits[match].tot, hits[match].code, got.records[r].phase[p],
                         got.records[r].tot[p], got.records[r].code[p], got.fine));
      end
    end
  end
  foreach (hits[h])
    if (!read_out.exists(h))
      fail($sformatf("%s: hit of pixel %0d of region (%0d,%0d) in crossing %0d phase %0d not read out", hits[h].name,
                     hits[h].pixel, hits[h].col, hits[h].row, hits[h].crossing, hits[h].phase));
endtask

// The front-end model's hit list must hold exactly the hits worked out here,
// because both follow Hit timing and the model check below rests on the list
task automatic check_front_end_hits(timing_hit_t hits[$]);
  bit listed[int];
  for (int n = epoch_first_hit; n < u_fe.hits.size(); n++) begin
    tb_hit_t hit = u_fe.hits[n];
    int match = -1;
    foreach (hits[h])
      if (hits[h].col == hit.col && hits[h].row == hit.row && hits[h].pixel == hit.pixel &&
          hits[h].crossing == longint'(hit.crossing))
        match = h;
    if (match < 0)
      fail($sformatf("front-end model lists a hit of pixel %0d of region (%0d,%0d) in crossing %0d phase %0d that no case makes",
                     hit.pixel, hit.col, hit.row, hit.crossing, hit.phase));
    listed[match] = 1'b1;
    if (hit.phase != hits[match].phase || hit.tot != hits[match].tot || hit.code != hits[match].code)
      fail($sformatf("%s: front-end model lists phase %0d ToT %0d code %0d, the rules give phase %0d ToT %0d code %0d",
                     hits[match].name, hit.phase, hit.tot, hit.code, hits[match].phase, hits[match].tot,
                     hits[match].code));
  end
  foreach (hits[h])
    if (!listed.exists(h))
      fail($sformatf("%s: front-end model lists no hit of pixel %0d of region (%0d,%0d) in crossing %0d", hits[h].name,
                     hits[h].pixel, hits[h].col, hits[h].row, hits[h].crossing));
endtask

// Conversions on one pixel in every cycle from before the reset ends to four
// cycles after the logic leaves it, all of them ignored. The release comes 10
// cycles after the call, and crossing 1 starts at least TB_RESET_DELAY + 9
// cycles after the release.
localparam int unsigned RESET_CONVERSIONS = TB_RESET_DELAY + 13;

// The model settles a latency write as accepted only when every earlier
// trigger and header is 3,000 cycles old, so the write waits this long
localparam int unsigned LATENCY_WRITE_CROSSINGS = 360;

task automatic reset_timing_cases(ref timing_case_t cases[$], output longint unsigned before_reset);
  timing_case_t tc;
  tick();
  before_reset = cycle;
  timing_crossing = 0;
  tc = new_case("conversions through reset", 0);
  for (int k = 2; k < 2 + int'(RESET_CONVERSIONS); k++) add_conversion(tc, before_reset + longint'(k));
  drive_case(tc);
  cases.push_back(tc);
endtask

// Cases around the start of crossing 1, the first crossing that is recorded.
// A conversion in its first cycle is a hit of crossing 0, and one in its
// second cycle is the first hit that counts.
task automatic crossing_one_cases(ref timing_case_t cases[$]);
  timing_case_t tc;
  longint unsigned start = cycle_of(1, 0);
  timing_crossing = 1;

  tc = new_case("conversions in the first and sixth cycles of crossing 1", 1);
  add_conversion(tc, start);
  add_conversion(tc, start + 5);
  cases.push_back(tc);

  tc = new_case("pulse from phase 8 of crossing 0", 2);
  add_pulse(tc, start - 1, 30);
  cases.push_back(tc);

  tc = new_case("pulse from phase 0 of crossing 1", 3);
  add_pulse(tc, start, 30);
  cases.push_back(tc);

  foreach (cases[k]) if (k != 0) drive_case(cases[k]);
endtask

// Directed hit timing with the mode on. The reset cases run first and are
// read out by a trigger at the reset latency, when the link locks in time for
// it. Each round then places every case from crossing s on and triggers s to
// s + 7. The next round starts 24 crossings after this round's triggers,
// when its longest pulse (140 cycles) has ended and its records have been
// read out. Rounds that overlapped would stack up to eight records in a
// region and overflow four-entry buffers.
task automatic test_fine_timing();
  int unsigned latency = (MAX_LATENCY < 100) ? MAX_LATENCY : 100;
  int unsigned rounds = 4;
  timing_case_t reset_cases[$];
  timing_hit_t reset_hits[$];
  timing_hit_t hits[$];
  timing_hit_t all_hits[$];
  longint unsigned before_reset;
  longint reset_trigger;
  bit reset_read;
  longint first;
  longint last;
  void'($value$plusargs("rounds=%d", rounds));
  void'($value$plusargs("latency=%d", latency));
  setup = $sformatf("%s latency %0d", setup, latency);

  reset_timing_cases(reset_cases, before_reset);
  calib_reset();
  if (epoch_reset_cycle < before_reset + 3 ||
      epoch_reset_cycle + TB_RESET_DELAY + 4 > before_reset + 1 + RESET_CONVERSIONS)
    fail($sformatf("reset released in cycle %0d, outside the conversions of cycles %0d to %0d", epoch_reset_cycle,
                   before_reset + 2, before_reset + 1 + RESET_CONVERSIONS));
  crossing_one_cases(reset_cases);
  lock_link();
  fine_mode = 1'b1;
  set_ctrl(1'b0, 1'b0);

  // crossing 1 is selected at the reset latency
  reset_trigger = 1 + longint'(active_latency);
  reset_read = reset_trigger >= u_cmd.next_frame_crossing() + 4;
  if (reset_read) begin
    u_cmd.trigger_at(longint'(reset_trigger), tag_for(reset_trigger));
    wait_crossing(reset_trigger + LATENCY_WRITE_CROSSINGS);
  end else begin
    $display("fine_timing: the link locks after crossing %0d, too late for a trigger of crossing 1", crossing);
  end
  program_latency(latency);

  timing_cases.delete();
  first = u_cmd.frame_crossing_of(crossing + latency + 20);
  for (int round = 0; round < int'(rounds); round++) begin
    longint t = first + longint'(latency + ROUND_CROSSINGS) * round;
    longint s = t - latency;
    int unsigned slots;
    int unsigned case_start = timing_cases.size();
    wait_crossing(s - 3);
    timing_cases_at(s, $urandom_range(REGION_COLS * REGION_ROWS - 1), slots);
    for (int k = case_start; k < timing_cases.size(); k++) drive_case(timing_cases[k]);
    for (longint n = 0; n < TRIGGERED_CROSSINGS; n++) u_cmd.trigger_at(longint'(t + n), tag_for(t + n));
    last = s + TRIGGERED_CROSSINGS - 1;
  end
  wait_crossing(last + latency + 20);
  read_counters();
  drain();

  // the front end lists the reset cases' hits whether or not they are read out
  foreach (reset_cases[k]) expected_hits(reset_cases[k], reset_hits);
  if (reset_hits.size() != 2)
    fail($sformatf("the reset cases make 2 hits in crossing 1 by the rules, worked out %0d", reset_hits.size()));
  foreach (timing_cases[k]) expected_hits(timing_cases[k], hits);
  all_hits = reset_hits;
  foreach (hits[h]) all_hits.push_back(hits[h]);
  check_front_end_hits(all_hits);

  // the directed check first, because it names the case
  if (reset_read) check_timing_hits(all_hits, 1, last);
  else check_timing_hits(hits, first - latency, last);
  check_epoch();
  check_fine_flags(1'b1);
  $display("fine_timing: %0d cases, %0d hits checked, reset cases %0s", timing_cases.size() + reset_cases.size(),
           hits.size() + (reset_read ? reset_hits.size() : 0), reset_read ? "read out" : "not triggered");
  check_link_clean();
endtask

// ==== Mask loads inside a crossing ====

// A load decoded in cycle d applies to hits dated to d + 9 and later
localparam int unsigned LOAD_DATE_DELAY = 9;

// Cases of a round, the load clears the mask of the first half and sets it
// on the second, and the crossings triggered around the load
localparam int unsigned MASK_CASES = 8;
localparam int unsigned MASK_TRIGGERED = 4;

// The same masks in every region, with injection and hit-OR group unused
function automatic void mask_layout(output region_config_t layout[], input bit [15:0] mask);
  layout = new[REGION_ROWS];
  foreach (layout[y]) begin
    layout[y].mask = mask;
    layout[y].inject_enable = '0;
    layout[y].group = '0;
  end
endfunction

function automatic timing_case_t mask_case(string name, int unsigned slot, int unsigned pixel,
                                           bit masked_before, bit masked_after, longint unsigned boundary);
  timing_case_t tc = new_case(name, slot);
  tc.pixel = pixel;
  tc.mask_from.push_back(0);
  tc.mask_on.push_back(masked_before);
  tc.mask_from.push_back(boundary);
  tc.mask_on.push_back(masked_after);
  return tc;
endfunction

// One round. The old masks are loaded, the new ones written into the chains,
// and the load goes out as the next command frame, decoded in cycle d. The
// new masks apply from date d + 9, which falls in crossing X at phase q. The
// cases sit in X - 1, X and X + 1, each on its own pixel and region. Which
// of them make a hit depends on q, and expected_hits decides it from the
// rules. At q = 0 the load falls on the crossing boundary, so the cases that
// start at phase 0 of X are after the load from their first date on.
task automatic mask_round(int unsigned latency, output longint first, output longint last, output int unsigned q);
  region_config_t layout[];
  int unsigned pixels[$];
  bit [15:0] old_mask = '0;
  bit [15:0] new_mask = '0;
  int unsigned slot = $urandom_range(REGION_COLS * REGION_ROWS - 1);
  int unsigned case_start = timing_cases.size();
  longint unsigned decode;
  longint unsigned boundary;
  longint unsigned start;
  longint unsigned after_load;
  longint next;
  longint x;
  int gpulse = -1;
  timing_case_t tc;

  // pixels of the cases, in random order
  for (int p = 0; p < 16; p++) pixels.push_back(p);
  for (int k = 15; k > 0; k--) begin
    int j = $urandom_range(k);
    int unsigned swap = pixels[k];
    pixels[k] = pixels[j];
    pixels[j] = swap;
  end
  for (int k = 0; k < int'(MASK_CASES); k++) begin
    old_mask[pixels[k]] = k < int'(MASK_CASES / 2);
    new_mask[pixels[k]] = k >= int'(MASK_CASES / 2);
  end

  mask_layout(layout, old_mask);
  chain_write(0, 1'b1, layout);
  pixcfg_load();
  mask_layout(layout, new_mask);
  chain_write(0, 1'b1, layout);

  // the load in the next frame
  next = u_cmd.next_frame_crossing();
  decode = cycle_of(next + 3, u_cmd.nibble_phase) + 1;
  boundary = decode + LOAD_DATE_DELAY;
  x = crossing_of_cycle(boundary);
  q = phase_of_cycle(boundary);
  start = boundary - q;
  timing_crossing = x;

  // At q = 0 the edge at phase 0 converts in d + 10, so the later
  // conversions of its pixel start a cycle after that instead of sharing
  // its pulse.
  after_load = boundary + ((q == 0) ? 2 : 1);

  u_cmd.send_gpulse(5'b00100);
  for (int cx = 0; cx < REGION_COLS; cx++)
    for (int cy = 0; cy < REGION_ROWS; cy++)
      for (int p = 0; p < 16; p++) u_fe.set_mask_from(cx, cy, p, new_mask[p], boundary);
  pixcfg.load();

  // masked before the load, an edge at phase 0 of X and a conversion later in X
  tc = mask_case("edge in phase 0, conversion after the load clears the mask", slot++, pixels[0], 1'b1, 1'b0,
                 boundary);
  add_pulse(tc, start, 30);
  add_conversion(tc, after_load + $urandom_range(start + 9 - after_load));
  timing_cases.push_back(tc);

  // conversions exactly at the load, the mask cleared
  tc = mask_case("conversion in d + 9, the load clears the mask", slot++, pixels[1], 1'b1, 1'b0, boundary);
  add_conversion(tc, decode + 9);
  timing_cases.push_back(tc);

  tc = mask_case("edge converting in d + 10, the load clears the mask", slot++, pixels[2], 1'b1, 1'b0, boundary);
  add_pulse(tc, decode + 9, 20);
  timing_cases.push_back(tc);

  tc = mask_case("conversions in d + 9 and d + 10, the load clears the mask", slot++, pixels[3], 1'b1, 1'b0,
                 boundary);
  add_conversion(tc, decode + 9);
  add_conversion(tc, decode + 10);
  timing_cases.push_back(tc);

  // unmasked before the load, an edge at phase 0 of X and conversions later
  // in X and in X + 1
  tc = mask_case("edge in phase 0, conversions in its crossing and the next after the load sets the mask", slot++,
                 pixels[4], 1'b0, 1'b1, boundary);
  add_pulse(tc, start, 40);
  add_conversion(tc, after_load + $urandom_range(start + 9 - after_load));
  add_conversion(tc, start + 10 + $urandom_range(8));
  timing_cases.push_back(tc);

  // conversions exactly at the load, the mask set
  tc = mask_case("edge converting in d + 9, the load sets the mask", slot++, pixels[5], 1'b0, 1'b1, boundary);
  add_pulse(tc, decode + 8, 20);
  timing_cases.push_back(tc);

  tc = mask_case("edge converting in d + 10, the load sets the mask", slot++, pixels[6], 1'b0, 1'b1, boundary);
  add_pulse(tc, decode + 9, 20);
  timing_cases.push_back(tc);

  tc = mask_case("edge converting in d + 9, conversion in d + 10, the load sets the mask", slot++, pixels[7], 1'b0,
                 1'b1, boundary);
  add_pulse(tc, decode + 8, 30);
  add_conversion(tc, decode + 10);
  timing_cases.push_back(tc);

  for (int k = case_start; k < timing_cases.size(); k++) drive_case(timing_cases[k]);
  first = x - 1;
  last = x + MASK_TRIGGERED - 2;
  for (longint c = first; c <= last; c++) u_cmd.trigger_at(longint'(c + latency), tag_for(c + latency));

  // the load must have been decoded as planned
  while (crossing <= x) tick();
  for (int n = epoch_first_frame; n < u_cmd.log.size(); n++) if (u_cmd.log[n].kind == FR_GPULSE) gpulse = n;
  if (gpulse < 0 || u_cmd.log[gpulse].decode_cycle != decode)
    fail($sformatf("load planned for decode in cycle %0d, decoded in cycle %0d", decode,
                   (gpulse < 0) ? 0 : u_cmd.log[gpulse].decode_cycle));
  $display("fine_mask: load decoded in cycle %0d, new masks from cycle %0d, crossing %0d phase %0d", decode,
           boundary, x, q);
endtask

// One reset epoch of mask rounds at one nibble phase, checked on its own.
// Returns the phase of d + 9 in its rounds.
task automatic fine_mask_epoch(int unsigned nibble_phase, int unsigned rounds, int unsigned latency,
                               output int unsigned q);
  timing_hit_t hits[$];
  longint first;
  longint round_first;
  longint last;

  u_cmd.set_nibble_phase(nibble_phase);
  calib_reset();
  lock_link();
  program_latency(latency);
  fine_mode = 1'b1;
  set_ctrl(1'b0, 1'b0);

  timing_cases.delete();
  for (int round = 0; round < int'(rounds); round++) begin
    mask_round(latency, round_first, last, q);
    if (round == 0) first = round_first;
    wait_crossing(last + latency + 20);
  end
  read_counters();
  drain();

  foreach (timing_cases[k]) expected_hits(timing_cases[k], hits);
  check_front_end_hits(hits);
  check_epoch();
  check_timing_hits(hits, first, last);
  check_fine_flags(1'b1);

  // the counter replies of the model check are behind us
  reply_cursor = u_rx.services.size();
  expect_no_errors();
  $display("fine_mask: nibble phase %0d, load at phase %0d, %0d cases, %0d hits checked", nibble_phase, q,
           timing_cases.size(), hits.size());
endtask

// Directed cases of a mask load inside a crossing, with the mode on, at each
// nibble phase in its own reset epoch. The nibble phase p puts d + 9 at
// phase p + 1 mod 9, so the nine epochs meet every phase of the load, and
// +nibble_phase runs one of them. The test works out each pixel's hits from
// the rules of Hit timing and Pixel configuration and checks them in the
// received events and in the front-end model's list, and the model check
// runs as well.
task automatic test_fine_mask();
  int unsigned latency = (MAX_LATENCY < 100) ? MAX_LATENCY : 100;
  int unsigned rounds = 3;
  int unsigned first_phase = 0;
  int unsigned last_phase = PHASES - 1;
  int unsigned nibble_phase;
  bit met[PHASES] = '{default: 1'b0};
  void'($value$plusargs("rounds=%d", rounds));
  void'($value$plusargs("latency=%d", latency));
  if ($value$plusargs("nibble_phase=%d", nibble_phase)) begin
    first_phase = nibble_phase;
    last_phase = nibble_phase;
  end
  setup = $sformatf("%s latency %0d nibble phases %0d to %0d", setup, latency, first_phase, last_phase);

  for (int unsigned p = first_phase; p <= last_phase; p++) begin
    int unsigned q;
    fine_mask_epoch(p, rounds, latency, q);
    met[q] = 1'b1;
  end
  if (first_phase == 0 && last_phase == PHASES - 1)
    foreach (met[q]) if (!met[q]) fail($sformatf("no mask load met phase %0d", q));
  check_link_clean();
endtask

`SGR_TEST(fine_switch)
`SGR_TEST(fine_timing)
`SGR_TEST(fine_mask)
