// Tag pipeline of the slice. One op per cycle enters T0 (an internal invalidate first, then a
// maintenance op, then ingress) and reads the tag, state and predictor arrays. T2 compares the
// line against the ways and the MSHR, fill slot and WBB status and chooses the victim, and T3
// checks that choice against the op directly ahead and decides, which is the only place
// anything changes. Tag and state writes land from the T4 register, where T0, T1 and T2 take
// them for their set.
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

    // Maintenance report and record upkeep
    output maint_report_t o_maint_report,
    output tag_write_t    o_tag_write,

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
    input  walk_wbb_t               i_walk_wbb,
    output walk_claim_t             o_walk_claim,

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

  // The set is the low part of the line
  // verilator lint_off UNUSEDSIGNAL
  function automatic pipe_set_t set_of(input line_addr_t line);
    return line[SET_W-1:0];
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  logic                         init_done;
  logic                         tag_init_done;
  logic                         predictor_init_done;

  // T0
  logic                         t0_valid;
  logic                         t0_internal;
  logic                         t0_maint;
  logic                         t0_inval_line;
  logic                         maint_wait_r;
  logic                         maint_blocked;
  logic                         maint_alone_r;
  logic                         maint_alone;
  logic                         maint_bank_space;
  logic                         pipe_empty;
  issue_op_t                    t0_op;
  pipe_set_t                    t0_set;
  logic                         inval_wait_r;

  // T1
  logic                         t1_valid_r;
  logic                         t1_internal_r;
  logic                         t1_maint_r;
  maint_op_t                    t1_maint_op_r;
  issue_op_t                    t1_op_r;
  way_t                         t1_inval_way_r;
  fill_idx_t                    t1_inval_slot_r;
  logic                         t1_forwarded_r;
  set_state_t                   t1_state_r;
  pipe_set_t                    t1_set;
  tag_word_t                    ram_tag_words        [ WAYS];
  set_state_t                   ram_state;
  logic                         lookup_distant;

  // T2
  logic                         t2_valid_r;
  logic                         t2_internal_r;
  logic                         t2_maint_r;
  maint_op_t                    t2_maint_op_r;
  way_mask_t                    t2_valid_ways;
  pipe_tag_t                    t2_tags              [ WAYS];
  issue_op_t                    t2_op_r;
  way_t                         t2_inval_way_r;
  fill_idx_t                    t2_inval_slot_r;
  logic                         t2_stale_r;
  logic                         t2_ahead_r;
  logic                         t2_distant_r;
  set_state_t                   t2_state_r;
  tag_word_t                    t2_tag_words_r       [ WAYS];
  logic                         t2_stale;
  set_state_t                   t2_state;
  way_mask_t                    t2_hits;
  part_t                        t2_owners            [ WAYS];
  logic                         t2_mshr_match;
  logic        [     MSHRS-1:0] t2_mshr_matches;
  mshr_idx_t                    t2_mshr_index;
  way_mask_t                    t2_mshr_pending;
  logic                         t2_fill_match;
  fill_idx_t                    t2_fill_index;
  logic        [FILL_SLOTS-1:0] t2_fill_pending;
  way_mask_t                    t2_fill_pending_ways;
  way_mask_t                    t2_pending;
  logic                         t2_wbb_match;
  wbb_idx_t                     t2_wbb_index;

  way_mask_t                    t2_candidates;
  logic        [     PARTS-1:0] t2_alloc_one_hot;
  logic        [     PARTS-1:0] t2_guard_parts;


  // T2 allocation choice
  tag_choice_t                  t2_choice;

  // T3 and T4
  logic                         t3_valid;
  pipe_set_t                    t3_set;
  logic                         t3_may_write_tag;
  logic                         t4_tag_we;
  logic                         t4_state_we;
  pipe_set_t                    t4_set;
  way_mask_t                    t4_tag_mask;
  tag_word_t                    t4_tag_word;
  set_state_t                   t4_state;

  // Partition limits and register writes
  logic        [     PARTS-1:0] at_max;
  logic        [     PARTS-1:0] protected_part;
  logic        [     PARTS-1:0] onto_max;
  logic        [     PARTS-1:0] onto_min;
  logic                         limits_unsure;
  logic                         config_changed;

  // Occupancy, statistics, training
  logic                         occ_inc;
  part_t                        occ_inc_part;
  logic        [       WAY_W:0] dec_counts           [PARTS];
  logic                         evict_other;
  part_t                        victim_owner;
  part_t                        request_part;
  logic                         count_hit;
  logic                         count_miss;
  logic                         count_eviction;
  logic                         count_writeback;
  logic                         train_valid;
  pred_index_t                  train_index;
  logic                         train_increment;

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
      .i_tag_write_en    (t4_tag_we),
      .i_tag_write_ways  (t4_tag_mask),
      .i_tag_write_word  (t4_tag_word),
      .i_state_write_en  (t4_state_we),
      .i_state_write_word(t4_state),
      .i_write_set       (t4_set)
  );

  // The predictor clears eight counters a cycle, so below 2,048 sets its walk is the longer one
  assign init_done   = tag_init_done && predictor_init_done;
  assign o_init_done = init_done;

  // Insertion predictor
  if (PREDICTOR_EN) begin : g_predictor
    logic predictor_distant;

    crl_predictor u_predictor (
        .i_clk            (i_clk),
        .i_rst_n          (i_rst_n),
        .o_init_done      (predictor_init_done),
        .i_lookup_valid   (i_issue_valid),
        .i_lookup_index   (pred_index(alloc_part_of(t0_op, i_config, JOIN_EN), t0_op.signature)),
        .o_lookup_distant (predictor_distant),
        .i_train_valid    (train_valid),
        .i_train_index    (train_index),
        .i_train_increment(train_increment)
    );

    assign lookup_distant = predictor_distant;
  end else begin : g_no_predictor
    // verilator lint_off UNUSEDSIGNAL
    // Training has no counter to update without the predictor
    logic unused_training;
    assign unused_training = ^{train_valid, train_index, train_increment};
    // verilator lint_on UNUSEDSIGNAL

    assign lookup_distant = 1'b0;
    assign predictor_init_done = 1'b1;
  end

  // T0: op selection and grant
  // An op that may write a tag from T4 in the next cycle, when the one-port tag RAMs cannot be
  // read, keeps the T0 slot behind it empty. A waiting internal or maintenance op holds the
  // grant low for one cycle, so it gets the slot after next, and a maintenance op takes turns
  // with ingress.
  assign o_grant = init_done && !inval_wait_r && !maint_wait_r && !t3_may_write_tag && !maint_alone;

  // Internal and maintenance ops take any T0 slot that ingress left empty and no tag write
  // occupies
  assign t0_internal = i_inval_valid && init_done && !i_issue_valid && !t4_tag_we && !maint_alone;
  assign maint_bank_space = i_bank_space[bank_of(i_maint_op.set)];
  assign t0_maint = i_maint_valid && init_done && !i_issue_valid && !t4_tag_we &&
      (maint_alone_r ? pipe_empty && maint_bank_space : !i_inval_valid);
  assign t0_valid = i_issue_valid || t0_internal || t0_maint;
  assign o_inval_ready = t0_internal;
  assign o_maint_grant = t0_maint;

  // The line drives the address of every tag and state macro, so it is chosen from the offers
  // alone, and the init-done flag and the tag write check that gate the op stay off it
  assign t0_inval_line = i_inval_valid && !maint_alone;

  always_comb begin
    t0_op = i_issue_op;
    if (!i_issue_valid) begin
      t0_op = '0;
      t0_op.line = t0_inval_line ? i_inval.line : line_addr_t'(i_maint_op.set);
    end
  end

  assign t0_set = set_of(t0_op.line);

  // A maintenance op that met a change of its set by the op ahead, or a full bank queue, goes
  // round again alone. We stop the grant and send it once nothing is left ahead of it and its
  // bank has room, because a steady stream of ops to a busy set would otherwise replay it on
  // every visit. Nothing else then reaches the bank queue before the op's T3.
  assign pipe_empty = !t1_valid_r && !t2_valid_r && !t3_valid && !t4_tag_we && !t4_state_we;

  // The engine may withdraw a replayed op to wait for a fill or a WBB entry, and ingress must
  // keep going meanwhile, because that wait can depend on requests behind the grant. The alone
  // mode therefore only holds the grant while the engine offers its op.
  assign maint_alone = maint_alone_r && i_maint_valid;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      maint_alone_r <= 1'b0;
    end else if (maint_blocked) begin
      maint_alone_r <= 1'b1;
    end else if (t0_maint) begin
      maint_alone_r <= 1'b0;
    end
  end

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
    end
  end

  // The forwarded state is taken in every cycle, so the T0 choice does not gate it. T1 reads
  // it only under its valid bit.
  always_ff @(posedge i_clk) begin
    t1_forwarded_r <= t4_state_we && (t4_set == t0_set);
    t1_state_r     <= t4_state;
  end

  assign t1_set = set_of(t1_op_r.line);

  // T1: allocation settings of the op
  // The partition and its way mask are taken from the settings here and registered, so the
  // register file's fan-out stays out of the T2 victim choice. T2 then works from settings one
  // cycle old, as old as the limit flags, and the two-cycle replay window of a register write
  // covers both.
  part_t          t1_alloc_part;
  way_mask_t      t1_alloc_ways;
  logic           t1_join_active;
  way_mask_t      t1_join_ways;
  alloc_setting_t t2_alloc_r;

  assign t1_alloc_part = alloc_part_of(t1_op_r, i_config, JOIN_EN);
  assign t1_join_active = JOIN_EN && i_config.join_enable;
  assign t1_join_ways = t1_join_active ? i_config.way_mask[i_config.join_part] : '0;
  assign t1_alloc_ways  = i_config.way_mask[t1_alloc_part] &
      ((t1_join_active && t1_op_r.join_build) ? '1 : ~t1_join_ways);

  // Owners of the set's lines, one-hot and zero for an invalid way, and the lines of the
  // allocating and join partitions
  logic      [PARTS-1:0] t1_line_owners  [WAYS];
  way_mask_t             t1_own_lines;
  way_mask_t             t1_join_lines;
  logic      [PARTS-1:0] t2_line_owners_r[WAYS];
  way_mask_t             t2_own_lines_r;
  way_mask_t             t2_join_lines_r;

  always_comb begin
    for (int way = 0; way < WAYS; way++) begin
      t1_line_owners[way] = ram_tag_words[way][TAG_W] ?
          PARTS'(1) << ram_tag_words[way][TAG_W+1+:PART_W] : '0;
      t1_own_lines[way] = t1_line_owners[way][t1_alloc_part];
      t1_join_lines[way] = t1_join_active && t1_line_owners[way][i_config.join_part];
    end
  end

  always_ff @(posedge i_clk) begin
    if (t1_valid_r) begin
      t2_alloc_r.part         <= t1_alloc_part;
      t2_alloc_r.part_one_hot <= PARTS'(1) << t1_alloc_part;
      t2_alloc_r.ways         <= t1_alloc_ways;
      t2_alloc_r.join_active  <= t1_join_active;
      t2_alloc_r.join_build   <= t1_join_active && t1_op_r.join_build;
      t2_alloc_r.join_one_hot <= PARTS'(1) << i_config.join_part;
      t2_alloc_r.join_ways    <= t1_join_ways;
      t2_line_owners_r        <= t1_line_owners;
      t2_own_lines_r          <= t1_own_lines;
      t2_join_lines_r         <= t1_join_lines;
    end
  end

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
      t2_stale_r      <= t4_tag_we && (t4_set == t1_set);
      t2_ahead_r      <= t3_valid && (t3_set == t1_set);
      t2_distant_r    <= lookup_distant;
      t2_tag_words_r  <= ram_tag_words;
      if (t4_state_we && (t4_set == t1_set)) begin
        t2_state_r <= t4_state;
      end else if (t1_forwarded_r) begin
        t2_state_r <= t1_state_r;
      end else begin
        t2_state_r <= ram_state;
      end
    end
  end

  // T2: the op two ahead writes from T4 now, and the set compare was made a cycle early
  assign t2_stale = t2_stale_r || (t2_ahead_r && t4_tag_we);
  assign t2_state = (t2_ahead_r && t4_state_we) ? t4_state : t2_state_r;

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

  assign t2_pending = t2_mshr_pending | t2_fill_pending_ways;

  // Tag writes for the maintenance record
  always_comb begin
    o_tag_write.valid = t4_tag_we;
    o_tag_write.set   = set_t'(t4_set);
    o_tag_write.ways  = t4_tag_mask;
  end

  crl_tag_choice #(
      .SETS        (SETS),
      .PREDICTOR_EN(PREDICTOR_EN)
  ) u_choice (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_valid        (t2_valid_r && !t2_internal_r && !t2_maint_r),
      .i_alloc        (t2_alloc_r),
      .i_line_owners  (t2_line_owners_r),
      .i_own_lines    (t2_own_lines_r),
      .i_join_lines   (t2_join_lines_r),
      .i_op           (t2_op_r),
      .i_tag_words    (t2_tag_words_r),
      .i_state        (t2_state),
      .i_pending      (t2_pending),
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

  // Write data is read from the request table now and arrives in T3
  assign o_wdata_rd_en = t2_valid_r && !t2_internal_r && !t2_maint_r && (t2_op_r.kind == REQ_WRITE) &&
      !t2_op_r.no_strobe;
  assign o_wdata_rd_entry = t2_op_r.entry;

  // T3 and the T4 write register
  crl_tag_decision #(
      .SETS        (SETS),
      .MSHRS       (MSHRS),
      .PREDICTOR_EN(PREDICTOR_EN),
      .JOIN_EN     (JOIN_EN),
      .FEEDBACK_EN (FEEDBACK_EN)
  ) u_decision (
      .i_clk                 (i_clk),
      .i_rst_n               (i_rst_n),
      .i_config              (i_config),
      .i_t2_valid            (t2_valid_r),
      .i_t2_internal         (t2_internal_r),
      .i_t2_maint            (t2_maint_r),
      .i_t2_op               (t2_op_r),
      .i_t2_maint_op         (t2_maint_op_r),
      .i_t2_inval_way        (t2_inval_way_r),
      .i_t2_inval_slot       (t2_inval_slot_r),
      .i_t2_stale            (t2_stale),
      .i_t2_state            (t2_state),
      .i_t2_choice           (t2_choice),
      .i_t2_valid_ways       (t2_valid_ways),
      .i_t2_hits             (t2_hits),
      .i_t2_owners           (t2_owners),
      .i_t2_tags             (t2_tags),
      .i_t2_candidates       (t2_candidates),
      .i_t2_alloc_one_hot    (t2_alloc_one_hot),
      .i_t2_guard_parts      (t2_guard_parts),
      .i_t2_mshr_match       (t2_mshr_match),
      .i_t2_mshr_matches     (t2_mshr_matches),
      .i_t2_mshr_index       (t2_mshr_index),
      .i_t2_pending          (t2_pending),
      .i_t2_fill_match       (t2_fill_match),
      .i_t2_fill_index       (t2_fill_index),
      .i_t2_fill_pending     (t2_fill_pending),
      .i_t2_wbb_match        (t2_wbb_match),
      .i_t2_wbb_index        (t2_wbb_index),
      .i_onto_max            (onto_max),
      .i_onto_min            (onto_min),
      .i_limits_unsure       (limits_unsure),
      .i_config_changed      (config_changed),
      .i_mshr_status         (i_mshr_status),
      .i_mshr_free_any       (i_mshr_free_any),
      .i_mshr_free_index     (i_mshr_free_index),
      .i_mshr_demand_ok      (i_mshr_demand_ok),
      .i_mshr_prefetch_ok    (i_mshr_prefetch_ok),
      .i_fill_status         (i_fill_status),
      .i_wbb_status          (i_wbb_status),
      .i_wbb_free_any        (i_wbb_free_any),
      .i_wbb_free_index      (i_wbb_free_index),
      .i_wbb_part_ok         (i_wbb_part_ok),
      .i_bank_space          (i_bank_space),
      .i_wdata               (i_wdata),
      .i_keep_wbb            (i_maint_keep_wbb),
      .i_walk_wbb            (i_walk_wbb),
      .o_t3_valid            (t3_valid),
      .o_t3_set              (t3_set),
      .o_may_write_tag       (t3_may_write_tag),
      .o_result_valid        (o_result_valid),
      .o_result              (o_result),
      .o_replay_event        (o_replay_event),
      .o_maint_blocked       (maint_blocked),
      .o_prefetch_ack_valid  (o_prefetch_ack_valid),
      .o_prefetch_ack_tracker(o_prefetch_ack_tracker),
      .o_mshr_cmd_valid      (o_mshr_cmd_valid),
      .o_mshr_cmd            (o_mshr_cmd),
      .o_wbb_cmd_valid       (o_wbb_cmd_valid),
      .o_wbb_cmd             (o_wbb_cmd),
      .o_bank_req_valid      (o_bank_req_valid),
      .o_bank_req            (o_bank_req),
      .o_inval_done_valid    (o_inval_done_valid),
      .o_inval_done_slot     (o_inval_done_slot),
      .o_maint_done_valid    (o_maint_done_valid),
      .o_maint_remaining     (o_maint_remaining),
      .o_maint_report        (o_maint_report),
      .o_walk_claim          (o_walk_claim),
      .o_t4_tag_we           (t4_tag_we),
      .o_t4_state_we         (t4_state_we),
      .o_t4_set              (t4_set),
      .o_t4_tag_mask         (t4_tag_mask),
      .o_t4_tag_word         (t4_tag_word),
      .o_t4_state            (t4_state),
      .o_occ_inc             (occ_inc),
      .o_occ_inc_part        (occ_inc_part),
      .o_dec_counts          (dec_counts),
      .o_evict_other         (evict_other),
      .o_victim_owner        (victim_owner),
      .o_request_part        (request_part),
      .o_count_hit           (count_hit),
      .o_count_miss          (count_miss),
      .o_count_eviction      (count_eviction),
      .o_count_writeback     (count_writeback),
      .o_train_valid         (train_valid),
      .o_train_index         (train_index),
      .o_train_increment     (train_increment),
      .o_feedback_valid      (o_feedback_valid),
      .o_feedback            (o_feedback)
  );

  // Occupancy, limits and statistics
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
      .i_count_writeback(count_writeback),
      .i_request_part   (request_part),
      .i_victim_owner   (victim_owner),
      .o_stat           (o_stat)
  );

  // Assertions
  a_issue_after_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_issue_valid |-> $past(o_grant));

  a_no_op_before_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) t0_valid |-> init_done);

  a_no_lookup_in_tag_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(t0_valid && t4_tag_we));

  a_way_hits_one_hot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) t2_valid_r |-> $onehot0(t2_hits));

  a_t0_line_choice :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (t0_internal || t0_maint) |-> t0_inval_line == t0_internal);

  a_one_op_at_t0 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {i_issue_valid, t0_internal, t0_maint}
  ));

  a_grant_returns :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) init_done |-> ##[0:16] o_grant);

  a_alone_until_granted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      maint_alone_r && !t0_maint |=> maint_alone_r);

  a_alone_holds_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) maint_alone |-> !o_grant);

  a_alone_maint_not_blocked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      t0_maint && maint_alone_r |-> ##3 !maint_blocked);

endmodule
