// Scoreboard: received events and replies against the reference model
package sgr_scoreboard_pkg;
  import sgr_tb_pkg::*;
  import sgr_model_pkg::*;

  localparam int unsigned FIRST_COUNTER_ADDR = 16;
  localparam int unsigned LAST_COUNTER_ADDR = 28;

  // A CTRL write decoded in d reaches the encoder in d + 2, a header frame is
  // filled at least 2 cycles after its take, and the tenth event word before
  // it at least 1 cycle before. The header of an external trigger's event is
  // not taken before the earliest cycle that the model gives for it. Where
  // the testbench sees the framer, a header enters it at least 1 cycle after
  // its take.
  localparam longint unsigned FINE_WRITE_DELAY = 2;
  localparam longint unsigned FINE_HEADER_LEAD = 2;
  localparam longint unsigned FINE_ENTRY_LEAD = 1;
  localparam longint unsigned FINE_TENTH_LAG = 1;

  // A window edge as it was read out: the reported count of its event and
  // the phase and ToT of its pixel
  typedef struct {
    tb_hit_t hit;
    bit [31:0] count;
    int unsigned phase;
    int unsigned tot;
  } loose_seen_t;

  class sgr_scoreboard;
    string setup;
    int unsigned seed;
    int unsigned events_checked;
    int unsigned records_checked;
    int unsigned replies_checked;
    int unsigned replies_dropped;
    int unsigned pixcfg_by_arrival;
    int unsigned dropped_seen;
    int unsigned incomplete_seen;
    int unsigned overflow_seen;
    int unsigned cut_seen;
    int unsigned lost_seen;
    int unsigned truncated_seen;
    longint unsigned hits_read;

    // Window edges near early strobes, by model id, and the crossings whose
    // events arrived whole, so that every edge with all three of its
    // crossings among them must have been read
    bit loose_used[int];
    loose_hit_t loose_known[int];
    bit whole_crossing[longint];
    loose_seen_t loose_seen[$];

    // Streaming use: received events, checked in order once the model has
    // settled them
    tb_event_t received[$];
    int unsigned next_check = 0;

    // The environment self-test counts failures instead of stopping
    bit count_only = 0;
    int unsigned failures = 0;

    // Earliest cycle in which the previous event's header can have been
    // taken, given the flags seen so far, and that event's data words
    longint unsigned fine_take = 0;
    int unsigned fine_words = 0;
    bit fine_event = 0;
    int unsigned fine_events = 0;
    int unsigned fine_either = 0;
    int unsigned fine_records = 0;
    longint unsigned fine_narrowest = 64'hFFFF_FFFF_FFFF_FFFF;

    // Earliest cycle in which the previous event can have been taken from
    // the event queue, given the formats seen so far
    longint unsigned mode_take = 0;
    int unsigned cluster_events = 0;
    int unsigned plain_events = 0;
    int unsigned mode_either = 0;
    int unsigned cluster_cut_events = 0;
    int unsigned cluster_truncated_events = 0;
    cluster_stats_t cluster_cover;

    function new(string setup, int unsigned seed);
      this.setup = setup;
      this.seed = seed;
    endfunction

    function void fail(longint unsigned cycle, string what);
      if (count_only) begin
        failures++;
        return;
      end
      $fatal(1, "FAIL [%s seed %0d] cycle %0d: %s", setup, seed, cycle, what);
    endfunction

    function string header_text(bit [31:0] count, bit [5:0] tag, bit [5:0] event_num);
      return $sformatf("count %0d tag %0d event %0d", count, tag, event_num);
    endfunction

    function string flags_text(tb_event_t ev);
      return $sformatf("dropped %0d overflow %0d truncated %0d internal %0d lost %0d incomplete %0d records %0d",
                       ev.dropped, ev.overflow, ev.truncated, ev.internal, ev.lost, ev.incomplete,
                       ev.record_count);
    endfunction

    function string record_text(tb_record_t rec);
      string text = $sformatf("(%0d,%0d) map %04h", rec.col, rec.row, rec.hitmap);
      for (int p = 0; p < 16; p++) begin
        if (!rec.hitmap[p]) continue;
        text = {text, $sformatf(" p%0d:%0d/%0d", p, rec.phase[p], rec.tot[p])};
        if (fine_event) text = {text, $sformatf("/%0d", rec.code[p])};
      end
      return text;
    endfunction

    // Bit 5 as the encoder sees it in a cycle
    function bit fine_in_force(exp_event_t exp, longint unsigned cycle);
      bit value = 0;
      foreach (exp.fine_write_cycle[n])
        if (exp.fine_write_cycle[n] + FINE_WRITE_DELAY <= cycle) value = exp.fine_write_value[n];
      return value;
    endfunction

    // The header flag must be bit 5 in some take cycle that the fill cycles
    // allow and that follows the previous event's take and data words.
    // Keeping the earliest such cycle is exact, because the only link between
    // events is a lower bound on the next take that grows with this one.
    function void check_fine_flag(int k, exp_event_t exp, tb_event_t got, string what);
      longint unsigned lo = 0;
      longint unsigned hi = 64'hFFFF_FFFF_FFFF_FFFF;
      longint unsigned take;
      bit found = 0;
      bit other = 0;
      fine_event = got.fine;
      if (got.fine) fine_events++;
      if (k == 0) begin
        fine_take = 0;
        fine_words = 0;
      end else begin
        lo = fine_take + 1 + fine_words;
      end
      if (got.tenth_known && frame_fill(got.tenth_port_cycle, got.tenth_lane) + FINE_TENTH_LAG > lo)
        lo = frame_fill(got.tenth_port_cycle, got.tenth_lane) + FINE_TENTH_LAG;
      if (exp.external && exp.earliest_take > lo) lo = exp.earliest_take;

      // upper bounds, from the header frame's fill and its entry into the framer
      if (got.fill_known) hi = frame_fill(got.header_port_cycle, got.header_lane) - FINE_HEADER_LEAD;
      if (got.framer_known && got.framer_cycle - FINE_ENTRY_LEAD < hi) hi = got.framer_cycle - FINE_ENTRY_LEAD;
      if (lo > hi) begin
        fail(got.header_cycle, $sformatf("%s header must be taken from cycle %0d on and by cycle %0d, which no cycle fits",
                                         what, lo, hi));
      end else if (hi - lo + 1 < fine_narrowest) begin
        fine_narrowest = hi - lo + 1;
      end

      // candidates: lo itself and every cycle in which a write reaches the encoder
      take = lo;
      if (lo <= hi) begin
        if (fine_in_force(exp, take) == got.fine) found = 1;
        else other = 1;
        foreach (exp.fine_write_cycle[n]) begin
          longint unsigned at = exp.fine_write_cycle[n] + FINE_WRITE_DELAY;
          if (at <= lo || at > hi) continue;
          if (fine_in_force(exp, at) != got.fine) other = 1;
          else if (!found) begin
            take = at;
            found = 1;
          end
        end
        if (!found)
          fail(got.header_cycle, $sformatf("%s fine flag %0d, but CTRL bit 5 is %0d in every take cycle from %0d to %0d",
                                           what, got.fine, !got.fine, lo, hi));
      end
      if (found && other) fine_either++;
      fine_take = take;
      fine_words = got.data_words;
    endfunction

    // CTRL bit 6 as the event builder sees it in a cycle
    function bit cluster_in_force(exp_event_t exp, longint unsigned cycle);
      bit value = 0;
      foreach (exp.fine_write_cycle[n])
        if (exp.fine_write_cycle[n] + CLUSTER_WRITE_DELAY <= cycle) value = exp.cluster_write_value[n];
      return value;
    endfunction

    // The format bit must be bit 6 in some cycle b(n) that the bounds of
    // Leaving the event queue allow and that follows the previous event's
    // take. As with the fine flag, keeping the earliest such cycle is exact.
    // A header-only event shows no format but still takes a cycle.
    function void check_cluster_mode(int k, exp_event_t exp, tb_event_t got, string what);
      longint unsigned lo = 0;
      longint unsigned hi = 64'hFFFF_FFFF_FFFF_FFFF;
      longint unsigned take;
      bit found = 0;
      bit other = 0;
      if (k != 0) lo = mode_take + 1;
      if (exp.external && exp.decode_cycle + QUEUE_DECISION_DELAY + 1 > lo)
        lo = exp.decode_cycle + QUEUE_DECISION_DELAY + 1;
      if (got.take_floor_known && got.take_floor_cycle > FRAME_LAST_BYTE + FILL_LEAD &&
          got.take_floor_cycle - FRAME_LAST_BYTE - FILL_LEAD + 1 > lo)
        lo = got.take_floor_cycle - FRAME_LAST_BYTE - FILL_LEAD + 1;
      if (got.fill_known) hi = frame_fill(got.header_port_cycle, got.header_lane) - QUEUE_TAKE_LEAD;
      if (lo > hi) begin
        fail(got.header_cycle, $sformatf("%s must have left the event queue from cycle %0d on and by cycle %0d, which no cycle fits",
                                         what, lo, hi));
        mode_take = lo;
        return;
      end
      take = lo;
      if (got.format_known) begin
        if (got.clustered) cluster_events++;
        else plain_events++;
        if (cluster_in_force(exp, take) == got.clustered) found = 1;
        else other = 1;
        foreach (exp.fine_write_cycle[n]) begin
          longint unsigned at = exp.fine_write_cycle[n] + CLUSTER_WRITE_DELAY;
          if (at <= lo || at > hi) continue;
          if (cluster_in_force(exp, at) != got.clustered) other = 1;
          else if (!found) begin
            take = at;
            found = 1;
          end
        end
        if (!found)
          fail(got.header_cycle, $sformatf("%s format bit %0d, but CTRL bit 6 is %0d in every take cycle from %0d to %0d",
                                           what, got.clustered, !got.clustered, lo, hi));
        if (found && other) mode_either++;
      end
      mode_take = take;
    endfunction

    function string cluster_text(tb_record_t records[$], int unsigned members[$], bit split);
      string text = split ? "split" : "whole";
      foreach (members[m]) text = {text, $sformatf(" (%0d,%0d)", records[members[m]].col, records[members[m]].row)};
      return text;
    endfunction

    // A cluster-format event: the first 1,024 records in raster order when
    // truncated, and the clusters that the model builds from the records
    // received, matched by first member. Members and split marks are exact,
    // the order of the clusters is free.
    function void check_clusters(exp_event_t exp, tb_event_t got, bit cut, string what);
      exp_cluster_t want[$];
      int by_first[int];
      bit used[];
      int unsigned got_members[$];
      longint unsigned at = got.header_cycle;
      cluster_stats_t stats;

      if (!got.format_known || !got.clustered) return;
      if (got.truncated) begin
        int unsigned last_key = 0;
        bit received[int];
        cluster_truncated_events++;
        foreach (got.records[r]) begin
          received[raster_key(got.records[r])] = 1;
          if (raster_key(got.records[r]) > last_key) last_key = raster_key(got.records[r]);
        end
        foreach (exp.records[e])
          if (exp.records[e].status == REC_MUST && raster_key(exp.records[e].rec) < last_key &&
              !received.exists(raster_key(exp.records[e].rec)))
            fail(at, $sformatf("%s truncated in raster order without record %s, which comes before (%0d,%0d)", what,
                               record_text(exp.records[e].rec), last_key / 256, last_key % 256));
      end
      if (cut) begin
        cluster_cut_events++;
        return;
      end

      stats = cluster_cover;
      build_clusters(got.records, want, stats);
      cluster_cover = stats;
      used = new[want.size()];
      foreach (want[n]) by_first[raster_key(got.records[want[n].members[0]])] = n;
      foreach (got.clusters[k]) begin
        int unsigned first_key = raster_key(got.records[got.clusters[k].first]);
        int n;
        got_members.delete();
        for (int m = 0; m < got.clusters[k].size; m++) got_members.push_back(got.clusters[k].first + m);
        if (!by_first.exists(first_key)) begin
          fail(at, $sformatf("%s cluster %s does not start a cluster of the model", what,
                             cluster_text(got.records, got_members, got.clusters[k].split)));
          continue;
        end
        n = by_first[first_key];
        used[n] = 1;
        if (got_members != want[n].members || got.clusters[k].split != want[n].split)
          fail(at, $sformatf("%s cluster expected %s, seen %s", what, cluster_text(got.records, want[n].members,
                             want[n].split), cluster_text(got.records, got_members, got.clusters[k].split)));
      end
      foreach (want[n])
        if (!used[n])
          fail(at, $sformatf("%s cluster %s not received as one", what, cluster_text(got.records, want[n].members,
                                                                                     want[n].split)));
    endfunction

    // Takes a received pixel as a window edge of that pixel whose crossings
    // include the event's, the earliest one not read yet
    function bit take_loose(exp_event_t exp, tb_record_t got, int p, bit [31:0] count);
      int chosen = -1;
      loose_seen_t seen;
      foreach (exp.loose[n])
        if (exp.loose[n].hit.col == got.col && exp.loose[n].hit.row == got.row && exp.loose[n].hit.pixel == p &&
            !loose_used.exists(int'(exp.loose[n].id)) &&
            (chosen < 0 || exp.loose[n].hit.crossing < exp.loose[chosen].hit.crossing))
          chosen = n;
      if (chosen < 0 || got.phase[p] > 8) return 0;
      if (fine_event && got.code[p] != TB_FINE_W_MAX'(exp.loose[chosen].hit.code)) return 0;
      loose_used[int'(exp.loose[chosen].id)] = 1;
      seen.hit = exp.loose[chosen].hit;
      seen.count = count;
      seen.phase = got.phase[p];
      seen.tot = got.tot[p];
      loose_seen.push_back(seen);
      return 1;
    endfunction

    // Every window edge whose three crossings all came in whole events must
    // have been read in one of them, unless its region may have been full
    function void check_loose_read();
      foreach (loose_known[id]) begin
        longint c = longint'(loose_known[id].hit.crossing);
        if (loose_used.exists(id) || loose_known[id].may_lost) continue;
        if (!whole_crossing.exists(c - 1) || !whole_crossing.exists(c) || !whole_crossing.exists(c + 1)) continue;
        fail(0, $sformatf("edge in cycle %0d of crossing %0d near an early strobe, pixel %0d of region (%0d,%0d), not read in the events of crossings %0d to %0d",
                          loose_known[id].hit.cycle, c, loose_known[id].hit.pixel, loose_known[id].hit.col,
                          loose_known[id].hit.row, c - 1, c + 1));
      end
    endfunction

    // A record with no expected record of its region must be loose hits alone
    function bit all_loose(exp_event_t exp, tb_record_t got, bit [31:0] count);
      for (int p = 0; p < 16; p++) if (got.hitmap[p] && !take_loose(exp, got, p, count)) return 0;
      return 1;
    endfunction

    // Every expected pixel with its phase and ToT, unless the ToT is free,
    // and any other pixel as a loose hit. Returns what differs.
    function string record_mismatch(exp_event_t exp, exp_record_t want, tb_record_t got, bit [31:0] count);
      for (int p = 0; p < 16; p++) begin
        if (want.rec.hitmap[p] && !got.hitmap[p]) return $sformatf("pixel %0d missing", p);
        if (want.rec.hitmap[p] && want.rec.phase[p] != got.phase[p]) return $sformatf("phase of pixel %0d", p);
        if (want.rec.hitmap[p] && !want.tot_free[p] && want.rec.tot[p] != got.tot[p])
          return $sformatf("ToT of pixel %0d", p);
        if (fine_event && want.rec.hitmap[p] && want.rec.code[p] != got.code[p])
          return $sformatf("fine code of pixel %0d", p);
        if (!want.rec.hitmap[p] && got.hitmap[p] && !take_loose(exp, got, p, count))
          return $sformatf("pixel %0d not driven in this crossing", p);
      end
      return "";
    endfunction

    // One event against its expectation
    function void check_event(int k, exp_event_t exp, tb_event_t got, bit may_be_partial);
      longint unsigned at = got.header_cycle;
      string what = $sformatf("event %0d (trigger crossing %0d, selected %0d, decoded %0d)", k,
                              exp.trigger_crossing, exp.selected, exp.decode_cycle);
      bit header_only;
      bit cut;
      bit seen[];
      int expected_at[int];
      int unsigned missing_overflow = 0;
      int unsigned missing_free = 0;
      bit must_overflow;
      bit may_overflow;
      int unsigned certain_records = 0;
      bit may_truncate = exp.records.size() > MAX_RECORDS;
      bit must_truncate;

      check_fine_flag(k, exp, got, what);
      check_cluster_mode(k, exp, got, what);
      if (got.count != exp.count || got.tag != exp.tag || got.event_num != exp.event_num)
        fail(at, $sformatf("%s header expected %s, seen %s", what, header_text(exp.count, exp.tag, exp.event_num),
                           header_text(got.count, got.tag, got.event_num)));
      if (got.internal != exp.internal || got.lost != exp.lost)
        fail(at, $sformatf("%s expected internal %0d lost %0d, seen %s", what, exp.internal, exp.lost,
                           flags_text(got)));
      if (exp.must_dropped && !got.dropped)
        fail(at, $sformatf("%s expected a dropped event (every slot taken), seen %s", what, flags_text(got)));
      if (got.lost) lost_seen++;
      if (got.truncated) truncated_seen++;
      foreach (exp.records[e]) if (exp.records[e].status == REC_MUST) certain_records++;
      must_truncate = certain_records > MAX_RECORDS;
      if ((must_truncate && !got.truncated) || (!may_truncate && got.truncated))
        fail(at, $sformatf("%s truncated flag, expected %0d, seen %s", what, must_truncate, flags_text(got)));
      if (got.truncated && got.record_count != MAX_RECORDS)
        fail(at, $sformatf("%s truncated event counts %0d records, expected %0d", what, got.record_count,
                           MAX_RECORDS));

      // header-only outcomes
      header_only = got.dropped || got.incomplete;
      if (got.incomplete) begin
        if (!exp.may_incomplete || got.dropped || got.overflow)
          fail(at, $sformatf("%s incomplete event not allowed here (may be incomplete %0d), seen %s", what,
                             exp.may_incomplete, flags_text(got)));
        incomplete_seen++;
      end else if (got.dropped) begin
        if (!exp.may_dropped)
          fail(at, $sformatf("%s dropped event not allowed here, seen %s", what, flags_text(got)));
        if (exp.certain_lost > 0 && !got.overflow && !exp.clear_window)
          fail(at, $sformatf("%s %0d records surely lost, overflow flag expected, seen %s", what,
                             exp.certain_lost, flags_text(got)));
        if (exp.certain_lost == 0 && exp.possible_lost == 0 && got.overflow && !exp.clear_window && !exp.may_cut)
          fail(at, $sformatf("%s no record can be lost, overflow flag not expected, seen %s", what, flags_text(got)));
        dropped_seen++;
      end else if (!exp.may_data) begin
        fail(at, $sformatf("%s expected a header-only event (dropped %0d incomplete %0d), seen %s", what,
                           exp.may_dropped, exp.may_incomplete, flags_text(got)));
      end
      if (header_only) begin
        if (got.record_count != 0 || got.records.size() != 0)
          fail(at, $sformatf("%s header-only event with records, seen %s and %0d records", what, flags_text(got),
                             got.records.size()));
        events_checked++;
        return;
      end

      // records, matched by region
      seen = new[exp.records.size()];
      foreach (exp.records[e]) expected_at[exp.records[e].rec.col * 65536 + exp.records[e].rec.row] = e;
      foreach (got.records[r]) begin
        int key = got.records[r].col * 65536 + got.records[r].row;
        int found;
        string differs;
        if (!expected_at.exists(key)) begin
          if (all_loose(exp, got.records[r], got.count)) hits_read += $countones(got.records[r].hitmap);
          else fail(at, $sformatf("%s unexpected record %s", what, record_text(got.records[r])));
          continue;
        end
        found = expected_at[key];
        if (seen[found])
          fail(at, $sformatf("%s record read twice %s", what, record_text(got.records[r])));
        seen[found] = 1;
        differs = record_mismatch(exp, exp.records[found], got.records[r], got.count);
        if (differs != "")
          fail(at, $sformatf("%s record expected %s, seen %s (%s)", what, record_text(exp.records[found].rec),
                             record_text(got.records[r]), differs));
        hits_read += $countones(got.records[r].hitmap);
        records_checked++;
        if (fine_event) fine_records++;
      end
      cut = got.records.size() < got.record_count;
      if (cut && !(exp.may_cut || may_be_partial))
        fail(at, $sformatf("%s header counts %0d records, %0d received", what, got.record_count, got.records.size()));
      if (got.records.size() > got.record_count)
        fail(at, $sformatf("%s header counts %0d records, %0d received", what, got.record_count, got.records.size()));
      if (cut) cut_seen++;
      check_clusters(exp, got, cut || may_be_partial, what);
      foreach (exp.records[e]) begin
        if (seen[e]) continue;
        case (exp.records[e].status)
          REC_MUST: begin
            if (!(exp.may_cut || may_be_partial || got.truncated))
              fail(at, $sformatf("%s missing record %s", what, record_text(exp.records[e].rec)));
          end
          REC_OVERFLOW: if (!got.truncated) missing_overflow++;
          default: missing_free++;
        endcase
      end
      if (!cut && got.record_count != got.records.size())
        fail(at, $sformatf("%s record count expected %0d, seen %0d", what, got.records.size(), got.record_count));

      // an event that arrived whole carries every window edge recorded with its crossing
      foreach (exp.loose[n]) loose_known[int'(exp.loose[n].id)] = exp.loose[n];
      if (!cut && !got.truncated && !may_be_partial && !exp.may_cut && !exp.clear_window)
        whole_crossing[exp.selected] = 1;

      // overflow flag, exact unless a clear, a cut or a truncation leaves it open
      must_overflow = exp.certain_lost > 0 || missing_overflow > 0;
      may_overflow = must_overflow || (got.truncated && exp.possible_lost > 0);
      foreach (exp.loose[n]) if (exp.loose[n].may_lost) may_overflow = 1;
      if (exp.clear_window || exp.may_cut || may_be_partial) begin
        must_overflow = exp.certain_lost > 0 && !exp.clear_window;
        may_overflow = 1;
      end
      if (must_overflow && !got.overflow)
        fail(at, $sformatf("%s overflow flag expected (%0d surely lost, %0d missing), seen %s", what,
                           exp.certain_lost, missing_overflow, flags_text(got)));
      if (!may_overflow && got.overflow)
        fail(at, $sformatf("%s overflow flag not expected, seen %s", what, flags_text(got)));
      if (got.overflow) overflow_seen++;
      events_checked++;
    endfunction

    // The whole stream: one event per trigger, in trigger order
    function void check_events(exp_event_t exp[$], tb_event_t got[$], bit prefix_only);
      if (!prefix_only && got.size() != exp.size())
        fail(got.size() > 0 ? got[got.size()-1].header_cycle : 0,
             $sformatf("expected %0d events, received %0d", exp.size(), got.size()));
      if (got.size() > exp.size())
        fail(got[exp.size()].header_cycle, $sformatf("expected %0d events, received %0d (next %s)", exp.size(),
                                                     got.size(), header_text(got[exp.size()].count,
                                                     got[exp.size()].tag, got[exp.size()].event_num)));
      foreach (got[k]) if (k < exp.size()) check_event(k, exp[k], got[k], prefix_only && k == got.size() - 1);
      if (!prefix_only) check_loose_read();
    endfunction

    // Replies in read order, except that PIXCFG_DATA replies may be overtaken,
    // less the reads that found the reply FIFO full
    function void check_replies(exp_reply_t exp[$], tb_service_t got[$]);
      int match[$];
      string mismatch;
      longint unsigned mismatch_cycle;
      string model_error;
      settle_reply_drops(exp, got, match, mismatch, mismatch_cycle, model_error, pixcfg_by_arrival);
      if (mismatch != "") fail(mismatch_cycle, mismatch);
      if (model_error != "") fail(0, $sformatf("model: %s", model_error));
      foreach (exp[n]) begin
        tb_service_t seen;
        if (match[n] < 0) begin
          replies_dropped++;
          continue;
        end
        seen = got[match[n]];
        if (!exp[n].dont_care && (seen.value < exp[n].lo || seen.value > exp[n].hi))
          fail(seen.cycle, $sformatf("reply %0d (read decoded %0d) expected addr %02h value %04h..%04h, seen addr %02h value %04h",
                                     n, exp[n].decode_cycle, exp[n].addr, exp[n].lo, exp[n].hi, seen.addr,
                                     seen.value));
        replies_checked++;
      end
    endfunction

    // Monitoring counters in service frames rotate 0x10 to 0x1C from 0x10
    function void check_rotation(tb_service_t got[$]);
      int unsigned next = FIRST_COUNTER_ADDR;
      foreach (got[n]) begin
        if (got[n].is_reply) continue;
        if (got[n].addr != next)
          fail(got[n].cycle, $sformatf("counter service frame %0d expected address %02h, seen %02h", n, next,
                                       got[n].addr));
        next = (got[n].addr == LAST_COUNTER_ADDR) ? FIRST_COUNTER_ADDR : got[n].addr + 1;
      end
    endfunction

    // Streaming use: one received event
    function void add_event(tb_event_t got);
      received.push_back(got);
    endfunction

    // Every received event that the model has settled
    function void check_ready(sgr_ref_model model);
      foreach (model.errors[n]) fail(0, $sformatf("model: %s", model.errors[n]));
      while (next_check < received.size() && model.event_ready(next_check)) begin
        model.settle_event(next_check);
        check_event(next_check, model.events[next_check], received[next_check], 0);
        next_check++;
      end
    endfunction

    // End of a streaming run: the rest of the events, the replies and the
    // counter rotation
    function void finish(sgr_ref_model model, tb_service_t services[$], bit check_counter_rotation = 1);
      model.finish();
      foreach (model.errors[n]) fail(0, $sformatf("model: %s", model.errors[n]));
      if (received.size() > model.events.size())
        fail(received[model.events.size()].header_cycle,
             $sformatf("expected %0d events, received %0d (next %s)", model.events.size(), received.size(),
                       header_text(received[model.events.size()].count, received[model.events.size()].tag,
                                   received[model.events.size()].event_num)));
      if (received.size() < model.events.size())
        fail(received.size() > 0 ? received[received.size()-1].header_cycle : 0,
             $sformatf("expected %0d events, received %0d", model.events.size(), received.size()));
      for (; next_check < received.size(); next_check++)
        check_event(next_check, model.events[next_check], received[next_check], 0);
      check_loose_read();
      check_replies(model.replies, services);
      if (check_counter_rotation) check_rotation(services);
    endfunction

    // Figures of the rate test, from the events checked so far
    function longint unsigned hits_in_triggered_crossings(sgr_ref_model model);
      longint unsigned total = 0;
      for (int k = 0; k < int'(events_checked) && k < model.events.size(); k++) total += model.events[k].hits;
      return total;
    endfunction

    function real readout_fraction(sgr_ref_model model);
      longint unsigned total = hits_in_triggered_crossings(model);
      return (total == 0) ? 1.0 : real'(hits_read) / real'(total);
    endfunction

    function void rate_report(sgr_ref_model model);
      $display("rate [%s seed %0d]: %0d hits in triggered crossings, %0d read out (%.4f%%); %0d events, %0d dropped, %0d lost triggers (%0d lost flags), %0d incomplete, %0d with overflow, %0d truncated",
               setup, seed, hits_in_triggered_crossings(model), hits_read, 100.0 * readout_fraction(model),
               events_checked, dropped_seen, model.lost_cycles.size(), lost_seen, incomplete_seen, overflow_seen,
               truncated_seen);
    endfunction

    function void summary();
      $display("scoreboard [%s seed %0d]: %0d events, %0d records, %0d replies checked, %0d reads dropped; %0d dropped, %0d incomplete, %0d overflow, %0d cut; %0d events and %0d records with fine codes, %0d events that may take either format, fewest take cycles %0d",
               setup, seed, events_checked, records_checked, replies_checked, replies_dropped, dropped_seen,
               incomplete_seen, overflow_seen, cut_seen, fine_events, fine_records, fine_either,
               (fine_narrowest == 64'hFFFF_FFFF_FFFF_FFFF) ? 0 : fine_narrowest);
      cluster_summary();
    endfunction

    // Cover counts of the cluster rules over the events checked, for the
    // tests to read or print
    function void cluster_summary();
      $display("clusters [%s seed %0d]: %0d cluster-format and %0d plain data events, %0d that may take either, %0d cut, %0d truncated; %0d clusters, %0d of several records, merges of 2/3/4 %0d/%0d/%0d, corner touches %0d, splits by records %0d, by clusters %0d, by touch %0d, escapes %0d",
               setup, seed, cluster_events, plain_events, mode_either, cluster_cut_events, cluster_truncated_events,
               cluster_cover.clusters, cluster_cover.multi_member, cluster_cover.merges[2], cluster_cover.merges[3], cluster_cover.merges[4],
               cluster_cover.corner_touches, cluster_cover.split_records, cluster_cover.split_clusters, cluster_cover.split_touch, cluster_cover.escapes);
    endfunction

  endclass

endpackage
