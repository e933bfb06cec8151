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
    output logic                o_m_awvalid,
    input  logic                i_m_awready,
    output logic [MEM_ID_W-1:0] o_m_awid,
    output logic [  ADDR_W-1:0] o_m_awaddr,
    output logic                o_m_wvalid,
    input  logic                i_m_wready,
    output logic [  DATA_W-1:0] o_m_wdata,
    output logic [  STRB_W-1:0] o_m_wstrb,
    input  logic                i_m_bvalid,
    output logic                o_m_bready,
    input  logic [MEM_ID_W-1:0] i_m_bid,
    input  logic [         1:0] i_m_bresp,

    // Write error for the error registers
    output logic       o_werr_valid,
    output line_addr_t o_werr_line
);

  localparam int unsigned READ_QUEUE_DEPTH = 4;
  localparam int unsigned READ_COUNT_W = $clog2(READ_QUEUE_DEPTH + 1);
  localparam int unsigned PART_COUNT_W = $clog2(WBB_ENTRIES + 1);

  // Entry state
  wbb_state_e                                  state_r            [     WBB_ENTRIES];
  wbb_state_e                                  state_nxt          [     WBB_ENTRIES];
  line_addr_t                                  line_r             [     WBB_ENTRIES];
  part_t                                       part_r             [     WBB_ENTRIES];
  line_strb_t                                  strb_r             [     WBB_ENTRIES];
  logic         [             WBB_ENTRIES-1:0] blocked_r;
  logic         [             WBB_ENTRIES-1:0] blocked_nxt;
  logic                                        block_check_r;
  wbb_idx_t                                    block_entry_r;
  logic                                        cancel_r;
  wbb_idx_t                                    cancel_entry_r;
  logic         [             WBB_ENTRIES-1:0] older_r            [     WBB_ENTRIES];
  logic         [             WBB_ENTRIES-1:0] older_nxt          [     WBB_ENTRIES];

  // Read queue towards the responses
  read_data_t                                  read_queue_r       [READ_QUEUE_DEPTH];
  logic         [            READ_COUNT_W-1:0] read_count_r;
  logic         [$clog2(READ_QUEUE_DEPTH)-1:0] read_head_r;
  logic         [$clog2(READ_QUEUE_DEPTH)-1:0] read_tail_r;
  logic                                        read_cmd_r;
  wbb_idx_t                                    read_entry_r;
  logic         [             WBB_ENTRIES-1:0] read_hide_r;
  tracker_idx_t                                read_cmd_tracker_r;
  logic                                        read_pending_r;
  tracker_idx_t                                read_tracker_r;
  logic                                        read_full_r;
  logic                                        read_full_nxt;

  // Drain pipeline
  logic                                        launch_pending_r;
  wbb_idx_t                                    launch_entry_r;
  logic                                        aw_valid_r;
  wbb_idx_t                                    aw_entry_r;
  line_addr_t                                  aw_line_r;
  logic                                        w_valid_r;
  line_data_t                                  w_data_r;
  line_strb_t                                  w_strb_r;

  // Data RAM ports
  logic                                        ram_rd_en;
  wbb_idx_t                                    ram_rd_addr;
  line_data_t                                  ram_rd_data;
  logic                                        ram_wr_en;
  wbb_idx_t                                    ram_wr_addr;
  logic                                        ram_wr_en_r;
  wbb_idx_t                                    ram_wr_addr_r;
  line_data_t                                  ram_wr_data;
  line_strb_t                                  ram_wr_strb;
  logic                                        ram_wr_merge_r;
  line_data_t                                  ram_wr_mask;

  // Wake and free events, sent one cycle late
  logic         [             WBB_ENTRIES-1:0] wake;
  logic         [             WBB_ENTRIES-1:0] freed;

  // Command decode
  logic                                        cmd_alloc;
  logic                                        cmd_merge;
  logic                                        cmd_cancel;
  logic                                        cmd_read;
  logic                                        cmd_writes_ram;
  logic                                        cmd_touches        [     WBB_ENTRIES];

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

  // Write responses
  logic                          b_fire;
  wbb_idx_t                      b_entry;

  // Walk entries and the claim
  logic       [ WBB_ENTRIES-1:0] walk_r;
  logic       [ WBB_ENTRIES-1:0] walk_nxt;
  logic                          held_r;
  logic       [ WBB_ENTRIES-1:0] held_mask_r;
  logic       [ WBB_ENTRIES-1:0] held_mask_nxt;
  logic                          held_clear;
  logic                          hold_own_r;
  wbb_idx_t                      held_entry_r;
  part_t                         held_part_r;
  logic                          claim_r;
  part_t                         claim_part_r;
  logic                          release_r;
  part_t                         release_part_r;
  logic       [WBB_WALK_MAX-1:0] walk_count_onehot;
  logic                          walk_full;
  logic                          hold_ready;
  logic                          hold_block;
  logic                          hold_fire;
  logic                          hold_own;
  logic       [ WBB_ENTRIES-1:0] count_freed_r;

  // Allocation of the free entry
  logic                          wt_alloc;
  logic                          victim_write;
  wbb_idx_t                      alloc_entry;
  logic       [ WBB_ENTRIES-1:0] free_onehot;
  logic       [ WBB_ENTRIES-1:0] alloc_onehot;
  logic       [ WBB_ENTRIES-1:0] alloc_hit;
  logic                          alloc_fire;
  logic                          take_free;
  logic                          take_held;
  line_addr_t                    alloc_line;
  part_t                         alloc_part;

  assign take_held = cmd_alloc && i_cmd.held;
  assign take_free = (cmd_alloc && !i_cmd.held) || wt_alloc;
  assign alloc_fire = cmd_alloc || wt_alloc;
  assign alloc_entry = take_held ? held_entry_r : o_free_index;

  // The entry state takes the allocation one-hot, so the late command only picks between two
  // decoded masks
  assign alloc_onehot = take_held ? held_mask_r : free_onehot;
  assign alloc_hit    = ({WBB_ENTRIES{take_free}} & free_onehot) |
      ({WBB_ENTRIES{take_held}} & held_mask_r);
  assign alloc_line = cmd_alloc ? i_cmd.alloc_line : i_wt.line;
  assign alloc_part = cmd_alloc ? i_cmd.alloc_part : i_wt.part;

  // Free entry and per-partition caps
  logic [WBB_ENTRIES-1:0] free_mask;
  logic [WBB_ENTRIES-1:0] free_mask_r;
  logic [WBB_ENTRIES-1:0] free_mask_nxt;
  logic [WBB_ENTRIES-1:0] free_state_nxt;
  logic [WBB_ENTRIES-1:0] free_state_r;
  logic [PART_COUNT_W-1:0] part_count[PARTS];

  // An entry freed while its read hit waits for the RAM port is not handed out before the read,
  // nor is the walk's held entry. The mask starts the paths through T3, so it is registered from
  // the next states.
  assign free_mask = free_mask_r;

  // Lowest free entry, one-hot
  always_comb begin
    logic lower_free;
    lower_free = 1'b0;
    for (int e = 0; e < WBB_ENTRIES; e++) begin
      free_onehot[e] = free_mask[e] && !lower_free;
      lower_free = lower_free || free_mask[e];
    end
  end

  always_comb begin
    o_free_index = '0;
    for (int e = WBB_ENTRIES - 1; e >= 0; e--) begin
      if (free_mask[e]) begin
        o_free_index = wbb_idx_t'(e);
      end
    end
  end

  assign o_free_any = |free_mask;

  // Per-partition counts
  // The allocation is registered as it comes, because T3 decides it too late for the adders,
  // and counted one cycle later. So is a held entry of another partition, whose count is
  // registered before T3 can block the hold, together with the block. The cap is compared one
  // cycle ahead with and without the increment. Frees are counted one cycle late as well, which
  // only keeps a partition capped one cycle longer.
  logic [PART_COUNT_W-1:0] part_count_nxt          [PARTS];
  logic [       PARTS-1:0] count_alloc_r;
  logic [       PARTS-1:0] count_hold_r;
  logic                    hold_block_r;
  logic [       PARTS-1:0] count_inc;
  logic [       PARTS-1:0] part_full_r;
  logic [       PARTS-1:0] part_full_after_alloc_r;
  logic [       PARTS-1:0] part_full;

  always_comb begin
    for (int p = 0; p < PARTS; p++) begin
      part_count_nxt[p] = part_count[p];
      if (count_inc[p]) begin
        part_count_nxt[p] = part_count_nxt[p] + 1'b1;
      end
      if (release_r && release_part_r == part_t'(p)) begin
        part_count_nxt[p] = part_count_nxt[p] - 1'b1;
      end
      for (int e = 0; e < WBB_ENTRIES; e++) begin
        if (count_freed_r[e] && !(hold_own_r && held_mask_r[e]) && part_r[e] == part_t'(p)) begin
          part_count_nxt[p] = part_count_nxt[p] - 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int p = 0; p < PARTS; p++) begin
        part_count[p] <= '0;
      end
      count_alloc_r <= '0;
      count_hold_r <= '0;
      hold_block_r <= 1'b0;
      part_full_r <= '0;
      part_full_after_alloc_r <= '0;
    end else begin
      for (int p = 0; p < PARTS; p++) begin
        part_count[p] <= part_count_nxt[p];
        part_full_r[p] <= part_count_nxt[p] >= PART_COUNT_W'(WBB_PART_MAX);
        part_full_after_alloc_r[p] <= part_count_nxt[p] >= PART_COUNT_W'(WBB_PART_MAX - 1);
        count_alloc_r[p] <= (cmd_alloc && !i_cmd.held && i_cmd.alloc_part == part_t'(p)) ||
            (wt_alloc && i_wt.part == part_t'(p));
        count_hold_r[p] <= hold_ready && !hold_own && claim_part_r == part_t'(p);
      end
      hold_block_r <= hold_block;
    end
  end

  always_comb begin
    for (int p = 0; p < PARTS; p++) begin
      count_inc[p] = count_alloc_r[p] || (count_hold_r[p] && !hold_block_r);
      part_full[p] = count_inc[p] ? part_full_after_alloc_r[p] : part_full_r[p];
    end
  end

  assign o_part_ok = o_free_any ? ~part_full : '0;


  // Walk entries
  // The walk holds at most WBB_WALK_MAX entries, its write-backs and its held entry together. A
  // claim holds the next entry freed by a write response for the walk, but while the claim's
  // partition is at its cap only one of that partition's own, and while the walk is at its
  // limit only one of the walk's own. The held entry counts for the claim's partition from
  // then on, so its write-back does not count again. An own entry simply keeps its count, and
  // another partition's entry adds one, which we skip in a cycle where a request allocates for
  // the claim's partition, because a partition count takes one increment per cycle. Cancels
  // never free an entry while a claim waits, because no cancel happens during a clean or flush.
  always_comb begin
    walk_nxt = walk_r & ~freed;
    if (cmd_alloc && i_cmd.walk) begin
      walk_nxt = walk_nxt | alloc_onehot;
    end
  end

  always_comb begin
    walk_count_onehot = '0;
    for (int e = 0; e < WBB_ENTRIES; e++) begin
      if (walk_r[e]) begin
        walk_count_onehot = {walk_count_onehot[WBB_WALK_MAX-2:0], 1'b1};
      end
    end
  end

  assign walk_full = walk_count_onehot[WBB_WALK_MAX-1];

  // The hold is settled from registers and the write response alone, and an allocation by T3
  // in the same cycle only blocks it at the last gate. The entry and partition of the candidate
  // are registered whether it is taken or not, and the held flag and mask say whether it was.
  assign hold_own = part_r[b_entry] == claim_part_r;
  assign hold_ready = claim_r && !held_r && i_walk_busy && b_fire &&
      (!walk_full || walk_r[b_entry]) && (hold_own || !part_full[claim_part_r]);
  assign hold_block = (cmd_alloc && i_cmd.walk) ||
      (!hold_own && cmd_alloc && i_cmd.alloc_part == claim_part_r) ||
      (!hold_own && wt_alloc && i_wt.part == claim_part_r);
  assign hold_fire = hold_ready && !hold_block;
  assign held_clear = i_walk_claim.give_back || !i_walk_busy || take_held;

  always_comb begin
    for (int e = 0; e < WBB_ENTRIES; e++) begin
      held_mask_nxt[e] = (hold_fire && b_entry == wbb_idx_t'(e)) || (held_mask_r[e] && !held_clear);
    end
  end

  // An own entry's free is not counted, because the held entry keeps its count
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_freed_r <= '0;
      hold_own_r    <= 1'b0;
    end else begin
      count_freed_r <= freed;
      hold_own_r    <= hold_fire && hold_own;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      walk_r      <= '0;
      held_r      <= 1'b0;
      held_mask_r <= '0;
      claim_r     <= 1'b0;
      release_r   <= 1'b0;
    end else begin
      walk_r    <= walk_nxt;
      release_r <= held_r && (i_walk_claim.give_back || !i_walk_busy);
      held_r    <= hold_fire || (held_r && !held_clear);
      held_mask_r <= held_mask_nxt;
      if (i_walk_claim.claim && i_walk_busy) begin
        claim_r <= 1'b1;
      end else if (hold_fire || !i_walk_busy) begin
        claim_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (hold_ready) begin
      held_entry_r <= b_entry;
      held_part_r  <= claim_part_r;
    end
    if (i_walk_claim.claim) begin
      claim_part_r <= i_walk_claim.claim_part;
    end
    release_part_r <= held_part_r;
  end

  always_comb begin
    o_walk_wbb.room = !walk_full;
    o_walk_wbb.held = held_r;
    o_walk_wbb.held_entry = held_entry_r;
    o_walk_wbb.held_part = held_part_r;
  end

  // Status towards the tag pipeline
  // A full read queue hides every entry's full flag, so read hits replay until the queue drains.
  // An entry whose read hit still waits for the RAM port shows as reserved, so a command on it
  // replays, and it is woken in that cycle.
  // The full flag comes from registers only, because T3 acts on it in the same cycle. The
  // pending write and all-strobes flags are kept apart from the RAM write enable, which drives
  // the macros.
  logic [WBB_ENTRIES-1:0] write_pending_r;
  logic [WBB_ENTRIES-1:0] write_pending_nxt;
  logic [WBB_ENTRIES-1:0] strb_full_r;

  always_comb begin
    for (int e = 0; e < WBB_ENTRIES; e++) begin
      o_status[e].state = state_r[e];
      if (read_cmd_r && read_entry_r == wbb_idx_t'(e) && state_r[e] != WBB_FREE) begin
        o_status[e].state = WBB_RESERVED;
      end
      o_status[e].line = line_r[e];
      o_status[e].full = strb_full_r[e] && !read_full_r && !write_pending_r[e];
    end
  end

  // Write-through allocation
  // It takes the free entry only in a cycle where the tag pipeline neither allocates nor writes
  // data, and only below its partition's cap like every other allocation.

  assign victim_write = i_victim_valid && !cmd_writes_ram;
  assign o_victim_ready = victim_write;
  assign wt_alloc = i_wt_valid && o_free_any && !part_full[i_wt.part] && !cmd_alloc &&
      !cmd_writes_ram && !i_victim_valid;
  assign o_wt_ready = wt_alloc;

  // Drain selection
  // The oldest entry holding data whose line has no write in flight is read from the RAM while
  // the read hits leave the port free. It is launched unless the tag pipeline acts on it in this
  // cycle, in which case the read is dropped and the entry tried again. The pick leaves out the
  // entry whose RAM write is still in its register.
  logic     [WBB_ENTRIES-1:0] drain_ready;
  logic     [WBB_ENTRIES-1:0] drain_pick;
  logic     [WBB_ENTRIES-1:0] drain_launch;
  logic                       drain_fire;
  wbb_idx_t                   drain_entry;
  logic                       launch_slot_free;

  assign launch_slot_free = !launch_pending_r && (!aw_valid_r || i_m_awready)
      && (!w_valid_r || i_m_wready);

  always_comb begin
    for (int e = 0; e < WBB_ENTRIES; e++) begin
      drain_ready[e] = state_r[e] == WBB_DATA && !blocked_r[e] && !write_pending_r[e];
    end
    for (int e = 0; e < WBB_ENTRIES; e++) begin
      drain_pick[e] = drain_ready[e] && !(|(drain_ready & older_r[e]));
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

  logic drain_read;

  assign drain_read = |drain_pick && !read_cmd_r && launch_slot_free && i_init_done;

  always_comb begin
    for (int e = 0; e < WBB_ENTRIES; e++) begin
      drain_launch[e] = drain_read && drain_pick[e] && !cmd_touches[e];
    end
  end

  assign drain_fire = |drain_launch;

  // RAM port use
  always_comb begin
    ram_rd_en   = read_cmd_r || drain_read;
    ram_rd_addr = read_cmd_r ? read_entry_r : drain_entry;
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

  // Pending write flags, decoded per entry so that the late command only steers the last mux
  always_comb begin
    for (int e = 0; e < WBB_ENTRIES; e++) begin
      if (cmd_writes_ram) begin
        write_pending_nxt[e] = cmd_merge ? i_cmd.action_entry == wbb_idx_t'(e) :
            o_free_index == wbb_idx_t'(e);
      end else if (i_victim_valid) begin
        write_pending_nxt[e] = i_victim.entry == wbb_idx_t'(e);
      end else begin
        write_pending_nxt[e] = wt_alloc && o_free_index == wbb_idx_t'(e);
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

  // Write response

  assign o_m_bready = i_rst_n;
  assign b_fire     = i_m_bvalid;
  assign b_entry    = wbb_idx_t'(i_m_bid);

  // Entry next state
  // The state of each entry is worked out for each way the command of the cycle can act on it,
  // from registers and the other inputs, and the command only picks the result at the end.
  logic       [WBB_ENTRIES-1:0] b_hit;
  logic       [WBB_ENTRIES-1:0] victim_hit;
  logic       [WBB_ENTRIES-1:0] cancel_hit;
  wbb_state_e                   state_quiet            [WBB_ENTRIES];
  wbb_state_e                   state_no_victim        [WBB_ENTRIES];
  wbb_state_e                   state_touched          [WBB_ENTRIES];
  wbb_state_e                   state_touched_no_victim[WBB_ENTRIES];
  wbb_state_e                   alloc_state;

  assign alloc_state = (cmd_alloc && !i_cmd.alloc_data) ? WBB_RESERVED : WBB_DATA;

  always_comb begin
    for (int e = 0; e < WBB_ENTRIES; e++) begin
      b_hit[e] = b_fire && b_entry == wbb_idx_t'(e);
      victim_hit[e] = i_victim_valid && i_victim.entry == wbb_idx_t'(e);
      cancel_hit[e] = cmd_cancel && i_cmd.action_entry == wbb_idx_t'(e);

      // Untouched by the command
      state_no_victim[e] = state_r[e];
      if (drain_read && drain_pick[e]) begin
        state_no_victim[e] = WBB_SENT;
      end
      if (b_hit[e]) begin
        state_no_victim[e] = WBB_FREE;
      end
      state_quiet[e] = state_no_victim[e];
      if (victim_hit[e] && !b_hit[e] && !(drain_read && drain_pick[e])) begin
        state_quiet[e] = WBB_DATA;
      end

      // Touched by a merge or a read, so not launched
      state_touched_no_victim[e] = b_hit[e] ? WBB_FREE : state_r[e];
      state_touched[e] = state_touched_no_victim[e];
      if (victim_hit[e] && !b_hit[e]) begin
        state_touched[e] = WBB_DATA;
      end

      // Late choice
      if (alloc_hit[e]) begin
        state_nxt[e] = alloc_state;
      end else if (cancel_hit[e]) begin
        state_nxt[e] = WBB_FREE;
      end else if (cmd_touches[e]) begin
        state_nxt[e] = cmd_writes_ram ? state_touched_no_victim[e] : state_touched[e];
      end else begin
        state_nxt[e] = cmd_writes_ram ? state_no_victim[e] : state_quiet[e];
      end
    end
  end

  // Free entries of the next cycle. A victim or a launch never meets a free entry.
  always_comb begin
    for (int e = 0; e < WBB_ENTRIES; e++) begin
      free_state_nxt[e] = !alloc_hit[e] && (state_r[e] == WBB_FREE || b_hit[e] || cancel_hit[e]);
      free_mask_nxt[e] = free_state_nxt[e] && !(cmd_read && i_cmd.action_entry == wbb_idx_t'(e)) &&
          !held_mask_nxt[e];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      free_mask_r  <= '1;
      free_state_r <= '1;
    end else begin
      free_mask_r  <= free_mask_nxt;
      free_state_r <= free_state_nxt;
    end
  end

  always_comb begin
    blocked_nxt = blocked_r;
    wake        = '0;
    freed       = '0;
    for (int e = 0; e < WBB_ENTRIES; e++) begin
      older_nxt[e] = older_r[e];
    end

    // Victim data arrival
    if (victim_write) begin
      wake[i_victim.entry] = 1'b1;
    end

    // Cancel by an overtaking full-line write
    // The entries of its line are released one cycle later, from a register, which only delays
    // their drain.
    if (cmd_cancel) begin
      wake[i_cmd.action_entry]  = 1'b1;
      freed[i_cmd.action_entry] = 1'b1;
    end
    if (cancel_r) begin
      for (int e = 0; e < WBB_ENTRIES; e++) begin
        if (state_r[e] != WBB_FREE && line_r[e] == line_r[cancel_entry_r]) begin
          blocked_nxt[e] = 1'b0;
        end
      end
    end

    // Launch
    for (int e = 0; e < WBB_ENTRIES; e++) begin
      if (drain_launch[e]) begin
        wake[e] = 1'b1;
      end
    end

    // Completion, which releases a later entry of the same line
    if (b_fire) begin
      wake[b_entry]  = 1'b1;
      freed[b_entry] = 1'b1;
      for (int e = 0; e < WBB_ENTRIES; e++) begin
        if (state_r[e] != WBB_FREE && line_r[e] == line_r[b_entry]) begin
          blocked_nxt[e] = 1'b0;
        end
      end
    end

    // Allocation
    // The age rows and columns of every free entry are written in every cycle, taken or not, so
    // that the late allocation does not fan out to them. Only entries holding data read them.
    for (int e = 0; e < WBB_ENTRIES; e++) begin
      if (alloc_hit[e]) begin
        blocked_nxt[e] = 1'b0;
      end
    end
    for (int f = 0; f < WBB_ENTRIES; f++) begin
      if (free_state_r[f]) begin
        for (int e = 0; e < WBB_ENTRIES; e++) begin
          older_nxt[f][e] = !free_state_r[e];
          older_nxt[e][f] = 1'b0;
        end
      end
    end

    // The entry allocated in the last cycle is blocked by any other entry of its line that is
    // still there. It cannot drain before this, because its data is not yet in the RAM.
    if (block_check_r) begin
      for (int e = 0; e < WBB_ENTRIES; e++) begin
        if (wbb_idx_t'(e) != block_entry_r && state_r[e] != WBB_FREE
            && line_r[e] == line_r[block_entry_r] && !(b_fire && b_entry == wbb_idx_t'(e))) begin
          blocked_nxt[block_entry_r] = 1'b1;
        end
      end
    end

    // A read hit waiting for the RAM port hides its entry for one cycle
    if (read_cmd_r) begin
      wake[read_entry_r] = 1'b1;
    end

    // The read queue draining lets every read hit try again
    if (read_full_r && !read_full_nxt) begin
      for (int e = 0; e < WBB_ENTRIES; e++) begin
        if (state_r[e] == WBB_DATA || state_r[e] == WBB_SENT) begin
          wake[e] = 1'b1;
        end
      end
    end
  end

  // Entry registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int e = 0; e < WBB_ENTRIES; e++) begin
        state_r[e] <= WBB_FREE;
        older_r[e] <= '0;
      end
      blocked_r     <= '0;
      o_wake        <= '0;
      o_freed       <= '0;
      block_check_r <= 1'b0;
      cancel_r      <= 1'b0;
    end else begin
      for (int e = 0; e < WBB_ENTRIES; e++) begin
        state_r[e] <= state_nxt[e];
        older_r[e] <= older_nxt[e];
      end
      blocked_r     <= blocked_nxt;
      o_wake        <= wake;
      o_freed       <= freed;
      block_check_r <= alloc_fire;
      cancel_r      <= cmd_cancel;
    end
  end

  always_ff @(posedge i_clk) begin
    if (alloc_fire) begin
      block_entry_r <= alloc_entry;
    end
    if (cmd_cancel) begin
      cancel_entry_r <= i_cmd.action_entry;
    end
  end

  // Entry payload
  line_strb_t strb_written;

  assign strb_written = ram_wr_strb | (strb_r[ram_wr_addr_r] & {STRB_W{ram_wr_merge_r}});

  // The line and partition of every free entry are written in every cycle, taken or not, so
  // that the late allocation only steers the data. Every reader of a line or a partition looks
  // only at entries that are not free. The free states have their own register, to keep this
  // load off the free mask, which starts the paths through T3.
  // The strobes follow the RAM write, one cycle after its command. A reserved entry keeps
  // old strobes until its victim arrives, which sets them all.
  always_ff @(posedge i_clk) begin
    for (int e = 0; e < WBB_ENTRIES; e++) begin
      if (free_state_r[e]) begin
        line_r[e] <= alloc_line;
        part_r[e] <= alloc_part;
      end
    end
    if (ram_wr_en_r) begin
      strb_r[ram_wr_addr_r] <= strb_written;
    end
  end

  // All strobes set
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      strb_full_r <= '0;
    end else if (ram_wr_en_r) begin
      strb_full_r[ram_wr_addr_r] <= &strb_written;
    end
  end

  // Read hits
  // The RAM is read in the cycle after the command, before any later merge can reach it, and the
  // entry is kept from reuse in that cycle, so the bytes returned are those of the command cycle.
  logic read_push;
  logic read_pop;

  assign read_push = read_pending_r;
  assign read_pop = o_rdata_valid && i_rdata_ready;

  // Space is judged on every read already accepted, so an accepted read always finds a queue entry
  assign read_full_nxt = (read_count_r + READ_COUNT_W'(read_push) - READ_COUNT_W'(read_pop)
      + READ_COUNT_W'(read_cmd_r) + READ_COUNT_W'(cmd_read)) >= READ_COUNT_W'(READ_QUEUE_DEPTH);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_cmd_r     <= 1'b0;
      read_hide_r    <= '0;
      read_pending_r <= 1'b0;
      read_count_r   <= '0;
      read_head_r    <= '0;
      read_tail_r    <= '0;
      read_full_r    <= 1'b0;
    end else begin
      read_cmd_r <= cmd_read;
      for (int e = 0; e < WBB_ENTRIES; e++) begin
        read_hide_r[e] <= cmd_read && i_cmd.action_entry == wbb_idx_t'(e);
      end
      read_pending_r <= read_cmd_r;
      if (read_push) begin
        read_tail_r <= read_tail_r + 1'b1;
      end
      if (read_pop) begin
        read_head_r <= read_head_r + 1'b1;
      end
      read_count_r <= read_count_r + READ_COUNT_W'(read_push) - READ_COUNT_W'(read_pop);
      read_full_r  <= read_full_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    read_entry_r       <= i_cmd.action_entry;
    read_cmd_tracker_r <= i_cmd.tracker;
    read_tracker_r     <= read_cmd_tracker_r;
    if (read_push) begin
      read_queue_r[read_tail_r].tracker <= read_tracker_r;
      read_queue_r[read_tail_r].error   <= 1'b0;
      read_queue_r[read_tail_r].data    <= ram_rd_data;
    end
  end

  assign o_rdata_valid = read_count_r != '0;
  assign o_rdata       = read_queue_r[read_head_r];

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
      w_data_r   <= '0;
      w_strb_r   <= '0;
    end else if (launch_pending_r) begin
      aw_entry_r <= launch_entry_r;
      aw_line_r  <= line_r[launch_entry_r];
      w_data_r   <= ram_rd_data;
      w_strb_r   <= strb_r[launch_entry_r];
    end
  end

  assign o_m_awvalid = aw_valid_r;
  assign o_m_awid    = MEM_ID_W'(aw_entry_r);
  assign o_m_awaddr  = {aw_line_r, {OFFSET_W{1'b0}}};
  assign o_m_wvalid  = w_valid_r;
  assign o_m_wdata   = w_data_r;
  assign o_m_wstrb   = w_strb_r;

  // Write errors
  assign o_werr_valid = b_fire && i_m_bresp != RESP_OKAY;
  assign o_werr_line  = line_r[b_entry];

  // Assertions
`ifndef SYNTHESIS
  // Checks start at the first reset, because the state before it is unknown or random. The
  // flag is cleared at time zero, after a random start has filled the state.
  bit   reset_seen_r;
  logic check_off;

  initial reset_seen_r = 1'b0;

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      reset_seen_r <= 1'b1;
    end
  end

  assign check_off = !i_rst_n || !reset_seen_r;

  logic [WBB_ENTRIES-1:0] free_state;

  always_comb begin
    for (int e = 0; e < WBB_ENTRIES; e++) begin
      free_state[e] = state_r[e] == WBB_FREE;
    end
  end

  property p_stable_aw;
    @(posedge i_clk) disable iff (check_off) o_m_awvalid && !i_m_awready |=> o_m_awvalid && $stable(
        o_m_awaddr
    ) && $stable(
        o_m_awid
    );
  endproperty
  assert property (p_stable_aw);

  property p_stable_w;
    @(posedge i_clk) disable iff (check_off) o_m_wvalid && !i_m_wready |=> o_m_wvalid && $stable(
        o_m_wdata
    ) && $stable(
        o_m_wstrb
    );
  endproperty
  assert property (p_stable_w);

  property p_stable_read;
    @(posedge i_clk) disable iff (check_off) o_rdata_valid && !i_rdata_ready |=>
        o_rdata_valid && $stable(
        o_rdata
    );
  endproperty
  assert property (p_stable_read);

  assert property (@(posedge i_clk) disable iff (check_off)
      b_fire |-> state_r[b_entry] == WBB_SENT);
  assert property (@(posedge i_clk) disable iff (check_off)
      b_fire |-> i_m_bid[MEM_ID_W-1:WBB_W] == '0);
  assert property (@(posedge i_clk) disable iff (check_off)
      cmd_alloc && !i_cmd.held |-> o_free_any);

  // Walk entries and the claim
  a_held_only_for_walk :
  assert property (@(posedge i_clk) disable iff (check_off)
      cmd_alloc && i_cmd.held |-> i_cmd.walk && held_r && state_r[held_entry_r] == WBB_FREE);

  a_held_not_taken :
  assert property (@(posedge i_clk) disable iff (check_off)
      held_r && alloc_fire && !(cmd_alloc && i_cmd.held) |-> alloc_entry != held_entry_r);

  a_held_mask :
  assert property (@(posedge i_clk) disable iff (check_off)
      held_mask_r == (held_r ? WBB_ENTRIES'(1) << held_entry_r : '0));

  a_free_mask :
  assert property (@(posedge i_clk) disable iff (check_off)
      free_mask_r == (~(read_hide_r | held_mask_r) & free_state));

  a_free_state :
  assert property (@(posedge i_clk) disable iff (check_off) free_state_r == free_state);

  a_read_hide :
  assert property (@(posedge i_clk) disable iff (check_off)
      read_hide_r == (read_cmd_r ? WBB_ENTRIES'(1) << read_entry_r : '0));

  a_walk_limit :
  assert property (@(posedge i_clk) disable iff (check_off) $countones(
      walk_r
  ) + 32'(held_r) <= WBB_WALK_MAX);

  for (genvar p = 0; p < PARTS; p++) begin : g_part_cap
    a_part_cap :
    assert property (@(posedge i_clk) disable iff (check_off)
        part_count[p] <= PART_COUNT_W'(WBB_PART_MAX));
  end
  assert property (@(posedge i_clk) disable iff (check_off)
      i_victim_valid |-> state_r[i_victim.entry] == WBB_RESERVED);
  assert property (@(posedge i_clk) disable iff (check_off)
      cmd_merge || cmd_cancel |-> state_r[i_cmd.action_entry] == WBB_DATA);
  assert property (@(posedge i_clk) disable iff (check_off)
      cmd_read |-> state_r[i_cmd.action_entry] inside {WBB_DATA, WBB_SENT});
  assert property (@(posedge i_clk) disable iff (check_off)
      read_push |-> read_count_r < READ_COUNT_W'(READ_QUEUE_DEPTH) || read_pop);
  assert property (@(posedge i_clk) disable iff (check_off)
      read_cmd_r |-> state_r[read_entry_r] != WBB_RESERVED && !cmd_touches[read_entry_r]);
  assert property (@(posedge i_clk) disable iff (check_off)
      read_cmd_r |-> !(ram_wr_en_r && ram_wr_addr_r == read_entry_r));
  for (genvar e = 0; e < WBB_ENTRIES; e++) begin : g_flag_checks
    a_write_pending :
    assert property (@(posedge i_clk) disable iff (check_off)
        write_pending_r[e] == (ram_wr_en_r && ram_wr_addr_r == wbb_idx_t'(e)));
    a_strb_full :
    assert property (@(posedge i_clk) disable iff (check_off)
        state_r[e] inside {WBB_DATA, WBB_SENT} && !write_pending_r[e] |->
        strb_full_r[e] == &strb_r[e]);
  end
  // The strobes of an entry lag its RAM write by one cycle, which no read hit can see
  assert property (@(posedge i_clk) disable iff (check_off)
      cmd_read |-> !(ram_wr_en_r && ram_wr_addr_r == i_cmd.action_entry));

  // Entries of one line
  // Every write response unblocks all later entries of its line, so a third live entry of a
  // line could put two of its writes in flight. The keep rule of cleans and flushes and the
  // overtake of unsent entries only are what hold a line to two entries.
  logic [WBB_ENTRIES-1:0] same_line     [WBB_ENTRIES];
  logic [WBB_ENTRIES-1:0] same_line_sent[WBB_ENTRIES];
  logic [WBB_ENTRIES-1:0] aw_same_line;
  logic [WBB_ENTRIES-1:0] unanswered_r;
  logic [WBB_ENTRIES-1:0] b_onehot;

  always_comb begin
    for (int a = 0; a < WBB_ENTRIES; a++) begin
      for (int b = 0; b < WBB_ENTRIES; b++) begin
        same_line[a][b] = state_r[b] != WBB_FREE && line_r[b] == line_r[a];
        same_line_sent[a][b] = a != b && state_r[b] == WBB_SENT && line_r[b] == line_r[a];
      end
    end
  end

  for (genvar e = 0; e < WBB_ENTRIES; e++) begin : g_line_checks
    a_two_entries_per_line :
    assert property (@(posedge i_clk) disable iff (check_off) state_r[e] != WBB_FREE |-> $countones(
        same_line[e]
    ) <= 2);
    a_one_sent_per_line :
    assert property (@(posedge i_clk) disable iff (check_off)
        state_r[e] == WBB_SENT |-> same_line_sent[e] == '0);
  end

  // Writes downstream between AW and B
  assign b_onehot = b_fire ? WBB_ENTRIES'(1) << b_entry : '0;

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
      aw_same_line[e] = unanswered_r[e] && !b_onehot[e] && line_r[e] == aw_line_r;
    end
  end

  a_one_write_per_line :
  assert property (@(posedge i_clk) disable iff (check_off)
      o_m_awvalid && i_m_awready |-> aw_same_line == '0);
`endif

endmodule
