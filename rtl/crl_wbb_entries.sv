// Entries of the write-back buffer: their states, lines and partitions, the age order of the
// drain, allocation with the per-partition caps, and the entries of the maintenance walk. Every
// next state is worked out for each way the T3 command can act on it, and the late command only
// picks the result. The lowest free entry is kept in registers, prepared one cycle ahead, so that
// T3 starts from registers when it allocates.
module crl_wbb_entries
  import crl_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Decoded T3 command
    input logic                       i_cmd_alloc,
    input logic                       i_cmd_cancel,
    input logic                       i_cmd_read,
    input logic                       i_cmd_writes_ram,
    input logic     [WBB_ENTRIES-1:0] i_cmd_touches,
    // Only the allocation fields and the action entry are read here
    // verilator lint_off UNUSEDSIGNAL
    input wbb_cmd_t                   i_cmd,
    // verilator lint_on UNUSEDSIGNAL

    // Victim data and write-through of error fills
    input  logic       i_victim_valid,
    input  wbb_idx_t   i_victim_entry,
    input  logic       i_wt_valid,
    input  line_addr_t i_wt_line,
    input  part_t      i_wt_part,
    output logic       o_wt_alloc,

    // Free entry and per-partition caps
    output logic                       o_free_any,
    output wbb_idx_t                   o_free_index,
    output logic     [WBB_ENTRIES-1:0] o_free_onehot,
    output logic     [      PARTS-1:0] o_part_ok,

    // Entries of the maintenance walk
    input  logic        i_walk_busy,
    input  walk_claim_t i_walk_claim,
    output walk_wbb_t   o_walk_wbb,

    // Drain, write responses and read hits
    input logic     [WBB_ENTRIES-1:0] i_drain,
    input logic                       i_b_valid,
    input wbb_idx_t                   i_b_entry,
    input logic                       i_read_wait,
    input wbb_idx_t                   i_read_entry,
    input logic                       i_read_drained,

    // Entry state
    output wbb_state_e                   o_state  [WBB_ENTRIES],
    output line_addr_t                   o_line   [WBB_ENTRIES],
    output part_t                        o_part   [WBB_ENTRIES],
    output logic       [WBB_ENTRIES-1:0] o_blocked,
    output logic       [WBB_ENTRIES-1:0] o_older  [WBB_ENTRIES],

    // Wake-ups for waiting requests
    output logic [WBB_ENTRIES-1:0] o_wake,
    output logic [WBB_ENTRIES-1:0] o_freed
);

  localparam int unsigned PART_COUNT_W = $clog2(WBB_ENTRIES + 1);

  // Entry state
  wbb_state_e                   state_r        [WBB_ENTRIES];
  wbb_state_e                   state_nxt      [WBB_ENTRIES];
  line_addr_t                   line_r         [WBB_ENTRIES];
  part_t                        part_r         [WBB_ENTRIES];
  logic       [WBB_ENTRIES-1:0] blocked_r;
  logic       [WBB_ENTRIES-1:0] blocked_nxt;
  logic                         block_check_r;
  wbb_idx_t                     block_entry_r;
  logic                         cancel_r;
  wbb_idx_t                     cancel_entry_r;
  logic       [WBB_ENTRIES-1:0] older_r        [WBB_ENTRIES];
  logic       [WBB_ENTRIES-1:0] older_nxt      [WBB_ENTRIES];
  logic       [WBB_ENTRIES-1:0] wake;
  logic       [WBB_ENTRIES-1:0] freed;

  // Allocation
  logic                         wt_alloc;
  logic                         victim_write;
  wbb_idx_t                     alloc_entry;
  logic       [WBB_ENTRIES-1:0] alloc_onehot;
  logic       [WBB_ENTRIES-1:0] alloc_hit;
  logic                         alloc_fire;
  logic                         take_free;
  logic                         take_held;
  line_addr_t                   alloc_line;
  part_t                        alloc_part;

  // Free entry
  logic                         free_any_r;
  wbb_idx_t                     free_index_r;
  logic       [WBB_ENTRIES-1:0] free_onehot_r;
  logic       [WBB_ENTRIES-1:0] free_state_nxt;
  logic       [WBB_ENTRIES-1:0] free_state_r;

  // Walk entries and the claim
  logic       [WBB_ENTRIES-1:0] walk_r;
  logic       [WBB_ENTRIES-1:0] walk_nxt;
  logic                         held_r;
  logic       [WBB_ENTRIES-1:0] held_mask_r;
  logic       [WBB_ENTRIES-1:0] held_mask_nxt;
  logic                         held_clear;
  logic                         held_release;
  logic                         hold_own_r;
  wbb_idx_t                     held_entry_r;
  part_t                        held_part_r;
  logic                         claim_r;
  part_t                        claim_part_r;
  logic                         release_r;
  part_t                        release_part_r;
  logic                         walk_full_r;
  logic                         walk_alloc;
  logic                         hold_ready;
  logic                         hold_block;
  logic                         hold_fire;
  logic                         hold_own;
  logic       [WBB_ENTRIES-1:0] count_freed_r;

  assign take_held = i_cmd_alloc && i_cmd.held;
  assign take_free = (i_cmd_alloc && !i_cmd.held) || wt_alloc;
  assign alloc_fire = i_cmd_alloc || wt_alloc;
  assign alloc_entry = take_held ? held_entry_r : free_index_r;

  // The entry state takes the allocation one-hot, so the late command only picks between two
  // registered masks
  assign alloc_onehot = take_held ? held_mask_r : free_onehot_r;
  assign alloc_hit = ({WBB_ENTRIES{take_free}} & free_onehot_r) |
      ({WBB_ENTRIES{take_held}} & held_mask_r);
  assign alloc_line = i_cmd_alloc ? i_cmd.alloc_line : i_wt_line;
  assign alloc_part = i_cmd_alloc ? i_cmd.alloc_part : i_wt_part;

  // Write-through allocation
  // It takes the free entry only in a cycle where the tag pipeline neither allocates nor writes
  // data, and only below its partition's cap like every other allocation.
  logic [PARTS-1:0] part_full;

  assign victim_write = i_victim_valid && !i_cmd_writes_ram;
  assign wt_alloc = i_wt_valid && free_any_r && !part_full[i_wt_part] && !i_cmd_alloc &&
      !i_cmd_writes_ram && !i_victim_valid;
  assign o_wt_alloc = wt_alloc;

  // Per-partition counts
  // The allocation is registered as it comes, because T3 decides it too late for the adders,
  // and counted one cycle later. So is a held entry of another partition, whose count is
  // registered before T3 can block the hold, together with the block. The cap is compared one
  // cycle ahead with and without the increment. Frees are counted one cycle late as well, which
  // only keeps a partition capped one cycle longer.
  logic [PART_COUNT_W-1:0] part_count              [PARTS];
  logic [PART_COUNT_W-1:0] part_count_nxt          [PARTS];
  logic [       PARTS-1:0] count_alloc_r;
  logic [       PARTS-1:0] count_hold_r;
  logic                    hold_block_r;
  logic [       PARTS-1:0] count_inc;
  logic [       PARTS-1:0] part_full_r;
  logic [       PARTS-1:0] part_full_after_alloc_r;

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
        count_alloc_r[p] <= (i_cmd_alloc && !i_cmd.held && i_cmd.alloc_part == part_t'(p)) ||
            (wt_alloc && i_wt_part == part_t'(p));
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

  assign o_part_ok  = free_any_r ? ~part_full : '0;

  // Walk entries
  // The walk holds at most WBB_WALK_MAX entries, its write-backs and its held entry together. A
  // claim holds the next entry freed by a write response for the walk, but while the claim's
  // partition is at its cap only one of that partition's own, and while the walk is at its
  // limit only one of the walk's own. The held entry counts for the claim's partition from
  // then on, so its write-back does not count again. An own entry simply keeps its count, and
  // another partition's entry adds one, which we skip in a cycle where a request allocates for
  // the claim's partition, because a partition count takes one increment per cycle. Cancels
  // never free an entry while a claim waits, because no cancel happens during a clean or flush.
  assign walk_alloc = i_cmd_alloc && i_cmd.walk;

  always_comb begin
    walk_nxt = walk_r & ~freed;
    if (walk_alloc) begin
      walk_nxt = walk_nxt | alloc_onehot;
    end
  end

  // The walk's limit is a register, because T3 reads it early. We count the walk entries a
  // cycle ahead and compare the count for each change that the write response and the late
  // command can make, a walk write-back adding one and a cancel of a walk entry taking one.
  logic [PART_COUNT_W-1:0] walk_count;
  logic                    b_walk;
  logic                    cancel_walk;
  logic                    full_if_alloc;
  logic                    full_if_alloc_cancel;
  logic                    full_if_none;
  logic                    full_if_cancel;
  logic                    walk_full_nxt;

  always_comb begin
    walk_count = '0;
    for (int e = 0; e < WBB_ENTRIES; e++) begin
      walk_count = walk_count + PART_COUNT_W'(walk_r[e]);
    end
  end

  assign b_walk = i_b_valid && walk_r[i_b_entry];
  assign full_if_alloc = walk_count + PART_COUNT_W'(!b_walk) >= PART_COUNT_W'(WBB_WALK_MAX);
  assign full_if_alloc_cancel = walk_count >= PART_COUNT_W'(WBB_WALK_MAX + 32'(b_walk));
  assign full_if_none = full_if_alloc_cancel;
  assign full_if_cancel = walk_count >= PART_COUNT_W'(WBB_WALK_MAX + 1 + 32'(b_walk));

  // Late choice
  assign cancel_walk = i_cmd_cancel && walk_r[i_cmd.action_entry];
  assign walk_full_nxt = walk_alloc ? (cancel_walk ? full_if_alloc_cancel : full_if_alloc) :
      (cancel_walk ? full_if_cancel : full_if_none);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      walk_full_r <= 1'b0;
    end else begin
      walk_full_r <= walk_full_nxt;
    end
  end

  // The hold is settled from registers and the write response alone, and an allocation by T3
  // in the same cycle only blocks it at the last gate. The entry and partition of the candidate
  // are registered whether it is taken or not, and the held flag and mask say whether it was.
  assign hold_own = part_r[i_b_entry] == claim_part_r;
  assign hold_ready = claim_r && !held_r && i_walk_busy && i_b_valid &&
      (!walk_full_r || walk_r[i_b_entry]) && (hold_own || !part_full[claim_part_r]);
  assign hold_block = (i_cmd_alloc && i_cmd.walk) ||
      (!hold_own && i_cmd_alloc && i_cmd.alloc_part == claim_part_r) ||
      (!hold_own && wt_alloc && i_wt_part == claim_part_r);
  assign hold_fire = hold_ready && !hold_block;
  assign held_clear = i_walk_claim.give_back || !i_walk_busy || take_held;
  assign held_release = held_r && !take_held && (i_walk_claim.give_back || !i_walk_busy);

  always_comb begin
    for (int e = 0; e < WBB_ENTRIES; e++) begin
      held_mask_nxt[e] = (hold_fire && i_b_entry == wbb_idx_t'(e)) ||
          (held_mask_r[e] && !held_clear);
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
      walk_r      <= walk_nxt;
      release_r   <= held_r && (i_walk_claim.give_back || !i_walk_busy);
      held_r      <= hold_fire || (held_r && !held_clear);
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
      held_entry_r <= i_b_entry;
      held_part_r  <= claim_part_r;
    end
    if (i_walk_claim.claim) begin
      claim_part_r <= i_walk_claim.claim_part;
    end
    release_part_r <= held_part_r;
  end

  always_comb begin
    o_walk_wbb.room = !walk_full_r;
    o_walk_wbb.held = held_r;
    o_walk_wbb.held_entry = held_entry_r;
    o_walk_wbb.held_part = held_part_r;
  end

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

  assign alloc_state = (i_cmd_alloc && !i_cmd.alloc_data) ? WBB_RESERVED : WBB_DATA;

  always_comb begin
    for (int e = 0; e < WBB_ENTRIES; e++) begin
      b_hit[e] = i_b_valid && i_b_entry == wbb_idx_t'(e);
      victim_hit[e] = i_victim_valid && i_victim_entry == wbb_idx_t'(e);
      cancel_hit[e] = i_cmd_cancel && i_cmd.action_entry == wbb_idx_t'(e);

      // Untouched by the command
      state_no_victim[e] = state_r[e];
      if (i_drain[e]) begin
        state_no_victim[e] = WBB_SENT;
      end
      if (b_hit[e]) begin
        state_no_victim[e] = WBB_FREE;
      end
      state_quiet[e] = state_no_victim[e];
      if (victim_hit[e] && !b_hit[e] && !i_drain[e]) begin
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
      end else if (i_cmd_touches[e]) begin
        state_nxt[e] = i_cmd_writes_ram ? state_touched_no_victim[e] : state_touched[e];
      end else begin
        state_nxt[e] = i_cmd_writes_ram ? state_no_victim[e] : state_quiet[e];
      end
    end
  end

  // Free states of the next cycle. A victim or a launch never meets a free entry.
  always_comb begin
    for (int e = 0; e < WBB_ENTRIES; e++) begin
      free_state_nxt[e] = !alloc_hit[e] && (state_r[e] == WBB_FREE || b_hit[e] || cancel_hit[e]);
    end
  end

  // Next free entry
  // An entry that is free and not held stays free unless it is allocated, and only the
  // registered lowest one can be. We find the lowest of those entries with and without it a
  // cycle ahead. The entries that may join them (the one of a write response, the cancelled
  // one and the released held one) are compared against them early, and the late command
  // only enables the candidates and picks the lowest. The response's entry stays out while a
  // read hit waits on it or the walk holds it.
  logic [WBB_ENTRIES-1:0] stay;
  logic [WBB_ENTRIES-1:0] keep_first;
  logic [WBB_ENTRIES-1:0] rest_first;
  logic [WBB_ENTRIES-1:0] b_onehot;
  logic [WBB_ENTRIES-1:0] cancel_onehot;
  logic                   b_below_keep;
  logic                   b_below_rest;
  logic                   cancel_below_keep;
  logic                   cancel_below_rest;
  logic                   held_below_keep;
  logic                   held_below_rest;
  logic                   b_below_cancel;
  logic                   b_below_held;
  logic                   cancel_below_held;

  // Lowest set bit of a mask, and the bits below the lowest set bit
  function automatic logic [WBB_ENTRIES-1:0] lowest(input logic [WBB_ENTRIES-1:0] mask);
    return mask & (~mask + 1'b1);
  endfunction

  function automatic logic [WBB_ENTRIES-1:0] below(input logic [WBB_ENTRIES-1:0] mask);
    return (mask - 1'b1) & ~mask;
  endfunction

  function automatic wbb_idx_t index_of(input logic [WBB_ENTRIES-1:0] onehot);
    wbb_idx_t index;
    index = '0;
    for (int e = 0; e < WBB_ENTRIES; e++) begin
      index |= onehot[e] ? wbb_idx_t'(e) : '0;
    end
    return index;
  endfunction

  always_comb begin
    for (int e = 0; e < WBB_ENTRIES; e++) begin
      stay[e] = state_r[e] == WBB_FREE && !held_mask_r[e];
    end
    keep_first = lowest(stay);
    rest_first = lowest(stay & ~free_onehot_r);
    b_onehot = i_b_valid ? WBB_ENTRIES'(1) << i_b_entry : '0;
    cancel_onehot = WBB_ENTRIES'(1) << i_cmd.action_entry;

    b_below_keep = |(b_onehot & below(keep_first));
    b_below_rest = |(b_onehot & below(rest_first));
    cancel_below_keep = |(cancel_onehot & below(keep_first));
    cancel_below_rest = |(cancel_onehot & below(rest_first));
    held_below_keep = |(held_mask_r & below(keep_first));
    held_below_rest = |(held_mask_r & below(rest_first));
    b_below_cancel = |(b_onehot & below(cancel_onehot));
    b_below_held = |(b_onehot & below(held_mask_r));
    cancel_below_held = |(cancel_onehot & below(held_mask_r));
  end

  // Late choice
  logic                   base_any;
  logic [WBB_ENTRIES-1:0] base_first;
  logic                   b_below_base;
  logic                   cancel_below_base;
  logic                   held_below_base;
  logic                   b_join;
  logic                   base_wins;
  logic                   b_wins;
  logic                   cancel_wins;
  logic                   held_wins;
  logic                   free_any_nxt;
  logic [WBB_ENTRIES-1:0] free_onehot_nxt;

  always_comb begin
    base_first = take_free ? rest_first : keep_first;
    base_any = |base_first;
    b_below_base = take_free ? b_below_rest : b_below_keep;
    cancel_below_base = take_free ? cancel_below_rest : cancel_below_keep;
    held_below_base = take_free ? held_below_rest : held_below_keep;
    b_join = i_b_valid && !(i_cmd_read && i_cmd.action_entry == i_b_entry) && !hold_fire;

    base_wins = base_any && !(b_join && b_below_base) && !(i_cmd_cancel && cancel_below_base) &&
        !(held_release && held_below_base);
    b_wins = b_join && !(base_any && !b_below_base) && !(i_cmd_cancel && !b_below_cancel) &&
        !(held_release && !b_below_held);
    cancel_wins = i_cmd_cancel && !(base_any && !cancel_below_base) &&
        !(b_join && b_below_cancel) && !(held_release && !cancel_below_held);
    held_wins = held_release && !(base_any && !held_below_base) && !(b_join && b_below_held) &&
        !(i_cmd_cancel && cancel_below_held);

    free_onehot_nxt = ({WBB_ENTRIES{base_wins}} & base_first) |
        ({WBB_ENTRIES{b_wins}} & b_onehot) | ({WBB_ENTRIES{cancel_wins}} & cancel_onehot) |
        ({WBB_ENTRIES{held_wins}} & held_mask_r);
    free_any_nxt = base_any || b_join || i_cmd_cancel || held_release;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      free_any_r    <= 1'b1;
      free_onehot_r <= WBB_ENTRIES'(1);
      free_index_r  <= '0;
      free_state_r  <= '1;
    end else begin
      free_any_r    <= free_any_nxt;
      free_onehot_r <= free_onehot_nxt;
      free_index_r  <= index_of(free_onehot_nxt);
      free_state_r  <= free_state_nxt;
    end
  end

  assign o_free_any    = free_any_r;
  assign o_free_index  = free_index_r;
  assign o_free_onehot = free_onehot_r;

  // Blocking, age order and wake-ups
  always_comb begin
    blocked_nxt = blocked_r;
    wake        = '0;
    freed       = '0;
    for (int e = 0; e < WBB_ENTRIES; e++) begin
      older_nxt[e] = older_r[e];
    end

    // Victim data arrival
    if (victim_write) begin
      wake[i_victim_entry] = 1'b1;
    end

    // Cancel by an overtaking full-line write
    // The entries of its line are released one cycle later, from a register, which only delays
    // their drain.
    if (i_cmd_cancel) begin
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
      if (i_drain[e] && !i_cmd_touches[e]) begin
        wake[e] = 1'b1;
      end
    end

    // Completion, which releases a later entry of the same line
    if (i_b_valid) begin
      wake[i_b_entry]  = 1'b1;
      freed[i_b_entry] = 1'b1;
      for (int e = 0; e < WBB_ENTRIES; e++) begin
        if (state_r[e] != WBB_FREE && line_r[e] == line_r[i_b_entry]) begin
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
            && line_r[e] == line_r[block_entry_r] && !(i_b_valid && i_b_entry == wbb_idx_t'(e))) begin
          blocked_nxt[block_entry_r] = 1'b1;
        end
      end
    end

    // A read hit waiting for the RAM port hides its entry for one cycle
    if (i_read_wait) begin
      wake[i_read_entry] = 1'b1;
    end

    // The read queue draining lets every read hit try again
    if (i_read_drained) begin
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
      cancel_r      <= i_cmd_cancel;
    end
  end

  always_ff @(posedge i_clk) begin
    if (alloc_fire) begin
      block_entry_r <= alloc_entry;
    end
    if (i_cmd_cancel) begin
      cancel_entry_r <= i_cmd.action_entry;
    end
  end

  // The line and partition of every free entry are written in every cycle, taken or not, so
  // that the late allocation only steers the data. Every reader of a line or a partition looks
  // only at entries that are not free. The free states have their own register, to keep this
  // load off the free entry registers, which start the paths through T3.
  always_ff @(posedge i_clk) begin
    for (int e = 0; e < WBB_ENTRIES; e++) begin
      if (free_state_r[e]) begin
        line_r[e] <= alloc_line;
        part_r[e] <= alloc_part;
      end
    end
  end

  assign o_state   = state_r;
  assign o_line    = line_r;
  assign o_part    = part_r;
  assign o_blocked = blocked_r;
  assign o_older   = older_r;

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

  // Free mask as the plain rule gives it. An entry freed while its read hit waits for the RAM
  // port is not handed out before the read, nor is the walk's held entry.
  logic [WBB_ENTRIES-1:0] free_state;
  logic [WBB_ENTRIES-1:0] free_mask_nxt;
  logic [WBB_ENTRIES-1:0] free_mask_r;

  always_comb begin
    for (int e = 0; e < WBB_ENTRIES; e++) begin
      free_state[e] = state_r[e] == WBB_FREE;
      free_mask_nxt[e] = free_state_nxt[e] && !(i_cmd_read && i_cmd.action_entry == wbb_idx_t'(e))
          && !held_mask_nxt[e];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      free_mask_r <= '1;
    end else begin
      free_mask_r <= free_mask_nxt;
    end
  end

  a_free_first :
  assert property (@(posedge i_clk) disable iff (check_off) free_onehot_r == lowest(
      free_mask_r
  ) && free_any_r == (free_mask_r != '0));

  a_free_index :
  assert property (@(posedge i_clk) disable iff (check_off) free_index_r == index_of(
      free_onehot_r
  ));

  a_free_state :
  assert property (@(posedge i_clk) disable iff (check_off) free_state_r == free_state);

  a_alloc_free :
  assert property (@(posedge i_clk) disable iff (check_off)
      i_cmd_alloc && !i_cmd.held |-> free_any_r);

  // Walk entries and the claim
  a_held_only_for_walk :
  assert property (@(posedge i_clk) disable iff (check_off)
      i_cmd_alloc && i_cmd.held |-> i_cmd.walk && held_r && state_r[held_entry_r] == WBB_FREE);

  a_held_not_taken :
  assert property (@(posedge i_clk) disable iff (check_off)
      held_r && alloc_fire && !(i_cmd_alloc && i_cmd.held) |-> alloc_entry != held_entry_r);

  a_held_mask :
  assert property (@(posedge i_clk) disable iff (check_off)
      held_mask_r == (held_r ? WBB_ENTRIES'(1) << held_entry_r : '0));

  a_walk_full :
  assert property (@(posedge i_clk) disable iff (check_off) walk_full_r == ($countones(
      walk_r
  ) >= WBB_WALK_MAX));

  a_walk_limit :
  assert property (@(posedge i_clk) disable iff (check_off) $countones(
      walk_r
  ) + 32'(held_r) <= WBB_WALK_MAX);

  for (genvar p = 0; p < PARTS; p++) begin : g_part_cap
    a_part_cap :
    assert property (@(posedge i_clk) disable iff (check_off)
        part_count[p] <= PART_COUNT_W'(WBB_PART_MAX));
  end

  // Command and input states
  a_victim_reserved :
  assert property (@(posedge i_clk) disable iff (check_off)
      i_victim_valid |-> state_r[i_victim_entry] == WBB_RESERVED);

  a_action_data :
  assert property (@(posedge i_clk) disable iff (check_off)
      i_cmd_touches[i_cmd.action_entry] && !i_cmd_read |-> state_r[i_cmd.action_entry] == WBB_DATA);

  a_read_state :
  assert property (@(posedge i_clk) disable iff (check_off)
      i_cmd_read |-> state_r[i_cmd.action_entry] inside {WBB_DATA, WBB_SENT});

  a_read_wait_state :
  assert property (@(posedge i_clk) disable iff (check_off)
      i_read_wait |-> state_r[i_read_entry] != WBB_RESERVED && !i_cmd_touches[i_read_entry]);

  // Entries of one line
  // Every write response unblocks all later entries of its line, so a third live entry of a
  // line could put two of its writes in flight. The keep rule of cleans and flushes and the
  // overtake of unsent entries only are what hold a line to two entries.
  logic [WBB_ENTRIES-1:0] same_line     [WBB_ENTRIES];
  logic [WBB_ENTRIES-1:0] same_line_sent[WBB_ENTRIES];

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
`endif

endmodule
