// Maintenance ops in the tag pipeline. In T2 we find the ways of the op that hold a line in
// scope, leave those with a pending fill, and plan the op's work on the rest: at most one
// dirty line written back per op, and for an invalidate or flush every other line that may go
// invalidated at once. A set's first visit records the tags of its ways, and later visits only
// take a way that still holds its recorded line. T3 carries the plan out, or replays the whole
// op when a change ahead of it or a missing WBB entry or bank queue slot stops it, and reports
// the ways still to do.
module crl_tag_maint
  import crl_pkg::*;
#(
    parameter  int unsigned SETS  = 2048,
    localparam int unsigned SET_W = $clog2(SETS),
    localparam int unsigned TAG_W = LINE_ADDR_W - SET_W
) (
    input logic i_clk,
    input logic i_rst_n,

    // T2
    input logic                   i_t2_valid,
    input maint_op_t              i_t2_op,
    input way_mask_t              i_valid_ways,
    input part_t                  i_owners    [WAYS],
    input logic       [TAG_W-1:0] i_tags      [WAYS],
    input set_state_t             i_t2_state,
    input way_mask_t              i_pending,

    // T3
    input logic                   i_t3_valid,
    input logic                   i_stale,
    input logic                   i_state_ahead,
    input set_state_t             i_t3_state,
    input logic                   i_wbb_free_any,
    input wbb_idx_t               i_wbb_free_index,
    input logic       [PARTS-1:0] i_wbb_part_ok,
    input logic       [BANKS-1:0] i_bank_space,
    input walk_wbb_t              i_walk_wbb,

    output logic          o_done_valid,
    output way_mask_t     o_remaining,
    output maint_report_t o_report,
    output logic          o_replay_event,
    output logic          o_bank_refused,
    output walk_claim_t   o_walk_claim,

    // Commands and array writes
    output logic                 o_wbb_cmd_valid,
    output wbb_cmd_t             o_wbb_cmd,
    output logic                 o_bank_req_valid,
    output bank_req_t            o_bank_req,
    output logic                 o_tag_write,
    output way_mask_t            o_tag_mask,
    output logic                 o_state_write,
    output set_state_t           o_state_word,
    output logic       [WAY_W:0] o_dec_counts     [PARTS],
    output logic                 o_count_writeback,
    output part_t                o_writeback_owner
);

  typedef logic [WAY_W:0] way_count_t;

  // T2 plan
  logic       [ TAG_W-1:0] record_tags   [ WAYS];
  way_mask_t               same_line;
  way_mask_t               in_scope;
  way_mask_t               handled;
  way_mask_t               dirty_handled;
  way_mask_t               pick;
  way_t                    pick_way;
  part_t                   pick_owner;
  logic       [ TAG_W-1:0] pick_tag;
  logic                    writeback;
  way_mask_t               invalidate;
  way_mask_t               left;
  way_count_t              counts        [PARTS];

  // T3 registers
  set_t                    set_r;
  way_mask_t               ways_r;
  logic                    writeback_r;
  way_t                    pick_way_r;
  part_t                   pick_owner_r;
  line_addr_t              pick_line_r;
  way_mask_t               pick_r;
  way_mask_t               invalidate_r;
  way_mask_t               left_r;
  way_mask_t               pending_r;
  way_mask_t               in_scope_r;
  way_count_t              counts_r      [PARTS];

  // T3 decision
  logic                    use_held;
  logic                    wbb_ok;
  logic                    bank_ok;
  logic                    blocked;
  logic                    decided;
  logic                    go;
  logic       [BANK_W-1:0] bank;

  // Record of the set's lines
  // Every try of a first visit takes the tags again, so the record matches the visit that
  // decides. The ways that visit leaves come back to the engine, which keeps the mask.
  always_ff @(posedge i_clk) begin
    if (i_t2_valid && i_t2_op.first) begin
      record_tags <= i_tags;
    end
  end

  always_comb begin
    for (int way = 0; way < WAYS; way++) begin
      same_line[way] = i_t2_op.first || (i_tags[way] == record_tags[way]);
    end
  end

  // Ways in scope and the plan for them
  always_comb begin
    for (int way = 0; way < WAYS; way++) begin
      in_scope[way] = i_t2_op.ways[way] && i_valid_ways[way] && same_line[way] &&
          ((i_t2_op.scope != SCOPE_PART) || (i_owners[way] == i_t2_op.part));
    end
  end

  assign handled = in_scope & ~i_pending;

  always_comb begin
    for (int way = 0; way < WAYS; way++) begin
      dirty_handled[way] = handled[way] && i_t2_state[way].dirty;
    end
  end

  assign pick = dirty_handled & (~dirty_handled + WAYS'(1));
  assign writeback = (i_t2_op.kind != MAINT_INVALIDATE) && (pick != '0);

  always_comb begin
    pick_way   = '0;
    pick_owner = '0;
    pick_tag   = '0;
    for (int way = 0; way < WAYS; way++) begin
      if (pick[way]) begin
        pick_way |= way_t'(way);
        pick_owner |= i_owners[way];
        pick_tag |= i_tags[way];
      end
    end
  end

  // An invalidate takes every handled line, a flush the clean ones and the one written back
  always_comb begin
    case (i_t2_op.kind)
      MAINT_INVALIDATE: begin
        invalidate = handled;
        left = in_scope & i_pending;
      end
      MAINT_FLUSH: begin
        invalidate = (handled & ~dirty_handled) | pick;
        left = (in_scope & i_pending) | (dirty_handled & ~pick);
      end
      default: begin
        invalidate = '0;
        left = (in_scope & i_pending) | (dirty_handled & ~pick);
      end
    endcase
  end

  always_comb begin
    for (int part = 0; part < PARTS; part++) begin
      counts[part] = '0;
      for (int way = 0; way < WAYS; way++) begin
        counts[part] += way_count_t'(invalidate[way] && (i_owners[way] == part_t'(part)));
      end
    end
  end

  // T2 to T3
  always_ff @(posedge i_clk) begin
    if (i_t2_valid) begin
      set_r        <= i_t2_op.set;
      ways_r       <= i_t2_op.ways;
      writeback_r  <= writeback;
      pick_way_r   <= pick_way;
      pick_owner_r <= pick_owner;
      pick_line_r  <= line_addr_t'({pick_tag, i_t2_op.set[SET_W-1:0]});
      pick_r       <= pick;
      invalidate_r <= invalidate;
      left_r       <= left;
      pending_r    <= in_scope & i_pending;
      in_scope_r   <= in_scope;
      counts_r     <= counts;
    end
  end

  // T3 decision
  // Any change of the set ahead of the op replays it, because its plan came from the older
  // words. A replay keeps every way of the op for the next visit, and a refused write-back
  // keeps every way in scope. A write-back takes the walk's held entry when it is for the same
  // partition, and any other free entry only below the partition's cap and the walk's limit.
  assign bank = bank_of(set_r);
  assign use_held = i_walk_wbb.held && (i_walk_wbb.held_part == pick_owner_r);
  assign wbb_ok = use_held || (i_wbb_free_any && i_wbb_part_ok[pick_owner_r] && i_walk_wbb.room);
  assign bank_ok = i_bank_space[bank];
  assign blocked = i_stale || i_state_ahead;
  assign decided = i_t3_valid && !blocked && (!writeback_r || !wbb_ok || bank_ok);
  assign go = decided && (!writeback_r || wbb_ok);

  assign o_done_valid = i_t3_valid;

  always_comb begin
    if (go) begin
      o_remaining = left_r;
    end else if (decided) begin
      o_remaining = in_scope_r;
    end else begin
      o_remaining = ways_r;
    end
  end

  assign o_replay_event = i_t3_valid && blocked;
  assign o_bank_refused = i_t3_valid && !blocked && writeback_r && wbb_ok && !bank_ok;

  always_comb begin
    o_report.decided  = decided;
    o_report.pending  = decided ? pending_r : '0;
    o_report.wbb_wait = decided && !go;
  end

  // A refused write-back claims the next entry to free, and a decided op that leaves the
  // held entry unused gives it back
  always_comb begin
    o_walk_claim.claim = decided && !go;
    o_walk_claim.claim_part = pick_owner_r;
    o_walk_claim.give_back = decided && i_walk_wbb.held && !(go && writeback_r && use_held);
  end

  // Write-back of the picked line, allocated like a dirty victim
  always_comb begin
    o_wbb_cmd_valid = go && writeback_r;
    o_wbb_cmd = '0;
    o_wbb_cmd.alloc = 1'b1;
    o_wbb_cmd.alloc_line = pick_line_r;
    o_wbb_cmd.alloc_part = pick_owner_r;
    o_wbb_cmd.action = WBB_NONE;
    o_wbb_cmd.walk = 1'b1;
    o_wbb_cmd.held = use_held;
    o_bank_req_valid = go && writeback_r;
    o_bank_req = '0;
    o_bank_req.set = set_r;
    o_bank_req.way = pick_way_r;
    o_bank_req.victim_read = 1'b1;
    o_bank_req.victim_entry = use_held ? i_walk_wbb.held_entry : i_wbb_free_index;
  end

  // Array writes. Invalidated ways keep their RRPV, as after an error fill.
  always_comb begin
    o_tag_write = go && (invalidate_r != '0);
    o_tag_mask = invalidate_r;
    o_state_write = go && ((invalidate_r | pick_r) != '0);
    o_state_word = i_t3_state;
    for (int way = 0; way < WAYS; way++) begin
      if (invalidate_r[way] || pick_r[way]) begin
        o_state_word[way].dirty = 1'b0;
      end
      if (invalidate_r[way]) begin
        o_state_word[way].reuse = 1'b0;
      end
    end
  end

  // Counters
  always_comb begin
    for (int part = 0; part < PARTS; part++) begin
      o_dec_counts[part] = go ? counts_r[part] : '0;
    end
  end

  assign o_count_writeback = go && writeback_r;
  assign o_writeback_owner = pick_owner_r;

  // Assertions
  a_pick_one_hot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_t2_valid |-> $onehot0(pick));

  a_pending_untouched :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_t2_valid |-> ((invalidate | pick) & i_pending) == '0);

  a_remaining_within_op :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_done_valid |-> (o_remaining & ~ways_r) == '0);

  a_writeback_when_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_wbb_cmd_valid |-> i_walk_wbb.held || i_wbb_free_any);

  a_writeback_in_limits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_wbb_cmd_valid && !o_wbb_cmd.held |-> i_walk_wbb.room && i_wbb_part_ok[pick_owner_r]);

  a_claim_not_both :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(o_walk_claim.claim && o_wbb_cmd_valid));

  a_no_write_on_replay :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_t3_valid && blocked |-> !o_tag_write && !o_state_write && !o_wbb_cmd_valid);

endmodule
