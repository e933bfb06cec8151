// APB4 register file of the slice: configuration, counters, error status and maintenance commands.
// Every access takes one setup and one access cycle with no wait state. The address is
// decoded in the setup cycle, where read data and the error response are registered. The
// address, data and strobes are also registered there, and a write is decoded from those
// copies and lands at the end of the access cycle. Statistics events are registered once before
// they reach the counters, and every counter has its own incrementer.
module crl_regs
  import crl_pkg::*;
#(
    parameter int unsigned SETS = 2048,
    parameter int unsigned MSHRS = 48,
    parameter bit PREDICTOR_EN = 1'b1,
    parameter bit JOIN_EN = 1'b1,
    parameter bit FEEDBACK_EN = 1'b1
) (
    input logic i_clk,
    input logic i_rst_n,

    // APB4 slave
    input  logic                  i_apb_psel,
    input  logic                  i_apb_penable,
    input  logic                  i_apb_pwrite,
    input  logic [APB_ADDR_W-1:0] i_apb_paddr,
    input  logic [APB_DATA_W-1:0] i_apb_pwdata,
    input  logic [           3:0] i_apb_pstrb,
    input  logic [           2:0] i_apb_pprot,
    output logic                  o_apb_pready,
    output logic [APB_DATA_W-1:0] o_apb_prdata,
    output logic                  o_apb_pslverr,

    output config_t          o_config,
    output feedback_config_t o_feedback_config,

    // Status from the units
    input logic             i_init_done,
    input stat_event_t      i_stat,
    input occupancy_t       i_occupancy       [PARTS],
    input logic             i_write_error,
    input line_addr_t       i_write_error_line,
    input logic             i_fill_error,
    input line_addr_t       i_fill_error_line,
    input feedback_status_t i_feedback_status [CORES],
    input logic             i_replay_event,

    // Maintenance engine
    output logic         o_maint_start,
    output maint_kind_e  o_maint_kind,
    output maint_scope_e o_maint_scope,
    output set_t         o_maint_set,
    output way_t         o_maint_way,
    output part_t        o_maint_part,
    input  logic         i_maint_busy,
    input  logic         i_maint_complete,
    input  logic         i_maint_visit,

    output logic o_irq
);

  localparam int unsigned WORD_W = APB_DATA_W;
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

  // Feedback settings out of reset. The zero interval leaves every level at the maximum.
  localparam percent_t ACCURACY_LOW_RESET = FEEDBACK_PERCENT_W'(25);
  localparam percent_t ACCURACY_HIGH_RESET = FEEDBACK_PERCENT_W'(75);
  localparam percent_t LATE_HIGH_RESET = FEEDBACK_PERCENT_W'(10);
  localparam percent_t POLLUTION_HIGH_RESET = FEEDBACK_PERCENT_W'(10);

  // Constant registers
  localparam logic [WORD_W-1:0] ID_VALUE = 32'h4352_4c4c;
  localparam logic [WORD_W-1:0] VERSION_VALUE = 32'h0001_0000;
  localparam logic [4:0] SET_BITS = 5'($clog2(SETS));
  localparam logic [6:0] MSHR_COUNT = 7'(MSHRS);
  localparam logic [WORD_W-1:0] BUILD_VALUE = {
    13'd0, FEEDBACK_EN, JOIN_EN, PREDICTOR_EN, 1'b0, MSHR_COUNT, 3'd0, SET_BITS
  };
  localparam occupancy_t MAX_LINES_RESET = OCC_W'(SETS * WAYS);

  // Counter kinds, in the order of the statistics offsets
  typedef enum logic [1:0] {
    COUNT_HIT,
    COUNT_MISS,
    COUNT_EVICTION,
    COUNT_WRITEBACK
  } count_kind_e;

  localparam int unsigned COUNT_KINDS = 4;

  // Decoded address
  logic             [            2:0] region;
  logic             [            5:0] global_word;
  logic                               maint_sel;
  part_t                              part_sel;
  logic             [            2:0] part_word;
  logic                               addr_valid;
  logic                               addr_writable;
  logic             [     WORD_W-1:0] read_value;
  logic             [     WORD_W-1:0] merge_value;
  logic             [     WORD_W-1:0] write_mask;
  logic             [     WORD_W-1:0] write_word;
  logic                               global_write;
  logic                               maint_write;
  logic                               part_write;
  logic             [            1:0] feedback_block;
  logic             [            3:0] feedback_word;
  core_t                              feedback_core;
  core_t                              count_core;
  logic             [            1:0] count_word;
  logic                               feedback_write;

  // Access phase copies of the setup cycle
  logic             [ APB_ADDR_W-1:2] access_addr_r;
  logic             [     WORD_W-1:0] access_wdata_r;
  logic             [            3:0] access_strb_r;
  logic             [            2:0] access_region;
  logic             [            5:0] access_word;
  logic                               access_maint_sel;
  part_t                              access_part;
  logic             [            2:0] access_part_word;
  logic                               access_feedback_high;
  logic             [            1:0] access_feedback_block;
  logic             [            3:0] access_feedback_word;

  // APB response
  logic                               setup;
  logic                               write_access_r;
  logic             [     WORD_W-1:0] prdata_r;
  logic                               pslverr_r;

  // Configuration registers
  way_mask_t                          way_mask_r            [      PARTS];
  occupancy_t                         min_lines_r           [      PARTS];
  occupancy_t                         max_lines_r           [      PARTS];
  mshr_idx_t                          mshr_reserve_r        [      PARTS];
  logic             [   WEIGHT_W-1:0] weight_r              [      PARTS];
  part_t                              stash_part_r;
  logic                               join_enable_r;
  part_t                              join_part_r;
  logic             [      IRQ_W-1:0] irq_enable_r;
  feedback_config_t                   feedback_r;

  // Error capture
  logic             [    ERROR_W-1:0] error_r;
  logic             [    ERROR_W-1:0] error_kept;
  logic             [    ERROR_W-1:0] error_clear;
  logic             [    ERROR_W-1:0] error_set;
  line_addr_t                         error_line_r;
  logic             [     ADDR_W-1:0] error_addr;

  // Maintenance command and status
  maint_kind_e                        cmd_kind_r;
  maint_scope_e                       cmd_scope_r;
  set_t                               target_set_r;
  way_t                               target_way_r;
  part_t                              target_part_r;
  logic                               maint_request;
  logic                               maint_accept;
  logic                               maint_done_r;
  logic                               maint_refused_r;
  logic                               done_clear;
  logic                               refused_clear;
  logic                               visit_r;
  logic             [    COUNT_W-1:0] visit_count_r;

  // Counters
  logic                               replay_r;
  logic             [    COUNT_W-1:0] replay_count_r;
  stat_event_t                        stat_r;
  logic             [COUNT_KINDS-1:0] stat_kinds;
  logic                               counter_clear;
  logic             [    COUNT_W-1:0] count_r               [COUNT_KINDS] [PARTS];
  logic             [    COUNT_W-1:0] count_next            [COUNT_KINDS] [PARTS];
  logic             [      PARTS-1:0] count_enable          [COUNT_KINDS];

  // Address decode
  assign region = i_apb_paddr[11:9];
  assign global_word = i_apb_paddr[7:2];
  assign maint_sel = i_apb_paddr[8];
  assign part_sel = i_apb_paddr[8:5];
  assign part_word = i_apb_paddr[4:2];
  assign feedback_block = i_apb_paddr[7:6];
  assign feedback_word = i_apb_paddr[5:2];
  assign feedback_core = i_apb_paddr[5:2];
  assign count_core = i_apb_paddr[7:4];
  assign count_word = i_apb_paddr[3:2];

  always_comb begin
    addr_valid = 1'b0;
    addr_writable = 1'b0;
    unique case (region)
      REGION_GLOBAL: begin
        if (maint_sel) begin
          addr_valid = global_word <= MAINT_VISITS;
          addr_writable = global_word <= MAINT_STATUS;
        end else begin
          addr_valid = global_word <= GLOBAL_PIPE_REPLAYS;
          addr_writable = global_word inside {GLOBAL_STASH, GLOBAL_JOIN, GLOBAL_IRQ_ENABLE,
                                              GLOBAL_COUNTER_CLEAR, GLOBAL_ERROR};
        end
      end
      REGION_PART_CONFIG: begin
        addr_valid = part_word <= PART_WEIGHT;
        addr_writable = addr_valid;
      end
      REGION_PART_STAT: begin
        addr_valid = part_word <= STAT_OCCUPANCY;
      end
      REGION_FEEDBACK: begin
        if (i_apb_paddr[8] == 1'b1) begin
          addr_valid = 1'b1;
        end else if (feedback_block == FEEDBACK_SETTINGS) begin
          addr_valid = feedback_word <= FB_MIN_LEVEL;
          addr_writable = addr_valid;
        end else begin
          addr_valid = feedback_block == FEEDBACK_LEVELS;
        end
      end
      default: begin
      end
    endcase
  end

  // Read mux
  assign error_addr = {error_line_r, OFFSET_W'(0)};

  always_comb begin
    read_value = '0;
    unique case (region)
      REGION_GLOBAL: begin
        if (maint_sel) begin
          unique case (global_word)
            MAINT_CMD: begin
              read_value[1:0] = cmd_kind_r;
              read_value[CMD_SCOPE_LSB+:2] = cmd_scope_r;
            end
            MAINT_TARGET: begin
              read_value[MAX_SET_W-1:0] = target_set_r;
              read_value[TARGET_WAY_LSB+:WAY_W] = target_way_r;
              read_value[TARGET_PART_LSB+:PART_W] = target_part_r;
            end
            MAINT_STATUS: read_value[2:0] = {maint_refused_r, maint_done_r, i_maint_busy};
            MAINT_VISITS: read_value = visit_count_r;
            default: begin
            end
          endcase
        end else begin
          unique case (global_word)
            GLOBAL_ID: read_value = ID_VALUE;
            GLOBAL_VERSION: read_value = VERSION_VALUE;
            GLOBAL_BUILD: read_value = BUILD_VALUE;
            GLOBAL_STATUS: read_value[0] = i_init_done;
            GLOBAL_STASH: read_value[PART_W-1:0] = stash_part_r;
            GLOBAL_JOIN: begin
              read_value[0] = join_enable_r;
              read_value[4+:PART_W] = join_part_r;
            end
            GLOBAL_IRQ_ENABLE: read_value[IRQ_W-1:0] = irq_enable_r;
            GLOBAL_ERROR: read_value[ERROR_W-1:0] = error_r;
            GLOBAL_ERROR_ADDR_LO: read_value = error_addr[WORD_W-1:0];
            GLOBAL_ERROR_ADDR_HI: read_value[ADDR_W-WORD_W-1:0] = error_addr[ADDR_W-1:WORD_W];
            GLOBAL_PIPE_REPLAYS: read_value = replay_count_r;
            default: begin
            end
          endcase
        end
      end
      REGION_PART_CONFIG: begin
        unique case (part_word)
          PART_WAY_MASK: read_value[WAYS-1:0] = way_mask_r[part_sel];
          PART_MIN_LINES: read_value[OCC_W-1:0] = min_lines_r[part_sel];
          PART_MAX_LINES: read_value[OCC_W-1:0] = max_lines_r[part_sel];
          PART_MSHR_RESERVE: read_value[MSHR_W-1:0] = mshr_reserve_r[part_sel];
          PART_WEIGHT: read_value[WEIGHT_W-1:0] = weight_r[part_sel];
          default: begin
          end
        endcase
      end
      REGION_PART_STAT: begin
        unique case (part_word)
          STAT_HITS: read_value = count_r[COUNT_HIT][part_sel];
          STAT_MISSES: read_value = count_r[COUNT_MISS][part_sel];
          STAT_EVICTIONS: read_value = count_r[COUNT_EVICTION][part_sel];
          STAT_WRITEBACKS: read_value = count_r[COUNT_WRITEBACK][part_sel];
          STAT_OCCUPANCY: read_value[OCC_W-1:0] = i_occupancy[part_sel];
          default: begin
          end
        endcase
      end
      REGION_FEEDBACK: begin
        if (i_apb_paddr[8] == 1'b1) begin
          unique case (count_word)
            FB_FILLS: read_value[FEEDBACK_COUNT_W-1:0] = i_feedback_status[count_core].fills;
            FB_USED:  read_value[FEEDBACK_COUNT_W-1:0] = i_feedback_status[count_core].used;
            FB_LATE:  read_value[FEEDBACK_COUNT_W-1:0] = i_feedback_status[count_core].late;
            FB_POLLUTION: begin
              read_value[FEEDBACK_COUNT_W-1:0] = i_feedback_status[count_core].pollution;
            end
            default: begin
            end
          endcase
        end else if (feedback_block == FEEDBACK_LEVELS) begin
          read_value[LEVEL_W-1:0] = i_feedback_status[feedback_core].level;
        end else begin
          unique case (feedback_word)
            FB_INTERVAL: read_value = feedback_r.interval;
            FB_ACCURACY_LOW: read_value[FEEDBACK_PERCENT_W-1:0] = feedback_r.accuracy_low;
            FB_ACCURACY_HIGH: read_value[FEEDBACK_PERCENT_W-1:0] = feedback_r.accuracy_high;
            FB_LATE_HIGH: read_value[FEEDBACK_PERCENT_W-1:0] = feedback_r.late_high;
            FB_POLLUTION_HIGH: read_value[FEEDBACK_PERCENT_W-1:0] = feedback_r.pollution_high;
            FB_MIN_LEVEL: read_value[LEVEL_W-1:0] = feedback_r.min_level;
            default: begin
            end
          endcase
        end
      end
      default: begin
      end
    endcase
  end

  // APB response
  assign setup = i_apb_psel && !i_apb_penable;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      prdata_r       <= '0;
      pslverr_r      <= 1'b0;
      write_access_r <= 1'b0;
    end else if (setup) begin
      prdata_r       <= i_apb_pwrite || !addr_valid ? '0 : read_value;
      pslverr_r      <= !addr_valid || (i_apb_pwrite && !addr_writable);
      write_access_r <= i_apb_pwrite && addr_valid && addr_writable;
    end else begin
      prdata_r       <= '0;
      pslverr_r      <= 1'b0;
      write_access_r <= 1'b0;
    end
  end

  // Write decode
  // The APB inputs arrive late in the cycle and hold from setup to access, so the access
  // cycle works from copies taken in the setup cycle. A write is then decoded from registers
  // only, and so is the maintenance start.
  always_ff @(posedge i_clk) begin
    access_addr_r  <= i_apb_paddr[APB_ADDR_W-1:2];
    access_wdata_r <= i_apb_pwdata;
    access_strb_r  <= i_apb_pstrb;
  end

  assign access_region = access_addr_r[11:9];
  assign access_word = access_addr_r[7:2];
  assign access_maint_sel = access_addr_r[8];
  assign access_part = access_addr_r[8:5];
  assign access_part_word = access_addr_r[4:2];
  assign access_feedback_high = access_addr_r[8];
  assign access_feedback_block = access_addr_r[7:6];
  assign access_feedback_word = access_addr_r[5:2];

  // No access completes while the register file is in reset
  assign o_apb_pready = i_rst_n;
  assign o_apb_prdata = prdata_r;
  assign o_apb_pslverr = pslverr_r;

  // Write data merged under the byte strobes with the old value of the writable register
  always_comb begin
    merge_value = '0;
    unique case (access_region)
      REGION_GLOBAL: begin
        if (access_maint_sel) begin
          if (access_word == MAINT_TARGET) begin
            merge_value[MAX_SET_W-1:0] = target_set_r;
            merge_value[TARGET_WAY_LSB+:WAY_W] = target_way_r;
            merge_value[TARGET_PART_LSB+:PART_W] = target_part_r;
          end
        end else begin
          unique case (access_word)
            GLOBAL_STASH: merge_value[PART_W-1:0] = stash_part_r;
            GLOBAL_JOIN: begin
              merge_value[0] = join_enable_r;
              merge_value[4+:PART_W] = join_part_r;
            end
            GLOBAL_IRQ_ENABLE: merge_value[IRQ_W-1:0] = irq_enable_r;
            default: begin
            end
          endcase
        end
      end
      REGION_PART_CONFIG: begin
        unique case (access_part_word)
          PART_WAY_MASK: merge_value[WAYS-1:0] = way_mask_r[access_part];
          PART_MIN_LINES: merge_value[OCC_W-1:0] = min_lines_r[access_part];
          PART_MAX_LINES: merge_value[OCC_W-1:0] = max_lines_r[access_part];
          PART_MSHR_RESERVE: merge_value[MSHR_W-1:0] = mshr_reserve_r[access_part];
          PART_WEIGHT: merge_value[WEIGHT_W-1:0] = weight_r[access_part];
          default: begin
          end
        endcase
      end
      REGION_FEEDBACK: begin
        if (!access_feedback_high && access_feedback_block == FEEDBACK_SETTINGS) begin
          unique case (access_feedback_word)
            FB_INTERVAL: merge_value = feedback_r.interval;
            FB_ACCURACY_LOW: merge_value[FEEDBACK_PERCENT_W-1:0] = feedback_r.accuracy_low;
            FB_ACCURACY_HIGH: merge_value[FEEDBACK_PERCENT_W-1:0] = feedback_r.accuracy_high;
            FB_LATE_HIGH: merge_value[FEEDBACK_PERCENT_W-1:0] = feedback_r.late_high;
            FB_POLLUTION_HIGH: merge_value[FEEDBACK_PERCENT_W-1:0] = feedback_r.pollution_high;
            FB_MIN_LEVEL: merge_value[LEVEL_W-1:0] = feedback_r.min_level;
            default: begin
            end
          endcase
        end
      end
      default: begin
      end
    endcase
  end

  assign write_mask = {
    {8{access_strb_r[3]}}, {8{access_strb_r[2]}}, {8{access_strb_r[1]}}, {8{access_strb_r[0]}}
  };
  assign write_word = (merge_value & ~write_mask) | (access_wdata_r & write_mask);

  // Global registers
  assign global_write = write_access_r && access_region == REGION_GLOBAL && !access_maint_sel;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stash_part_r  <= '0;
      join_enable_r <= 1'b0;
      join_part_r   <= '0;
      irq_enable_r  <= '0;
    end else if (global_write) begin
      if (access_word == GLOBAL_STASH) begin
        stash_part_r <= write_word[PART_W-1:0];
      end
      // The enable bit reads as zero in a build without the join partition
      if (access_word == GLOBAL_JOIN) begin
        join_enable_r <= JOIN_EN && write_word[0];
        join_part_r   <= write_word[4+:PART_W];
      end
      if (access_word == GLOBAL_IRQ_ENABLE) begin
        irq_enable_r <= write_word[IRQ_W-1:0];
      end
    end
  end

  // Partition registers
  assign part_write = write_access_r && access_region == REGION_PART_CONFIG;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int part = 0; part < PARTS; part++) begin
        way_mask_r[part]     <= '1;
        min_lines_r[part]    <= '0;
        max_lines_r[part]    <= MAX_LINES_RESET;
        mshr_reserve_r[part] <= '0;
        weight_r[part]       <= WEIGHT_W'(1);
      end
    end else if (part_write) begin
      unique case (access_part_word)
        PART_WAY_MASK: way_mask_r[access_part] <= write_word[WAYS-1:0];
        PART_MIN_LINES: min_lines_r[access_part] <= write_word[OCC_W-1:0];
        PART_MAX_LINES: max_lines_r[access_part] <= write_word[OCC_W-1:0];
        PART_MSHR_RESERVE: mshr_reserve_r[access_part] <= write_word[MSHR_W-1:0];
        PART_WEIGHT: weight_r[access_part] <= write_word[WEIGHT_W-1:0];
        default: begin
        end
      endcase
    end
  end

  // Feedback settings
  assign feedback_write = write_access_r && access_region == REGION_FEEDBACK
      && !access_feedback_high && access_feedback_block == FEEDBACK_SETTINGS;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      feedback_r.interval <= '0;
      feedback_r.accuracy_low <= ACCURACY_LOW_RESET;
      feedback_r.accuracy_high <= ACCURACY_HIGH_RESET;
      feedback_r.late_high <= LATE_HIGH_RESET;
      feedback_r.pollution_high <= POLLUTION_HIGH_RESET;
      feedback_r.min_level <= '0;
    end else if (feedback_write) begin
      unique case (access_feedback_word)
        FB_INTERVAL: feedback_r.interval <= write_word;
        FB_ACCURACY_LOW: feedback_r.accuracy_low <= write_word[FEEDBACK_PERCENT_W-1:0];
        FB_ACCURACY_HIGH: feedback_r.accuracy_high <= write_word[FEEDBACK_PERCENT_W-1:0];
        FB_LATE_HIGH: feedback_r.late_high <= write_word[FEEDBACK_PERCENT_W-1:0];
        FB_POLLUTION_HIGH: feedback_r.pollution_high <= write_word[FEEDBACK_PERCENT_W-1:0];
        FB_MIN_LEVEL: feedback_r.min_level <= write_word[LEVEL_W-1:0];
        default: begin
        end
      endcase
    end
  end

  assign o_feedback_config = feedback_r;

  // Configuration out
  always_comb begin
    for (int part = 0; part < PARTS; part++) begin
      o_config.way_mask[part] = way_mask_r[part];
      o_config.min_lines[part] = min_lines_r[part];
      o_config.max_lines[part] = max_lines_r[part];
      o_config.mshr_reserve[part] = mshr_reserve_r[part];
      o_config.weight[part] = weight_r[part];
    end
    o_config.stash_part  = stash_part_r;
    o_config.join_enable = join_enable_r;
    o_config.join_part   = join_part_r;
  end

  // Sticky errors
  assign error_clear = global_write && access_word == GLOBAL_ERROR ?
      access_wdata_r[ERROR_W-1:0] & {ERROR_W{access_strb_r[0]}} : '0;
  assign error_set = {i_fill_error, i_write_error};
  assign error_kept = error_r & ~error_clear;

  // A new error wins over a clear in the same cycle, so it is never lost. The address is
  // taken only when no error stays recorded, and a write error beats a fill error.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      error_r      <= '0;
      error_line_r <= '0;
    end else begin
      error_r <= error_kept | error_set;
      if (error_kept == '0 && i_write_error) begin
        error_line_r <= i_write_error_line;
      end else if (error_kept == '0 && i_fill_error) begin
        error_line_r <= i_fill_error_line;
      end
    end
  end

  // Maintenance start. Both command fields sit in byte lane 0, so a write without that lane
  // asks for nothing.
  assign maint_write = write_access_r && access_region == REGION_GLOBAL && access_maint_sel;
  assign maint_request = maint_write && access_word == MAINT_CMD && access_strb_r[0] &&
      access_wdata_r[1:0] != MAINT_NONE;
  assign maint_accept = maint_request && i_init_done && !i_maint_busy &&
      access_wdata_r[CMD_SCOPE_LSB+:2] != SCOPE_RESERVED;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cmd_kind_r    <= MAINT_NONE;
      cmd_scope_r   <= SCOPE_LINE;
      target_set_r  <= '0;
      target_way_r  <= '0;
      target_part_r <= '0;
    end else if (maint_write) begin
      if (maint_accept) begin
        cmd_kind_r  <= maint_kind_e'(access_wdata_r[1:0]);
        cmd_scope_r <= maint_scope_e'(access_wdata_r[CMD_SCOPE_LSB+:2]);
      end
      if (access_word == MAINT_TARGET) begin
        target_set_r  <= write_word[MAX_SET_W-1:0];
        target_way_r  <= write_word[TARGET_WAY_LSB+:WAY_W];
        target_part_r <= write_word[TARGET_PART_LSB+:PART_W];
      end
    end
  end

  assign o_maint_start = maint_accept;
  assign o_maint_kind = maint_kind_e'(access_wdata_r[1:0]);
  assign o_maint_scope = maint_scope_e'(access_wdata_r[CMD_SCOPE_LSB+:2]);
  assign o_maint_set = target_set_r;
  assign o_maint_way = target_way_r;
  assign o_maint_part = target_part_r;

  // Maintenance status. As for the errors, a bit set by the engine or a refusal in the cycle
  // of its clear stays set.
  assign done_clear = maint_write && access_word == MAINT_STATUS && access_strb_r[0] &&
      access_wdata_r[1];
  assign refused_clear = maint_write && access_word == MAINT_STATUS && access_strb_r[0] &&
      access_wdata_r[2];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      maint_done_r    <= 1'b0;
      maint_refused_r <= 1'b0;
    end else begin
      maint_done_r    <= (maint_done_r && !done_clear && !maint_accept) || i_maint_complete;
      maint_refused_r <= (maint_refused_r && !refused_clear) || (maint_request && !maint_accept);
    end
  end

  assign o_irq = |(error_r & irq_enable_r[ERROR_W-1:0]) || (maint_done_r && irq_enable_r[ERROR_W]);

  // Maintenance ops sent into the tag pipeline since the last accepted start
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      visit_r <= 1'b0;
    end else begin
      visit_r <= i_maint_visit;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || maint_accept) begin
      visit_count_r <= '0;
    end else if (visit_r) begin
      visit_count_r <= visit_count_r + COUNT_W'(1);
    end
  end

  // Replays of the tag pipeline, registered like the other events
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      replay_r <= 1'b0;
    end else begin
      replay_r <= i_replay_event;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || counter_clear) begin
      replay_count_r <= '0;
    end else if (replay_r) begin
      replay_count_r <= replay_count_r + COUNT_W'(1);
    end
  end

  // Statistics
  assign counter_clear = global_write && access_word == GLOBAL_COUNTER_CLEAR;
  assign stat_kinds = {stat_r.writeback, stat_r.eviction, stat_r.miss, stat_r.hit};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stat_r <= '0;
    end else begin
      stat_r <= i_stat;
    end
  end

  // Every counter increments in parallel with the event decode, so no partition mux sits in
  // front of a 32-bit carry chain
  always_comb begin
    for (int kind = 0; kind < COUNT_KINDS; kind++) begin
      for (int part = 0; part < PARTS; part++) begin
        count_enable[kind][part] = stat_r.valid && stat_kinds[kind] && (stat_r.part == part_t'(part));
        count_next[kind][part] = count_r[kind][part] + COUNT_W'(1);
      end
    end
  end

  // A clear drops the registered event, which was decided before the clear's access cycle
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || counter_clear) begin
      for (int kind = 0; kind < COUNT_KINDS; kind++) begin
        for (int part = 0; part < PARTS; part++) begin
          count_r[kind][part] <= '0;
        end
      end
    end else begin
      for (int kind = 0; kind < COUNT_KINDS; kind++) begin
        for (int part = 0; part < PARTS; part++) begin
          if (count_enable[kind][part]) begin
            count_r[kind][part] <= count_next[kind][part];
          end
        end
      end
    end
  end

  // APB protocol
  a_access_follows_setup :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_apb_psel && !i_apb_penable |=> i_apb_psel && i_apb_penable);

  a_enable_after_setup :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_apb_penable |-> i_apb_psel && $past(
      i_apb_psel && !i_apb_penable
  ));

  a_stable_in_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_apb_psel && i_apb_penable |-> $stable(
      i_apb_paddr
  ) && $stable(
      i_apb_pwrite
  ) && $stable(
      i_apb_pwdata
  ) && $stable(
      i_apb_pstrb
  ) && $stable(
      i_apb_pprot
  ));

  // Responses
  a_error_in_access_only :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_apb_pslverr |-> i_apb_psel && i_apb_penable);

  // Maintenance
  a_start_while_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_maint_start |-> i_init_done && !i_maint_busy && o_maint_kind != MAINT_NONE);

  a_busy_after_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_maint_start |=> i_maint_busy);

  a_complete_while_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_maint_complete |-> i_maint_busy);

  if (!JOIN_EN) begin : g_no_join
    a_join_absent :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_config.join_enable);
  end

endmodule
