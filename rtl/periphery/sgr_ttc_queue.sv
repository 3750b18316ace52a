// Event queue from the trigger table to the event builder. It is a flop FIFO
// like sgr_fifo with one addition: a lost trigger sets the lost flag of the
// newest entry, so the flag travels with the event that precedes the loss.
module sgr_ttc_queue
  import sgr_pkg::*;
#(
    parameter int unsigned DEPTH = EVENT_QUEUE_DEPTH
) (
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    input  logic                           i_push,
    input  event_entry_t                   i_entry,
    input  logic                           i_mark_lost,
    output logic                           o_valid,
    output event_entry_t                   o_entry,
    input  logic                           i_ready,
    output logic         [$clog2(DEPTH):0] o_count,
    output logic                           o_full
);

  localparam int unsigned PTR_W = $clog2(DEPTH);

  event_entry_t [DEPTH-1:0] mem_r;
  logic [DEPTH-1:0] lost_r;
  logic [PTR_W-1:0] wr_ptr_r;
  logic [PTR_W-1:0] rd_ptr_r;
  logic [PTR_W:0] count_r;
  logic [PTR_W-1:0] newest_ptr;
  logic pop;

  assign o_full = (count_r == (PTR_W + 1)'(DEPTH));
  assign o_valid = (count_r != '0);
  assign o_count = count_r;
  assign pop = o_valid && i_ready;
  assign newest_ptr = wr_ptr_r - 1'b1;

  always_comb begin
    o_entry = mem_r[rd_ptr_r];
    o_entry.flags.lost = mem_r[rd_ptr_r].flags.lost || lost_r[rd_ptr_r];
  end

  // Storage
  always_ff @(posedge i_clk) begin
    if (i_push && !o_full) begin
      mem_r[wr_ptr_r] <= i_entry;
    end
  end

  // Pointers and lost flags
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r <= '0;
      rd_ptr_r <= '0;
      count_r  <= '0;
      lost_r   <= '0;
    end else begin
      if (i_mark_lost && o_valid) begin
        lost_r[newest_ptr] <= 1'b1;
      end
      if (i_push && !o_full) begin
        lost_r[wr_ptr_r] <= 1'b0;
        wr_ptr_r <= wr_ptr_r + 1'b1;
      end
      if (pop) begin
        rd_ptr_r <= rd_ptr_r + 1'b1;
      end
      case ({
        i_push && !o_full, pop
      })
        2'b10:   count_r <= count_r + 1'b1;
        2'b01:   count_r <= count_r - 1'b1;
        default: count_r <= count_r;
      endcase
    end
  end

  // Assertions
`ifndef SYNTHESIS
  a_no_push_when_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_push || !o_full);
  a_count_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r <= (PTR_W + 1)'(DEPTH));
  a_lost_on_queued :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_mark_lost || (o_valid && !i_push));
`endif

endmodule
