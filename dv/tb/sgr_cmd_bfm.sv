// Command link transmitter: one nibble per crossing, sync frames when idle
module sgr_cmd_bfm
  import sgr_tb_pkg::*;
(
  input  logic            i_clk,
  // The chip reset acts through i_crossing, which is -1 while the logic is in reset
  /* verilator lint_off UNUSEDSIGNAL */
  input  logic            i_rst_n,
  /* verilator lint_on UNUSEDSIGNAL */
  input  longint unsigned i_cycle,
  input  longint          i_crossing,
  input  int unsigned     i_phase,
  output logic [3:0]      o_cmd_data,
  output logic            o_cmd_valid
);

  timeunit 1ps;
  timeprecision 1ps;

  localparam int unsigned NIBBLES = 4;
  localparam longint FRAME_CROSSINGS = 4;
  localparam int unsigned SYNC_FRAMES_TO_LOCK = 32;
  localparam int unsigned BAD_FRAMES_TO_UNLOCK = 8;
  localparam int unsigned V_SYNC = 16;
  localparam int unsigned V_SYNC_SECOND = 31;
  localparam int unsigned V_BCR = 17;
  localparam int unsigned V_ECR = 18;
  localparam int unsigned V_CLEAR = 19;
  localparam int unsigned V_WRREG = 20;
  localparam int unsigned V_RDREG = 21;
  localparam int unsigned V_INJECT = 22;
  localparam int unsigned V_GPULSE = 23;
  localparam int unsigned V_CONT0 = 24;
  localparam bit [15:0] SYNC_BITS = {TB_SYMBOLS[V_SYNC], TB_SYMBOLS[V_SYNC_SECOND]};

  typedef struct {
    longint unsigned crossing;
    bit [3:0] tag;
    bit bcr;
  } trigger_request_t;

  // Public
  tb_frame_t log[$];
  bit noise_when_idle = 1'b1;
  bit lock_estimate = 1'b0;
  longint unsigned lock_cycle = 0;
  int unsigned frames_sent = 0;
  int unsigned triggers_sent = 0;

  // Slip nibbles as sent, for the reference model
  longint slip_crossings[$];
  bit [3:0] slip_values[$];
  longint unsigned slip_cycles[$];

  // Queues
  tb_frame_t pending[$];
  trigger_request_t requests[$];

  // Stream state
  int unsigned nibble_phase = 0;
  bit [15:0] flip_mask = '0;
  bit flip_armed = 1'b0;
  int unsigned slip_pending = 0;
  int unsigned slip_sent = 0;
  tb_frame_t current;
  bit current_auto = 1'b0;
  bit [15:0] current_bits = '0;
  int unsigned nibble_index = 0;
  bit in_frame = 1'b0;
  longint last_crossing = -1;
  longint unsigned last_command_decode = 0;
  int unsigned sync_run = 0;
  int unsigned syncs_needed = SYNC_FRAMES_TO_LOCK;

  initial begin
    o_cmd_data = '0;
    o_cmd_valid = 1'b0;
  end

  // Frame construction
  function automatic tb_frame_t make_frame(input tb_frame_kind_e kind, input int unsigned first_value,
                                           input int unsigned second_value);
    /*verilator no_inline_task*/
    tb_frame_t frame;
    frame.kind = kind;
    frame.first = tb_symbol(first_value);
    frame.second = tb_symbol(second_value);
    frame.pattern = '0;
    frame.tag = '0;
    frame.bcr_flag = 1'b0;
    frame.corrupted = 1'b0;
    frame.crossing = 0;
    frame.decode_cycle = 0;
    return frame;
  endfunction

  function automatic tb_frame_t make_trigger(input bit [3:0] pattern, input bit [3:0] tag, input bit bcr);
    /*verilator no_inline_task*/
    tb_frame_t frame;
    frame = make_frame(FR_TRIGGER, int'(pattern), int'({bcr, tag}));
    frame.pattern = pattern;
    frame.tag = tag;
    frame.bcr_flag = bcr;
    return frame;
  endfunction

  // Queueing tasks
  task automatic set_nibble_phase(input int unsigned phase);
    if (phase > 8) begin
      $error("cmd_bfm: nibble phase %0d out of range", phase);
    end
    nibble_phase = phase % 9;
  endtask

  task automatic send_trigger(input bit [3:0] pattern, input bit [3:0] tag, input bit bcr);
    /*verilator no_inline_task*/
    if (pattern == 0) begin
      $error("cmd_bfm: trigger with an empty pattern is a no-op frame");
    end
    pending.push_back(make_trigger(pattern, tag, bcr));
  endtask

  task automatic send_sync(input int unsigned n);
    /*verilator no_inline_task*/
    repeat (n) pending.push_back(make_frame(FR_SYNC, V_SYNC, V_SYNC_SECOND));
  endtask

  task automatic send_noop();
    /*verilator no_inline_task*/
    pending.push_back(make_frame(FR_NOOP, 0, 0));
  endtask

  task automatic send_bcr();
    /*verilator no_inline_task*/
    pending.push_back(make_frame(FR_BCR, V_BCR, 0));
  endtask

  task automatic send_ecr();
    /*verilator no_inline_task*/
    pending.push_back(make_frame(FR_ECR, V_ECR, 0));
  endtask

  task automatic send_clear();
    /*verilator no_inline_task*/
    pending.push_back(make_frame(FR_CLEAR, V_CLEAR, 0));
  endtask

  task automatic send_inject();
    /*verilator no_inline_task*/
    pending.push_back(make_frame(FR_INJECT, V_INJECT, 0));
  endtask

  task automatic send_gpulse(input bit [4:0] targets);
    /*verilator no_inline_task*/
    pending.push_back(make_frame(FR_GPULSE, V_GPULSE, int'(targets)));
  endtask

  // A write frame and its four continuations, data bits 15:12 first
  task automatic send_write(input bit [4:0] addr, input bit [15:0] data);
    /*verilator no_inline_task*/
    pending.push_back(make_frame(FR_WRREG, V_WRREG, int'(addr)));
    for (int i = 0; i < 4; i++) begin
      pending.push_back(make_frame(FR_CONT, V_CONT0 + i, int'(data[15-4*i-:4])));
    end
  endtask

  task automatic send_read(input bit [4:0] addr);
    /*verilator no_inline_task*/
    pending.push_back(make_frame(FR_RDREG, V_RDREG, int'(addr)));
  endtask

  task automatic send_raw(input bit [7:0] first, input bit [7:0] second);
    /*verilator no_inline_task*/
    tb_frame_t frame;
    frame = make_frame(FR_RAW, 0, 0);
    frame.first = first;
    frame.second = second;
    pending.push_back(frame);
  endtask

  // Crossing of the n0 of the next frame still open for trigger_at
  function automatic longint next_frame_crossing();
    /*verilator no_inline_task*/
    longint base;
    if (i_crossing < 0) begin
      base = 0;
    end else if (in_frame) begin
      base = longint'(current.crossing) + FRAME_CROSSINGS;
    end else if (last_crossing == i_crossing) begin
      base = i_crossing + 1;
    end else begin
      base = i_crossing;
    end
    return base + longint'(slip_pending);
  endfunction

  // Crossing of n0 of the frame that will carry crossing t, with no further slips
  function automatic longint frame_crossing_of(input longint t);
    /*verilator no_inline_task*/
    longint next;
    next = next_frame_crossing();
    if (t < next) begin
      return -1;
    end
    return next + ((t - next) / FRAME_CROSSINGS) * FRAME_CROSSINGS;
  endfunction

  // A trigger at exactly crossing t; triggers whose crossings share a frame are merged into it
  task automatic trigger_at(input longint unsigned crossing, input bit [3:0] tag, input bit bcr = 1'b0);
    /*verilator no_inline_task*/
    trigger_request_t request;
    if (longint'(crossing) < next_frame_crossing()) begin
      $error("cmd_bfm: trigger_at(%0d) is too late, next frame starts at crossing %0d", crossing,
             next_frame_crossing());
      return;
    end
    request.crossing = crossing;
    request.tag = tag;
    request.bcr = bcr;
    requests.push_back(request);
  endtask

  // XOR the given bits (bit 15 is n0 bit 3) into the next frame that starts
  task automatic corrupt_next(input bit [15:0] mask);
    flip_mask = mask;
    flip_armed = 1'b1;
  endtask

  // Insert extra nibbles between frames, moving every later frame boundary
  task automatic slip(input int unsigned nibbles);
    slip_pending += nibbles;
    lock_estimate = 1'b0;
    sync_run = 0;
    syncs_needed = SYNC_FRAMES_TO_LOCK + BAD_FRAMES_TO_UNLOCK;
  endtask

  // Returns once 32 clean sync frames at the current alignment have been decoded
  task automatic wait_locked_estimate();
    while (!(lock_estimate && i_cycle >= lock_cycle)) begin
      @(posedge i_clk);
    end
  endtask

  task automatic wait_idle();
    while (pending.size() != 0 || requests.size() != 0 || (in_frame && !current_auto) ||
           i_cycle < last_command_decode) begin
      @(posedge i_clk);
    end
  endtask

  function automatic int unsigned queued_frames();
    return pending.size() + requests.size();
  endfunction

  // Flush on reset
  function automatic void flush();
    pending.delete();
    requests.delete();
    in_frame = 1'b0;
    nibble_index = 0;
    slip_pending = 0;
    flip_armed = 1'b0;
    last_crossing = -1;
    lock_estimate = 1'b0;
    sync_run = 0;
    syncs_needed = SYNC_FRAMES_TO_LOCK;
  endfunction

  // Frame selection at n0: a due trigger_at frame first, then the queue, then sync
  function automatic void start_frame(input longint c0);
    bit [3:0] pattern;
    bit [3:0] tag;
    bit bcr;
    bit have;

    pattern = '0;
    tag = '0;
    bcr = 1'b0;
    have = 1'b0;
    for (int i = requests.size() - 1; i >= 0; i--) begin
      if (longint'(requests[i].crossing) < c0) begin
        $error("cmd_bfm: trigger_at(%0d) missed, frame boundary moved to crossing %0d", requests[i].crossing, c0);
        requests.delete(i);
      end
    end
    for (int i = 0; i < requests.size(); i++) begin
      if (longint'(requests[i].crossing) < c0 + FRAME_CROSSINGS) begin
        if (have && (requests[i].tag != tag || requests[i].bcr != bcr)) begin
          $error("cmd_bfm: trigger_at requests sharing the frame at crossing %0d differ in tag or BCR flag", c0);
        end
        if (!have) begin
          tag = requests[i].tag;
          bcr = requests[i].bcr;
        end
        have = 1'b1;
        pattern[2'(requests[i].crossing-longint'(c0))] = 1'b1;
      end
    end
    for (int i = requests.size() - 1; i >= 0; i--) begin
      if (longint'(requests[i].crossing) < c0 + FRAME_CROSSINGS) begin
        requests.delete(i);
      end
    end

    current_auto = 1'b0;
    if (have) begin
      current = make_trigger(pattern, tag, bcr);
    end else if (pending.size() != 0) begin
      current = pending.pop_front();
    end else begin
      current = make_frame(FR_SYNC, V_SYNC, V_SYNC_SECOND);
      current_auto = 1'b1;
    end

    current_bits = {current.first, current.second};
    if (flip_armed) begin
      current_bits ^= flip_mask;
      current.first = current_bits[15:8];
      current.second = current_bits[7:0];
      current.corrupted = (flip_mask != 0);
      flip_armed = 1'b0;
    end
    current.crossing = longint'(c0);
    nibble_index = 0;
    in_frame = 1'b1;
  endfunction

  function automatic void finish_frame();
    current.decode_cycle = i_cycle + 1;
    log.push_back(current);
    frames_sent++;
    if (current.kind == FR_TRIGGER && !current.corrupted) begin
      for (int i = 0; i < 4; i++) begin
        triggers_sent += int'(current.pattern[i]);
      end
    end
    in_frame = 1'b0;
    if (!current_auto) begin
      last_command_decode = current.decode_cycle;
    end
    if (current.corrupted) begin
      sync_run = 0;
    end else if (current.kind == FR_SYNC) begin
      sync_run++;
      if (!lock_estimate && sync_run >= syncs_needed) begin
        lock_estimate = 1'b1;
        lock_cycle = current.decode_cycle;
      end
    end
  endfunction

  // Drive just after each rising edge, for the cycle that starts there
  initial begin
    forever begin
      @(posedge i_clk);
      #1;
      if (i_crossing < 0) begin
        flush();
        o_cmd_valid = 1'b0;
        o_cmd_data = noise_when_idle ? 4'($urandom) : 4'h0;
      end else if (i_phase >= nibble_phase && i_crossing != last_crossing) begin
        last_crossing = i_crossing;
        if (!in_frame && slip_pending != 0) begin
          o_cmd_data = SYNC_BITS[4'(15-4*(slip_sent%NIBBLES))-:4];
          slip_crossings.push_back(i_crossing);
          slip_values.push_back(o_cmd_data);
          slip_cycles.push_back(i_cycle);
          slip_sent++;
          slip_pending--;
        end else begin
          if (!in_frame) begin
            start_frame(i_crossing);
          end
          o_cmd_data = current_bits[15-4*nibble_index-:4];
          if (nibble_index == NIBBLES - 1) begin
            finish_frame();
          end else begin
            nibble_index++;
          end
        end
        o_cmd_valid = 1'b1;
      end else begin
        o_cmd_valid = 1'b0;
        o_cmd_data = noise_when_idle ? 4'($urandom) : 4'h0;
      end
    end
  end

endmodule
