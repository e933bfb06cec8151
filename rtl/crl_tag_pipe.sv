// Tag pipeline of the slice. One op per cycle enters T0 (an internal invalidate first, then a
// maintenance op, then ingress) and reads the tag, state and predictor arrays. T2 compares the line against the
// ways and the MSHR, fill slot and WBB status and chooses the victim, and T3 checks that
// choice against the op directly ahead and decides, which is the only place anything changes.
// Tag and state writes land from the T4 register, where T0, T1 and T2 take them for their set.
module crl_tag_pipe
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

    // verilator lint_off UNUSEDSIGNAL
    // Only the allocation settings are used here
    input  config_t i_config,
    // verilator lint_on UNUSEDSIGNAL
    output logic    o_init_done,

    // Ingress
    output logic        o_grant,
    input  logic        i_issue_valid,
    input  issue_op_t   i_issue_op,
    output logic        o_wdata_rd_en,
    output table_idx_t  o_wdata_rd_entry,
    input  write_line_t i_wdata,
    output logic        o_result_valid,
    output t3_result_t  o_result,

    // Prefetch acknowledge to the responses
    output logic         o_prefetch_ack_valid,
    output tracker_idx_t o_prefetch_ack_tracker,

    // MSHR file and fill slots
    input  mshr_status_t                i_mshr_status     [     MSHRS],
    input  logic                        i_mshr_free_any,
    input  mshr_idx_t                   i_mshr_free_index,
    input  logic            [PARTS-1:0] i_mshr_demand_ok,
    input  logic            [PARTS-1:0] i_mshr_prefetch_ok,
    output logic                        o_mshr_cmd_valid,
    output mshr_cmd_t                   o_mshr_cmd,
    input  fill_status_t                i_fill_status     [FILL_SLOTS],
    input  logic                        i_inval_valid,
    // verilator lint_off UNUSEDSIGNAL
    // The set is taken from the line
    input  invalidate_req_t             i_inval,
    // verilator lint_on UNUSEDSIGNAL
    output logic                        o_inval_ready,
    output logic                        o_inval_done_valid,
    output fill_idx_t                   o_inval_done_slot,

    // Maintenance engine
    input  logic      i_maint_valid,       // op waiting; held until granted
    input  maint_op_t i_maint_op,
    output logic      o_maint_grant,       // the op enters T0 in this cycle
    output logic      o_maint_done_valid,  // a maintenance op left T3 in this cycle
    output way_mask_t o_maint_remaining,   // ways of that op still to handle; zero ends the set
    input  logic      i_maint_keep_wbb,    // a clean or flush runs: no overtake cancels a WBB entry

    // Data banks
    output logic                  o_bank_req_valid,
    output bank_req_t             o_bank_req,
    input  logic      [BANKS-1:0] i_bank_space,

    // WBB
    input  wbb_status_t             i_wbb_status    [WBB_ENTRIES],
    input  logic                    i_wbb_free_any,
    input  wbb_idx_t                i_wbb_free_index,
    input  logic        [PARTS-1:0] i_wbb_part_ok,
    output logic                    o_wbb_cmd_valid,
    output wbb_cmd_t                o_wbb_cmd,

    // Statistics and feedback
    output stat_event_t     o_stat,
    output occupancy_t      o_occupancy     [PARTS],
    output logic            o_replay_event,
    output logic            o_feedback_valid,
    output feedback_event_t o_feedback
);

  localparam int unsigned SET_W = $clog2(SETS);
  localparam int unsigned TAG_W = LINE_ADDR_W - SET_W;

  // Tag word, low to high: tag, valid, owner, core, prefetched, and the signature when the
  // predictor is built
  localparam int unsigned TAG_WORD_W = TAG_W + 1 + PART_W + CORE_W + 1 + (PREDICTOR_EN ? SIG_W : 0);

  typedef logic [SET_W-1:0] pipe_set_t;
  typedef logic [TAG_W-1:0] pipe_tag_t;
  typedef logic [TAG_WORD_W-1:0] tag_word_t;

  // Each helper keeps one part of the line it is given
  // verilator lint_off UNUSEDSIGNAL
  function automatic pipe_set_t set_of(input line_addr_t line);
    return line[SET_W-1:0];
  endfunction

  function automatic pipe_tag_t tag_of(input line_addr_t line);
    return line[LINE_ADDR_W-1:SET_W];
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  logic                             init_done;
  logic                             tag_init_done;

  // T0
  logic                             t0_valid;
  logic                             t0_internal;
  logic                             t0_maint;
  logic                             maint_wait_r;
  issue_op_t                        t0_op;
  pipe_set_t                        t0_set;
  logic                             inval_wait_r;

  // T1
  logic                             t1_valid_r;
  logic                             t1_internal_r;
  logic                             t1_maint_r;
  maint_op_t                        t1_maint_op_r;
  issue_op_t                        t1_op_r;
  way_t                             t1_inval_way_r;
  fill_idx_t                        t1_inval_slot_r;
  logic                             t1_forwarded_r;
  set_state_t                       t1_state_r;
  pipe_set_t                        t1_set;
  tag_word_t                        ram_tag_words          [ WAYS];
  set_state_t                       ram_state;
  logic                             lookup_distant;

  // T2
  logic                             t2_valid_r;
  logic                             t2_internal_r;
  logic                             t2_maint_r;
  maint_op_t                        t2_maint_op_r;
  way_mask_t                        t2_valid_ways;
  pipe_tag_t                        t2_tags                [ WAYS];
  issue_op_t                        t2_op_r;
  way_t                             t2_inval_way_r;
  fill_idx_t                        t2_inval_slot_r;
  logic                             t2_stale_r;
  logic                             t2_ahead_r;
  logic                             t2_distant_r;
  set_state_t                       t2_state_r;
  tag_word_t                        t2_tag_words_r         [ WAYS];
  pipe_set_t                        t2_set;
  logic                             t2_stale;
  set_state_t                       t2_state;
  way_mask_t                        t2_hits;
  part_t                            t2_owners              [ WAYS];
  logic                             t2_mshr_match;
  logic            [     MSHRS-1:0] t2_mshr_matches;
  mshr_idx_t                        t2_mshr_index;
  way_mask_t                        t2_mshr_pending;
  logic                             t2_fill_match;
  fill_idx_t                        t2_fill_index;
  logic            [FILL_SLOTS-1:0] t2_fill_pending;
  way_mask_t                        t2_fill_pending_ways;
  logic                             t2_wbb_match;
  wbb_idx_t                         t2_wbb_index;
  logic                             t2_may_write_tag;

  // T2 allocation choice
  way_mask_t                        t2_candidates;
  logic            [     PARTS-1:0] t2_alloc_one_hot;
  logic            [     PARTS-1:0] t2_guard_parts;


  // T3
  tag_choice_t                      t2_choice;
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
  way_mask_t                        t3_mshr_pending_r;
  logic                             t3_fill_match_r;
  fill_idx_t                        t3_fill_index_r;
  logic            [FILL_SLOTS-1:0] t3_fill_pending_r;
  logic                             t3_wbb_match_r;
  wbb_idx_t                         t3_wbb_index_r;
  way_mask_t                        t3_candidates_r;
  logic            [     PARTS-1:0] t3_alloc_one_hot_r;
  logic            [     PARTS-1:0] t3_guard_parts_r;
  logic                             t3_unsure_r;
  pipe_set_t                        t3_set;
  logic                             t3_stale;
  logic                             t3_state_ahead;
  set_state_t                       t3_state;
  mshr_status_t                     t3_mshr;
  logic                             t3_limits_moved;
  logic                             t3_pending_freed;

  // Partition limits and register writes
  logic            [     PARTS-1:0] at_max;
  logic            [     PARTS-1:0] protected_part;
  logic            [     PARTS-1:0] onto_max;
  logic            [     PARTS-1:0] onto_min;
  logic                             limits_unsure;
  logic                             config_changed;

  // T3 decision
  logic                             tag_write;
  way_t                             tag_write_way;
  logic                             tag_write_valid;
  logic                             tag_write_prefetched;
  logic                             state_write;
  set_state_t                       state_word;
  logic                             occ_inc;
  part_t                            occ_inc_part;
  logic                             occ_dec;
  part_t                            occ_dec_part;
  logic            [       WAY_W:0] dec_counts             [PARTS];
  logic                             count_hit;
  logic                             count_miss;
  logic                             count_eviction;
  logic                             count_writeback;
  part_t                            victim_owner;
  logic                             evict_other;
  logic                             train_valid;
  pred_index_t                      train_index;
  logic                             train_increment;
  logic                             feedback_valid;
  feedback_event_t                  feedback;

  // Maintenance in T3
  logic                             maint_replay_event;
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

  // Outcome commands, merged with the maintenance ones
  logic                             outcome_replay_event;
  logic                             outcome_wbb_cmd_valid;
  wbb_cmd_t                         outcome_wbb_cmd;
  logic                             outcome_bank_req_valid;
  bank_req_t                        outcome_bank_req;

  // T4 write register
  tag_word_t                        new_tag_word;
  way_mask_t                        t3_tag_mask;
  way_mask_t                        t4_tag_mask_r;
  logic                             t4_tag_we_r;
  logic                             t4_state_we_r;
  pipe_set_t                        t4_set_r;
  tag_word_t                        t4_tag_word_r;
  set_state_t                       t4_state_r;

  // Arrays and init walk
  crl_tag_array #(
      .SETS      (SETS),
      .TAG_WORD_W(TAG_WORD_W)
  ) u_tag_array (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .o_init_done       (tag_init_done),
      .i_read_en         (t0_valid),
      .i_read_set        (t0_set),
      .o_tag_words       (ram_tag_words),
      .o_state           (ram_state),
      .i_tag_write_en    (t4_tag_we_r),
      .i_tag_write_ways  (t4_tag_mask_r),
      .i_tag_write_word  (t4_tag_word_r),
      .i_state_write_en  (t4_state_we_r),
      .i_state_write_word(t4_state_r),
      .i_write_set       (t4_set_r)
  );

  assign init_done   = tag_init_done;
  assign o_init_done = init_done;

  // Insertion predictor
  // At fewer than 2,048 sets the tag walk ends before the predictor's own walk. Until that
  // one ends, every counter reads as zero and training is dropped by the unit.
  if (PREDICTOR_EN) begin : g_predictor
    logic predictor_ready;
    logic predictor_distant;

    crl_predictor u_predictor (
        .i_clk            (i_clk),
        .i_rst_n          (i_rst_n),
        .o_init_done      (predictor_ready),
        .i_lookup_valid   (i_issue_valid),
        .i_lookup_index   (pred_index(alloc_part_of(t0_op, i_config, JOIN_EN), t0_op.signature)),
        .o_lookup_distant (predictor_distant),
        .i_train_valid    (train_valid && predictor_ready),
        .i_train_index    (train_index),
        .i_train_increment(train_increment)
    );

    assign lookup_distant = !predictor_ready || predictor_distant;
  end else begin : g_no_predictor
    // verilator lint_off UNUSEDSIGNAL
    // Training has no counter to update without the predictor
    logic unused_training;
    assign unused_training = ^{train_valid, train_index, train_increment};
    // verilator lint_on UNUSEDSIGNAL

    assign lookup_distant  = 1'b0;
  end

  // T0: op selection and grant
  // A lookup that missed, or an internal op, may write a tag from T4 in the next cycle, when
  // the one-port tag RAMs cannot be read, so the T0 slot behind it is kept empty.
  // A waiting internal or maintenance op holds the grant low for one cycle, so it gets the T0
  // slot after next, and a maintenance op takes turns with ingress.
  assign o_grant = init_done && !inval_wait_r && !maint_wait_r && !t3_may_write_tag_r;

  // Internal and maintenance ops take any T0 slot that ingress left empty and no tag write
  // occupies
  assign t0_internal = i_inval_valid && init_done && !i_issue_valid && !t4_tag_we_r;
  assign t0_maint = i_maint_valid && init_done && !i_issue_valid && !t4_tag_we_r && !i_inval_valid;
  assign t0_valid = i_issue_valid || t0_internal || t0_maint;
  assign o_inval_ready = t0_internal;
  assign o_maint_grant = t0_maint;

  always_comb begin
    t0_op = i_issue_op;
    if (!i_issue_valid) begin
      t0_op = '0;
      t0_op.line = t0_internal ? i_inval.line : line_addr_t'(i_maint_op.set);
    end
  end

  assign t0_set = set_of(t0_op.line);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      inval_wait_r <= 1'b0;
      maint_wait_r <= 1'b0;
    end else begin
      inval_wait_r <= i_inval_valid && !t0_internal;
      maint_wait_r <= i_maint_valid && !t0_maint && !maint_wait_r;
    end
  end

  // T0 to T1
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      t1_valid_r <= 1'b0;
    end else begin
      t1_valid_r <= t0_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (t0_valid) begin
      t1_internal_r   <= t0_internal;
      t1_maint_r      <= t0_maint;
      t1_maint_op_r   <= i_maint_op;
      t1_op_r         <= t0_op;
      t1_inval_way_r  <= i_inval.way;
      t1_inval_slot_r <= i_inval.slot;
      t1_forwarded_r  <= t4_state_we_r && (t4_set_r == t0_set);
      t1_state_r      <= t4_state_r;
    end
  end

  assign t1_set = set_of(t1_op_r.line);

  // T1 to T2: RAM outputs, with the newest state word
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      t2_valid_r <= 1'b0;
    end else begin
      t2_valid_r <= t1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (t1_valid_r) begin
      t2_internal_r   <= t1_internal_r;
      t2_maint_r      <= t1_maint_r;
      t2_maint_op_r   <= t1_maint_op_r;
      t2_op_r         <= t1_op_r;
      t2_inval_way_r  <= t1_inval_way_r;
      t2_inval_slot_r <= t1_inval_slot_r;
      t2_stale_r      <= t4_tag_we_r && (t4_set_r == t1_set);
      t2_ahead_r      <= t3_valid_r && (t3_set == t1_set);
      t2_distant_r    <= lookup_distant;
      t2_tag_words_r  <= ram_tag_words;
      if (t4_state_we_r && (t4_set_r == t1_set)) begin
        t2_state_r <= t4_state_r;
      end else if (t1_forwarded_r) begin
        t2_state_r <= t1_state_r;
      end else begin
        t2_state_r <= ram_state;
      end
    end
  end

  // T2: the op two ahead writes from T4 now, and the set compare was made a cycle early
  assign t2_set   = set_of(t2_op_r.line);
  assign t2_stale = t2_stale_r || (t2_ahead_r && t4_tag_we_r);
  assign t2_state = (t2_ahead_r && t4_state_we_r) ? t4_state_r : t2_state_r;

  crl_tag_match #(
      .SETS (SETS),
      .MSHRS(MSHRS)
  ) u_match (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_mshr_status      (i_mshr_status),
      .i_fill_status      (i_fill_status),
      .i_wbb_status       (i_wbb_status),
      .i_t1_valid         (t1_valid_r),
      .i_t1_line          (t1_op_r.line),
      .i_t2_valid         (t2_valid_r),
      .i_t2_line          (t2_op_r.line),
      .o_mshr_match       (t2_mshr_match),
      .o_mshr_matches     (t2_mshr_matches),
      .o_mshr_index       (t2_mshr_index),
      .o_mshr_pending     (t2_mshr_pending),
      .o_fill_match       (t2_fill_match),
      .o_fill_index       (t2_fill_index),
      .o_fill_pending     (t2_fill_pending),
      .o_fill_pending_ways(t2_fill_pending_ways),
      .o_wbb_match        (t2_wbb_match),
      .o_wbb_index        (t2_wbb_index)
  );

  crl_tag_choice #(
      .SETS        (SETS),
      .JOIN_EN     (JOIN_EN),
      .PREDICTOR_EN(PREDICTOR_EN)
  ) u_choice (
      .i_valid        (t2_valid_r && !t2_internal_r && !t2_maint_r),
      .i_config       (i_config),
      .i_op           (t2_op_r),
      .i_tag_words    (t2_tag_words_r),
      .i_state        (t2_state),
      .i_pending      (t2_mshr_pending | t2_fill_pending_ways),
      .i_at_max       (at_max),
      .i_protected    (protected_part),
      .i_distant      (t2_distant_r),
      .o_choice       (t2_choice),
      .o_valid_ways   (t2_valid_ways),
      .o_hits         (t2_hits),
      .o_owners       (t2_owners),
      .o_tags         (t2_tags),
      .o_candidates   (t2_candidates),
      .o_alloc_one_hot(t2_alloc_one_hot),
      .o_guard_parts  (t2_guard_parts)
  );

  // A lookup that finds no way, MSHR or fill slot can allocate, so it reserves the T0 slot
  // after its T3
  assign t2_may_write_tag = t2_internal_r || (t2_maint_r && (t2_maint_op_r.kind != MAINT_CLEAN)) ||
      (!t2_maint_r && !t2_stale && (t2_hits == '0) && !t2_mshr_match && !t2_fill_match &&
       !(t2_op_r.kind == REQ_WRITE && t2_op_r.no_strobe));

  // Write data is read from the request table now and arrives in T3
  assign o_wdata_rd_en = t2_valid_r && !t2_internal_r && !t2_maint_r && (t2_op_r.kind == REQ_WRITE) &&
      !t2_op_r.no_strobe;
  assign o_wdata_rd_entry = t2_op_r.entry;

  // T2 to T3
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      t3_valid_r <= 1'b0;
      t3_may_write_tag_r <= 1'b0;
    end else begin
      t3_valid_r <= t2_valid_r;
      t3_may_write_tag_r <= t2_valid_r && t2_may_write_tag;
    end
  end

  always_ff @(posedge i_clk) begin
    if (t2_valid_r) begin
      t3_internal_r      <= t2_internal_r;
      t3_maint_r         <= t2_maint_r;
      t3_op_r            <= t2_op_r;
      t3_inval_way_r     <= t2_inval_way_r;
      t3_inval_slot_r    <= t2_inval_slot_r;
      t3_inval_hit_r     <= t2_hits[t2_inval_way_r];
      t3_inval_owner_r   <= t2_owners[t2_inval_way_r];
      t3_stale_r         <= t2_stale;
      t3_state_r         <= t2_state;
      t3_behind_r        <= t3_valid_r && (t3_set == t2_set);
      t3_mshr_match_r    <= t2_mshr_match;
      t3_mshr_index_r    <= t2_mshr_index;
      t3_mshr_matches_r  <= t2_mshr_matches;
      t3_mshr_pending_r  <= t2_mshr_pending;
      t3_fill_match_r    <= t2_fill_match;
      t3_fill_index_r    <= t2_fill_index;
      t3_fill_pending_r  <= t2_fill_pending;
      t3_wbb_match_r     <= t2_wbb_match;
      t3_wbb_index_r     <= t2_wbb_index;
      t3_choice_r        <= t2_choice;
      t3_candidates_r    <= t2_candidates;
      t3_guard_parts_r   <= t2_guard_parts;
      t3_unsure_r        <= limits_unsure;
      t3_alloc_one_hot_r <= t2_alloc_one_hot;
    end
  end

  // T3: changes made by the op directly ahead, which sits in T4 now
  assign t3_set = set_of(t3_op_r.line);
  assign t3_stale = t3_stale_r || (t3_behind_r && t4_tag_we_r);
  assign t3_state_ahead = t3_behind_r && t4_state_we_r;

  // The word of the op ahead holds every change that this op's word holds, and its own
  assign t3_state = t3_state_ahead ? t4_state_r : t3_state_r;

  assign t3_limits_moved = ((onto_max & t3_alloc_one_hot_r) | (onto_min & t3_guard_parts_r)) != '0;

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

  // T3: outcome and commands
  crl_tag_outcome u_outcome (
      .i_valid               (t3_valid_r && !t3_maint_r),
      .i_internal            (t3_internal_r),
      .i_op                  (t3_op_r),
      .i_set                 (set_t'(t3_set)),
      .i_stale               (t3_stale),
      .i_keep_wbb            (i_maint_keep_wbb),
      .i_state_ahead         (t3_state_ahead),
      .i_limits_moved        (t3_limits_moved),
      .i_limits_unsure       (t3_unsure_r),
      .i_config_changed      (config_changed),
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
      .o_occ_inc             (occ_inc),
      .o_occ_inc_part        (occ_inc_part),
      .o_occ_dec             (occ_dec),
      .o_occ_dec_part        (occ_dec_part),
      .o_count_hit           (count_hit),
      .o_count_miss          (count_miss),
      .o_count_eviction      (count_eviction),
      .o_count_writeback     (count_writeback),
      .o_victim_owner        (victim_owner),
      .o_evict_other         (evict_other),
      .o_train_valid         (train_valid),
      .o_train_index         (train_index),
      .o_train_increment     (train_increment),
      .o_feedback_valid      (feedback_valid),
      .o_feedback            (feedback)
  );

  // Maintenance
  crl_tag_maint #(
      .SETS(SETS)
  ) u_maint (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_t2_valid       (t2_valid_r && t2_maint_r),
      .i_t2_op          (t2_maint_op_r),
      .i_valid_ways     (t2_valid_ways),
      .i_owners         (t2_owners),
      .i_tags           (t2_tags),
      .i_t2_state       (t2_state),
      .i_pending        (t2_mshr_pending | t2_fill_pending_ways),
      .i_t3_valid       (t3_valid_r && t3_maint_r),
      .i_stale          (t3_stale),
      .i_state_ahead    (t3_state_ahead),
      .i_t3_state       (t3_state),
      .i_wbb_free_any   (i_wbb_free_any),
      .i_wbb_free_index (i_wbb_free_index),
      .i_wbb_part_ok    (i_wbb_part_ok),
      .i_bank_space     (i_bank_space),
      .o_done_valid     (o_maint_done_valid),
      .o_remaining      (o_maint_remaining),
      .o_replay_event   (maint_replay_event),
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

  always_ff @(posedge i_clk) begin
    if (tag_write || state_write || maint_tag_write || maint_state_write) begin
      t4_set_r <= t3_set;
      t4_tag_mask_r <= t3_tag_mask;
      t4_state_r <= t3_maint_r ? maint_state_word : state_word;
      t4_tag_word_r <= tag_write_valid ? new_tag_word : '0;
    end
  end

  // The cast drops the signature field when the predictor is not built
  assign new_tag_word = tag_word_t'({
    t3_op_r.signature,
    tag_write_prefetched,
    t3_op_r.core,
    t3_choice_r.alloc_part,
    1'b1,
    tag_of(t3_op_r.line)
  });

  // Occupancy, limits and statistics
  always_comb begin
    for (int part = 0; part < PARTS; part++) begin
      dec_counts[part] = maint_dec_counts[part] +
          (WAY_W + 1)'(occ_dec && (occ_dec_part == part_t'(part)));
    end
  end

  crl_tag_occupancy #(
      .SETS(SETS)
  ) u_occupancy (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_config         (i_config),
      .i_inc            (occ_inc),
      .i_inc_part       (occ_inc_part),
      .i_dec_counts     (dec_counts),
      .i_evict_other    (evict_other),
      .i_evict_part     (victim_owner),
      .o_at_max         (at_max),
      .o_protected      (protected_part),
      .o_onto_max       (onto_max),
      .o_onto_min       (onto_min),
      .o_unsure         (limits_unsure),
      .o_config_changed (config_changed),
      .o_occupancy      (o_occupancy),
      .i_count_hit      (count_hit),
      .i_count_miss     (count_miss),
      .i_count_eviction (count_eviction),
      .i_count_writeback(count_writeback || maint_writeback),
      .i_request_part   (t3_op_r.part),
      .i_victim_owner   (t3_maint_r ? maint_writeback_owner : victim_owner),
      .o_stat           (o_stat)
  );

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
  a_issue_after_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_issue_valid |-> $past(o_grant));

  a_no_op_before_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) t0_valid |-> init_done);

  a_no_lookup_in_tag_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(t0_valid && t4_tag_we_r));

  a_way_hits_one_hot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) t2_valid_r |-> $onehot0(t2_hits));

  a_victim_not_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      tag_write && tag_write_valid |-> !t3_mshr_pending_r[tag_write_way]);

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
      o_wbb_cmd_valid && o_wbb_cmd.alloc |-> i_wbb_free_any);

  a_tag_write_announced :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) tag_write |-> t3_may_write_tag_r);

  a_internal_never_stale_way :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      t3_valid_r && t3_internal_r |-> !(t4_tag_we_r && t3_behind_r && t4_tag_mask_r[t3_inval_way_r]));

  a_one_op_at_t0 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {i_issue_valid, t0_internal, t0_maint}
  ));

  a_grant_returns :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) init_done |-> ##[0:16] o_grant);

endmodule
