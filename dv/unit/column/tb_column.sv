// Column readout testbench: sgr_matrix over behavioural region stubs
/* verilator lint_off BLKSEQ */
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */

module tb_column;
  import sgr_pkg::*;
  import tb_column_pkg::*;

  parameter int unsigned REGION_COLS = 1;
  parameter int unsigned REGION_ROWS = 40;
  parameter int unsigned FINE_W = 4;

  localparam int unsigned HALF_PERIOD = 1389;
  localparam int unsigned CLEAR_CYCLES = CLEAR_CROSSINGS * PHASES;
  localparam int unsigned SUMMARY_DELAY = 20;
  localparam int unsigned CFG_DOUT_DELAY = 24;
  localparam int unsigned CHAIN_BITS = PIXCFG_REGION_BITS * REGION_ROWS;
  localparam int unsigned PTR_RANGE = 2 * SLOTS;
  localparam int unsigned PIXELS = REGION_COLS * REGION_ROWS * REGION_PIXELS;

  // Never below one bit, so that a FINE_W 0 build stops on the column's range
  // check alone
  localparam int unsigned FINE_SLICE_W = (FINE_W > 0) ? FINE_W : 1;

  typedef logic [REGION_PIXELS-1:0][FINE_W-1:0] fine_t;

  typedef struct packed {
    col_record_t record;
    fine_t fine;
  } record_expect_t;

  typedef struct packed {
    longint unsigned cycle;
    logic [REGION_COLS-1:0][COL_COUNT_W-1:0] counts;
  } count_expect_t;

  typedef struct packed {
    longint unsigned cycle;
    matrix_summary_t summary;
  } summary_expect_t;

  typedef enum int unsigned {
    READY_ALWAYS,
    READY_RANDOM,
    READY_STALLS,
    READY_NEVER,
    READY_SHARE
  } ready_mode_e;

  logic clk;
  logic rst_n;
  // Reset of the matrix's flops, and of the periphery this testbench stands
  // for, FANOUT_DELAY cycles behind the matrix input
  bit unit_rst_n;
  matrix_ctrl_t ctrl;
  logic [PIXELS-1:0] disc;
  logic [PIXELS-1:0] tdc_hit;
  logic [PIXELS*FINE_W-1:0] tdc_code;
  logic [PIXELS-1:0] inject;
  logic [REGION_COLS-1:0] cfg_dout;
  logic [REGION_COLS-1:0] col_valid;
  col_record_t [REGION_COLS-1:0] col_record;
  fine_t [REGION_COLS-1:0] col_fine;
  logic [REGION_COLS-1:0] col_ready;
  slot_ptr_t [REGION_COLS-1:0] col_passed;
  logic count_valid;
  logic [REGION_COLS-1:0][COL_COUNT_W-1:0] col_count;
  logic summary_valid;
  matrix_summary_t summary;

  // Model state
  record_expect_t expect_q[REGION_COLS][PTR_RANGE][$];
  count_expect_t count_q[$];
  summary_expect_t summary_q[$];
  logic [CHAIN_BITS-1:0] chain_model[REGION_COLS];
  longint unsigned last_shift_cycle;
  slot_ptr_t issued_ptr;
  slot_ptr_t released_ptr;
  int unsigned trigger_number;
  stamp_t marker_stamp;
  int unsigned phase;
  bit pulses_enabled;
  bit checks_enabled;
  int unsigned clear_guard;

  // Stimulus knobs
  int unsigned seed;
  int unsigned trigger_permille;
  int unsigned record_percent;
  ready_mode_e ready_mode;
  int unsigned stall_left;
  logic [REGION_ROWS-1:0] hot_rows;
  bit fifo_full_seen;

  // Measurements and bookkeeping
  int unsigned errors;
  int unsigned n_cols;
  int unsigned n_rows;
  int unsigned n_pixels;
  bit trace;
  longint unsigned records_read;
  longint unsigned triggers_sent;
  longint unsigned empty_slots;
  slot_ptr_t burst_ptr;
  bit burst_active;
  longint unsigned burst_last_pop[REGION_COLS];
  int unsigned burst_pops[REGION_COLS];

  sgr_matrix #(
    .REGION_COLS (REGION_COLS),
    .REGION_ROWS (REGION_ROWS),
    .BUFFER_DEPTH(12),
    .MAX_LATENCY (511),
    .FINE_W      (FINE_W)
  ) u_dut (
    .i_clk          (clk),
    .i_rst_n        (rst_n),
    .i_ctrl         (ctrl),
    .i_disc         (disc),
    .i_tdc_hit      (tdc_hit),
    .i_tdc_code     (tdc_code),
    .o_inject       (inject),
    .o_cfg_dout     (cfg_dout),
    .o_col_valid    (col_valid),
    .o_col_record   (col_record),
    .o_col_fine     (col_fine),
    .i_col_ready    (col_ready),
    .o_col_passed   (col_passed),
    .o_count_valid  (count_valid),
    .o_col_count    (col_count),
    .o_summary_valid(summary_valid),
    .o_summary      (summary)
  );

  // Clock and stub identities
  initial begin
    clk = 1'b0;
    forever #(HALF_PERIOD) clk = ~clk;
  end

  for (genvar column = 0; column < REGION_COLS; column++) begin : g_identity_column
    for (genvar row = 0; row < REGION_ROWS; row++) begin : g_identity_row
      assign disc[(column*REGION_ROWS+row)*REGION_PIXELS+:REGION_PIXELS] = identity(column, row);
      assign tdc_hit[(column*REGION_ROWS+row)*REGION_PIXELS+:REGION_PIXELS] = ~identity(column, row);
      for (genvar pixel = 0; pixel < REGION_PIXELS; pixel++) begin : g_identity_code
        localparam int unsigned PIXEL_INDEX = (column * REGION_ROWS + row) * REGION_PIXELS + pixel;
        assign tdc_code[PIXEL_INDEX*FINE_SLICE_W+:FINE_SLICE_W] =
            FINE_SLICE_W'(identity_code(column, row, pixel));
      end
    end
  end

  function automatic void fail(input string message);
    $error("tb_column %0dx%0d seed %0d cycle %0d: %s", REGION_COLS, REGION_ROWS, seed, cycle,
           message);
    errors++;
    if (errors > 20) begin
      $fatal(1, "tb_column: too many errors");
    end
  endfunction

  function automatic bit ptr_before(input slot_ptr_t a, input slot_ptr_t b);
    slot_ptr_t distance;
    distance = b - a;
    return distance != 0 && distance <= SLOTS;
  endfunction

  function automatic region_record_t random_record();
    region_record_t record;
    record.hitmap = 16'($urandom());
    if (record.hitmap == '0) begin
      record.hitmap = 16'h1;
    end
    record.phase = '0;
    record.tot = '0;
    for (int unsigned pixel = 0; pixel < n_pixels; pixel++) begin
      if (record.hitmap[pixel]) begin
        record.phase[pixel] = PHASE_W'($urandom_range(8));
        record.tot[pixel] = TOT_W'($urandom());
      end
    end
    return record;
  endfunction

  // Model reset, for chip reset and clear
  function automatic void flush_readout();
    for (int unsigned column = 0; column < n_cols; column++) begin
      for (int unsigned ptr = 0; ptr < PTR_RANGE; ptr++) begin
        expect_q[column][ptr].delete();
      end
    end
    issued_ptr = '0;
    released_ptr = '0;
    burst_active = 1'b0;
  endfunction

  // Checks at every clock edge
  always @(posedge clk) begin
    cycle <= cycle + 1;
    reset_history[cycle%HISTORY_DEPTH] = rst_n;
    unit_rst_n = cycle >= FANOUT_DELAY && reset_history[(cycle-FANOUT_DELAY)%HISTORY_DEPTH];

    // A reset clears every control stage, so the regions see no word sent
    // before it
    if (unit_rst_n) begin
      ctrl_history[cycle%HISTORY_DEPTH] = ctrl;
    end else begin
      for (int unsigned i = 0; i < HISTORY_DEPTH; i++) begin
        ctrl_history[i] = '0;
      end
    end

    if (clear_guard != 0) begin
      clear_guard--;
    end
    if (u_dut.g_column[0].u_column.u_base.fifo_count == COL_FIFO_DEPTH) begin
      fifo_full_seen = 1'b1;
    end

    if (trace) begin
      $display("%0d: rst %b ctrl kind %0d slot %0d clr %b | valid %b ready %b slot %0d row %0d passed %0d | count %b",
               cycle, rst_n, ctrl.bcast.kind, ctrl.bcast.slot, ctrl.clear, col_valid[0],
               col_ready[0], col_record[0].slot, col_record[0].row, col_passed[0], count_valid);
    end

    if (unit_rst_n && checks_enabled) begin
      check_records();
      if (clear_guard == 0) begin
        check_passed();
      end
      check_count();
      check_summary();
      check_configuration();
      if (inject !== ~disc) begin
        fail("o_inject does not carry the stub outputs");
      end
      if (stub_errors != 0) begin
        fail($sformatf("%0d region stub errors", stub_errors));
        stub_errors = 0;
      end
    end
  end

  // Reset depth of each column base and of the matrix's own flops
  for (genvar column = 0; column < REGION_COLS; column++) begin : g_reset_check
    always @(posedge clk) begin
      if (cycle >= FANOUT_DELAY && u_dut.g_column[column].u_column.u_base.rst_n
          !== reset_history[(cycle-FANOUT_DELAY)%HISTORY_DEPTH]) begin
        fail($sformatf("column %0d: base reset not %0d cycles behind the matrix input", column,
                       FANOUT_DELAY));
      end
      if (column == 0 && cycle >= FANOUT_DELAY
          && u_dut.rst_n !== reset_history[(cycle-FANOUT_DELAY)%HISTORY_DEPTH]) begin
        fail($sformatf("matrix reset not %0d cycles behind the matrix input", FANOUT_DELAY));
      end
    end
  end

  task automatic check_records();
    for (int unsigned column = 0; column < n_cols; column++) begin
      if (col_valid[column] && col_ready[column]) begin
        slot_ptr_t ptr;
        bit found;
        found = 1'b0;
        ptr = released_ptr;
        while (ptr != issued_ptr) begin
          if (expect_q[column][ptr].size() != 0) begin
            found = 1'b1;
            break;
          end
          ptr++;
        end
        if (!found) begin
          fail($sformatf("column %0d: unexpected record slot %0d row %0d", column,
                         col_record[column].slot, col_record[column].row));
        end else if (col_record[column] != expect_q[column][ptr][0].record) begin
          fail($sformatf("column %0d: record slot %0d row %0d, expected slot %0d row %0d", column,
                         col_record[column].slot, col_record[column].row,
                         expect_q[column][ptr][0].record.slot, expect_q[column][ptr][0].record.row));
          void'(expect_q[column][ptr].pop_front());
        end else if (col_fine[column] != expect_q[column][ptr][0].fine) begin
          fail($sformatf("column %0d: record slot %0d row %0d has fine codes %h, expected %h",
                         column, col_record[column].slot, col_record[column].row,
                         col_fine[column], expect_q[column][ptr][0].fine));
          void'(expect_q[column][ptr].pop_front());
        end else begin
          void'(expect_q[column][ptr].pop_front());
          records_read++;
          if (burst_active && ptr == burst_ptr) begin
            if (burst_pops[column] != 0 && burst_last_pop[column] + 1 != cycle) begin
              fail($sformatf("column %0d: burst record %0d came %0d cycles after the previous",
                             column, burst_pops[column], cycle - burst_last_pop[column]));
            end
            burst_last_pop[column] = cycle;
            burst_pops[column]++;
          end
        end
      end
    end
  endtask

  // A column that has passed its oldest unread slot must have the records of
  // that slot at the FIFO head, as the event builder relies on.
  task automatic check_passed();
    slot_ptr_t ptr;
    bit all_done;
    for (int unsigned column = 0; column < n_cols; column++) begin
      if (slot_ptr_t'(col_passed[column] - released_ptr) > slot_ptr_t'(issued_ptr - released_ptr)) begin
        fail($sformatf("column %0d: passed %0d beyond the issued slots %0d", column,
                       col_passed[column], issued_ptr));
      end
      ptr = released_ptr;
      // A head popped in this cycle uncovers the next one only in the next cycle
      while (!(col_valid[column] && col_ready[column]) && ptr != issued_ptr
             && ptr_before(ptr, col_passed[column])) begin
        if (expect_q[column][ptr].size() != 0) begin
          if (!(col_valid[column] && col_record[column].slot == ptr[SLOT_W-1:0])) begin
            fail($sformatf("column %0d: passed slot %0d with %0d records not in the FIFO",
                           column, ptr, expect_q[column][ptr].size()));
            expect_q[column][ptr].delete();
          end
          break;
        end
        ptr++;
      end
    end

    // Slot release, as the event builder would do it
    while (released_ptr != issued_ptr) begin
      all_done = 1'b1;
      for (int unsigned column = 0; column < n_cols; column++) begin
        if (!ptr_before(released_ptr, col_passed[column])
            || expect_q[column][released_ptr].size() != 0) begin
          all_done = 1'b0;
        end
      end
      if (!all_done) begin
        break;
      end
      if (burst_active && released_ptr == burst_ptr) begin
        burst_active = 1'b0;
      end
      released_ptr++;
    end
  endtask

  task automatic check_count();
    if (count_q.size() != 0 && count_q[0].cycle < cycle) begin
      fail($sformatf("count of cycle %0d missed", count_q[0].cycle));
      void'(count_q.pop_front());
    end
    if (count_q.size() != 0 && count_q[0].cycle == cycle) begin
      if (!count_valid) begin
        fail("o_count_valid low in the count cycle");
      end else if (col_count != count_q[0].counts) begin
        fail($sformatf("column counts %h, expected %h", col_count, count_q[0].counts));
      end
      void'(count_q.pop_front());
    end else if (count_valid) begin
      fail("o_count_valid high with no trigger 20 cycles before");
    end
  endtask

  task automatic check_summary();
    if (summary_q.size() != 0 && summary_q[0].cycle < cycle) begin
      fail($sformatf("summary of cycle %0d missed", summary_q[0].cycle));
      void'(summary_q.pop_front());
    end
    if (summary_q.size() != 0 && summary_q[0].cycle == cycle) begin
      if (!summary_valid) begin
        fail("o_summary_valid low in the summary cycle");
      end else if (summary != summary_q[0].summary) begin
        fail($sformatf("summary %h, expected %h", summary, summary_q[0].summary));
      end
      void'(summary_q.pop_front());
    end else if (summary_valid) begin
      fail("o_summary_valid high with no crossing marker");
    end
  endtask

  task automatic check_configuration();
    if (cycle >= last_shift_cycle + CFG_DOUT_DELAY) begin
      for (int unsigned column = 0; column < n_cols; column++) begin
        if (cfg_dout[column] !== chain_model[column][CHAIN_BITS-1]) begin
          fail($sformatf("column %0d: o_cfg_dout %b, expected %b", column, cfg_dout[column],
                         chain_model[column][CHAIN_BITS-1]));
        end
      end
    end
  endtask

  // Column readiness for the next cycle
  task automatic drive_ready();
    logic [REGION_COLS-1:0] ready;
    case (ready_mode)
      READY_ALWAYS: ready = '1;
      READY_NEVER: ready = '0;
      // The event builder's share of a full-size matrix, one pop in 96 cycles
      READY_SHARE: begin
        for (int unsigned column = 0; column < n_cols; column++) begin
          ready[column] = ((cycle + column * 7) % 96 == 0);
        end
      end
      READY_RANDOM: begin
        for (int unsigned column = 0; column < n_cols; column++) begin
          ready[column] = ($urandom_range(99) < 60);
        end
      end
      default: begin
        if (stall_left == 0) begin
          stall_left = $urandom_range(400, 40);
        end
        stall_left--;
        ready = (stall_left < 30) ? '1 : '0;
      end
    endcase
    col_ready <= ready;
  endtask

  // Builds the control word of the next cycle and records what it should cause
  task automatic step(input bit trigger, input int unsigned percent, input bit shift,
                      input bit clear);
    matrix_ctrl_t next;
    longint unsigned m;
    logic [REGION_COLS-1:0][COL_COUNT_W-1:0] counts;
    m = cycle + 1;
    next = '0;
    next.clear = clear;

    // Crossing marker and the pulses of the crossing it closes
    phase = (phase == PHASES - 1) ? 0 : phase + 1;
    if (phase == 0) begin
      summary_expect_t expected;
      marker_stamp++;
      next.bx_start = 1'b1;
      next.stamp = marker_stamp;
      expected = '0;
      expected.cycle = m + SUMMARY_DELAY;
      expected.summary.stamp = marker_stamp - 1'b1;
      if (pulses_enabled) begin
        for (int unsigned column = 0; column < n_cols; column++) begin
          for (int unsigned row = 0; row < n_rows; row++) begin
            if ($urandom_range(99) < 3) begin
              logic overflow;
              logic [HITOR_LINES-1:0] lines;
              overflow = 1'($urandom());
              lines = HITOR_LINES'(1 << $urandom_range(HITOR_LINES - 1));
              if (overflow || lines != '0) begin
                script_pulse[region_key(column, row, int'(marker_stamp - 1'b1))] = {overflow, lines};
                expected.summary.overflows += EVENT_COUNT_W'(overflow);
                expected.summary.hitor |= lines;
              end
            end
          end
        end
      end
      summary_q.push_back(expected);
    end

    // Trigger item, or now and then an expiry the column must ignore
    if (trigger && slot_ptr_t'(issued_ptr - released_ptr) < SLOTS) begin
      count_expect_t expected;
      stamp_t stamp;
      stamp = stamp_t'(trigger_number * 37);
      trigger_number++;
      counts = '0;
      for (int unsigned column = 0; column < n_cols; column++) begin
        for (int unsigned row = 0; row < n_rows; row++) begin
          if ($urandom_range(99) < percent || hot_rows[row]) begin
            record_expect_t expected;
            logic [REGION_PIXELS-1:0][FINE_W_MAX-1:0] codes;
            expected.record.slot = issued_ptr[SLOT_W-1:0];
            expected.record.col = COL_W'(column);
            expected.record.row = ROW_W'(row);
            expected.record.data = random_record();
            codes = '0;
            expected.fine = '0;
            for (int unsigned pixel = 0; pixel < n_pixels; pixel++) begin
              if (expected.record.data.hitmap[pixel]) begin
                codes[pixel] = FINE_W_MAX'($urandom() & ((1 << FINE_W) - 1));
                expected.fine[pixel] = FINE_SLICE_W'(codes[pixel]);
              end
            end
            script_record[region_key(column, row, int'(stamp))] = expected.record.data;
            script_fine[region_key(column, row, int'(stamp))] = codes;
            expect_q[column][issued_ptr].push_back(expected);
            counts[column]++;
          end
        end
        if (counts[column] == 0) begin
          empty_slots++;
        end
      end
      next.bcast.kind = BCAST_TRIGGER;
      next.bcast.stamp = stamp;
      next.bcast.slot = issued_ptr[SLOT_W-1:0];
      expected.cycle = m + MATCH_COUNT_DELAY;
      expected.counts = counts;
      count_q.push_back(expected);
      issued_ptr++;
      triggers_sent++;
    end else if ($urandom_range(99) < 10) begin
      next.bcast.kind = BCAST_EXPIRE;
      next.bcast.stamp = stamp_t'($urandom());
      next.bcast.slot = slot_t'($urandom());
    end

    // Pixel configuration shift
    if (shift) begin
      next.cfg_shift = 1'b1;
      next.cfg_din = 1'($urandom());
      next.cfg_recirculate = ($urandom_range(3) == 0);
      next.cfg_all = ($urandom_range(3) == 0);
      next.cfg_col = COL_W'($urandom_range(REGION_COLS));
      for (int unsigned column = 0; column < n_cols; column++) begin
        if (next.cfg_all || int'(next.cfg_col) == column) begin
          logic in_bit;
          in_bit = next.cfg_recirculate ? chain_model[column][CHAIN_BITS-1] : next.cfg_din;
          chain_model[column] = {chain_model[column][CHAIN_BITS-2:0], in_bit};
        end
      end
      last_shift_cycle = m;
    end else begin
      next.cfg_col = COL_W'($urandom());
      next.cfg_all = 1'($urandom());
      next.cfg_din = 1'($urandom());
    end
    next.inject = ($urandom_range(99) == 0);
    next.cfg_load = ($urandom_range(199) == 0);
    next.cfg_capture = ($urandom_range(199) == 0);

    ctrl <= next;
    drive_ready();
  endtask

  task automatic run_traffic(input int unsigned cycles);
    int unsigned since_shift;
    since_shift = 0;
    for (int unsigned i = 0; i < cycles; i++) begin
      bit trigger;
      bit shift;
      @(posedge clk);
      trigger = ($urandom_range(999) < trigger_permille);
      since_shift++;
      shift = (since_shift >= PIXCFG_READ_PERIOD) && ($urandom_range(15) == 0);
      if (shift) begin
        since_shift = 0;
      end
      step(trigger, (record_percent == 101) ? $urandom_range(60) : record_percent, shift, 1'b0);
    end
  endtask

  task automatic run_idle(input int unsigned cycles);
    for (int unsigned i = 0; i < cycles; i++) begin
      @(posedge clk);
      step(1'b0, 0, 1'b0, 1'b0);
    end
  endtask

  // Wait until every issued slot is read and released
  task automatic drain(input int unsigned limit);
    int unsigned waited;
    waited = 0;
    ready_mode = READY_ALWAYS;
    while (released_ptr != issued_ptr || count_q.size() != 0) begin
      run_idle(1);
      waited++;
      if (waited > limit) begin
        fail($sformatf("readout hung: issued %0d released %0d", issued_ptr, released_ptr));
        $fatal(1, "tb_column: hang");
      end
    end
  endtask

  // Clear for 16 crossings, pulses quiet around it so none is lost mid-flight
  task automatic do_clear();
    pulses_enabled = 1'b0;
    run_idle(11);
    ready_mode = READY_NEVER;
    run_idle(1);
    @(posedge clk);
    flush_readout();
    clear_guard = CLEAR_CYCLES + 4;
    ready_mode = READY_NEVER;
    step(1'b0, 0, 1'b0, 1'b1);
    for (int unsigned i = 1; i < CLEAR_CYCLES; i++) begin
      @(posedge clk);
      if (i == 3) begin
        ready_mode = READY_RANDOM;
      end
      step(1'b0, 0, 1'b0, 1'b1);
    end
    pulses_enabled = 1'b1;
  endtask

  // Reset at the matrix input, low for the given cycles. The matrix's flops
  // and the periphery take it FANOUT_DELAY cycles later, so traffic goes on
  // until then if asked. The task returns at the edge before the first cycle
  // in which the matrix runs again.
  task automatic do_reset(input int unsigned cycles, input bit traffic);
    for (int unsigned i = 0; i <= cycles + FANOUT_DELAY; i++) begin
      @(posedge clk);
      if (i == 0) begin
        rst_n <= 1'b0;
      end
      if (i == cycles) begin
        rst_n <= 1'b1;
      end

      // The model empties once the flops are in reset
      if (i == FANOUT_DELAY + 1) begin
        flush_readout();
        count_q.delete();
        summary_q.delete();
        script_record.delete();
        script_fine.delete();
        script_pulse.delete();
        for (int unsigned column = 0; column < n_cols; column++) begin
          chain_model[column] = '0;
        end
        phase = PHASES - 1;
      end

      if (i < cycles + FANOUT_DELAY) begin
        if (traffic && i < FANOUT_DELAY) begin
          step(($urandom_range(999) < trigger_permille), 30, 1'b0, 1'b0);
        end else begin
          ctrl <= '0;
          col_ready <= '0;
        end
      end
    end
    last_shift_cycle = cycle + 1;
  endtask

  // Throughput: every region of every column holds a record of one slot
  task automatic burst_test();
    drain(4000);
    ready_mode = READY_ALWAYS;
    @(posedge clk);
    burst_ptr = issued_ptr;
    burst_active = 1'b1;
    for (int unsigned column = 0; column < n_cols; column++) begin
      burst_pops[column] = 0;
    end
    step(1'b1, 100, 1'b0, 1'b0);
    drain(4000);
    for (int unsigned column = 0; column < n_cols; column++) begin
      if (burst_pops[column] != REGION_ROWS) begin
        fail($sformatf("column %0d: %0d burst records, expected %0d", column, burst_pops[column],
                       REGION_ROWS));
      end
    end
  endtask

  // Full FIFOs: several full slots queue up while the reader stalls
  task automatic backpressure_test();
    ready_mode = READY_NEVER;
    for (int unsigned i = 0; i < 6; i++) begin
      @(posedge clk);
      step(1'b1, 70, 1'b0, 1'b0);
      run_idle(20);
    end
    run_idle(600);
    ready_mode = READY_STALLS;
    trigger_permille = 30;
    record_percent = 40;
    run_traffic(3000);
    drain(20000);
  endtask

  // Regions full of matched records: a few rows get a record in twelve
  // slots in a row, a buffer's worth, while the FIFO drains at the builder's
  // share of a full-size matrix and credits run out. Later slots keep adding
  // records elsewhere, and every record must arrive once and in order.
  task automatic full_region_test();
    longint unsigned share_limit;
    drain(20000);
    hot_rows = '0;
    hot_rows[0] = 1'b1;
    hot_rows[REGION_ROWS-1] = 1'b1;
    hot_rows[$urandom_range(REGION_ROWS - 1)] = 1'b1;
    ready_mode = READY_SHARE;
    fifo_full_seen = 1'b0;
    for (int unsigned i = 0; i < 12; i++) begin
      @(posedge clk);
      step(1'b1, 10, 1'b0, 1'b0);
      run_idle($urandom_range(30, 4));
    end
    hot_rows = '0;
    trigger_permille = 10;
    record_percent = 3;
    run_traffic(4000);
    ready_mode = READY_SHARE;
    share_limit = cycle + 100000;
    while (released_ptr != issued_ptr) begin
      run_idle(1);
      if (cycle > share_limit) begin
        fail($sformatf("full regions not read: issued %0d released %0d", issued_ptr,
                       released_ptr));
        $fatal(1, "tb_column: hang");
      end
    end
    if (!fifo_full_seen) begin
      fail("the column FIFO never filled while regions were full");
    end
  endtask

  initial begin
    int unsigned cycles;
    n_cols = REGION_COLS;
    n_rows = REGION_ROWS;
    n_pixels = REGION_PIXELS;
    trace = $test$plusargs("trace");
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    if (!$value$plusargs("cycles=%d", cycles)) begin
      cycles = 20000;
    end
    if (!$value$plusargs("req_delay=%d", req_delay)) begin
      req_delay = 4;
    end
    void'($urandom(seed));
    errors = 0;
    cycle = 0;
    stub_errors = 0;
    checks_enabled = 1'b0;
    clear_guard = 0;
    pulses_enabled = 1'b1;
    trigger_number = 0;
    marker_stamp = '0;
    stall_left = 0;
    records_read = 0;
    triggers_sent = 0;
    empty_slots = 0;
    rst_n = 1'b0;
    ctrl = '0;
    col_ready = '0;
    for (int unsigned i = 0; i < HISTORY_DEPTH; i++) begin
      ctrl_history[i] = '0;
      reset_history[i] = 1'b0;
    end
    ready_mode = READY_RANDOM;
    trigger_permille = 25;
    record_percent = 101;
    hot_rows = '0;

    // Reset, and a trigger in the first cycle after it
    do_reset(10, 1'b0);
    checks_enabled = 1'b1;
    step(1'b1, 30, 1'b0, 1'b0);
    run_traffic(cycles / 4);

    // Dense triggers with sparse records, many empty slots
    trigger_permille = 120;
    record_percent = 2;
    run_traffic(cycles / 8);
    drain(20000);

    burst_test();
    backpressure_test();
    full_region_test();

    // Clear in mid-traffic, and a trigger in the first cycle after it
    trigger_permille = 40;
    record_percent = 101;
    ready_mode = READY_STALLS;
    run_traffic(cycles / 8);
    do_clear();
    @(posedge clk);
    step(1'b1, 30, 1'b0, 1'b0);
    ready_mode = READY_RANDOM;
    run_traffic(cycles / 8);

    // Reset in mid-traffic, and a trigger in the first cycle after it
    ready_mode = READY_STALLS;
    run_traffic(cycles / 8);
    do_reset(12, 1'b1);
    step(1'b1, 30, 1'b0, 1'b0);
    ready_mode = READY_RANDOM;
    run_traffic(cycles / 8);

    // A one-cycle reset in mid-traffic, which must also clear the control
    // words on their way to the regions
    trigger_permille = 120;
    do_reset(1, 1'b1);
    step(1'b1, 30, 1'b0, 1'b0);
    trigger_permille = 40;
    run_traffic(cycles / 8);

    drain(20000);
    run_idle(40);
    if (records_read == 0 || triggers_sent == 0) begin
      fail("no traffic was checked");
    end
    $display("tb_column %0dx%0d seed %0d: %0d triggers, %0d records, %0d empty column slots, %0d cycles",
             REGION_COLS, REGION_ROWS, seed, triggers_sent, records_read, empty_slots, cycle);
    if (errors != 0) begin
      $fatal(1, "tb_column: %0d errors", errors);
    end
    $display("PASS");
    $finish;
  end

  // The design's assertions see random state until the first reset has
  // passed the matrix's reset stages, so they are held off until then.
  initial begin
    $assertoff;
    repeat (FANOUT_DELAY + 1) @(posedge clk);
    $asserton;
  end

  // Watchdog
  initial begin
    longint unsigned limit;
    if (!$value$plusargs("watchdog=%d", limit)) begin
      limit = 400000;
    end
    forever begin
      @(posedge clk);
      if (cycle > limit) begin
        $fatal(1, "tb_column: watchdog at cycle %0d", cycle);
      end
    end
  end

endmodule
