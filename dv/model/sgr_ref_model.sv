// Transaction-level reference model of Suttungr-ROC
package sgr_model_pkg;
  import sgr_tb_pkg::*;

  localparam int unsigned PHASES = 9;
  localparam int D_EXP = 8;
  localparam int unsigned SLOTS = 32;
  localparam int unsigned EVENT_QUEUE_DEPTH = 64;
  localparam int unsigned MIN_LATENCY = 32;
  localparam int unsigned MAX_RECORDS = 1024;
  localparam int CLEAR_CROSSINGS = 16;
  localparam int unsigned SYNC_FRAMES_TO_LOCK = 32;
  localparam int unsigned BAD_FRAMES_TO_UNLOCK = 8;
  localparam int unsigned N_COUNTERS = 13;
  localparam longint unsigned NEVER = 64'hFFFF_FFFF_FFFF_FFFF;

  // Margins where only the design's pipeline decides, in crossings. They are
  // signed because they meet crossing counts below zero.
  localparam int V_MARGIN = 2;
  localparam int STORE_MARGIN = 4;
  localparam int SWEEP_MARGIN = 40;
  localparam int unsigned CLEAR_TTC_CYCLES = 40;
  localparam int unsigned QUIET_CYCLES = 3000;
  localparam int unsigned FLIGHT_MARGIN = 300;

  // Whether an expected record must appear
  typedef enum int {
    REC_MUST,
    REC_OVERFLOW,
    REC_FREE
  } rec_status_e;

  typedef struct {
    tb_record_t rec;
    rec_status_e status;
  } exp_record_t;

  typedef struct {
    longint trigger_crossing;
    longint selected;
    longint unsigned decode_cycle;
    bit [31:0] count;
    bit [5:0] tag;
    bit [6:0] event_num;
    bit internal;
    bit may_data;
    bit may_dropped;
    bit may_incomplete;
    bit may_cut;
    bit must_dropped;
    bit lost;
    bit in_prbs;
    bit clear_window;
    int unsigned latency;
    int unsigned certain_lost;
    int unsigned possible_lost;
    exp_record_t records[$];
  } exp_event_t;

  typedef struct {
    bit [4:0] addr;
    bit [15:0] lo;
    bit [15:0] hi;
    bit dont_care;
    longint unsigned decode_cycle;
    int unsigned cmd_errors;
    int unsigned lock_losses;
    int unsigned latency_rejects;
  } exp_reply_t;

  typedef struct {
    longint unsigned decode_cycle;
    longint crossing;
    longint v_lo;
    longint v_hi;
  } clear_t;

  // One nibble of the command link as the decoder sees it
  typedef struct {
    bit [3:0] value;
    longint unsigned cycle;
  } nibble_t;

  typedef struct {
    longint unsigned cycle;
    int unsigned value;
  } latency_change_t;

  class sgr_ref_model;
    int unsigned region_cols;
    int unsigned region_rows;
    int unsigned buffer_depth;
    int unsigned n_lanes;
    int unsigned max_latency;
    int unsigned queue_capacity = EVENT_QUEUE_DEPTH;
    int unsigned slot_capacity = SLOTS;

    // Stimulus of one reset epoch
    longint unsigned crossing0_cycle;
    tb_hit_t hits[$];
    tb_frame_t frames[$];
    nibble_t slip_nibbles[longint];

    // Expected results
    exp_event_t events[$];
    exp_reply_t replies[$];
    int unsigned counter_lo[N_COUNTERS];
    int unsigned counter_hi[N_COUNTERS];
    bit [15:0] regs[32];
    bit locked;
    longint unsigned lock_cycles[$];
    longint unsigned unlock_cycles[$];
    longint unsigned lost_cycles[$];
    longint unsigned acted_frames;
    string errors[$];

    // Working state
    clear_t clears[$];
    latency_change_t latencies[$];
    bit rejected_sticky;
    int unsigned cmd_errors;
    int unsigned lock_losses;
    int unsigned latency_rejects;

    function new(int unsigned region_cols, int unsigned region_rows, int unsigned buffer_depth,
                 int unsigned n_lanes, int unsigned max_latency);
      this.region_cols = region_cols;
      this.region_rows = region_rows;
      this.buffer_depth = buffer_depth;
      this.n_lanes = n_lanes;
      this.max_latency = max_latency;
      reset(0);
    endfunction

    function void reset(longint unsigned crossing0_cycle);
      this.crossing0_cycle = crossing0_cycle;
      hits.delete();
      frames.delete();
      slip_nibbles.delete();
      events.delete();
      replies.delete();
      errors.delete();
      clears.delete();
      latencies.delete();
      regs = '{default: 16'h0};
      regs[0] = 16'h5347;
      regs[1] = 16'((max_latency < 400) ? max_latency : 400);
      regs[2] = 16'(n_lanes - 1);
      regs[3] = 16'd64;
      regs[4] = 16'h0010;
      rejected_sticky = 0;
      cmd_errors = 0;
      lock_losses = 0;
      latency_rejects = 0;
      locked = 0;
    endfunction

    function longint unsigned cycle_of(longint crossing);
      return longint'(crossing0_cycle) + crossing * PHASES;
    endfunction

    function longint crossing_of(longint unsigned cycle);
      longint delta = longint'(cycle) - longint'(crossing0_cycle);
      if (delta < 0) return -1 - ((-delta - 1) / PHASES);
      return delta / PHASES;
    endfunction

    function int unsigned latency_at(longint unsigned cycle);
      int unsigned value = (max_latency < 400) ? max_latency : 400;
      foreach (latencies[n]) if (latencies[n].cycle <= cycle) value = latencies[n].value;
      return value;
    endfunction

    // Smallest and largest latency in force over the crossings first to last
    function int unsigned latency_min(longint first, longint last);
      int unsigned value = latency_at(cycle_of(first));
      foreach (latencies[n]) begin
        if (latencies[n].cycle > cycle_of(first) && latencies[n].cycle <= cycle_of(last + 1) &&
            latencies[n].value < value)
          value = latencies[n].value;
      end
      return value;
    endfunction

    function int unsigned latency_max(longint first, longint last);
      int unsigned value = latency_at(cycle_of(first));
      foreach (latencies[n]) begin
        if (latencies[n].cycle > cycle_of(first) && latencies[n].cycle <= cycle_of(last + 1) &&
            latencies[n].value > value)
          value = latencies[n].value;
      end
      return value;
    endfunction

    function void add_hit(tb_hit_t hit);
      if (hit.cycle < crossing0_cycle) return;
      hits.push_back(hit);
    endfunction

    function void add_frame(tb_frame_t frame);
      if (longint'(frame.crossing) < 0 || frame.decode_cycle < crossing0_cycle + 3 * PHASES) return;
      if (longint'(frame.crossing) > 64'h0000_0000_FFFF_FFFF) return;
      frames.push_back(frame);
    endfunction

    // An extra nibble that the link put between frames
    function void add_slip_nibble(longint crossing, bit [3:0] value, longint unsigned cycle);
      nibble_t nibble;
      if (crossing < 0 || cycle < crossing0_cycle) return;
      nibble.value = value;
      nibble.cycle = cycle;
      slip_nibbles[crossing] = nibble;
    endfunction

    function bit defined_address(int unsigned addr);
      return addr <= 8 || (addr >= 16 && addr <= 28);
    endfunction

    function bit writable_address(int unsigned addr);
      return addr >= 1 && addr <= 7;
    endfunction

    function bit [15:0] write_mask(int unsigned addr);
      case (addr)
        1: return 16'h01FF;
        2: return 16'h001F;
        4: return 16'hF0FF;
        6: return 16'h00FF;
        default: return 16'hFFFF;
      endcase
    endfunction

    // Decoder, trigger control and registers, frame by frame. rx_header_cycles
    // holds the receive cycle of each event header seen on the lanes, in order,
    // and bounds when a slot, queue entry or matched buffer entry can last be
    // held.
    function void compute(longint unsigned rx_header_cycles[$]);
      int unsigned sync_count[4];
      int unsigned lock_alignment = 0;
      int unsigned bad_run = 0;
      int unsigned misaligned_run = 0;
      bit write_open = 0;
      int unsigned write_addr = 0;
      int unsigned write_next = 0;
      bit [15:0] write_data = 0;
      longint base = 0;
      int unsigned event_number = 0;
      longint v_lo = 1;
      longint v_hi = 1;
      longint v_floor;
      bit prbs = 0;
      int unsigned prbs_first_event = 0;
      int unsigned prbs_data_events = 0;
      nibble_t stream[longint];
      longint last_crossing = -1;

      events.delete();
      replies.delete();
      clears.delete();
      latencies.delete();
      lock_cycles.delete();
      unlock_cycles.delete();
      lost_cycles.delete();
      acted_frames = 0;
      locked = 0;
      cmd_errors = 0;
      lock_losses = 0;
      latency_rejects = 0;
      rejected_sticky = 0;
      sync_count = '{default: 0};

      // nibble stream as the link carried it, one nibble per crossing
      foreach (frames[n]) begin
        for (int i = 0; i < 4; i++) begin
          nibble_t nibble;
          nibble.value = (i < 2) ? frames[n].first[7-4*i-:4] : frames[n].second[7-4*(i-2)-:4];
          nibble.cycle = frames[n].decode_cycle - 1 - PHASES * (3 - i);
          stream[longint'(frames[n].crossing) + i] = nibble;
        end
      end
      foreach (slip_nibbles[c]) stream[c] = slip_nibbles[c];
      foreach (stream[c]) last_crossing = c;

      for (longint c3 = 3; c3 <= last_crossing; c3++) begin
        tb_frame_t frame;
        int first;
        int second;
        bit bad;
        bit is_sync;
        longint c0 = c3 - 3;
        longint unsigned decode;
        int unsigned alignment = int'(c3 % 4);
        if (!stream.exists(c0) || !stream.exists(c0 + 1) || !stream.exists(c0 + 2) || !stream.exists(c3)) continue;
        frame.first = {stream[c0].value, stream[c0+1].value};
        frame.second = {stream[c0+2].value, stream[c3].value};
        frame.crossing = c0;
        frame.decode_cycle = stream[c3].cycle + 1;
        decode = frame.decode_cycle;
        first = tb_symbol_value(frame.first);
        second = tb_symbol_value(frame.second);
        bad = first < 0 || second < 0 || first >= 28 || (first == 16 && second != 31);
        is_sync = !bad && first == 16;

        // lock search at all four alignments
        if (!locked) begin
          if (bad) sync_count[alignment] = 0;
          else if (is_sync) sync_count[alignment]++;
          if (sync_count[alignment] == SYNC_FRAMES_TO_LOCK) begin
            locked = 1;
            lock_alignment = alignment;
            bad_run = 0;
            misaligned_run = 0;
            lock_cycles.push_back(decode);
          end
          continue;
        end
        if (alignment != lock_alignment) continue;
        acted_frames++;

        // lock loss
        if (bad) bad_run++;
        else bad_run = 0;
        if (first == 31) misaligned_run++;
        if (is_sync) misaligned_run = 0;
        if (bad) begin
          cmd_errors++;
          if (write_open) begin
            write_open = 0;
            cmd_errors++;
          end
          if (bad_run == BAD_FRAMES_TO_UNLOCK || misaligned_run == BAD_FRAMES_TO_UNLOCK) begin
            locked = 0;
            sync_count = '{default: 0};
            lock_losses++;
            unlock_cycles.push_back(decode);
          end
          continue;
        end

        // an open write survives only triggers, syncs and no-ops
        if (write_open && !(first <= 16) && !(first >= 24 && first <= 27)) begin
          write_open = 0;
          cmd_errors++;
        end

        if (first >= 1 && first <= 15) begin
          bit bcr_flag = second[4];
          if (bcr_flag) base = c0;
          for (int position = 0; position < 4; position++) begin
            if (first[position]) begin
              exp_event_t ev;
              int unsigned latency = latency_at(decode);

              // nothing leaves in PRBS mode, so the event queue fills up
              if (prbs && events.size() - prbs_first_event >= queue_capacity) begin
                lost_cycles.push_back(decode);
                if (events.size() != 0) events[events.size()-1].lost = 1;
                continue;
              end

              ev.trigger_crossing = c0 + position;
              ev.selected = ev.trigger_crossing - latency;
              ev.decode_cycle = decode;
              ev.latency = latency;
              ev.count = 32'(ev.selected - base);
              ev.tag = {second[3:0], 2'(position)};
              ev.event_num = 7'(event_number);
              ev.internal = 0;
              ev.may_cut = 0;
              ev.must_dropped = 0;
              ev.lost = 0;
              ev.in_prbs = prbs;
              ev.clear_window = 0;
              ev.may_dropped = 0;
              ev.may_incomplete = 0;
              ev.may_data = 1;
              ev.certain_lost = 0;
              ev.possible_lost = 0;
              event_number++;

              // oldest valid crossing, never more than L + D_EXP behind
              v_floor = ev.trigger_crossing - longint'(latency) - D_EXP;
              if (v_floor > v_lo) v_lo = v_floor;
              if (v_lo > v_hi) v_hi = v_lo;
              if (ev.selected < v_lo) begin
                ev.may_incomplete = 1;
                ev.may_data = 0;
              end else if (ev.selected < v_hi) begin
                ev.may_incomplete = 1;
              end

              // no slot is returned in PRBS mode
              if (prbs && ev.may_data) begin
                if (prbs_data_events >= slot_capacity) begin
                  ev.must_dropped = 1;
                  ev.may_dropped = 1;
                  ev.may_data = 0;
                end
                if (!ev.may_incomplete) prbs_data_events++;
                else errors.push_back($sformatf("event %0d in PRBS mode may be incomplete or not", events.size()));
              end
              events.push_back(ev);
            end
          end
        end else if (first == 0 || first == 16) begin
        end else if (first == 17) begin
          base = c0;
        end else if (first == 18) begin
          event_number = 0;
        end else if (first == 19) begin
          // The clear starts up to two cycles after its decode, which can
          // fall in the next crossing, and the crossing of its first cycle
          // may or may not count as one that starts after it.
          clear_t clear;
          int unsigned phase = int'((decode - crossing0_cycle) % PHASES);
          clear.decode_cycle = decode;
          clear.crossing = crossing_of(decode);
          clear.v_lo = clear.crossing + CLEAR_CROSSINGS - ((phase == 0) ? 1 : 0);
          clear.v_hi = clear.crossing + CLEAR_CROSSINGS + ((phase >= PHASES - 2) ? 1 : 0);
          clears.push_back(clear);
          v_lo = clear.v_lo;
          v_hi = clear.v_hi;
        end else if (first == 20) begin
          write_open = 1;
          write_addr = second;
          write_next = 0;
          write_data = 0;
        end else if (first == 21) begin
          exp_reply_t reply;
          if (!defined_address(second)) cmd_errors++;
          else begin
            reply.addr = 5'(second);
            reply.decode_cycle = decode;
            reply.dont_care = 0;
            reply.lo = regs[second];
            reply.hi = regs[second];
            if (second == 8) begin
              reply.lo = {14'd0, rejected_sticky, 1'b1};
              reply.hi = reply.lo;
            end else if (second == 7) begin
              reply.dont_care = 1;
            end
            reply.cmd_errors = cmd_errors;
            reply.lock_losses = lock_losses;
            reply.latency_rejects = latency_rejects;
            replies.push_back(reply);
          end
        end else if (first == 22 || first == 23) begin
          if (first == 23 && second[0]) begin
            cmd_errors = 0;
            lock_losses = 0;
            latency_rejects = 0;
            errors.push_back("global pulse counter clear is not modelled for event counters");
          end
          if (first == 23 && second[1]) rejected_sticky = 0;
          if (first == 22) errors.push_back("injection is not modelled");
        end else if (first >= 24 && first <= 27) begin
          if (!write_open) begin
            cmd_errors++;
          end else if (second[4] || first - 24 != write_next) begin
            // the cut write and the continuation are both errors
            write_open = 0;
            cmd_errors += 2;
          end else begin
            write_data = {write_data[11:0], 4'(second)};
            write_next++;
            if (write_next == 4) begin
              write_open = 0;
              if (!writable_address(write_addr)) cmd_errors++;
              else if (write_addr == 1) begin
                int unsigned value = write_data[8:0];
                if (write_data[15:9] != 0 || value < MIN_LATENCY || value > max_latency || in_flight(decode, rx_header_cycles)) begin
                  latency_rejects++;
                  rejected_sticky = 1;
                end else begin
                  latency_change_t change;
                  longint v = crossing_of(decode) - longint'(latency_at(decode)) + 1;
                  change.cycle = decode;
                  change.value = value;
                  latencies.push_back(change);
                  regs[1] = 16'(value);
                  if (v - V_MARGIN > v_lo) v_lo = v - V_MARGIN;
                  if (v + V_MARGIN > v_hi) v_hi = v + V_MARGIN;
                  if (v_lo > v_hi) v_hi = v_lo;
                end
              end else if (write_addr != 7) begin
                regs[write_addr] = write_data & write_mask(write_addr);
                if (write_addr == 2 && regs[2][2] != prbs) begin
                  prbs = regs[2][2];
                  if (prbs) begin
                    prbs_first_event = events.size();
                    prbs_data_events = 0;
                    if (events.size() != 0 && (events.size() > rx_header_cycles.size() ||
                        rx_header_cycles[events.size()-1] + QUIET_CYCLES > decode))
                      errors.push_back($sformatf("PRBS mode entered at cycle %0d with events possibly queued", decode));
                  end
                end
              end
            end
          end
        end
      end

      settle_outcomes(rx_header_cycles);
      fill_records(rx_header_cycles);
      foreach (replies[n]) begin
        if (replies[n].addr < 16) continue;
        counters_at(replies[n].decode_cycle, replies[n].cmd_errors, replies[n].lock_losses,
                    replies[n].latency_rejects);
        replies[n].lo = 16'(counter_lo[replies[n].addr-16]);
        replies[n].hi = 16'(counter_hi[replies[n].addr-16]);
      end
      counters_at(NEVER, cmd_errors, lock_losses, latency_rejects);
    endfunction

    // A latency write is surely rejected when an earlier event's header
    // leaves long after it, and surely taken when every earlier event left
    // long before it. The model does not decide in between.
    function bit in_flight(longint unsigned decode, longint unsigned rx_header_cycles[$]);
      foreach (events[k]) begin
        longint unsigned header = (k < rx_header_cycles.size()) ? rx_header_cycles[k] : NEVER;
        if (header == NEVER || header > decode + FLIGHT_MARGIN) return 1;
      end
      foreach (events[k]) begin
        if (rx_header_cycles[k] + QUIET_CYCLES > decode || events[k].decode_cycle + QUIET_CYCLES > decode) begin
          errors.push_back($sformatf("latency write at cycle %0d with event %0d possibly in flight", decode, k));
          return 1;
        end
      end
      return 0;
    endfunction

    // Slot table, event queue and clear: which outcomes each event may have
    function void settle_outcomes(longint unsigned rx_header_cycles[$]);
      foreach (events[k]) begin
        int unsigned slots_upper = 0;
        int unsigned queue_upper = 0;
        for (int j = 0; j < k; j++) begin
          longint unsigned done = (j + 1 < rx_header_cycles.size()) ? rx_header_cycles[j+1] : NEVER;
          longint unsigned header = (j < rx_header_cycles.size()) ? rx_header_cycles[j] : NEVER;
          if (events[j].may_data && done >= events[k].decode_cycle) slots_upper++;
          if (header >= events[k].decode_cycle) queue_upper++;
        end
        if (events[k].may_data && slots_upper >= SLOTS) events[k].may_dropped = 1;
        if (queue_upper >= EVENT_QUEUE_DEPTH && !events[k].in_prbs)
          errors.push_back($sformatf("event %0d: event queue may be full, lost triggers are not modelled", k));

        // clears after the trigger
        foreach (clears[c]) begin
          longint unsigned done = (k + 1 < rx_header_cycles.size()) ? rx_header_cycles[k+1] : NEVER;
          if (events[k].may_data && events[k].decode_cycle < clears[c].decode_cycle &&
              done >= clears[c].decode_cycle) begin
            events[k].may_cut = 1;
            events[k].may_dropped = 1;
            if (events[k].decode_cycle + CLEAR_TTC_CYCLES >= clears[c].decode_cycle) events[k].may_incomplete = 1;
          end
        end
      end
    endfunction

    function bit cleared_between(longint older, longint newer);
      foreach (clears[c]) begin
        if (clears[c].v_hi >= older && clears[c].crossing - 1 <= newer) return 1;
      end
      return 0;
    endfunction

    function bit in_clear_window(longint crossing);
      foreach (clears[c]) begin
        if (crossing >= clears[c].crossing - longint'(latency_at(clears[c].decode_cycle)) - D_EXP - 2 &&
            crossing < clears[c].v_hi)
          return 1;
      end
      return 0;
    endfunction

    // Region buffers: each record is surely stored, surely lost or either
    function void fill_records(longint unsigned rx_header_cycles[$]);
      tb_record_t records[longint][int];
      rec_status_e status[longint][int];
      longint region_crossings[int][$];
      int data_events_of[longint][$];
      longint crossings[$];

      // records from hits
      foreach (hits[h]) begin
        int region = int'(hits[h].col * region_rows + hits[h].row);
        longint crossing = longint'(hits[h].crossing);
        if (!records.exists(crossing) || !records[crossing].exists(region)) begin
          tb_record_t rec;
          rec.col = hits[h].col;
          rec.row = hits[h].row;
          rec.hitmap = 0;
          rec.phase = 0;
          rec.tot = 0;
          records[crossing][region] = rec;
          region_crossings[region].push_back(crossing);
        end
        records[crossing][region].hitmap[hits[h].pixel] = 1'b1;
        records[crossing][region].phase[hits[h].pixel] = 4'(hits[h].phase);
        records[crossing][region].tot[hits[h].pixel] = 4'(hits[h].tot);
      end

      foreach (events[k]) if (events[k].may_data) data_events_of[events[k].selected].push_back(k);

      foreach (region_crossings[region]) begin
        longint list[$] = region_crossings[region];
        for (int i = 0; i < list.size(); i++) begin
          longint c = list[i];
          int unsigned upper = 0;
          int unsigned lower = 0;

          // After a latency decrease the skipped stamps may take a while to
          // sweep, so the longest latency of the last SWEEP_MARGIN crossings
          // bounds what can still be held.
          longint held_upper = longint'(latency_max(c - SWEEP_MARGIN, c)) + D_EXP + 1;
          for (int j = 0; j < i; j++) begin
            longint cj = list[j];
            longint held_lower = longint'(latency_min(cj - V_MARGIN, c + V_MARGIN)) + D_EXP - 1;
            bit expiry_upper = (c - cj) <= held_upper;
            bit expiry_lower = (c - cj) <= held_lower;
            bit matched_upper = 0;
            bit unmatched_lower = 1;
            if (data_events_of.exists(cj)) begin
              foreach (data_events_of[cj][m]) begin
                int k = data_events_of[cj][m];
                longint unsigned freed = (k + 1 < rx_header_cycles.size()) ? rx_header_cycles[k+1] : NEVER;
                if (events[k].decode_cycle <= cycle_of(c + STORE_MARGIN) && freed >= cycle_of(c)) matched_upper = 1;
                if (events[k].decode_cycle <= cycle_of(c + STORE_MARGIN)) unmatched_lower = 0;
              end
            end
            if (expiry_upper || matched_upper) upper++;
            if (status[cj][region] == REC_MUST && expiry_lower && unmatched_lower && !cleared_between(cj, c)) lower++;
          end
          status[c][region] = (upper < buffer_depth) ? REC_MUST : REC_OVERFLOW;
          if (lower >= buffer_depth) records[c][region].hitmap = 0;
        end
      end

      // lost records: hitmap cleared above marks a surely lost record
      foreach (events[k]) begin
        longint s = events[k].selected;
        events[k].records.delete();
        events[k].clear_window = in_clear_window(s);
        if (!records.exists(s)) continue;
        foreach (records[s][region]) begin
          exp_record_t item;
          if (records[s][region].hitmap == 0) begin
            events[k].certain_lost++;
            continue;
          end
          item.rec = records[s][region];
          item.status = status[s][region];
          if (item.status == REC_OVERFLOW) events[k].possible_lost++;
          if (events[k].clear_window) item.status = REC_FREE;
          events[k].records.push_back(item);
        end
      end

      // lost-record counter bounds
      lost_record_list.delete();
      foreach (records[c]) begin
        foreach (records[c][region]) begin
          if (records[c][region].hitmap == 0) lost_record_list.push_back({c, 2'd2});
          else if (status[c][region] == REC_OVERFLOW) lost_record_list.push_back({c, 2'd1});
        end
      end
    endfunction

    bit [65:0] lost_record_list[$];

    // Counter bounds for everything decoded before the given cycle
    function void counters_at(longint unsigned cycle, int unsigned cmd_errors, int unsigned lock_losses,
                              int unsigned latency_rejects);
      counter_lo = '{default: 0};
      counter_hi = '{default: 0};
      foreach (events[k]) begin
        if (events[k].decode_cycle >= cycle) continue;
        counter_lo[0]++;
        counter_hi[0]++;
        if (events[k].may_dropped) counter_hi[1]++;
        if (events[k].must_dropped) counter_lo[1]++;
        if (!events[k].may_data && !events[k].may_dropped) counter_lo[3]++;
        if (events[k].may_incomplete) counter_hi[3]++;
        if (events[k].records.size() > MAX_RECORDS) begin
          counter_lo[5]++;
          counter_hi[5]++;
        end
      end
      foreach (lost_record_list[n]) begin
        longint c = longint'(lost_record_list[n][65:2]);
        if (cycle_of(c + 1) + 20 >= cycle) continue;
        if (lost_record_list[n][1:0] == 2) counter_lo[4]++;
        counter_hi[4]++;
      end
      foreach (lost_cycles[n]) begin
        if (lost_cycles[n] >= cycle) continue;
        counter_lo[2]++;
        counter_hi[2]++;
      end
      counter_lo[6] = cmd_errors;
      counter_hi[6] = cmd_errors;
      counter_lo[7] = lock_losses;
      counter_hi[7] = lock_losses;
      counter_lo[10] = latency_rejects;
      counter_hi[10] = latency_rejects;
      for (int n = 0; n < N_COUNTERS; n++) begin
        if (counter_lo[n] > 32'hFFFF) counter_lo[n] = 32'hFFFF;
        if (counter_hi[n] > 32'hFFFF) counter_hi[n] = 32'hFFFF;
      end
    endfunction

  endclass

endpackage
