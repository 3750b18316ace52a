// Pixel configuration chain and internal-trigger events, as the specification states them
package sgr_calib_model_pkg;

  import sgr_tb_pkg::*;

  localparam int unsigned SEGMENT_BITS = 34;
  localparam int unsigned WORD_BITS = 16;

  typedef struct {
    bit [15:0] mask;
    bit [15:0] inject_enable;
    bit [1:0] group;
  } region_config_t;

  function automatic bit [SEGMENT_BITS-1:0] segment_of(input region_config_t layout);
    return {layout.group, layout.inject_enable, layout.mask};
  endfunction

  function automatic region_config_t config_of(input bit [SEGMENT_BITS-1:0] segment);
    region_config_t layout;
    layout.mask = segment[15:0];
    layout.inject_enable = segment[31:16];
    layout.group = segment[33:32];
    return layout;
  endfunction

  // Phase-0 cycles of a pulse of the given length that starts at the given phase
  function automatic int unsigned tot_of(input int unsigned phase, input int unsigned length);
    int unsigned first_zero = (9 - phase % 9) % 9;
    int unsigned count;
    if (length == 0 || first_zero > length - 1) return 0;
    count = (length - 1 - first_zero) / 9 + 1;
    return (count > 15) ? 15 : count;
  endfunction

  // Column chains and the active configuration. Bit 34 y + b of a chain is
  // bit b of the segment of row y, and a shift moves every bit one place up.
  class sgr_pixcfg_model;
    int unsigned cols;
    int unsigned rows;
    int unsigned length;
    bit chain[][];
    bit known[][];
    region_config_t active[][];

    function new(int unsigned region_cols, int unsigned region_rows);
      cols = region_cols;
      rows = region_rows;
      length = SEGMENT_BITS * rows;
      chain = new[cols];
      known = new[cols];
      active = new[cols];
      for (int x = 0; x < cols; x++) begin
        chain[x] = new[length];
        known[x] = new[length];
        active[x] = new[rows];
        for (int y = 0; y < rows; y++) active[x][y] = config_of('0);
      end
    endfunction

    function bit shift(int unsigned col, bit value, bit value_known);
      bit out = chain[col][length-1];
      for (int i = length - 1; i > 0; i--) begin
        chain[col][i] = chain[col][i-1];
        known[col][i] = known[col][i-1];
      end
      chain[col][0] = value;
      known[col][0] = value_known;
      return out;
    endfunction

    // PIXCFG_DATA write, bit 15 first
    function void write_word(int unsigned col, bit all_columns, bit [15:0] data);
      for (int x = 0; x < cols; x++) begin
        if (!all_columns && x != col) continue;
        for (int b = 15; b >= 0; b--) void'(shift(x, data[b], 1'b1));
      end
    endfunction

    // PIXCFG_DATA read: 16 recirculating shifts, the first bit out in bit 15
    function void read_word(int unsigned col, output bit [15:0] data, output bit [15:0] data_known);
      for (int b = 15; b >= 0; b--) begin
        bit top_known = known[col][length-1];
        data[b] = shift(col, chain[col][length-1], top_known);
        data_known[b] = top_known;
      end
    endfunction

    function bit column_known(int unsigned col);
      foreach (known[col][i]) if (!known[col][i]) return 1'b0;
      return 1'b1;
    endfunction

    function void load();
      for (int x = 0; x < cols; x++) begin
        for (int y = 0; y < rows; y++) begin
          bit [SEGMENT_BITS-1:0] segment;
          for (int b = 0; b < SEGMENT_BITS; b++) segment[b] = chain[x][SEGMENT_BITS*y+b];
          active[x][y] = config_of(segment);
        end
      end
    endfunction

    function void capture();
      for (int x = 0; x < cols; x++) begin
        for (int y = 0; y < rows; y++) begin
          bit [SEGMENT_BITS-1:0] segment = segment_of(active[x][y]);
          for (int b = 0; b < SEGMENT_BITS; b++) begin
            chain[x][SEGMENT_BITS*y+b] = segment[b];
            known[x][SEGMENT_BITS*y+b] = 1'b1;
          end
        end
      end
    endfunction

    // Words that leave a column's chain holding the given configuration. The
    // pad bits go first and fall out of the top.
    function void words_for(region_config_t layout[], output bit [15:0] words[$]);
      int unsigned count = (length + WORD_BITS - 1) / WORD_BITS;
      int unsigned total = count * WORD_BITS;
      bit image[];
      image = new[length];
      for (int y = 0; y < rows; y++) begin
        bit [SEGMENT_BITS-1:0] segment = segment_of(layout[y]);
        for (int b = 0; b < SEGMENT_BITS; b++) image[SEGMENT_BITS*y+b] = segment[b];
      end
      words.delete();
      for (int w = 0; w < count; w++) begin
        bit [15:0] word;
        for (int j = 0; j < WORD_BITS; j++) begin
          int position = int'(total) - 1 - (WORD_BITS * w + j);
          word[15-j] = (position < int'(length)) ? image[position] : 1'b0;
        end
        words.push_back(word);
      end
    endfunction

    // Reads after which a chain is back where it started
    function int unsigned words_per_turn();
      int unsigned bits = length;
      while (bits % WORD_BITS != 0) bits += length;
      return bits / WORD_BITS;
    endfunction

    function bit masked(int unsigned col, int unsigned row, int unsigned pixel);
      return active[col][row].mask[pixel];
    endfunction

  endclass

  // One trigger as the testbench expects it
  typedef struct {
    longint t;
    bit external;
    bit [5:0] tag;
    bit internal;
  } calib_trigger_t;

  // Expected events of one epoch, in trigger order, built from the hits the
  // front-end model drove. The tests keep occupancy low, so no expected event
  // carries a dropped, overflow, truncated, lost or incomplete flag.
  class sgr_calib_events;
    int unsigned cols;
    int unsigned rows;
    calib_trigger_t triggers[longint];

    function new(int unsigned region_cols, int unsigned region_rows);
      cols = region_cols;
      rows = region_rows;
    endfunction

    function void reset();
      triggers.delete();
    endfunction

    function void add_trigger(longint t, bit external, bit [5:0] tag);
      if (!triggers.exists(t)) begin
        triggers[t].t = t;
        triggers[t].external = 1'b0;
        triggers[t].tag = '0;
        triggers[t].internal = 1'b0;
      end
      if (external) begin
        triggers[t].external = 1'b1;
        triggers[t].tag = tag;
      end else begin
        triggers[t].internal = 1'b1;
      end
    endfunction

    // External triggers of the command frames the link sent
    function void add_frames(tb_frame_t frames[$]);
      foreach (frames[n]) begin
        if (frames[n].kind != FR_TRIGGER || frames[n].corrupted) continue;
        for (int i = 0; i < 4; i++)
          if (frames[n].pattern[i]) add_trigger(longint'(frames[n].crossing) + i, 1'b1, {frames[n].tag, 2'(i)});
      end
    endfunction

    // Records of one crossing, by region
    function void records_of(tb_hit_t hits[$], longint s, output tb_record_t records[$]);
      tb_record_t by_region[int];
      records.delete();
      foreach (hits[n]) begin
        int key;
        if (longint'(hits[n].crossing) != s) continue;
        key = int'(hits[n].col * rows + hits[n].row);
        if (!by_region.exists(key)) begin
          by_region[key].col = hits[n].col;
          by_region[key].row = hits[n].row;
          by_region[key].hitmap = '0;
          by_region[key].phase = '0;
          by_region[key].tot = '0;
        end
        by_region[key].hitmap[hits[n].pixel] = 1'b1;
        by_region[key].phase[hits[n].pixel] = 4'(hits[n].phase);
        by_region[key].tot[hits[n].pixel] = 4'(hits[n].tot);
      end
      foreach (by_region[key]) records.push_back(by_region[key]);
    endfunction

    function void expected(tb_hit_t hits[$], int unsigned latency, output tb_event_t events[$]);
      int unsigned number = 0;
      events.delete();
      foreach (triggers[t]) begin
        tb_event_t ev;
        longint s = t - longint'(latency);
        ev.count = 32'(s);
        ev.tag = triggers[t].external ? triggers[t].tag : 6'd0;
        ev.event_num = 7'(number);
        ev.dropped = 1'b0;
        ev.overflow = 1'b0;
        ev.truncated = 1'b0;
        ev.internal = triggers[t].internal;
        ev.lost = 1'b0;
        ev.incomplete = 1'b0;
        records_of(hits, s, ev.records);
        ev.record_count = ev.records.size();
        ev.header_cycle = 0;
        events.push_back(ev);
        number++;
      end
    endfunction

  endclass

  function automatic string describe_header(input tb_event_t ev);
    return $sformatf("count %0d tag %0d event %0d flags d%0d o%0d t%0d i%0d l%0d n%0d records %0d", ev.count, ev.tag,
                     ev.event_num, ev.dropped, ev.overflow, ev.truncated, ev.internal, ev.lost, ev.incomplete,
                     ev.record_count);
  endfunction

  function automatic string describe_record(input tb_record_t record);
    string text = $sformatf("region %0d/%0d hitmap %04h", record.col, record.row, record.hitmap);
    for (int p = 0; p < 16; p++)
      if (record.hitmap[p]) text = {text, $sformatf(" p%0d:ph%0d,tot%0d", p, record.phase[p], record.tot[p])};
    return text;
  endfunction

  // Empty when they agree; records may come in any order
  function automatic string compare_event(input tb_event_t want, input tb_event_t got);
    bit used[];
    if (want.count != got.count || want.tag != got.tag || want.event_num != got.event_num ||
        want.dropped != got.dropped || want.overflow != got.overflow || want.truncated != got.truncated ||
        want.internal != got.internal || want.lost != got.lost || want.incomplete != got.incomplete ||
        want.record_count != got.record_count)
      return $sformatf("header expected %s, seen %s", describe_header(want), describe_header(got));
    if (got.records.size() != want.records.size())
      return $sformatf("expected %0d records, received %0d", want.records.size(), got.records.size());
    used = new[got.records.size()];
    foreach (want.records[n]) begin
      bit found = 1'b0;
      foreach (got.records[m]) begin
        if (used[m] || got.records[m].col != want.records[n].col || got.records[m].row != want.records[n].row)
          continue;
        found = 1'b1;
        used[m] = 1'b1;
        if (got.records[m].hitmap != want.records[n].hitmap) found = 1'b0;
        for (int p = 0; p < 16; p++) begin
          if (want.records[n].hitmap[p] && (got.records[m].phase[p] != want.records[n].phase[p] ||
                                            got.records[m].tot[p] != want.records[n].tot[p]))
            found = 1'b0;
        end
        if (!found)
          return $sformatf("record expected %s, seen %s", describe_record(want.records[n]),
                           describe_record(got.records[m]));
        break;
      end
      if (!found) return $sformatf("record expected %s, not received", describe_record(want.records[n]));
    end
    return "";
  endfunction

endpackage
