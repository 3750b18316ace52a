// Event builder testbench with behavioural trigger queue and column readouts
`timescale 1ps / 1ps
module tb_builder;
  import sgr_pkg::*;

  parameter int unsigned REGION_COLS = 4;
  parameter int unsigned FINE_W = 4;

  localparam int unsigned HALF_PERIOD = 1389;
  localparam int unsigned WATCHDOG_CYCLES = 400_000;
  localparam int unsigned COLUMN_ROWS = 80;
  localparam int unsigned READ_SETTLE = 12;
  localparam int unsigned CLEAR_CYCLES = CLEAR_CROSSINGS * PHASES;
  localparam int unsigned HEADER_LATENCY_MAX = 6;
  localparam int unsigned REVIEW_SLOT = 4;
  localparam int unsigned REVIEW_RECORDS = 20;
  localparam int unsigned REVIEW_OVERHEAD = 3;
  // From the cycle a column passes its slot to the next column's first record
  // here: the passed register, the registered pop, the group FIFO and the
  // item FIFO, and the cycle in which this testbench sees the transfer
  localparam int unsigned RASTER_SWITCH = 5;
  localparam int unsigned RASTER_PER_COLUMN = 8;

  typedef logic [REGION_PIXELS-1:0][FINE_W-1:0] fine_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic clear = 1'b0;
  logic hold = 1'b0;
  logic cluster_enable = 1'b0;
  logic event_valid = 1'b0;
  event_entry_t event_entry = '0;
  logic event_ready;
  logic [REGION_COLS-1:0] col_valid = '0;
  col_record_t [REGION_COLS-1:0] col_record = '0;
  fine_t [REGION_COLS-1:0] col_fine = '0;
  logic [REGION_COLS-1:0] col_next_valid = '0;
  slot_t [REGION_COLS-1:0] col_next_slot = '0;
  logic [REGION_COLS-1:0] col_ready;
  slot_ptr_t [REGION_COLS-1:0] col_passed = '0;
  logic count_valid = 1'b0;
  logic [REGION_COLS-1:0][COL_COUNT_W-1:0] col_count = '0;
  logic slot_release_valid;
  slot_t slot_release;
  logic item_valid;
  enc_item_t item;
  fine_t item_fine;
  logic item_ready = 1'b1;
  logic cnt_truncated;
  logic cnt_internal_error;

  always #(HALF_PERIOD) clk = ~clk;

  sgr_event_builder #(
      .REGION_COLS(REGION_COLS),
      .FINE_W     (FINE_W)
  ) u_dut (
      .i_clk               (clk),
      .i_rst_n             (rst_n),
      .i_clear             (clear),
      .i_hold              (hold),
      .i_cluster_enable    (cluster_enable),
      .i_event_valid       (event_valid),
      .i_event             (event_entry),
      .o_event_ready       (event_ready),
      .i_col_valid         (col_valid),
      .i_col_record        (col_record),
      .i_col_fine          (col_fine),
      .i_col_next_valid    (col_next_valid),
      .i_col_next_slot     (col_next_slot),
      .o_col_ready         (col_ready),
      .i_col_passed        (col_passed),
      .i_count_valid       (count_valid),
      .i_col_count         (col_count),
      .o_slot_release_valid(slot_release_valid),
      .o_slot_release      (slot_release),
      .o_item_valid        (item_valid),
      .o_item              (item),
      .o_item_fine         (item_fine),
      .i_item_ready        (item_ready),
      .o_cnt_truncated     (cnt_truncated),
      .o_cnt_internal_error(cnt_internal_error)
  );

  int unsigned seed = 1;
  int unsigned ready_pct = 100;
  int unsigned push_pct = 70;
  // Percentage of cycles with the cluster format on, drawn every cycle
  int unsigned cluster_pct = 0;
  longint unsigned cycle = 0;

  always @(posedge clk) cycle <= cycle + 1;

  function automatic void fail(string what);
    $fatal(1, "builder cols %0d seed %0d cycle %0d: %s", REGION_COLS, seed, cycle, what);
  endfunction

  // Handshakes sampled at the rising edge
  logic [REGION_COLS-1:0] popped = '0;
  logic event_taken = 1'b0;
  event_entry_t event_taken_entry;
  logic event_taken_cluster = 1'b0;
  logic hold_last = 1'b0;
  logic taken_on_hold = 1'b0;
  logic item_taken = 1'b0;
  enc_item_t item_seen;
  fine_t item_fine_seen;
  logic release_seen = 1'b0;
  slot_t release_slot_seen;
  logic truncated_seen = 1'b0;
  logic internal_seen = 1'b0;

  always @(posedge clk) begin
    popped <= col_ready & col_valid;
    event_taken <= event_valid && event_ready;
    event_taken_entry <= event_entry;
    event_taken_cluster <= cluster_enable;
    hold_last <= hold;
    taken_on_hold <= event_valid && event_ready && hold_last;
    item_taken <= item_valid && item_ready;
    item_seen <= item;
    item_fine_seen <= item_fine;
    release_seen <= slot_release_valid;
    release_slot_seen <= slot_release;
    truncated_seen <= cnt_truncated;
    internal_seen <= cnt_internal_error;
  end

  // Model state
  typedef struct {
    event_entry_t entry;
    bit data;
    int unsigned generation;
    int unsigned sum;
    int unsigned records;
    bit [31:0] first_id;
    longint unsigned count_cycle;
    bit cluster;
    // Columns whose count was made zero while they hold records
    bit [127:0] uncounted;
  } model_event_t;

  typedef struct {
    longint unsigned due;
    logic [REGION_COLS-1:0][COL_COUNT_W-1:0] counts;
  } count_pulse_t;

  model_event_t queue[$];
  model_event_t sent[$];
  count_pulse_t pulses[$];
  longint unsigned trigger_cycle[$];
  col_record_t pending[REGION_COLS][$];
  int unsigned pending_gen[REGION_COLS][$];
  col_record_t fifo[REGION_COLS][$];
  // Fine codes of every record issued, by record number
  fine_t fine_of[bit [31:0]];
  int unsigned column_of[bit [31:0]];
  int unsigned column_gen[REGION_COLS];
  int unsigned column_wait[REGION_COLS];
  longint unsigned column_passed_cycle[REGION_COLS][int unsigned];
  bit column_held[REGION_COLS];
  int unsigned feed_left[REGION_COLS];
  longint unsigned feed_from[REGION_COLS];
  slot_ptr_t alloc_ptr = '0;
  slot_ptr_t release_ptr = '0;
  int unsigned next_event_num = 0;
  bit [31:0] next_id = 1;
  int unsigned clear_left = 0;
  int unsigned column_clear_left = 0;
  int unsigned quiet_left = 0;

  // Scoreboard state
  bit in_event = 1'b0;
  model_event_t current;
  bit current_cut = 1'b0;
  bit got[bit [31:0]];
  int unsigned forwarded = 0;
  // Next record of a cluster-format event in raster order
  bit [31:0] raster_next = 0;
  int unsigned raster_events = 0;
  int unsigned raster_records = 0;
  int unsigned truncated_expected = 0;
  int unsigned truncated_count = 0;
  int unsigned internal_expected = 0;
  int unsigned internal_count = 0;
  int unsigned events_done = 0;
  int unsigned records_done = 0;
  int unsigned cut_events = 0;
  int unsigned dropped_events = 0;
  int unsigned max_in_use = 0;
  longint unsigned latencies[$];
  bit measure_latency = 1'b0;
  longint unsigned first_record_cycle = 0;
  longint unsigned last_record_cycle = 0;
  longint unsigned event_span = 0;
  int unsigned event_records = 0;
  longint unsigned take_cycle = 0;
  // Cycle and column of each record of the current and of the last event
  longint unsigned record_cycles[$];
  int unsigned record_columns[$];
  longint unsigned last_cycles[$];
  int unsigned last_columns[$];
  int unsigned last_generation = 0;
  event_entry_t take_entry;

  // Trigger requests from the stimulus
  typedef struct {
    bit header_only;
    int unsigned per_column[REGION_COLS];
    int count_offset;
  } request_t;

  request_t requests[$];

  function automatic void request(bit header_only, int unsigned records, bit every_column,
                                  int count_offset);
    request_t r;
    if (records > REGION_COLS * COLUMN_ROWS) records = REGION_COLS * COLUMN_ROWS;
    r.header_only  = header_only;
    r.count_offset = count_offset;
    foreach (r.per_column[x]) r.per_column[x] = every_column ? 1 : 0;
    for (int unsigned i = (every_column ? REGION_COLS : 0); i < records; i++) begin
      int unsigned x;
      do x = $urandom % REGION_COLS; while (r.per_column[x] >= COLUMN_ROWS);
      r.per_column[x]++;
    end
    requests.push_back(r);
  endfunction

  function automatic void request_column(int unsigned column, int unsigned records);
    request_t r;
    r.header_only  = 1'b0;
    r.count_offset = 0;
    foreach (r.per_column[x]) r.per_column[x] = 0;
    r.per_column[column] = (records > COLUMN_ROWS) ? COLUMN_ROWS : records;
    requests.push_back(r);
  endfunction

  function automatic void request_two(int unsigned first, int unsigned first_records,
                                      int unsigned second, int unsigned second_records);
    request_t r;
    r.header_only  = 1'b0;
    r.count_offset = 0;
    foreach (r.per_column[x]) r.per_column[x] = 0;
    r.per_column[first]  = first_records;
    r.per_column[second] = second_records;
    requests.push_back(r);
  endfunction

  function automatic void request_every(int unsigned step, int unsigned records);
    request_t r;
    r.header_only  = 1'b0;
    r.count_offset = 0;
    foreach (r.per_column[x]) r.per_column[x] = (x % step == 0) ? records : 0;
    requests.push_back(r);
  endfunction

  // Two columns with records, and the count offset applied as in issue()
  function automatic void request_upset(int unsigned first, int unsigned first_records,
                                        int unsigned second, int unsigned second_records,
                                        int count_offset);
    request_t r;
    r.header_only  = 1'b0;
    r.count_offset = count_offset;
    foreach (r.per_column[x]) r.per_column[x] = 0;
    r.per_column[first]  = first_records;
    r.per_column[second] = second_records;
    requests.push_back(r);
  endfunction

  function automatic bit columns_read();
    for (int x = 0; x < REGION_COLS; x++) begin
      if (pending[x].size() != 0 || column_gen[x] != trigger_cycle.size()) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic void model_reset();
    queue.delete();
    sent.delete();
    pulses.delete();
    trigger_cycle.delete();
    requests.delete();
    for (int x = 0; x < REGION_COLS; x++) begin
      pending[x].delete();
      pending_gen[x].delete();
      fifo[x].delete();
      column_gen[x]  = 0;
      column_passed_cycle[x].delete();
      column_wait[x] = 0;
      column_held[x] = 1'b0;
      feed_left[x]   = 0;
    end
    alloc_ptr = '0;
    release_ptr = '0;
    next_event_num = 0;
    clear_left = 0;
    column_clear_left = 0;
    in_event = 1'b0;
  endfunction

  function automatic void issue(request_t r);
    model_event_t ev;
    slot_ptr_t in_use;
    if (queue.size() >= EVENT_QUEUE_DEPTH) return;
    ev.entry = '0;
    ev.entry.count = $urandom;
    ev.entry.tag = TAG_W'($urandom);
    ev.entry.event_num = EVENT_NUM_W'(next_event_num);
    ev.entry.flags.overflow = ($urandom % 8 == 0);
    ev.entry.flags.internal = ($urandom % 8 == 0);
    next_event_num++;
    in_use = alloc_ptr - release_ptr;
    ev.data = 1'b0;
    ev.sum = 0;
    ev.records = 0;
    ev.count_cycle = 0;
    ev.cluster = 1'b0;
    ev.uncounted = '0;
    if (clear_left != 0) begin
      ev.entry.flags.incomplete = 1'b1;
    end else if (!r.header_only && in_use >= SLOT_PTR_W'(SLOTS)) begin
      ev.entry.flags.dropped = 1'b1;
    end else if (!r.header_only) begin
      count_pulse_t pulse;
      int unsigned  generation = trigger_cycle.size();
      ev.data = 1'b1;
      ev.generation = generation;
      ev.entry.has_slot = 1'b1;
      ev.entry.slot = alloc_ptr[SLOT_W-1:0];
      ev.first_id = next_id;
      alloc_ptr++;
      if (int'(in_use) + 1 > int'(max_in_use)) max_in_use = int'(in_use) + 1;
      pulse.due = cycle + MATCH_COUNT_DELAY;
      for (int unsigned x = 0; x < REGION_COLS; x++) begin
        pulse.counts[x] = COL_COUNT_W'(r.per_column[x]);
        for (int unsigned i = 0; i < r.per_column[x]; i++) begin
          col_record_t rec;
          rec = '0;
          rec.slot = ev.entry.slot;
          rec.col = COL_W'(x);
          rec.row = ROW_W'(i);
          rec.data.hitmap = hitmap_t'($urandom) | 16'h0001;
          rec.data.phase = {$urandom, $urandom};
          rec.data.tot = {32'(generation), next_id};
          fine_of[next_id] = '0;
          column_of[next_id] = x;
          for (int unsigned p = 0; p < REGION_PIXELS; p++) begin
            if (rec.data.hitmap[p]) fine_of[next_id][p] = FINE_W'($urandom);
          end
          next_id++;
          pending[x].push_back(rec);
          pending_gen[x].push_back(generation);
          ev.records++;
        end
      end
      ev.sum = ev.records + r.count_offset;
      if (r.count_offset != 0) begin
        for (int unsigned x = 0; x < REGION_COLS; x++) begin
          if (int'(pulse.counts[x]) + r.count_offset >= 0 &&
              int'(pulse.counts[x]) + r.count_offset < 128) begin
            pulse.counts[x] = COL_COUNT_W'(int'(pulse.counts[x]) + r.count_offset);
            ev.uncounted[x] = (pulse.counts[x] == '0) && (r.per_column[x] != 0);
            break;
          end
        end
      end
      pulses.push_back(pulse);
      trigger_cycle.push_back(cycle);
    end
    queue.push_back(ev);
  endfunction

  // Expected header of an event as the builder must send it
  function automatic header_t expected_header(model_event_t ev);
    header_t h;
    h = '0;
    h.ctrl_type = CTRL_HEADER;
    h.count = ev.entry.count;
    h.tag = ev.entry.tag;
    h.event_num = ev.entry.event_num;
    h.flags = ev.entry.flags;
    if (ev.data) begin
      h.flags.truncated = (ev.sum > MAX_RECORDS);
      h.record_count = RECORD_COUNT_W'((ev.sum > MAX_RECORDS) ? MAX_RECORDS : ev.sum);
    end
    return h;
  endfunction

  function automatic bit slot_has_records(slot_t slot);
    for (int x = 0; x < REGION_COLS; x++) begin
      foreach (pending[x][i]) if (pending[x][i].slot == slot) return 1'b1;
      foreach (fifo[x][i]) if (fifo[x][i].slot == slot) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Records of counted columns in raster order, skipping the uncounted ones
  function automatic bit [31:0] raster_skip(bit [31:0] id);
    while (id < current.first_id + current.records && current.uncounted[column_of[id]]) id++;
    return id;
  endfunction

  function automatic void check_item(enc_item_t it, fine_t fine);
    case (it.kind)
      ENC_HEADER: begin
        header_t h;
        // A data event cut by a clear has no end item, and the next header ends it
        if (in_event && current_cut && current.data) begin
          cut_events++;
          events_done++;
          in_event = 1'b0;
        end
        if (in_event) fail("header before the end of the previous event");
        if (sent.size() == 0) fail("header with no event taken");
        current = sent.pop_front();
        h = expected_header(current);
        if (it.header != h) fail($sformatf("header expected %h seen %h", h, it.header));
        if (it.cluster != current.cluster)
          fail($sformatf("header of event %0d has format %0d, taken with %0d",
                         current.entry.event_num, it.cluster, current.cluster));
        if (fine != '0) fail($sformatf("header item carries fine codes %h", fine));
        // The transfer is seen at the falling edge after it, one count later
        if (measure_latency && current.data) latencies.push_back(cycle - current.count_cycle - 1);
        in_event = 1'b1;
        current_cut = 1'b0;
        got.delete();
        record_cycles.delete();
        record_columns.delete();
        forwarded = 0;
        raster_next = raster_skip(current.first_id);
        if (current.data && current.cluster) raster_events++;
        if (current.data && current.sum > MAX_RECORDS) truncated_expected++;
        if (!current.data && current.entry.flags.dropped) dropped_events++;
      end
      ENC_RECORD: begin
        bit [31:0] id;
        int unsigned generation;
        logic [63:0] marks;
        if (!in_event) fail("record outside an event");
        if (!current.data) fail("record in a header-only event");
        marks = it.record.data.tot;
        id = marks[31:0];
        generation = marks[63:32];
        if (generation != current.generation || id < current.first_id ||
            id >= current.first_id + current.records)
          fail($sformatf(
               "record %0d of generation %0d in the event of generation %0d",
               id,
               generation,
               current.generation
               ));
        if (it.record.slot != current.entry.slot) fail("record slot differs from the event slot");
        if (got.exists(id)) fail($sformatf("record %0d sent twice", id));
        if (fine != fine_of[id])
          fail($sformatf("record %0d has fine codes %h, expected %h", id, fine, fine_of[id]));
        got[id] = 1'b1;
        if (current.cluster && !current.uncounted[column_of[id]]) begin
          if (id != raster_next)
            fail($sformatf(
                 "raster event of generation %0d sent record %0d (column %0d row %0d), expected %0d",
                 current.generation,
                 id,
                 it.record.col,
                 it.record.row,
                 raster_next
                 ));
          raster_next = raster_skip(id + 1);
          raster_records++;
        end
        record_cycles.push_back(cycle);
        record_columns.push_back(it.record.col);
        if (forwarded == 0) first_record_cycle = cycle;
        last_record_cycle = cycle;
        forwarded++;
        records_done++;
        if (forwarded > MAX_RECORDS) fail("more than 1024 records forwarded");
      end
      ENC_END: begin
        int unsigned want;
        if (!in_event) fail("end outside an event");
        if (fine != '0) fail($sformatf("end item carries fine codes %h", fine));
        want = (current.records > MAX_RECORDS) ? MAX_RECORDS : current.records;
        if (current.data && current_cut && forwarded != want)
          fail($sformatf(
               "event of generation %0d cut by a clear after %0d of %0d records has an end item",
               current.generation,
               forwarded,
               want
               ));
        if (current.data && !current_cut && forwarded != want)
          fail($sformatf(
               "event of generation %0d sent %0d records, expected %0d",
               current.generation,
               forwarded,
               want
               ));
        if (current.data && !current_cut && current.sum != current.records) internal_expected++;
        event_span = (forwarded != 0) ? last_record_cycle - first_record_cycle + 1 : 0;
        event_records = forwarded;
        last_cycles = record_cycles;
        last_columns = record_columns;
        last_generation = current.generation;
        in_event = 1'b0;
        events_done++;
      end
      default: fail("unknown item kind");
    endcase
  endfunction

  // One model step per falling edge
  always @(negedge clk) begin
    if (!rst_n) begin
      model_reset();
    end else begin
      // Handshakes of the last rising edge
      if (taken_on_hold) fail("event taken while held");
      if (event_taken) begin
        model_event_t taken;
        taken = queue.pop_front();
        taken.cluster = event_taken_cluster;
        sent.push_back(taken);
        take_cycle = cycle;
        take_entry = event_taken_entry;
      end
      for (int x = 0; x < REGION_COLS; x++) if (popped[x]) void'(fifo[x].pop_front());
      if (item_taken) check_item(item_seen, item_fine_seen);
      if (truncated_seen) truncated_count++;
      if (internal_seen) internal_count++;
      if (release_seen) begin
        if (clear) fail("slot returned during a clear");
        if (release_slot_seen != release_ptr[SLOT_W-1:0])
          fail($sformatf(
               "slot %0d returned, expected %0d", release_slot_seen, release_ptr[SLOT_W-1:0]));
        if (release_ptr == alloc_ptr) fail("slot returned that was never taken");
        if (slot_has_records(release_slot_seen))
          fail($sformatf("slot %0d returned with records still in the columns", release_slot_seen));
        release_ptr++;
      end

      // Clear, as the trigger control and the columns see it
      if (clear_left != 0) begin
        clear_left--;
        if (clear_left == 0) begin
          alloc_ptr   = '0;
          release_ptr = '0;
          trigger_cycle.delete();
        end
      end
      if (column_clear_left != 0) begin
        column_clear_left--;
        for (int x = 0; x < REGION_COLS; x++) begin
          pending[x].delete();
          pending_gen[x].delete();
          fifo[x].delete();
          column_gen[x] = 0;
        end
      end
      if (clear && in_event) current_cut = 1'b1;

      // New triggers, one per cycle
      if (requests.size() != 0) issue(requests.pop_front());

      // Count pulses
      count_valid = 1'b0;
      col_count   = '0;
      if (pulses.size() != 0 && pulses[0].due <= cycle) begin
        count_pulse_t pulse;
        pulse = pulses.pop_front();
        count_valid = 1'b1;
        col_count = pulse.counts;
        foreach (queue[i])
        if (queue[i].data && queue[i].count_cycle == 0) begin
          queue[i].count_cycle = cycle;
          break;
        end
        foreach (sent[i])
        if (sent[i].data && sent[i].count_cycle == 0) begin
          sent[i].count_cycle = cycle;
          break;
        end
      end

      // Columns read their slots in order, each at its own pace. A held column
      // is fed by the test, one record per cycle from its feed cycle.
      for (int x = 0; x < REGION_COLS; x++) begin
        int unsigned g;
        g = column_gen[x];
        if (column_held[x]) begin
          if (feed_left[x] != 0 && cycle >= feed_from[x] && pending[x].size() != 0 &&
              fifo[x].size() < COL_FIFO_DEPTH) begin
            fifo[x].push_back(pending[x].pop_front());
            void'(pending_gen[x].pop_front());
            feed_left[x]--;
            if (feed_left[x] == 0) column_held[x] = 1'b0;
          end
        end else if (column_clear_left == 0 && g < trigger_cycle.size() &&
            cycle >= trigger_cycle[g] + READ_SETTLE) begin
          if (pending[x].size() != 0 && pending_gen[x][0] == g) begin
            if (fifo[x].size() < COL_FIFO_DEPTH && ($urandom % 100) < push_pct) begin
              fifo[x].push_back(pending[x].pop_front());
              void'(pending_gen[x].pop_front());
            end
          end else if (column_wait[x] != 0) begin
            column_wait[x]--;
          end else begin
            column_passed_cycle[x][column_gen[x]] = cycle;
            column_gen[x]++;
            column_wait[x] = $urandom % 4;
          end
        end
      end
    end

    // Drive the ports
    event_valid = rst_n && queue.size() != 0;
    event_entry = (queue.size() != 0) ? queue[0].entry : '0;
    for (int x = 0; x < REGION_COLS; x++) begin
      col_valid[x]  = rst_n && fifo[x].size() != 0;
      col_record[x] = (fifo[x].size() != 0) ? fifo[x][0] : '0;
      if (fifo[x].size() != 0) begin
        col_fine[x] = fine_of[fifo[x][0].data.tot[31:0]];
      end else begin
        for (int unsigned p = 0; p < REGION_PIXELS; p++) col_fine[x][p] = FINE_W'($urandom);
      end
      col_next_valid[x] = rst_n && fifo[x].size() > 1;
      col_next_slot[x] = (fifo[x].size() > 1) ? fifo[x][1].slot : '0;
      col_passed[x] = slot_ptr_t'(column_gen[x]);
    end
    clear = (clear_left != 0);
    item_ready = ($urandom % 100) < ready_pct;
    if (cluster_pct == 0 || cluster_pct >= 100) cluster_enable = rst_n && cluster_pct != 0;
    else cluster_enable = rst_n && ($urandom % 100) < cluster_pct;
  end

  // Merge buffer states that the directed tests must reach
  localparam int unsigned GROUP_COLS = 8;
  localparam int unsigned GROUPS = (REGION_COLS + GROUP_COLS - 1) / GROUP_COLS;

  bit next_slot_behind = 1'b0;
  bit column_filled = 1'b0;

  always @(posedge clk) begin
    if (rst_n && u_dut.merge_enable &&
        (col_ready & col_valid & col_next_valid) != '0) begin
      for (int x = 0; x < REGION_COLS; x++)
      if (col_ready[x] && col_valid[x] && col_next_valid[x] &&
          col_next_slot[x] != u_dut.current_ptr_r[SLOT_W-1:0])
        next_slot_behind <= 1'b1;
    end
  end

  for (genvar g = 0; g < GROUPS; g++) begin : g_watch
    always @(posedge clk) begin
      if (rst_n && u_dut.merge_enable && !u_dut.u_merge.g_group[g].fifo_ready) begin
        for (int x = g * GROUP_COLS; x < (g + 1) * GROUP_COLS && x < REGION_COLS; x++)
        if (fifo[x].size() == COL_FIFO_DEPTH) column_filled <= 1'b1;
      end
    end
  end

  function automatic bit group_buffers_empty();
    for (int g = 0; g < GROUPS; g++) if (!u_dut.u_merge.group_empty[g]) return 1'b0;
    return 1'b1;
  endfunction

  // Stimulus helpers
  function automatic void start_clear();
    clear_left = CLEAR_CYCLES;
    column_clear_left = CLEAR_CYCLES + FANOUT_DELAY;
    // Queued events leave as dropped header-only events
    foreach (queue[i]) begin
      queue[i].data = 1'b0;
      queue[i].entry.has_slot = 1'b0;
      queue[i].entry.slot = '0;
      queue[i].entry.flags.dropped = 1'b1;
    end
  endfunction

  task automatic idle(int unsigned cycles);
    repeat (cycles) @(negedge clk);
  endtask

  task automatic wait_done(int unsigned limit);
    int unsigned guard = 0;
    while (requests.size() != 0 || queue.size() != 0 || sent.size() != 0 ||
           (in_event && !(current_cut && current.data)) ||
           pulses.size() != 0 || alloc_ptr != release_ptr || item_valid) begin
      @(negedge clk);
      guard++;
      if (guard > limit) fail("traffic did not drain");
    end
  endtask

  task automatic random_traffic(int unsigned events, int unsigned max_records);
    for (int unsigned e = 0; e < events; e++) begin
      int unsigned kind = $urandom % 10;
      if (kind == 0) request(1'b1, 0, 1'b0, 0);
      else if (kind == 1) request(1'b0, 0, 1'b0, 0);
      else request(1'b0, $urandom % (max_records + 1), 1'b0, 0);
      idle(1 + $urandom % 40);
    end
  endtask

  initial begin
    int unsigned big_records;
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("ready_pct=%d", ready_pct));
    void'($value$plusargs("push_pct=%d", push_pct));
    void'($value$plusargs("cluster_pct=%d", cluster_pct));
    void'($urandom(seed));
    big_records = (REGION_COLS * COLUMN_ROWS < 400) ? REGION_COLS * COLUMN_ROWS : 400;
    idle(5);
    rst_n = 1'b1;

    // Empty-event latency with nothing queued, data and header-only
    begin
      int unsigned saved;
      saved = ready_pct;
      ready_pct = 100;
      measure_latency = 1'b1;
      for (int i = 0; i < 6; i++) begin
        request(1'b0, 0, 1'b0, 0);
        idle(60 + i);
        request(1'b1, 0, 1'b0, 0);
        idle(20);
      end
      wait_done(2000);
      measure_latency = 1'b0;
      ready_pct = saved;
      foreach (latencies[i]) begin
        if (latencies[i] != latencies[0] || latencies[i] > HEADER_LATENCY_MAX)
          fail($sformatf(
               "count to header latency %0d, first %0d, limit %0d",
               latencies[i],
               latencies[0],
               HEADER_LATENCY_MAX
               ));
      end
      if (latencies.size() != 6) fail("latency not measured");
      $display("builder: count to header %0d cycles", latencies[0]);
    end

    // Random traffic with out-of-order column arrival
    random_traffic(150, 3 * REGION_COLS);
    wait_done(100000);

    // Full merge, empty data events and header-only events back to back
    request(1'b0, 2 * REGION_COLS, 1'b1, 0);
    request(1'b0, 0, 1'b0, 0);
    request(1'b1, 0, 1'b0, 0);
    request(1'b0, 0, 1'b0, 0);
    request(1'b0, REGION_COLS, 1'b1, 0);
    wait_done(20000);

    // Truncation and count mismatches
    if (REGION_COLS * COLUMN_ROWS > MAX_RECORDS) begin
      request(1'b0,
              (REGION_COLS * COLUMN_ROWS < MAX_RECORDS + 77) ?
                        REGION_COLS * COLUMN_ROWS : MAX_RECORDS + 77,
              1'b0, 0);
      request(1'b0, 5, 1'b0, 0);
      wait_done(100000);
      if (truncated_count != 1 || truncated_expected != 1) fail("truncation not counted once");
    end
    request(1'b0, 10, 1'b0, 1);
    request(1'b0, 10, 1'b0, -1);
    request(1'b0, 3, 1'b0, 0);
    wait_done(20000);
    if (internal_count != 2 || internal_expected != 2)
      fail($sformatf("internal errors %0d, expected %0d and 2", internal_count, internal_expected));

    // A big_records event and then a burst of more triggers than slots
    request(1'b0, big_records, 1'b0, 0);
    idle(2);
    for (int i = 0; i < 40; i++) begin
      request(1'b0, 1, 1'b0, 0);
      idle(3);
    end
    wait_done(200000);
    if (max_in_use != SLOTS) fail($sformatf("burst filled %0d slots, expected all", max_in_use));

    // Clear in the middle of an event
    request(1'b0, big_records, 1'b0, 0);
    request(1'b0, 4, 1'b0, 0);
    request(1'b1, 0, 1'b0, 0);
    while (!(in_event && current.data && forwarded > 3)) @(negedge clk);
    start_clear();
    idle(20);
    request(1'b0, 4, 1'b0, 0);
    while (clear_left != 0) @(negedge clk);
    idle(300);
    wait_done(20000);
    if (cut_events != 1) fail($sformatf("%0d events cut by the clear, expected 1", cut_events));
    random_traffic(30, 2 * REGION_COLS);
    wait_done(100000);

    // Every column holding records, one record per cycle
    begin
      int unsigned saved_ready;
      int unsigned saved_push;
      int unsigned records;
      saved_ready = ready_pct;
      saved_push = push_pct;
      ready_pct = 100;
      push_pct = 100;
      records = (REGION_COLS * 8 < MAX_RECORDS) ? REGION_COLS * 8 : MAX_RECORDS;
      request(1'b0, records, 1'b1, 0);
      wait_done(20000);
      if (last_record_cycle - first_record_cycle + 1 > records + 2)
        fail($sformatf(
             "%0d records took %0d cycles", records, last_record_cycle - first_record_cycle + 1));
      $display("builder: %0d records in %0d cycles", records,
               last_record_cycle - first_record_cycle + 1);

      // One column alone, one record per cycle
      request_column(REGION_COLS / 2, 40);
      wait_done(20000);
      if (last_record_cycle - first_record_cycle + 1 > 40 + 2)
        fail($sformatf(
             "one column sent 40 records in %0d cycles", last_record_cycle - first_record_cycle + 1
             ));

      // A column fills behind a full group buffer
      request_column(0, 40);
      request_column(REGION_COLS - 1, 6);
      while (!(in_event && current.data)) @(negedge clk);
      ready_pct = 0;
      idle(120);
      ready_pct = saved_ready;
      wait_done(20000);
      if (!column_filled) fail("no column filled behind a full group buffer");

      // A record of the next slot sits behind the last one of its column
      // while the event ends, and stays in the column
      request_column(0, 30);
      request_column(0, 6);
      request_column(REGION_COLS - 1, 3);
      while (!(in_event && current.data)) @(negedge clk);
      ready_pct = 0;
      idle(100);
      ready_pct = saved_ready;
      wait_done(20000);
      if (!next_slot_behind) fail("no record of the next slot behind a popped head");

      // Clear with records in the group buffers
      begin
        int unsigned cut_before;
        cut_before = cut_events;
        request(1'b0, big_records, 1'b0, 0);
        while (!(in_event && current.data && forwarded > 0)) @(negedge clk);
        ready_pct = 0;
        while (group_buffers_empty()) @(negedge clk);
        start_clear();
        idle(10);
        ready_pct = saved_ready;
        while (clear_left != 0) @(negedge clk);
        idle(FANOUT_DELAY + 20);
        request(1'b0, 4, 1'b0, 0);
        idle(300);
        wait_done(20000);
        if (cut_events != cut_before + 1) fail("event with records in the group buffers not cut");
      end

      // Column 1 holds a record of the event's slot with one of the next slot
      // behind it, and column 0 of the same group gets 20 records of the slot
      // one per cycle from the third cycle after the event is taken. The
      // records must leave one per cycle, apart from the wait for column 0.
      // This is the round-robin case, so the event is taken in plain format.
      begin
        int unsigned lead;
        int unsigned done_before;
        int unsigned saved_cluster;
        longint unsigned seen;
        saved_cluster = cluster_pct;
        cluster_pct = 0;
        ready_pct = 100;
        lead = (REVIEW_SLOT + SLOTS - int'(alloc_ptr[SLOT_W-1:0])) % SLOTS;
        repeat (lead) request(1'b0, 0, 1'b0, 0);
        wait_done(20000);
        column_held[0] = 1'b1;
        column_held[1] = 1'b1;
        request_two(0, REVIEW_RECORDS, 1, 1);
        request_column(1, 1);
        while (requests.size() != 0) @(negedge clk);
        feed_left[1] = 2;
        feed_from[1] = cycle;
        done_before = events_done;
        seen = take_cycle;
        while (take_cycle == seen) @(negedge clk);
        if (!take_entry.has_slot || take_entry.slot != SLOT_W'(REVIEW_SLOT))
          fail($sformatf("review event took slot %0d", take_entry.slot));
        feed_left[0] = REVIEW_RECORDS;
        feed_from[0] = take_cycle + 2;
        while (events_done == done_before) @(negedge clk);
        if (event_records != REVIEW_RECORDS + 1)
          fail($sformatf("review event sent %0d records", event_records));
        if (event_span > REVIEW_RECORDS + 1 + REVIEW_OVERHEAD)
          fail($sformatf(
               "%0d records of slot %0d took %0d cycles, limit %0d",
               event_records,
               REVIEW_SLOT,
               event_span,
               REVIEW_RECORDS + 1 + REVIEW_OVERHEAD
               ));
        $display("builder: %0d records of slot %0d with one of the next slot waiting in %0d cycles",
                 event_records, REVIEW_SLOT, event_span);
        wait_done(20000);
        ready_pct = saved_ready;
        cluster_pct = saved_cluster;
      end

      // Raster order from full column FIFOs, first with every column and
      // then with every third one. The event waits in the queue until every
      // column has passed its slot, and its records must then leave one per
      // cycle, columns without records skipped without a gap.
      begin
        int unsigned saved_cluster;
        int unsigned records;
        saved_cluster = cluster_pct;
        cluster_pct = 100;
        ready_pct = 100;
        for (int unsigned step = 1; step <= 3; step += 2) begin
          records = RASTER_PER_COLUMN * ((REGION_COLS + step - 1) / step);
          hold = 1'b1;
          request_every(step, RASTER_PER_COLUMN);
          while (requests.size() != 0 || !columns_read()) @(negedge clk);
          idle(2);
          hold = 1'b0;
          wait_done(20000);
          if (event_records != records)
            fail($sformatf("raster event sent %0d records, expected %0d", event_records, records));
          if (event_span > records + 2)
            fail($sformatf(
                 "raster event with records in one column of %0d took %0d cycles for %0d records",
                 step,
                 event_span,
                 records
                 ));
          $display("builder: raster order, records in one column of %0d, %0d records in %0d cycles",
                   step, records, event_span);
        end

        // Column 0 gets 20 records one per cycle from the third cycle after
        // the take, and column 1 holds one record of the slot with one of the
        // next slot behind it. Column 0 must go first at one record per
        // cycle, and column 1 once column 0 has passed the slot.
        begin
          int unsigned done_before;
          longint unsigned seen;
          longint unsigned passed_at;
          column_held[0] = 1'b1;
          column_held[1] = 1'b1;
          request_two(0, REVIEW_RECORDS, 1, 1);
          request_column(1, 1);
          while (requests.size() != 0) @(negedge clk);
          feed_left[1] = 2;
          feed_from[1] = cycle;
          done_before = events_done;
          seen = take_cycle;
          while (take_cycle == seen) @(negedge clk);
          feed_left[0] = REVIEW_RECORDS;
          feed_from[0] = take_cycle + 2;
          while (events_done == done_before) @(negedge clk);
          if (last_columns.size() != REVIEW_RECORDS + 1)
            fail($sformatf("raster event sent %0d records", last_columns.size()));
          for (int i = 0; i < REVIEW_RECORDS; i++) begin
            if (last_columns[i] != 0) fail($sformatf("raster record %0d from column %0d", i,
                                                     last_columns[i]));
          end
          if (last_cycles[REVIEW_RECORDS-1] - last_cycles[0] + 1 != REVIEW_RECORDS)
            fail($sformatf(
                 "%0d records of one column fed one per cycle took %0d cycles",
                 REVIEW_RECORDS,
                 last_cycles[REVIEW_RECORDS-1] - last_cycles[0] + 1
                 ));
          if (last_columns[REVIEW_RECORDS] != 1) fail("last raster record not from column 1");
          passed_at = column_passed_cycle[0][last_generation];
          if (last_cycles[REVIEW_RECORDS] > passed_at + RASTER_SWITCH)
            fail($sformatf(
                 "column 1 record %0d cycles after column 0 passed, limit %0d",
                 last_cycles[REVIEW_RECORDS] - passed_at,
                 RASTER_SWITCH
                 ));
          $display("builder: raster order, %0d records fed one per cycle in %0d cycles, next column %0d cycles after the pass",
                   REVIEW_RECORDS, last_cycles[REVIEW_RECORDS-1] - last_cycles[0] + 1,
                   last_cycles[REVIEW_RECORDS] - passed_at);
          wait_done(20000);
        end

        // Upset counts: a column counted zero that holds a record, and a
        // column counted one that holds none. Both events must end, with
        // every record, and count an internal error each.
        begin
          int unsigned internal_before;
          internal_before = internal_expected;
          request_upset(1, 1, REGION_COLS - 1, 5, -1);
          request_upset(1, 3, 2, 2, 1);
          wait_done(20000);
          if (internal_expected != internal_before + 2) fail("upset counts not both met");
          if (internal_count != internal_expected)
            fail($sformatf("internal errors %0d, expected %0d", internal_count, internal_expected));
        end

        // Truncation keeps the first records in raster order
        if (REGION_COLS * COLUMN_ROWS > MAX_RECORDS) begin
          int unsigned truncated_before;
          truncated_before = truncated_expected;
          ready_pct = saved_ready;
          request(1'b0, (REGION_COLS * COLUMN_ROWS < MAX_RECORDS + 300) ? REGION_COLS * COLUMN_ROWS :
                  MAX_RECORDS + 300, 1'b0, 0);
          wait_done(100000);
          if (truncated_expected != truncated_before + 1 || truncated_count != truncated_expected)
            fail("raster truncation not counted");
        end
        cluster_pct = saved_cluster;
        ready_pct = saved_ready;
      end
      push_pct = saved_push;
    end

    // Held with nothing queued: the queue fills to its depth and the slots run out
    begin
      int unsigned done_before;
      int unsigned dropped_before;
      done_before = events_done;
      dropped_before = dropped_events;
      hold = 1'b1;
      idle(2);
      for (int i = 0; i < EVENT_QUEUE_DEPTH + 8; i++) begin
        request(1'b0, i % 3, 1'b0, 0);
        idle(1 + i % 4);
      end
      idle(200);
      if (queue.size() != EVENT_QUEUE_DEPTH)
        fail($sformatf("%0d events queued while held, expected %0d", queue.size(), EVENT_QUEUE_DEPTH
             ));
      if (alloc_ptr - release_ptr != SLOT_PTR_W'(SLOTS)) fail("slots not all held while held");
      hold = 1'b0;
      wait_done(100000);
      if (events_done != done_before + EVENT_QUEUE_DEPTH) fail("events lost after the hold");
      if (dropped_events != dropped_before + EVENT_QUEUE_DEPTH - SLOTS)
        fail("events beyond the slots not dropped");
    end

    // An event in progress finishes while held
    begin
      int unsigned done_before;
      request(1'b0, 12, 1'b0, 0);
      while (!(in_event && current.data)) @(negedge clk);
      done_before = events_done;
      hold = 1'b1;
      request(1'b1, 0, 1'b0, 0);
      request(1'b0, 3, 1'b0, 0);
      idle(400);
      if (events_done != done_before + 1 || alloc_ptr - release_ptr != 1)
        fail("event in progress did not finish while held");
      hold = 1'b0;
      wait_done(20000);
    end

    // Clear while held, with the event in progress stalled by the encoder for
    // the whole clear and data events waiting in the queue
    begin
      int unsigned cut_before;
      int unsigned done_before;
      int unsigned saved_ready;
      saved_ready = ready_pct;
      cut_before  = cut_events;
      request(1'b0, big_records, 1'b0, 0);
      while (!(in_event && current.data && forwarded > 0)) @(negedge clk);
      ready_pct = 0;
      hold = 1'b1;
      request(1'b0, 4, 1'b0, 0);
      request(1'b1, 0, 1'b0, 0);
      request(1'b0, 2, 1'b0, 0);
      idle(40);
      start_clear();
      while (clear_left != 0) @(negedge clk);
      idle(FANOUT_DELAY + 20);
      request(1'b0, 5, 1'b0, 0);
      request(1'b0, 0, 1'b0, 0);
      idle(100);
      done_before = events_done;
      ready_pct = saved_ready;
      hold = 1'b0;
      wait_done(20000);
      if (cut_events != cut_before + 1) fail("event stalled through a clear not cut");
      if (events_done != done_before + 6) fail("events queued around the clear missing");
    end

    // Reset in mid-traffic, then an event in the first cycle after it
    random_traffic(10, 2 * REGION_COLS);
    request(1'b0, big_records, 1'b0, 0);
    idle(30);
    rst_n = 1'b0;
    idle(3);
    rst_n = 1'b1;
    request(1'b1, 0, 1'b0, 0);
    request(1'b0, 6, 1'b0, 0);
    begin
      int unsigned done_before;
      done_before = events_done;
      wait_done(20000);
      if (events_done != done_before + 2) fail("events after reset missing");
    end
    random_traffic(40, 3 * REGION_COLS);
    wait_done(100000);

    if (internal_count != internal_expected) fail("unexpected internal error");
    if (truncated_count != truncated_expected) fail("unexpected truncation count");
    $display("builder: cols %0d, %0d events, %0d records, %0d header-only dropped, %0d cut",
             REGION_COLS, events_done, records_done, dropped_events, cut_events);
    $display("builder: %0d raster events, %0d records checked in raster order", raster_events,
             raster_records);
    if (cluster_pct != 0 && raster_records == 0) fail("no record checked in raster order");
    $display("PASS");
    $finish;
  end

  initial begin
    #(longint'(2 * HALF_PERIOD) * WATCHDOG_CYCLES);
    $fatal(1, "builder cols %0d seed %0d: watchdog at cycle %0d", REGION_COLS, seed, cycle);
  end

endmodule
