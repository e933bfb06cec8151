// T3 of the tag pipeline and the T4 write register. We register the op's T2 results, check
// them against the changes of the op directly ahead, which sits in T4 now, and let the
// outcome unit decide an ingress or internal op and the maintenance unit a maintenance op.
// Their commands leave here, and their tag and state writes go to the T4 register.
module crl_tag_decision
  import crl_pkg::*;
#(
    parameter int unsigned SETS = 2048,
    parameter int unsigned MSHRS = 48,
    parameter bit PREDICTOR_EN = 1'b1,
    parameter bit JOIN_EN = 1'b1,
    parameter bit FEEDBACK_EN = 1'b1,
    localparam int unsigned SET_W = $clog2(SETS),
    localparam int unsigned TAG_W = LINE_ADDR_W - SET_W,
    localparam int unsigned TAG_WORD_W   = TAG_W + 1 + PART_W + CORE_W + 1 + (PREDICTOR_EN ? SIG_W : 0)
) (
    input logic i_clk,
    input logic i_rst_n,

    // verilator lint_off UNUSEDSIGNAL
    // Only the join setting is read, by an assertion
    input config_t i_config,
    // verilator lint_on UNUSEDSIGNAL

    // T2 op and its lookup
    input logic                         i_t2_valid,
    input logic                         i_t2_internal,
    input logic                         i_t2_maint,
    input issue_op_t                    i_t2_op,
    input maint_op_t                    i_t2_maint_op,
    input way_t                         i_t2_inval_way,
    input fill_idx_t                    i_t2_inval_slot,
    input logic                         i_t2_stale,
    input set_state_t                   i_t2_state,
    input tag_choice_t                  i_t2_choice,
    input way_mask_t                    i_t2_valid_ways,
    input way_mask_t                    i_t2_hits,
    input part_t                        i_t2_owners       [WAYS],
    input logic        [     TAG_W-1:0] i_t2_tags         [WAYS],
    input way_mask_t                    i_t2_candidates,
    input logic        [     PARTS-1:0] i_t2_alloc_one_hot,
    input logic        [     PARTS-1:0] i_t2_guard_parts,
    input logic                         i_t2_mshr_match,
    input logic        [     MSHRS-1:0] i_t2_mshr_matches,
    input mshr_idx_t                    i_t2_mshr_index,
    input way_mask_t                    i_t2_pending,
    input logic                         i_t2_fill_match,
    input fill_idx_t                    i_t2_fill_index,
    input logic        [FILL_SLOTS-1:0] i_t2_fill_pending,
    input logic                         i_t2_wbb_match,
    input wbb_idx_t                     i_t2_wbb_index,

    // Partition limits and register writes
    input logic [PARTS-1:0] i_onto_max,
    input logic [PARTS-1:0] i_onto_min,
    input logic             i_limits_unsure,
    input logic             i_config_changed,

    // Status of the other units
    input mshr_status_t             i_mshr_status     [      MSHRS],
    input logic                     i_mshr_free_any,
    input mshr_idx_t                i_mshr_free_index,
    input logic         [PARTS-1:0] i_mshr_demand_ok,
    input logic         [PARTS-1:0] i_mshr_prefetch_ok,
    input fill_status_t             i_fill_status     [ FILL_SLOTS],
    input wbb_status_t              i_wbb_status      [WBB_ENTRIES],
    input logic                     i_wbb_free_any,
    input wbb_idx_t                 i_wbb_free_index,
    input logic         [PARTS-1:0] i_wbb_part_ok,
    input logic         [BANKS-1:0] i_bank_space,
    input write_line_t              i_wdata,
    input logic                     i_keep_wbb,
    input walk_wbb_t                i_walk_wbb,

    // T3 op
    output logic             o_t3_valid,
    output logic [SET_W-1:0] o_t3_set,
    output logic             o_may_write_tag,

    // Commands
    output logic         o_result_valid,
    output t3_result_t   o_result,
    output logic         o_replay_event,
    output logic         o_maint_blocked,
    output logic         o_prefetch_ack_valid,
    output tracker_idx_t o_prefetch_ack_tracker,
    output logic         o_mshr_cmd_valid,
    output mshr_cmd_t    o_mshr_cmd,
    output logic         o_wbb_cmd_valid,
    output wbb_cmd_t     o_wbb_cmd,
    output logic         o_bank_req_valid,
    output bank_req_t    o_bank_req,
    output logic         o_inval_done_valid,
    output fill_idx_t    o_inval_done_slot,
    output logic         o_maint_done_valid,
    output way_mask_t    o_maint_remaining,

    // Maintenance report and WBB claim
    output maint_report_t o_maint_report,
    output walk_claim_t   o_walk_claim,

    // T4 write register
    output logic                        o_t4_tag_we,
    output logic                        o_t4_state_we,
    output logic       [     SET_W-1:0] o_t4_set,
    output way_mask_t                   o_t4_tag_mask,
    output logic       [TAG_WORD_W-1:0] o_t4_tag_word,
    output set_state_t                  o_t4_state,

    // Occupancy and statistics
    output logic            o_occ_inc,
    output part_t           o_occ_inc_part,
    output logic  [WAY_W:0] o_dec_counts     [PARTS],
    output logic            o_evict_other,
    output part_t           o_victim_owner,
    output part_t           o_request_part,
    output logic            o_count_hit,
    output logic            o_count_miss,
    output logic            o_count_eviction,
    output logic            o_count_writeback,

    // Predictor training and feedback
    output logic            o_train_valid,
    output pred_index_t     o_train_index,
    output logic            o_train_increment,
    output logic            o_feedback_valid,
    output feedback_event_t o_feedback
);

  typedef logic [SET_W-1:0] pipe_set_t;
  typedef logic [TAG_WORD_W-1:0] tag_word_t;

  // T3 registers
  tag_choice_t                      t3_choice_r;
  logic                             t3_valid_r;
  logic                             t3_internal_r;
  logic                             t3_maint_r;
  issue_op_t                        t3_op_r;
  way_t                             t3_inval_way_r;
  fill_idx_t                        t3_inval_slot_r;
  logic                             t3_inval_hit_r;
  part_t                            t3_inval_owner_r;
  logic                             t3_stale_r;
  logic                             t3_behind_r;
  logic                             t3_may_write_tag_r;
  set_state_t                       t3_state_r;
  logic                             t3_mshr_match_r;
  mshr_idx_t                        t3_mshr_index_r;
  logic            [     MSHRS-1:0] t3_mshr_matches_r;
  way_mask_t                        t3_pending_r;
  logic                             t3_fill_match_r;
  fill_idx_t                        t3_fill_index_r;
  logic            [FILL_SLOTS-1:0] t3_fill_pending_r;
  logic                             t3_wbb_match_r;
  wbb_idx_t                         t3_wbb_index_r;
  way_mask_t                        t3_candidates_r;
  logic            [     PARTS-1:0] t3_alloc_one_hot_r;
  logic            [     PARTS-1:0] t3_guard_parts_r;
  logic                             t3_unsure_r;

  // Checks of the op ahead
  pipe_set_t                        t2_set;
  logic                             t2_may_write_tag;
  pipe_set_t                        t3_set;
  logic                             t3_stale;
  logic                             t3_state_ahead;
  set_state_t                       t3_state;
  mshr_status_t                     t3_mshr;
  logic                             t3_limits_moved;
  logic                             t3_pending_freed;

  // Outcome
  logic                             tag_write;
  way_t                             tag_write_way;
  logic                             tag_write_valid;
  logic                             tag_write_prefetched;
  logic                             state_write;
  set_state_t                       state_word;
  logic                             occ_dec;
  part_t                            occ_dec_part;
  logic                             count_writeback;
  part_t                            victim_owner;
  logic                             feedback_valid;
  feedback_event_t                  feedback;
  logic                             outcome_replay_event;
  logic                             outcome_wbb_cmd_valid;
  wbb_cmd_t                         outcome_wbb_cmd;
  logic                             outcome_bank_req_valid;
  bank_req_t                        outcome_bank_req;

  // Maintenance
  logic                             maint_replay_event;
  logic                             maint_bank_refused;
  logic                             maint_wbb_cmd_valid;
  wbb_cmd_t                         maint_wbb_cmd;
  logic                             maint_bank_req_valid;
  bank_req_t                        maint_bank_req;
  logic                             maint_tag_write;
  way_mask_t                        maint_tag_mask;
  logic                             maint_state_write;
  set_state_t                       maint_state_word;
  logic            [       WAY_W:0] maint_dec_counts       [PARTS];
  logic                             maint_writeback;
  part_t                            maint_writeback_owner;

  // T4 write register
  tag_word_t                        new_tag_word;
  way_mask_t                        t3_tag_mask;
  logic                             t4_tag_we_r;
  logic                             t4_state_we_r;
  pipe_set_t                        t4_set_r;
  way_mask_t                        t4_tag_mask_r;
  tag_word_t                        t4_tag_word_r;
  set_state_t                       t4_state_r;

  assign t2_set = i_t2_op.line[SET_W-1:0];
  assign t3_set = t3_op_r.line[SET_W-1:0];

  // A lookup that finds no way, MSHR or fill slot can allocate, so it reserves the T0 slot
  // after its T3, and so does every maintenance op but a clean
  assign t2_may_write_tag = i_t2_internal ||
      (i_t2_maint && (i_t2_maint_op.kind != MAINT_CLEAN)) ||
      (!i_t2_maint && !i_t2_stale && (i_t2_hits == '0) && !i_t2_mshr_match && !i_t2_fill_match &&
       !(i_t2_op.kind == REQ_WRITE && i_t2_op.no_strobe));

  // T2 to T3
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      t3_valid_r <= 1'b0;
      t3_may_write_tag_r <= 1'b0;
    end else begin
      t3_valid_r <= i_t2_valid;
      t3_may_write_tag_r <= i_t2_valid && t2_may_write_tag;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_t2_valid) begin
      t3_internal_r      <= i_t2_internal;
      t3_maint_r         <= i_t2_maint;
      t3_op_r            <= i_t2_op;
      t3_inval_way_r     <= i_t2_inval_way;
      t3_inval_slot_r    <= i_t2_inval_slot;
      t3_inval_hit_r     <= i_t2_hits[i_t2_inval_way];
      t3_inval_owner_r   <= i_t2_owners[i_t2_inval_way];
      t3_stale_r         <= i_t2_stale;
      t3_state_r         <= i_t2_state;
      t3_behind_r        <= t3_valid_r && (t3_set == t2_set);
      t3_mshr_match_r    <= i_t2_mshr_match;
      t3_mshr_index_r    <= i_t2_mshr_index;
      t3_mshr_matches_r  <= i_t2_mshr_matches;
      t3_pending_r       <= i_t2_pending;
      t3_fill_match_r    <= i_t2_fill_match;
      t3_fill_index_r    <= i_t2_fill_index;
      t3_fill_pending_r  <= i_t2_fill_pending;
      t3_wbb_match_r     <= i_t2_wbb_match;
      t3_wbb_index_r     <= i_t2_wbb_index;
      t3_choice_r        <= i_t2_choice;
      t3_candidates_r    <= i_t2_candidates;
      t3_guard_parts_r   <= i_t2_guard_parts;
      t3_unsure_r        <= i_limits_unsure;
      t3_alloc_one_hot_r <= i_t2_alloc_one_hot;
    end
  end

  assign o_t3_valid = t3_valid_r;
  assign o_t3_set = t3_set;
  assign o_may_write_tag = t3_may_write_tag_r;

  // Changes made by the op directly ahead
  assign t3_stale = t3_stale_r || (t3_behind_r && t4_tag_we_r);
  assign t3_state_ahead = t3_behind_r && t4_state_we_r;

  // The word of the op ahead holds every change that this op's word holds, and its own
  assign t3_state = t3_state_ahead ? t4_state_r : t3_state_r;

  assign t3_limits_moved = ((i_onto_max & t3_alloc_one_hot_r) | (i_onto_min & t3_guard_parts_r)) != '0;

  // A fill slot that was pending in T2 and is free now has already woken its waiters
  always_comb begin
    t3_pending_freed = 1'b0;
    for (int slot = 0; slot < FILL_SLOTS; slot++) begin
      t3_pending_freed |= t3_fill_pending_r[slot] && !i_fill_status[slot].valid;
    end
  end

  // Status of the matched MSHR as it is now
  always_comb begin
    t3_mshr = '0;
    for (int index = 0; index < MSHRS; index++) begin
      if (t3_mshr_matches_r[index]) begin
        t3_mshr |= i_mshr_status[index];
      end
    end
  end

  // Ingress and internal ops
  crl_tag_outcome u_outcome (
      .i_clk                 (i_clk),
      .i_rst_n               (i_rst_n),
      .i_valid               (t3_valid_r && !t3_maint_r),
      .i_internal            (t3_internal_r),
      .i_op                  (t3_op_r),
      .i_set                 (set_t'(t3_set)),
      .i_stale               (t3_stale),
      .i_keep_wbb            (i_keep_wbb),
      .i_state_ahead         (t3_state_ahead),
      .i_limits_moved        (t3_limits_moved),
      .i_limits_unsure       (t3_unsure_r),
      .i_config_changed      (i_config_changed),
      .i_pending_freed       (t3_pending_freed),
      .i_choice              (t3_choice_r),
      .i_inval_way           (t3_inval_way_r),
      .i_inval_slot          (t3_inval_slot_r),
      .i_inval_hit           (t3_inval_hit_r),
      .i_inval_owner         (t3_inval_owner_r),
      .i_mshr_match          (t3_mshr_match_r),
      .i_mshr_index          (t3_mshr_index_r),
      .i_mshr                (t3_mshr),
      .i_fill_match          (t3_fill_match_r),
      .i_fill_index          (t3_fill_index_r),
      .i_fill_valid          (i_fill_status[t3_fill_index_r].valid),
      .i_wbb_match           (t3_wbb_match_r),
      .i_wbb_index           (t3_wbb_index_r),
      .i_wbb                 (i_wbb_status[t3_wbb_index_r]),
      .i_state               (t3_state),
      .i_wdata               (i_wdata),
      .i_mshr_free_any       (i_mshr_free_any),
      .i_mshr_free_index     (i_mshr_free_index),
      .i_mshr_demand_ok      (i_mshr_demand_ok),
      .i_mshr_prefetch_ok    (i_mshr_prefetch_ok),
      .i_wbb_free_any        (i_wbb_free_any),
      .i_wbb_free_index      (i_wbb_free_index),
      .i_wbb_part_ok         (i_wbb_part_ok),
      .i_bank_space          (i_bank_space),
      .o_result_valid        (o_result_valid),
      .o_result              (o_result),
      .o_replay_event        (outcome_replay_event),
      .o_prefetch_ack_valid  (o_prefetch_ack_valid),
      .o_prefetch_ack_tracker(o_prefetch_ack_tracker),
      .o_mshr_cmd_valid      (o_mshr_cmd_valid),
      .o_mshr_cmd            (o_mshr_cmd),
      .o_wbb_cmd_valid       (outcome_wbb_cmd_valid),
      .o_wbb_cmd             (outcome_wbb_cmd),
      .o_bank_req_valid      (outcome_bank_req_valid),
      .o_bank_req            (outcome_bank_req),
      .o_inval_done_valid    (o_inval_done_valid),
      .o_inval_done_slot     (o_inval_done_slot),
      .o_tag_write           (tag_write),
      .o_tag_write_way       (tag_write_way),
      .o_tag_write_valid     (tag_write_valid),
      .o_tag_write_prefetched(tag_write_prefetched),
      .o_state_write         (state_write),
      .o_state_word          (state_word),
      .o_occ_inc             (o_occ_inc),
      .o_occ_inc_part        (o_occ_inc_part),
      .o_occ_dec             (occ_dec),
      .o_occ_dec_part        (occ_dec_part),
      .o_count_hit           (o_count_hit),
      .o_count_miss          (o_count_miss),
      .o_count_eviction      (o_count_eviction),
      .o_count_writeback     (count_writeback),
      .o_victim_owner        (victim_owner),
      .o_evict_other         (o_evict_other),
      .o_train_valid         (o_train_valid),
      .o_train_index         (o_train_index),
      .o_train_increment     (o_train_increment),
      .o_feedback_valid      (feedback_valid),
      .o_feedback            (feedback)
  );

  // Maintenance
  crl_tag_maint #(
      .SETS(SETS)
  ) u_maint (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_t2_valid       (i_t2_valid && i_t2_maint),
      .i_t2_op          (i_t2_maint_op),
      .i_valid_ways     (i_t2_valid_ways),
      .i_owners         (i_t2_owners),
      .i_tags           (i_t2_tags),
      .i_t2_state       (i_t2_state),
      .i_pending        (i_t2_pending),
      .i_t3_valid       (t3_valid_r && t3_maint_r),
      .i_stale          (t3_stale),
      .i_state_ahead    (t3_state_ahead),
      .i_t3_state       (t3_state),
      .i_wbb_free_any   (i_wbb_free_any),
      .i_wbb_free_index (i_wbb_free_index),
      .i_wbb_part_ok    (i_wbb_part_ok),
      .i_bank_space     (i_bank_space),
      .i_walk_wbb       (i_walk_wbb),
      .o_done_valid     (o_maint_done_valid),
      .o_remaining      (o_maint_remaining),
      .o_report         (o_maint_report),
      .o_replay_event   (maint_replay_event),
      .o_bank_refused   (maint_bank_refused),
      .o_walk_claim     (o_walk_claim),
      .o_wbb_cmd_valid  (maint_wbb_cmd_valid),
      .o_wbb_cmd        (maint_wbb_cmd),
      .o_bank_req_valid (maint_bank_req_valid),
      .o_bank_req       (maint_bank_req),
      .o_tag_write      (maint_tag_write),
      .o_tag_mask       (maint_tag_mask),
      .o_state_write    (maint_state_write),
      .o_state_word     (maint_state_word),
      .o_dec_counts     (maint_dec_counts),
      .o_count_writeback(maint_writeback),
      .o_writeback_owner(maint_writeback_owner)
  );

  // Commands of T3, from the outcome or from a maintenance op
  assign o_replay_event = outcome_replay_event || maint_replay_event;
  assign o_maint_blocked = maint_replay_event || maint_bank_refused;
  assign o_wbb_cmd_valid = outcome_wbb_cmd_valid || maint_wbb_cmd_valid;
  assign o_wbb_cmd = t3_maint_r ? maint_wbb_cmd : outcome_wbb_cmd;
  assign o_bank_req_valid = outcome_bank_req_valid || maint_bank_req_valid;
  assign o_bank_req = t3_maint_r ? maint_bank_req : outcome_bank_req;

  always_comb begin
    t3_tag_mask = '0;
    t3_tag_mask[tag_write_way] = 1'b1;
    if (t3_maint_r) begin
      t3_tag_mask = maint_tag_mask;
    end
  end

  // T4 write register
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      t4_tag_we_r   <= 1'b0;
      t4_state_we_r <= 1'b0;
    end else begin
      t4_tag_we_r   <= tag_write || maint_tag_write;
      t4_state_we_r <= state_write || maint_state_write;
    end
  end

  // The write fields are taken in every cycle and used only under the write enables, so the
  // T3 decision drives two registers instead of the load enable of the whole write register
  always_ff @(posedge i_clk) begin
    t4_set_r <= t3_set;
    t4_tag_mask_r <= t3_tag_mask;
    t4_state_r <= t3_maint_r ? maint_state_word : state_word;
    t4_tag_word_r <= tag_write_valid ? new_tag_word : '0;
  end

  // The cast drops the signature field when the predictor is not built
  assign new_tag_word = tag_word_t'({
    t3_op_r.signature,
    tag_write_prefetched,
    t3_op_r.core,
    t3_choice_r.alloc_part,
    1'b1,
    t3_op_r.line[LINE_ADDR_W-1:SET_W]
  });

  assign o_t4_tag_we = t4_tag_we_r;
  assign o_t4_state_we = t4_state_we_r;
  assign o_t4_set = t4_set_r;
  assign o_t4_tag_mask = t4_tag_mask_r;
  assign o_t4_tag_word = t4_tag_word_r;
  assign o_t4_state = t4_state_r;

  // Occupancy and statistics
  always_comb begin
    for (int part = 0; part < PARTS; part++) begin
      o_dec_counts[part] = maint_dec_counts[part] +
          (WAY_W + 1)'(occ_dec && (occ_dec_part == part_t'(part)));
    end
  end

  assign o_count_writeback = count_writeback || maint_writeback;
  assign o_victim_owner = t3_maint_r ? maint_writeback_owner : victim_owner;
  assign o_request_part = t3_op_r.part;

  // Feedback events reach the unit one cycle after their T3 decision
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_feedback_valid <= 1'b0;
    end else begin
      o_feedback_valid <= FEEDBACK_EN && feedback_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (feedback_valid) begin
      o_feedback <= feedback;
    end
  end

  // Assertions
  a_victim_not_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      tag_write && tag_write_valid |-> !t3_pending_r[tag_write_way]);

  a_victim_is_candidate :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      tag_write && tag_write_valid |-> t3_candidates_r[tag_write_way]);

  a_no_join_victim :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      tag_write && tag_write_valid && t3_choice_r.victim_valid && JOIN_EN && i_config.join_enable
      |-> t3_choice_r.victim_owner != i_config.join_part);

  a_mshr_alloc_when_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_mshr_cmd_valid && (o_mshr_cmd.cmd == MSHR_ALLOC) |-> i_mshr_free_any);

  a_wbb_alloc_when_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_wbb_cmd_valid && o_wbb_cmd.alloc && !o_wbb_cmd.held |-> i_wbb_free_any);

  a_tag_write_announced :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      tag_write || maint_tag_write |-> t3_may_write_tag_r);

  a_internal_never_stale_way :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      t3_valid_r && t3_internal_r |-> !(t4_tag_we_r && t3_behind_r && t4_tag_mask_r[t3_inval_way_r]));

  a_one_decider :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      t3_maint_r |-> !(o_result_valid || o_mshr_cmd_valid || tag_write || state_write));

endmodule
