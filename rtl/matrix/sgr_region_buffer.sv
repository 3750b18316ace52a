// Record buffer and matcher of a region. A closing crossing takes the lowest
// free entry, and pixels whose pulse is still running keep a pointer to it to
// write their final ToT later. Broadcast items compare their stamp with the
// unmatched entries in the cycle they arrive: a trigger marks the entry
// matched and stores its slot in place of the stamp, an expiry frees it. A
// matched entry requests readout while its slot is the column's read slot.
module sgr_region_buffer
  import sgr_pkg::*;
#(
    parameter int unsigned BUFFER_DEPTH = 12,
    parameter int unsigned MAX_LATENCY  = 511,
    parameter int unsigned FINE_W       = 4
) (
    input  logic                                     i_clk,
    input  logic                                     i_rst_n,
    input  logic                                     i_clear,
    input  logic                                     i_close,
    // verilator lint_off UNUSEDSIGNAL
    // Stamp bits above the entry stamp are not stored at small MAX_LATENCY
    input  stamp_t                                   i_close_stamp,
    // verilator lint_on UNUSEDSIGNAL
    input  hitmap_t                                  i_hitmap,
    input  logic    [REGION_PIXELS-1:0][PHASE_W-1:0] i_phase,
    input  logic    [REGION_PIXELS-1:0][  TOT_W-1:0] i_tot,
    input  logic    [REGION_PIXELS-1:0][ FINE_W-1:0] i_fine,
    input  hitmap_t                                  i_tot_step,
    input  hitmap_t                                  i_continue,
    input  hitmap_t                                  i_done,
    input  bcast_t                                   i_bcast,
    input  slot_t                                    i_read_slot,
    output logic                                     o_req,
    input  logic                                     i_grant,
    output logic                                     o_record_valid,
    output logic    [REGION_PIXELS-1:0][PHASE_W-1:0] o_record_phase,
    output logic    [REGION_PIXELS-1:0][  TOT_W-1:0] o_record_tot,
    output logic    [REGION_PIXELS-1:0][ FINE_W-1:0] o_record_fine,
    output logic                                     o_match,
    output logic                                     o_overflow
);

  // Entries keep the stamp bits that tell apart every crossing an entry can
  // live through, plus the epoch bit above them.
  localparam int unsigned KEY_W = $clog2(MAX_LATENCY + 1) + 1;
  localparam int unsigned INDEX_W = $clog2(BUFFER_DEPTH);

  // Phase code of a pixel that did not fire. Any code from PHASES up reads
  // as no hit, so the entry needs no hitmap of its own.
  localparam phase_t NOT_FIRED = '1;

  if (KEY_W < SLOT_W) begin : g_bad_key
    $error("sgr_region_buffer: a %0d-bit key cannot hold a slot", KEY_W);
  end

  typedef logic [KEY_W-1:0] key_t;
  typedef logic [INDEX_W-1:0] index_t;
  typedef logic [BUFFER_DEPTH-1:0] entry_set_t;
  typedef logic [REGION_PIXELS-1:0][PHASE_W-1:0] phase_set_t;
  typedef logic [REGION_PIXELS-1:0][TOT_W-1:0] tot_set_t;
  typedef logic [REGION_PIXELS-1:0][FINE_W-1:0] fine_set_t;
  typedef logic [REGION_PIXELS-1:0][INDEX_W-1:0] pointer_set_t;

  // Entry state
  entry_set_t free_r;
  entry_set_t matched_r;

  // Entry storage
  // The key is the entry's stamp until a trigger matches it and the
  // trigger's slot from then on, because a matched entry never compares its
  // stamp again.
  key_t key_mem[BUFFER_DEPTH];
  phase_set_t phase_mem[BUFFER_DEPTH];
  tot_set_t tot_mem[BUFFER_DEPTH];
  fine_set_t fine_mem[BUFFER_DEPTH];

  // ToT pointers of running pulses
  pointer_set_t pointer_r;
  hitmap_t pointer_valid_r;

  logic alloc;
  entry_set_t alloc_select;
  index_t alloc_index;
  logic lost;
  logic bcast_valid;
  logic trigger;
  logic expire;
  entry_set_t bcast_hits;
  entry_set_t read_select;
  logic grant;
  hitmap_t tot_write;
  index_t read_index_r;
  logic record_valid_r;
  logic record_out_r;
  phase_set_t record_phase_r;
  tot_set_t record_tot_r;
  fine_set_t record_fine_r;
  logic req_r;
  logic match_r;
  logic overflow_r;

  function automatic entry_set_t lowest_set(input entry_set_t set);
    entry_set_t result;
    logic below;
    below = 1'b0;
    for (int e = 0; e < BUFFER_DEPTH; e++) begin
      result[e] = set[e] && !below;
      below = below || set[e];
    end
    return result;
  endfunction

  function automatic index_t index_of(input entry_set_t select);
    index_t index;
    index = '0;
    for (int e = 0; e < BUFFER_DEPTH; e++) begin
      if (select[e]) begin
        index |= index_t'(e);
      end
    end
    return index;
  endfunction

  function automatic phase_set_t coded_phases(input phase_set_t phases, input hitmap_t fired);
    phase_set_t result;
    for (int p = 0; p < REGION_PIXELS; p++) begin
      result[p] = fired[p] ? phases[p] : NOT_FIRED;
    end
    return result;
  endfunction

  assign alloc_select = i_close ? lowest_set(free_r) : '0;
  assign alloc_index = index_of(alloc_select);
  assign alloc = (alloc_select != '0);
  assign lost = i_close && (free_r == '0);
  assign bcast_valid = (i_bcast.kind != BCAST_IDLE) && !i_clear;
  assign trigger = bcast_valid && (i_bcast.kind == BCAST_TRIGGER);
  assign expire = bcast_valid && (i_bcast.kind == BCAST_EXPIRE);
  assign tot_write = i_done & pointer_valid_r;

  // Broadcast compare
  always_comb begin
    bcast_hits = '0;
    if (bcast_valid) begin
      for (int e = 0; e < BUFFER_DEPTH; e++) begin
        bcast_hits[e] = !free_r[e] && !matched_r[e] && (key_mem[e] == i_bcast.stamp[KEY_W-1:0]);
      end
    end
  end

  // Matched entry of the read slot
  // There is at most one, since a slot belongs to one trigger and a region
  // holds one record per crossing.
  always_comb begin
    read_select = '0;
    if (matched_r != '0) begin
      for (int e = 0; e < BUFFER_DEPTH; e++) begin
        read_select[e] = matched_r[e] && (key_mem[e][SLOT_W-1:0] == i_read_slot);
      end
    end
  end

  assign grant = i_grant && (read_select != '0);

  // Entry state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      free_r <= '1;
      matched_r <= '0;
      match_r <= 1'b0;
    end else begin
      free_r <= (free_r & ~alloc_select) | (expire ? bcast_hits : '0) | (grant ? read_select : '0);
      matched_r <= (matched_r | (trigger ? bcast_hits : '0)) & ~(grant ? read_select : '0);
      match_r <= trigger && (bcast_hits != '0);
    end
  end

  // ToT pointers
  // A clear drops the pointers, so pulses that end after it write nothing
  // into entries that may be reused.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      pointer_valid_r <= '0;
    end else if (alloc || |tot_write) begin
      automatic hitmap_t attach = alloc ? i_hitmap & i_continue : '0;
      for (int p = 0; p < REGION_PIXELS; p++) begin
        if (attach[p]) begin
          pointer_r[p] <= alloc_index;
        end
      end
      pointer_valid_r <= (pointer_valid_r & ~tot_write) | attach;
    end
  end

  // Entry storage
  // A new record takes the ToT counts without the marker's own step. Only
  // pulses that are still high at the marker take that step, and they keep a
  // pointer and write their final count later. The ToT and fine code of a
  // pixel that did not fire are stored as they come, since its phase code
  // marks them unused.
  // Each store has one indexed write, which keeps simulation cheap.
  always_ff @(posedge i_clk) begin
    if (alloc) begin
      key_mem[alloc_index]   <= i_close_stamp[KEY_W-1:0];
      phase_mem[alloc_index] <= coded_phases(i_phase, i_hitmap);
      tot_mem[alloc_index]   <= i_tot;
      fine_mem[alloc_index]  <= i_fine;
    end
    if (trigger && bcast_hits != '0) begin
      key_mem[index_of(bcast_hits)] <= KEY_W'(i_bcast.slot);
    end
    if (|tot_write) begin
      for (int p = 0; p < REGION_PIXELS; p++) begin
        if (tot_write[p]) begin
          tot_mem[pointer_r[p]][p] <= i_tot[p] + tot_t'(i_tot_step[p]);
        end
      end
    end
  end

  // Readout
  // The record is read from its entry in the cycle after the grant and
  // leaves from the output register one cycle later, because the region is
  // placed as a macro and its record pins drive a long wire to the column.
  // The grant frees the entry, and a record that takes it in the read cycle
  // is written only at that cycle's end.
  always_ff @(posedge i_clk) begin
    if (grant) begin
      read_index_r <= index_of(read_select);
    end
  end

  always_ff @(posedge i_clk) begin
    if (record_valid_r) begin
      record_phase_r <= phase_mem[read_index_r];
      record_tot_r   <= tot_mem[read_index_r];
      record_fine_r  <= fine_mem[read_index_r];
    end
  end

  assign o_record_phase = record_phase_r;
  assign o_record_tot   = record_tot_r;
  assign o_record_fine  = record_fine_r;

  // Request, record valid and overflow
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      req_r <= 1'b0;
      record_valid_r <= 1'b0;
      record_out_r <= 1'b0;
      overflow_r <= 1'b0;
    end else begin
      req_r <= !i_clear && !i_grant && (read_select != '0);
      record_valid_r <= grant;
      record_out_r <= record_valid_r;
      overflow_r <= lost;
    end
  end

  assign o_req = req_r;
  assign o_match = match_r;
  assign o_record_valid = record_out_r;
  assign o_overflow = overflow_r;

  // Assertions
`ifndef SYNTHESIS
  localparam int unsigned COUNT_W = $clog2(BUFFER_DEPTH + 1);

  entry_set_t occupied;
  entry_set_t unmatched;
  logic slot_taken_r;
  logic trigger_r;
  logic expire_r;
  key_t expire_key_r;
  entry_set_t alloc_select_r;
  entry_set_t kept_r;

  // Match order as a checker queue of entry indices
  index_t [BUFFER_DEPTH-1:0] shadow_order_r;
  logic [COUNT_W-1:0] shadow_count_r;

  // Keys seen as a vector, which the proof tools read in properties
  key_t [BUFFER_DEPTH-1:0] key_view;

  always_comb begin
    for (int e = 0; e < BUFFER_DEPTH; e++) begin
      key_view[e] = key_mem[e];
    end
  end

  function automatic entry_set_t stamp_match(input key_t key);
    entry_set_t set;
    for (int e = 0; e < BUFFER_DEPTH; e++) begin
      set[e] = (key_view[e] == key);
    end
    return set;
  endfunction

  assign occupied = ~free_r;
  assign unmatched = occupied & ~matched_r;

  // The slot check runs only with a trigger item, to keep simulation cheap
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_taken_r <= 1'b0;
      trigger_r <= 1'b0;
    end else begin
      trigger_r <= (i_bcast.kind == BCAST_TRIGGER);
      slot_taken_r <= 1'b0;
      if (trigger) begin
        for (int e = 0; e < BUFFER_DEPTH; e++) begin
          if (matched_r[e] && key_mem[e][SLOT_W-1:0] == i_bcast.slot) begin
            slot_taken_r <= 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      shadow_count_r <= '0;
      expire_r <= 1'b0;
      alloc_select_r <= '0;
      kept_r <= '0;
    end else begin
      automatic logic [COUNT_W-1:0] count = shadow_count_r;
      if (grant) begin
        for (int k = 0; k + 1 < BUFFER_DEPTH; k++) begin
          shadow_order_r[k] <= shadow_order_r[k+1];
        end
        count = count - 1'b1;
      end
      if (trigger && bcast_hits != '0) begin
        shadow_order_r[count] <= index_of(lowest_set(bcast_hits));
      end
      shadow_count_r <= count + COUNT_W'(trigger && bcast_hits != '0);
      expire_r <= expire;
      expire_key_r <= i_bcast.stamp[KEY_W-1:0];
      alloc_select_r <= alloc_select;
      kept_r <= matched_r & ~(grant ? read_select : '0);
    end
  end

`ifndef FORMAL
  a_one_alloc_per_crossing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_close |=> !i_close);
`endif

  a_free_and_matched_exclusive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (free_r & matched_r) == '0);
  a_one_matched_entry_per_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !slot_taken_r);
  a_grant_while_requesting :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_grant || o_req);
  a_grant_finds_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !i_grant || (read_select != '0 && (read_select & (read_select - 1'b1)) == '0));
  a_match_after_trigger :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_match || trigger_r);
  a_list_counts_matched :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    shadow_count_r == COUNT_W'($countones(matched_r)));
  // Each grant reads the oldest matched entry, and a matched entry leaves
  // the matched set only through its own grant
  a_matched_until_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (kept_r & ~matched_r) == '0);
  a_one_match_per_trigger :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !trigger || (bcast_hits & (bcast_hits - 1'b1)) == '0);
  // Order, expiry and key checks
  // The proof reads them straight from the entries. Simulation compares the
  // entries only in the cycles that can break a check, to keep the 7,680
  // regions cheap, and flags a failure one cycle late. Two keys can become
  // equal only through a key write or an entry that joins the unmatched set.
  logic order_broken;
  logic expire_missed;
  logic keys_equal;

`ifdef FORMAL
  entry_set_t unmatched_keys_equal;

  always_comb begin
    unmatched_keys_equal = '0;
    for (int e = 0; e < BUFFER_DEPTH; e++) begin
      for (int f = 0; f < BUFFER_DEPTH; f++) begin
        if (e != f && unmatched[e] && unmatched[f] && key_view[e] == key_view[f]) begin
          unmatched_keys_equal[e] = 1'b1;
        end
      end
    end
  end

  assign order_broken = grant && (shadow_count_r == '0
      || index_of(read_select) != shadow_order_r[0]);
  assign expire_missed = expire_r
      && (unmatched & ~alloc_select_r & stamp_match(expire_key_r)) != '0;
  assign keys_equal = (unmatched_keys_equal != '0);
`else
  entry_set_t unmatched_last_r;
  logic keys_written_r;
  logic keys_equal_r;
  logic expire_missed_r;
  logic order_broken_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      keys_written_r <= 1'b0;
      unmatched_last_r <= '0;
      keys_equal_r <= 1'b0;
      expire_missed_r <= 1'b0;
      order_broken_r <= 1'b0;
    end else begin
      keys_written_r <= alloc || (trigger && bcast_hits != '0);
      unmatched_last_r <= unmatched;
      keys_equal_r <= 1'b0;
      if (keys_written_r || (unmatched & ~unmatched_last_r) != '0) begin
        for (int e = 0; e < BUFFER_DEPTH; e++) begin
          for (int f = e + 1; f < BUFFER_DEPTH; f++) begin
            if (unmatched[e] && unmatched[f] && key_view[e] == key_view[f]) begin
              keys_equal_r <= 1'b1;
            end
          end
        end
      end
      expire_missed_r <= 1'b0;
      if (expire_r) begin
        expire_missed_r <= (unmatched & ~alloc_select_r & stamp_match(expire_key_r)) != '0;
      end
      order_broken_r <= 1'b0;
      if (grant) begin
        order_broken_r <= shadow_count_r == '0 || index_of(read_select) != shadow_order_r[0];
      end
    end
  end

  assign order_broken = order_broken_r;
  assign expire_missed = expire_missed_r;
  assign keys_equal = keys_equal_r;
`endif

  a_read_in_match_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !order_broken);
  a_expired_freed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !expire_missed);
  a_stamps_distinct :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !keys_equal);

`ifdef FORMAL
  // Stored phase and fine codes as vectors, for the harness's record check
  phase_set_t [BUFFER_DEPTH-1:0] phase_view;
  fine_set_t [BUFFER_DEPTH-1:0] fine_view;

  always_comb begin
    for (int e = 0; e < BUFFER_DEPTH; e++) begin
      phase_view[e] = phase_mem[e];
      fine_view[e]  = fine_mem[e];
    end
  end

  // Every queued index is a matched entry
  for (genvar k = 0; k < BUFFER_DEPTH; k++) begin : g_order_check
    a_order_matched :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      32'(k) >= 32'(shadow_count_r) || matched_r[shadow_order_r[k]]);
  end

  function automatic slot_t slot_distance(input index_t index);
    return key_view[index][SLOT_W-1:0] - i_read_slot;
  endfunction

  logic slots_ordered;

  always_comb begin
    slots_ordered = 1'b1;
    for (int k = 0; k + 1 < BUFFER_DEPTH; k++) begin
      if (32'(k + 1) < 32'(shadow_count_r)
          && slot_distance(shadow_order_r[k]) >= slot_distance(shadow_order_r[k+1])) begin
        slots_ordered = 1'b0;
      end
    end
  end

  // Matched entries hold their slots in ring order from the read slot, so
  // the read slot's entry is always the oldest match. This needs a read slot
  // that moves on as soon as its records are read, as the column's does, and
  // the region testbench may leave it on a finished slot, so it runs here only.
  a_slots_in_match_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) slots_ordered);

  // Every matched entry is on the checker queue
  for (genvar e = 0; e < BUFFER_DEPTH; e++) begin : g_listed_check
    logic listed;

    always_comb begin
      listed = 1'b0;
      for (int k = 0; k < BUFFER_DEPTH; k++) begin
        if (32'(k) < 32'(shadow_count_r) && shadow_order_r[k] == index_t'(e)) begin
          listed = 1'b1;
        end
      end
    end

    a_matched_listed :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !matched_r[e] || listed);
  end

  c_match :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_match);
  c_record :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_record_valid && matched_r != '0);
  c_expired :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) expire && bcast_hits != '0);
  c_overflow :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_overflow);
  c_all_matched :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) matched_r == '1);
`endif
`endif

endmodule
