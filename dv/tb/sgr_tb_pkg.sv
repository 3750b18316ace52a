// Testbench transactions shared by the BFMs, the lane receiver, the reference
// model and the scoreboard
package sgr_tb_pkg;

  // One hit as the front-end model drove it
  typedef struct {
    int unsigned col;
    int unsigned row;
    int unsigned pixel;
    longint unsigned crossing;
    int unsigned phase;
    int unsigned tot;
    longint unsigned cycle;
  } tb_hit_t;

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
  } tb_record_t;

  // One event as the lane receiver decoded it
  typedef struct {
    bit [31:0] count;
    bit [5:0] tag;
    bit [6:0] event_num;
    bit dropped;
    bit overflow;
    bit truncated;
    bit internal;
    bit lost;
    bit incomplete;
    int unsigned record_count;
    tb_record_t records[$];
    longint unsigned header_cycle;
  } tb_event_t;

  // One service frame as the lane receiver decoded it
  typedef struct {
    bit is_reply;
    bit [4:0] addr;
    bit [15:0] value;
    longint unsigned cycle;
  } tb_service_t;

endpackage
