// APB4 register file of the regulator: budget settings, levels, statistics and the burst error
// record. Every access takes one setup and one access cycle with no wait state. The address is
// decoded in the setup cycle, where the read data and the error response are registered along
// with copies of the address, data and strobes. A write is decoded from those copies and lands
// at the end of the access cycle, which is also when a counter clear takes effect.
module crl_mbr_regs
  import crl_mbr_pkg::*;
#(
    parameter int unsigned ID_W = DEFAULT_ID_W,
    parameter int unsigned PARTS = DEFAULT_PARTS,
    parameter int unsigned READ_DEPTH = DEFAULT_READ_DEPTH,
    parameter int unsigned WRITE_DEPTH = DEFAULT_WRITE_DEPTH
) (
    input logic i_clk,
    input logic i_rst_n,

    // APB4 slave
    input logic i_apb_psel,
    input logic i_apb_penable,
    input logic i_apb_pwrite,
    // The word offset bits and PPROT are not looked at
    // verilator lint_off UNUSEDSIGNAL
    input logic [APB_ADDR_W-1:0] i_apb_paddr,
    // verilator lint_on UNUSEDSIGNAL
    input logic [APB_DATA_W-1:0] i_apb_pwdata,
    input logic [3:0] i_apb_pstrb,
    // verilator lint_off UNUSEDSIGNAL
    input logic [2:0] i_apb_pprot,
    // verilator lint_on UNUSEDSIGNAL
    output logic o_apb_pready,
    output logic [APB_DATA_W-1:0] o_apb_prdata,
    output logic o_apb_pslverr,

    // Budget settings
    output rate_t  [PARTS-1:0] o_min_rate,
    output rate_t  [PARTS-1:0] o_max_rate,
    output burst_t [PARTS-1:0] o_burst,
    output logic   [PARTS-1:0] o_hard_limit,
    output rate_t              o_port_rate,
    output logic               o_enable,

    // Levels and statistics of the budget unit
    input  level_t [PARTS-1:0] i_min_level,
    input  level_t [PARTS-1:0] i_max_level,
    input  level_t             i_port_level,
    input  count_t [PARTS-1:0] i_rd_beats,
    input  count_t [PARTS-1:0] i_wr_beats,
    input  count_t [PARTS-1:0] i_throttled,
    output logic   [PARTS-1:0] o_clear_rd_beats,
    output logic   [PARTS-1:0] o_clear_wr_beats,
    output logic   [PARTS-1:0] o_clear_throttled,

    // Bursts entering the error slots
    input logic              i_rd_error,
    input logic [  ID_W-1:0] i_rd_error_id,
    input logic [ADDR_W-1:0] i_rd_error_addr,
    input logic              i_wr_error,
    input logic [  ID_W-1:0] i_wr_error_id,
    input logic [ADDR_W-1:0] i_wr_error_addr,

    output logic o_irq
);

  localparam int unsigned WORD_W = APB_DATA_W;
  localparam int unsigned BLOCK_W = 6;
  localparam int unsigned SLOT_W = 4;
  localparam int unsigned PART_IDX_W = PARTS > 1 ? $clog2(PARTS) : 1;
  localparam int unsigned ADDR_HI_W = ADDR_W - WORD_W;

  // Address map: 64-byte blocks, global block first, partition blocks from 0x100
  localparam logic [BLOCK_W-1:0] BLOCK_GLOBAL = BLOCK_W'(0);
  localparam logic [BLOCK_W-1:0] BLOCK_FIRST_PART = BLOCK_W'(4);

  localparam logic [SLOT_W-1:0] GLOBAL_ID = 4'h0;
  localparam logic [SLOT_W-1:0] GLOBAL_VERSION = 4'h1;
  localparam logic [SLOT_W-1:0] GLOBAL_CTRL = 4'h2;
  localparam logic [SLOT_W-1:0] GLOBAL_PORT_RATE = 4'h3;
  localparam logic [SLOT_W-1:0] GLOBAL_DEPTHS = 4'h4;
  localparam logic [SLOT_W-1:0] GLOBAL_PORT_LEVEL = 4'h5;
  localparam logic [SLOT_W-1:0] GLOBAL_ERR_STATUS = 4'h8;
  localparam logic [SLOT_W-1:0] GLOBAL_ERR_ADDR_LO = 4'h9;
  localparam logic [SLOT_W-1:0] GLOBAL_ERR_ADDR_HI = 4'ha;
  localparam logic [SLOT_W-1:0] GLOBAL_ERR_ID = 4'hb;
  localparam logic [SLOT_W-1:0] GLOBAL_ERR_COUNT = 4'hc;
  localparam logic [SLOT_W-1:0] GLOBAL_IRQ_ENABLE = 4'hd;

  localparam logic [SLOT_W-1:0] PART_MIN_RATE = 4'h0;
  localparam logic [SLOT_W-1:0] PART_MAX_RATE = 4'h1;
  localparam logic [SLOT_W-1:0] PART_BURST = 4'h2;
  localparam logic [SLOT_W-1:0] PART_LIMIT = 4'h3;
  localparam logic [SLOT_W-1:0] PART_READ_BEATS = 4'h4;
  localparam logic [SLOT_W-1:0] PART_WRITE_BEATS = 4'h5;
  localparam logic [SLOT_W-1:0] PART_THROTTLED = 4'h6;
  localparam logic [SLOT_W-1:0] PART_MIN_LEVEL = 4'h7;
  localparam logic [SLOT_W-1:0] PART_MAX_LEVEL = 4'h8;

  localparam logic [WORD_W-1:0] DEPTHS_VALUE = {8'd0, 8'(PARTS), 8'(WRITE_DEPTH), 8'(READ_DEPTH)};

  function automatic logic [WORD_W-1:0] level_word(level_t level);
    return {{(WORD_W - LEVEL_W) {level[LEVEL_W-1]}}, level};
  endfunction

  // Setup decode
  logic   [   BLOCK_W-1:0] block;
  logic   [    SLOT_W-1:0] slot;
  logic                    global_sel;
  logic                    part_sel;
  logic                    addr_valid;
  logic                    addr_writable;
  logic   [    WORD_W-1:0] read_value;
  logic   [     PARTS-1:0] part_hit;
  rate_t                   part_min_rate;
  rate_t                   part_max_rate;
  burst_t                  part_burst;
  logic                    part_limit;
  count_t                  part_read_beats;
  count_t                  part_write_beats;
  count_t                  part_throttled;
  level_t                  part_min_level;
  level_t                  part_max_level;
  logic   [    WORD_W-1:0] part_value;
  logic                    setup;

  // Access phase copies of the setup cycle
  logic   [APB_ADDR_W-1:2] access_addr_r;
  logic   [    WORD_W-1:0] access_wdata_r;
  logic   [           3:0] access_strb_r;
  logic                    write_access_r;
  logic   [   BLOCK_W-1:0] access_block;
  logic   [PART_IDX_W-1:0] access_part;
  logic   [    SLOT_W-1:0] access_slot;
  logic                    global_write;
  logic                    part_write;
  logic   [    WORD_W-1:0] merge_value;
  logic   [    WORD_W-1:0] write_mask;
  // No setting is wider than a rate, so the upper write bits have no reader
  // verilator lint_off UNUSEDSIGNAL
  logic   [    WORD_W-1:0] write_word;
  // verilator lint_on UNUSEDSIGNAL

  // APB response
  logic   [    WORD_W-1:0] prdata_r;
  logic                    pslverr_r;

  // Settings
  logic                    enable_r;
  rate_t                   port_rate_r;
  logic                    irq_enable_r;
  rate_t  [     PARTS-1:0] min_rate_r;
  rate_t  [     PARTS-1:0] max_rate_r;
  burst_t [     PARTS-1:0] burst_r;
  logic   [     PARTS-1:0] hard_limit_r;
  burst_t                  burst_written;

  // Error record
  logic                    error_r;
  logic                    error_write_r;
  logic   [    ADDR_W-1:0] error_addr_r;
  logic   [      ID_W-1:0] error_id_r;
  logic   [    ADDR_W-1:0] error_addr;
  logic   [      ID_W-1:0] error_id;
  logic                    capture_rd_r;
  logic                    capture_wr_r;
  logic   [    ADDR_W-1:0] rd_error_addr_r;
  logic   [      ID_W-1:0] rd_error_id_r;
  logic   [    ADDR_W-1:0] wr_error_addr_r;
  logic   [      ID_W-1:0] wr_error_id_r;
  count_t                  error_count_r;
  logic   [           1:0] error_step_r;
  count_t                  error_count;
  logic                    error_clear;
  logic                    error_kept;
  logic                    error_take;
  logic                    error_count_clear;

  // Address decode
  assign block = i_apb_paddr[APB_ADDR_W-1:BLOCK_W];
  assign slot = i_apb_paddr[BLOCK_W-1:2];
  assign global_sel = block == BLOCK_GLOBAL;
  assign part_sel = part_hit != '0;

  always_comb begin
    addr_valid = 1'b0;
    addr_writable = 1'b0;
    if (global_sel) begin
      addr_valid = slot inside {[GLOBAL_ID : GLOBAL_PORT_LEVEL],
                                [GLOBAL_ERR_STATUS : GLOBAL_IRQ_ENABLE]};
      addr_writable = slot inside {GLOBAL_CTRL, GLOBAL_PORT_RATE, GLOBAL_ERR_STATUS,
                                   GLOBAL_ERR_COUNT, GLOBAL_IRQ_ENABLE};
    end else if (part_sel) begin
      addr_valid = slot <= PART_MAX_LEVEL;
      addr_writable = slot <= PART_THROTTLED;
    end
  end

  // Read mux
  always_comb begin
    read_value = '0;
    if (global_sel) begin
      unique case (slot)
        GLOBAL_ID: read_value = MBR_ID;
        GLOBAL_VERSION: read_value = MBR_VERSION;
        GLOBAL_CTRL: read_value[0] = enable_r;
        GLOBAL_PORT_RATE: read_value[RATE_W-1:0] = port_rate_r;
        GLOBAL_DEPTHS: read_value = DEPTHS_VALUE;
        GLOBAL_PORT_LEVEL: read_value = level_word(i_port_level);
        GLOBAL_ERR_STATUS: read_value[1:0] = {error_write_r, error_r};
        GLOBAL_ERR_ADDR_LO: read_value = error_addr[WORD_W-1:0];
        GLOBAL_ERR_ADDR_HI: read_value[ADDR_HI_W-1:0] = error_addr[ADDR_W-1:WORD_W];
        GLOBAL_ERR_ID: read_value[ID_W-1:0] = error_id;
        GLOBAL_ERR_COUNT: read_value = error_count;
        GLOBAL_IRQ_ENABLE: read_value[0] = irq_enable_r;
        default: begin
        end
      endcase
    end else begin
      read_value = part_value;
    end
  end

  // Partition words. Each register is taken from the partition of the one-hot block match
  // first, and the slot then picks one of the nine, so that the slot decode drives nine words
  // and not one per partition and register.
  always_comb begin
    for (int p = 0; p < PARTS; p++) part_hit[p] = block == BLOCK_FIRST_PART + BLOCK_W'(p);
  end

  always_comb begin
    part_min_rate    = '0;
    part_max_rate    = '0;
    part_burst       = '0;
    part_limit       = 1'b0;
    part_read_beats  = '0;
    part_write_beats = '0;
    part_throttled   = '0;
    part_min_level   = '0;
    part_max_level   = '0;
    for (int p = 0; p < PARTS; p++) begin
      part_min_rate |= min_rate_r[p] & {RATE_W{part_hit[p]}};
      part_max_rate |= max_rate_r[p] & {RATE_W{part_hit[p]}};
      part_burst |= burst_r[p] & {BURST_W{part_hit[p]}};
      part_limit |= hard_limit_r[p] && part_hit[p];
      part_read_beats |= i_rd_beats[p] & {COUNT_W{part_hit[p]}};
      part_write_beats |= i_wr_beats[p] & {COUNT_W{part_hit[p]}};
      part_throttled |= i_throttled[p] & {COUNT_W{part_hit[p]}};
      part_min_level |= i_min_level[p] & {LEVEL_W{part_hit[p]}};
      part_max_level |= i_max_level[p] & {LEVEL_W{part_hit[p]}};
    end
  end

  always_comb begin
    part_value = '0;
    case (slot)
      PART_MIN_RATE: part_value[RATE_W-1:0] = part_min_rate;
      PART_MAX_RATE: part_value[RATE_W-1:0] = part_max_rate;
      PART_BURST: part_value[BURST_W-1:0] = part_burst;
      PART_LIMIT: part_value[0] = part_limit;
      PART_READ_BEATS: part_value = part_read_beats;
      PART_WRITE_BEATS: part_value = part_write_beats;
      PART_THROTTLED: part_value = part_throttled;
      PART_MIN_LEVEL: part_value = level_word(part_min_level);
      PART_MAX_LEVEL: part_value = level_word(part_max_level);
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

  assign o_apb_pready  = i_rst_n;
  assign o_apb_prdata  = prdata_r;
  assign o_apb_pslverr = pslverr_r;

  // Write decode from the setup copies
  always_ff @(posedge i_clk) begin
    access_addr_r  <= i_apb_paddr[APB_ADDR_W-1:2];
    access_wdata_r <= i_apb_pwdata;
    access_strb_r  <= i_apb_pstrb;
  end

  assign access_block = access_addr_r[APB_ADDR_W-1:BLOCK_W];
  assign access_slot  = access_addr_r[BLOCK_W-1:2];
  assign access_part  = PART_IDX_W'(access_block - BLOCK_FIRST_PART);
  assign global_write = write_access_r && access_block == BLOCK_GLOBAL;
  assign part_write   = write_access_r && access_block != BLOCK_GLOBAL;

  // Write data merged under the byte strobes with the old value
  always_comb begin
    merge_value = '0;
    if (access_block == BLOCK_GLOBAL) begin
      unique case (access_slot)
        GLOBAL_CTRL: merge_value[0] = enable_r;
        GLOBAL_PORT_RATE: merge_value[RATE_W-1:0] = port_rate_r;
        GLOBAL_IRQ_ENABLE: merge_value[0] = irq_enable_r;
        default: begin
        end
      endcase
    end else begin
      unique case (access_slot)
        PART_MIN_RATE: merge_value[RATE_W-1:0] = min_rate_r[access_part];
        PART_MAX_RATE: merge_value[RATE_W-1:0] = max_rate_r[access_part];
        PART_BURST: merge_value[BURST_W-1:0] = burst_r[access_part];
        PART_LIMIT: merge_value[0] = hard_limit_r[access_part];
        default: begin
        end
      endcase
    end
  end

  assign write_mask = {
    {8{access_strb_r[3]}}, {8{access_strb_r[2]}}, {8{access_strb_r[1]}}, {8{access_strb_r[0]}}
  };
  assign write_word = (merge_value & ~write_mask) | (access_wdata_r & write_mask);

  // Global settings
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      enable_r     <= 1'b1;
      port_rate_r  <= PORT_RATE_RESET;
      irq_enable_r <= 1'b0;
    end else if (global_write) begin
      if (access_slot == GLOBAL_CTRL) begin
        enable_r <= write_word[0];
      end
      if (access_slot == GLOBAL_PORT_RATE) begin
        port_rate_r <= write_word[RATE_W-1:0];
      end
      if (access_slot == GLOBAL_IRQ_ENABLE) begin
        irq_enable_r <= write_word[0];
      end
    end
  end

  // Partition settings. A BURST written as zero is stored as one beat.
  assign burst_written = write_word[BURST_W-1:0] == '0 ? burst_t'(1) : write_word[BURST_W-1:0];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int p = 0; p < PARTS; p++) begin
        min_rate_r[p]   <= MIN_RATE_RESET;
        max_rate_r[p]   <= MAX_RATE_RESET;
        burst_r[p]      <= BURST_RESET;
        hard_limit_r[p] <= 1'b0;
      end
    end else if (part_write) begin
      unique case (access_slot)
        PART_MIN_RATE: min_rate_r[access_part] <= write_word[RATE_W-1:0];
        PART_MAX_RATE: max_rate_r[access_part] <= write_word[RATE_W-1:0];
        PART_BURST: burst_r[access_part] <= burst_written;
        PART_LIMIT: hard_limit_r[access_part] <= write_word[0];
        default: begin
        end
      endcase
    end
  end

  assign o_min_rate   = min_rate_r;
  assign o_max_rate   = max_rate_r;
  assign o_burst      = burst_r;
  assign o_hard_limit = hard_limit_r;
  assign o_port_rate  = port_rate_r;
  assign o_enable     = enable_r;

  // Counter clears, during the access cycle of the write
  always_comb begin
    for (int p = 0; p < PARTS; p++) begin
      o_clear_rd_beats[p] = part_write && access_part == PART_IDX_W'(p) &&
          access_slot == PART_READ_BEATS;
      o_clear_wr_beats[p] = part_write && access_part == PART_IDX_W'(p) &&
          access_slot == PART_WRITE_BEATS;
      o_clear_throttled[p] = part_write && access_part == PART_IDX_W'(p) &&
          access_slot == PART_THROTTLED;
    end
  end

  // Error record. Only a burst that finds ERROR clear is recorded, so one arriving with a clear
  // of ERROR is counted but not recorded. When both channels report in one cycle the read is kept.
  assign error_clear = global_write && access_slot == GLOBAL_ERR_STATUS && access_strb_r[0] &&
      access_wdata_r[0];
  assign error_kept = error_r && !error_clear;
  assign error_take = !error_r && (i_rd_error || i_wr_error);
  assign error_count_clear = global_write && access_slot == GLOBAL_ERR_COUNT;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      error_r       <= 1'b0;
      error_write_r <= 1'b0;
    end else begin
      error_r <= error_kept || error_take;
      if (!error_r && i_rd_error) begin
        error_write_r <= 1'b0;
      end else if (!error_r && i_wr_error) begin
        error_write_r <= 1'b1;
      end else if (error_clear) begin
        error_write_r <= 1'b0;
      end
    end
  end

  // The address and ID of a burst come from the late issue bus, so they are staged for a cycle
  // before they are recorded. A read in that cycle takes the staged value.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      capture_rd_r <= 1'b0;
      capture_wr_r <= 1'b0;
      error_addr_r <= '0;
      error_id_r   <= '0;
    end else begin
      capture_rd_r <= !error_r && i_rd_error;
      capture_wr_r <= !error_r && !i_rd_error && i_wr_error;
      error_addr_r <= error_addr;
      error_id_r   <= error_id;
    end
  end

  always_ff @(posedge i_clk) begin
    rd_error_addr_r <= i_rd_error_addr;
    rd_error_id_r   <= i_rd_error_id;
    wr_error_addr_r <= i_wr_error_addr;
    wr_error_id_r   <= i_wr_error_id;
  end

  always_comb begin
    error_addr = error_addr_r;
    error_id   = error_id_r;
    if (capture_rd_r) begin
      error_addr = rd_error_addr_r;
      error_id   = rd_error_id_r;
    end else if (capture_wr_r) begin
      error_addr = wr_error_addr_r;
      error_id   = wr_error_id_r;
    end
  end

  // As in the budget counters, the bursts of a cycle are added a cycle late, because the error
  // inputs arrive after the arbiters
  assign error_count = error_count_r + COUNT_W'(error_step_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      error_count_r <= '0;
      error_step_r  <= '0;
    end else begin
      error_count_r <= error_count_clear ? '0 : error_count;
      error_step_r  <= error_count_clear ? '0 : 2'(i_rd_error) + 2'(i_wr_error);
    end
  end

  assign o_irq = error_r && irq_enable_r && i_rst_n;

`ifndef SYNTHESIS
  // Some checks are gated by the sampled reset as well, because the simulator can miss the last
  // reset cycle in disable iff when the bench releases the reset in the time step of the edge.
  // After a one-cycle reset that cycle still holds the state from before the reset.

  // APB protocol
  a_access_follows_setup :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && i_apb_psel && !i_apb_penable |=> i_apb_psel && i_apb_penable);

  a_enable_after_setup :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_apb_penable |-> i_apb_psel && $past(
      i_apb_psel && !i_apb_penable
  ));

  a_stable_in_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_apb_psel && i_apb_penable |-> $stable(
      i_apb_paddr
  ) && $stable(
      i_apb_pwrite
  ) && (!i_apb_pwrite || $stable(
      i_apb_pwdata
  ) && $stable(
      i_apb_pstrb
  )));

  // Responses
  a_error_in_access_only :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_apb_pslverr |-> i_apb_psel && i_apb_penable);

  a_write_in_access_only :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      write_access_r |-> i_apb_psel && i_apb_penable && i_apb_pwrite);

  a_ready_out_of_reset :
  assert property (@(posedge i_clk) o_apb_pready == i_rst_n);

  a_no_irq_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_irq);

  // Settings and counters
  a_one_clear :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {o_clear_rd_beats, o_clear_wr_beats, o_clear_throttled, error_count_clear}
  ));

  a_error_sticky :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && error_r && !error_clear |=> error_r);

  a_error_write_with_error :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) error_write_r |-> error_r);

  a_read_error_recorded_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && !error_r && i_rd_error |=> error_r && !error_write_r);

  a_error_cleared :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) error_r && error_clear |=> !error_r);

  for (genvar p = 0; p < PARTS; p++) begin : g_checks
    a_burst_nonzero :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) burst_r[p] != '0);
  end
`endif

endmodule
