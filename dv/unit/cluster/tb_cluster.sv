// Cluster builder testbench: random events against a reference model of the cluster rules
`timescale 1ps / 1ps
module tb_cluster
  import sgr_pkg::*;
#(
    parameter int unsigned FINE_W = 4
);

  localparam int unsigned HALF_PERIOD = 1389;
  localparam longint unsigned WATCHDOG_CYCLES = 40_000_000;
  localparam int unsigned HANG_CYCLES = 5000;
  localparam int unsigned MAX_FAILURES = 10;
  localparam int unsigned MATRIX_COLS = 96;
  localparam int unsigned MATRIX_ROWS = 80;
  localparam int unsigned REGION_SIDE = 4;
  localparam int unsigned PIXEL_COLS = REGION_SIDE * MATRIX_COLS;
  localparam int unsigned PIXEL_ROWS = REGION_SIDE * MATRIX_ROWS;
  localparam int unsigned ROW_KEY = 128;
  // Cycles after a clear in which the event builder sends no data event
  localparam int unsigned CLEAR_QUIET = 8;

  typedef logic [REGION_PIXELS-1:0][FINE_W-1:0] fine_codes_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic clear = 1'b0;
  logic in_valid = 1'b0;
  enc_item_t in_item = '0;
  fine_codes_t in_fine = '0;
  logic in_ready;
  logic out_valid;
  enc_item_t out_item;
  fine_codes_t out_fine;
  cluster_mark_t out_mark;
  logic out_ready = 1'b0;
  logic internal_error;

  always #(HALF_PERIOD) clk = ~clk;

  sgr_cluster_builder #(
      .FINE_W(FINE_W)
  ) u_dut (
      .i_clk               (clk),
      .i_rst_n             (rst_n),
      .i_clear             (clear),
      .i_item_valid        (in_valid),
      .i_item              (in_item),
      .i_item_fine         (in_fine),
      .o_item_ready        (in_ready),
      .o_item_valid        (out_valid),
      .o_item              (out_item),
      .o_item_fine         (out_fine),
      .o_item_mark         (out_mark),
      .i_item_ready        (out_ready),
      .o_cnt_internal_error(internal_error)
  );

  // Settings
  int unsigned seed = 1;
  int unsigned events = 500;
  int unsigned mode = 2;
  int unsigned gap_pct = 0;
  int unsigned ready_pct = 100;
  int unsigned stall_pm = 0;
  int unsigned stall_max = 500;
  int unsigned big_pct = 0;
  int unsigned huge_events = 0;
  int unsigned header_only_pct = 5;
  int unsigned clear_pct = 0;
  int unsigned upsets = 0;
  int unsigned directed = 0;
  int unsigned reset_rounds = 0;
  int unsigned max_items = 0;
  int unsigned rate = 0;
  longint unsigned cycle = 0;
  int unsigned failures = 0;

  always @(posedge clk) cycle <= cycle + 1;

  function automatic void fail(string what);
    $display("ERROR cluster seed %0d cycle %0d: %s", seed, cycle, what);
    failures++;
    if (failures >= MAX_FAILURES) $fatal(1, "cluster seed %0d: too many failures", seed);
  endfunction

  // Reference model

  class cluster_c;
    int members[$];
    bit split;
    int first;
    int newest_col;
  endclass

  // Model statistics
  int unsigned model_clusters = 0;
  int unsigned model_record_limit = 0;
  int unsigned model_cluster_limit = 0;
  int unsigned model_touch_split = 0;
  int unsigned model_merges = 0;
  int unsigned model_merge_max = 0;
  int unsigned model_largest = 0;

  function automatic int distance(int a, int b);
    return a > b ? a - b : b - a;
  endfunction

  function automatic bit touch(col_record_t a, col_record_t b);
    if (distance(int'(a.col), int'(b.col)) > 1 || distance(int'(a.row), int'(b.row)) > 1)
      return 1'b0;
    for (int pa = 0; pa < REGION_PIXELS; pa++) begin
      if (!a.data.hitmap[pa]) continue;
      for (int pb = 0; pb < REGION_PIXELS; pb++) begin
        int ax, ay, bx, by;
        if (!b.data.hitmap[pb]) continue;
        ax = REGION_SIDE * int'(a.col) + pa % REGION_SIDE;
        ay = REGION_SIDE * int'(a.row) + pa / REGION_SIDE;
        bx = REGION_SIDE * int'(b.col) + pb % REGION_SIDE;
        by = REGION_SIDE * int'(b.row) + pb / REGION_SIDE;
        if (distance(ax, bx) <= 1 && distance(ay, by) <= 1) return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic int open_records(cluster_c open_list[$]);
    int total = 0;
    foreach (open_list[k]) total += open_list[k].members.size();
    return total;
  endfunction

  // Clusters of one event's records, which arrive in raster order. open_list is
  // kept in the order of first members, so its head is the oldest cluster.
  function automatic void reference_clusters(input col_record_t recs[$],
                                             output cluster_c closed[$]);
    cluster_c open_list[$];
    cluster_c owner[$];
    bit closed_split[$];
    closed.delete();
    foreach (recs[i]) begin
      owner.push_back(null);
      closed_split.push_back(1'b0);
    end

    for (int i = 0; i < recs.size(); i++) begin
      int col;
      int neighbours[$];
      cluster_c touched[$];
      bit touches_open;
      bit touches_split;
      col = int'(recs[i].col);

      // Normal close
      for (int k = 0; k < open_list.size();) begin
        if (open_list[k].newest_col + 2 <= col) begin
          closed.push_back(open_list[k]);
          open_list.delete(k);
        end else k++;
      end

      // Earlier records that this one touches
      for (int j = i - 1; j >= 0 && int'(recs[j].col) + 1 >= col; j--)
      if (touch(recs[i], recs[j])) neighbours.push_back(j);

      // Limits
      touches_open = 1'b0;
      foreach (neighbours[n]) if (owner[neighbours[n]] != null) touches_open = 1'b1;
      if (open_records(
              open_list
          ) >= CLUSTER_OPEN_RECORDS ||
              (!touches_open && open_list.size() >= CLUSTER_OPEN_CLUSTERS)) begin
        cluster_c oldest;
        oldest = open_list[0];
        if (open_records(open_list) >= CLUSTER_OPEN_RECORDS) model_record_limit++;
        else model_cluster_limit++;
        oldest.split = 1'b1;
        foreach (oldest.members[m]) begin
          owner[oldest.members[m]] = null;
          closed_split[oldest.members[m]] = 1'b1;
        end
        closed.push_back(oldest);
        open_list.delete(0);
      end

      // Join
      touches_split = 1'b0;
      foreach (neighbours[n]) begin
        cluster_c found;
        bit known;
        found = owner[neighbours[n]];
        if (closed_split[neighbours[n]]) touches_split = 1'b1;
        if (found == null) continue;
        known = 1'b0;
        foreach (touched[t]) if (touched[t] == found) known = 1'b1;
        if (!known) touched.push_back(found);
      end
      if (touches_split) model_touch_split++;
      if (touched.size() == 0) begin
        cluster_c fresh;
        fresh = new;
        fresh.members.push_back(i);
        fresh.split = touches_split;
        fresh.first = i;
        fresh.newest_col = col;
        owner[i] = fresh;
        open_list.push_back(fresh);
      end else begin
        cluster_c survivor;
        // Order by first member
        for (int a = 1; a < touched.size(); a++)
        for (int b = a; b > 0 && touched[b].first < touched[b-1].first; b--) begin
          cluster_c swap;
          swap = touched[b];
          touched[b] = touched[b-1];
          touched[b-1] = swap;
        end
        if (touched.size() > 1) model_merges++;
        if (touched.size() > model_merge_max) model_merge_max = touched.size();
        survivor = touched[0];
        for (int t = 1; t < touched.size(); t++) begin
          foreach (touched[t].members[m]) begin
            survivor.members.push_back(touched[t].members[m]);
            owner[touched[t].members[m]] = survivor;
          end
          survivor.split |= touched[t].split;
          if (touched[t].newest_col > survivor.newest_col)
            survivor.newest_col = touched[t].newest_col;
          for (int k = 0; k < open_list.size(); k++)
          if (open_list[k] == touched[t]) begin
            open_list.delete(k);
            break;
          end
        end
        survivor.members.push_back(i);
        survivor.split |= touches_split;
        if (col > survivor.newest_col) survivor.newest_col = col;
        owner[i] = survivor;
      end
    end

    // End of event
    foreach (open_list[k]) closed.push_back(open_list[k]);
    foreach (closed[k])
    if (closed[k].members.size() > model_largest) model_largest = closed[k].members.size();
    model_clusters += closed.size();
  endfunction

  // Events as the unit takes them in

  class event_c;
    int unsigned number;
    header_t header;
    bit cluster;
    bit end_in;
    col_record_t records[$];
    fine_codes_t fines[$];
    longint unsigned header_in_cycle;
    bit upset;
    col_record_t out_records[$];
    fine_codes_t out_fines[$];
    cluster_mark_t out_marks[$];
    longint unsigned out_cycles[$];
    bit end_out;
    bit cut;
    longint unsigned in_cycle_of[int];
  endclass

  event_c pending[$];
  event_c current = null;
  event_c last_in = null;
  int unsigned events_in = 0;
  int unsigned items_in = 0;
  int unsigned items_out = 0;
  int unsigned headers_in = 0;
  int unsigned headers_out = 0;
  int unsigned records_held = 0;
  int unsigned records_held_max = 0;
  int unsigned items_held_max = 0;
  bit count_held = 1'b1;
  longint unsigned header_delay_watch = 0;
  // An error pulse belongs to an upset deposited in the event being sent, or
  // comes at most a few cycles after that event's end
  int unsigned upset_open = 0;
  longint unsigned upset_window_end = 0;
  localparam int unsigned UPSET_GRACE = 16;

  // Clear windows, as cycles sampled by the unit
  longint unsigned clear_first[$];
  longint unsigned clear_last[$];
  int unsigned clears = 0;
  int unsigned clears_header_waiting = 0;

  // Results
  int unsigned events_exact = 0;
  int unsigned events_cluster = 0;
  int unsigned events_plain = 0;
  int unsigned events_header_only = 0;
  int unsigned events_cleared = 0;
  int unsigned events_cut_exact = 0;
  int unsigned records_after_clear = 0;
  int unsigned events_upset = 0;
  int unsigned clusters_checked = 0;
  int unsigned splits_checked = 0;
  int unsigned records_checked = 0;
  int unsigned cleared_clusters_checked = 0;
  int unsigned error_pulses = 0;
  int unsigned error_pulses_clean = 0;
  int unsigned header_delay = 0;
  int unsigned header_delay_seen = 0;
  bit header_delay_known = 1'b0;

  function automatic bit same_record(col_record_t a, fine_codes_t fine_a, col_record_t b,
                                     fine_codes_t fine_b);
    if (a.col != b.col || a.row != b.row || a.data.hitmap != b.data.hitmap) return 1'b0;
    for (int p = 0; p < REGION_PIXELS; p++) begin
      if (!a.data.hitmap[p]) continue;
      if (a.data.phase[p] != b.data.phase[p] || a.data.tot[p] != b.data.tot[p] ||
          fine_a[p] != fine_b[p])
        return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic int position(col_record_t r);
    return int'(r.col) * ROW_KEY + int'(r.row);
  endfunction

  function automatic string where(col_record_t r);
    return $sformatf("(%0d, %0d)", r.col, r.row);
  endfunction

  function automatic string member_list(col_record_t recs[$], int members[$]);
    string text = "";
    foreach (members[m]) text = {text, m == 0 ? "" : " ", where(recs[members[m]])};
    return text;
  endfunction

  function automatic longint unsigned clear_end(int k);
    return k < clear_last.size() ? clear_last[k] + CLEAR_QUIET : cycle;
  endfunction

  function automatic bit cleared(event_c ev);
    foreach (clear_first[k])
    if (clear_first[k] <= cycle && clear_end(k) >= ev.header_in_cycle) return 1'b1;
    return 1'b0;
  endfunction

  // A record taken before a clear that leaves after it
  function automatic bit held_through_clear(event_c ev, col_record_t record);
    longint unsigned taken;
    if (clear || !ev.in_cycle_of.exists(position(record))) return 1'b0;
    taken = ev.in_cycle_of[position(record)];
    foreach (clear_last[k]) if (taken < clear_first[k] && clear_last[k] < cycle) return 1'b1;
    return 1'b0;
  endfunction

  function automatic longint unsigned first_clear_after(longint unsigned start);
    foreach (clear_first[k]) if (clear_end(k) >= start) return clear_first[k];
    return cycle + 1;
  endfunction

  function automatic void event_fail(event_c ev, string what);
    fail($sformatf("event %0d: %s", ev.number, what));
  endfunction

  function automatic string out_list(event_c ev, int start, int length);
    string text = "";
    for (int m = 0; m < length; m++)
    text = {text, m == 0 ? "" : " ", where(ev.out_records[start+m])};
    return text;
  endfunction

  // Output clusters of a cluster-format event, grouped by their marks
  function automatic void group_clusters(event_c ev, output int groups[$], output int lengths[$],
                                         input bit strict);
    int length = 0;
    groups.delete();
    lengths.delete();
    foreach (ev.out_records[i]) begin
      cluster_mark_t mark;
      string here;
      mark = ev.out_marks[i];
      here = where(ev.out_records[i]);
      if (mark.first) begin
        if (length != 0 && strict) event_fail(ev, {"member ", here, " marked first in a cluster"});
        groups.push_back(i);
        lengths.push_back(0);
        length = 1;
      end else if (length == 0) begin
        if (strict) event_fail(ev, {"member ", here, " outside a cluster"});
        continue;
      end else length++;
      lengths[lengths.size()-1] = length;
      if (mark.split != ev.out_marks[groups[groups.size()-1]].split && strict)
        event_fail(ev, {"split mark changes inside a cluster at ", here});
      if (mark.last) length = 0;
    end
    if (length != 0 && strict) event_fail(ev, "last cluster has no last member");
  endfunction

  // Every cluster against the model, or for a cleared event only those that
  // left whole before the clear
  task automatic check_cluster_event(event_c ev, bit exact, longint unsigned exact_before);
    cluster_c reference[$];
    int by_first[int];
    bit matched[int];
    int groups[$];
    int lengths[$];
    reference_clusters(ev.records, reference);
    foreach (reference[k]) by_first[position(ev.records[reference[k].first])] = k;

    group_clusters(ev, groups, lengths, exact);
    foreach (groups[g]) begin
      int start;
      int length;
      int k;
      bit whole;
      string expected;
      string seen;
      start  = groups[g];
      length = lengths[g];
      whole  = ev.out_marks[start+length-1].last;
      if (!exact && !(whole && ev.out_cycles[start+length-1] < exact_before)) continue;
      seen = out_list(ev, start, length);
      if (!by_first.exists(position(ev.out_records[start]))) begin
        event_fail(ev, {"cluster ", seen, " not expected"});
        continue;
      end
      k = by_first[position(ev.out_records[start])];
      expected = member_list(ev.records, reference[k].members);
      if (matched.exists(k)) event_fail(ev, {"cluster ", seen, " sent twice"});
      matched[k] = 1'b1;
      if (length != reference[k].members.size() || !whole) begin
        event_fail(ev, {"cluster expected ", expected, " seen ", seen});
        continue;
      end
      for (int m = 0; m < length; m++) begin
        int r;
        r = reference[k].members[m];
        if (!same_record(
                ev.records[r], ev.fines[r], ev.out_records[start+m], ev.out_fines[start+m]
            )) begin
          event_fail(ev, $sformatf("member %0d of cluster %s changed", m, expected));
          break;
        end
        if (ev.out_marks[start+m].split != reference[k].split) begin
          event_fail(ev, $sformatf(
                     "cluster %s split expected %0d seen %0d",
                     expected,
                     reference[k].split,
                     ev.out_marks[start+m].split
                     ));
          break;
        end
      end
      if (exact) begin
        clusters_checked++;
        if (reference[k].split) splits_checked++;
      end else cleared_clusters_checked++;
    end
    if (exact)
      foreach (reference[k])
        if (!matched.exists(k))
          event_fail(ev, $sformatf(
                     "cluster %s split %0d missing",
                     member_list(
                         ev.records, reference[k].members
                     ),
                     reference[k].split
                     ));
  endtask

  // Records of an event cut by a clear: each one sent once, unchanged
  task automatic check_subset(event_c ev);
    bit seen[int];
    int index_of[int];
    int last_index = -1;
    foreach (ev.records[i]) index_of[position(ev.records[i])] = i;
    foreach (ev.out_records[o]) begin
      int key;
      int i;
      string here;
      key  = position(ev.out_records[o]);
      here = where(ev.out_records[o]);
      if (!index_of.exists(key)) begin
        event_fail(ev, {"cleared, record ", here, " not sent"});
        continue;
      end
      i = index_of[key];
      if (seen.exists(key)) event_fail(ev, {"cleared, record ", here, " twice"});
      seen[key] = 1'b1;
      if (!same_record(ev.records[i], ev.fines[i], ev.out_records[o], ev.out_fines[o]))
        event_fail(ev, {"cleared, record ", here, " changed"});
      if (!ev.cluster) begin
        if (i < last_index) event_fail(ev, {"cleared, plain record ", here, " out of order"});
        last_index = i;
      end
    end
  endtask

  task automatic check_plain_event(event_c ev);
    foreach (ev.out_records[o]) begin
      string here;
      if (o >= ev.records.size()) break;
      here = where(ev.out_records[o]);
      if (!same_record(ev.records[o], ev.fines[o], ev.out_records[o], ev.out_fines[o])) begin
        event_fail(ev, $sformatf(
                   "plain record %0d expected %s seen %s", o, where(ev.records[o]), here));
        break;
      end
      if (!ev.out_marks[o].first || !ev.out_marks[o].last || ev.out_marks[o].split) begin
        event_fail(ev, $sformatf(
                   "plain record %s marks %b, not first and last", here, ev.out_marks[o]));
        break;
      end
    end
  endtask

  task automatic finalize(event_c ev);
    bit is_cleared;
    is_cleared = cleared(ev);
    if (ev.end_out && !ev.end_in) event_fail(ev, "end item came out but none was sent");
    if (ev.upset) begin
      upset_open--;
      upset_window_end = cycle + UPSET_GRACE;
      if (upset_open == 0) $asserton(0, u_dut.u_store);
    end

    if (ev.upset && !is_cleared) begin
      int groups [$];
      int lengths[$];
      events_upset++;
      if (ev.end_in && !ev.end_out) event_fail(ev, "end item lost after an upset");
      // Every cluster still leaves with its member count, whatever its members
      if (ev.out_records.size() != ev.records.size())
        event_fail(ev, $sformatf(
                   "after an upset %0d records expected, %0d seen",
                   ev.records.size(),
                   ev.out_records.size()
                   ));
      if (ev.cluster) group_clusters(ev, groups, lengths, 1'b1);
      return;
    end

    if (is_cleared) begin
      events_cleared++;
      check_subset(ev);
      if (ev.cluster) check_cluster_event(ev, 1'b0, first_clear_after(ev.header_in_cycle));
      return;
    end

    // An event cut before its header entered ends at the next header
    if (ev.cut) events_cut_exact++;
    else if (!ev.end_in) begin
      events_header_only++;
      if (ev.out_records.size() != 0)
        event_fail(ev, $sformatf("header-only, %0d records came out", ev.out_records.size()));
      return;
    end
    if (ev.end_in && !ev.end_out) event_fail(ev, "end item lost");
    if (ev.out_records.size() != ev.records.size())
      event_fail(ev, $sformatf(
                 "%0d records expected, %0d seen", ev.records.size(), ev.out_records.size()));
    events_exact++;
    records_checked += ev.records.size();
    if (ev.cluster) begin
      events_cluster++;
      check_cluster_event(ev, 1'b1, 0);
    end else begin
      events_plain++;
      check_plain_event(ev);
    end
  endtask

  // Input side
  always @(posedge clk) begin
    if (rst_n && in_valid && in_ready) begin
      items_in++;
      case (in_item.kind)
        ENC_HEADER: begin
          event_c ev;
          ev = new;
          ev.number = events_in;
          ev.header = in_item.header;
          ev.cluster = in_item.cluster;
          ev.header_in_cycle = cycle;
          events_in++;
          headers_in++;
          pending.push_back(ev);
          last_in = ev;
          if (items_in - 1 == items_out && !clear && header_delay_watch == 0)
            header_delay_watch = cycle;
        end
        ENC_RECORD: begin
          if (last_in == null) fail("record sent before any header");
          else begin
            last_in.records.push_back(in_item.record);
            last_in.fines.push_back(in_fine);
            last_in.in_cycle_of[position(in_item.record)] = cycle;
          end
          records_held++;
        end
        default: if (last_in != null) last_in.end_in = 1'b1;
      endcase
    end
    if (rst_n && out_valid && out_ready) begin
      items_out++;
      if (out_item.kind == ENC_RECORD && records_held > 0) records_held--;
    end
    if (count_held && items_in - items_out > items_held_max) items_held_max = items_in - items_out;
    if (count_held && records_held > records_held_max) records_held_max = records_held;
  end

  // Fixed header delay through an empty unit, from the header's take to its valid
  always @(posedge clk) begin
    if (rst_n && header_delay_watch != 0 && out_valid && out_item.kind == ENC_HEADER) begin
      int unsigned delay;
      delay = int'(cycle - header_delay_watch);
      header_delay_watch = 0;
      header_delay_seen++;
      if (!header_delay_known) begin
        header_delay = delay;
        header_delay_known = 1'b1;
      end else if (delay != header_delay)
        fail($sformatf("header delay through an empty unit %0d, before %0d", delay, header_delay));
    end
    if (!rst_n || clear) header_delay_watch = 0;
  end

  // Output side
  cluster_mark_t held_mark;
  enc_item_t held_item;
  fine_codes_t held_fine;
  bit holding = 1'b0;
  int unsigned reset_cycles = 0;
  bit header_offered = 1'b0;
  bit waited;
  longint unsigned last_end_cycle = 0;
  int unsigned wait_delay = 0;
  int unsigned wait_delay_seen = 0;
  bit wait_delay_known = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      if (in_ready && reset_cycles > 0) fail("o_item_ready high in reset");
      if (out_valid && reset_cycles > 0) fail("o_item_valid high in reset");
      reset_cycles++;
      holding = 1'b0;
      header_offered = 1'b0;
      last_end_cycle = 0;
    end else begin
      reset_cycles = 0;
      // Handshake: an offered item stays until taken, unless a clear empties the unit
      if (holding && !clear && (!out_valid || out_item != held_item || out_fine != held_fine ||
                                out_mark != held_mark))
        fail("output item changed or withdrawn before it was taken");
      holding   = out_valid && !out_ready;
      held_item = out_item;
      held_fine = out_fine;
      held_mark = out_mark;

      if (internal_error) begin
        error_pulses++;
        if (upset_open == 0 && cycle > upset_window_end) error_pulses_clean++;
      end

      // A header that waited for the previous event passes a fixed delay after
      // its end item, or its own delay through an empty unit if that ends later
      if (out_valid && out_item.kind == ENC_HEADER && !header_offered) begin
        header_offered = 1'b1;
        waited = pending.size() != 0 && last_end_cycle != 0 && header_delay_known;
        if (waited) waited = pending[0].header_in_cycle < last_end_cycle && !cleared(pending[0]);
        if (waited) begin
          int unsigned after_end;
          int unsigned after_take;
          after_end  = int'(cycle - last_end_cycle);
          after_take = int'(cycle - pending[0].header_in_cycle);
          wait_delay_seen++;
          if (!wait_delay_known && after_take > header_delay) begin
            wait_delay = after_end;
            wait_delay_known = 1'b1;
          end
          if (wait_delay_known &&
              !(after_take == header_delay && after_end >= wait_delay) &&
              !(after_end == wait_delay && after_take >= header_delay))
            fail($sformatf(
                 "header %0d cycles after the end item it waited for and %0d after its take",
                 after_end,
                 after_take
                 ));
        end
      end
      if (out_valid && out_ready && out_item.kind == ENC_HEADER) begin
        header_offered = 1'b0;
        last_end_cycle = 0;
      end

      if (out_valid && out_ready) begin
        case (out_item.kind)
          ENC_HEADER: begin
            headers_out++;
            if (current != null) finalize(current);
            current = null;
            if (pending.size() == 0) fail("header came out with none sent");
            else begin
              current = pending.pop_front();
              if (out_item.header != current.header || out_item.cluster != current.cluster)
                fail($sformatf(
                     "event %0d: header expected %h format %0d, seen %h format %0d",
                     current.number,
                     current.header,
                     current.cluster,
                     out_item.header,
                     out_item.cluster
                     ));
            end
          end
          ENC_RECORD: begin
            if (current == null || current.end_out)
              fail($sformatf("record %s outside an event", where(out_item.record)));
            else begin
              current.out_records.push_back(out_item.record);
              current.out_fines.push_back(out_fine);
              current.out_marks.push_back(out_mark);
              current.out_cycles.push_back(cycle);
              if (held_through_clear(current, out_item.record)) records_after_clear++;
            end
          end
          ENC_END: begin
            if (current == null || current.end_out) fail("end item outside an event");
            else begin
              current.end_out = 1'b1;
              if (!current.upset && !cleared(current)) last_end_cycle = cycle;
              finalize(current);
              current = null;
            end
          end
          default: fail("item of unknown kind");
        endcase
      end
    end
  end

  // Hang watch: an item offered, none taken and none sent
  int unsigned still = 0;

  always @(posedge clk) begin
    if (rst_n && in_valid && !in_ready && !out_valid && !clear) still++;
    else still = 0;
    if (still == HANG_CYCLES)
      $fatal(1, "cluster seed %0d cycle %0d: input held with nothing to send", seed, cycle);
  end

  // Output backpressure, with long stalls that fill the store
  int unsigned stall_left = 0;

  always @(negedge clk) begin
    if (stall_left > 0) begin
      out_ready = 1'b0;
      stall_left--;
    end else if (stall_pm != 0 && ($urandom % 1000) < stall_pm) begin
      stall_left = 1 + $urandom % stall_max;
      out_ready  = 1'b0;
    end else out_ready = ($urandom % 100) < ready_pct;
  end

  // Stimulus

  logic taken = 1'b0;

  always @(posedge clk) taken <= rst_n && in_valid && in_ready;

  // The driver gives up an item when a reset or a clear cuts it off
  bit abort = 1'b0;

  task automatic send(input enc_item_t next, input fine_codes_t fine);
    in_item  = next;
    in_fine  = fine;
    in_valid = 1'b1;
    do @(negedge clk); while (!taken && !abort);
    in_valid = 1'b0;
    in_item  = '0;
    in_fine  = fine_codes_t'({$urandom, $urandom, $urandom});
    while (($urandom % 100) < gap_pct) @(negedge clk);
  endtask

  function automatic header_t random_header(int unsigned records, bit dropped);
    header_t h;
    h = '0;
    h.ctrl_type = CTRL_HEADER;
    h.count = $urandom;
    h.tag = TAG_W'($urandom);
    h.event_num = EVENT_NUM_W'($urandom);
    h.flags = flags_t'($urandom);
    h.flags.dropped = dropped;
    h.record_count = RECORD_COUNT_W'(records > MAX_RECORDS ? MAX_RECORDS : records);
    if (records > MAX_RECORDS) h.flags.truncated = 1'b1;
    h.fine = 1'b0;
    return h;
  endfunction

  function automatic fine_codes_t random_fine();
    return fine_codes_t'({$urandom, $urandom, $urandom});
  endfunction

  // Hitmaps by region, built pixel by pixel
  hitmap_t canvas[int];

  function automatic void add_pixel(int x, int y);
    int key;
    if (x < 0 || y < 0 || x >= PIXEL_COLS || y >= PIXEL_ROWS) return;
    key = (x / REGION_SIDE) * ROW_KEY + y / REGION_SIDE;
    if (!canvas.exists(key)) canvas[key] = '0;
    canvas[key][(y%REGION_SIDE)*REGION_SIDE+x%REGION_SIDE] = 1'b1;
  endfunction

  // A pixel coordinate near a region edge most of the time
  function automatic int near_edge(int base_region, int span);
    int region;
    region = base_region + int'($urandom % span);
    case ($urandom % 4)
      0: return REGION_SIDE * region;
      1: return REGION_SIDE * region + 3;
      2: return REGION_SIDE * region + 4;
      default: return REGION_SIDE * region + int'($urandom % REGION_SIDE);
    endcase
  endfunction

  function automatic void add_shape(int col0, int row0, int cols, int rows);
    int x, y, length;
    x = near_edge(col0, cols);
    y = near_edge(row0, rows);
    case ($urandom % 9)
      0: add_pixel(x, y);
      1, 2: begin
        // 2 x 2 and 3 x 3 blocks over a region corner
        int side;
        side = 2 + $urandom % 2;
        x = REGION_SIDE * (col0 + int'($urandom % cols)) + 4 - side + int'($urandom % side);
        y = REGION_SIDE * (row0 + int'($urandom % rows)) + 4 - side + int'($urandom % side);
        for (int dx = 0; dx < side; dx++)
        for (int dy = 0; dy < side; dy++) add_pixel(x + dx, y + dy);
      end
      3: begin
        length = 2 + $urandom % 7;
        for (int k = 0; k < length; k++) add_pixel(x, y + k);
      end
      4: begin
        length = 2 + $urandom % 7;
        for (int k = 0; k < length; k++) add_pixel(x + k, y);
      end
      5: begin
        // Regions that meet only at a corner
        x = REGION_SIDE * (col0 + int'($urandom % cols)) + 3;
        y = REGION_SIDE * (row0 + int'($urandom % rows)) + ($urandom % 2 == 0 ? 3 : 4);
        add_pixel(x, y);
        add_pixel(x + 1, y + (y % REGION_SIDE == 3 ? 1 : -1));
      end
      6: begin
        // Long diagonal track
        length = 4 + $urandom % 20;
        for (int k = 0; k < length; k++) add_pixel(x + k, y + ($urandom % 2 == 0 ? k : -k) / 2);
      end
      7: begin
        // Isolated pixel in a region's interior
        x = REGION_SIDE * (col0 + int'($urandom % cols)) + 1 + $urandom % 2;
        y = REGION_SIDE * (row0 + int'($urandom % rows)) + 1 + $urandom % 2;
        add_pixel(x, y);
      end
      default: begin
        // Random hitmap of one region
        int key;
        hitmap_t map;
        key = (col0 + int'($urandom % cols)) * ROW_KEY + row0 + int'($urandom % rows);
        map = hitmap_t'($urandom) & hitmap_t'($urandom);
        if (map == '0) map = hitmap_t'(1 << ($urandom % REGION_PIXELS));
        if (key / ROW_KEY < MATRIX_COLS && key % ROW_KEY < MATRIX_ROWS) begin
          if (!canvas.exists(key)) canvas[key] = '0;
          canvas[key] |= map;
        end
      end
    endcase
  endfunction

  // Big shapes for the open-cluster limits
  function automatic void add_big_shape(int col0, int row0);
    int length, x, y;
    case ($urandom % 5)
      0: begin
        // Row boundary track over many columns
        length = 4 * (10 + $urandom % 40);
        y = REGION_SIDE * (row0 + 1) - 1 + $urandom % 2;
        for (int k = 0; k < length; k++) add_pixel(REGION_SIDE * col0 + k, y);
      end
      1: begin
        // Long column track
        length = 8 + $urandom % 200;
        x = REGION_SIDE * col0 + ($urandom % 2 == 0 ? 3 : 4);
        for (int k = 0; k < length; k++) add_pixel(x, REGION_SIDE * row0 + k);
      end
      2: begin
        // Many one-record clusters open in the same columns
        int cols;
        cols = 1 + $urandom % 3;
        for (int c = 0; c < cols; c++)
        for (int r = 0; r < 20 + int'($urandom % 40); r++)
        if ($urandom % 4 != 0)
          add_pixel(REGION_SIDE * (col0 + 2 * c) + 1 + $urandom % 2,
                    REGION_SIDE * (row0 + r) + 1 + $urandom % 2);
      end
      3: begin
        // Dense block of random hitmaps
        int cols, rows;
        cols = 3 + $urandom % 8;
        rows = 3 + $urandom % 10;
        for (int c = 0; c < cols; c++)
        for (int r = 0; r < rows; r++)
        if ($urandom % 3 != 0) begin
          int key;
          key = (col0 + c) * ROW_KEY + row0 + r;
          if (col0 + c >= MATRIX_COLS || row0 + r >= MATRIX_ROWS) continue;
          if (!canvas.exists(key)) canvas[key] = '0;
          canvas[key] |= hitmap_t'($urandom) & hitmap_t'($urandom);
          if (canvas[key] == '0) canvas[key] = 16'h8001;
        end
      end
      default: begin
        // Zigzag of many short tracks over a corner
        for (int k = 0; k < 30; k++) add_shape(col0, row0, 6, 12);
      end
    endcase
  endfunction

  // Records of the canvas in raster order, with fired-pixel phases and ToT
  function automatic void canvas_records(output col_record_t recs[$], input slot_t slot);
    int keys[$];
    recs.delete();
    foreach (canvas[key]) keys.push_back(key);
    keys.sort();
    foreach (keys[k]) begin
      col_record_t r;
      if (canvas[keys[k]] == '0) continue;
      r = '0;
      r.slot = slot;
      r.col = COL_W'(keys[k] / ROW_KEY);
      r.row = ROW_W'(keys[k] % ROW_KEY);
      r.data.hitmap = canvas[keys[k]];
      for (int p = 0; p < REGION_PIXELS; p++) begin
        r.data.phase[p] = r.data.hitmap[p] ? phase_t'($urandom % PHASES) : phase_t'($urandom);
        r.data.tot[p]   = tot_t'($urandom);
      end
      recs.push_back(r);
    end
    canvas.delete();
  endfunction

  function automatic bit clear_quiet();
    if (clear) return 1'b1;
    return clear_last.size() != 0 && cycle <= clear_last[clear_last.size()-1] + CLEAR_QUIET;
  endfunction

  // One event as the event builder sends it. A clear cuts the records off,
  // after at most two more items that were already on their way.
  task automatic send_records(bit cluster_format, bit header_only, col_record_t recs[$]);
    enc_item_t   next;
    int unsigned clears_before;
    int unsigned leftover;
    if (clear_quiet()) header_only = 1'b1;
    if (recs.size() > MAX_RECORDS) begin
      int total;
      total = recs.size();
      while (recs.size() > MAX_RECORDS) recs.pop_back();
      next = '0;
      next.header = random_header(total, 1'b0);
    end else begin
      next = '0;
      next.header = random_header(header_only ? 0 : recs.size(), header_only);
    end
    if (!cluster_format) recs.shuffle();
    next.kind = ENC_HEADER;
    next.cluster = cluster_format;
    clears_before = clear_first.size();
    send(next, '0);
    if (abort || header_only) return;

    leftover = $urandom % 3;
    for (int i = 0; i <= recs.size(); i++) begin
      if (clear_first.size() != clears_before) begin
        if (leftover == 0) begin
          last_in.cut = 1'b1;
          return;
        end
        leftover--;
      end
      next = '0;
      if (i == recs.size()) next.kind = ENC_END;
      else begin
        next.kind   = ENC_RECORD;
        next.record = recs[i];
      end
      send(next, i == recs.size() ? '0 : random_fine());
      if (abort) return;
    end
  endtask

  function automatic bit pick_format();
    if (mode < 2) return mode[0];
    return $urandom % 2 == 0;
  endfunction

  task automatic random_event();
    col_record_t recs[$];
    int col0, row0, shapes;
    bit big;
    // The queue holds few events during a clear, so most wait for its end
    if (clear_quiet() && $urandom % 4 != 0) while (clear_quiet()) @(negedge clk);
    big  = ($urandom % 100) < big_pct;
    col0 = $urandom % MATRIX_COLS;
    row0 = $urandom % MATRIX_ROWS;
    if (($urandom % 100) < header_only_pct) begin
      send_records(pick_format(), 1'b1, recs);
      return;
    end
    if (big) begin
      shapes = 1 + $urandom % 4;
      for (int s = 0; s < shapes; s++) add_big_shape(col0 + int'($urandom % 8) - 4, row0);
      for (int s = 0; s < 10; s++) add_shape(col0, row0 / 2, 10, 20);
    end else begin
      int cols, rows;
      shapes = $urandom % 4 == 0 ? 0 : 1 + $urandom % 24;
      cols   = 1 + $urandom % 12;
      rows   = 1 + $urandom % 12;
      if (col0 + cols > MATRIX_COLS) col0 = MATRIX_COLS - cols;
      if (row0 + rows > MATRIX_ROWS) row0 = MATRIX_ROWS - rows;
      for (int s = 0; s < shapes; s++) add_shape(col0, row0, cols, rows);
    end
    canvas_records(recs, slot_t'($urandom));
    send_records(pick_format(), 1'b0, recs);
  endtask

  // Over a thousand records, cut to the first 1,024 in raster order as the builder does
  task automatic huge_event();
    col_record_t recs[$];
    for (int c = 0; c < 36; c++)
      for (int r = 0; r < 40; r++)
        if ($urandom % 4 != 0) begin
          canvas[(20+c)*ROW_KEY+30+r] = hitmap_t'($urandom) & hitmap_t'($urandom);
          if (canvas[(20+c)*ROW_KEY+30+r] == '0) canvas[(20+c)*ROW_KEY+30+r] = 16'h0001;
        end
    canvas_records(recs, slot_t'($urandom));
    send_records(1'b1, 1'b0, recs);
  endtask

  function automatic col_record_t directed_record(int col, int row, hitmap_t map);
    col_record_t r;
    r = '0;
    r.col = COL_W'(col);
    r.row = ROW_W'(row);
    r.data.hitmap = map;
    for (int p = 0; p < REGION_PIXELS; p++) begin
      r.data.phase[p] = phase_t'($urandom % PHASES);
      r.data.tot[p]   = tot_t'($urandom);
    end
    return r;
  endfunction

  // Directed events with their clusters worked out by hand from the rules.
  // Each cluster is written as its split mark and its members in list order.
  localparam int unsigned DIRECTED_CASES = 6;

  function automatic void directed_case(input int unsigned number, output col_record_t recs[$],
                                        output string expected[$]);
    recs.delete();
    expected.delete();
    case (number)
      0: begin
        // Two records two rows apart, merged by one in the next column
        recs.push_back(directed_record(2, 1, 16'h8000));
        recs.push_back(directed_record(2, 3, 16'h0008));
        recs.push_back(directed_record(3, 2, 16'h1001));
        expected.push_back("0 (2, 1) (2, 3) (3, 2)");
      end
      1: begin
        // Sixteen open clusters, and a seventeenth closes the oldest, whose
        // pixel on the right edge a record in the next column then touches
        recs.push_back(directed_record(10, 0, 16'h0080));
        for (int k = 1; k < 16; k++) recs.push_back(directed_record(10, 2 * k, 16'h0020));
        recs.push_back(directed_record(10, 40, 16'h0020));
        recs.push_back(directed_record(11, 0, 16'h0010));
        recs.push_back(directed_record(11, 60, 16'h0020));
        expected.push_back("1 (10, 0)");
        expected.push_back("1 (10, 2)");
        expected.push_back("1 (10, 4)");
        for (int k = 3; k < 16; k++) expected.push_back($sformatf("0 (10, %0d)", 2 * k));
        expected.push_back("0 (10, 40)");
        expected.push_back("1 (11, 0)");
        expected.push_back("0 (11, 60)");
      end
      2: begin
        // A merge frees a cluster, a new one opens, then a record touches a
        // member of the absorbed cluster and joins the survivor
        recs.push_back(directed_record(20, 0, 16'h8000));
        recs.push_back(directed_record(20, 2, 16'h8008));
        recs.push_back(directed_record(20, 5, 16'h0020));
        recs.push_back(directed_record(21, 1, 16'h1001));
        recs.push_back(directed_record(21, 2, 16'h0020));
        recs.push_back(directed_record(21, 3, 16'h0001));
        recs.push_back(directed_record(21, 30, 16'h0020));
        expected.push_back("0 (20, 0) (20, 2) (21, 1) (21, 3)");
        expected.push_back("0 (20, 5)");
        expected.push_back("0 (21, 2)");
        expected.push_back("0 (21, 30)");
      end
      3: begin
        // One record touching four clusters, three in the column before and one above
        recs.push_back(directed_record(30, 3, 16'h8000));
        recs.push_back(directed_record(30, 4, 16'h0080));
        recs.push_back(directed_record(30, 5, 16'h0008));
        recs.push_back(directed_record(31, 3, 16'h2000));
        recs.push_back(directed_record(31, 4, 16'h1111));
        expected.push_back("0 (30, 3) (30, 4) (30, 5) (31, 3) (31, 4)");
      end
      4: begin
        // Edge pixels that would touch across the first and last rows, or
        // across a column with no records, if a table index wrapped or went stale
        recs.push_back(directed_record(10, 5, 16'h0080));
        recs.push_back(directed_record(10, 79, 16'h8000));
        recs.push_back(directed_record(11, 0, 16'h0001));
        recs.push_back(directed_record(12, 5, 16'h0010));
        recs.push_back(directed_record(13, 79, 16'h1000));
        expected.push_back("0 (10, 5)");
        expected.push_back("0 (10, 79)");
        expected.push_back("0 (11, 0)");
        expected.push_back("0 (12, 5)");
        expected.push_back("0 (13, 79)");
      end
      default: begin
        // 32 open records in one cluster, then a 33rd that touches it
        string members;
        members = "1";
        for (int k = 0; k < 33; k++)
        recs.push_back(directed_record(40 + k / 2, 10 + k % 2, 16'hF00F));
        for (int k = 0; k < 32; k++)
        members = {members, $sformatf(" (%0d, %0d)", 40 + k / 2, 10 + k % 2)};
        expected.push_back(members);
        expected.push_back("1 (56, 10)");
      end
    endcase
  endfunction

  function automatic void check_model();
    for (int unsigned number = 0; number < DIRECTED_CASES; number++) begin
      col_record_t recs[$];
      string expected[$];
      string seen[$];
      cluster_c clusters[$];
      directed_case(number, recs, expected);
      reference_clusters(recs, clusters);
      foreach (clusters[k])
      seen.push_back($sformatf("%0d %s", clusters[k].split, member_list(recs, clusters[k].members)
                     ));
      seen.sort();
      expected.sort();
      if (seen != expected)
        fail($sformatf("model case %0d: clusters expected {%p} seen {%p}", number, expected, seen));
    end
  endfunction

  task automatic directed_events();
    for (int unsigned number = 0; number < DIRECTED_CASES; number++) begin
      col_record_t recs[$];
      string expected[$];
      directed_case(number, recs, expected);
      send_records(1'b1, 1'b0, recs);
    end
  endtask

  // Clears at random points, often while a header waits in the unit
  task automatic clear_now(int unsigned length);
    clear_first.push_back(cycle);
    clear = 1'b1;
    clears++;
    if (headers_in > headers_out && current != null) clears_header_waiting++;
    repeat (length) @(negedge clk);
    clear = 1'b0;
    clear_last.push_back(cycle - 1);
  endtask

  bit traffic_done = 1'b0;

  initial begin
    @(posedge rst_n);
    if (clear_pct != 0) begin
      while (!traffic_done) begin
        int unsigned wait_cycles;
        wait_cycles = 50 + $urandom % (20000 / clear_pct);
        repeat (wait_cycles) @(negedge clk);
        if (!rst_n || traffic_done) continue;
        if ($urandom % 2 == 0) begin
          int unsigned guard;
          guard = 0;
          while (!(headers_in > headers_out && current != null) && guard < 3000) begin
            @(negedge clk);
            guard++;
          end
          repeat ($urandom % 4) @(negedge clk);
        end
        clear_now(1 + ($urandom % 4 == 0 ? $urandom % 3 : $urandom % 150));
      end
    end
  end

  // Upsets

  int unsigned upsets_done = 0;
  int unsigned upsets_tried = 0;
  int unsigned upsets_pointer = 0;
  int unsigned upsets_free = 0;
  int unsigned upsets_leak = 0;

  localparam int unsigned STORE_DEPTH = $bits(u_dut.u_store.used_r);
  localparam int unsigned POINTER_W = $bits(u_dut.u_store.next_r) / STORE_DEPTH;

  // An entry in use, at random, or any entry when none is
  function automatic int unsigned entry_in_use();
    int unsigned entries[$];
    for (int unsigned e = 0; e < STORE_DEPTH; e++)
    if (u_dut.u_store.used_r[e]) entries.push_back(e);
    if (entries.size() == 0) return $urandom % STORE_DEPTH;
    return entries[$urandom%entries.size()];
  endfunction

  task automatic flip_pointer();
    int unsigned entry;
    int unsigned bit_index;
    entry = entry_in_use();
    bit_index = $urandom % POINTER_W;
    u_dut.u_store.next_r[entry][bit_index] = !u_dut.u_store.next_r[entry][bit_index];
  endtask

  // Half the flips take a free entry, which would be lost for good if the map
  // were not set up again at each header, and enough of them would leave the
  // store smaller than the open limit
  task automatic flip_free();
    int unsigned entries[$];
    bit used;
    used = upsets_free % 2 == 0;
    for (int unsigned e = 0; e < STORE_DEPTH; e++)
      if (u_dut.u_store.used_r[e] == used) entries.push_back(e);
    if (entries.size() == 0) entries.push_back($urandom % STORE_DEPTH);
    u_dut.u_store.used_r[entries[$urandom%entries.size()]] = !used;
    if (!used) upsets_leak++;
  endtask

  // The store's own assertions on its lists would stop the run at the upset,
  // so they are off from the flip to the end of the event
  // Records of the next event enter while the clusters of the current one
  // leave, so every event with items in the unit counts as upset
  task automatic deposit_upset(bit pointer);
    $assertoff(0, u_dut.u_store);
    current.upset = 1'b1;
    upset_open++;
    foreach (pending[k])
      if (!pending[k].upset) begin
        pending[k].upset = 1'b1;
        upset_open++;
      end
    upsets_done++;
    if (pointer) begin
      flip_pointer();
      upsets_pointer++;
    end else begin
      flip_free();
      upsets_free++;
    end
  endtask

  // Waits for an event with records in the unit and flips one bit while its
  // output is stalled, so its lists are full
  task automatic upset_event(bit pointer);
    bit done;
    upsets_tried++;
    done = 1'b0;
    // A small event can leave before the stall, so another one is tried
    for (int attempt = 0; attempt < 4 && !done; attempt++) begin
      col_record_t recs[$];
      for (int s = 0; s < 3; s++) add_big_shape(30 + 4 * s, 10);
      while (canvas.size() < 40) add_big_shape(30 + int'($urandom % 30), $urandom % 40);
      canvas_records(recs, slot_t'($urandom));
      fork
        send_records(1'b1, 1'b0, recs);
        begin
          int unsigned guard;
          guard = 0;
          while ((current == null || current.end_out || records_held < 20) && guard < 20000) begin
            @(negedge clk);
            guard++;
          end
          if (current != null && !current.end_out) begin
            stall_left = 200 + $urandom % 200;
            repeat ($urandom % 100) @(negedge clk);
            if (current != null && !current.end_out) begin
              deposit_upset(pointer);
              done = 1'b1;
            end
          end
        end
      join
    end
    if (!done) fail("upset not deposited");
  endtask

  // Reset with traffic in flight, then a header in the first cycle after it
  task automatic reset_in_traffic();
    int unsigned delay;
    delay = 20 + $urandom % 400;
    fork
      for (int e = 0; e < 6; e++) random_event();
    join_none
    repeat (delay) @(negedge clk);
    abort = 1'b1;
    disable fork;
    rst_n = 1'b0;
    in_valid = 1'b0;
    repeat (1 + $urandom % 4) @(negedge clk);
    if (out_valid) fail("o_item_valid high in reset");
    pending.delete();
    current = null;
    last_in = null;
    records_held = 0;
    items_in = 0;
    items_out = 0;
    headers_in = 0;
    headers_out = 0;
    abort = 1'b0;
    rst_n = 1'b1;
    random_event();
  endtask

  // Records per cycle with no input gaps and the output always ready,
  // reported without a target
  bit measuring = 1'b0;
  longint unsigned measure_held = 0;
  longint unsigned measure_records = 0;

  always @(posedge clk)
    if (measuring && rst_n) begin
      if (in_valid && !in_ready && in_item.kind == ENC_RECORD) measure_held++;
      if (in_valid && in_ready && in_item.kind == ENC_RECORD) measure_records++;
    end

  task automatic rate_phase(bit cluster_format);
    int unsigned saved[5];
    longint unsigned start;
    saved = '{gap_pct, ready_pct, stall_pm, header_only_pct, mode};
    gap_pct = 0;
    ready_pct = 100;
    stall_pm = 0;
    header_only_pct = 0;
    mode = cluster_format;
    while (stall_left != 0) @(negedge clk);
    measure_held = 0;
    measure_records = 0;
    start = cycle;
    measuring = 1'b1;
    for (int e = 0; e < 300; e++) random_event();
    drain();
    measuring = 1'b0;
    $display("cluster: format %0d at full rate, %0d records in %0d cycles, a record held in %0d",
             cluster_format, measure_records, cycle - start, measure_held);
    {gap_pct, ready_pct, stall_pm, header_only_pct, mode} = {
      saved[0], saved[1], saved[2], saved[3], saved[4]
    };
  endtask

  function automatic bit waiting();
    if (pending.size() != 0 || in_valid) return 1'b1;
    if (current == null) return 1'b0;
    return current.end_in && !current.end_out && !cleared(current);
  endfunction

  // Every event out, then the output quiet for a while, because an event cut
  // by a clear can still send records that were on their way out
  task automatic drain();
    int unsigned guard;
    int unsigned quiet;
    guard = 0;
    quiet = 0;
    while ((waiting() || quiet < 32) && guard < 200000) begin
      @(negedge clk);
      guard++;
      if (out_valid || stall_left != 0 || waiting()) quiet = 0;
      else quiet++;
    end
    if (guard == 200000) fail($sformatf("drain timed out with %0d events waiting", pending.size()));
    if (current != null) begin
      finalize(current);
      current = null;
    end
  endtask

  function automatic void require(bit condition, string what);
    if (!condition) fail($sformatf("run did not reach its case: %s", what));
  endfunction

  initial begin
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("events=%d", events));
    void'($value$plusargs("mode=%d", mode));
    void'($value$plusargs("gap_pct=%d", gap_pct));
    void'($value$plusargs("ready_pct=%d", ready_pct));
    void'($value$plusargs("stall_pm=%d", stall_pm));
    void'($value$plusargs("stall_max=%d", stall_max));
    void'($value$plusargs("big_pct=%d", big_pct));
    void'($value$plusargs("huge=%d", huge_events));
    void'($value$plusargs("header_only_pct=%d", header_only_pct));
    void'($value$plusargs("clear_pct=%d", clear_pct));
    void'($value$plusargs("upsets=%d", upsets));
    void'($value$plusargs("directed=%d", directed));
    void'($value$plusargs("resets=%d", reset_rounds));
    void'($value$plusargs("max_items=%d", max_items));
    void'($value$plusargs("rate=%d", rate));
    void'($urandom(seed));
    // Items dropped by a clear or an upset would count as held
    count_held = clear_pct == 0 && upsets == 0;
    check_model();
    model_clusters = 0;
    model_record_limit = 0;
    model_cluster_limit = 0;
    model_touch_split = 0;
    model_merges = 0;
    model_merge_max = 0;
    model_largest = 0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);

    if (directed != 0) directed_events();
    for (int unsigned e = 0; e < events; e++) begin
      random_event();
      if (huge_events != 0 && e % (events / huge_events + 1) == events / (2 * huge_events))
        huge_event();
      if (upsets_tried < upsets && longint'(e) * upsets >= longint'(upsets_tried) * events) begin
        upset_event(upsets_done % 2 == 0);
        for (int k = 0; k < 3; k++) random_event();
      end
    end
    drain();
    count_held = 1'b0;
    if (rate != 0) begin
      rate_phase(1'b0);
      rate_phase(1'b1);
    end

    for (int unsigned r = 0; r < reset_rounds; r++) begin
      reset_in_traffic();
      for (int k = 0; k < 20; k++) random_event();
      drain();
    end
    traffic_done = 1'b1;
    while (clear) @(negedge clk);
    drain();

    // What each run is for
    require(events_exact > events / 2, "most events checked exactly");
    if (mode != 0) require(clusters_checked > 0, "clusters checked");
    if (mode != 1) require(events_plain > 0, "plain events checked");
    if (big_pct != 0 && mode != 0) begin
      require(model_record_limit > 0, "32-record limit");
      require(model_cluster_limit > 0, "16-cluster limit");
      require(model_touch_split > 0, "record touching a cluster closed split");
      require(splits_checked > 0, "split clusters checked");
    end
    if (directed != 0) require(model_merge_max >= 4, "record joining four clusters");
    if (stall_pm != 0 && mode != 0 && clear_pct == 0 && upsets == 0)
      require(records_held_max >= CLUSTER_STORE_DEPTH, "store filled");
    if (clear_pct != 0) begin
      require(events_cleared > 0, "events cut by a clear");
      require(clears_header_waiting > 0, "clear while a header waits");
      require(events_cut_exact > 0, "event cut before its header entered");
    end
    if (upsets != 0) begin
      require(upsets_done == upsets, "every upset deposited");
      require(error_pulses > 0, "walk error counted after a pointer upset");
      require(upsets_leak > CLUSTER_STORE_DEPTH - CLUSTER_OPEN_RECORDS,
              "free entries taken by upsets");
    end
    if (error_pulses_clean != 0)
      fail($sformatf("%0d internal error pulses outside events with an upset", error_pulses_clean));
    if (mode != 0) require(header_delay_known, "header delay through an empty unit measured");
    if (stall_pm != 0 && mode != 0) require(wait_delay_known, "header delay after a wait measured");
    if (max_items != 0 && items_held_max > max_items)
      fail($sformatf("%0d items held, more than the %0d specified", items_held_max, max_items));

    $display("cluster: %0d events in, %0d exact (%0d cluster, %0d plain), %0d header-only",
             events_in, events_exact, events_cluster, events_plain, events_header_only);
    $display("cluster: %0d clusters and %0d split clusters checked, %0d records", clusters_checked,
             splits_checked, records_checked);
    $display("cluster: model %0d clusters, %0d closed at 32 records, %0d at 16 clusters, %0d",
             model_clusters, model_record_limit, model_cluster_limit, model_touch_split);
    $display(
        "cluster:   touching a split cluster, %0d merges, at most %0d clusters in one, largest %0d",
        model_merges, model_merge_max, model_largest);
    $display("cluster: %0d clears (%0d with a header waiting), %0d events cut, %0d clusters before",
             clears, clears_header_waiting, events_cleared, cleared_clusters_checked);
    $display("cluster: %0d events cut before their header entered, checked exactly",
             events_cut_exact);
    $display("cluster: %0d records taken before a clear and sent after it", records_after_clear);
    $display(
        "cluster: %0d upsets (%0d pointer, %0d used map, %0d of them free entries), %0d events",
        upsets_done, upsets_pointer, upsets_free, upsets_leak, events_upset);
    $display("cluster: %0d internal error pulses", error_pulses);
    $display("cluster: at most %0d items and %0d records held", items_held_max, records_held_max);
    $display("cluster: header delay %0d through an empty unit (%0d seen), %0d after a wait (%0d)",
             header_delay, header_delay_seen, wait_delay, wait_delay_seen);
    if (failures != 0) $fatal(1, "cluster seed %0d: %0d failures", seed, failures);
    $display("PASS");
    $finish;
  end

  initial begin
    #(longint'(2 * HALF_PERIOD) * WATCHDOG_CYCLES);
    $fatal(1, "cluster seed %0d: watchdog at cycle %0d", seed, cycle);
  end

endmodule
