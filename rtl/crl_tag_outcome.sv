// T3 decision of the tag pipeline. We take the lookup precedence stale, fill slot, MSHR, tag
// hit, WBB, miss, check the allocation that T2 chose against the changes made since, check the
// resources the chosen action needs against the status seen at the start of the cycle, and
// either finish the op with its commands to the other units or replay it with the wait kind of
// the missing resource. A prefetch never waits: it is dropped instead.
module crl_tag_outcome
  import crl_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic      i_valid,
    input logic      i_internal,
    // verilator lint_off UNUSEDSIGNAL
    // Whole structs come in, and the decision needs only some of their fields
    input issue_op_t i_op,
    input set_t      i_set,
    input logic      i_stale,
    input logic      i_keep_wbb,

    // Changes since T2 that an allocation can't take
    input logic i_state_ahead,
    input logic i_limits_moved,
    input logic i_limits_unsure,
    input logic i_config_changed,
    input logic i_pending_freed,

    // Way match and allocation choice from T2
    input tag_choice_t i_choice,

    // Internal invalidate
    input way_t      i_inval_way,
    input fill_idx_t i_inval_slot,
    input logic      i_inval_hit,
    input part_t     i_inval_owner,

    // Matched entries, status read now
    input logic         i_mshr_match,
    input mshr_idx_t    i_mshr_index,
    input mshr_status_t i_mshr,
    input logic         i_fill_match,
    input fill_idx_t    i_fill_index,
    input logic         i_fill_valid,
    input logic         i_wbb_match,
    input wbb_idx_t     i_wbb_index,
    input wbb_status_t  i_wbb,
    // verilator lint_on UNUSEDSIGNAL

    // State word with the op ahead's change
    input set_state_t i_state,

    input write_line_t i_wdata,

    // Resources
    input logic                  i_mshr_free_any,
    input mshr_idx_t             i_mshr_free_index,
    input logic      [PARTS-1:0] i_mshr_demand_ok,
    input logic      [PARTS-1:0] i_mshr_prefetch_ok,
    input logic                  i_wbb_free_any,
    input wbb_idx_t              i_wbb_free_index,
    input logic      [PARTS-1:0] i_wbb_part_ok,
    input logic      [BANKS-1:0] i_bank_space,

    // Commands
    output logic         o_result_valid,
    output t3_result_t   o_result,
    output logic         o_replay_event,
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

    // Array writes
    output logic       o_tag_write,
    output way_t       o_tag_write_way,
    output logic       o_tag_write_valid,
    output logic       o_tag_write_prefetched,
    output logic       o_state_write,
    output set_state_t o_state_word,

    // Occupancy and counters
    output logic  o_occ_inc,
    output part_t o_occ_inc_part,
    output logic  o_occ_dec,
    output part_t o_occ_dec_part,
    output logic  o_count_hit,
    output logic  o_count_miss,
    output logic  o_count_eviction,
    output logic  o_count_writeback,
    output part_t o_victim_owner,
    output logic  o_evict_other,

    // Predictor training and feedback
    output logic            o_train_valid,
    output pred_index_t     o_train_index,
    output logic            o_train_increment,
    output logic            o_feedback_valid,
    output feedback_event_t o_feedback
);

  // Request kinds
  logic is_read;
  logic is_prefetch;
  logic is_write;
  logic demand;
  logic bank_ok;
  logic [BANK_W-1:0] bank;

  // Matched entries
  logic mshr_merge_ok;
  logic wbb_has_data;
  logic wbb_sent;

  // Allocation
  logic need_mshr;
  logic need_wbb;
  logic mshr_ok;
  logic wbb_ok;
  logic try_allocate;
  logic overtake_cancel;

  // Decision
  logic finish;
  logic replay;
  wait_kind_e wait_kind;
  logic [WAIT_INDEX_W-1:0] wait_index;
  logic allocate;
  logic no_allocate;
  logic merge_mshr;
  logic hit_access;
  wbb_action_e wbb_action;
  logic wbb_alloc_data;

  assign is_read = (i_op.kind == REQ_READ);
  assign is_prefetch = (i_op.kind == REQ_PREFETCH);
  assign is_write = (i_op.kind == REQ_WRITE);
  assign demand = !is_prefetch;
  assign bank = bank_of(i_set);
  assign bank_ok = i_bank_space[bank];

  // A write may not pass a read target already in the MSHR
  assign mshr_merge_ok = i_mshr.open && (i_mshr.targets < TARGET_CNT_W'(MSHR_TARGETS)) &&
      !(is_write && i_mshr.has_read);
  assign wbb_has_data = (i_wbb.state == WBB_DATA) || (i_wbb.state == WBB_SENT);
  assign wbb_sent = (i_wbb.state == WBB_SENT);

  // Resources of an allocation
  assign need_mshr = !(is_write && i_op.full_line);
  assign need_wbb = i_choice.victim_valid && i_choice.victim_dirty;
  assign mshr_ok = i_mshr_free_any &&
      (is_prefetch ? i_mshr_prefetch_ok[i_choice.alloc_part] : i_mshr_demand_ok[i_choice.alloc_part]);
  assign wbb_ok = i_wbb_free_any && i_wbb_part_ok[i_choice.victim_owner];

  // Decision
  always_comb begin
    finish          = 1'b0;
    replay          = 1'b0;
    wait_kind       = WAIT_NONE;
    wait_index      = '0;
    allocate        = 1'b0;
    no_allocate     = 1'b0;
    merge_mshr      = 1'b0;
    hit_access      = 1'b0;
    wbb_action      = WBB_NONE;
    wbb_alloc_data  = 1'b0;
    try_allocate    = 1'b0;
    overtake_cancel = 1'b0;

    if (!i_valid || i_internal) begin
      // Internal ops are handled below and never replay
    end else if (is_write && i_op.no_strobe) begin
      finish = 1'b1;
    end else if (i_stale) begin
      replay = 1'b1;
    end else if (i_fill_match) begin
      // A slot freed since T2 sends the op round again at once
      if (!i_fill_valid) begin
        replay = 1'b1;
      end else if (is_prefetch) begin
        finish = 1'b1;
      end else begin
        replay     = 1'b1;
        wait_kind  = WAIT_FILL_IDX;
        wait_index = WAIT_INDEX_W'(i_fill_index);
      end
    end else if (i_mshr_match) begin
      if (!i_mshr.valid) begin
        replay = 1'b1;
      end else if (is_prefetch) begin
        finish = 1'b1;
      end else if (mshr_merge_ok) begin
        finish     = 1'b1;
        merge_mshr = 1'b1;
      end else begin
        replay     = 1'b1;
        wait_kind  = WAIT_MSHR_IDX;
        wait_index = WAIT_INDEX_W'(i_mshr_index);
      end
    end else if (i_choice.hit) begin
      if (is_prefetch) begin
        finish = 1'b1;
      end else if (!bank_ok) begin
        replay     = 1'b1;
        wait_kind  = WAIT_BANK;
        wait_index = WAIT_INDEX_W'(bank);
      end else begin
        finish     = 1'b1;
        hit_access = 1'b1;
      end
    end else if (i_wbb_match) begin
      if (i_wbb.state == WBB_FREE) begin
        replay = 1'b1;
      end else if (is_prefetch) begin
        finish = 1'b1;
      end else if (!wbb_has_data) begin
        replay     = 1'b1;
        wait_kind  = WAIT_WBB_IDX;
        wait_index = WAIT_INDEX_W'(i_wbb_index);
      end else if (is_read) begin
        // A partial entry can't serve a read, which waits for it to reach memory
        if (i_wbb.full) begin
          finish     = 1'b1;
          wbb_action = WBB_READ;
        end else begin
          replay     = 1'b1;
          wait_kind  = WAIT_WBB_IDX;
          wait_index = WAIT_INDEX_W'(i_wbb_index);
        end
      end else if (!i_op.full_line) begin
        if (wbb_sent) begin
          replay     = 1'b1;
          wait_kind  = WAIT_WBB_IDX;
          wait_index = WAIT_INDEX_W'(i_wbb_index);
        end else begin
          finish     = 1'b1;
          wbb_action = WBB_MERGE;
        end
      end else if (i_keep_wbb && !wbb_sent && i_choice.allowed_any) begin
        // A clean or flush runs, so the entry is not cancelled, and the write allocates once
        // it has been sent
        replay     = 1'b1;
        wait_kind  = WAIT_WBB_IDX;
        wait_index = WAIT_INDEX_W'(i_wbb_index);
      end else begin
        try_allocate    = 1'b1;
        overtake_cancel = !wbb_sent;
      end
    end else begin
      try_allocate = 1'b1;
    end

    // Miss, or a full-line write overtaking a WBB entry. The victim and the aged word were
    // chosen in T2, so any change since then that could alter them sends the op round again.
    if (try_allocate) begin
      if (i_limits_unsure || i_config_changed ||
          (i_choice.allowed_any && (i_state_ahead || i_limits_moved))) begin
        replay = 1'b1;
      end else if (!i_choice.allowed_any) begin
        if (is_prefetch) begin
          finish = 1'b1;
        end else if (is_read) begin
          if (mshr_ok) begin
            finish      = 1'b1;
            no_allocate = 1'b1;
          end else begin
            replay    = 1'b1;
            wait_kind = WAIT_MSHR_ANY;
          end
        end else if (overtake_cancel) begin
          // The unsent entry takes the whole line, so the line keeps one unsent entry
          finish     = 1'b1;
          wbb_action = WBB_MERGE;
        end else if (i_wbb_free_any && i_wbb_part_ok[i_choice.alloc_part]) begin
          finish         = 1'b1;
          no_allocate    = 1'b1;
          wbb_alloc_data = 1'b1;
        end else begin
          replay    = 1'b1;
          wait_kind = WAIT_WBB_ANY;
        end
      end else if (!i_choice.victim_found) begin
        if (is_prefetch) begin
          finish = 1'b1;
        end else if (i_pending_freed) begin
          // The wake of the freed fill slot has already been given
          replay = 1'b1;
        end else begin
          replay    = 1'b1;
          wait_kind = WAIT_FILL_ANY;
        end
      end else if (need_mshr && !mshr_ok) begin
        if (is_prefetch) begin
          finish = 1'b1;
        end else begin
          replay    = 1'b1;
          wait_kind = WAIT_MSHR_ANY;
        end
      end else if (need_wbb && !wbb_ok) begin
        if (is_prefetch) begin
          finish = 1'b1;
        end else begin
          replay    = 1'b1;
          wait_kind = WAIT_WBB_ANY;
        end
      end else if (!bank_ok) begin
        if (is_prefetch) begin
          finish = 1'b1;
        end else begin
          replay     = 1'b1;
          wait_kind  = WAIT_BANK;
          wait_index = WAIT_INDEX_W'(bank);
        end
      end else begin
        finish     = 1'b1;
        allocate   = 1'b1;
        wbb_action = overtake_cancel ? WBB_CANCEL : WBB_NONE;
      end
    end
  end

  assign o_replay_event = o_result_valid && replay && (wait_kind == WAIT_NONE);

  // Ingress result and prefetch acknowledge
  always_comb begin
    o_result_valid = i_valid && !i_internal;
    o_result = '0;
    o_prefetch_ack_valid = 1'b0;
    o_prefetch_ack_tracker = '0;
    if (o_result_valid) begin
      o_result.entry         = i_op.entry;
      o_result.done          = finish;
      o_result.wait_kind     = wait_kind;
      o_result.wait_index    = wait_index;
      o_prefetch_ack_valid   = finish && is_prefetch;
      o_prefetch_ack_tracker = i_op.tracker;
    end
  end

  // MSHR command
  always_comb begin
    o_mshr_cmd_valid = 1'b0;
    o_mshr_cmd = '0;
    if (merge_mshr || (allocate && need_mshr) || (no_allocate && is_read)) begin
      o_mshr_cmd_valid = 1'b1;
      o_mshr_cmd.cmd = merge_mshr ? MSHR_MERGE : MSHR_ALLOC;
      // An op that matched an MSHR never allocates one, so the early match flag picks the index
      o_mshr_cmd.index = i_mshr_match ? i_mshr_index : i_mshr_free_index;
      o_mshr_cmd.line = i_op.line;
      o_mshr_cmd.set = i_set;
      o_mshr_cmd.way = allocate ? i_choice.victim_way : '0;
      o_mshr_cmd.no_allocate = !merge_mshr && !allocate;
      o_mshr_cmd.prefetch = is_prefetch;
      o_mshr_cmd.promote = merge_mshr && i_mshr.prefetch;
      o_mshr_cmd.part = i_choice.alloc_part;
      o_mshr_cmd.core = i_op.core;
      o_mshr_cmd.read_target = is_read;
      o_mshr_cmd.write_target = is_write;
      o_mshr_cmd.tracker = i_op.tracker;
      o_mshr_cmd.wdata = i_wdata;
    end
  end

  // WBB command
  always_comb begin
    o_wbb_cmd_valid = 1'b0;
    o_wbb_cmd = '0;
    if ((allocate && need_wbb) || wbb_alloc_data || (wbb_action != WBB_NONE)) begin
      o_wbb_cmd_valid = 1'b1;
      o_wbb_cmd.action = wbb_action;
      o_wbb_cmd.action_entry = i_wbb_index;
      o_wbb_cmd.tracker = i_op.tracker;
      o_wbb_cmd.wdata = i_wdata;
      if (allocate && need_wbb) begin
        o_wbb_cmd.alloc = 1'b1;
        o_wbb_cmd.alloc_line = i_choice.victim_line;
        o_wbb_cmd.alloc_part = i_choice.victim_owner;
      end else if (wbb_alloc_data) begin
        o_wbb_cmd.alloc = 1'b1;
        o_wbb_cmd.alloc_data = 1'b1;
        o_wbb_cmd.alloc_line = i_op.line;
        o_wbb_cmd.alloc_part = i_choice.alloc_part;
      end
    end
  end

  // Bank request
  always_comb begin
    o_bank_req_valid = 1'b0;
    o_bank_req = '0;
    if (hit_access || allocate) begin
      o_bank_req_valid = 1'b1;
      o_bank_req.set = i_set;
      o_bank_req.way = allocate ? i_choice.victim_way : i_choice.hit_way;
      o_bank_req.victim_read = allocate && need_wbb;
      o_bank_req.victim_entry = i_wbb_free_index;
      o_bank_req.data_read = hit_access && is_read;
      o_bank_req.tracker = i_op.tracker;
      o_bank_req.data_write = is_write && (hit_access || !need_mshr);
      o_bank_req.full_line = i_op.full_line;
      o_bank_req.wdata = i_wdata;
      o_bank_req.marker = allocate && need_mshr;
      o_bank_req.marker_mshr = i_mshr_free_index;
    end
  end

  // Internal invalidate
  assign o_inval_done_valid = i_valid && i_internal;
  assign o_inval_done_slot  = i_inval_slot;

  // Array writes. A prefetch hit leaves the state alone.
  always_comb begin
    o_tag_write = 1'b0;
    o_tag_write_way = '0;
    o_tag_write_valid = 1'b0;
    o_tag_write_prefetched = 1'b0;
    o_state_write = 1'b0;
    o_state_word = i_state;
    if (i_valid && i_internal && i_inval_hit) begin
      o_tag_write = 1'b1;
      o_tag_write_way = i_inval_way;
      o_state_write = 1'b1;
      o_state_word[i_inval_way].dirty = 1'b0;
      o_state_word[i_inval_way].reuse = 1'b0;
    end else if (allocate) begin
      o_tag_write = 1'b1;
      o_tag_write_way = i_choice.victim_way;
      o_tag_write_valid = 1'b1;
      o_tag_write_prefetched = is_prefetch;
      o_state_write = 1'b1;
      o_state_word = i_choice.aged_state;
      o_state_word[i_choice.victim_way].rrpv = i_choice.insert_rrpv;
      o_state_word[i_choice.victim_way].dirty = is_write;
      o_state_word[i_choice.victim_way].reuse = 1'b0;
    end else if (hit_access) begin
      o_state_write = 1'b1;
      o_state_word[i_choice.hit_way].rrpv = '0;
      o_state_word[i_choice.hit_way].reuse = 1'b1;
      if (is_write) begin
        o_state_word[i_choice.hit_way].dirty = 1'b1;
      end
    end else if (merge_mshr && is_write && !i_mshr.no_allocate) begin
      // A prefetch allocated the way clean, so the merged write must mark it dirty here
      o_state_write = 1'b1;
      o_state_word[i_mshr.way].dirty = 1'b1;
    end
  end

  // Occupancy and counters
  always_comb begin
    o_occ_inc = allocate;
    o_occ_inc_part = i_choice.alloc_part;
    o_occ_dec = (allocate && i_choice.victim_valid) || (i_valid && i_internal && i_inval_hit);
    o_occ_dec_part = allocate ? i_choice.victim_owner : i_inval_owner;
    o_count_hit = hit_access;
    o_count_miss = finish && demand && !hit_access && !(is_write && i_op.no_strobe);
    o_count_eviction = allocate && i_choice.victim_valid;
    o_count_writeback = allocate && need_wbb;
    o_victim_owner = i_choice.victim_owner;
    o_evict_other = allocate && i_choice.victim_valid && (i_choice.victim_owner != i_choice.alloc_part);
  end

  // Predictor training, on a line's first demand hit or the eviction of a line never reused
  always_comb begin
    o_train_valid = 1'b0;
    o_train_index = pred_index(i_choice.hit_owner, i_choice.hit_signature);
    o_train_increment = 1'b1;
    if (hit_access && !i_choice.hit_reuse) begin
      o_train_valid = 1'b1;
    end else if (allocate && i_choice.victim_valid && !i_choice.victim_reuse) begin
      o_train_valid = 1'b1;
      o_train_index = pred_index(i_choice.victim_owner, i_choice.victim_signature);
      o_train_increment = 1'b0;
    end
  end

  // Feedback event
  always_comb begin
    o_feedback_valid = i_valid && !i_internal && finish;
    o_feedback = '0;
    o_feedback.core = i_op.core;
    o_feedback.line = i_op.line;
    o_feedback.prefetch_alloc = allocate && is_prefetch;
    o_feedback.victim_valid = allocate && i_choice.victim_valid;
    o_feedback.victim_line = i_choice.victim_line;
    o_feedback.demand_miss = demand && o_mshr_cmd_valid && (o_mshr_cmd.cmd == MSHR_ALLOC);
    o_feedback.used = hit_access && i_choice.hit_prefetched && !i_choice.hit_reuse;
    o_feedback.used_core = i_choice.hit_core;
    o_feedback.late = merge_mshr && i_mshr.prefetch;
    o_feedback.late_core = i_mshr.core;
  end

  // Assertions
`ifndef SYNTHESIS
  // The checks start at the first reset, because every input may be unknown or random before it
  bit reset_seen;

  crl_reset_seen u_reset_seen (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .o_seen (reset_seen)
  );

  a_final_or_replay :
  assert final (!reset_seen || !(finish && replay));

  a_one_decision :
  assert final (!reset_seen || !(i_valid && !i_internal) || (finish != replay));

  a_no_allocation_after_state_change :
  assert final (!reset_seen || !(allocate && i_state_ahead));

  a_no_allocation_after_limit_change :
  assert final (!reset_seen || !(allocate && (i_limits_moved || i_limits_unsure)));

  a_no_allocation_after_config_change :
  assert final (!reset_seen || !(allocate && i_config_changed));

  a_no_wait_on_freed_fill :
  assert final (!reset_seen || !(replay && (wait_kind == WAIT_FILL_ANY) && i_pending_freed));

  a_one_training :
  assert final (!reset_seen || !(hit_access && allocate));
`endif

endmodule
