// Triple-redundant register. The three copies are voted bit by bit, and a copy
// that disagrees with the vote is rewritten with it at the next edge. Every
// cycle with a disagreeing copy raises o_correct, and a write in that cycle
// takes precedence over the rewrite.
(* keep_hierarchy *)
module sgr_tmr_reg #(
    parameter int unsigned WIDTH = 16,
    parameter logic [WIDTH-1:0] RESET_VALUE = '0
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic             i_wr,
    input  logic [WIDTH-1:0] i_data,
    output logic [WIDTH-1:0] o_data,
    output logic             o_correct
);

  // Synthesis would merge the three identical copies, so the copies and
  // their processes both carry keep (the slang frontend puts the attribute of
  // a process on its flops)
  (* keep *) logic [WIDTH-1:0] copy0_r;
  (* keep *) logic [WIDTH-1:0] copy1_r;
  (* keep *) logic [WIDTH-1:0] copy2_r;

  logic [WIDTH-1:0] vote;
  logic disagree;
  logic [WIDTH-1:0] copy_nxt;

  // Majority vote
  assign vote = (copy0_r & copy1_r) | (copy0_r & copy2_r) | (copy1_r & copy2_r);
  assign disagree = (copy0_r != vote) || (copy1_r != vote) || (copy2_r != vote);
  assign copy_nxt = i_wr ? i_data : vote;

  (* keep *)
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      copy0_r <= RESET_VALUE;
    end else if (i_wr || disagree) begin
      copy0_r <= copy_nxt;
    end
  end

  (* keep *)
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      copy1_r <= RESET_VALUE;
    end else if (i_wr || disagree) begin
      copy1_r <= copy_nxt;
    end
  end

  (* keep *)
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      copy2_r <= RESET_VALUE;
    end else if (i_wr || disagree) begin
      copy2_r <= copy_nxt;
    end
  end

  assign o_data = vote;
  assign o_correct = disagree;

  // Assertions
`ifndef SYNTHESIS
  a_scrubbed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    disagree |=> (copy0_r == copy1_r) && (copy1_r == copy2_r));
  a_write_wins :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wr |=> copy0_r == $past(i_data));
  a_vote_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_wr && disagree |=> copy0_r == $past(
      vote
  ));
`endif

endmodule
