// Testbench transactions shared by the BFMs, the lane receiver, the reference
// model and the scoreboard
package sgr_tb_pkg;

  timeunit 1ps; timeprecision 1ps;

  // One hit as the front-end model drove it
  typedef struct {
    int unsigned col;
    int unsigned row;
    int unsigned pixel;
    longint unsigned crossing;
    int unsigned phase;
    int unsigned tot;
    longint unsigned cycle;
    int unsigned code;
    // low in the hit's cycle, and its pulse starts in the next one
    bit late_pulse;
  } tb_hit_t;

  // Reset delay. The logic is in reset in cycle c exactly when i_rst_n was
  // low in cycle c - TB_RESET_DELAY, so it runs from cycle R + TB_RESET_DELAY
  // after a release in cycle R, and an assertion reaches it as late.
  localparam int unsigned TB_RESET_DELAY = 11;

  // Widest fine-time code of the parameter range
  localparam int unsigned TB_FINE_W_MAX = 6;

  // Items that the cluster builder can hold at once, as Leaving the event
  // queue gives them
  localparam int CLUSTER_ITEMS_HELD = 70;

  // Items and event words ahead of a header taken from the event queue, at
  // most
  localparam int QUEUE_ITEMS_AHEAD = 12 + CLUSTER_ITEMS_HELD;
  localparam int QUEUE_WORDS_AHEAD = 11;

  // Frame kinds of the command link
  typedef enum int {
    FR_TRIGGER,
    FR_SYNC,
    FR_NOOP,
    FR_BCR,
    FR_ECR,
    FR_CLEAR,
    FR_WRREG,
    FR_RDREG,
    FR_INJECT,
    FR_GPULSE,
    FR_CONT,
    FR_RAW
  } tb_frame_kind_e;

  // One frame as the command BFM sent it
  typedef struct {
    tb_frame_kind_e kind;
    bit [7:0] first;
    bit [7:0] second;
    bit [3:0] pattern;
    bit [3:0] tag;
    bit bcr_flag;
    bit corrupted;
    longint unsigned crossing;
    longint unsigned decode_cycle;
  } tb_frame_t;

  // One record as the lane receiver decoded it
  typedef struct {
    int unsigned col;
    int unsigned row;
    bit [15:0] hitmap;
    bit [15:0][3:0] phase;
    bit [15:0][3:0] tot;
    bit [15:0][TB_FINE_W_MAX-1:0] code;
  } tb_record_t;

  // A cluster of a received event: its members are the event's records
  // first to first + size - 1, in the order they arrived. In a plain-format
  // event every record is a cluster of its own, with split clear.
  typedef struct {
    int unsigned first;
    int unsigned size;
    bit split;
  } tb_cluster_t;

  // One event as the lane receiver decoded it
  typedef struct {
    bit [31:0] count;
    bit [5:0] tag;
    bit fine;
    bit [5:0] event_num;
    bit dropped;
    bit overflow;
    bit truncated;
    bit internal;
    bit lost;
    bit incomplete;
    int unsigned record_count;
    // Format bit at the start of the data words, known once it arrived
    bit format_known;
    bit clustered;
    tb_record_t records[$];
    tb_cluster_t clusters[$];
    // Later members coded by escape, with the full column and row
    int unsigned escapes;
    // Receive cycle of the last event word, not late, that was filled before
    // the event builder took this event's header, by the bound on the items
    // ahead of it
    bit take_floor_known;
    longint unsigned take_floor_cycle;
    longint unsigned header_cycle;
    int unsigned data_words;
    // Port cycle of the last byte and lane of the header's frame, and of the
    // tenth event word before it when there is one
    bit fill_known;
    longint unsigned header_port_cycle;
    int unsigned header_lane;
    bit tenth_known;
    longint unsigned tenth_port_cycle;
    int unsigned tenth_lane;
    // Cycle in which the header entered the framer, where the testbench can see it
    bit framer_known;
    longint unsigned framer_cycle;
  } tb_event_t;

  // A header word as it entered the framer
  typedef struct {
    longint unsigned cycle;
    bit [63:0] word;
  } tb_framer_entry_t;

  // One service frame as the lane receiver decoded it. The lane and the
  // lane frame slot are known once the receiver has seen slot 0 after reset.
  typedef struct {
    bit is_reply;
    bit [4:0] addr;
    bit [15:0] value;
    longint unsigned cycle;
    int unsigned lane;
    longint unsigned slot;
    bit slot_known;
  } tb_service_t;

  // An idle frame of an active lane in the logical stream
  typedef struct {
    int unsigned lane;
    longint unsigned slot;
    bit slot_known;
    longint unsigned cycle;
  } tb_idle_frame_t;

  // ==== Link side: command symbols ====

  // Command link symbol table, indexed by value
  localparam bit [7:0] TB_SYMBOLS[32] = '{
    8'h2B, 8'h2D, 8'h33, 8'h35, 8'h36, 8'h4B, 8'h4D, 8'h53,
    8'h56, 8'h59, 8'h5A, 8'h65, 8'h66, 8'h69, 8'h6A, 8'h6C,
    8'h93, 8'h95, 8'h96, 8'h99, 8'h9A, 8'hA5, 8'hA6, 8'hA9,
    8'hAC, 8'hB2, 8'hB4, 8'hC9, 8'hCA, 8'hCC, 8'hD2, 8'hD4
  };

  function automatic bit [7:0] tb_symbol(input int unsigned value);
    /*verilator no_inline_task*/
    return TB_SYMBOLS[value%32];
  endfunction

  // Decoded value of a symbol byte, or -1 when it is not in the table
  function automatic int tb_symbol_value(input bit [7:0] symbol);
    /*verilator no_inline_task*/
    for (int value = 0; value < 32; value++) begin
      if (TB_SYMBOLS[value] == symbol) begin
        return value;
      end
    end
    return -1;
  endfunction

  // One output-link frame as it leaves a lane, before scrambling
  typedef struct {
    bit [1:0] sync;
    bit [63:0] payload;
  } tb_link_frame_t;

  // ==== End of link side ====

endpackage
