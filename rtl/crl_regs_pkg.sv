// Register map of the APB block, shared by its decode, configuration and status modules
package crl_regs_pkg;

  localparam int unsigned COUNT_W = 32;
  localparam int unsigned WEIGHT_W = 4;
  localparam int unsigned ERROR_W = 2;
  localparam int unsigned IRQ_W = ERROR_W + 1;

  // Address map
  localparam logic [2:0] REGION_GLOBAL = 3'd0;
  localparam logic [2:0] REGION_PART_CONFIG = 3'd1;
  localparam logic [2:0] REGION_PART_STAT = 3'd2;
  localparam logic [2:0] REGION_FEEDBACK = 3'd3;

  localparam logic [5:0] GLOBAL_ID = 6'h00;
  localparam logic [5:0] GLOBAL_VERSION = 6'h01;
  localparam logic [5:0] GLOBAL_BUILD = 6'h02;
  localparam logic [5:0] GLOBAL_STATUS = 6'h03;
  localparam logic [5:0] GLOBAL_STASH = 6'h04;
  localparam logic [5:0] GLOBAL_JOIN = 6'h05;
  localparam logic [5:0] GLOBAL_IRQ_ENABLE = 6'h06;
  localparam logic [5:0] GLOBAL_COUNTER_CLEAR = 6'h07;
  localparam logic [5:0] GLOBAL_ERROR = 6'h08;
  localparam logic [5:0] GLOBAL_ERROR_ADDR_LO = 6'h09;
  localparam logic [5:0] GLOBAL_ERROR_ADDR_HI = 6'h0a;
  localparam logic [5:0] GLOBAL_PIPE_REPLAYS = 6'h0b;

  // Maintenance block at 0x100
  localparam logic [5:0] MAINT_CMD = 6'h00;
  localparam logic [5:0] MAINT_TARGET = 6'h01;
  localparam logic [5:0] MAINT_STATUS = 6'h02;
  localparam logic [5:0] MAINT_VISITS = 6'h03;

  localparam int unsigned TARGET_WAY_LSB = 16;
  localparam int unsigned TARGET_PART_LSB = 24;
  localparam int unsigned CMD_SCOPE_LSB = 4;
  localparam logic [1:0] SCOPE_RESERVED = 2'd3;

  localparam logic [2:0] PART_WAY_MASK = 3'd0;
  localparam logic [2:0] PART_MIN_LINES = 3'd1;
  localparam logic [2:0] PART_MAX_LINES = 3'd2;
  localparam logic [2:0] PART_MSHR_RESERVE = 3'd3;
  localparam logic [2:0] PART_WEIGHT = 3'd4;

  localparam logic [2:0] STAT_HITS = 3'd0;
  localparam logic [2:0] STAT_MISSES = 3'd1;
  localparam logic [2:0] STAT_EVICTIONS = 3'd2;
  localparam logic [2:0] STAT_WRITEBACKS = 3'd3;
  localparam logic [2:0] STAT_OCCUPANCY = 3'd4;

  // Feedback block: settings and levels below 0x700, counts above
  localparam logic [1:0] FEEDBACK_SETTINGS = 2'd0;
  localparam logic [1:0] FEEDBACK_LEVELS = 2'd1;

  localparam logic [3:0] FB_INTERVAL = 4'd0;
  localparam logic [3:0] FB_ACCURACY_LOW = 4'd1;
  localparam logic [3:0] FB_ACCURACY_HIGH = 4'd2;
  localparam logic [3:0] FB_LATE_HIGH = 4'd3;
  localparam logic [3:0] FB_POLLUTION_HIGH = 4'd4;
  localparam logic [3:0] FB_MIN_LEVEL = 4'd5;

  localparam logic [1:0] FB_FILLS = 2'd0;
  localparam logic [1:0] FB_USED = 2'd1;
  localparam logic [1:0] FB_LATE = 2'd2;
  localparam logic [1:0] FB_POLLUTION = 2'd3;

  // Counter kinds, in the order of the statistics offsets
  typedef enum logic [1:0] {
    COUNT_HIT,
    COUNT_MISS,
    COUNT_EVICTION,
    COUNT_WRITEBACK
  } count_kind_e;

  localparam int unsigned COUNT_KINDS = 4;

endpackage
