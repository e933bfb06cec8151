// Tag pipeline of the slice. One op per cycle enters T0 (an internal invalidate first, then
// ingress), reads the tag and state arrays, compares its line against the ways and the MSHR,
// fill slot and WBB status in T2, and is decided in T3, which is the only stage that changes
// anything. Tag and state writes land one cycle later from the T4 register. Younger ops of the
// same set take the T4 state word by forwarding, and are replayed if a tag write passes them.
module crl_tag_pipe
  import crl_pkg::*;
#(
    parameter int unsigned SETS = 2048,
    parameter int unsigned MSHRS = 48,
    // verilator lint_off UNUSEDPARAM
    // The predictor and the join partition are not built yet, so both have no effect
    parameter bit PREDICTOR_EN = 1'b1,
    parameter bit JOIN_EN = 1'b1
    // verilator lint_on UNUSEDPARAM
) (
    input logic i_clk,
    input logic i_rst_n,

    // verilator lint_off UNUSEDSIGNAL
    // Only the allocation limits and the stash partition are used here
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

    // Statistics
    output stat_event_t o_stat,
    output occupancy_t  o_occupancy[PARTS]
);

  localparam int unsigned SET_W = $clog2(SETS);
  localparam int unsigned TAG_W = LINE_ADDR_W - SET_W;

  // Tag word fields, low to high
  localparam int unsigned VALID_BIT = TAG_W;
  localparam int unsigned OWNER_LSB = VALID_BIT + 1;
  localparam int unsigned SIG_LSB = OWNER_LSB + PART_W;
  localparam int unsigned CORE_LSB = SIG_LSB + SIG_W;
  localparam int unsigned PREFETCHED_BIT = CORE_LSB + CORE_W;
  localparam int unsigned TAG_WORD_W = PREFETCHED_BIT + 1;

  // Stage distance from the T3 decision of an allocation to its empty T3 slot
  localparam int unsigned EMPTY_SLOT_DELAY = 4;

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

  logic                          init_done;

  // T0
  logic                          t0_valid;
  logic                          t0_internal;
  issue_op_t                     t0_op;
  pipe_set_t                     t0_set;
  logic                          inval_wait_r;

  // T1
  logic                          t1_valid_r;
  logic                          t1_internal_r;
  issue_op_t                     t1_op_r;
  way_t                          t1_inval_way_r;
  fill_idx_t                     t1_inval_slot_r;
  logic                          t1_forwarded_r;
  set_state_t                    t1_state_r;
  pipe_set_t                     t1_set;
  tag_word_t                     ram_tag_words        [            WAYS];
  set_state_t                    ram_state;

  // T2
  logic                          t2_valid_r;
  logic                          t2_internal_r;
  issue_op_t                     t2_op_r;
  way_t                          t2_inval_way_r;
  fill_idx_t                     t2_inval_slot_r;
  logic                          t2_stale_r;
  set_state_t                    t2_state_r;
  tag_word_t                     t2_tag_words_r       [            WAYS];
  pipe_set_t                     t2_set;
  pipe_tag_t                     t2_tag;
  way_mask_t                     t2_hits;
  way_mask_t                     t2_valid_ways;
  way_t                          t2_hit_way;
  logic                          t2_mshr_match;
  logic         [     MSHRS-1:0] t2_mshr_matches;
  mshr_idx_t                     t2_mshr_index;
  way_mask_t                     t2_mshr_pending;
  logic                          t2_fill_match;
  fill_idx_t                     t2_fill_index;
  logic         [FILL_SLOTS-1:0] t2_fill_pending;
  logic                          t2_wbb_match;
  wbb_idx_t                      t2_wbb_index;

  // T3
  logic                          t3_valid_r;
  logic                          t3_internal_r;
  issue_op_t                     t3_op_r;
  way_t                          t3_inval_way_r;
  fill_idx_t                     t3_inval_slot_r;
  logic                          t3_stale_r;
  logic                          t3_behind_r;
  set_state_t                    t3_state_r;
  way_mask_t                     t3_valid_ways_r;
  part_t                         t3_owners_r          [            WAYS];
  pipe_tag_t                     t3_tags_r            [            WAYS];
  way_mask_t                     t3_hits_r;
  way_t                          t3_hit_way_r;
  logic                          t3_mshr_match_r;
  mshr_idx_t                     t3_mshr_index_r;
  logic         [     MSHRS-1:0] t3_mshr_matches_r;
  mshr_status_t                  t3_mshr;
  way_mask_t                     t3_mshr_pending_r;
  logic                          t3_fill_match_r;
  fill_idx_t                     t3_fill_index_r;
  logic         [FILL_SLOTS-1:0] t3_fill_pending_r;
  logic                          t3_wbb_match_r;
  wbb_idx_t                      t3_wbb_index_r;
  pipe_set_t                     t3_set;
  logic                          t3_stale;
  set_state_t                    t3_state;
  logic                          t3_may_write_tag;
  part_t                         t3_alloc_part;
  way_mask_t                     t3_pending;
  way_mask_t                     t3_allowed;
  way_mask_t                     t3_candidates;
  logic                          t3_victim_found;
  way_t                          t3_victim_way;
  set_state_t                    t3_aged_state;
  logic         [     PARTS-1:0] at_max;
  logic         [     PARTS-1:0] protected_part;

  // T3 decision
  logic                          tag_write;
  way_t                          tag_write_way;
  logic                          tag_write_valid;
  logic                          tag_write_prefetched;
  logic                          state_write;
  set_state_t                    state_word;
  logic                          occ_inc;
  part_t                         occ_inc_part;
  logic                          occ_dec;
  part_t                         occ_dec_part;
  logic                          count_hit;
  logic                          count_miss;
  logic                          count_eviction;
  logic                          count_writeback;
  part_t                         victim_owner;

  // T4 write register
  logic                          t4_tag_we_r;
  logic                          t4_state_we_r;
  pipe_set_t                     t4_set_r;
  way_t                          t4_way_r;
  tag_word_t                     t4_tag_word_r;
  set_state_t                    t4_state_r;

  // Occupancy and statistics
  occupancy_t                    occupancy_r          [           PARTS];
  logic         [     PARTS-1:0] occ_up_r;
  logic         [     PARTS-1:0] occ_down_r;
  occupancy_t                    occupancy_nxt        [           PARTS];
  logic         [     PARTS-1:0] at_max_up_r;
  logic         [     PARTS-1:0] at_max_same_r;
  logic         [     PARTS-1:0] at_max_down_r;
  logic         [     PARTS-1:0] protected_up_r;
  logic         [     PARTS-1:0] protected_same_r;
  logic         [     PARTS-1:0] protected_down_r;
  stat_event_t                   t3_stat;
  stat_event_t                   deferred_stat;
  stat_event_t                   deferred_stat_r      [EMPTY_SLOT_DELAY];

  // Arrays and init walk
  crl_tag_array #(
      .SETS      (SETS),
      .TAG_WORD_W(TAG_WORD_W)
  ) u_tag_array (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .o_init_done       (init_done),
      .i_read_en         (t0_valid),
      .i_read_set        (t0_set),
      .o_tag_words       (ram_tag_words),
      .o_state           (ram_state),
      .i_tag_write_en    (t4_tag_we_r),
      .i_tag_write_way   (t4_way_r),
      .i_tag_write_word  (t4_tag_word_r),
      .i_state_write_en  (t4_state_we_r),
      .i_state_write_word(t4_state_r),
      .i_write_set       (t4_set_r)
  );

  assign o_init_done = init_done;

  // T0: op selection and grant
  // A lookup that missed, or an internal op, may write a tag from T4 in the next cycle, when
  // the one-port tag RAMs cannot be read, so the T0 slot behind it is kept empty.
  assign t3_may_write_tag = t3_valid_r && (t3_internal_r ||
      (!t3_stale_r && (t3_hits_r == '0) && !t3_mshr_match_r && !t3_fill_match_r &&
       !(t3_op_r.kind == REQ_WRITE && t3_op_r.no_strobe)));

  assign o_grant = init_done && !inval_wait_r && !t3_may_write_tag;

  // The internal op takes any T0 slot that ingress left empty and no tag write occupies
  assign t0_internal = i_inval_valid && init_done && !i_issue_valid && !t4_tag_we_r;
  assign t0_valid = i_issue_valid || t0_internal;
  assign o_inval_ready = t0_internal;

  always_comb begin
    t0_op = i_issue_op;
    if (!i_issue_valid) begin
      t0_op = '0;
      t0_op.line = i_inval.line;
    end
  end

  assign t0_set = set_of(t0_op.line);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      inval_wait_r <= 1'b0;
    end else begin
      inval_wait_r <= i_inval_valid && !t0_internal;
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
      t2_op_r         <= t1_op_r;
      t2_inval_way_r  <= t1_inval_way_r;
      t2_inval_slot_r <= t1_inval_slot_r;
      t2_stale_r      <= t4_tag_we_r && (t4_set_r == t1_set);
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

  // T2: way, MSHR, fill slot and WBB compares
  assign t2_set = set_of(t2_op_r.line);
  assign t2_tag = tag_of(t2_op_r.line);

  always_comb begin
    t2_hit_way = '0;
    for (int way = 0; way < WAYS; way++) begin
      t2_valid_ways[way] = t2_tag_words_r[way][VALID_BIT];
      t2_hits[way] = t2_valid_ways[way] && (t2_tag_words_r[way][TAG_W-1:0] == t2_tag);
      if (t2_hits[way]) begin
        t2_hit_way |= way_t'(way);
      end
    end
  end

  crl_tag_match #(
      .SETS (SETS),
      .MSHRS(MSHRS)
  ) u_match (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_valid       (t2_valid_r),
      .i_line        (t2_op_r.line),
      .i_mshr_status (i_mshr_status),
      .i_fill_status (i_fill_status),
      .i_wbb_status  (i_wbb_status),
      .o_mshr_match  (t2_mshr_match),
      .o_mshr_matches(t2_mshr_matches),
      .o_mshr_index  (t2_mshr_index),
      .o_mshr_pending(t2_mshr_pending),
      .o_fill_match  (t2_fill_match),
      .o_fill_index  (t2_fill_index),
      .o_fill_pending(t2_fill_pending),
      .o_wbb_match   (t2_wbb_match),
      .o_wbb_index   (t2_wbb_index)
  );

  // Write data is read from the request table now and arrives in T3
  assign o_wdata_rd_en = t2_valid_r && !t2_internal_r && (t2_op_r.kind == REQ_WRITE) &&
      !t2_op_r.no_strobe;
  assign o_wdata_rd_entry = t2_op_r.entry;

  // T2 to T3
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      t3_valid_r <= 1'b0;
    end else begin
      t3_valid_r <= t2_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (t2_valid_r) begin
      t3_internal_r     <= t2_internal_r;
      t3_op_r           <= t2_op_r;
      t3_inval_way_r    <= t2_inval_way_r;
      t3_inval_slot_r   <= t2_inval_slot_r;
      t3_stale_r        <= t2_stale_r || (t4_tag_we_r && (t4_set_r == t2_set));
      t3_state_r        <= (t4_state_we_r && (t4_set_r == t2_set)) ? t4_state_r : t2_state_r;
      t3_behind_r       <= t3_valid_r && (t3_set == t2_set);
      t3_valid_ways_r   <= t2_valid_ways;
      t3_hits_r         <= t2_hits;
      t3_hit_way_r      <= t2_hit_way;
      t3_mshr_match_r   <= t2_mshr_match;
      t3_mshr_index_r   <= t2_mshr_index;
      t3_mshr_matches_r <= t2_mshr_matches;
      t3_mshr_pending_r <= t2_mshr_pending;
      t3_fill_match_r   <= t2_fill_match;
      t3_fill_index_r   <= t2_fill_index;
      t3_fill_pending_r <= t2_fill_pending;
      t3_wbb_match_r    <= t2_wbb_match;
      t3_wbb_index_r    <= t2_wbb_index;
      for (int way = 0; way < WAYS; way++) begin
        t3_owners_r[way] <= t2_tag_words_r[way][OWNER_LSB+:PART_W];
        t3_tags_r[way]   <= t2_tag_words_r[way][TAG_W-1:0];
      end
    end
  end

  // T3: forwarding from the op ahead, candidates and victim
  assign t3_set = set_of(t3_op_r.line);

  // The op ahead sits in T4 now, so its writes are the only ones we have not yet seen
  assign t3_stale = t3_stale_r || (t3_behind_r && t4_tag_we_r);
  assign t3_state = (t3_behind_r && t4_state_we_r) ? t4_state_r : t3_state_r;

  // Stash writes allocate in the stash partition
  assign t3_alloc_part = (t3_op_r.kind == REQ_WRITE && t3_op_r.stash) ?
      i_config.stash_part : t3_op_r.part;

  // Fill slots freed since T2 no longer hold their way. An MSHR freed since T2 has handed its
  // way to a fill slot, so its bit stays set.
  always_comb begin
    t3_pending = t3_mshr_pending_r;
    for (int slot = 0; slot < FILL_SLOTS; slot++) begin
      if (t3_fill_pending_r[slot] && i_fill_status[slot].valid) begin
        t3_pending[i_fill_status[slot].way] = 1'b1;
      end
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

  // Occupancy limits from counts that hold every older allocation
  // The last T3 change is still in its event register. The limits are compared one cycle
  // ahead for each change it can be, so T3 only picks one of three registered bits.
  always_comb begin
    for (int part = 0; part < PARTS; part++) begin
      if (occ_up_r[part] && !occ_down_r[part]) begin
        at_max[part] = at_max_up_r[part];
        protected_part[part] = protected_up_r[part];
      end else if (occ_down_r[part] && !occ_up_r[part]) begin
        at_max[part] = at_max_down_r[part];
        protected_part[part] = protected_down_r[part];
      end else begin
        at_max[part] = at_max_same_r[part];
        protected_part[part] = protected_same_r[part];
      end
    end
  end

  always_comb begin
    for (int way = 0; way < WAYS; way++) begin
      logic own_line;
      own_line = t3_valid_ways_r[way] && (t3_owners_r[way] == t3_alloc_part);
      t3_allowed[way] = i_config.way_mask[t3_alloc_part][way] &&
          !(t3_valid_ways_r[way] && !own_line && protected_part[t3_owners_r[way]]) &&
          (!at_max[t3_alloc_part] || own_line);
    end
  end

  assign t3_candidates = t3_allowed & ~t3_pending;

  crl_victim_select u_victim_select (
      .i_candidates(t3_candidates),
      .i_valid     (t3_valid_ways_r),
      .i_state     (t3_state),
      .o_found     (t3_victim_found),
      .o_victim    (t3_victim_way),
      .o_aged_state(t3_aged_state)
  );

  // T3: outcome and commands
  crl_tag_outcome u_outcome (
      .i_valid               (t3_valid_r),
      .i_internal            (t3_internal_r),
      .i_op                  (t3_op_r),
      .i_set                 (set_t'(t3_set)),
      .i_stale               (t3_stale),
      .i_hit                 (t3_hits_r != '0),
      .i_hit_way             (t3_hit_way_r),
      .i_inval_way           (t3_inval_way_r),
      .i_inval_slot          (t3_inval_slot_r),
      .i_inval_hit           (t3_hits_r[t3_inval_way_r]),
      .i_inval_owner         (t3_owners_r[t3_inval_way_r]),
      .i_mshr_match          (t3_mshr_match_r),
      .i_mshr_index          (t3_mshr_index_r),
      .i_mshr                (t3_mshr),
      .i_fill_match          (t3_fill_match_r),
      .i_fill_index          (t3_fill_index_r),
      .i_fill_valid          (i_fill_status[t3_fill_index_r].valid),
      .i_wbb_match           (t3_wbb_match_r),
      .i_wbb_index           (t3_wbb_index_r),
      .i_wbb                 (i_wbb_status[t3_wbb_index_r]),
      .i_alloc_part          (t3_alloc_part),
      .i_allowed_any         (t3_allowed != '0),
      .i_victim_found        (t3_victim_found),
      .i_victim_way          (t3_victim_way),
      .i_victim_valid        (t3_valid_ways_r[t3_victim_way]),
      .i_victim_dirty        (t3_state[t3_victim_way].dirty),
      .i_victim_owner        (t3_owners_r[t3_victim_way]),
      .i_victim_line         ({t3_tags_r[t3_victim_way], t3_set}),
      .i_state               (t3_state),
      .i_aged_state          (t3_aged_state),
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
      .o_victim_owner        (victim_owner)
  );

  // T4 write register
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      t4_tag_we_r   <= 1'b0;
      t4_state_we_r <= 1'b0;
    end else begin
      t4_tag_we_r   <= tag_write;
      t4_state_we_r <= state_write;
    end
  end

  always_ff @(posedge i_clk) begin
    if (tag_write || state_write) begin
      t4_set_r <= t3_set;
      t4_way_r <= tag_write_way;
      t4_state_r <= state_word;
      t4_tag_word_r <= '0;
      if (tag_write_valid) begin
        t4_tag_word_r[TAG_W-1:0]         <= tag_of(t3_op_r.line);
        t4_tag_word_r[VALID_BIT]         <= 1'b1;
        t4_tag_word_r[OWNER_LSB+:PART_W] <= t3_alloc_part;
        t4_tag_word_r[SIG_LSB+:SIG_W]    <= t3_op_r.signature;
        t4_tag_word_r[CORE_LSB+:CORE_W]  <= t3_op_r.core;
        t4_tag_word_r[PREFETCHED_BIT]    <= tag_write_prefetched;
      end
    end
  end

  // Occupancy
  // The T3 change is registered as it comes and counted one cycle later, because T3 decides
  // it too late for the adders.
  always_comb begin
    for (int part = 0; part < PARTS; part++) begin
      occupancy_nxt[part] = occupancy_r[part];
      if (occ_up_r[part] && !occ_down_r[part]) begin
        occupancy_nxt[part] = occupancy_r[part] + OCC_W'(1);
      end else if (occ_down_r[part] && !occ_up_r[part]) begin
        occupancy_nxt[part] = occupancy_r[part] - OCC_W'(1);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      occ_up_r   <= '0;
      occ_down_r <= '0;
      for (int part = 0; part < PARTS; part++) begin
        occupancy_r[part] <= '0;
      end
    end else begin
      for (int part = 0; part < PARTS; part++) begin
        occ_up_r[part]    <= occ_inc && (occ_inc_part == part_t'(part));
        occ_down_r[part]  <= occ_dec && (occ_dec_part == part_t'(part));
        occupancy_r[part] <= occupancy_nxt[part];
      end
    end
  end

  // Limits of the next cycle, for an increment, no change and a decrement by the T3 of this one
  always_ff @(posedge i_clk) begin
    for (int part = 0; part < PARTS; part++) begin
      logic [OCC_W:0] count;
      logic [OCC_W:0] max_lines;
      logic [OCC_W:0] min_lines;
      count = (OCC_W + 1)'(occupancy_nxt[part]);
      max_lines = (OCC_W + 1)'(i_config.max_lines[part]);
      min_lines = (OCC_W + 1)'(i_config.min_lines[part]);
      at_max_up_r[part] <= count + 1'b1 >= max_lines;
      at_max_same_r[part] <= count >= max_lines;
      at_max_down_r[part] <= count >= max_lines + 1'b1;
      protected_up_r[part] <= count + 1'b1 <= min_lines;
      protected_same_r[part] <= count <= min_lines;
      protected_down_r[part] <= count <= min_lines + 1'b1;
    end
  end

  assign o_occupancy = occupancy_r;

  // Statistics
  // An event carries one partition. When an allocation evicts a line of another partition
  // than the requester, we send the eviction four cycles later, in the T3 slot that the
  // allocation's own tag-write bubble leaves empty.
  always_comb begin
    t3_stat       = '0;
    deferred_stat = '0;
    if (count_eviction && (count_hit || count_miss) && (victim_owner != t3_op_r.part)) begin
      t3_stat.valid           = 1'b1;
      t3_stat.part            = t3_op_r.part;
      t3_stat.hit             = count_hit;
      t3_stat.miss            = count_miss;
      deferred_stat.valid     = 1'b1;
      deferred_stat.part      = victim_owner;
      deferred_stat.eviction  = 1'b1;
      deferred_stat.writeback = count_writeback;
    end else if (count_hit || count_miss) begin
      t3_stat.valid     = 1'b1;
      t3_stat.part      = t3_op_r.part;
      t3_stat.hit       = count_hit;
      t3_stat.miss      = count_miss;
      t3_stat.eviction  = count_eviction;
      t3_stat.writeback = count_writeback;
    end else if (count_eviction) begin
      t3_stat.valid     = 1'b1;
      t3_stat.part      = victim_owner;
      t3_stat.eviction  = 1'b1;
      t3_stat.writeback = count_writeback;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int stage = 0; stage < EMPTY_SLOT_DELAY; stage++) begin
        deferred_stat_r[stage] <= '0;
      end
    end else begin
      deferred_stat_r[0] <= deferred_stat;
      for (int stage = 1; stage < EMPTY_SLOT_DELAY; stage++) begin
        deferred_stat_r[stage] <= deferred_stat_r[stage-1];
      end
    end
  end

  assign o_stat = t3_stat.valid ? t3_stat : deferred_stat_r[EMPTY_SLOT_DELAY-1];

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
      tag_write && tag_write_valid |-> !t3_pending[tag_write_way]);

  a_victim_is_candidate :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      tag_write && tag_write_valid |-> t3_candidates[tag_write_way]);

  a_mshr_alloc_when_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_mshr_cmd_valid && (o_mshr_cmd.cmd == MSHR_ALLOC) |-> i_mshr_free_any);

  a_wbb_alloc_when_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_wbb_cmd_valid && o_wbb_cmd.alloc |-> i_wbb_free_any);

  a_tag_write_announced :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) tag_write |-> t3_may_write_tag);

  a_deferred_slot_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      deferred_stat_r[EMPTY_SLOT_DELAY-1].valid |-> !t3_stat.valid);

  a_internal_never_stale_way :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      t3_valid_r && t3_internal_r |-> !(t4_tag_we_r && t3_behind_r && (t4_way_r == t3_inval_way_r)));

  for (genvar part = 0; part < PARTS; part++) begin : g_occupancy_checks
    a_occupancy_no_underflow :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        occ_down_r[part] && !occ_up_r[part] |-> occupancy_r[part] != '0);

    a_occupancy_no_overflow :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        occupancy_r[part] <= OCC_W'(SETS * WAYS));
  end

  a_grant_returns :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) init_done |-> ##[0:16] o_grant);

endmodule
