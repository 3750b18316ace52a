// Cluster table of the cluster builder. Each number holds an open cluster
// (its list head and tail, member count, split mark and whether its newest
// member is in the last record's column) or a closed one waiting to be
// queued for readout. A record closes the clusters it has left behind, closes
// the oldest one split at a limit and then opens, joins or merges clusters.
// A merge of several clusters is prepared one cycle ahead (ranks and sums).
module sgr_cluster_table
  import sgr_pkg::*;
#(
    parameter  int unsigned NUMBERS   = CLUSTER_OPEN_CLUSTERS + 2,
    parameter  int unsigned NUMBER_W  = $clog2(NUMBERS),
    parameter  int unsigned MERGE_MAX = 4,
    localparam int unsigned ENTRY_W   = $clog2(CLUSTER_STORE_DEPTH),
    localparam int unsigned COUNT_W   = $clog2(CLUSTER_OPEN_RECORDS + 1)
) (
    input  logic                              i_clk,
    input  logic                              i_rst_n,
    input  logic                              i_reset,
    input  logic                              i_close_all,
    // Record in the update stage
    input  logic                              i_prepare,
    input  logic                              i_apply,
    input  logic                              i_prepared,
    input  logic                              i_fresh,
    input  logic [    COL_W-1:0]              i_col,
    input  logic [  NUMBERS-1:0]              i_touch_mask,
    input  logic                              i_touch_split,
    input  logic                              i_touch_pending,
    input  logic [  ENTRY_W-1:0]              i_entry,
    output logic [ NUMBER_W-1:0]              o_number,
    output logic [  NUMBERS-1:0]              o_absorbed,
    output logic [  NUMBERS-1:0]              o_split_closed,
    // List links to the record store
    output logic [MERGE_MAX-1:0]              o_link_valid,
    output logic [MERGE_MAX-1:0][ENTRY_W-1:0] o_link_entry,
    output logic [MERGE_MAX-1:0][ENTRY_W-1:0] o_link_next,
    // Closed clusters to the close queue
    output logic                              o_close_valid,
    output logic [  ENTRY_W-1:0]              o_close_head,
    output logic [  ENTRY_W-1:0]              o_close_tail,
    output logic [  COUNT_W-1:0]              o_close_count,
    output logic                              o_close_split,
    input  logic                              i_close_ready,
    output logic                              o_empty
);

  localparam int unsigned CLUSTERS_W = $clog2(NUMBERS + 1);

  logic [NUMBERS-1:0] open_r;
  logic [NUMBERS-1:0] closed_r;
  logic [NUMBERS-1:0] recent_r;
  logic [NUMBERS-1:0] split_r;
  logic [NUMBERS-1:0][ENTRY_W-1:0] head_r;
  logic [NUMBERS-1:0][ENTRY_W-1:0] tail_r;
  logic [NUMBERS-1:0][COUNT_W-1:0] count_r;
  // older_r[j] lists the clusters whose first member came before that of j
  logic [NUMBERS-1:0][NUMBERS-1:0] older_r;
  logic [COUNT_W-1:0] open_records_r;
  logic [COUNT_W-1:0] recent_records_r;
  logic [CLUSTERS_W-1:0] open_clusters_r;
  logic [CLUSTERS_W-1:0] recent_clusters_r;
  logic have_col_r;
  logic [COL_W-1:0] last_col_r;

  // Changes of the previous record, which the next one read the tables before
  logic [NUMBERS-1:0] last_absorbed_r;
  logic [NUMBERS-1:0] last_split_r;
  logic [NUMBER_W-1:0] last_number_r;

  // Merge preparation
  logic [MERGE_MAX-1:0][NUMBERS-1:0] rank_r;
  logic [COUNT_W-1:0] joined_sum_r;  // over touched clusters
  logic [COUNT_W-1:0] joined_old_sum_r;
  logic [CLUSTERS_W-1:0] joined_count_r;
  logic [CLUSTERS_W-1:0] joined_recent_count_r;

  function automatic logic [NUMBERS-1:0] oldest_of(input logic [NUMBERS-1:0] members,
                                                   input logic [NUMBERS-1:0][NUMBERS-1:0] older);
    logic [NUMBERS-1:0] oldest;
    for (int j = 0; j < NUMBERS; j++) begin
      oldest[j] = members[j] && ((older[j] & members) == '0);
    end
    return oldest;
  endfunction

  function automatic logic [NUMBER_W-1:0] encode(input logic [NUMBERS-1:0] onehot);
    logic [NUMBER_W-1:0] number;
    number = '0;
    for (int j = 0; j < NUMBERS; j++) begin
      if (onehot[j]) begin
        number = number | NUMBER_W'(j);
      end
    end
    return number;
  endfunction

  function automatic logic [CLUSTERS_W-1:0] ones(input logic [NUMBERS-1:0] mask);
    logic [CLUSTERS_W-1:0] total;
    total = '0;
    for (int j = 0; j < NUMBERS; j++) begin
      total = total + CLUSTERS_W'(mask[j]);
    end
    return total;
  endfunction

  // Balanced adder tree, because a chain of NUMBERS adders is too slow here
  function automatic logic [COUNT_W-1:0] count_sum(input logic [NUMBERS-1:0] mask,
                                                   input logic [NUMBERS-1:0][COUNT_W-1:0] counts);
    logic [2*NUMBERS-1:0][COUNT_W-1:0] node;
    node = '0;
    for (int j = 0; j < NUMBERS; j++) begin
      node[NUMBERS+j] = mask[j] ? counts[j] : '0;
    end
    for (int j = NUMBERS - 1; j > 0; j--) begin
      node[j] = node[2*j] + node[2*j+1];
    end
    return node[1];
  endfunction

  // Touched clusters, corrected for the previous record's update
  logic [NUMBERS-1:0] touch;
  logic touch_split;

  always_comb begin
    touch = i_touch_mask;
    touch_split = i_touch_split;
    if (i_fresh) begin
      touch = i_touch_mask & ~last_absorbed_r & ~last_split_r;
      if ((i_touch_mask & last_absorbed_r) != '0 || i_touch_pending) begin
        touch[last_number_r] = 1'b1;
      end
      touch_split = i_touch_split || ((i_touch_mask & last_split_r) != '0);
    end
  end

  // Normal close
  logic same_col;
  logic next_col;
  logic [NUMBERS-1:0] remaining;
  logic [NUMBERS-1:0] remaining_recent;
  logic [NUMBERS-1:0] normal_close;
  logic [COUNT_W-1:0] records_left;
  logic [COUNT_W-1:0] recent_records_left;
  logic [CLUSTERS_W-1:0] clusters_left;
  logic [CLUSTERS_W-1:0] recent_clusters_left;

  assign same_col = have_col_r && (i_col == last_col_r);
  assign next_col = have_col_r && (i_col == last_col_r + 1'b1);

  always_comb begin
    remaining = '0;
    remaining_recent = '0;
    records_left = '0;
    recent_records_left = '0;
    clusters_left = '0;
    recent_clusters_left = '0;
    if (same_col) begin
      remaining = open_r;
      remaining_recent = open_r & recent_r;
      records_left = open_records_r;
      recent_records_left = recent_records_r;
      clusters_left = open_clusters_r;
      recent_clusters_left = recent_clusters_r;
    end else if (next_col) begin
      remaining = open_r & recent_r;
      records_left = recent_records_r;
      clusters_left = recent_clusters_r;
    end
    normal_close = open_r & ~remaining;
  end

  // Limits
  logic [NUMBERS-1:0] oldest_open;
  logic [NUMBERS-1:0] oldest_recent;
  logic limit;
  logic [NUMBERS-1:0] victim;
  logic [COUNT_W-1:0] victim_count;
  logic victim_recent;
  logic [NUMBERS-1:0] joined;
  logic join_split;

  assign oldest_open = oldest_of(open_r, older_r);
  assign oldest_recent = oldest_of(open_r & recent_r, older_r);
  assign limit = (records_left == COUNT_W'(CLUSTER_OPEN_RECORDS)) ||
      (touch == '0 && clusters_left == CLUSTERS_W'(CLUSTER_OPEN_CLUSTERS));
  assign victim = limit ? (same_col ? oldest_open : oldest_recent) : '0;
  assign victim_recent = (victim & remaining_recent) != '0;
  assign joined = touch & ~victim;
  assign join_split = touch_split || ((touch & victim) != '0) || ((joined & split_r) != '0);

  always_comb begin
    victim_count = '0;
    for (int j = 0; j < NUMBERS; j++) begin
      if (victim[j]) begin
        victim_count = victim_count | count_r[j];
      end
    end
  end

  // Join. At most one cluster is touched unless the merge was prepared.
  logic [NUMBERS-1:0] free;
  logic [NUMBERS-1:0] new_onehot;
  logic joins;
  logic [NUMBERS-1:0] winner;
  logic [NUMBERS-1:0] absorbed;
  logic [NUMBER_W-1:0] number;
  logic [COUNT_W-1:0] single_count;
  logic single_recent;
  logic [COUNT_W-1:0] joined_sum;
  logic [COUNT_W-1:0] joined_old_sum;
  logic [CLUSTERS_W-1:0] joined_count;
  logic [CLUSTERS_W-1:0] joined_recent_count;
  logic victim_touched;

  assign victim_touched = (touch & victim) != '0;

  assign free = ~open_r & ~closed_r;
  assign new_onehot = free & ~(free - 1'b1);
  assign joins = (joined != '0);
  assign winner = i_prepared ? rank_r[0] : joined;
  assign absorbed = i_prepared ? (joined & ~rank_r[0]) : '0;
  assign number = joins ? encode(winner) : encode(new_onehot);
  assign single_recent = (joined & remaining_recent) != '0;

  always_comb begin
    single_count = '0;
    for (int j = 0; j < NUMBERS; j++) begin
      if (joined[j]) begin
        single_count = single_count | count_r[j];
      end
    end
  end

  always_comb begin
    if (i_prepared) begin
      joined_sum = joined_sum_r - (victim_touched ? victim_count : '0);
      joined_old_sum = joined_old_sum_r - ((victim_touched && !victim_recent) ? victim_count : '0);
      joined_count = joined_count_r - CLUSTERS_W'(victim_touched);
      joined_recent_count = joined_recent_count_r - CLUSTERS_W'(victim_touched && victim_recent);
    end else begin
      joined_sum = single_count;
      joined_old_sum = single_recent ? '0 : single_count;
      joined_count = CLUSTERS_W'(joins);
      joined_recent_count = CLUSTERS_W'(single_recent);
    end
  end

  assign o_number = number;
  assign o_absorbed = i_apply ? absorbed : '0;
  assign o_split_closed = i_apply ? victim : '0;

  // List links: every joined cluster's tail points to the head of the next
  // one in age order, and the youngest one's tail to the new record
  always_comb begin
    o_link_valid = '0;
    o_link_entry = '0;
    o_link_next  = '0;
    if (i_apply) begin
      if (i_prepared) begin
        for (int q = 0; q < MERGE_MAX; q++) begin
          o_link_valid[q] = (rank_r[q] != '0);
          o_link_next[q]  = i_entry;
          for (int j = 0; j < NUMBERS; j++) begin
            if (rank_r[q][j]) begin
              o_link_entry[q] = o_link_entry[q] | tail_r[j];
            end
            if (q + 1 < MERGE_MAX && rank_r[(q+1)%MERGE_MAX][j]) begin
              o_link_next[q] = head_r[j];
            end
          end
        end
      end else begin
        o_link_valid[0] = joins;
        o_link_next[0]  = i_entry;
        for (int j = 0; j < NUMBERS; j++) begin
          if (joined[j]) begin
            o_link_entry[0] = o_link_entry[0] | tail_r[j];
          end
        end
      end
    end
  end

  // Merge preparation: each joined cluster's rank is the number of joined
  // clusters older than it. The sums are taken over every touched cluster,
  // and the update stage takes a cluster closed at the limit off them,
  // because the limit decision is too late in the cycle for the adders.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rank_r <= '0;
      joined_sum_r <= '0;
      joined_old_sum_r <= '0;
      joined_count_r <= '0;
      joined_recent_count_r <= '0;
    end else if (i_prepare) begin
      for (int q = 0; q < MERGE_MAX; q++) begin
        for (int j = 0; j < NUMBERS; j++) begin
          rank_r[q][j] <= joined[j] && ones(older_r[j] & joined) == CLUSTERS_W'(q);
        end
      end
      joined_sum_r <= count_sum(touch, count_r);
      joined_old_sum_r <= count_sum(touch & ~remaining_recent, count_r);
      joined_count_r <= ones(touch);
      joined_recent_count_r <= ones(touch & remaining_recent);
    end
  end

  // Close queue, one closed cluster a cycle, lowest number first
  logic [NUMBERS-1:0] close_pick;
  logic [NUMBERS-1:0] dequeued;

  assign close_pick = closed_r & ~(closed_r - 1'b1);
  assign o_close_valid = (closed_r != '0);
  assign dequeued = (o_close_valid && i_close_ready) ? close_pick : '0;

  always_comb begin
    o_close_head  = '0;
    o_close_tail  = '0;
    o_close_count = '0;
    o_close_split = 1'b0;
    for (int j = 0; j < NUMBERS; j++) begin
      if (close_pick[j]) begin
        o_close_head  = o_close_head | head_r[j];
        o_close_tail  = o_close_tail | tail_r[j];
        o_close_count = o_close_count | count_r[j];
        o_close_split = o_close_split | split_r[j];
      end
    end
  end

  assign o_empty = (open_r == '0) && (closed_r == '0);

  // Table update
  logic [NUMBERS-1:0] apply_close;
  logic [NUMBERS-1:0] target;

  assign apply_close = i_close_all ? open_r : (i_apply ? (normal_close | victim) : '0);
  assign target = i_apply ? (joins ? winner : new_onehot) : '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_reset) begin
      open_r   <= '0;
      closed_r <= '0;
    end else begin
      open_r   <= (open_r & ~apply_close & ~o_absorbed) | target;
      closed_r <= (closed_r & ~dequeued) | apply_close;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      recent_r <= '0;
      split_r  <= '0;
      head_r   <= '0;
      tail_r   <= '0;
      count_r  <= '0;
      older_r  <= '0;
    end else if (i_apply) begin
      for (int j = 0; j < NUMBERS; j++) begin
        if (target[j]) begin
          recent_r[j] <= 1'b1;
          tail_r[j]   <= i_entry;
          split_r[j]  <= join_split;
          count_r[j]  <= (joins ? joined_sum : '0) + 1'b1;
        end else if (!same_col) begin
          recent_r[j] <= 1'b0;
        end
        if (victim[j]) begin
          split_r[j] <= 1'b1;
        end
        if (target[j] && !joins) begin
          head_r[j]  <= i_entry;
          older_r[j] <= ~new_onehot;
        end else if (!joins) begin
          older_r[j] <= older_r[j] & ~new_onehot;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_reset || i_close_all) begin
      open_records_r <= '0;
      recent_records_r <= '0;
      open_clusters_r <= '0;
      recent_clusters_r <= '0;
      have_col_r <= 1'b0;
      last_col_r <= '0;
    end else if (i_apply) begin
      open_records_r <= records_left - victim_count + 1'b1;
      recent_records_r <= recent_records_left - (victim_recent ? victim_count : '0) +
          joined_old_sum + 1'b1;
      open_clusters_r <= clusters_left - CLUSTERS_W'(limit) - joined_count + 1'b1;
      recent_clusters_r <= recent_clusters_left - CLUSTERS_W'(victim_recent) -
          joined_recent_count + 1'b1;
      have_col_r <= 1'b1;
      last_col_r <= i_col;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_reset) begin
      last_absorbed_r <= '0;
      last_split_r <= '0;
      last_number_r <= '0;
    end else if (i_apply) begin
      last_absorbed_r <= absorbed;
      last_split_r <= victim;
      last_number_r <= number;
    end
  end

  // Assertions
`ifndef SYNTHESIS
  logic [COUNT_W+CLUSTERS_W-1:0] open_member_sum;
  logic [COUNT_W+CLUSTERS_W-1:0] recent_member_sum;

  always_comb begin
    open_member_sum   = '0;
    recent_member_sum = '0;
    for (int j = 0; j < NUMBERS; j++) begin
      if (open_r[j]) begin
        open_member_sum = open_member_sum + (COUNT_W + CLUSTERS_W)'(count_r[j]);
      end
      if (open_r[j] && recent_r[j]) begin
        recent_member_sum = recent_member_sum + (COUNT_W + CLUSTERS_W)'(count_r[j]);
      end
    end
  end

  a_open_closed_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (open_r & closed_r) == '0);
  a_open_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    open_clusters_r <= CLUSTERS_W'(CLUSTER_OPEN_CLUSTERS)
        && open_records_r <= COUNT_W'(CLUSTER_OPEN_RECORDS));
  a_open_clusters :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) open_clusters_r == ones(open_r));
  a_recent_clusters :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) recent_clusters_r == ones(
      open_r & recent_r
  ));
  a_open_records :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    32'(open_records_r) == 32'(open_member_sum));
  a_recent_records :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    32'(recent_records_r) == 32'(recent_member_sum));
  a_touch_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(i_apply || i_prepare) || (touch & ~open_r) == '0);
  a_free_number :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_apply || joins || free != '0);
  a_merge_prepared :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_apply || i_prepared || ones(
      joined
  ) <= 1);
  a_merge_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_apply || ones(
      joined
  ) <= CLUSTERS_W'(MERGE_MAX));
  a_pending_fresh :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(i_apply && i_touch_pending) || i_fresh);
  a_one_action :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    32'(i_apply) + 32'(i_prepare) + 32'(i_close_all) <= 1);
`endif

endmodule
