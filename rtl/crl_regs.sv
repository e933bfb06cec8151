// APB4 register file of the slice: configuration, counters, error status and maintenance commands.
// Every access takes one setup and one access cycle with no wait state. The address is
// decoded in the setup cycle, where read data and the error response are registered. The write
// side (crl_regs_config) decodes a write from copies of the setup cycle and lands it at the end
// of the access cycle, and the status side (crl_regs_status) holds the counters and the sticky
// status bits.
module crl_regs
  import crl_pkg::*;
  import crl_regs_pkg::*;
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

  // Constant registers
  localparam logic [WORD_W-1:0] ID_VALUE = 32'h4352_4c4c;
  localparam logic [WORD_W-1:0] VERSION_VALUE = 32'h0001_0000;
  localparam logic [4:0] SET_BITS = 5'($clog2(SETS));
  localparam logic [6:0] MSHR_COUNT = 7'(MSHRS);
  localparam logic [WORD_W-1:0] BUILD_VALUE = {
    13'd0, FEEDBACK_EN, JOIN_EN, PREDICTOR_EN, 1'b0, MSHR_COUNT, 3'd0, SET_BITS
  };

  // Decoded address
  logic             [        2:0] region;
  logic             [        5:0] global_word;
  logic                           maint_sel;
  part_t                          part_sel;
  logic             [        2:0] part_word;
  logic                           addr_valid;
  logic                           addr_writable;
  logic             [ WORD_W-1:0] read_value;
  logic             [        1:0] feedback_block;
  logic             [        3:0] feedback_word;
  core_t                          feedback_core;
  core_t                          count_core;
  logic             [        1:0] count_word;

  // APB response
  logic                           setup;
  logic                           write_access_r;
  logic             [ WORD_W-1:0] prdata_r;
  logic                           pslverr_r;

  // Write side
  feedback_config_t               feedback;
  logic             [  IRQ_W-1:0] irq_enable;
  maint_kind_e                    cmd_kind;
  maint_scope_e                   cmd_scope;
  logic                           maint_request;
  logic                           counter_clear;
  logic             [ERROR_W-1:0] error_clear;
  logic                           done_clear;
  logic                           refused_clear;

  // Status side, with the counter registers of the status block
  logic             [COUNT_W-1:0] count_r        [COUNT_KINDS][PARTS];
  logic             [COUNT_W-1:0] replay_count;
  logic             [COUNT_W-1:0] visit_count;
  logic             [ERROR_W-1:0] error;
  line_addr_t                     error_line;
  logic             [ ADDR_W-1:0] error_addr;
  logic                           maint_done;
  logic                           maint_refused;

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
  assign error_addr = {error_line, OFFSET_W'(0)};

  always_comb begin
    read_value = '0;
    unique case (region)
      REGION_GLOBAL: begin
        if (maint_sel) begin
          unique case (global_word)
            MAINT_CMD: begin
              read_value[1:0] = cmd_kind;
              read_value[CMD_SCOPE_LSB+:2] = cmd_scope;
            end
            MAINT_TARGET: begin
              read_value[MAX_SET_W-1:0] = o_maint_set;
              read_value[TARGET_WAY_LSB+:WAY_W] = o_maint_way;
              read_value[TARGET_PART_LSB+:PART_W] = o_maint_part;
            end
            MAINT_STATUS: read_value[2:0] = {maint_refused, maint_done, i_maint_busy};
            MAINT_VISITS: read_value = visit_count;
            default: begin
            end
          endcase
        end else begin
          unique case (global_word)
            GLOBAL_ID: read_value = ID_VALUE;
            GLOBAL_VERSION: read_value = VERSION_VALUE;
            GLOBAL_BUILD: read_value = BUILD_VALUE;
            GLOBAL_STATUS: read_value[0] = i_init_done;
            GLOBAL_STASH: read_value[PART_W-1:0] = o_config.stash_part;
            GLOBAL_JOIN: begin
              read_value[0] = o_config.join_enable;
              read_value[4+:PART_W] = o_config.join_part;
            end
            GLOBAL_IRQ_ENABLE: read_value[IRQ_W-1:0] = irq_enable;
            GLOBAL_ERROR: read_value[ERROR_W-1:0] = error;
            GLOBAL_ERROR_ADDR_LO: read_value = error_addr[WORD_W-1:0];
            GLOBAL_ERROR_ADDR_HI: read_value[ADDR_W-WORD_W-1:0] = error_addr[ADDR_W-1:WORD_W];
            GLOBAL_PIPE_REPLAYS: read_value = replay_count;
            default: begin
            end
          endcase
        end
      end
      REGION_PART_CONFIG: begin
        unique case (part_word)
          PART_WAY_MASK: read_value[WAYS-1:0] = o_config.way_mask[part_sel];
          PART_MIN_LINES: read_value[OCC_W-1:0] = o_config.min_lines[part_sel];
          PART_MAX_LINES: read_value[OCC_W-1:0] = o_config.max_lines[part_sel];
          PART_MSHR_RESERVE: read_value[MSHR_W-1:0] = o_config.mshr_reserve[part_sel];
          PART_WEIGHT: read_value[WEIGHT_W-1:0] = o_config.weight[part_sel];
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
            FB_INTERVAL: read_value = feedback.interval;
            FB_ACCURACY_LOW: read_value[FEEDBACK_PERCENT_W-1:0] = feedback.accuracy_low;
            FB_ACCURACY_HIGH: read_value[FEEDBACK_PERCENT_W-1:0] = feedback.accuracy_high;
            FB_LATE_HIGH: read_value[FEEDBACK_PERCENT_W-1:0] = feedback.late_high;
            FB_POLLUTION_HIGH: read_value[FEEDBACK_PERCENT_W-1:0] = feedback.pollution_high;
            FB_MIN_LEVEL: read_value[LEVEL_W-1:0] = feedback.min_level;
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

  // No access completes while the register file is in reset
  assign o_apb_pready = i_rst_n;
  assign o_apb_prdata = prdata_r;
  assign o_apb_pslverr = pslverr_r;

  assign o_feedback_config = feedback;

  crl_regs_config #(
      .SETS   (SETS),
      .JOIN_EN(JOIN_EN)
  ) u_config (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_apb_paddr      (i_apb_paddr[APB_ADDR_W-1:2]),
      .i_apb_pwdata     (i_apb_pwdata),
      .i_apb_pstrb      (i_apb_pstrb),
      .i_write_access   (write_access_r),
      .o_config         (o_config),
      .o_feedback_config(feedback),
      .o_irq_enable     (irq_enable),
      .i_init_done      (i_init_done),
      .i_maint_busy     (i_maint_busy),
      .o_maint_request  (maint_request),
      .o_maint_start    (o_maint_start),
      .o_maint_kind     (o_maint_kind),
      .o_maint_scope    (o_maint_scope),
      .o_cmd_kind       (cmd_kind),
      .o_cmd_scope      (cmd_scope),
      .o_maint_set      (o_maint_set),
      .o_maint_way      (o_maint_way),
      .o_maint_part     (o_maint_part),
      .o_counter_clear  (counter_clear),
      .o_error_clear    (error_clear),
      .o_done_clear     (done_clear),
      .o_refused_clear  (refused_clear)
  );

  crl_regs_status u_status (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_stat            (i_stat),
      .i_replay_event    (i_replay_event),
      .i_maint_visit     (i_maint_visit),
      .i_maint_complete  (i_maint_complete),
      .i_write_error     (i_write_error),
      .i_write_error_line(i_write_error_line),
      .i_fill_error      (i_fill_error),
      .i_fill_error_line (i_fill_error_line),
      .i_counter_clear   (counter_clear),
      .i_error_clear     (error_clear),
      .i_done_clear      (done_clear),
      .i_refused_clear   (refused_clear),
      .i_maint_request   (maint_request),
      .i_maint_start     (o_maint_start),
      .i_irq_enable      (irq_enable),
      .o_count           (count_r),
      .o_replay_count    (replay_count),
      .o_visit_count     (visit_count),
      .o_error           (error),
      .o_error_line      (error_line),
      .o_maint_done      (maint_done),
      .o_maint_refused   (maint_refused),
      .o_irq             (o_irq)
  );

`ifndef SYNTHESIS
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

  a_write_after_setup :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      write_access_r |-> i_apb_psel && i_apb_penable && i_apb_pwrite);

  // Maintenance
  a_complete_while_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_maint_complete |-> i_maint_busy);
`endif

endmodule
