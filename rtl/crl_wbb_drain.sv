// Drain of the write-back buffer towards memory. We pick the oldest entry that holds data and
// whose line has no write in flight, read it from the data RAM while no read hit needs the port,
// and load the AW and W registers from the RAM output one cycle later. A T3 command on the
// picked entry in the same cycle wins, and the entry is picked again later. Write responses
// are taken in every cycle after reset.
module crl_wbb_drain
  import crl_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_init_done,

    // Entries
    input wbb_state_e                   i_state        [WBB_ENTRIES],
    input line_addr_t                   i_line         [WBB_ENTRIES],
    input part_t                        i_part         [WBB_ENTRIES],
    input line_strb_t                   i_strb         [WBB_ENTRIES],
    input logic       [WBB_ENTRIES-1:0] i_blocked,
    input logic       [WBB_ENTRIES-1:0] i_write_pending,
    input logic       [WBB_ENTRIES-1:0] i_older        [WBB_ENTRIES],
    input logic       [WBB_ENTRIES-1:0] i_cmd_touches,

    // Data RAM read, unless a read hit holds the port
    input  logic       i_port_busy,
    output logic       o_ram_read,
    output wbb_idx_t   o_ram_entry,
    input  line_data_t i_ram_data,

    // Entries read for launch in this cycle, sent unless T3 acts on them
    output logic [WBB_ENTRIES-1:0] o_drain,

    // Write response
    output logic     o_b_valid,
    output wbb_idx_t o_b_entry,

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

  logic       [WBB_ENTRIES-1:0] drain_ready;
  logic       [WBB_ENTRIES-1:0] drain_pick;
  logic       [WBB_ENTRIES-1:0] drain_launch;
  logic                         drain_read;
  logic                         drain_fire;
  wbb_idx_t                     drain_entry;
  logic                         launch_slot_free;

  logic                         launch_pending_r;
  wbb_idx_t                     launch_entry_r;
  logic                         aw_valid_r;
  wbb_idx_t                     aw_entry_r;
  line_addr_t                   aw_line_r;
  part_t                        aw_part_r;
  logic                         w_valid_r;
  line_data_t                   w_data_r;
  line_strb_t                   w_strb_r;

  // Oldest ready entry
  // The entry whose RAM write still waits in its register is left out.
  assign launch_slot_free = !launch_pending_r && (!aw_valid_r || i_m_awready)
      && (!w_valid_r || i_m_wready);

  always_comb begin
    for (int e = 0; e < WBB_ENTRIES; e++) begin
      drain_ready[e] = i_state[e] == WBB_DATA && !i_blocked[e] && !i_write_pending[e];
    end
    for (int e = 0; e < WBB_ENTRIES; e++) begin
      drain_pick[e] = drain_ready[e] && !(|(drain_ready & i_older[e]));
    end
  end

  always_comb begin
    drain_entry = '0;
    for (int e = 0; e < WBB_ENTRIES; e++) begin
      if (drain_pick[e]) begin
        drain_entry = wbb_idx_t'(e);
      end
    end
  end

  assign drain_read = |drain_pick && !i_port_busy && launch_slot_free && i_init_done;

  always_comb begin
    for (int e = 0; e < WBB_ENTRIES; e++) begin
      o_drain[e]      = drain_read && drain_pick[e];
      drain_launch[e] = o_drain[e] && !i_cmd_touches[e];
    end
  end

  assign drain_fire  = |drain_launch;
  assign o_ram_read  = drain_read;
  assign o_ram_entry = drain_entry;

  // Launch pipeline: RAM read, then the AW and W registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      launch_pending_r <= 1'b0;
      aw_valid_r       <= 1'b0;
      w_valid_r        <= 1'b0;
    end else begin
      launch_pending_r <= drain_fire;
      if (launch_pending_r) begin
        aw_valid_r <= 1'b1;
        w_valid_r  <= 1'b1;
      end else begin
        if (i_m_awready) begin
          aw_valid_r <= 1'b0;
        end
        if (i_m_wready) begin
          w_valid_r <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (drain_fire) begin
      launch_entry_r <= drain_entry;
    end
  end

  // Downstream payload, reset so that no unknown reaches the AW and W ports while their valids
  // are low
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_entry_r <= '0;
      aw_line_r  <= '0;
      aw_part_r  <= '0;
      w_data_r   <= '0;
      w_strb_r   <= '0;
    end else if (launch_pending_r) begin
      aw_entry_r <= launch_entry_r;
      aw_line_r  <= i_line[launch_entry_r];
      aw_part_r  <= i_part[launch_entry_r];
      w_data_r   <= i_ram_data;
      w_strb_r   <= i_strb[launch_entry_r];
    end
  end

  assign o_m_awvalid = aw_valid_r && i_rst_n;
  assign o_m_awid    = MEM_ID_W'(aw_entry_r);
  assign o_m_awaddr  = {aw_line_r, {OFFSET_W{1'b0}}};
  assign o_m_awuser  = aw_part_r;
  assign o_m_wvalid  = w_valid_r && i_rst_n;
  assign o_m_wdata   = w_data_r;
  assign o_m_wstrb   = w_strb_r;

  // Write response and errors
  assign o_m_bready   = i_rst_n;
  assign o_b_valid    = i_m_bvalid;
  assign o_b_entry    = wbb_idx_t'(i_m_bid);
  assign o_werr_valid = i_m_bvalid && i_m_bresp != RESP_OKAY;
  assign o_werr_line  = i_line[o_b_entry];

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

  a_no_write_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_m_awvalid && !o_m_wvalid);

  a_aw_stable :
  assert property (@(posedge i_clk) disable iff (check_off)
      o_m_awvalid && !i_m_awready |=> o_m_awvalid && $stable(
      o_m_awaddr
  ) && $stable(
      o_m_awid
  ) && $stable(
      o_m_awuser
  ));

  a_w_stable :
  assert property (@(posedge i_clk) disable iff (check_off)
      o_m_wvalid && !i_m_wready |=> o_m_wvalid && $stable(
      o_m_wdata
  ) && $stable(
      o_m_wstrb
  ));

  a_b_sent :
  assert property (@(posedge i_clk) disable iff (check_off)
      o_b_valid |-> i_state[o_b_entry] == WBB_SENT);

  a_b_id :
  assert property (@(posedge i_clk) disable iff (check_off)
      o_b_valid |-> i_m_bid[MEM_ID_W-1:WBB_W] == '0);

  a_one_pick :
  assert property (@(posedge i_clk) disable iff (check_off) $onehot0(drain_pick));

  // Writes downstream between AW and B
  logic [WBB_ENTRIES-1:0] aw_same_line;
  logic [WBB_ENTRIES-1:0] unanswered_r;
  logic [WBB_ENTRIES-1:0] b_onehot;

  assign b_onehot = o_b_valid ? WBB_ENTRIES'(1) << o_b_entry : '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      unanswered_r <= '0;
    end else begin
      unanswered_r <= unanswered_r & ~b_onehot;
      if (o_m_awvalid && i_m_awready) begin
        unanswered_r[aw_entry_r] <= 1'b1;
      end
    end
  end

  always_comb begin
    for (int e = 0; e < WBB_ENTRIES; e++) begin
      aw_same_line[e] = unanswered_r[e] && !b_onehot[e] && i_line[e] == aw_line_r;
    end
  end

  a_one_write_per_line :
  assert property (@(posedge i_clk) disable iff (check_off)
      o_m_awvalid && i_m_awready |-> aw_same_line == '0);
`endif

endmodule
