// Cluster-building tests, included in tb_top after the lane tests

localparam int unsigned SHAPE_PIXELS = 9;

// Pulses of the directed patterns end well before the next pattern, so
// that every pixel has a fresh leading edge in its own crossing
localparam int unsigned PATTERN_GAP = 24;

`ifndef SGR_NETLIST
sgr_cover_cluster u_cover_cluster (
  .i_clk      (clk),
  .i_rst_n    (logic_rst_n),
  .i_clear    (u_dut.u_cluster.i_clear),
  .i_in_valid (u_dut.u_cluster.i_item_valid),
  .i_in_ready (u_dut.u_cluster.o_item_ready),
  .i_in_item  (u_dut.u_cluster.i_item),
  .i_out_valid(u_dut.u_cluster.o_item_valid),
  .i_out_ready(u_dut.u_cluster.i_item_ready),
  .i_out_item (u_dut.u_cluster.o_item),
  .i_out_mark (u_dut.u_cluster.o_item_mark)
);

function automatic bit cluster_header_waiting();
  return u_cover_cluster.header_waiting;
endfunction

function automatic int unsigned cluster_clears_waiting();
  return u_cover_cluster.clears_with_waiting_header;
endfunction

function automatic int unsigned cluster_full_holds();
  return u_cover_cluster.full_holds;
endfunction

function automatic int cluster_records_peak();
  return u_cover_cluster.records_peak;
endfunction
`else
// The flat netlist has no cluster builder ports, so a test that watches them
// stops there
function automatic bit cluster_header_waiting();
  $fatal(1, "FAIL: the netlist has no cluster builder ports to watch");
  return 1'b0;
endfunction

function automatic int unsigned cluster_clears_waiting();
  $fatal(1, "FAIL: the netlist has no cluster builder ports to watch");
  return 0;
endfunction

function automatic int unsigned cluster_full_holds();
  $fatal(1, "FAIL: the netlist has no cluster builder ports to watch");
  return 0;
endfunction

function automatic int cluster_records_peak();
  $fatal(1, "FAIL: the netlist has no cluster builder ports to watch");
  return 0;
endfunction
`endif

// CTRL with the lanes at their reset value and the given fine and cluster bits
task automatic write_ctrl_modes(bit fine, bit cluster);
  cluster_mode = cluster;
  write_reg(5'h02, 16'(N_LANES - 1) | (16'(fine) << 5) | (16'(cluster) << CLUSTER_BIT));
endtask

task automatic set_cluster(bit on);
  write_ctrl_modes(1'b0, on);
  u_cmd.wait_idle();
  tick(100);
endtask

// ==== Stimulus ====

function automatic int unsigned pattern_length();
  return $urandom_range(9, 120);
endfunction

// One pixel of a directed pattern, at a phase near the pattern's own
task automatic pattern_pixel(int x, int y, longint at, int unsigned phase);
  int unsigned pixel_phase = phase + ((phase < 8 && $urandom_range(1) == 1) ? 1 : 0);
  u_fe.drive_pixel(x, y, at, pixel_phase, pattern_length());
endtask

// A cluster of random shape and position: a 2 x 2 or 3 x 3 block, a line of
// two to eight pixels along a column or a row, or two pixels that meet only at
// a region corner. Half of the blocks straddle a region boundary in each
// direction they span.
task automatic random_shape(longint at);
  /*verilator no_inline_task*/
  int unsigned phases[SHAPE_PIXELS];
  int unsigned lengths[SHAPE_PIXELS];
  int unsigned corner_phases[2];
  int unsigned corner_lengths[2];
  int unsigned base_phase = $urandom_range(8);
  int unsigned kind = $urandom_range(4);
  int unsigned width = 1;
  int unsigned height = 1;
  int x;
  int y;
  for (int k = 0; k < int'(SHAPE_PIXELS); k++) begin
    phases[k] = base_phase + ((base_phase < 8 && $urandom_range(3) == 0) ? 1 : 0);
    lengths[k] = random_length();
  end

  if (kind == 4) begin
    bit up = 1'($urandom_range(1));
    int unsigned col = $urandom_range(REGION_COLS - 2);
    int unsigned row = up ? $urandom_range(1, REGION_ROWS - 1) : $urandom_range(REGION_ROWS - 2);
    corner_phases = '{phases[0], phases[1]};
    corner_lengths = '{lengths[0], lengths[1]};
    u_fe.drive_corner_pair(col, row, up, at, corner_phases, corner_lengths);
    return;
  end

  case (kind)
    0: begin
      width = 2;
      height = 2;
    end
    1: begin
      width = 3;
      height = 3;
    end
    2: height = $urandom_range(2, 8);
    default: width = $urandom_range(2, 8);
  endcase
  x = $urandom_range(REGION_COLS * 4 - 1);
  y = $urandom_range(REGION_ROWS * 4 - 1);
  if (width > 1 && $urandom_range(1) == 1) x = 4 * $urandom_range(1, REGION_COLS - 1) - $urandom_range(1, width - 1);
  if (height > 1 && $urandom_range(1) == 1)
    y = 4 * $urandom_range(1, REGION_ROWS - 1) - $urandom_range(1, height - 1);
  u_fe.drive_block(x, y, width, height, at, phases, lengths);
endtask

// Random shapes in every crossing of [first, last), triggers on crossings
// that carry hits with the given percentage and random triggers besides
task automatic shape_traffic(longint first, longint last, int unsigned latency, int unsigned shape_permille,
                             int unsigned hit_trigger_percent, int unsigned random_trigger_permille);
  for (longint c = first; c < last; c++) begin
    bit busy = 0;
    wait_crossing(c - 3);
    /*verilator unroll_disable*/
    for (int unsigned region = 0; region < REGION_COLS * REGION_ROWS; region++) begin
      if ($urandom_range(999) < shape_permille) begin
        random_shape(c);
        busy = 1;
      end
    end
    if (busy && $urandom_range(99) < hit_trigger_percent) trigger(c + latency);
    if ($urandom_range(999) < random_trigger_permille) trigger(c + latency);
  end
endtask

// ==== Directed expectations ====

// Clusters expected in the event of a selected crossing, each as its split
// mark and its members in order, in the text of cluster_text
string directed_clusters[longint][$];

function automatic string member_text(int unsigned col, int unsigned row);
  return $sformatf(" (%0d,%0d)", col, row);
endfunction

function automatic string cluster_text(tb_event_t got, int unsigned k);
  string text = got.clusters[k].split ? "split" : "whole";
  for (int unsigned m = got.clusters[k].first; m < got.clusters[k].first + got.clusters[k].size; m++)
    text = {text, member_text(got.records[m].col, got.records[m].row)};
  return text;
endfunction

// A cluster of the given regions in order. In a plain-format event every
// record is a cluster of its own and never split.
task automatic expect_cluster(longint s, bit split, int cols[$], int rows[$], bit clustered = 1'b1);
  string text = split ? "split" : "whole";
  if (!clustered) begin
    foreach (cols[m]) directed_clusters[s].push_back({"whole", member_text(cols[m], rows[m])});
    return;
  end
  foreach (cols[m]) text = {text, member_text(cols[m], rows[m])};
  directed_clusters[s].push_back(text);
endtask

task automatic expect_single(longint s, int col, int row, bit split = 1'b0);
  int cols[$] = '{col};
  int rows[$] = '{row};
  expect_cluster(s, split, cols, rows);
endtask

// Received events of this epoch by the reported count of their crossing. No
// test here resets the crossing counter, so the count is the crossing.
function automatic int event_of_crossing(longint s);
  for (int n = epoch_first_event; n < u_rx.events.size(); n++)
    if (u_rx.events[n].count == 32'(s) && !u_rx.events[n].dropped && !u_rx.events[n].incomplete) return n;
  return -1;
endfunction

task automatic check_directed_clusters();
  int unsigned checked = 0;
  foreach (directed_clusters[s]) begin
    string want[$] = directed_clusters[s];
    string got[$];
    int n = event_of_crossing(s);
    bit same;
    if (n < 0) fail($sformatf("no data event for the directed pattern at crossing %0d", s));
    foreach (u_rx.events[n].clusters[k]) got.push_back(cluster_text(u_rx.events[n], k));
    want.sort();
    got.sort();
    same = want.size() == got.size();
    foreach (want[k]) if (same && want[k] != got[k]) same = 1'b0;
    if (!same) begin
      int unsigned seen[string];
      foreach (got[k]) seen[got[k]] = seen.exists(got[k]) ? seen[got[k]] + 1 : 1;
      foreach (want[k]) begin
        if (seen.exists(want[k]) && seen[want[k]] != 0) seen[want[k]]--;
        else $display("expected cluster not received: %s", want[k]);
      end
      foreach (seen[text]) if (seen[text] != 0) $display("received cluster not expected: %s", text);
      fail($sformatf("event of crossing %0d expected %0d clusters as listed, received %0d", s, want.size(),
                     got.size()));
    end
    checked++;
  end
  $display("cluster: %0d directed events matched their expected clusters", checked);
endtask

// Every event with data carries the format bit of a mode that did not change
task automatic check_cluster_format(bit want);
  for (int n = epoch_first_event; n < u_rx.events.size(); n++) begin
    tb_event_t got = u_rx.events[n];
    if (got.record_count == 0 || got.dropped || got.incomplete) continue;
    if (!got.format_known || got.clustered != want)
      fail($sformatf("event %0d (count %0d) expected format bit %0d, seen %0d (known %0d)", n - epoch_first_event,
                     got.count, want, got.clustered, got.format_known));
  end
endtask

// Cluster sizes and split marks in the stream of this epoch
task automatic cluster_stats(output int unsigned multi, output int unsigned splits, output int unsigned largest,
                             output int unsigned escapes);
  multi = 0;
  splits = 0;
  largest = 0;
  escapes = 0;
  for (int n = epoch_first_event; n < u_rx.events.size(); n++) begin
    escapes += u_rx.events[n].escapes;
    foreach (u_rx.events[n].clusters[k]) begin
      if (u_rx.events[n].clusters[k].size > 1) multi++;
      if (u_rx.events[n].clusters[k].split) splits++;
      if (u_rx.events[n].clusters[k].size > largest) largest = u_rx.events[n].clusters[k].size;
    end
  end
  $display("cluster: %0d clusters of more than one record, %0d split, largest %0d records, %0d escape positions",
           multi, splits, largest, escapes);
endtask

// ==== Directed patterns ====

// Merges of four, three and two clusters, two corner-only pairs and a
// record that touches a cluster absorbed by a merge, one event each. Every
// pattern needs 4 x 4 regions. For example the first one has single pixels
// at the corners and edges around region (2,1), which touches all four
// through its own corner and edge pixels: the members come in the order of
// the four first members and then (2,1), and the step from (1,2) to (2,0)
// needs the escape code.
task automatic merge_patterns(longint s, int unsigned latency, bit clustered);
  int cols[$];
  int rows[$];
  int unsigned phase;

  // merge of four
  wait_crossing(s - 3);
  phase = $urandom_range(8);
  pattern_pixel(7, 3, s, phase);
  pattern_pixel(7, 5, s, phase);
  pattern_pixel(7, 8, s, phase);
  pattern_pixel(10, 3, s, phase);
  pattern_pixel(8, 4, s, phase);
  pattern_pixel(10, 4, s, phase);
  pattern_pixel(8, 7, s, phase);
  trigger(s + latency);
  cols = '{1, 1, 1, 2, 2};
  rows = '{0, 1, 2, 0, 1};
  expect_cluster(s, 1'b0, cols, rows, clustered);

  // merge of three, around region (1,2)
  s += PATTERN_GAP;
  wait_crossing(s - 3);
  phase = $urandom_range(8);
  pattern_pixel(3, 7, s, phase);
  pattern_pixel(3, 12, s, phase);
  pattern_pixel(5, 7, s, phase);
  pattern_pixel(4, 8, s, phase);
  pattern_pixel(6, 8, s, phase);
  pattern_pixel(4, 11, s, phase);
  trigger(s + latency);
  cols = '{0, 0, 1, 1};
  rows = '{1, 3, 1, 2};
  expect_cluster(s, 1'b0, cols, rows, clustered);

  // merge of two at region (1,1), and corner-only pairs going down and up
  s += PATTERN_GAP;
  wait_crossing(s - 3);
  phase = $urandom_range(8);
  pattern_pixel(3, 5, s, phase);
  pattern_pixel(5, 3, s, phase);
  pattern_pixel(4, 4, s, phase);
  pattern_pixel(11, 11, s, phase);
  pattern_pixel(12, 12, s, phase);
  pattern_pixel(11, 4, s, phase);
  pattern_pixel(12, 3, s, phase);
  trigger(s + latency);
  cols = '{0, 1, 1};
  rows = '{1, 0, 1};
  expect_cluster(s, 1'b0, cols, rows, clustered);
  cols = '{2, 3};
  rows = '{2, 3};
  expect_cluster(s, 1'b0, cols, rows, clustered);
  cols = '{2, 3};
  rows = '{1, 0};
  expect_cluster(s, 1'b0, cols, rows, clustered);

  // Region (1,1) merges (0,0) and (0,2), which frees a cluster number that
  // the lone (1,2) may take. Region (1,3) touches only (0,2) and must join
  // the merged cluster, not (1,2).
  s += PATTERN_GAP;
  wait_crossing(s - 3);
  phase = $urandom_range(8);
  pattern_pixel(3, 3, s, phase);
  pattern_pixel(3, 8, s, phase);
  pattern_pixel(3, 11, s, phase);
  pattern_pixel(4, 4, s, phase);
  pattern_pixel(4, 7, s, phase);
  pattern_pixel(5, 9, s, phase);
  pattern_pixel(4, 12, s, phase);
  trigger(s + latency);
  cols = '{0, 0, 1, 1};
  rows = '{0, 2, 1, 3};
  expect_cluster(s, 1'b0, cols, rows, clustered);
  cols = '{1};
  rows = '{2};
  expect_cluster(s, 1'b0, cols, rows, clustered);
endtask

localparam int unsigned MERGE_PATTERNS = 4;

// Sixteen open one-record clusters in column 0, rows 2 to 17. Region (1,0)
// touches none of them, so the oldest, (0,2), closes split. Region (1,1)
// touches only the closed (0,2), through a corner: it must start a new
// cluster marked split and not join (1,0), which may have taken the closed
// cluster's number. Being the seventeenth open cluster, it also closes (0,3)
// split.
task automatic cluster_limit_pattern(longint s, int unsigned latency);
  int unsigned phase = $urandom_range(8);
  wait_crossing(s - 3);
  pattern_pixel(3, 8, s, phase);
  for (int row = 3; row < 18; row++) pattern_pixel(1, 4 * row + 1, s, phase);
  pattern_pixel(5, 1, s, phase);
  pattern_pixel(4, 7, s, phase);
  trigger(s + latency);
  expect_single(s, 0, 2, 1'b1);
  expect_single(s, 0, 3, 1'b1);
  for (int row = 4; row < 18; row++) expect_single(s, 0, row);
  expect_single(s, 1, 0);
  expect_single(s, 1, 1, 1'b1);
endtask

// A line of pixels down column x = 1 through regions (0,0) to (0,33). The
// 33rd record finds 32 open records, so rows 0 to 31 close split, and rows 32
// and 33 form a new cluster, split because it touches the closed one.
task automatic record_limit_pattern(longint s, int unsigned latency);
  int unsigned phase = $urandom_range(8);
  int cols[$];
  int rows[$];
  wait_crossing(s - 3);
  for (int y = 0; y < 4 * 34; y++) pattern_pixel(1, y, s, phase);
  trigger(s + latency);
  for (int row = 0; row < int'(CLUSTER_RECORD_LIMIT); row++) begin
    cols.push_back(0);
    rows.push_back(row);
  end
  expect_cluster(s, 1'b1, cols, rows);
  cols = '{0, 0};
  rows = '{32, 33};
  expect_cluster(s, 1'b1, cols, rows);
endtask

// One-record clusters in rows 0 to 19 of columns 0 and 1. From the
// seventeenth record on, each record closes the oldest open cluster split:
// all of column 0 and rows 0 to 3 of column 1 leave split, the rest whole.
task automatic split_run_pattern(longint s, int unsigned latency);
  int unsigned phase = $urandom_range(8);
  wait_crossing(s - 3);
  for (int col = 0; col < 2; col++) for (int row = 0; row < 20; row++) pattern_pixel(4 * col + 1, 4 * row + 1, s, phase);
  trigger(s + latency);
  for (int row = 0; row < 20; row++) expect_single(s, 0, row, 1'b1);
  for (int row = 0; row < 20; row++) expect_single(s, 1, row, row < 4);
endtask

// ==== Tests ====

// Exact hits with shaped clusters across region boundaries, the mode on or
// off (+cluster), after the directed merge patterns
task automatic test_cluster_hits();
  int unsigned latency = (MAX_LATENCY < 100) ? MAX_LATENCY : 100;
  int unsigned crossings = 3000;
  int unsigned shape_permille = 20;
  int unsigned trigger_percent = 60;
  int unsigned random_permille = 20;
  int unsigned mode = 1;
  int unsigned multi;
  int unsigned splits;
  int unsigned largest;
  int unsigned escapes;
  longint start;
  void'($value$plusargs("latency=%d", latency));
  void'($value$plusargs("crossings=%d", crossings));
  void'($value$plusargs("shape_permille=%d", shape_permille));
  void'($value$plusargs("cluster=%d", mode));
  setup = $sformatf("%s latency %0d cluster %0d", setup, latency, mode);
  directed_clusters.delete();
  chip_reset();
  lock_link();
  set_latency(latency);
  set_cluster(mode != 0);
  read_reg(5'h02);

  start = crossing + 8;
  merge_patterns(start, latency, mode != 0);
  start += MERGE_PATTERNS * PATTERN_GAP;
  shape_traffic(start, start + crossings, latency, shape_permille, trigger_percent, random_permille);
  wait_crossing(start + crossings + latency + 20);
  read_counters();
  drain();
  check_epoch();
  check_cluster_format(mode != 0);
  check_directed_clusters();
  cluster_stats(multi, splits, largest, escapes);
  if (mode != 0 && multi == 0) fail("the mode is on, but no cluster of more than one record was received");
  if (mode != 0 && escapes == 0) fail("the mode is on, but no member was coded by its escape position");
  // A build of at most 32 regions cannot reach either open limit
  if (REGION_COLS * REGION_ROWS <= CLUSTER_RECORD_LIMIT && splits != 0)
    fail($sformatf("expected no split cluster below the limits, seen %0d", splits));
  check_link_clean();
endtask

// The format bits in event order must follow the writes of CTRL bit 6. A
// write decoded in cycle d reaches the event builder in d + 2. An event
// whose header was received before d was taken before that, and one whose
// trigger was decoded after d was decided in d + 4 or later and taken later
// still. Events are taken in order, so the mode never goes back to an
// earlier write. Header-only events carry no format bit and are skipped.
task automatic check_cluster_order();
  ctrl_write_t writes[$];
  longint unsigned decodes[$];
  bit modes[$];
  int unsigned current = 0;
  int unsigned switches = 0;
  int unsigned last_format = 2;
  ctrl_writes(writes);
  trigger_decodes(decodes);
  modes.push_back(1'b0);
  foreach (writes[w]) modes.push_back(writes[w].value[CLUSTER_BIT]);
  if (decodes.size() != u_rx.events.size() - epoch_first_event)
    fail($sformatf("expected one event for each of %0d triggers, received %0d", decodes.size(),
                   u_rx.events.size() - epoch_first_event));
  for (int n = epoch_first_event; n < u_rx.events.size(); n++) begin
    tb_event_t got = u_rx.events[n];
    int k = n - epoch_first_event;
    int unsigned earliest = 0;
    int unsigned latest = 0;
    int unsigned chosen;
    if (!got.format_known) continue;
    foreach (writes[w]) begin
      if (writes[w].decode_cycle < decodes[k]) earliest = w + 1;
      if (writes[w].decode_cycle < got.header_cycle) latest = w + 1;
    end
    chosen = (current > earliest) ? current : earliest;
    while (chosen <= latest && modes[chosen] != got.clustered) chosen++;
    if (chosen > latest)
      fail($sformatf("event %0d (count %0d, trigger decoded in cycle %0d, header received in cycle %0d) has format bit %0d, which no write from %0d to %0d in force gives",
                     k, got.count, decodes[k], got.header_cycle, got.clustered,
                     (current > earliest) ? current : earliest, latest));
    if (last_format != 2 && last_format != got.clustered) switches++;
    last_format = got.clustered;
    current = chosen;
  end
  $display("cluster_switch: %0d writes of CTRL, %0d events, the format changed %0d times in the stream",
           writes.size(), decodes.size(), switches);
  if (switches == 0) fail("the format never changed in the stream");
endtask

// A frame of four triggers on crossings that each carry shapes in most
// regions, so that several large events queue behind each other
task automatic queued_shapes(longint t, int unsigned latency);
  for (longint s = t - latency; s < t - latency + 4; s++) begin
    wait_crossing(s - 3);
    /*verilator unroll_disable*/
    for (int unsigned region = 0; region < REGION_COLS * REGION_ROWS; region++)
      if ($urandom_range(2) == 0) random_shape(s);
  end
  for (longint n = 0; n < 4; n++) u_cmd.trigger_at(longint'(t + n), tag_for(t + n));
endtask

// CTRL bit 6 toggled while traffic runs. Half of the writes start a frame
// ahead of four large events, so that they arrive while those events are
// queued and in flight, and the others land at random points of the traffic.
task automatic test_cluster_switch();
  int unsigned latency = (MAX_LATENCY < 100) ? MAX_LATENCY : 100;
  int unsigned rounds = 8;
  longint start;
  bit mode = 1'b0;
  void'($value$plusargs("rounds=%d", rounds));
  setup = $sformatf("%s latency %0d", setup, latency);
  chip_reset();
  lock_link();
  set_latency(latency);
  start = crossing + 8;
  fork
    shape_traffic(start, start + 300 * rounds + 100, latency, 6, 50, 10);
    begin
      for (int round = 0; round < int'(rounds); round++) begin
        longint t = u_cmd.frame_crossing_of(start + 300 * round + latency + 40);
        mode = !mode;
        if (round % 2 == 0) begin
          queued_shapes(t, latency);
          wait_crossing(t - 16);
        end else begin
          wait_crossing(t + $urandom_range(0, 60));
        end
        write_ctrl_modes(1'b0, mode);
      end
    end
  join
  wait_crossing(start + 300 * rounds + 100 + latency + 20);
  read_reg(5'h02);
  read_counters();
  drain();
  check_epoch();
  check_cluster_order();
  check_link_clean();
endtask

// CLEAR while a header waits in the cluster builder behind a long event.
// Event A has every pixel of every region fired, so it takes hundreds of
// cycles on one lane, and event B of the next crossing has its header wait
// for A's clusters. A's pulses end within their crossing, so that B's
// pixels have edges of their own. The clear is sent once B's header is seen
// waiting, at a different delay each round, and every event of the trigger
// order must arrive.
task automatic test_cluster_clear_wait();
  int unsigned latency = 100;
  int unsigned rounds = 6;
  int unsigned waited = 0;
  longint start;
  void'($value$plusargs("rounds=%d", rounds));
  setup = $sformatf("%s latency %0d rounds %0d", setup, latency, rounds);
  chip_reset();
  lock_link();
  set_latency(latency);
  set_cluster(1'b1);

  for (int round = 0; round < int'(rounds); round++) begin
    longint t = u_cmd.next_frame_crossing() + latency + 12;
    longint unsigned seen_at;
    int unsigned clears_before = cluster_clears_waiting();
    t = t - (t - u_cmd.next_frame_crossing()) % 4;
    wait_crossing(t - latency - 3);
    for (int unsigned col = 0; col < REGION_COLS; col++)
      for (int unsigned row = 0; row < REGION_ROWS; row++)
        for (int unsigned p = 0; p < 16; p++)
          u_fe.drive_pulse(col, row, p, t - latency, $urandom_range(4), $urandom_range(1, 4));
    wait_crossing(t - latency + 1 - 3);
    repeat (4) random_shape(t - latency + 1);
    trigger(t);
    trigger(t + 1);

    // B's header waits while records of A are still inside
    seen_at = cycle;
    while (!cluster_header_waiting()) begin
      tick();
      if (cycle - seen_at > 20000) fail("no header was seen waiting behind a long event in the cluster builder");
    end
    tick(8 * round);
    u_cmd.send_clear();
    u_cmd.wait_idle();
    tick(2000);
    if (cluster_clears_waiting() != clears_before) waited++;
  end
  $display("cluster_clear_wait: %0d of %0d clears started while a header waited behind records", waited, rounds);
  if (waited == 0) fail("no clear started while a header waited in the cluster builder");

  // traffic after the clears must come out exactly
  start = crossing + 40;
  shape_traffic(start, start + 400, latency, 10, 70, 20);
  wait_crossing(start + 400 + latency + 20);
  read_counters();
  drain();
  check_epoch();
  if (u_rx.events.size() - epoch_first_event != u_cmd.triggers_sent - epoch_first_trigger)
    fail($sformatf("expected one event for each of %0d triggers, received %0d",
                   u_cmd.triggers_sent - epoch_first_trigger, u_rx.events.size() - epoch_first_event));
  check_link_clean();
endtask

// One lane and events of one-record clusters in every region, far apart, so
// the closed clusters fill the record store and hold its input. Two-region
// clusters across rows 1 and 2 of every eighth column arrive while the store
// is full, and none of them may be split. The store holds one event at a
// time, so an event needs more records than the store has entries. The
// events are on consecutive crossings, so each takes its own inner pixel of
// the regions and its own pixel column for the pairs, to find every pixel
// low.
task automatic test_cluster_store_full();
  int unsigned latency = 100;
  int unsigned events = 4;
  int unsigned multi;
  int unsigned splits;
  int unsigned largest;
  int unsigned escapes;
  longint t;
  setup = $sformatf("%s latency %0d", setup, latency);
  if (REGION_COLS * REGION_ROWS <= CLUSTER_STORE_RECORDS)
    fail($sformatf("the store fills only with more than %0d regions, the build has %0d", CLUSTER_STORE_RECORDS,
                   REGION_COLS * REGION_ROWS));
  directed_clusters.delete();
  chip_reset();
  lock_link();
  set_latency(latency);
  set_cluster(1'b1);

  t = u_cmd.next_frame_crossing() + latency + 12;
  t = t - (t - u_cmd.next_frame_crossing()) % 4;
  for (int n = 0; n < int'(events); n++) begin
    longint s = t - latency + n;
    int unsigned phase = $urandom_range(8);
    int inner_x = 1 + n % 2;
    int inner_y = 1 + n / 2;
    wait_crossing(s - 3);
    for (int col = 0; col < int'(REGION_COLS); col++) begin
      bit pair = col % 8 == 3;
      for (int row = 0; row < int'(REGION_ROWS); row++)
        pattern_pixel(4 * col + inner_x, 4 * row + inner_y, s, phase);
      if (pair) begin
        int cols[$] = '{col, col};
        int rows[$] = '{1, 2};
        pattern_pixel(4 * col + n, 7, s, phase);
        pattern_pixel(4 * col + n, 8, s, phase);
        expect_cluster(s, 1'b0, cols, rows);
      end
      for (int row = 0; row < int'(REGION_ROWS); row++)
        if (!pair || (row != 1 && row != 2)) expect_single(s, col, row);
    end
  end
  for (int n = 0; n < int'(events); n++) u_cmd.trigger_at(longint'(t + n), tag_for(t + n));
  wait_crossing(t + events + 20);
  read_counters();
  drain();
  check_epoch();
  check_directed_clusters();
  cluster_stats(multi, splits, largest, escapes);
  $display("cluster_store_full: at most %0d records inside, input held %0d cycles with %0d or more inside",
           cluster_records_peak(), cluster_full_holds(), CLUSTER_STORE_RECORDS);
  if (splits != 0) fail($sformatf("expected no split cluster with the store full, seen %0d", splits));
  if (cluster_full_holds() == 0) fail("the record store never held its input full");
  check_link_clean();
endtask

// The open limits: the directed patterns at 16 open clusters, at 32 open
// records and a run of splits, then random shapes. The patterns need at
// least 2 x 34 regions.
task automatic test_cluster_limits();
  int unsigned latency = (MAX_LATENCY < 100) ? MAX_LATENCY : 100;
  int unsigned crossings = 1500;
  int unsigned multi;
  int unsigned splits;
  int unsigned largest;
  int unsigned escapes;
  longint start;
  void'($value$plusargs("crossings=%d", crossings));
  setup = $sformatf("%s latency %0d", setup, latency);
  if (REGION_COLS < 2 || REGION_ROWS < 34)
    fail($sformatf("the limit patterns need 2 x 34 regions, the build has %0d x %0d", REGION_COLS, REGION_ROWS));
  directed_clusters.delete();
  chip_reset();
  lock_link();
  set_latency(latency);
  set_cluster(1'b1);

  start = crossing + 8;
  cluster_limit_pattern(start, latency);
  record_limit_pattern(start + PATTERN_GAP, latency);
  split_run_pattern(start + 2 * PATTERN_GAP, latency);
  start += 3 * PATTERN_GAP;
  shape_traffic(start, start + crossings, latency, 20, 20, 10);
  wait_crossing(start + crossings + latency + 20);
  read_counters();
  drain();
  check_epoch();
  check_directed_clusters();
  cluster_stats(multi, splits, largest, escapes);
  check_link_clean();
endtask

// Truncation in raster order: one event with records in 1,100 random regions
// and the mode on. The first 1,024 regions in raster order (column, then
// row) must arrive, and no other.
task automatic test_cluster_truncation();
  int unsigned latency = 100;
  int unsigned regions = REGION_COLS * REGION_ROWS;
  int unsigned records = MAX_RECORDS + 76;
  int unsigned order[$];
  int unsigned kept[$];
  bit want[int unsigned];
  longint t0;
  int n;
  if (regions <= records)
    fail($sformatf("truncation needs more than %0d regions, the build has %0d", records, regions));
  chip_reset();
  lock_link();
  set_latency(latency);
  set_cluster(1'b1);
  t0 = u_cmd.next_frame_crossing() + latency + 16;
  wait_crossing(t0 - latency - 6);

  for (int unsigned region = 0; region < regions; region++) order.push_back(region);
  order.shuffle();
  for (int unsigned k = 0; k < records; k++) begin
    kept.push_back(order[k]);
    u_fe.drive_pulse(order[k] / REGION_ROWS, order[k] % REGION_ROWS, $urandom_range(15), t0 - latency,
                     $urandom_range(8), random_length());
  end
  u_cmd.trigger_at(longint'(t0), tag_for(t0));
  wait_crossing(t0 + 20);
  drain();
  read_counters();
  drain();
  check_epoch();

  // region index col * rows + row is raster order
  kept.sort();
  for (int unsigned k = 0; k < MAX_RECORDS; k++) want[kept[k]] = 1'b1;
  n = event_of_crossing(t0 - latency);
  if (n < 0) fail("no event for the truncated crossing");
  if (!u_rx.events[n].truncated || u_rx.events[n].records.size() != MAX_RECORDS)
    fail($sformatf("expected a truncated event of %0d records, seen truncated %0d with %0d", MAX_RECORDS,
                   u_rx.events[n].truncated, u_rx.events[n].records.size()));
  foreach (u_rx.events[n].records[k]) begin
    int unsigned region = u_rx.events[n].records[k].col * REGION_ROWS + u_rx.events[n].records[k].row;
    if (!want.exists(region))
      fail($sformatf("record of region (%0d,%0d) arrived, but it is not among the first %0d in raster order",
                     u_rx.events[n].records[k].col, u_rx.events[n].records[k].row, MAX_RECORDS));
    want.delete(region);
  end
  check_link_clean();
endtask

`SGR_TEST(cluster_hits)
`SGR_TEST(cluster_switch)
`SGR_TEST(cluster_clear_wait)
`SGR_TEST(cluster_store_full)
`SGR_TEST(cluster_limits)
`SGR_TEST(cluster_truncation)
