// Behavioural region for the column testbench. It reads its column and row
// from the identity code on i_disc, matches triggers against the records that
// the testbench scripted, and keeps the region's port timing.
/* verilator lint_off BLKSEQ */
/* verilator lint_off DECLFILENAME */
/* verilator lint_off UNUSEDPARAM */
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */
module sgr_region
  import sgr_pkg::*;
  import tb_column_pkg::*;
#(
  parameter int unsigned BUFFER_DEPTH = 12,
  parameter int unsigned MAX_LATENCY  = 511,
  parameter int unsigned FINE_W       = 4
) (
  input  logic                     i_clk,
  input  logic                     i_rst_n,
  input  matrix_ctrl_t             i_ctrl,
  input  logic [REGION_PIXELS-1:0] i_disc,
  input  hitmap_t                  i_tdc_hit,
  input  logic [REGION_PIXELS-1:0][FINE_W-1:0] i_tdc_code,
  output logic [REGION_PIXELS-1:0] o_inject,
  input  slot_t                    i_read_slot,
  output logic                     o_req,
  input  logic                     i_grant,
  output logic                     o_record_valid,
  output logic [REGION_PIXELS-1:0][PHASE_W-1:0] o_record_phase,
  output logic [REGION_PIXELS-1:0][TOT_W-1:0]   o_record_tot,
  output logic [REGION_PIXELS-1:0][FINE_W-1:0]  o_record_fine,
  output logic                     o_match,
  output logic                     o_overflow,
  output logic [HITOR_LINES-1:0]   o_hitor,
  input  logic                     i_cfg_din,
  output logic                     o_cfg_dout
);

  typedef struct {
    slot_t          slot;
    region_record_t data;
    logic [REGION_PIXELS-1:0][FINE_W_MAX-1:0] fine;
  } entry_t;

  // Never below one bit, so that a FINE_W 0 build stops on the column's range
  // check alone
  localparam int unsigned FINE_CAST_W = (FINE_W > 0) ? FINE_W : 1;

  entry_t matched_q[$];
  logic [7:0] req_pipe;
  logic [PIXCFG_REGION_BITS-1:0] chain;
  int unsigned column;
  int unsigned row;
  matrix_ctrl_t expected;
  logic expected_shift;
  logic head_requests;
  logic read_valid;
  logic [REGION_PIXELS-1:0][PHASE_W-1:0] read_phase;
  logic [REGION_PIXELS-1:0][TOT_W-1:0] read_tot;
  logic [REGION_PIXELS-1:0][FINE_W-1:0] read_fine;

  assign column = int'(i_disc[13:7]);
  assign row = int'(i_disc[6:0]);
  assign o_inject = ~i_disc;
  assign o_cfg_dout = chain[PIXCFG_REGION_BITS-1];
  assign o_req = req_pipe[req_delay-1];

  always @(posedge i_clk) begin
    // Reset depth
    if (cycle >= FANOUT_DELAY && i_rst_n !== reset_history[(cycle - FANOUT_DELAY) % HISTORY_DEPTH]) begin
      $error("stub col %0d row %0d: reset not %0d cycles behind the matrix input at cycle %0d",
             column, row, FANOUT_DELAY, cycle);
      stub_errors++;
    end

    // Before the first reset has passed the column's stages the port may
    // read high, so the stub holds itself in reset until then
    if (!i_rst_n || cycle < FANOUT_DELAY) begin
      matched_q.delete();
      req_pipe <= '0;
      read_valid <= 1'b0;
      read_phase <= '0;
      read_tot <= '0;
      read_fine <= '0;
      o_record_valid <= 1'b0;
      o_record_phase <= '0;
      o_record_tot <= '0;
      o_record_fine <= '0;
      o_match <= 1'b0;
      o_overflow <= 1'b0;
      o_hitor <= '0;
      chain <= '0;
    end else begin
      // Fan-out timing
      expected = ctrl_history[(cycle - FANOUT_DELAY) % HISTORY_DEPTH];
      expected_shift = expected.cfg_shift && (expected.cfg_all || int'(expected.cfg_col) == column);
      if (i_disc[15:14] != 2'b10) begin
        $error("stub: bad identity code %h at cycle %0d", i_disc, cycle);
        stub_errors++;
      end
      if (i_tdc_hit !== ~identity(column, row)) begin
        $error("stub col %0d row %0d: i_tdc_hit %h is not its own slice at cycle %0d", column, row,
               i_tdc_hit, cycle);
        stub_errors++;
      end
      for (int unsigned pixel = 0; pixel < REGION_PIXELS; pixel++) begin
        if (i_tdc_code[pixel] !== FINE_CAST_W'(identity_code(column, row, pixel))) begin
          $error("stub col %0d row %0d: i_tdc_code of pixel %0d is %h, expected %h at cycle %0d",
                 column, row, pixel, i_tdc_code[pixel],
                 FINE_CAST_W'(identity_code(column, row, pixel)), cycle);
          stub_errors++;
        end
      end
      if (i_ctrl.cfg_shift != expected_shift) begin
        $error("stub col %0d row %0d: cfg_shift %b, expected %b at cycle %0d", column, row,
               i_ctrl.cfg_shift, expected_shift, cycle);
        stub_errors++;
      end
      if ({i_ctrl.bx_start, i_ctrl.stamp, i_ctrl.bcast, i_ctrl.inject, i_ctrl.clear,
           i_ctrl.cfg_recirculate, i_ctrl.cfg_load, i_ctrl.cfg_capture}
          != {expected.bx_start, expected.stamp, expected.bcast, expected.inject, expected.clear,
              expected.cfg_recirculate, expected.cfg_load, expected.cfg_capture}) begin
        $error("stub col %0d row %0d: control bundle not %0d cycles behind the matrix input at cycle %0d",
               column, row, FANOUT_DELAY, cycle);
        stub_errors++;
      end

      // Request, settled req_delay cycles after the head or read slot changes
      head_requests = (matched_q.size() != 0) && (matched_q[0].slot == i_read_slot);
      req_pipe <= {req_pipe[6:0], head_requests};

      o_match <= 1'b0;
      // The entry is read in the cycle after the grant and leaves from the
      // output register one cycle later. Record lines carry noise outside the
      // record cycle.
      read_valid <= 1'b0;
      read_phase <= {$urandom(), $urandom()};
      read_tot <= {$urandom(), $urandom()};
      for (int unsigned pixel = 0; pixel < REGION_PIXELS; pixel++) begin
        read_fine[pixel] <= FINE_CAST_W'($urandom());
      end
      o_record_valid <= read_valid;
      o_record_phase <= read_phase;
      o_record_tot <= read_tot;
      o_record_fine <= read_fine;
      o_overflow <= 1'b0;
      o_hitor <= '0;

      if (i_ctrl.cfg_shift) begin
        chain <= {chain[PIXCFG_REGION_BITS-2:0], i_cfg_din};
      end

      if (i_ctrl.clear) begin
        matched_q.delete();
      end else begin
        // Grant pops the head
        if (i_grant) begin
          if (!o_req || !head_requests) begin
            $error("stub col %0d row %0d: grant without a record of read slot %0d at cycle %0d",
                   column, row, i_read_slot, cycle);
            stub_errors++;
          end
          if (matched_q.size() != 0) begin
            read_valid <= 1'b1;
            // A pixel without a hit gets a phase code from PHASES up and a
            // random ToT and fine code, which the column must turn into zeros
            for (int unsigned pixel = 0; pixel < REGION_PIXELS; pixel++) begin
              if (matched_q[0].data.hitmap[pixel]) begin
                read_phase[pixel] <= matched_q[0].data.phase[pixel];
                read_tot[pixel] <= matched_q[0].data.tot[pixel];
                read_fine[pixel] <= FINE_CAST_W'(matched_q[0].fine[pixel]);
              end else begin
                read_phase[pixel] <= PHASE_W'($urandom_range(15, PHASES));
                read_tot[pixel] <= TOT_W'($urandom());
                read_fine[pixel] <= FINE_CAST_W'($urandom());
              end
            end
            void'(matched_q.pop_front());
          end
        end

        // Trigger match
        if (i_ctrl.bcast.kind == BCAST_TRIGGER) begin
          if (script_record.exists(region_key(column, row, int'(i_ctrl.bcast.stamp)))) begin
            matched_q.push_back('{slot: i_ctrl.bcast.slot,
                                  data: script_record[region_key(column, row, int'(i_ctrl.bcast.stamp))],
                                  fine: script_fine[region_key(column, row, int'(i_ctrl.bcast.stamp))]});
            script_record.delete(region_key(column, row, int'(i_ctrl.bcast.stamp)));
            script_fine.delete(region_key(column, row, int'(i_ctrl.bcast.stamp)));
            o_match <= 1'b1;
          end
        end

        // Overflow and hit-OR, one cycle after the closing marker
        if (i_ctrl.bx_start
            && script_pulse.exists(region_key(column, row, int'(stamp_t'(i_ctrl.stamp - 1'b1))))) begin
          {o_overflow, o_hitor} <= script_pulse[region_key(column, row, int'(stamp_t'(i_ctrl.stamp - 1'b1)))];
          script_pulse.delete(region_key(column, row, int'(stamp_t'(i_ctrl.stamp - 1'b1))));
        end
      end
    end
  end

endmodule
