// Shared state between the column testbench and its region stubs
/* verilator lint_off UNUSEDSIGNAL */
package tb_column_pkg;
  import sgr_pkg::*;

  localparam int unsigned HISTORY_DEPTH = 16;

  // Cycle number of the current clock edge, written by the testbench
  longint unsigned cycle;

  // Matrix control input of each cycle, indexed by cycle modulo the depth,
  // with every entry cleared while the matrix's flops are in reset
  matrix_ctrl_t ctrl_history[HISTORY_DEPTH];

  // Matrix reset input of each cycle, indexed the same way
  logic reset_history[HISTORY_DEPTH];

  // Cycles from a change of read slot or head to a settled o_req in the stub
  int unsigned req_delay = 2;

  // Scripted region contents, keyed by column, row and stamp
  region_record_t script_record[int unsigned];
  logic [REGION_PIXELS-1:0][FINE_W_MAX-1:0] script_fine[int unsigned];
  logic [HITOR_LINES:0] script_pulse[int unsigned];

  int unsigned stub_errors;

  function automatic int unsigned region_key(input int unsigned column, input int unsigned row,
                                             input int unsigned stamp);
    return (column << 20) | (row << 10) | (stamp & 32'h3ff);
  endfunction

  // Identity code that the testbench drives on every stub's discriminator inputs
  function automatic logic [REGION_PIXELS-1:0] identity(input int unsigned column,
                                                        input int unsigned row);
    return {2'b10, 7'(column), 7'(row)};
  endfunction

  // Fine code that the testbench drives on pixel p of a stub's TDC inputs
  function automatic logic [FINE_W_MAX-1:0] identity_code(input int unsigned column,
                                                     input int unsigned row,
                                                     input int unsigned pixel);
    return FINE_W_MAX'(column * 5 + row * 3 + pixel * 7 + 1);
  endfunction

endpackage
