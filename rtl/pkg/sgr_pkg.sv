// Suttungr-ROC shared constants, types and unit interfaces
package sgr_pkg;

  // Each unit uses its own share of the shared constants
  /* verilator lint_off UNUSEDPARAM */

  // Crossing timing
  localparam int unsigned PHASES = 9;
  localparam int unsigned PHASE_W = 4;
  localparam int unsigned BX_W = 32;
  localparam int unsigned STAMP_W = 10;
  localparam int unsigned TOT_W = 4;
  localparam int unsigned TOT_MAX = 15;
  localparam int unsigned DISC_SYNC_STAGES = 2;
  localparam int unsigned FINE_W_MAX = 6;

  // Region geometry
  localparam int unsigned REGION_PIXELS = 16;
  localparam int unsigned COL_W = 7;
  localparam int unsigned ROW_W = 7;
  localparam int unsigned HITOR_LINES = 4;
  localparam int unsigned HITOR_GROUP_W = 2;
  localparam int unsigned SELFTRIG_TABLE_W = 2 ** HITOR_LINES;
  localparam int unsigned PIXCFG_REGION_BITS = 34;

  // Matrix pipeline, in core cycles from the matrix control input
  localparam int unsigned FANOUT_DELAY = 8;
  localparam int unsigned MATCH_COUNT_DELAY = 20;
  localparam int unsigned PIXCFG_READ_PERIOD = 32;

  // Reset distribution, in register stages after the synchronizer. The
  // regions take the reset one stage behind the control bundle's launch.
  localparam int unsigned RESET_DELAY = FANOUT_DELAY + 1;

  // Trigger path
  localparam int unsigned SLOTS = 32;
  localparam int unsigned SLOT_W = 5;
  localparam int unsigned SLOT_PTR_W = 6;
  localparam int unsigned TRIGGER_POSITIONS = 4;
  localparam int unsigned FRAME_TAG_W = 4;
  localparam int unsigned TAG_W = 6;
  localparam int unsigned EVENT_NUM_W = 6;
  localparam int unsigned EVENT_QUEUE_DEPTH = 64;
  localparam int unsigned MIN_LATENCY = 32;
  // Largest MAX_LATENCY, held by every latency port and register
  localparam int unsigned LATENCY_LIMIT = 511;
  localparam int unsigned LATENCY_W = $clog2(LATENCY_LIMIT + 1);
  localparam int unsigned DEFAULT_LATENCY = 400;
  localparam int unsigned D_EXP = 8;
  localparam int unsigned CLEAR_CROSSINGS = 16;
  localparam int unsigned SWEEP_PER_CROSSING = 8;
  localparam int unsigned EXPIRE_SLACK = 16;

  // Readout path
  localparam int unsigned COL_FIFO_DEPTH = 16;
  localparam int unsigned MAX_RECORDS = 1024;
  localparam int unsigned RECORD_COUNT_W = 11;
  localparam int unsigned COL_COUNT_W = 7;
  localparam int unsigned EVENT_COUNT_W = 13;
  localparam int unsigned WORD_W = 64;
  localparam int unsigned REPLY_FIFO_DEPTH = 8;
  localparam int unsigned FRAMES_PER_GEARBOX = 4;
  localparam int unsigned GEARBOX_CYCLES = 33;
  localparam int unsigned ALIGN_INTERVAL = 256;

  // Cluster building
  localparam int unsigned CLUSTER_OPEN_RECORDS = 32;
  localparam int unsigned CLUSTER_OPEN_CLUSTERS = 16;
  localparam int unsigned CLUSTER_STORE_DEPTH = 64;

  // Registers
  localparam int unsigned REG_ADDR_W = 5;
  localparam int unsigned REG_DATA_W = 16;
  localparam int unsigned COUNTER_W = 16;
  localparam logic [15:0] CHIP_ID = 16'h5347;

  typedef logic [PHASE_W-1:0] phase_t;
  typedef logic [BX_W-1:0] bx_t;
  typedef logic [STAMP_W-1:0] stamp_t;
  typedef logic [LATENCY_W-1:0] latency_t;
  typedef logic [TOT_W-1:0] tot_t;
  typedef logic [SLOT_W-1:0] slot_t;
  typedef logic [SLOT_PTR_W-1:0] slot_ptr_t;
  typedef logic [REG_ADDR_W-1:0] reg_addr_t;
  typedef logic [REG_DATA_W-1:0] reg_data_t;
  typedef logic [REGION_PIXELS-1:0] hitmap_t;

  // Command link symbol values (5-bit decoded symbol of the first symbol)
  typedef enum logic [4:0] {
    SYM_NOOP = 5'd0,
    SYM_SYNC = 5'd16,
    SYM_BCR = 5'd17,
    SYM_ECR = 5'd18,
    SYM_CLEAR = 5'd19,
    SYM_WRREG = 5'd20,
    SYM_RDREG = 5'd21,
    SYM_INJECT = 5'd22,
    SYM_GPULSE = 5'd23,
    SYM_CONT0 = 5'd24,
    SYM_CONT1 = 5'd25,
    SYM_CONT2 = 5'd26,
    SYM_CONT3 = 5'd27,
    SYM_SYNC_SECOND = 5'd31
  } symbol_e;

  localparam int unsigned SYNC_FRAMES_TO_LOCK = 32;
  localparam int unsigned BAD_FRAMES_TO_UNLOCK = 8;

  // Global pulse targets (second symbol of the global pulse frame)
  localparam int unsigned GPULSE_CLEAR_COUNTERS = 0;
  localparam int unsigned GPULSE_CLEAR_STATUS = 1;
  localparam int unsigned GPULSE_PIXCFG_LOAD = 2;
  localparam int unsigned GPULSE_PIXCFG_CAPTURE = 3;
  localparam int unsigned GPULSE_TARGETS_W = 5;

  // Register map
  typedef enum logic [REG_ADDR_W-1:0] {
    REG_CHIP_ID = 5'h00,
    REG_LATENCY = 5'h01,
    REG_CTRL = 5'h02,
    REG_SERVICE_RATIO = 5'h03,
    REG_INJ_CONF = 5'h04,
    REG_SELFTRIG = 5'h05,
    REG_PIXCFG_CTRL = 5'h06,
    REG_PIXCFG_DATA = 5'h07,
    REG_STATUS = 5'h08,
    REG_CNT_TRIGGERS = 5'h10,
    REG_CNT_DROPPED = 5'h11,
    REG_CNT_LOST = 5'h12,
    REG_CNT_INCOMPLETE = 5'h13,
    REG_CNT_LOST_RECORDS = 5'h14,
    REG_CNT_TRUNCATED = 5'h15,
    REG_CNT_CMD_ERRORS = 5'h16,
    REG_CNT_LOCK_LOSSES = 5'h17,
    REG_CNT_TMR_CORRECTIONS = 5'h18,
    REG_CNT_STROBE_ERRORS = 5'h19,
    REG_CNT_LATENCY_REJECTS = 5'h1A,
    REG_CNT_INTERNAL_ERRORS = 5'h1B,
    REG_CNT_REPLY_DROPS = 5'h1C
  } reg_addr_e;

  localparam int unsigned N_COUNTERS = 13;
  localparam int unsigned COUNTER_BASE = 16;

  // Counter indices (address minus COUNTER_BASE)
  typedef enum int unsigned {
    CNT_TRIGGERS = 0,
    CNT_DROPPED = 1,
    CNT_LOST = 2,
    CNT_INCOMPLETE = 3,
    CNT_LOST_RECORDS = 4,
    CNT_TRUNCATED = 5,
    CNT_CMD_ERRORS = 6,
    CNT_LOCK_LOSSES = 7,
    CNT_TMR_CORRECTIONS = 8,
    CNT_STROBE_ERRORS = 9,
    CNT_LATENCY_REJECTS = 10,
    CNT_INTERNAL_ERRORS = 11,
    CNT_REPLY_DROPS = 12
  } counter_e;

  // CTRL register fields
  typedef struct packed {
    logic [8:0] reserved;
    logic cluster_enable;
    logic fine_enable;
    logic selftrig_enable;
    logic autotrig_enable;
    logic prbs_enable;
    logic [1:0] active_lanes_m1;
  } ctrl_reg_t;

  // INJ_CONF register fields
  typedef struct packed {
    logic [3:0] phase;
    logic [3:0] reserved;
    logic [7:0] delay;
  } inj_conf_t;

  // PIXCFG_CTRL register fields
  typedef struct packed {
    logic [7:0] reserved;
    logic all_columns;
    logic [COL_W-1:0] column;
  } pixcfg_ctrl_t;

  // Event header flags, in header bit order (flag 5 is header bit 16)
  typedef struct packed {
    logic dropped;
    logic overflow;
    logic truncated;
    logic internal;
    logic lost;
    logic incomplete;
  } flags_t;

  // Event header control word
  typedef struct packed {
    logic [1:0] ctrl_type;
    bx_t count;
    logic [TAG_W-1:0] tag;
    logic fine;
    logic [EVENT_NUM_W-1:0] event_num;
    flags_t flags;
    logic [RECORD_COUNT_W-1:0] record_count;
  } header_t;

  // Control word types (bits 63:62 of a control frame payload)
  localparam logic [1:0] CTRL_IDLE = 2'b00;
  localparam logic [1:0] CTRL_HEADER = 2'b01;
  localparam logic [1:0] CTRL_SERVICE = 2'b10;
  localparam logic [1:0] CTRL_ALIGN = 2'b11;

  // 2-bit frame sync headers
  localparam logic [1:0] SYNC_DATA = 2'b01;
  localparam logic [1:0] SYNC_CTRL = 2'b10;

  // Crossing timing from sgr_timing, describing the port cycle before
  typedef struct packed {
    logic running;
    logic bx_start;
    phase_t phase;
    bx_t bx;
  } timing_t;

  // Decoder to TTC, one per frame period while locked
  typedef struct packed {
    bx_t bx;
    logic [TRIGGER_POSITIONS-1:0] trig_pattern;
    logic [FRAME_TAG_W-1:0] trig_tag;
    logic bcr;
    logic ecr;
    logic clear;
    logic inject;
  } frame_cmd_t;

  // Decoder to configuration
  typedef struct packed {
    logic wr_valid;
    logic rd_valid;
    reg_addr_t addr;
    reg_data_t data;
  } reg_cmd_t;

  // Broadcast bus item
  typedef enum logic [1:0] {
    BCAST_IDLE = 2'd0,
    BCAST_TRIGGER = 2'd1,
    BCAST_EXPIRE = 2'd2
  } bcast_kind_e;

  typedef struct packed {
    bcast_kind_e kind;
    stamp_t stamp;
    slot_t slot;
  } bcast_t;

  // Everything that travels the matrix fan-out, as driven at the matrix input
  typedef struct packed {
    logic bx_start;
    stamp_t stamp;
    bcast_t bcast;
    logic inject;
    logic clear;
    logic cfg_shift;
    logic cfg_recirculate;
    logic cfg_din;
    logic cfg_load;
    logic cfg_capture;
    logic cfg_all;
    logic [COL_W-1:0] cfg_col;
  } matrix_ctrl_t;

  // Record as a region holds it
  typedef struct packed {
    hitmap_t hitmap;
    logic [REGION_PIXELS-1:0][PHASE_W-1:0] phase;
    logic [REGION_PIXELS-1:0][TOT_W-1:0] tot;
  } region_record_t;

  // Record as it leaves a column readout
  typedef struct packed {
    slot_t slot;
    logic [COL_W-1:0] col;
    logic [ROW_W-1:0] row;
    region_record_t data;
  } col_record_t;

  // Per-crossing summary of the whole matrix
  typedef struct packed {
    stamp_t stamp;
    logic [EVENT_COUNT_W-1:0] overflows;
    logic [HITOR_LINES-1:0] hitor;
  } matrix_summary_t;

  // Event queue entry, TTC to event builder
  typedef struct packed {
    bx_t count;
    logic [TAG_W-1:0] tag;
    logic [EVENT_NUM_W-1:0] event_num;
    flags_t flags;
    logic has_slot;
    slot_t slot;
  } event_entry_t;

  // Trigger control: one frame period of triggers, intake to decision stage
  typedef struct packed {
    logic [TRIGGER_POSITIONS-1:0] pending;
    logic [TRIGGER_POSITIONS-1:0] external;
    logic [TRIGGER_POSITIONS-1:0] internal;
    logic [TRIGGER_POSITIONS-1:0] older;
    logic [TRIGGER_POSITIONS-1:0] overflow;
    logic ecr;
    logic [FRAME_TAG_W-1:0] tag;
    bx_t bx;
    bx_t [TRIGGER_POSITIONS-1:0] count;
    stamp_t [TRIGGER_POSITIONS-1:0] stamp;
  } trigger_group_t;

  // Later of two crossings, modulo 2^32
  function automatic bx_t later_of(input bx_t current, input bx_t candidate);
    bx_t diff;
    diff = candidate - current;
    return diff[BX_W-1] ? current : candidate;
  endfunction

  function automatic logic is_older(input bx_t crossing, input bx_t reference);
    bx_t diff;
    diff = crossing - reference;
    return diff[BX_W-1];
  endfunction

  // Event builder to hit encoder
  typedef enum logic [1:0] {
    ENC_HEADER = 2'd0,
    ENC_RECORD = 2'd1,
    ENC_END = 2'd2
  } enc_kind_e;

  // cluster is the event's record format, valid with a header item
  typedef struct packed {
    enc_kind_e kind;
    logic cluster;
    header_t header;
    col_record_t record;
  } enc_item_t;

  // Cluster builder to hit encoder, valid with a record item of a cluster-format event
  typedef struct packed {
    logic first;
    logic last;
    logic split;
  } cluster_mark_t;

  // Hit encoder to framer
  typedef struct packed {
    logic control;
    logic [WORD_W-1:0] word;
  } link_word_t;

  // Register read reply, configuration to framer
  typedef struct packed {
    reg_addr_t addr;
    reg_data_t data;
  } reply_t;

  // Service word layout helpers
  function automatic logic [WORD_W-1:0] service_word(input logic is_reply, input reg_addr_t addr,
                                                     input reg_data_t data);
    return {CTRL_SERVICE, is_reply, 36'd0, addr, 4'd0, data};
  endfunction

  /* verilator lint_on UNUSEDPARAM */

endpackage
