// Write side of the APB register file: the access-cycle decode and the registers that software
// writes. The address, data and strobes are copied in every cycle, so in an access cycle the
// write is decoded from the copies of its setup cycle and no APB input reaches a write enable.
// The block holds the configuration, the feedback settings, the interrupt enables and the
// maintenance command, and it tells the status block which clears and starts were written.
module crl_regs_config
  import crl_pkg::*;
  import crl_regs_pkg::*;
#(
    parameter int unsigned SETS = 2048,
    parameter bit JOIN_EN = 1'b1
) (
    input logic i_clk,
    input logic i_rst_n,

    // APB fields of the setup cycle, and a write accepted there
    input logic [APB_ADDR_W-1:2] i_apb_paddr,
    input logic [APB_DATA_W-1:0] i_apb_pwdata,
    input logic [           3:0] i_apb_pstrb,
    input logic                  i_write_access,

    output config_t                      o_config,
    output feedback_config_t             o_feedback_config,
    output logic             [IRQ_W-1:0] o_irq_enable,

    // Maintenance command
    input  logic         i_init_done,
    input  logic         i_maint_busy,
    output logic         o_maint_request,
    output logic         o_maint_start,
    output maint_kind_e  o_maint_kind,
    output maint_scope_e o_maint_scope,
    output maint_kind_e  o_cmd_kind,
    output maint_scope_e o_cmd_scope,
    output set_t         o_maint_set,
    output way_t         o_maint_way,
    output part_t        o_maint_part,

    // Clears for the status block
    output logic               o_counter_clear,
    output logic [ERROR_W-1:0] o_error_clear,
    output logic               o_done_clear,
    output logic               o_refused_clear
);

  localparam int unsigned WORD_W = APB_DATA_W;

  // Feedback settings out of reset. The zero interval leaves every level at the maximum.
  localparam percent_t ACCURACY_LOW_RESET = FEEDBACK_PERCENT_W'(25);
  localparam percent_t ACCURACY_HIGH_RESET = FEEDBACK_PERCENT_W'(75);
  localparam percent_t LATE_HIGH_RESET = FEEDBACK_PERCENT_W'(10);
  localparam percent_t POLLUTION_HIGH_RESET = FEEDBACK_PERCENT_W'(10);

  localparam occupancy_t MAX_LINES_RESET = OCC_W'(SETS * WAYS);

  // Access phase copies of the setup cycle
  logic             [APB_ADDR_W-1:2] access_addr_r;
  logic             [    WORD_W-1:0] access_wdata_r;
  logic             [           3:0] access_strb_r;
  logic             [           2:0] access_region;
  logic             [           5:0] access_word;
  logic                              access_maint_sel;
  part_t                             access_part;
  logic             [           2:0] access_part_word;
  logic                              access_feedback_high;
  logic             [           1:0] access_feedback_block;
  logic             [           3:0] access_feedback_word;

  // Write decode
  logic             [    WORD_W-1:0] merge_value;
  logic             [    WORD_W-1:0] write_mask;
  logic             [    WORD_W-1:0] write_word;
  logic                              global_write;
  logic                              part_write;
  logic                              feedback_write;
  logic                              maint_write;
  logic                              maint_request;
  logic                              maint_accept;

  // Configuration registers
  way_mask_t                         way_mask_r            [PARTS];
  occupancy_t                        min_lines_r           [PARTS];
  occupancy_t                        max_lines_r           [PARTS];
  mshr_idx_t                         mshr_reserve_r        [PARTS];
  logic             [  WEIGHT_W-1:0] weight_r              [PARTS];
  part_t                             stash_part_r;
  logic                              join_enable_r;
  part_t                             join_part_r;
  logic             [     IRQ_W-1:0] irq_enable_r;
  feedback_config_t                  feedback_r;

  // Maintenance command
  maint_kind_e                       cmd_kind_r;
  maint_scope_e                      cmd_scope_r;
  set_t                              target_set_r;
  way_t                              target_way_r;
  part_t                             target_part_r;

  // Copies
  // The APB inputs arrive late in the cycle and hold from setup to access, so the access
  // cycle works from copies taken in the setup cycle. A write is then decoded from registers
  // only, and so is the maintenance start.
  always_ff @(posedge i_clk) begin
    access_addr_r  <= i_apb_paddr;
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
  assign global_write = i_write_access && access_region == REGION_GLOBAL && !access_maint_sel;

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

  assign o_irq_enable = irq_enable_r;

  // Partition registers
  assign part_write   = i_write_access && access_region == REGION_PART_CONFIG;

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
  assign feedback_write = i_write_access && access_region == REGION_FEEDBACK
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

  // Maintenance start. Both command fields sit in byte lane 0, so a write without that lane
  // asks for nothing.
  assign maint_write = i_write_access && access_region == REGION_GLOBAL && access_maint_sel;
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

  assign o_maint_request = maint_request;
  assign o_maint_start = maint_accept;
  assign o_maint_kind = maint_kind_e'(access_wdata_r[1:0]);
  assign o_maint_scope = maint_scope_e'(access_wdata_r[CMD_SCOPE_LSB+:2]);
  assign o_cmd_kind = cmd_kind_r;
  assign o_cmd_scope = cmd_scope_r;
  assign o_maint_set = target_set_r;
  assign o_maint_way = target_way_r;
  assign o_maint_part = target_part_r;

  // Clears
  // A counter clear and an error clear are global writes, and the status clears are writes
  // to the maintenance status word with byte lane 0.
  assign o_counter_clear = global_write && access_word == GLOBAL_COUNTER_CLEAR;
  assign o_error_clear = global_write && access_word == GLOBAL_ERROR ?
      access_wdata_r[ERROR_W-1:0] & {ERROR_W{access_strb_r[0]}} : '0;
  assign o_done_clear = maint_write && access_word == MAINT_STATUS && access_strb_r[0] &&
      access_wdata_r[1];
  assign o_refused_clear = maint_write && access_word == MAINT_STATUS && access_strb_r[0] &&
      access_wdata_r[2];

`ifndef SYNTHESIS
  a_one_write_target :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {global_write, part_write, feedback_write, maint_write}
  ));

  a_command_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !maint_write |=> $stable(
      {cmd_kind_r, cmd_scope_r, target_set_r, target_way_r, target_part_r}
  ));

  a_start_while_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_maint_start |-> i_init_done && !i_maint_busy && o_maint_kind != MAINT_NONE);

  a_busy_after_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_maint_start |=> i_maint_busy);

  if (!JOIN_EN) begin : g_no_join
    a_join_absent :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_config.join_enable);
  end
`endif

endmodule
