// Proof harness of the region buffer with the trigger control and column as
// its environment
module sgr_formal_region_buffer
  import sgr_pkg::*;
#(
    parameter int unsigned BUFFER_DEPTH = 4,
    parameter int unsigned MAX_LATENCY  = 63,
    parameter int unsigned FINE_W       = 4
) (
    input logic                                         i_clk,
    input logic                                         i_rst_n,
    input logic                                         i_clear,
    input logic                                         i_marker,
    input logic                                         i_close,
    input hitmap_t                                      i_hitmap,
    input logic        [REGION_PIXELS-1:0][PHASE_W-1:0] i_phase,
    input logic        [REGION_PIXELS-1:0][  TOT_W-1:0] i_tot,
    input logic        [REGION_PIXELS-1:0][ FINE_W-1:0] i_fine,
    input hitmap_t                                      i_tot_step,
    input hitmap_t                                      i_continue,
    input hitmap_t                                      i_done,
    input bcast_kind_e                                  i_kind,
    input stamp_t                                       i_trigger_stamp,
    input logic                                         i_read_next,
    input logic                                         i_grant,
    input logic                                         i_watch
);

  localparam int unsigned SETTLE = 3;

  // Free start values, held after the first cycle
  stamp_t start_stamp;
  logic [8:0] latency;

  always_ff @(posedge i_clk) begin
    start_stamp <= start_stamp;
    latency <= latency;
  end

  logic init_r = 1'b1;
  stamp_t crossing_r;
  stamp_t expire_ptr_r;
  slot_ptr_t slot_ptr_r;
  slot_ptr_t read_ptr_r;
  logic [1:0] quiet_r;
  logic marker_r;
  stamp_t expire_age;
  stamp_t trigger_age;
  bcast_t bcast;
  logic req;

  assign expire_age  = crossing_r - expire_ptr_r;
  assign trigger_age = crossing_r - i_trigger_stamp;

  always_comb begin
    bcast = '0;
    bcast.kind = i_kind;
    if (i_kind == BCAST_TRIGGER) begin
      bcast.stamp = i_trigger_stamp;
      bcast.slot  = read_ptr_r[SLOT_W-1:0] + SLOT_W'(slot_ptr_r - read_ptr_r);
    end else if (i_kind == BCAST_EXPIRE) begin
      bcast.stamp = expire_ptr_r;
    end
  end

  // Environment state: crossing, expiry pointer, trigger slots and read slot
  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
    if (!i_rst_n) begin
      crossing_r <= start_stamp;
      expire_ptr_r <= start_stamp;
      slot_ptr_r <= '0;
      read_ptr_r <= '0;
      quiet_r <= '0;
      marker_r <= 1'b0;
    end else begin
      marker_r <= i_marker;
      if (i_marker) begin
        crossing_r <= crossing_r + 1'b1;
      end
      if (i_kind == BCAST_EXPIRE && !i_clear) begin
        expire_ptr_r <= expire_ptr_r + 1'b1;
      end
      if (i_clear) begin
        slot_ptr_r <= '0;
        read_ptr_r <= '0;
      end else begin
        if (i_kind == BCAST_TRIGGER) begin
          slot_ptr_r <= slot_ptr_r + 1'b1;
        end
        if (i_read_next) begin
          read_ptr_r <= read_ptr_r + 1'b1;
        end
      end
      if (i_clear || i_read_next || i_grant || i_kind == BCAST_TRIGGER) begin
        quiet_r <= '0;
      end else if (quiet_r != 2'(SETTLE)) begin
        quiet_r <= quiet_r + 1'b1;
      end
    end
  end

  // Reset in the first cycle
  m_reset_first :
  assume property (@(posedge i_clk) !init_r || !i_rst_n);

  // A crossing marker closes at most one record, the crossing that ends, and
  // markers are never in consecutive cycles
  m_close_at_marker :
  assume property (@(posedge i_clk) !i_close || i_marker);
  m_marker_spacing :
  assume property (@(posedge i_clk) !(marker_r && i_marker));

  // The front end gives every fired pixel a phase of 0 to 8
  for (genvar p = 0; p < REGION_PIXELS; p++) begin : g_phase_range
    m_phase_range :
    assume property (@(posedge i_clk) !i_close || !i_hitmap[p] || i_phase[p] < PHASE_W'(PHASES));
  end

  // The latency is one of the specification's values
  m_latency :
  assume property (@(posedge i_clk) latency >= 9'(MIN_LATENCY) && latency <= 9'(MAX_LATENCY));

  // Only the three item kinds, and none while the logic is in reset
  m_kind :
  assume property (@(posedge i_clk) i_kind != bcast_kind_e'(2'd3));

  // The trigger control expires a crossing L + D_EXP crossings after it and
  // never falls further behind. The proof also lets an expiry come early, as
  // soon as the crossing has closed, so that expiries fall inside its depth.
  m_expire_closed :
  assume property (@(posedge i_clk) i_kind != BCAST_EXPIRE || expire_age != '0);
  m_expire_keeps_up :
  assume property (@(posedge i_clk) !i_marker || 32'(expire_age) <= 32'(latency) + D_EXP);

  // A trigger selects a closed crossing that has not expired, and takes the
  // next slot while fewer than SLOTS are in use
  m_trigger_window :
  assume property (@(posedge i_clk)
    i_kind != BCAST_TRIGGER || (trigger_age != '0 && trigger_age < expire_age));
  m_trigger_slots :
  assume property (@(posedge i_clk)
    i_kind != BCAST_TRIGGER || slot_ptr_r - read_ptr_r < slot_ptr_t'(SLOTS));

  // The column grants only on a request, and moves its read slot on when the
  // request has settled low behind a trigger of that slot
  m_grant_on_request :
  assume property (@(posedge i_clk) !i_grant || req);
  m_read_next :
  assume property (@(posedge i_clk)
    !i_read_next || (read_ptr_r != slot_ptr_r && quiet_r == 2'(SETTLE) && !req));

  // Induction helpers: the expiry pointer trails by at most one crossing more
  // than it must, and every unmatched entry holds a crossing between the
  // expiry pointer and the open crossing.
  localparam int unsigned KEY_W = $clog2(MAX_LATENCY + 1) + 1;

  a_expire_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    32'(expire_age) <= 32'(latency) + D_EXP + 1);

  for (genvar e = 0; e < BUFFER_DEPTH; e++) begin : g_entry_window
    logic [KEY_W-1:0] entry_age;
    assign entry_age = KEY_W'(crossing_r) - u_buffer.key_view[e];

    a_entry_window :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      u_buffer.free_r[e] || u_buffer.matched_r[e]
          || (entry_age != '0 && 32'(entry_age) <= 32'(expire_age)));
  end

  // Induction helpers of the slots: at most SLOTS in use, every matched
  // entry holds a slot in use, and a request reflects the entries of the read
  // slot once nothing has changed for a cycle
  slot_ptr_t slots_in_use;
  assign slots_in_use = slot_ptr_r - read_ptr_r;

  a_slots_in_use :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) slots_in_use <= slot_ptr_t'(SLOTS));
  a_request_backed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !req || u_buffer.read_select != '0);
  a_request_settled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    quiet_r == '0 || req == (u_buffer.read_select != '0));

  for (genvar e = 0; e < BUFFER_DEPTH; e++) begin : g_entry_slot
    slot_t distance;
    assign distance = u_buffer.key_view[e][SLOT_W-1:0] - read_ptr_r[SLOT_W-1:0];

    a_entry_slot_in_use :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !u_buffer.matched_r[e] || slot_ptr_t'(distance) < slots_in_use);
  end

  // Record contents
  // One record, picked freely at its allocation, is watched until its entry
  // is freed. Its phase and fine codes must stay in the entry, and a grant
  // of the entry must put them on the record pins two cycles later. The
  // codes of pixels that did not fire are stored too, so all are compared.
  typedef logic [REGION_PIXELS-1:0][PHASE_W-1:0] phase_set_t;
  typedef logic [REGION_PIXELS-1:0][FINE_W-1:0] fine_set_t;
  typedef logic [$clog2(BUFFER_DEPTH)-1:0] index_t;

  logic watch_r;
  index_t watch_index_r;
  phase_set_t watch_phase_r;
  fine_set_t watch_fine_r;
  phase_set_t new_phase;
  logic watch_read;
  logic [1:0] read_r;
  index_t read_index_r;
  phase_set_t read_phase_r;
  fine_set_t read_fine_r;
  logic record_valid;
  phase_set_t record_phase;
  fine_set_t record_fine;

  always_comb begin
    for (int p = 0; p < REGION_PIXELS; p++) begin
      new_phase[p] = i_hitmap[p] ? i_phase[p] : '1;
    end
  end

  assign watch_read = watch_r && u_buffer.grant && u_buffer.read_select[watch_index_r];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      watch_r <= 1'b0;
      read_r  <= '0;
    end else begin
      read_r <= {read_r[0], watch_read};
      if (watch_r) begin
        if (u_buffer.free_r[watch_index_r]) begin
          watch_r <= 1'b0;
        end
      end else if (i_watch && u_buffer.alloc) begin
        watch_r       <= 1'b1;
        watch_index_r <= u_buffer.alloc_index;
        watch_phase_r <= new_phase;
        watch_fine_r  <= i_fine;
      end
    end
    if (watch_read) begin
      read_index_r <= watch_index_r;
      read_phase_r <= watch_phase_r;
      read_fine_r  <= watch_fine_r;
    end
  end

  a_watched_entry_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !watch_r || u_buffer.free_r[watch_index_r]
        || (u_buffer.phase_view[watch_index_r] == watch_phase_r
            && u_buffer.fine_view[watch_index_r] == watch_fine_r));
  a_watched_entry_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !read_r[0] || (u_buffer.read_index_r == read_index_r
        && u_buffer.phase_view[read_index_r] == read_phase_r
        && u_buffer.fine_view[read_index_r] == read_fine_r));
  a_watched_record :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !read_r[1] || (record_valid && record_phase == read_phase_r && record_fine == read_fine_r));
  c_watched_record :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) read_r[1] && record_fine != '0);

  sgr_region_buffer #(
      .BUFFER_DEPTH(BUFFER_DEPTH),
      .MAX_LATENCY (MAX_LATENCY),
      .FINE_W      (FINE_W)
  ) u_buffer (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_clear       (i_clear),
      .i_close       (i_close),
      .i_close_stamp (crossing_r),
      .i_hitmap      (i_hitmap),
      .i_phase       (i_phase),
      .i_tot         (i_tot),
      .i_fine        (i_fine),
      .i_tot_step    (i_tot_step),
      .i_continue    (i_continue),
      .i_done        (i_done),
      .i_bcast       (bcast),
      .i_read_slot   (read_ptr_r[SLOT_W-1:0]),
      .o_req         (req),
      .i_grant       (i_grant),
      .o_record_valid(record_valid),
      .o_record_phase(record_phase),
      .o_record_tot  (),
      .o_record_fine (record_fine),
      .o_match       (),
      .o_overflow    ()
  );

endmodule
