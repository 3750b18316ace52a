// Rate and full-size tests, included in tb_top after sgr_tests.svh

localparam real CROSSING_KHZ = 40000.0;
localparam int unsigned RATE_CLUSTER_PPM = 8000;
localparam int unsigned RATE_TRIGGER_KHZ = 3000;
localparam int unsigned RATE_LATENCY = 400;

// The customer's acceptance figure, hits read out per thousand hits in triggered crossings
localparam int unsigned RATE_READOUT_PER_MILLE = 999;

// Gap to the next event of a Bernoulli stream, the discrete form of an
// exponential gap. The mean is 1 / probability.
function automatic longint geometric_gap(real probability);
  real uniform = (real'($urandom) + 1.0) / 4294967297.0;
  if (probability >= 1.0) return 1;
  return 1 + longint'($floor($ln(uniform) / $ln(1.0 - probability)));
endfunction

// A cluster of the rate test inside one region: a seed pixel and each other
// pixel of its 2 x 2 block with probability one half, one phase for the
// cluster and a pulse of exactly nine cycles per ToT count
task automatic rate_cluster(int unsigned col, int unsigned row, longint at);
  int unsigned top_row = $urandom_range(2);
  int unsigned left_col = $urandom_range(2);
  int unsigned seed_pixel = $urandom_range(3);
  int unsigned cluster_phase = $urandom_range(8);
  for (int unsigned k = 0; k < 4; k++) begin
    if (k == seed_pixel || $urandom_range(1) == 1)
      u_fe.drive_pulse(col, row, 4 * (top_row + k / 2) + left_col + k % 2, at, cluster_phase,
                       9 * $urandom_range(1, 15));
  end
endtask

// Rate traffic over [first, last): clusters in each region with the given
// probability per crossing, and triggers selecting crossings from
// first_selected on at exponential gaps until `triggers` have been sent
longint rate_selected[$];
longint rate_next_cluster;

task automatic rate_traffic(longint first, longint last, longint first_selected, int unsigned latency,
                            real cluster_probability, real trigger_probability, int unsigned triggers);
  longint regions = longint'(REGION_COLS * REGION_ROWS);
  longint next_selected = first_selected;
  rate_next_cluster = first * regions + geometric_gap(cluster_probability) - 1;
  for (longint c = first; c < last; c++) begin
    wait_crossing(c - 3);

    // clusters
    while (rate_next_cluster < (c + 1) * regions) begin
      int unsigned region = int'(rate_next_cluster % regions);
      rate_cluster(region / REGION_ROWS, region % REGION_ROWS, c);
      rate_next_cluster += geometric_gap(cluster_probability);
    end

    // triggers
    if (c == next_selected && rate_selected.size() < triggers) begin
      trigger(c + latency);
      rate_selected.push_back(c);
      next_selected += geometric_gap(trigger_probability);
    end
  end
endtask

// Wait for one event per trigger sent, without running the model. A lost
// trigger leaves the count short, and the model check that follows reports it.
task automatic rate_drain(int unsigned events, int unsigned replies, int unsigned timeout_cycles = 400000);
  longint unsigned start = cycle;
  u_cmd.wait_idle();
  while (!u_fe.idle()) tick(9);
  forever begin
    int unsigned received = 0;
    for (int n = epoch_first_service; n < u_rx.services.size(); n++) if (u_rx.services[n].is_reply) received++;
    if (u_rx.events.size() - epoch_first_event >= events && received >= replies) break;
    if (cycle - start > timeout_cycles) begin
      $display("rate: %0d of %0d events and %0d of %0d replies received after %0d cycles", u_rx.events.size() -
               epoch_first_event, events, received, replies, timeout_cycles);
      break;
    end
    tick(500);
  end
  tick(3000);
  u_rx.flush_open_event();
endtask

// Figures of a rate run, read from the hits driven and the events received
int unsigned rate_hits_selected;
int unsigned rate_hits_read;
int unsigned rate_dropped;
int unsigned rate_lost;
int unsigned rate_incomplete;
int unsigned rate_overflow_events;
int unsigned rate_truncated;

function automatic int unsigned popcount16(bit [15:0] value);
  int unsigned count = 0;
  for (int p = 0; p < 16; p++) count += value[p];
  return count;
endfunction

// Peak number of intervals open at once, from sorted start and end cycles
function automatic int unsigned peak_open(longint unsigned starts[$], longint unsigned ends[$]);
  int unsigned open_now = 0;
  int unsigned peak = 0;
  int e = 0;
  starts.sort();
  ends.sort();
  foreach (starts[s]) begin
    while (e < ends.size() && ends[e] <= starts[s]) begin
      open_now--;
      e++;
    end
    open_now++;
    if (open_now > peak) peak = open_now;
  end
  return peak;
endfunction

function automatic bit [15:0] last_reply(bit [4:0] addr);
  bit [15:0] value = 0;
  for (int n = epoch_first_service; n < u_rx.services.size(); n++)
    if (u_rx.services[n].is_reply && u_rx.services[n].addr == addr) value = u_rx.services[n].value;
  return value;
endfunction

task automatic rate_figures(longint unsigned window_start, longint unsigned window_end, int unsigned frames[5]);
  bit selected[longint];
  longint unsigned queue_starts[$];
  longint unsigned queue_ends[$];
  longint unsigned slot_starts[$];
  longint unsigned slot_ends[$];
  longint unsigned decodes[$];
  int unsigned frames_total;
  int unsigned payload_frames;
  real fraction;

  foreach (rate_selected[n]) selected[rate_selected[n]] = 1;
  rate_hits_selected = 0;
  for (int n = epoch_first_hit; n < u_fe.hits.size(); n++)
    if (selected.exists(longint'(u_fe.hits[n].crossing))) rate_hits_selected++;

  rate_hits_read = 0;
  rate_dropped = 0;
  rate_lost = 0;
  rate_incomplete = 0;
  rate_overflow_events = 0;
  rate_truncated = 0;
  for (int n = epoch_first_event; n < u_rx.events.size(); n++) begin
    foreach (u_rx.events[n].records[r]) rate_hits_read += popcount16(u_rx.events[n].records[r].hitmap);
    rate_dropped += u_rx.events[n].dropped;
    rate_lost += u_rx.events[n].lost;
    rate_incomplete += u_rx.events[n].incomplete;
    rate_overflow_events += u_rx.events[n].overflow;
    rate_truncated += u_rx.events[n].truncated;
  end

  // Occupancy seen from the stream: a queue entry is held from the trigger
  // frame's decode to its header's arrival, and a slot until the next header
  // arrives. Both include the link delay, so they are upper bounds.
  for (int n = epoch_first_frame; n < u_cmd.log.size(); n++) begin
    if (u_cmd.log[n].kind != FR_TRIGGER) continue;
    for (int p = 0; p < 4; p++) if (u_cmd.log[n].pattern[p]) decodes.push_back(u_cmd.log[n].decode_cycle);
  end
  for (int n = epoch_first_event; n < u_rx.events.size(); n++) begin
    int k = n - epoch_first_event;
    if (k >= decodes.size()) break;
    queue_starts.push_back(decodes[k]);
    queue_ends.push_back(u_rx.events[n].header_cycle);
    if (!u_rx.events[n].dropped && !u_rx.events[n].incomplete) begin
      slot_starts.push_back(decodes[k]);
      slot_ends.push_back((n + 1 < u_rx.events.size()) ? u_rx.events[n+1].header_cycle : cycle);
    end
  end

  frames_total = 0;
  foreach (frames[n]) frames_total += frames[n];
  payload_frames = frames[0] + frames[1];
  fraction = (rate_hits_selected == 0) ? 0.0 : real'(rate_hits_read) / real'(rate_hits_selected);

  $display("rate: %0d triggers, %0d hits in triggered crossings, %0d read out (%.4f%%)", rate_selected.size(),
           rate_hits_selected, rate_hits_read, 100.0 * fraction);
  $display("rate: %0d dropped, %0d lost, %0d incomplete triggers; %0d events with overflow, %0d truncated",
           rate_dropped, rate_lost, rate_incomplete, rate_overflow_events, rate_truncated);
  $display("rate: CNT_LOST_RECORDS %0d, CNT_DROPPED %0d, CNT_LOST %0d, CNT_TRUNCATED %0d", last_reply(5'h14),
           last_reply(5'h11), last_reply(5'h12), last_reply(5'h15));
  $display("rate: peak event-queue occupancy %0d, peak slot occupancy %0d (seen from the stream)",
           peak_open(queue_starts, queue_ends), peak_open(slot_starts, slot_ends));
  $display("rate: column FIFO fill is not observable at the ports");
  $display("rate: lane payload use %.1f%% (%0d header and %0d data frames of %0d over cycles %0d to %0d)",
           100.0 * real'(payload_frames) / real'((frames_total == 0) ? 1 : frames_total), frames[0], frames[1],
           frames_total, window_start, window_end);
endtask

function automatic void frame_counts(output int unsigned frames[5]);
  frames[0] = u_rx.header_frames;
  frames[1] = u_rx.data_frames;
  frames[2] = u_rx.service_frames;
  frames[3] = u_rx.idle_frames;
  frames[4] = u_rx.align_frames;
endfunction

// Sustained rate: clusters in every region at 0.8% per crossing, latency
// 400, random triggers at 3 MHz
task automatic test_rate();
  int unsigned triggers = 2000;
  int unsigned cluster_ppm = RATE_CLUSTER_PPM;
  int unsigned trigger_khz = RATE_TRIGGER_KHZ;
  int unsigned latency = RATE_LATENCY;
  int unsigned frames_before[5];
  int unsigned frames_after[5];
  int unsigned frames[5];
  longint unsigned window_start;
  longint unsigned window_end;
  longint start;
  longint first_selected;
  longint last_selected;
  int unsigned fine = 0;
  int unsigned cluster = 0;
  void'($value$plusargs("triggers=%d", triggers));
  void'($value$plusargs("fine=%d", fine));
  void'($value$plusargs("cluster=%d", cluster));
  void'($value$plusargs("cluster_ppm=%d", cluster_ppm));
  void'($value$plusargs("trigger_khz=%d", trigger_khz));
  void'($value$plusargs("latency=%d", latency));
  setup = $sformatf("%s latency %0d clusters %0d ppm triggers %0d kHz fine %0d cluster building %0d", setup, latency,
                    cluster_ppm, trigger_khz, fine, cluster);
  rate_selected.delete();

  chip_reset();
  lock_link();
  set_latency(latency);
  if (cluster != 0) set_cluster(1'b1);
  if (fine != 0) set_fine(1'b1);
  read_reg(5'h01);
  u_cmd.wait_idle();

  // Hits start a full buffer lifetime before the first selected crossing, so
  // every triggered crossing sees the buffers in their steady state.
  start = crossing + 8;
  first_selected = start + latency + D_EXP + 12;
  fork
    rate_traffic(start, 64'h7FFF_FFFF_FFFF_FFFF, first_selected, latency, real'(cluster_ppm) / 1.0e6,
                 real'(trigger_khz) / CROSSING_KHZ, triggers);
    begin
      // lane use is measured from the first trigger to the last
      while (rate_selected.size() == 0) tick(9);
      wait_crossing(rate_selected[0] + latency);
      frame_counts(frames_before);
      window_start = cycle;
      while (rate_selected.size() < triggers) tick(9);
      last_selected = rate_selected[triggers-1];
      wait_crossing(last_selected + latency + 1);
      frame_counts(frames_after);
      window_end = cycle;
    end
  join_any
  disable fork;

  read_counters();
  rate_drain(triggers, 1 + 13);
  foreach (frames[n]) frames[n] = frames_after[n] - frames_before[n];
  rate_figures(window_start, window_end, frames);

  check_epoch();
  check_fine_flags(fine != 0);
  check_cluster_format(cluster != 0);
  check_link_clean();

  // With fine time on the lane is near its limit, so the figures are reported without a target
  if (fine != 0) begin
    $display("rate: fine time on, figures reported without a target");
    return;
  end
  if (rate_hits_read * 1000 < RATE_READOUT_PER_MILLE * rate_hits_selected || rate_dropped != 0 || rate_lost != 0)
    $fatal(1, "FAIL [%s seed %0d] cycle %0d: rate point expected at least %0d per mille of %0d hits read out and no trigger dropped or lost, seen %0d read out, %0d dropped, %0d lost",
           setup, seed, cycle, RATE_READOUT_PER_MILLE, rate_hits_selected, rate_hits_read, rate_dropped, rate_lost);
endtask

// One column full of matched records while new hits arrive in it. Every
// region of the column gets a cluster in each of BUFFER_DEPTH + 4
// consecutive crossings, all of them triggered, so the column FIFO and its
// credits back up behind the builder while it merges every column. Clusters
// keep arriving in the column, some triggered, and background traffic runs in
// every region. The burst passes the open-cluster limit of cluster building.
// With it on (+cluster), the column then rests until the burst's pulses have
// ended and gets two lines of pixels down its whole length, each one cluster
// of a record per region, which pass the open-record limit.
localparam int unsigned LINE_WINDOW = 20;

task automatic test_column_burst();
  int unsigned latency = 100;
  int unsigned burst = BUFFER_DEPTH + 4;
  int unsigned after = 240;
  int unsigned column = $urandom_range(REGION_COLS - 1);
  int unsigned cluster = 0;
  int unsigned multi;
  int unsigned splits;
  int unsigned largest;
  int unsigned escapes;
  longint start;
  longint s0;
  longint last;
  void'($value$plusargs("latency=%d", latency));
  void'($value$plusargs("cluster=%d", cluster));
  setup = $sformatf("%s latency %0d column %0d cluster %0d", setup, latency, column, cluster);
  rate_selected.delete();

  chip_reset();
  lock_link();
  set_latency(latency);
  if (cluster != 0) set_cluster(1'b1);
  start = crossing + 8;
  s0 = start + latency + D_EXP + 12;
  last = s0 + burst + after + latency + 1;
  fork
    rate_traffic(start, last, start + 40, latency, real'(RATE_CLUSTER_PPM) / 1.0e6,
                 real'(RATE_TRIGGER_KHZ) / CROSSING_KHZ, 1000000);
    begin
      for (longint c = s0; c < s0 + burst + after; c++) begin
        bit in_burst = c < s0 + burst;
        bit line_window = cluster != 0 && c >= s0 + burst && c < s0 + burst + LINE_WINDOW;
        bit line = line_window && (c - s0 - burst == LINE_WINDOW - 4 || c - s0 - burst == LINE_WINDOW - 2);
        wait_crossing(c - 3);
        if (line) begin
          for (int y = 0; y < int'(4 * REGION_ROWS); y++) u_fe.drive_pixel(4 * column + 1, y, c, 0, 9);
        end else if (!line_window && (in_burst || (c - s0) % 3 == 0)) begin
          for (int unsigned row = 0; row < REGION_ROWS; row++) rate_cluster(column, row, c);
        end
        if (line || in_burst || (c - s0) % 9 == 0) trigger(c + latency);
      end
    end
  join
  wait_crossing(last + latency + 20);

  // the counters are read once the events are out, because replies that
  // find the reply queue full behind the burst are dropped
  drain(40000, 0, 0);
  read_counters();
  drain(40000);
  check_epoch();
  check_link_clean();
  if (cluster != 0) begin
    check_cluster_format(1'b1);
    cluster_stats(multi, splits, largest, escapes);
    if (REGION_ROWS > 2 * CLUSTER_COUNT_LIMIT && splits == 0)
      fail("the burst passed the open limits, but no split cluster was received");
  end
endtask

`SGR_TEST(rate)
`SGR_TEST(column_burst)
