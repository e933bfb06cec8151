// Write-back buffer
//
// Sixteen entries hold dirty victims, no-allocate writes and write-through bytes of error fills until
// memory has acknowledged them. Entries drain oldest first, and a line never has two writes in flight
// downstream. The tag pipeline reads, merges into and cancels entries that hold their data, and those
// commands win over the drain on the same entry in the same cycle. The data RAM ports are driven from
// registers, so RAM writes and read hits take effect one cycle after their command.
module crl_wbb
  import crl_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_init_done,

    // Tag pipeline commands and status
    input  logic                    i_cmd_valid,
    // The command's own data is not used, see the RAM write below
    // verilator lint_off UNUSEDSIGNAL
    input  wbb_cmd_t                i_cmd,
    // verilator lint_on UNUSEDSIGNAL
    input  write_line_t             i_cmd_wdata,
    output wbb_status_t             o_status    [WBB_ENTRIES],
    output logic                    o_free_any,
    output wbb_idx_t                o_free_index,
    output logic        [PARTS-1:0] o_part_ok,

    // Entries of the maintenance walk
    input  logic        i_walk_busy,
    input  walk_claim_t i_walk_claim,
    output walk_wbb_t   o_walk_wbb,

    // Wake-ups for waiting requests
    output logic [WBB_ENTRIES-1:0] o_wake,
    output logic [WBB_ENTRIES-1:0] o_freed,

    // Victim data from the banks
    input  logic         i_victim_valid,
    input  victim_data_t i_victim,
    output logic         o_victim_ready,

    // Write-through of error fills
    input  logic           i_wt_valid,
    input  write_through_t i_wt,
    output logic           o_wt_ready,

    // Read hits to the responses
    output logic       o_rdata_valid,
    output read_data_t o_rdata,
    input  logic       i_rdata_ready,

    // Downstream write channels
    output logic                 o_m_awvalid,
    input  logic                 i_m_awready,
    output logic  [MEM_ID_W-1:0] o_m_awid,
    output logic  [  ADDR_W-1:0] o_m_awaddr,
    output part_t                o_m_awuser,
    output logic                 o_m_wvalid,
    input  logic                 i_m_wready,
    output logic  [  DATA_W-1:0] o_m_wdata,
    output logic  [  STRB_W-1:0] o_m_wstrb,
    input  logic                 i_m_bvalid,
    output logic                 o_m_bready,
    input  logic  [MEM_ID_W-1:0] i_m_bid,
    input  logic  [         1:0] i_m_bresp,

    // Write error for the error registers
    output logic       o_werr_valid,
    output line_addr_t o_werr_line
);

  // Command decode
  logic                   cmd_alloc;
  logic                   cmd_merge;
  logic                   cmd_cancel;
  logic                   cmd_read;
  logic                   cmd_writes_ram;
  logic [WBB_ENTRIES-1:0] cmd_touches;

  assign cmd_alloc      = i_cmd_valid && i_cmd.alloc;
  assign cmd_merge      = i_cmd_valid && i_cmd.action == WBB_MERGE;
  assign cmd_cancel     = i_cmd_valid && i_cmd.action == WBB_CANCEL;
  assign cmd_read       = i_cmd_valid && i_cmd.action == WBB_READ;
  assign cmd_writes_ram = cmd_merge || (cmd_alloc && i_cmd.alloc_data);

  always_comb begin
    for (int e = 0; e < WBB_ENTRIES; e++) begin
      cmd_touches[e] = i_cmd_valid && i_cmd.action != WBB_NONE && i_cmd.action_entry == wbb_idx_t'(e);
    end
  end

  // Entries
  wbb_state_e                   state        [WBB_ENTRIES];
  line_addr_t                   line         [WBB_ENTRIES];
  part_t                        part         [WBB_ENTRIES];
  logic       [WBB_ENTRIES-1:0] blocked;
  logic       [WBB_ENTRIES-1:0] older        [WBB_ENTRIES];
  logic       [WBB_ENTRIES-1:0] free_onehot;
  logic                         wt_alloc;
  logic       [WBB_ENTRIES-1:0] drain;
  logic                         b_valid;
  wbb_idx_t                     b_entry;
  logic                         read_wait;
  wbb_idx_t                     read_entry;
  logic                         read_full;
  logic                         read_drained;

  crl_wbb_entries u_entries (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_cmd_alloc     (cmd_alloc),
      .i_cmd_cancel    (cmd_cancel),
      .i_cmd_read      (cmd_read),
      .i_cmd_writes_ram(cmd_writes_ram),
      .i_cmd_touches   (cmd_touches),
      .i_cmd           (i_cmd),
      .i_victim_valid  (i_victim_valid),
      .i_victim_entry  (i_victim.entry),
      .i_wt_valid      (i_wt_valid),
      .i_wt_line       (i_wt.line),
      .i_wt_part       (i_wt.part),
      .o_wt_alloc      (wt_alloc),
      .o_free_any      (o_free_any),
      .o_free_index    (o_free_index),
      .o_free_onehot   (free_onehot),
      .o_part_ok       (o_part_ok),
      .i_walk_busy     (i_walk_busy),
      .i_walk_claim    (i_walk_claim),
      .o_walk_wbb      (o_walk_wbb),
      .i_drain         (drain),
      .i_b_valid       (b_valid),
      .i_b_entry       (b_entry),
      .i_read_wait     (read_wait),
      .i_read_entry    (read_entry),
      .i_read_drained  (read_drained),
      .o_state         (state),
      .o_line          (line),
      .o_part          (part),
      .o_blocked       (blocked),
      .o_older         (older),
      .o_wake          (o_wake),
      .o_freed         (o_freed)
  );

  assign o_victim_ready = i_victim_valid && !cmd_writes_ram;
  assign o_wt_ready     = wt_alloc;

  // Data RAM ports
  logic       ram_rd_en;
  wbb_idx_t   ram_rd_addr;
  line_data_t ram_rd_data;
  logic       ram_wr_en;
  wbb_idx_t   ram_wr_addr;
  logic       ram_wr_en_r;
  wbb_idx_t   ram_wr_addr_r;
  line_data_t ram_wr_data;
  line_strb_t ram_wr_strb;
  logic       ram_wr_merge_r;
  line_data_t ram_wr_mask;
  logic       drain_read;
  wbb_idx_t   drain_entry;

  // A read hit takes the read port before the drain
  always_comb begin
    ram_rd_en   = read_wait || drain_read;
    ram_rd_addr = read_wait ? read_entry : drain_entry;
  end

  always_comb begin
    ram_wr_en   = 1'b0;
    ram_wr_addr = '0;
    if (cmd_writes_ram) begin
      ram_wr_en   = 1'b1;
      ram_wr_addr = cmd_merge ? i_cmd.action_entry : o_free_index;
    end else if (i_victim_valid) begin
      ram_wr_en   = 1'b1;
      ram_wr_addr = i_victim.entry;
    end else if (wt_alloc) begin
      ram_wr_en   = 1'b1;
      ram_wr_addr = o_free_index;
    end
  end

  // Status towards the tag pipeline
  // A full read queue hides every entry's full flag, so read hits replay until the queue drains.
  // An entry whose read hit still waits for the RAM port shows as reserved, so a command on it
  // replays, and it is woken in that cycle.
  // The full flag comes from registers only, because T3 acts on it in the same cycle. The
  // pending write and all-strobes flags are kept apart from the RAM write enable, which drives
  // the macros.
  line_strb_t                   strb_r            [WBB_ENTRIES];
  logic       [WBB_ENTRIES-1:0] write_pending_r;
  logic       [WBB_ENTRIES-1:0] write_pending_nxt;
  logic       [WBB_ENTRIES-1:0] strb_full_r;

  always_comb begin
    for (int e = 0; e < WBB_ENTRIES; e++) begin
      o_status[e].state = state[e];
      if (read_wait && read_entry == wbb_idx_t'(e) && state[e] != WBB_FREE) begin
        o_status[e].state = WBB_RESERVED;
      end
      o_status[e].line = line[e];
      o_status[e].full = strb_full_r[e] && !read_full && !write_pending_r[e];
    end
  end

  // Pending write flags, decoded per entry so that the late command only steers the last mux
  always_comb begin
    for (int e = 0; e < WBB_ENTRIES; e++) begin
      if (cmd_writes_ram) begin
        write_pending_nxt[e] = cmd_merge ? i_cmd.action_entry == wbb_idx_t'(e) : free_onehot[e];
      end else if (i_victim_valid) begin
        write_pending_nxt[e] = i_victim.entry == wbb_idx_t'(e);
      end else begin
        write_pending_nxt[e] = wt_alloc && free_onehot[e];
      end
    end
  end

  // The line of the tag pipeline and that of a victim or write-through are registered apart,
  // and the choice between them is made behind the registers, so the T3 decision does not
  // steer the 512 data bits. The command's data is taken in every cycle from the write data
  // that T3 reads, not from the command, which T3 clears when it sends none.
  logic       wr_from_cmd_r;
  line_data_t cmd_data_r;
  line_strb_t cmd_strb_r;
  line_data_t other_data_r;
  line_strb_t other_strb_r;

  always_ff @(posedge i_clk) begin
    cmd_data_r <= i_cmd_wdata.data;
    cmd_strb_r <= i_cmd_wdata.strb;
    if (i_victim_valid) begin
      other_data_r <= i_victim.data;
      other_strb_r <= '1;
    end else if (i_wt_valid) begin
      other_data_r <= i_wt.wdata.data;
      other_strb_r <= i_wt.wdata.strb;
    end
  end

  assign ram_wr_data = wr_from_cmd_r ? cmd_data_r : other_data_r;
  assign ram_wr_strb = wr_from_cmd_r ? cmd_strb_r : other_strb_r;

  // The write waits one cycle in registers. A read in that cycle never needs the word, because
  // the drain leaves the entry out and a read hit reaches the RAM one cycle after its command.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ram_wr_en_r     <= 1'b0;
      write_pending_r <= '0;
    end else begin
      ram_wr_en_r     <= ram_wr_en;
      write_pending_r <= write_pending_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (ram_wr_en) begin
      ram_wr_addr_r  <= ram_wr_addr;
      ram_wr_merge_r <= cmd_merge;
      wr_from_cmd_r  <= cmd_writes_ram;
    end
  end

  always_comb begin
    for (int b = 0; b < STRB_W; b++) begin
      ram_wr_mask[8*b+:8] = {8{ram_wr_strb[b]}};
    end
  end

  crl_ram_1r1w #(
      .DEPTH(WBB_ENTRIES),
      .WIDTH(DATA_W)
  ) u_data (
      .i_clk    (i_clk),
      .i_rd_en  (ram_rd_en),
      .i_rd_addr(ram_rd_addr),
      .o_rd_data(ram_rd_data),
      .i_wr_en  (ram_wr_en_r),
      .i_wr_addr(ram_wr_addr_r),
      .i_wr_data(ram_wr_data),
      .i_wr_mask(ram_wr_mask)
  );

  // Entry strobes
  // The strobes follow the RAM write, one cycle after its command. A reserved entry keeps old
  // strobes until its victim arrives, which sets them all.
  line_strb_t strb_written;

  assign strb_written = ram_wr_strb | (strb_r[ram_wr_addr_r] & {STRB_W{ram_wr_merge_r}});

  always_ff @(posedge i_clk) begin
    if (ram_wr_en_r) begin
      strb_r[ram_wr_addr_r] <= strb_written;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      strb_full_r <= '0;
    end else if (ram_wr_en_r) begin
      strb_full_r[ram_wr_addr_r] <= &strb_written;
    end
  end

  // Drain and write responses
  crl_wbb_drain u_drain (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_init_done    (i_init_done),
      .i_state        (state),
      .i_line         (line),
      .i_part         (part),
      .i_strb         (strb_r),
      .i_blocked      (blocked),
      .i_write_pending(write_pending_r),
      .i_older        (older),
      .i_cmd_touches  (cmd_touches),
      .i_port_busy    (read_wait),
      .o_ram_read     (drain_read),
      .o_ram_entry    (drain_entry),
      .i_ram_data     (ram_rd_data),
      .o_drain        (drain),
      .o_b_valid      (b_valid),
      .o_b_entry      (b_entry),
      .o_m_awvalid    (o_m_awvalid),
      .i_m_awready    (i_m_awready),
      .o_m_awid       (o_m_awid),
      .o_m_awaddr     (o_m_awaddr),
      .o_m_awuser     (o_m_awuser),
      .o_m_wvalid     (o_m_wvalid),
      .i_m_wready     (i_m_wready),
      .o_m_wdata      (o_m_wdata),
      .o_m_wstrb      (o_m_wstrb),
      .i_m_bvalid     (i_m_bvalid),
      .o_m_bready     (o_m_bready),
      .i_m_bid        (i_m_bid),
      .i_m_bresp      (i_m_bresp),
      .o_werr_valid   (o_werr_valid),
      .o_werr_line    (o_werr_line)
  );

  // Read hits
  // The RAM is read in the cycle after the command, before any later merge can reach it, and the
  // entry is kept from reuse in that cycle, so the bytes returned are those of the command cycle.
  crl_wbb_read_queue u_read_queue (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_cmd_read   (cmd_read),
      .i_cmd_entry  (i_cmd.action_entry),
      .i_cmd_tracker(i_cmd.tracker),
      .o_ram_read   (read_wait),
      .o_ram_entry  (read_entry),
      .i_ram_data   (ram_rd_data),
      .o_full       (read_full),
      .o_drained    (read_drained),
      .o_rdata_valid(o_rdata_valid),
      .o_rdata      (o_rdata),
      .i_rdata_ready(i_rdata_ready)
  );

  // Assertions
`ifndef SYNTHESIS
  bit   reset_seen;
  logic check_off;

  crl_reset_seen u_reset_seen (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .o_seen (reset_seen)
  );

  assign check_off = !i_rst_n || !reset_seen;

  a_read_not_written :
  assert property (@(posedge i_clk) disable iff (check_off)
      read_wait |-> !(ram_wr_en_r && ram_wr_addr_r == read_entry));

  // The strobes of an entry lag its RAM write by one cycle, which no read hit can see
  a_read_strobes :
  assert property (@(posedge i_clk) disable iff (check_off)
      cmd_read |-> !(ram_wr_en_r && ram_wr_addr_r == i_cmd.action_entry));

  a_free_onehot :
  assert property (@(posedge i_clk) disable iff (check_off)
      o_free_any |-> free_onehot == WBB_ENTRIES'(1) << o_free_index);

  for (genvar e = 0; e < WBB_ENTRIES; e++) begin : g_flag_checks
    a_write_pending :
    assert property (@(posedge i_clk) disable iff (check_off)
        write_pending_r[e] == (ram_wr_en_r && ram_wr_addr_r == wbb_idx_t'(e)));
    a_strb_full :
    assert property (@(posedge i_clk) disable iff (check_off)
        state[e] inside {WBB_DATA, WBB_SENT} && !write_pending_r[e] |->
        strb_full_r[e] == &strb_r[e]);
  end
`endif

endmodule
