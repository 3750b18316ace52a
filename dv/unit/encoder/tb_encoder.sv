// Hit encoder testbench: items in, link words decoded back by an independent decoder
`timescale 1ps / 1ps
module tb_encoder
  import sgr_pkg::*;
#(
    parameter int unsigned FINE_W = 4
);

  localparam int unsigned HALF_PERIOD = 1389;
  localparam int unsigned WATCHDOG_CYCLES = 2_000_000;
  localparam int unsigned HEADER_LATENCY_MAX = 3;
  localparam real RATE_BITS_MAX = 40.0;
  localparam real CLUSTER_RATE_EXTRA_MAX = 2.0;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic item_valid = 1'b0;
  enc_item_t item = '0;
  logic item_ready;
  logic word_valid;
  link_word_t word;
  logic word_ready = 1'b1;
  logic [REGION_PIXELS-1:0][FINE_W-1:0] item_fine = '0;
  logic fine_enable = 1'b0;
  cluster_mark_t item_mark = '0;

  always #(HALF_PERIOD) clk = ~clk;

  sgr_hit_encoder #(
      .FINE_W(FINE_W)
  ) u_dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_item_valid (item_valid),
      .i_item       (item),
      .i_item_fine  (item_fine),
      .i_item_mark  (item_mark),
      .i_fine_enable(fine_enable),
      .o_item_ready (item_ready),
      .o_word_valid (word_valid),
      .o_word       (word),
      .i_word_ready (word_ready)
  );

  // Settings
  int unsigned seed = 1;
  int unsigned ready_pct = 100;
  int unsigned gap_pct = 0;
  longint unsigned cycle = 0;

  always @(posedge clk) cycle <= cycle + 1;

  // Expected events, in send order
  typedef logic [REGION_PIXELS-1:0][FINE_W-1:0] fine_codes_t;

  typedef struct {
    header_t header;
    col_record_t records[$];
    fine_codes_t fines[$];
    cluster_mark_t marks[$];
    bit fine;
    bit cluster;
    bit check_example;
    bit check_cluster_example;
    bit cut;
  } exp_event_t;

  exp_event_t expected[$];
  int unsigned events_checked = 0;
  int unsigned records_checked = 0;
  int unsigned cut_records = 0;
  bit measuring = 1'b0;
  longint unsigned measure_bits = 0;
  longint unsigned measure_records = 0;
  longint unsigned measure_words = 0;
  longint unsigned measure_events = 0;
  longint unsigned measure_clusters = 0;
  longint unsigned measure_stalls = 0;

  // Cluster format counts, each with a floor at the end of the run
  int unsigned cluster_events = 0;
  int unsigned cluster_records_checked = 0;
  int unsigned fine_cluster_records = 0;
  int unsigned clusters_checked = 0;
  int unsigned multi_member_clusters = 0;
  int unsigned near_positions = 0;
  int unsigned far_positions = 0;
  int unsigned splits_checked = 0;
  int unsigned cut_cluster_events = 0;

  // Cluster format of each event: 0 plain, 1 clusters, 2 either at random
  int unsigned cluster_policy = 0;
  int unsigned cluster_pct = 50;

  // Neighbour position codes nnn of the cluster code, as column and row steps
  localparam int NEAR_STEPS[8][2] = '{
      '{0, 1},
      '{1, -1},
      '{1, 0},
      '{1, 1},
      '{0, -1},
      '{-1, -1},
      '{-1, 0},
      '{-1, 1}
  };

  // Two-member cluster worked from the cluster code rules: the record of the
  // record code example at column 5, row 2 with the split mark, then pixel 0
  // of column 6, row 1 at phase 7 and ToT 9
  localparam string CLUSTER_EXAMPLE_BITS = {
    "1",
    "101000000010",
    "1",
    "1011000100010000111100",
    "1",
    "0001",
    "10101010",
    "00111",
    "1001",
    "0"
  };
  string cluster_example_bits;

  // Normative examples of the record code section, the second with fine codes 9 and 2
  localparam string EXAMPLE_BITS = "1000100000101011000100010000111100";
  localparam string EXAMPLE_FINE_BITS = "100010000010101100010001000011110010010010";
  string example_bits;
  string example_fine_bits;

  // Fine-time mode: 0 off, 1 on, 2 toggled at random
  int unsigned mode_policy = 0;
  int unsigned toggle_pct = 3;
  bit event_mode = 1'b0;
  int unsigned fine_events = 0;
  int unsigned plain_events = 0;
  int unsigned mid_event_switches = 0;
  int unsigned header_switches = 0;
  int unsigned fine_records_checked = 0;

  function automatic exp_event_t empty_event();
    exp_event_t ev;
    ev.header = '0;
    ev.records.delete();
    ev.fines.delete();
    ev.marks.delete();
    ev.fine = 1'b0;
    ev.cluster = 1'b0;
    ev.check_example = 1'b0;
    ev.check_cluster_example = 1'b0;
    ev.cut = 1'b0;
    return ev;
  endfunction

  function automatic cluster_mark_t make_mark(bit first, bit last, bit split);
    cluster_mark_t mark;
    mark.first = first;
    mark.last  = last;
    mark.split = split;
    return mark;
  endfunction

  // Cuts the records into clusters of consecutive records, 1 to max_size long
  function automatic void mark_clusters(ref exp_event_t ev, input int unsigned max_size);
    int unsigned left = 0;
    bit split = 1'b0;
    ev.cluster = 1'b1;
    ev.marks.delete();
    foreach (ev.records[i]) begin
      bit first = (left == 0);
      if (first) begin
        left  = 1 + $urandom % max_size;
        split = ($urandom % 4) == 0;
      end
      left--;
      // A cut event may stop inside a cluster
      ev.marks.push_back(make_mark(
                         first, left == 0 || (i == ev.records.size() - 1 && !ev.cut), split));
    end
  endfunction

  // Format of the next event under the cluster policy
  function automatic bit pick_cluster();
    if (cluster_policy == 2) return ($urandom % 100) < cluster_pct;
    return cluster_policy[0];
  endfunction

  // Driver, working on falling edges
  logic taken = 1'b0;

  always @(posedge clk) taken <= item_valid && item_ready;

  // Cycles in which a record waits at the input
  always @(posedge clk)
    if (measuring && rst_n && item_valid && !item_ready && item.kind == ENC_RECORD)
      measure_stalls++;

  int unsigned ends_taken = 0;

  always @(posedge clk)
    if (item_valid && item_ready && item.kind == ENC_END)
      ends_taken <= ends_taken + 1;

  // The event's format is the mode in the cycle its header is taken
  always @(posedge clk) begin
    if (rst_n && item_valid && item_ready) begin
      if (item.kind == ENC_HEADER) begin
        if (expected.size() == 0)
          $error("encoder seed %0d cycle %0d: header taken with no event expected", seed, cycle);
        else begin
          expected[expected.size()-1].fine = fine_enable;
          expected[expected.size()-1].header.fine = fine_enable;
        end
        if (fine_enable != event_mode) header_switches++;
        event_mode = fine_enable;
      end else if (fine_enable != event_mode) begin
        mid_event_switches++;
      end
    end
  end

  always @(negedge clk) begin
    if (mode_policy == 2 && ($urandom % 100) < toggle_pct) fine_enable = !fine_enable;
    else if (mode_policy < 2) fine_enable = mode_policy[0];
  end

  task automatic wait_taken();
    do @(negedge clk); while (!taken);
  endtask
  // Marks outside a record of a cluster-format event, and the format field
  // outside a header, carry junk that the encoder must ignore
  task automatic send(input enc_item_t next, input fine_codes_t fine,
                      input cluster_mark_t mark = cluster_mark_t'($urandom));
    if (next.kind != ENC_HEADER) next.cluster = 1'($urandom);
    item = next;
    item_fine = fine;
    item_mark = mark;
    item_valid = 1'b1;
    wait_taken();
    item_valid = 1'b0;
    item_fine  = fine_codes_t'({$urandom, $urandom, $urandom});
    item_mark  = cluster_mark_t'($urandom);
    while (($urandom % 100) < gap_pct) @(negedge clk);
  endtask

  task automatic send_event(input exp_event_t ev);
    enc_item_t next;
    while (ev.fines.size() < ev.records.size()) ev.fines.push_back(random_fine());
    if (!ev.cluster && !ev.check_example && pick_cluster()) mark_clusters(ev, 8);
    expected.push_back(ev);
    next = '0;
    next.kind = ENC_HEADER;
    next.cluster = ev.cluster;
    next.header = ev.header;
    send(next, fine_codes_t'({$urandom, $urandom, $urandom}));
    foreach (ev.records[i]) begin
      next = '0;
      next.kind = ENC_RECORD;
      next.record = ev.records[i];
      if (ev.cluster) send(next, ev.fines[i], ev.marks[i]);
      else send(next, ev.fines[i]);
    end
    if (!ev.cut) begin
      next = '0;
      next.kind = ENC_END;
      send(next, fine_codes_t'({$urandom, $urandom, $urandom}));
    end
  endtask

  function automatic header_t random_header(int unsigned records);
    header_t h;
    h = '0;
    h.ctrl_type = CTRL_HEADER;
    h.count = $urandom;
    h.tag = TAG_W'($urandom);
    h.event_num = EVENT_NUM_W'($urandom);
    h.flags = flags_t'($urandom);
    h.record_count = RECORD_COUNT_W'(records);
    // The builder leaves the flag clear, the encoder sets it
    h.fine = 1'b0;
    return h;
  endfunction

  function automatic col_record_t make_record(int unsigned col, int unsigned row, hitmap_t hitmap,
                                              bit one_phase);
    col_record_t r;
    phase_t shared;
    r = '0;
    r.slot = SLOT_W'($urandom);
    r.col = COL_W'(col);
    r.row = ROW_W'(row);
    r.data.hitmap = hitmap;
    shared = phase_t'($urandom % PHASES);
    for (int p = 0; p < REGION_PIXELS; p++) begin
      // Unfired pixels carry junk, which the code must ignore
      r.data.phase[p] = one_phase && hitmap[p] ? shared : phase_t'($urandom);
      r.data.tot[p]   = tot_t'($urandom);
      if (hitmap[p] && !one_phase) r.data.phase[p] = phase_t'($urandom % PHASES);
    end
    return r;
  endfunction

  // Unfired pixels carry junk here too
  function automatic fine_codes_t random_fine();
    fine_codes_t fine;
    fine = fine_codes_t'({$urandom, $urandom, $urandom});
    case ($urandom % 8)
      0: fine = '0;
      1: fine = '1;
      default: ;
    endcase
    return fine;
  endfunction

  function automatic hitmap_t random_hitmap();
    hitmap_t hitmap;
    do hitmap = hitmap_t'($urandom); while (hitmap == '0);
    if (($urandom % 2) == 0)
      hitmap = hitmap & hitmap_t'($urandom) | hitmap_t'(1 << ($urandom % 16));
    return hitmap;
  endfunction

  // Monitor and decoder
  bit stream[$];
  int stream_pos;
  int unsigned stream_words;
  bit in_event = 1'b0;
  longint unsigned header_seen_cycle;
  bit after_reset = 1'b0;
  int unsigned resets_checked = 0;

  // A cut event may end inside a record, which the decoder then leaves out
  bit cut_mode = 1'b0;
  bit ran_out = 1'b0;
  string held_errors[$];

  function automatic void report(string message);
    if (cut_mode) held_errors.push_back(message);
    else $error("%s", message);
  endfunction

  function automatic int unsigned take_bits(int unsigned n);
    int unsigned value = 0;
    for (int unsigned i = 0; i < n; i++) begin
      if (stream_pos >= stream.size()) begin
        if (cut_mode) begin
          ran_out = 1'b1;
          return value;
        end
        $error("encoder seed %0d cycle %0d: event %0d runs past its data words", seed, cycle,
               events_checked);
        return value;
      end
      value = (value << 1) | int'(stream[stream_pos]);
      stream_pos++;
    end
    return value;
  endfunction

  function automatic void read_node(output bit first, output bit second);
    if (take_bits(1) == 1) begin
      first  = 1'b1;
      second = (take_bits(1) == 1);
    end else begin
      first  = 1'b0;
      second = 1'b1;
    end
  endfunction

  function automatic hitmap_t decode_pair(int unsigned row, int unsigned half_col);
    bit first, second;
    hitmap_t hitmap = '0;
    read_node(first, second);
    if (first) hitmap[4*row+2*half_col] = 1'b1;
    if (second) hitmap[4*row+2*half_col+1] = 1'b1;
    return hitmap;
  endfunction

  function automatic hitmap_t decode_quad(int unsigned half, int unsigned half_col);
    bit first, second;
    hitmap_t hitmap = '0;
    read_node(first, second);
    if (first) hitmap |= decode_pair(2 * half, half_col);
    if (second) hitmap |= decode_pair(2 * half + 1, half_col);
    return hitmap;
  endfunction

  function automatic hitmap_t decode_half(int unsigned half);
    bit first, second;
    hitmap_t hitmap = '0;
    read_node(first, second);
    if (first) hitmap |= decode_quad(half, 0);
    if (second) hitmap |= decode_quad(half, 1);
    return hitmap;
  endfunction

  function automatic hitmap_t decode_tree();
    bit first, second;
    hitmap_t hitmap = '0;
    read_node(first, second);
    if (first) hitmap |= decode_half(0);
    if (second) hitmap |= decode_half(1);
    return hitmap;
  endfunction

  // Address form the specification asks for: 0, 1 or 2
  function automatic int expected_form(int prev_col, int prev_row, int col, int row);
    if (col == prev_col && row - prev_row >= 1 && row - prev_row <= 8) return 0;
    if (col - prev_col >= 1 && col - prev_col <= 8) return 1;
    return 2;
  endfunction

  // A position is a neighbour when the regions share an edge or a corner
  function automatic int near_code(int prev_col, int prev_row, int col, int row);
    for (int n = 0; n < 8; n++)
    if (col - prev_col == NEAR_STEPS[n][0] && row - prev_row == NEAR_STEPS[n][1]) return n;
    return -1;
  endfunction

  // The address is relative to the previous record of a plain event, and to
  // the previous cluster's first member in a cluster-format event
  function automatic void check_event(exp_event_t ev);
    int prev_col = 0;
    int prev_row = 0;
    int member_col = 0;
    int member_row = 0;
    int unsigned total_bits;
    int unsigned words_needed;
    int unsigned whole = 0;
    stream_pos = 0;
    ran_out = 1'b0;
    if (ev.records.size() > 0) begin
      int unsigned format_bit;
      cut_mode = ev.cut;
      held_errors.delete();
      format_bit = take_bits(1);
      if (!ran_out && format_bit != int'(ev.cluster))
        $error(
            "encoder seed %0d event %0d: format bit expected %0d seen %0d",
            seed,
            events_checked,
            ev.cluster,
            format_bit
        );
      cut_mode = 1'b0;
    end
    foreach (ev.records[i]) begin
      col_record_t r;
      int form, col, row, start;
      hitmap_t hitmap;
      bit shared;
      int unsigned shared_phase;
      bit all_same;
      phase_t first_phase;
      bit opens;
      r = ev.records[i];
      start = stream_pos;
      cut_mode = ev.cut;
      held_errors.delete();
      opens = !ev.cluster || ev.marks[i].first;
      if (!opens) begin
        int expected_near = near_code(member_col, member_row, int'(r.col), int'(r.row));
        int code = -1;
        if (take_bits(1) == 0) begin
          code = int'(take_bits(3));
          col  = member_col + NEAR_STEPS[code][0];
          row  = member_row + NEAR_STEPS[code][1];
          near_positions++;
        end else begin
          col = int'(take_bits(7));
          row = int'(take_bits(7));
          far_positions++;
        end
        if (col != int'(r.col) || row != int'(r.row) || code != expected_near)
          report($sformatf(
                 "encoder seed %0d event %0d record %0d: position expected %0d,%0d (code %0d) seen %0d,%0d (code %0d)",
                 seed,
                 events_checked,
                 i,
                 r.col,
                 r.row,
                 expected_near,
                 col,
                 row,
                 code
                 ));
      end else if (take_bits(1) == 0) begin
        form = 0;
        col  = prev_col;
        row  = prev_row + 1 + int'(take_bits(3));
      end else if (take_bits(1) == 0) begin
        form = 1;
        col  = prev_col + 1 + int'(take_bits(3));
        row  = int'(take_bits(7));
      end else begin
        form = 2;
        col  = int'(take_bits(7));
        row  = int'(take_bits(7));
      end
      if (opens && (col != int'(r.col) || row != int'(r.row)))
        report($sformatf(
               "encoder seed %0d event %0d record %0d: address expected %0d,%0d seen %0d,%0d",
               seed,
               events_checked,
               i,
               r.col,
               r.row,
               col,
               row
               ));
      if (opens && form != expected_form(prev_col, prev_row, int'(r.col), int'(r.row)))
        report($sformatf(
               "encoder seed %0d event %0d record %0d: address form expected %0d seen %0d",
               seed,
               events_checked,
               i,
               expected_form(
                   prev_col, prev_row, int'(r.col), int'(r.row)
               ),
               form
               ));
      if (opens) begin
        prev_col = int'(r.col);
        prev_row = int'(r.row);
      end
      if (opens && ev.cluster) begin
        int unsigned split = take_bits(1);
        if (split != int'(ev.marks[i].split))
          report($sformatf(
                 "encoder seed %0d event %0d record %0d: split bit expected %0d seen %0d",
                 seed,
                 events_checked,
                 i,
                 ev.marks[i].split,
                 split
                 ));
        if (split) splits_checked++;
      end
      member_col = int'(r.col);
      member_row = int'(r.row);
      hitmap = decode_tree();
      if (hitmap != r.data.hitmap)
        report($sformatf(
               "encoder seed %0d event %0d record %0d: hitmap expected %h seen %h",
               seed,
               events_checked,
               i,
               r.data.hitmap,
               hitmap
               ));
      all_same = 1'b1;
      first_phase = '0;
      for (int p = REGION_PIXELS - 1; p >= 0; p--)
      if (r.data.hitmap[p]) first_phase = r.data.phase[p];
      for (int p = 0; p < REGION_PIXELS; p++)
      if (r.data.hitmap[p] && r.data.phase[p] != first_phase) all_same = 1'b0;
      shared = (take_bits(1) == 0);
      if (shared != all_same)
        report($sformatf(
               "encoder seed %0d event %0d record %0d: shared phase form expected %0d seen %0d",
               seed,
               events_checked,
               i,
               all_same,
               shared
               ));
      if (shared) begin
        shared_phase = take_bits(4);
        if (shared_phase != int'(first_phase))
          report($sformatf(
                 "encoder seed %0d event %0d record %0d: phase expected %0d seen %0d",
                 seed,
                 events_checked,
                 i,
                 first_phase,
                 shared_phase
                 ));
      end else begin
        for (int p = 0; p < REGION_PIXELS; p++) begin
          if (r.data.hitmap[p]) begin
            int unsigned ph = take_bits(4);
            if (ph != int'(r.data.phase[p]))
              report($sformatf(
                     "encoder seed %0d event %0d record %0d: pixel %0d phase expected %0d seen %0d",
                     seed,
                     events_checked,
                     i,
                     p,
                     r.data.phase[p],
                     ph
                     ));
          end
        end
      end
      for (int p = 0; p < REGION_PIXELS; p++) begin
        if (r.data.hitmap[p]) begin
          int unsigned tot = take_bits(TOT_W);
          if (tot != int'(r.data.tot[p]))
            report($sformatf(
                   "encoder seed %0d event %0d record %0d: pixel %0d ToT expected %0d seen %0d",
                   seed,
                   events_checked,
                   i,
                   p,
                   r.data.tot[p],
                   tot
                   ));
        end
      end
      if (ev.fine) begin
        for (int p = 0; p < REGION_PIXELS; p++) begin
          if (r.data.hitmap[p]) begin
            int unsigned code = take_bits(FINE_W);
            if (code != int'(ev.fines[i][p]))
              report($sformatf(
                     "encoder seed %0d event %0d record %0d: pixel %0d fine code expected %0d seen %0d",
                     seed,
                     events_checked,
                     i,
                     p,
                     ev.fines[i][p],
                     code
                     ));
          end
        end
      end
      if (ev.cluster) begin
        int unsigned follow = take_bits(1);
        if (follow != int'(!ev.marks[i].last))
          report($sformatf(
                 "encoder seed %0d event %0d record %0d: follow bit expected %0d seen %0d",
                 seed,
                 events_checked,
                 i,
                 !ev.marks[i].last,
                 follow
                 ));
      end
      if (ev.check_example && i == 1) begin
        string seen = "";
        string wanted;
        for (int b = start; b < stream_pos; b++) seen = {seen, stream[b] ? "1" : "0"};
        wanted = ev.fine ? example_fine_expected() : EXAMPLE_BITS;
        if (ev.fine) example_fine_bits = seen;
        else example_bits = seen;
        if (seen != wanted)
          report($sformatf(
                 "encoder seed %0d: worked example expected %s seen %s", seed, wanted, seen));
      end
      if (measuring) begin
        measure_bits += longint'(stream_pos - start);
        measure_records++;
        if (opens) measure_clusters++;
      end
      cut_mode = 1'b0;
      if (ran_out) break;
      foreach (held_errors[k]) $error("%s", held_errors[k]);
      whole++;
      records_checked++;
      if (ev.fine) fine_records_checked++;
      if (ev.cluster) begin
        cluster_records_checked++;
        if (ev.fine) fine_cluster_records++;
        if (ev.marks[i].first) clusters_checked++;
        if (!ev.marks[i].first && ev.marks[i].last) multi_member_clusters++;
      end
    end
    if (ev.check_cluster_example) begin
      cluster_example_bits = "";
      for (int b = 0; b < stream_pos; b++)
      cluster_example_bits = {cluster_example_bits, stream[b] ? "1" : "0"};
      if (cluster_example_bits != CLUSTER_EXAMPLE_BITS)
        $error(
            "encoder seed %0d: cluster example expected %s seen %s",
            seed,
            CLUSTER_EXAMPLE_BITS,
            cluster_example_bits
        );
    end
    cut_mode = 1'b0;
    if (ev.cut) begin
      // The partial last word is dropped, so nothing but record bits is left
      if (!ran_out && stream_pos != stream.size())
        $error(
            "encoder seed %0d event %0d: cut event carries %0d fill bits after %0d records",
            seed,
            events_checked,
            stream.size() - stream_pos,
            whole
        );
      cut_records += whole;
      if (ev.cluster) cut_cluster_events++;
      return;
    end
    total_bits   = stream_pos;
    words_needed = (total_bits + WORD_W - 1) / WORD_W;
    if (stream_words != words_needed)
      report($sformatf(
             "encoder seed %0d event %0d: data words expected %0d seen %0d",
             seed,
             events_checked,
             words_needed,
             stream_words
             ));
    for (int b = stream_pos; b < stream.size(); b++)
    if (stream[b]) begin
      report($sformatf(
             "encoder seed %0d event %0d: padding bit %0d is not zero", seed, events_checked, b));
      break;
    end
    if (measuring) begin
      measure_words += stream_words;
      measure_events++;
    end
  endfunction

  // The example's codes at other widths, from the same rule
  function automatic string example_fine_expected();
    string bits = EXAMPLE_BITS;
    logic [FINE_W-1:0] codes[2];
    if (FINE_W == 4) return EXAMPLE_FINE_BITS;
    codes[0] = FINE_W'(9);
    codes[1] = FINE_W'(2);
    foreach (codes[k]) for (int b = FINE_W - 1; b >= 0; b--) bits = {bits, codes[k][b] ? "1" : "0"};
    return bits;
  endfunction

  task automatic close_event();
    exp_event_t ev;
    if (in_event) begin
      ev = expected.pop_front();
      check_event(ev);
      if (ev.fine) fine_events++;
      else plain_events++;
      if (ev.cluster) cluster_events++;
      events_checked++;
    end
    in_event = 1'b0;
  endtask

  always @(posedge clk) begin
    if (rst_n && word_valid && word_ready) begin
      // Nothing from before a reset may leave, so the next header comes first
      if (after_reset) begin
        if (!word.control)
          $error(
              "encoder seed %0d cycle %0d: data word before the first header after reset",
              seed,
              cycle
          );
        else if (expected.size() == 0 || word.word != expected[0].header)
          $error(
              "encoder seed %0d cycle %0d: first header after reset is not the next one",
              seed,
              cycle
          );
        else resets_checked++;
        after_reset = 1'b0;
      end
      if (word.control) begin
        close_event();
        if (expected.size() == 0)
          $error("encoder seed %0d cycle %0d: unexpected header", seed, cycle);
        else if (word.word != expected[0].header)
          $error(
              "encoder seed %0d cycle %0d: header expected %h seen %h",
              seed,
              cycle,
              expected[0].header,
              word.word
          );
        in_event = 1'b1;
        stream.delete();
        stream_words = 0;
        header_seen_cycle = cycle;
      end else begin
        if (!in_event)
          $error("encoder seed %0d cycle %0d: data word outside an event", seed, cycle);
        for (int b = WORD_W - 1; b >= 0; b--) stream.push_back(word.word[b]);
        stream_words++;
      end
    end
  end

  // Backpressure
  always @(posedge clk) word_ready <= (($urandom % 100) < ready_pct);

  task automatic drain();
    int unsigned guard = 0;
    while (expected.size() > 1 || (expected.size() == 1 && !in_event) || u_dut.o_word_valid ||
           !u_dut.pipe_empty || item_valid) begin
      @(negedge clk);
      guard++;
      if (guard > 10000) $fatal(1, "encoder seed %0d cycle %0d: drain timed out", seed, cycle);
    end
    repeat (4) @(negedge clk);
    close_event();
  endtask

  // Stimulus
  task automatic worked_example(bit fine);
    exp_event_t  ev;
    col_record_t r;
    fine_codes_t codes;
    mode_policy = int'(fine);
    ev = empty_event();
    ev.check_example = 1'b1;
    r = make_record(3, 9, 16'h0001, 1'b1);
    ev.records.push_back(r);
    ev.fines.push_back(random_fine());
    r = '0;
    r.col = 5;
    r.row = 2;
    r.data.hitmap = 16'h0060;
    r.data.phase[5] = 4;
    r.data.phase[6] = 4;
    r.data.tot[5] = 3;
    r.data.tot[6] = 12;
    r.data.phase[0] = 7;
    r.data.tot[1] = 9;
    ev.records.push_back(r);
    codes = random_fine();
    codes[5] = FINE_W'(9);
    codes[6] = FINE_W'(2);
    ev.fines.push_back(codes);
    ev.header = random_header(2);
    @(negedge clk);
    send_event(ev);
  endtask

  task automatic corner_events();
    exp_event_t ev;
    // Empty events
    for (int i = 0; i < 3; i++) begin
      ev = empty_event();
      ev.header = random_header(0);
      send_event(ev);
    end
    // Every pixel alone, every ToT, shared phase
    ev = empty_event();
    for (int p = 0; p < REGION_PIXELS; p++) begin
      col_record_t r = make_record(p, 2 * p, hitmap_t'(1 << p), 1'b1);
      r.data.tot[p] = tot_t'(p);
      ev.records.push_back(r);
    end
    ev.header = random_header(ev.records.size());
    send_event(ev);
    // All sixteen, mixed and shared phases, longest code
    ev = empty_event();
    for (int i = 0; i < 6; i++) begin
      col_record_t r = make_record(10 + 20 * (i % 3), 70 - i, '1, i % 2 == 0);
      if (i % 2 == 0) r.data.phase[15] = r.data.phase[0] + 1'b1;
      ev.records.push_back(r);
    end
    ev.header = random_header(ev.records.size());
    send_event(ev);
    // Address steps of every form and direction
    ev = empty_event();
    begin
      int steps[][2] = '{
          '{0, 1},
          '{0, 1},
          '{0, 8},
          '{0, 9},
          '{0, 1},
          '{1, -20},
          '{8, 5},
          '{9, 0},
          '{-3, 4},
          '{0, -1},
          '{0, 0},
          '{2, 0},
          '{-30, 30},
          '{1, 79},
          '{7, -79},
          '{0, 8},
          '{95 - 66, 0}
      };
      int col = 0, row = 0;
      ev.records.push_back(make_record(0, 0, 16'h8000, 1'b0));
      foreach (steps[i]) begin
        col += steps[i][0];
        row += steps[i][1];
        if (col < 0) col = 0;
        if (row < 0) row = 0;
        ev.records.push_back(make_record(col, row, random_hitmap(), i % 3 != 0));
      end
      ev.records.push_back(make_record(95, 79, random_hitmap(), 1'b1));
      ev.records.push_back(make_record(0, 0, random_hitmap(), 1'b1));
      ev.records.push_back(make_record(8, 1, random_hitmap(), 1'b1));
      ev.records.push_back(make_record(8, 9, random_hitmap(), 1'b1));
      ev.records.push_back(make_record(8, 18, random_hitmap(), 1'b1));
    end
    ev.header = random_header(ev.records.size());
    send_event(ev);
  endtask

  task automatic random_events(int unsigned count);
    for (int unsigned e = 0; e < count; e++) begin
      exp_event_t  ev;
      int unsigned n;
      ev = empty_event();
      n  = ($urandom % 4 == 0) ? 0 : $urandom % 40;
      for (int unsigned i = 0; i < n; i++) begin
        ev.records.push_back(make_record(
                             $urandom % 96, $urandom % 80, random_hitmap(), $urandom % 2 == 0));
      end
      ev.header = random_header(n);
      send_event(ev);
    end
  endtask

  // Events cut short by a clear, each followed by a whole one
  task automatic cut_events(int unsigned count);
    for (int unsigned e = 0; e < count; e++) begin
      exp_event_t  ev;
      int unsigned n;
      int unsigned col;
      int unsigned row;
      ev = empty_event();
      ev.cut = 1'b1;
      n = $urandom % 12;
      col = $urandom % 90;
      row = $urandom % 40;
      for (int unsigned i = 0; i < n; i++) begin
        row += 1 + $urandom % 3;
        ev.records.push_back(make_record(col, row, random_hitmap(), $urandom % 2 == 0));
      end
      ev.header = random_header(n + 1 + $urandom % 8);
      send_event(ev);
      ev = empty_event();
      n  = 1 + $urandom % 6;
      for (int unsigned i = 0; i < n; i++) begin
        ev.records.push_back(make_record(
                             $urandom % 96, $urandom % 80, random_hitmap(), $urandom % 2 == 0));
      end
      ev.header = random_header(n);
      send_event(ev);
    end
  endtask

  // Clusters of the rate test at 48 x 40 regions, merged in column order
  function automatic exp_event_t rate_event();
    exp_event_t ev;
    begin
      int unsigned n;
      int unsigned cols[$];
      int unsigned rows[$];
      ev = empty_event();
      n  = 8 + $urandom % 15;
      for (int unsigned i = 0; i < n; i++) begin
        cols.push_back($urandom % 48);
      end
      cols.sort();
      // Within a column, rows leave lowest first
      for (int unsigned i = 0; i < n; i++) rows.push_back($urandom % 40);
      for (int unsigned i = 0; i < n; i++) begin
        for (int unsigned j = i + 1; j < n; j++) begin
          if (cols[j] == cols[i] && rows[j] < rows[i]) begin
            int unsigned t = rows[i];
            rows[i] = rows[j];
            rows[j] = t;
          end
        end
      end
      for (int unsigned i = 0; i < n; i++) begin
        col_record_t r;
        hitmap_t hitmap;
        int unsigned top_row = $urandom % 3;
        int unsigned left_col = $urandom % 3;
        int unsigned seed_pixel = $urandom % 4;
        phase_t phase = phase_t'($urandom % PHASES);
        hitmap = '0;
        for (int unsigned k = 0; k < 4; k++) begin
          if (k == seed_pixel || ($urandom % 2) == 0) hitmap[4*(top_row+k/2)+left_col+k%2] = 1'b1;
        end
        r = make_record(cols[i], rows[i], hitmap, 1'b1);
        for (int p = 0; p < REGION_PIXELS; p++) begin
          if (hitmap[p]) begin
            r.data.phase[p] = phase;
            r.data.tot[p]   = tot_t'(1 + $urandom % 15);
          end
        end
        ev.records.push_back(r);
      end
      ev.header = random_header(n);
    end
    return ev;
  endfunction

  // One-record clusters of the same records
  function automatic exp_event_t single_clusters(exp_event_t plain);
    exp_event_t ev = plain;
    ev.cluster = 1'b1;
    ev.marks.delete();
    foreach (ev.records[i]) ev.marks.push_back(make_mark(1'b1, 1'b1, 1'b0));
    return ev;
  endfunction

  // Column or row near the matrix edges more often than elsewhere
  function automatic int unsigned edge_biased(int unsigned size);
    case ($urandom % 8)
      0: return 0;
      1: return size - 1;
      default: return $urandom % size;
    endcase
  endfunction

  // Clusters as chains of neighbours with escapes, anywhere in a 96 x 80 matrix
  function automatic exp_event_t chain_event();
    exp_event_t  ev;
    int unsigned clusters;
    ev = empty_event();
    ev.cluster = 1'b1;
    clusters = ($urandom % 6 == 0) ? 1 : $urandom % 10;
    for (int unsigned k = 0; k < clusters; k++) begin
      int unsigned size = 1 + $urandom % 8;
      bit split = ($urandom % 4) == 0;
      int col = int'(edge_biased(96));
      int row = int'(edge_biased(80));
      for (int unsigned m = 0; m < size; m++) begin
        if (m > 0) begin
          if ($urandom % 4 == 0) begin
            col = int'(edge_biased(96));
            row = int'(edge_biased(80));
          end else begin
            int next_col, next_row;
            do begin
              int unsigned n = $urandom % 8;
              next_col = col + NEAR_STEPS[n][0];
              next_row = row + NEAR_STEPS[n][1];
            end while (next_col < 0 || next_col > 95 || next_row < 0 || next_row > 79);
            col = next_col;
            row = next_row;
          end
        end
        ev.records.push_back(make_record(col, row, random_hitmap(), $urandom % 2 == 0));
        ev.marks.push_back(make_mark(m == 0, m == size - 1, split));
      end
    end
    ev.header = random_header(ev.records.size());
    return ev;
  endfunction

  task automatic chain_events(int unsigned count);
    for (int unsigned e = 0; e < count; e++) send_event(chain_event());
  endtask

  task automatic cluster_example();
    exp_event_t  ev;
    col_record_t r;
    mode_policy = 0;
    ev = empty_event();
    ev.cluster = 1'b1;
    ev.check_cluster_example = 1'b1;
    r = '0;
    r.col = 5;
    r.row = 2;
    r.data.hitmap = 16'h0060;
    r.data.phase[5] = 4;
    r.data.phase[6] = 4;
    r.data.tot[5] = 3;
    r.data.tot[6] = 12;
    ev.records.push_back(r);
    ev.marks.push_back(make_mark(1'b1, 1'b0, 1'b1));
    r = '0;
    r.col = 6;
    r.row = 1;
    r.data.hitmap = 16'h0001;
    r.data.phase[0] = 7;
    r.data.tot[0] = 9;
    r.data.phase[3] = 2;
    r.data.tot[3] = 5;
    ev.records.push_back(r);
    ev.marks.push_back(make_mark(1'b0, 1'b1, 1'b1));
    ev.header = random_header(2);
    @(negedge clk);
    send_event(ev);
  endtask

  // Pixel clusters of the cluster building section at random pixel positions
  // of a 48 x 40 region matrix, so that most cross region boundaries: 2 x 2
  // and 3 x 3 blocks and lines of 2 to 8 pixels along a column or a row. The
  // records leave in raster order.
  localparam int unsigned MIX_COLS = 48;
  localparam int unsigned MIX_ROWS = 40;

  function automatic exp_event_t boundary_event();
    exp_event_t  ev;
    col_record_t by_region[int unsigned];
    int unsigned shapes;
    ev = empty_event();
    shapes = 8 + $urandom % 15;
    for (int unsigned k = 0; k < shapes; k++) begin
      int unsigned width, height, x0, y0;
      phase_t phase = phase_t'($urandom % PHASES);
      case ($urandom % 4)
        0: begin
          width  = 2;
          height = 2;
        end
        1: begin
          width  = 3;
          height = 3;
        end
        2: begin
          width  = 1;
          height = 2 + $urandom % 7;
        end
        default: begin
          width  = 2 + $urandom % 7;
          height = 1;
        end
      endcase
      x0 = $urandom % (4 * MIX_COLS - width + 1);
      y0 = $urandom % (4 * MIX_ROWS - height + 1);
      for (int unsigned dx = 0; dx < width; dx++) begin
        for (int unsigned dy = 0; dy < height; dy++) begin
          int unsigned x = x0 + dx;
          int unsigned y = y0 + dy;
          int unsigned key = (x / 4) * MIX_ROWS + y / 4;
          int unsigned p = 4 * (y % 4) + x % 4;
          if (!by_region.exists(key)) by_region[key] = make_record(x / 4, y / 4, '0, 1'b0);
          by_region[key].data.hitmap[p] = 1'b1;
          by_region[key].data.phase[p] = phase;
          by_region[key].data.tot[p] = tot_t'(1 + $urandom % 15);
        end
      end
    end
    foreach (by_region[key]) ev.records.push_back(by_region[key]);
    ev.header = random_header(ev.records.size());
    return ev;
  endfunction

  function automatic bit records_touch(col_record_t a, col_record_t b);
    int col_step = int'(b.col) - int'(a.col);
    int row_step = int'(b.row) - int'(a.row);
    if (col_step < -1 || col_step > 1 || row_step < -1 || row_step > 1) return 1'b0;
    for (int p = 0; p < REGION_PIXELS; p++) begin
      for (int q = 0; q < REGION_PIXELS; q++) begin
        int dx = 4 * col_step + q % 4 - p % 4;
        int dy = 4 * row_step + q / 4 - p / 4;
        if (a.data.hitmap[p] && b.data.hitmap[q] && dx >= -1 && dx <= 1 && dy >= -1 && dy <= 1)
          return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Connected records of a raster-ordered event, each group in raster order
  // and the groups in the order of their first records
  function automatic exp_event_t touching_clusters(exp_event_t plain);
    exp_event_t ev = plain;
    int group[$];
    ev.cluster = 1'b1;
    ev.records.delete();
    ev.fines.delete();
    ev.marks.delete();
    foreach (plain.records[i]) group.push_back(i);
    foreach (plain.records[i]) begin
      for (int j = i + 1; j < plain.records.size(); j++) begin
        if (group[j] != group[i] && records_touch(plain.records[i], plain.records[j])) begin
          int kept = group[i] < group[j] ? group[i] : group[j];
          int merged = group[i] < group[j] ? group[j] : group[i];
          foreach (group[k]) if (group[k] == merged) group[k] = kept;
        end
      end
    end
    foreach (plain.records[i]) begin
      int members[$];
      if (group[i] != i) continue;
      foreach (group[k]) if (group[k] == i) members.push_back(k);
      foreach (members[m]) begin
        ev.records.push_back(plain.records[members[m]]);
        if (plain.fines.size() > 0) ev.fines.push_back(plain.fines[members[m]]);
        ev.marks.push_back(make_mark(m == 0, m == members.size() - 1, 1'b0));
      end
    end
    return ev;
  endfunction

  // Sends the events with the encoded sizes measured, and prints them
  task automatic measure_sizes(string name, exp_event_t events[$], output real per_record);
    measure_bits = 0;
    measure_records = 0;
    measure_clusters = 0;
    measure_words = 0;
    measure_events = 0;
    measure_stalls = 0;
    measuring = 1'b1;
    foreach (events[e]) send_event(events[e]);
    drain();
    measuring  = 1'b0;
    per_record = real'(measure_bits) / real'(measure_records);
    $display(
        "encoder: %s: %0d events, %0d records in %0d clusters, %.2f bits per record, %.2f words per event, %0d record stall cycles",
        name, measure_events, measure_records, measure_clusters, per_record,
        real'(measure_words) / real'(measure_events), measure_stalls);
  endtask

  // The pipeline is empty after reset, so a header offered in the first cycle
  // after it is taken at once
  bit first_cycle = 1'b0;
  int unsigned first_cycle_headers = 0;

  always @(posedge clk) begin
    if (rst_n && first_cycle) begin
      if (item_valid && item.kind == ENC_HEADER) begin
        if (!item_ready)
          $error(
              "encoder seed %0d cycle %0d: header in the first cycle after reset not taken",
              seed,
              cycle
          );
        first_cycle_headers++;
      end
      first_cycle = 1'b0;
    end
  end

  task automatic reset_now();
    rst_n = 1'b0;
    item_valid = 1'b0;
    repeat (3) @(negedge clk);
    expected.delete();
    in_event = 1'b0;
    after_reset = 1'b1;
    first_cycle = 1'b1;
    rst_n = 1'b1;
  endtask

  function automatic exp_event_t wide_event(int unsigned records);
    exp_event_t ev;
    ev = empty_event();
    for (int unsigned i = 0; i < records; i++)
    ev.records.push_back(make_record($urandom % 96, $urandom % 80, '1, 1'b0));
    ev.header = random_header(records);
    return ev;
  endfunction

  // Reset while records and end items are in flight
  task automatic reset_in_traffic(int unsigned records, int unsigned delay, bit stall,
                                  int unsigned idle);
    exp_event_t first;
    exp_event_t second;
    int unsigned ends_before;
    int unsigned waited;
    int saved_ready = ready_pct;
    first  = wide_event(records);
    second = wide_event(1 + $urandom % 4);
    if (stall) ready_pct = 0;
    ends_before = ends_taken;
    fork
      begin
        send_event(first);
        send_event(second);
      end
    join_none

    // Stalled output may hold the end item back, so give up waiting after a while
    waited = 0;
    do begin
      @(negedge clk);
      waited++;
    end while (ends_taken == ends_before && waited < 100);
    repeat (delay) @(negedge clk);
    disable fork;
    ready_pct = saved_ready;
    reset_now();

    // Items from the first cycle after reset, or after an idle gap
    repeat (idle) @(negedge clk);
    send_event(wide_event(1 + $urandom % 3));
    random_events(4);
    drain();
  endtask

  // Header latency with an idle pipeline
  task automatic header_latency();
    exp_event_t ev;
    enc_item_t next;
    longint unsigned start;
    int saved_ready = ready_pct;
    ready_pct = 100;
    repeat (20) @(negedge clk);
    ev = empty_event();
    ev.header = random_header(0);
    expected.push_back(ev);
    next = '0;
    next.kind = ENC_HEADER;
    next.header = ev.header;
    start = cycle;
    item = next;
    item_valid = 1'b1;
    wait_taken();
    item_valid = 1'b0;
    while (!(word_valid && word_ready && word.control)) @(negedge clk);
    $display("encoder: header latency %0d cycles", cycle - start);
    if (cycle - start > HEADER_LATENCY_MAX)
      $error(
          "encoder seed %0d: header latency expected at most %0d seen %0d",
          seed,
          HEADER_LATENCY_MAX,
          cycle - start
      );
    next = '0;
    next.kind = ENC_END;
    send(next, random_fine());
    ready_pct = saved_ready;
  endtask

  initial begin
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("ready_pct=%d", ready_pct));
    void'($value$plusargs("gap_pct=%d", gap_pct));
    void'($urandom(seed));
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);

    header_latency();
    worked_example(1'b0);
    worked_example(1'b1);
    cluster_example();
    drain();

    // Mode held on, then toggled at random between and inside events, and
    // about half the events in cluster format
    cluster_policy = 2;
    mode_policy = 1;
    corner_events();
    mode_policy = 0;
    corner_events();
    mode_policy = 2;
    cut_events(60);
    random_events(300);
    chain_events(150);
    drain();

    // Reset with traffic in flight, then an item in the first cycle after it
    fork
      random_events(5);
    join_none
    repeat (40) @(negedge clk);
    disable fork;
    reset_now();
    random_events(20);
    drain();

    // Every delay after an end item enters, output moving and stalled
    for (int unsigned delay = 0; delay < 10; delay++) begin
      for (int unsigned idle = 0; idle < 24; idle += 12) begin
        reset_in_traffic(1 + delay % 3, delay, 1'b0, idle);
        reset_in_traffic(1 + delay % 3, delay, 1'b1, idle);
      end
    end
    if (resets_checked != 41)
      $error("encoder seed %0d: %0d of 41 resets checked", seed, resets_checked);
    if (first_cycle_headers < 20)
      $error(
          "encoder seed %0d: %0d headers in the first cycle after reset, 20 expected",
          seed,
          first_cycle_headers
      );

    // Encoded sizes of the same records in both formats
    cluster_policy = 0;
    mode_policy = 0;
    begin
      exp_event_t plain[$];
      exp_event_t clusters[$];
      real plain_bits;
      real cluster_bits;
      for (int unsigned e = 0; e < 400; e++) begin
        plain.push_back(rate_event());
        clusters.push_back(single_clusters(plain[e]));
      end
      measure_sizes("rate mix, clusters off", plain, plain_bits);
      if (plain_bits > RATE_BITS_MAX)
        $error(
            "encoder seed %0d: average %.2f bits per record over %.1f",
            seed,
            plain_bits,
            RATE_BITS_MAX
        );
      measure_sizes("rate mix, clusters on", clusters, cluster_bits);

      // Every rate record fits one word, so with a free output the encoder
      // must take one record per cycle in both formats
      if (ready_pct == 100 && measure_stalls != 0)
        $error(
            "encoder seed %0d: %0d stall cycles on rate records with the output free",
            seed,
            measure_stalls
        );
      if (cluster_bits > plain_bits + CLUSTER_RATE_EXTRA_MAX)
        $error(
            "encoder seed %0d: rate mix %.2f bits per record as clusters, %.2f plain, over %.1f more",
            seed,
            cluster_bits,
            plain_bits,
            CLUSTER_RATE_EXTRA_MAX
        );

      plain.delete();
      clusters.delete();
      for (int unsigned e = 0; e < 300; e++) begin
        plain.push_back(boundary_event());
        clusters.push_back(touching_clusters(plain[e]));
      end
      measure_sizes("boundary mix, clusters off", plain, plain_bits);
      measure_sizes("boundary mix, clusters on", clusters, cluster_bits);
    end

    // Same rate clusters with fine codes, reported without a target
    begin
      exp_event_t fine[$];
      real fine_bits;
      mode_policy = 1;
      for (int unsigned e = 0; e < 200; e++) fine.push_back(rate_event());
      measure_sizes("rate mix with fine codes, clusters off", fine, fine_bits);
    end

    if (example_bits != EXAMPLE_BITS) $error("encoder seed %0d: worked example not checked", seed);
    if (example_fine_bits != example_fine_expected())
      $error("encoder seed %0d: worked fine-time example not checked", seed);
    if (cut_records == 0) $error("encoder seed %0d: no record of a cut event checked", seed);
    if (cluster_example_bits != CLUSTER_EXAMPLE_BITS)
      $error("encoder seed %0d: cluster example not checked", seed);
    if (cluster_events < 300 || clusters_checked < 2000 || multi_member_clusters < 500 ||
        near_positions < 1000 || far_positions < 300 || splits_checked < 200 ||
        cut_cluster_events < 10 || fine_cluster_records < 1000)
      $error(
          "encoder seed %0d: cluster coverage short: %0d events, %0d clusters, %0d with several members, %0d neighbour and %0d escape positions, %0d splits, %0d cut events, %0d fine-time records",
          seed,
          cluster_events,
          clusters_checked,
          multi_member_clusters,
          near_positions,
          far_positions,
          splits_checked,
          cut_cluster_events,
          fine_cluster_records
      );
    if (events_checked < 900)
      $error("encoder seed %0d: only %0d events checked", seed, events_checked);
    if (fine_events < 200 || plain_events < 200)
      $error(
          "encoder seed %0d: %0d fine-time and %0d plain events, 200 each expected",
          seed,
          fine_events,
          plain_events
      );
    if (mid_event_switches < 50 || header_switches < 50)
      $error(
          "encoder seed %0d: %0d mode changes inside events and %0d at headers, 50 each expected",
          seed,
          mid_event_switches,
          header_switches
      );
    $display("encoder: FINE_W %0d, %0d fine-time and %0d plain events, %0d fine-time records",
             FINE_W, fine_events, plain_events, fine_records_checked);
    $display("encoder: mode changed inside %0d records and at %0d headers", mid_event_switches,
             header_switches);
    $display("encoder: %0d events, %0d records checked, %0d of them in cut events", events_checked,
             records_checked, cut_records);
    $display("encoder: %0d resets checked, %0d with a header in the first cycle after it",
             resets_checked, first_cycle_headers);
    $display(
        "encoder: %0d cluster-format events, %0d records (%0d with fine codes) in %0d clusters, %0d with several members",
        cluster_events, cluster_records_checked, fine_cluster_records, clusters_checked,
        multi_member_clusters);
    $display("encoder: %0d neighbour and %0d escape positions, %0d split bits set, %0d cut events",
             near_positions, far_positions, splits_checked, cut_cluster_events);
    $display("PASS");
    $finish;
  end

  initial begin
    #(longint'(2 * HALF_PERIOD) * WATCHDOG_CYCLES);
    $fatal(1, "encoder seed %0d: watchdog at cycle %0d", seed, cycle);
  end

endmodule
