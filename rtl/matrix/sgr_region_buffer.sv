// Record buffer and matcher of a region. A closing crossing takes the first
// free entry, and pixels whose pulse is still running keep a pointer to it to
// write their final ToT later. Broadcast items compare their stamp with the
// unmatched entries only in the cycle they arrive: a trigger gives the entry
// its slot and appends it to the match-order list, an expiry frees it. The
// head of that list requests readout when its slot is the column's read slot.
module sgr_region_buffer
  import sgr_pkg::*;
#(
    parameter int unsigned BUFFER_DEPTH = 12,
    parameter int unsigned MAX_LATENCY  = 511
) (
    input  logic                                            i_clk,
    input  logic                                            i_rst_n,
    input  logic                                            i_clear,
    input  logic                                            i_close,
    // verilator lint_off UNUSEDSIGNAL
    // Stamp bits above the entry stamp are not stored at small MAX_LATENCY
    input  stamp_t                                          i_close_stamp,
    // verilator lint_on UNUSEDSIGNAL
    input  hitmap_t                                         i_hitmap,
    input  logic           [REGION_PIXELS-1:0][PHASE_W-1:0] i_phase,
    input  logic           [REGION_PIXELS-1:0][  TOT_W-1:0] i_tot,
    input  hitmap_t                                         i_tot_step,
    input  hitmap_t                                         i_continue,
    input  hitmap_t                                         i_done,
    input  bcast_t                                          i_bcast,
    input  slot_t                                           i_read_slot,
    output logic                                            o_req,
    input  logic                                            i_grant,
    output logic                                            o_record_valid,
    output region_record_t                                  o_record,
    output logic                                            o_match,
    output logic                                            o_overflow
);

  // Entries keep the stamp bits that tell apart every crossing an entry can
  // live through, plus the epoch bit above them.
  localparam int unsigned ENTRY_STAMP_W = $clog2(MAX_LATENCY + 1) + 1;
  localparam int unsigned INDEX_W = $clog2(BUFFER_DEPTH);
  localparam int unsigned COUNT_W = $clog2(BUFFER_DEPTH + 1);

  typedef logic [ENTRY_STAMP_W-1:0] entry_stamp_t;
  typedef logic [INDEX_W-1:0] index_t;
  typedef logic [BUFFER_DEPTH-1:0] entry_set_t;
  typedef logic [REGION_PIXELS-1:0][PHASE_W-1:0] phase_set_t;
  typedef logic [REGION_PIXELS-1:0][TOT_W-1:0] tot_set_t;
  typedef logic [REGION_PIXELS-1:0][INDEX_W-1:0] pointer_set_t;

  // Entry state
  entry_set_t free_r;
  entry_set_t matched_r;

  // Entry storage
  entry_stamp_t stamp_mem[BUFFER_DEPTH];
  hitmap_t hitmap_mem[BUFFER_DEPTH];
  phase_set_t phase_mem[BUFFER_DEPTH];
  tot_set_t tot_mem[BUFFER_DEPTH];
  slot_t slot_mem[BUFFER_DEPTH];

  // ToT pointers of running pulses
  pointer_set_t pointer_r;
  hitmap_t pointer_valid_r;

  // Match-order list
  index_t order_mem[BUFFER_DEPTH];
  index_t order_head_r;
  index_t order_tail_r;
  logic [COUNT_W-1:0] order_count_r;

  logic alloc;
  index_t alloc_index;
  logic lost;
  logic bcast_valid;
  logic trigger;
  logic expire;
  logic grant;
  hitmap_t tot_write;
  logic overflow_stage_r;
  logic overflow_r;
  logic req_r;
  logic match_r;
  logic record_valid_r;
  region_record_t record_r;

  function automatic index_t first_index(input entry_set_t set);
    index_t index = '0;
    for (int e = BUFFER_DEPTH - 1; e >= 0; e--) begin
      if (set[e]) begin
        index = index_t'(e);
      end
    end
    return index;
  endfunction

  function automatic index_t next_index(input index_t index);
    return (index == index_t'(BUFFER_DEPTH - 1)) ? '0 : index + 1'b1;
  endfunction

  function automatic tot_set_t fired_tot(input tot_set_t counts, input hitmap_t fired);
    tot_set_t result;
    for (int p = 0; p < REGION_PIXELS; p++) begin
      result[p] = fired[p] ? counts[p] : '0;
    end
    return result;
  endfunction

  function automatic phase_set_t fired_phases(input phase_set_t phases, input hitmap_t fired);
    phase_set_t result;
    for (int p = 0; p < REGION_PIXELS; p++) begin
      result[p] = fired[p] ? phases[p] : '0;
    end
    return result;
  endfunction

  assign alloc = i_close && |free_r;
  assign alloc_index = first_index(free_r);
  assign lost = i_close && !(|free_r);
  assign bcast_valid = (i_bcast.kind != BCAST_IDLE) && !i_clear;
  assign trigger = bcast_valid && (i_bcast.kind == BCAST_TRIGGER);
  assign expire = bcast_valid && (i_bcast.kind == BCAST_EXPIRE);
  assign grant = i_grant && (order_count_r != '0);
  assign tot_write = i_done & pointer_valid_r;

  // Entry state and match-order list
  // Every storage write below is one whole word under a rare enable, so a
  // cycle without a marker, broadcast item, grant or pulse end costs little
  // in simulation.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      free_r <= '1;
      matched_r <= '0;
      order_head_r <= '0;
      order_tail_r <= '0;
      order_count_r <= '0;
      match_r <= 1'b0;
    end else begin
      automatic entry_set_t free_nxt = free_r;
      automatic entry_set_t matched_nxt = matched_r;
      automatic logic push = 1'b0;

      // Allocation
      if (alloc) begin
        free_nxt[alloc_index] = 1'b0;
      end

      // Broadcast match
      if (bcast_valid) begin
        automatic entry_set_t hits = '0;
        for (int e = 0; e < BUFFER_DEPTH; e++) begin
          hits[e] = !free_r[e] && !matched_r[e]
              && (stamp_mem[e] == i_bcast.stamp[ENTRY_STAMP_W-1:0]);
        end
        if (trigger && |hits) begin
          push = 1'b1;
          matched_nxt = matched_nxt | hits;
          slot_mem[first_index(hits)] <= i_bcast.slot;
          order_mem[order_tail_r] <= first_index(hits);
        end
        if (expire) begin
          free_nxt = free_nxt | hits;
        end
      end

      // Readout
      if (grant) begin
        free_nxt[order_mem[order_head_r]] = 1'b1;
        matched_nxt[order_mem[order_head_r]] = 1'b0;
        order_head_r <= next_index(order_head_r);
      end

      if (push) begin
        order_tail_r <= next_index(order_tail_r);
      end
      if (push != grant) begin
        order_count_r <= push ? order_count_r + 1'b1 : order_count_r - 1'b1;
      end
      free_r <= free_nxt;
      matched_r <= matched_nxt;
      match_r <= push;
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
      automatic pointer_set_t pointer_nxt = pointer_r;
      for (int p = 0; p < REGION_PIXELS; p++) begin
        if (attach[p]) begin
          pointer_nxt[p] = alloc_index;
        end
      end
      if (|attach) begin
        pointer_r <= pointer_nxt;
      end
      pointer_valid_r <= (pointer_valid_r & ~tot_write) | attach;
    end
  end

  // Entry storage
  // A new record takes the ToT counts without the marker's own step. Only
  // pulses that are still high at the marker take that step, and they keep a
  // pointer and write their final count later.
  always_ff @(posedge i_clk) begin
    if (alloc) begin
      stamp_mem[alloc_index] <= i_close_stamp[ENTRY_STAMP_W-1:0];
      hitmap_mem[alloc_index] <= i_hitmap;
      phase_mem[alloc_index] <= fired_phases(i_phase, i_hitmap);
      tot_mem[alloc_index] <= fired_tot(i_tot, i_hitmap);
    end
    if (|tot_write) begin
      for (int p = 0; p < REGION_PIXELS; p++) begin
        if (tot_write[p]) begin
          tot_mem[pointer_r[p]][p] <= i_tot[p] + tot_t'(i_tot_step[p]);
        end
      end
    end
  end

  // Readout data
  always_ff @(posedge i_clk) begin
    if (grant) begin
      record_r.hitmap <= hitmap_mem[order_mem[order_head_r]];
      record_r.phase <= phase_mem[order_mem[order_head_r]];
      record_r.tot <= tot_mem[order_mem[order_head_r]];
    end
  end

  // Request, record valid and overflow
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      req_r <= 1'b0;
      record_valid_r <= 1'b0;
      overflow_stage_r <= 1'b0;
      overflow_r <= 1'b0;
    end else begin
      req_r <= !i_clear && !i_grant && (order_count_r != '0)
          && (slot_mem[order_mem[order_head_r]] == i_read_slot);
      record_valid_r <= grant;
      overflow_stage_r <= lost;
      overflow_r <= overflow_stage_r;
    end
  end

  assign o_req = req_r;
  assign o_match = match_r;
  assign o_record_valid = record_valid_r;
  assign o_record = record_r;
  assign o_overflow = overflow_r;

  // Assertions
`ifndef SYNTHESIS
  entry_set_t occupied;
  entry_set_t candidates;
  entry_set_t granted_set;
  index_t granted_entry;
  logic trigger_r;
  logic slot_taken_r;
  logic grant_r;
  index_t grant_entry_r;
  logic expire_r;
  entry_stamp_t expire_stamp_r;
  logic alloc_r;
  index_t alloc_index_r;
  entry_set_t kept_r;

  // Match order as a checker queue
  index_t [BUFFER_DEPTH-1:0] shadow_order;
  logic [COUNT_W-1:0] shadow_count_r;

  // Storage seen as vectors, which the proof tools read in properties
  entry_stamp_t [BUFFER_DEPTH-1:0] stamp_view;
  hitmap_t [BUFFER_DEPTH-1:0] hitmap_view;
  index_t [BUFFER_DEPTH-1:0] order_view;

  always_comb begin
    for (int e = 0; e < BUFFER_DEPTH; e++) begin
      stamp_view[e] = stamp_mem[e];
      hitmap_view[e] = hitmap_mem[e];
      order_view[e] = order_mem[e];
    end
  end

  function automatic entry_set_t stamp_match(input entry_stamp_t stamp);
    entry_set_t set;
    for (int e = 0; e < BUFFER_DEPTH; e++) begin
      set[e] = (stamp_view[e] == stamp);
    end
    return set;
  endfunction

  function automatic logic stamps_distinct();
    logic distinct = 1'b1;
    for (int e = 0; e < BUFFER_DEPTH; e++) begin
      for (int f = e + 1; f < BUFFER_DEPTH; f++) begin
        if (!free_r[e] && !free_r[f] && !matched_r[e] && !matched_r[f]
            && stamp_view[e] == stamp_view[f]) begin
          distinct = 1'b0;
        end
      end
    end
    return distinct;
  endfunction

  assign occupied = ~free_r;
  assign granted_entry = order_view[order_head_r];
  assign granted_set = grant ? entry_set_t'(1) << granted_entry : '0;

  always_comb begin
    for (int e = 0; e < BUFFER_DEPTH; e++) begin
      candidates[e] = occupied[e] && !matched_r[e]
          && (stamp_view[e] == i_bcast.stamp[ENTRY_STAMP_W-1:0]);
    end
  end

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
          if (matched_r[e] && slot_mem[e] == i_bcast.slot) begin
            slot_taken_r <= 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      shadow_count_r <= '0;
      grant_r <= 1'b0;
      expire_r <= 1'b0;
      alloc_r <= 1'b0;
      kept_r <= '0;
    end else begin
      automatic logic [COUNT_W-1:0] count = shadow_count_r;
      if (grant) begin
        for (int k = 0; k + 1 < BUFFER_DEPTH; k++) begin
          shadow_order[k] <= shadow_order[k+1];
        end
        count = count - 1'b1;
      end
      if (trigger && candidates != '0) begin
        shadow_order[count] <= first_index(candidates);
      end
      shadow_count_r <= count + COUNT_W'(trigger && candidates != '0);
      grant_r <= grant;
      grant_entry_r <= granted_entry;
      expire_r <= expire;
      expire_stamp_r <= i_bcast.stamp[ENTRY_STAMP_W-1:0];
      alloc_r <= alloc;
      alloc_index_r <= alloc_index;
      kept_r <= matched_r & ~granted_set;
    end
  end

`ifndef FORMAL
  a_one_alloc_per_crossing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_close |=> !i_close);
  a_grant_while_requesting :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_grant |-> o_req);
`endif

  a_free_and_matched_exclusive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (free_r & matched_r) == '0);
  a_list_counts_matched :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) order_count_r == COUNT_W'($countones(
      matched_r
  )));
  a_one_matched_entry_per_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !slot_taken_r);
  a_one_match_per_trigger :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !trigger || (candidates & (candidates - 1'b1)) == '0);
  a_match_after_trigger :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_match || trigger_r);
  a_read_in_match_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !grant || (shadow_count_r != '0 && granted_entry == shadow_order[0]));
  a_record_of_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !grant_r || (o_record_valid && free_r[grant_entry_r] && !matched_r[grant_entry_r]
        && o_record.hitmap == hitmap_view[grant_entry_r]));
  a_matched_until_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (kept_r & ~matched_r) == '0);
  a_expired_freed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !expire_r || (occupied & ~matched_r
      & stamp_match(expire_stamp_r) & ~((alloc_r ? entry_set_t'(1) : '0) << alloc_index_r)) == '0);
  a_stamps_distinct :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) stamps_distinct());

`ifdef FORMAL
  // Checker queue against the list it mirrors
  for (genvar k = 0; k < BUFFER_DEPTH; k++) begin : g_order_check
    a_order_mirrored :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      32'(k) >= 32'(shadow_count_r) || (matched_r[shadow_order[k]]
          && order_view[(32'(order_head_r) + k) % BUFFER_DEPTH] == shadow_order[k]));
  end
  a_shadow_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) shadow_count_r == order_count_r);

  c_match :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_match);
  c_record :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_record_valid && order_count_r != '0);
  c_expired :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) expire && (candidates != '0));
  c_overflow :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_overflow);
  c_all_matched :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) matched_r == '1);
`endif
`endif

endmodule
