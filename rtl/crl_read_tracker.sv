// The read tracker holds every outstanding upstream read from acceptance to its last R beat.
// Reads with the same ID form a chain, and only the head of a chain may issue. The head moves
// to the next read once the last beat of the old head has entered the in-order R path, and
// one eligible head is picked per cycle in round-robin order. Entries are picked and updated
// as one-hot masks, and every search over the 128 entries runs as 16 groups of 8.
module crl_read_tracker
  import crl_pkg::*;
#(
    parameter int unsigned LOOKUPS = BANKS + 2,
    parameter int unsigned BANK_LOOKUPS = BANKS,
    parameter int unsigned ENTRIES = TRACKERS
) (
    input logic i_clk,
    input logic i_rst_n,

    // Allocation at acceptance
    input  logic                       i_alloc_valid,
    input  tracker_alloc_t             i_alloc,
    output tracker_idx_t               o_free_index,
    output logic           [PARTS-1:0] o_part_ok,

    // Chain state of the lines the sources offer, the bank picked and the lookup of the line
    // taken. The first BANK_LOOKUPS lookups are the lines of the banks.
    input  tracker_idx_t                    i_lookup_index  [LOOKUPS],
    input  logic         [BANK_LOOKUPS-1:0] i_bank_picked,
    input  logic         [     LOOKUPS-1:0] i_arrival_lookup,
    output logic         [     LOOKUPS-1:0] o_lookup_head,
    output axi_id_t                         o_lookup_id     [LOOKUPS],
    output part_t                           o_lookup_part   [LOOKUPS],

    // Data and prefetch completion
    input logic                       i_data_valid,
    input tracker_idx_t               i_data_tracker,
    input logic                       i_data_error,
    input logic                       i_data_bypass,
    input logic         [LOOKUPS-1:0] i_bypass_lookup,
    input logic                       i_prefetch_ack_valid,
    input tracker_idx_t               i_prefetch_ack,

    // Beat issue into the R path
    input  logic         i_issue_enable,
    output logic         o_issue_valid,
    output tracker_idx_t o_issue_index,
    output axi_id_t      o_issue_id,
    output part_t        o_issue_part,
    output logic         o_issue_last,
    output logic         o_issue_zero,
    output logic         o_issue_error,

    // Last beat taken on R
    input logic         i_free_valid,
    input tracker_idx_t i_free_index,
    input part_t        i_free_part
);

  localparam int unsigned COUNT_W = $clog2(ENTRIES + 1);
  localparam int unsigned UNMET_SUM_W = $clog2(PARTS * TRACKER_PART_MIN + 1);
  localparam logic [COUNT_W-1:0] PART_MIN = COUNT_W'(TRACKER_PART_MIN);
  localparam int unsigned GROUP = (ENTRIES < 8) ? ENTRIES : 8;
  localparam int unsigned GROUPS = ENTRIES / GROUP;
  localparam int unsigned GROUP_SHIFT = $clog2(GROUP);
  localparam int unsigned SUPER = (GROUPS < 4) ? GROUPS : 4;
  localparam int unsigned SUPERS = GROUPS / SUPER;
  localparam int unsigned SUPERS2 = 2 * SUPERS;
  localparam int unsigned HALF = (GROUP < 4) ? GROUP : GROUP / 2;
  localparam int unsigned HALVES = GROUP / HALF;
  localparam int unsigned COMPARE_W = (COUNT_W > UNMET_SUM_W) ? COUNT_W : UNMET_SUM_W;
  localparam int unsigned SOURCES = LOOKUPS - BANK_LOOKUPS + 1;
  localparam int unsigned MEMBER_COPIES = (GROUPS < 4) ? GROUPS : 4;
  localparam int unsigned COPY_GROUPS = GROUPS / MEMBER_COPIES;
  localparam int unsigned COPY_SHIFT = GROUP_SHIFT + $clog2(COPY_GROUPS);

  typedef logic [ENTRIES-1:0] entry_mask_t;

  // Groups below each group that hold a set bit, found over groups of four groups first, so
  // no OR chain runs over all 16 groups even when synthesis shares terms
  function automatic logic [GROUPS-1:0] lower_any(input logic [GROUPS-1:0] group_any);
    logic [SUPERS-1:0] super_any;
    for (int u = 0; u < SUPERS; u++) super_any[u] = |group_any[u*SUPER+:SUPER];
    for (int g = 0; g < GROUPS; g++) begin
      lower_any[g] = ((super_any & SUPERS'((1 << (g / SUPER)) - 1)) != '0) ||
          ((group_any[(g/SUPER)*SUPER+:SUPER] & SUPER'((1 << (g % SUPER)) - 1)) != '0);
    end
  endfunction

  // Members below each member of a group that are set, found over halves of the group in the
  // same way
  function automatic logic [GROUP-1:0] lower_member(input logic [GROUP-1:0] member);
    logic [HALVES-1:0] half_any;
    for (int h = 0; h < HALVES; h++) half_any[h] = |member[h*HALF+:HALF];
    for (int i = 0; i < GROUP; i++) begin
      lower_member[i] = ((half_any & HALVES'((1 << (i / HALF)) - 1)) != '0) ||
          ((member[(i/HALF)*HALF+:HALF] & HALF'((1 << (i % HALF)) - 1)) != '0);
    end
  endfunction

  // Lowest set bit as a one-hot mask. The group is found first, and the bit within every
  // group in parallel, so the depth grows with log2 of the entry count.
  function automatic entry_mask_t lowest_set(input entry_mask_t mask);
    logic [GROUPS-1:0] group_any;
    logic [GROUPS-1:0] group_lower;
    logic [ GROUP-1:0] member;
    logic [ GROUP-1:0] member_lower;
    for (int g = 0; g < GROUPS; g++) group_any[g] = |mask[g*GROUP+:GROUP];
    group_lower = lower_any(group_any);
    for (int g = 0; g < GROUPS; g++) begin
      member = mask[g*GROUP+:GROUP];
      member_lower = lower_member(member);
      for (int i = 0; i < GROUP; i++) begin
        lowest_set[g*GROUP+i] = group_any[g] && !group_lower[g] && member[i] && !member_lower[i];
      end
    end
  endfunction

  // Round-robin pick, the lowest bit of the upper mask or else of the whole mask. Both masks
  // are searched as one of twice the size, upper first, so the choice between them is made per
  // group instead of by a select of 128 entries.
  function automatic entry_mask_t rotate_pick(input entry_mask_t upper, input entry_mask_t all);
    logic [2*ENTRIES-1:0] both;
    logic [ 2*GROUPS-1:0] group_any;
    logic [ 2*GROUPS-1:0] group_lower;
    logic [  SUPERS2-1:0] super_any;
    logic [    GROUP-1:0] member;
    logic [    GROUP-1:0] member_lower;
    both = {all, upper};
    for (int g = 0; g < 2 * GROUPS; g++) group_any[g] = |both[g*GROUP+:GROUP];
    for (int u = 0; u < SUPERS2; u++) super_any[u] = |group_any[u*SUPER+:SUPER];
    for (int g = 0; g < 2 * GROUPS; g++) begin
      group_lower[g] = ((super_any & SUPERS2'((1 << (g / SUPER)) - 1)) != '0) ||
          ((group_any[(g/SUPER)*SUPER+:SUPER] & SUPER'((1 << (g % SUPER)) - 1)) != '0);
    end
    rotate_pick = '0;
    for (int g = 0; g < 2 * GROUPS; g++) begin
      member = both[g*GROUP+:GROUP];
      member_lower = lower_member(member);
      for (int i = 0; i < GROUP; i++) begin
        rotate_pick[(g%GROUPS)*GROUP+i] |= group_any[g] && !group_lower[g] && member[i] &&
            !member_lower[i];
      end
    end
  endfunction

  // Entries above the lowest set bit, in the same two levels. It is found from the mask
  // itself, so the start of the next search does not wait for the pick.
  function automatic entry_mask_t above_lowest(input entry_mask_t mask);
    logic [GROUPS-1:0] group_any;
    logic [GROUPS-1:0] group_lower;
    logic [ GROUP-1:0] member_lower;
    for (int g = 0; g < GROUPS; g++) group_any[g] = |mask[g*GROUP+:GROUP];
    group_lower = lower_any(group_any);
    for (int g = 0; g < GROUPS; g++) begin
      member_lower = lower_member(mask[g*GROUP+:GROUP]);
      for (int i = 0; i < GROUP; i++) begin
        above_lowest[g*GROUP+i] = group_lower[g] || member_lower[i];
      end
    end
  endfunction

  function automatic tracker_idx_t index_of(input entry_mask_t onehot);
    entry_mask_t column;
    for (int k = 0; k < TRACKER_W; k++) begin
      for (int e = 0; e < ENTRIES; e++) column[e] = ((e >> k) & 1) != 0;
      index_of[k] = |(onehot & column);
    end
  endfunction

  // Entry state
  entry_mask_t                    valid_r;
  entry_mask_t                    head_r;
  entry_mask_t                    ready_r;
  entry_mask_t                    zero_r;
  entry_mask_t                    error_r;
  entry_mask_t                    issued_r;
  entry_mask_t                    linked_r;
  entry_mask_t                    last_r;
  entry_mask_t                    rotate_mask_r;
  entry_mask_t                    head_now;
  entry_mask_t                    issued_now;
  axi_id_t                        id_r          [ENTRIES];
  part_t                          part_r        [ENTRIES];
  logic         [      LEN_W-1:0] beats_r       [ENTRIES];
  tracker_idx_t                   prev_r        [ENTRIES];
  tracker_idx_t                   prev_now      [ENTRIES];
  tracker_idx_t                   new_prev_r;

  // Allocation limits
  logic         [    COUNT_W-1:0] held_r        [  PARTS];
  logic         [    COUNT_W-1:0] free_count_r;
  logic         [UNMET_SUM_W-1:0] unmet_sum_r;
  logic         [      PARTS-1:0] part_ok_r;

  // Free entry
  entry_mask_t                    free_onehot;
  entry_mask_t                    alloc_onehot;

  always_comb begin
    free_onehot  = lowest_set(~valid_r);
    alloc_onehot = i_alloc_valid ? free_onehot : '0;
    o_free_index = index_of(free_onehot);
  end

  // Chain state for each source
  // The head bit is taken by a one-hot compare with every entry rather than an index mux,
  // because the bypass decision waits for it and the source line index arrives late.
  entry_mask_t lookup_onehot[LOOKUPS];

  // The ID and partition are taken with the same one-hot mask, so the late index drives one
  // decoder only.
  always_comb begin
    for (int k = 0; k < LOOKUPS; k++) begin
      lookup_onehot[k] = entry_mask_t'(1) << i_lookup_index[k];
      o_lookup_head[k] = |(head_now & lookup_onehot[k]);
      o_lookup_id[k]   = '0;
      o_lookup_part[k] = '0;
      for (int e = 0; e < ENTRIES; e++) begin
        o_lookup_id[k] |= lookup_onehot[k][e] ? id_r[e] : '0;
        o_lookup_part[k] |= lookup_onehot[k][e] ? part_r[e] : '0;
      end
    end
  end

  // Issue pick
  // An entry is released only after its last beat has issued, and its issued bit stays set
  // until it is allocated again, so the pick needs no valid bit.
  entry_mask_t eligible;
  entry_mask_t eligible_upper;
  entry_mask_t issue_onehot;
  entry_mask_t issue_going;
  logic        issue_fire;
  logic        issue_last;
  axi_id_t     issue_id;
  part_t       issue_part;

  always_comb begin
    eligible       = head_now & ready_r & ~issued_now;
    eligible_upper = eligible & rotate_mask_r;
    issue_onehot   = rotate_pick(eligible_upper, eligible);
    issue_fire     = i_issue_enable && (eligible != '0);
    issue_last     = |(issue_onehot & last_r);
    issue_going    = i_issue_enable ? issue_onehot : '0;

    issue_id       = '0;
    issue_part     = '0;
    for (int e = 0; e < ENTRIES; e++) begin
      issue_id |= issue_onehot[e] ? id_r[e] : '0;
      issue_part |= issue_onehot[e] ? part_r[e] : '0;
    end
  end

  assign o_issue_valid = issue_fire;
  assign o_issue_index = index_of(issue_onehot);
  assign o_issue_id    = issue_id;
  assign o_issue_part  = issue_part;
  assign o_issue_last  = issue_last;
  assign o_issue_zero  = |(issue_onehot & zero_r);
  assign o_issue_error = |(issue_onehot & error_r);

  // Completions
  // The entry of the line taken is selected from the one-hot masks of the lookups, because
  // the tracker index of the line itself comes after the bank pick's wide line mux. Note that
  // a select of the lookup indices would not do, because synthesis finds it equal to the index
  // in the picked line and shares the line mux with it.
  entry_mask_t data_onehot;
  entry_mask_t ack_onehot;
  entry_mask_t release_onehot;
  entry_mask_t issued_onehot;

  always_comb begin
    data_onehot = '0;
    for (int k = 0; k < LOOKUPS; k++) begin
      data_onehot |= i_arrival_lookup[k] ? lookup_onehot[k] : '0;
    end
    ack_onehot = i_prefetch_ack_valid ? entry_mask_t'(1) << i_prefetch_ack : '0;
    release_onehot = i_free_valid ? entry_mask_t'(1) << i_free_index : '0;
    issued_onehot = issue_going & last_r;
  end

  // Single beat left, for the last_r update of a multi-beat issue
  entry_mask_t beats_one;

  always_comb begin
    for (int e = 0; e < ENTRIES; e++) beats_one[e] = beats_r[e] == LEN_W'(1);
  end

  // Chain tail of the new ID. At most one entry per ID is valid, not issued and not linked.
  // A new read links even behind a tail that takes the bypass in the same cycle, and gets the
  // head from the bypass hand-over a cycle later. The tail is searched whether or not a read
  // is allocated, because the allocation comes late from the AR handshake and should meet
  // the search only at its last gate.
  // The head bit of the new read is decided from the tail search alone, as if the tail did
  // not issue. A tail that issues its last beat in the same cycle sets tail_issued_r, which
  // makes the new read a head one cycle later, so the issue pick stays off new_head_r.
  entry_mask_t tail_hit;
  entry_mask_t tail_link;
  logic        alloc_link;
  logic        tail_issue;

  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      tail_hit[e] = valid_r[e] && !issued_now[e] && !linked_r[e] && (id_r[e] == i_alloc.id);
    end
    tail_link  = tail_hit & ~issued_onehot;
    alloc_link = tail_hit != '0;
    tail_issue = (tail_hit & issued_onehot) != '0;
  end

  // Head hand-over
  // A finished head hands the head to the read linked behind it, whose index it keeps in
  // next_r. The pick selects that index with its one-hot mask. The hand-over loads one
  // register per group of eight entries, set for the group of the index, and the place within
  // the group is decoded into a one-hot register of eight bits. That register is kept in four
  // copies, each set only for its own quarter of the groups, so that no copy drives more than
  // four groups at the start of the issue path. The hand-over is then applied a cycle late
  // through head_now like the bypass below, so neither the issue index nor the late hand-over
  // decision fans out to 128 entries.
  tracker_idx_t              next_r           [      ENTRIES];
  tracker_idx_t              issue_next;
  logic                      issue_hands_over;
  tracker_idx_t              tail_index;
  logic         [ GROUP-1:0] issue_member_r   [MEMBER_COPIES];
  logic         [GROUPS-1:0] issue_head_r;

  always_comb begin
    issue_hands_over = (issued_onehot & linked_r) != '0;
    issue_next = '0;
    for (int e = 0; e < ENTRIES; e++) begin
      issue_next |= issue_onehot[e] ? next_r[e] : '0;
    end
    tail_index = index_of(tail_hit);
  end

  // The tail's next_r is written whether or not a read is allocated, because it is read only
  // once the tail is linked. A tail that is issued in this cycle is not linked.
  always_ff @(posedge i_clk) begin
    for (int e = 0; e < ENTRIES; e++) begin
      if (tail_hit[e]) next_r[e] <= o_free_index;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      issue_head_r <= '0;
    end else begin
      for (int g = 0; g < GROUPS; g++) begin
        issue_head_r[g] <= issue_hands_over && ((issue_next >> GROUP_SHIFT) == tracker_idx_t'(g));
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int c = 0; c < MEMBER_COPIES; c++) begin
      issue_member_r[c] <= ((issue_next >> COPY_SHIFT) == tracker_idx_t'(c)) ?
          GROUP'(1) << GROUP_SHIFT'(issue_next) : '0;
    end
  end

  // Bypass and new head, applied a cycle late
  // The bypass decision and the link of a new read come too late in the cycle to reach the
  // head and issued bits of all 128 entries, so each drives only one register per group of 8
  // entries, set for the groups its masks touch. The masks are registered on their own, and
  // head_now and issued_now merge them in the next cycle, so every reader sees the same bits
  // as with an immediate update. The group registers differ in their inputs, so synthesis
  // keeps them apart and no register drives more than 8 entries.
  // The successors of the line of every source are registered as they are, one mask per
  // source, and the group registers of each source say which of them took the bypass, so the
  // decision never selects among the 128-bit masks. Only the bank pick, which comes earlier,
  // selects the successors of the picked bank's line. A new read that links behind the
  // bypassed tail takes its head through new_head_r.
  entry_mask_t               bypass_entry_r;
  entry_mask_t               bypass_next_r       [SOURCES];
  entry_mask_t               new_entry_r;
  logic        [ GROUPS-1:0] bypass_issued_r;
  logic        [ GROUPS-1:0] bypass_head_r       [SOURCES];
  logic        [ GROUPS-1:0] new_head_r;
  logic        [ GROUPS-1:0] tail_issued_r;
  logic        [ GROUPS-1:0] data_group;
  logic        [ GROUPS-1:0] free_group;
  entry_mask_t               lookup_pass         [LOOKUPS];
  logic        [LOOKUPS-1:0] tail_lookup;
  logic                      alloc_behind_bypass;
  entry_mask_t               source_pass         [SOURCES];
  logic        [SOURCES-1:0] source_bypass;
  entry_mask_t               bypass_head;

  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      bypass_head[e] = 1'b0;
      for (int k = 0; k < SOURCES; k++) begin
        bypass_head[e] |= bypass_head_r[k][e/GROUP] && bypass_next_r[k][e];
      end
      head_now[e] = head_r[e] || bypass_head[e] ||
          ((new_head_r[e/GROUP] || tail_issued_r[e/GROUP]) && new_entry_r[e]) ||
          (issue_head_r[e/GROUP] && issue_member_r[e/GROUP/COPY_GROUPS][e%GROUP]);
      issued_now[e] = issued_r[e] || (bypass_issued_r[e/GROUP] && bypass_entry_r[e]);
      prev_now[e] = new_entry_r[e] ? new_prev_r : prev_r[e];
    end
  end

  // Groups of the line taken and of the lowest free entry
  always_comb begin
    for (int g = 0; g < GROUPS; g++) begin
      data_group[g] = |data_onehot[g*GROUP+:GROUP];
      free_group[g] = |free_onehot[g*GROUP+:GROUP];
    end
  end

  // Successors of the line of every lookup, and of every source
  always_comb begin
    for (int k = 0; k < LOOKUPS; k++) begin
      for (int e = 0; e < ENTRIES; e++) begin
        lookup_pass[k][e] = valid_r[e] && !head_now[e] && (prev_now[e] == i_lookup_index[k]);
      end
      tail_lookup[k] = (tail_hit & lookup_onehot[k]) != '0;
    end
    alloc_behind_bypass = (i_bypass_lookup & tail_lookup) != '0;

    source_pass[0] = '0;
    source_bypass[0] = 1'b0;
    for (int k = 0; k < BANK_LOOKUPS; k++) begin
      source_pass[0] |= i_bank_picked[k] ? lookup_pass[k] : '0;
      source_bypass[0] |= i_bypass_lookup[k];
    end
    for (int k = BANK_LOOKUPS; k < LOOKUPS; k++) begin
      source_pass[k-BANK_LOOKUPS+1]   = lookup_pass[k];
      source_bypass[k-BANK_LOOKUPS+1] = i_bypass_lookup[k];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bypass_issued_r <= '0;
      new_head_r      <= '0;
      tail_issued_r   <= '0;
      for (int k = 0; k < SOURCES; k++) bypass_head_r[k] <= '0;
    end else begin
      bypass_issued_r <= i_data_bypass ? data_group : '0;
      new_head_r <= (i_alloc_valid && (!alloc_link || alloc_behind_bypass)) ? free_group : '0;
      tail_issued_r <= (i_alloc_valid && tail_issue) ? free_group : '0;
      for (int k = 0; k < SOURCES; k++) begin
        for (int g = 0; g < GROUPS; g++) begin
          bypass_head_r[k][g] <= source_bypass[k] && (source_pass[k][g*GROUP+:GROUP] != '0);
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    bypass_entry_r <= data_onehot;
    bypass_next_r  <= source_pass;
    new_entry_r    <= free_onehot;
  end

  // Control state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r       <= '0;
      head_r        <= '0;
      ready_r       <= '0;
      zero_r        <= '0;
      error_r       <= '0;
      issued_r      <= '0;
      linked_r      <= '0;
      last_r        <= '0;
      rotate_mask_r <= '0;
    end else begin
      valid_r <= (valid_r | alloc_onehot) & ~release_onehot;
      head_r <= head_now & ~alloc_onehot;
      ready_r <= (ready_r & ~alloc_onehot) | (i_alloc.error ? alloc_onehot : '0) | data_onehot |
          ack_onehot;
      zero_r <= (zero_r & ~(alloc_onehot | data_onehot)) | (i_alloc.error ? alloc_onehot : '0) |
          (i_data_error ? data_onehot : '0) | ack_onehot;
      error_r <= (error_r & ~(alloc_onehot | data_onehot | ack_onehot)) |
          (i_alloc.error ? alloc_onehot : '0) | (i_data_error ? data_onehot : '0);
      issued_r <= (issued_now & ~alloc_onehot) | issued_onehot;
      linked_r <= (linked_r & ~alloc_onehot) | (i_alloc_valid ? tail_link : '0);

      // Single-beat reads start on their last beat, error bursts when one beat is left
      last_r <= (last_r & ~alloc_onehot) |
          ((!i_alloc.error || i_alloc.len == '0) ? alloc_onehot : '0) |
          (issue_going & ~last_r & beats_one);

      if (issue_fire) begin
        rotate_mask_r <= (eligible_upper != '0) ? above_lowest(eligible_upper) :
            above_lowest(eligible);
      end
    end
  end

  // Entry payload
  // The lowest free entry takes the fields in every cycle, taken or not, so that the late
  // allocation reaches only the control bits. Nothing reads the payload of a free entry.
  // The tail index is registered once and written into prev_r a cycle later, with prev_now
  // showing it meanwhile. Loaded by every entry, the index would otherwise slow the tail
  // search that synthesis shares with it and that the new head bit waits for.
  always_ff @(posedge i_clk) begin
    new_prev_r <= tail_index;
    for (int e = 0; e < ENTRIES; e++) begin
      if (free_onehot[e]) begin
        id_r[e]    <= i_alloc.id;
        part_r[e]  <= i_alloc.part;
        beats_r[e] <= i_alloc.error ? i_alloc.len : '0;
      end
      if (new_entry_r[e]) prev_r[e] <= new_prev_r;
      if (issue_going[e] && !last_r[e]) beats_r[e] <= beats_r[e] - 1'b1;
    end
  end

  // Allocation limits, registered from the counts of the next cycle so that ARREADY does not
  // wait for the sum over the partitions. The allocation and the release are decided late in
  // the cycle, so every count and compare is worked out ahead for each step it can take, and
  // the events only pick among the results.
  logic [      PARTS-1:0] alloc_part;
  logic [      PARTS-1:0] release_part;
  logic [      PARTS-1:0] part_up;
  logic [      PARTS-1:0] part_down;
  logic [      PARTS-1:0] held_below;
  logic [      PARTS-1:0] held_below_up;
  logic [      PARTS-1:0] held_at_most;
  logic [    COUNT_W-1:0] held_nxt        [PARTS];
  logic [    COUNT_W-1:0] free_count_nxt;
  logic [UNMET_SUM_W-1:0] unmet_sum_if    [    2];
  logic                   free_up;
  logic                   free_down;
  logic [            4:0] free_beyond;
  logic [      PARTS-1:0] alloc_part_if   [    2];
  logic [      PARTS-1:0] part_up_if      [    2];
  logic [      PARTS-1:0] part_down_if    [    2];
  logic [            1:0] unmet_down_if;
  logic [            1:0] unmet_up_if;
  logic [            1:0] free_up_if;
  logic [            1:0] free_down_if;
  logic [            1:0] free_left_if;
  logic [            1:0] free_ahead_if;
  logic [            2:0] step_if         [    2];
  logic [      PARTS-1:0] held_below_if   [    2];
  logic [      PARTS-1:0] part_ok_if      [    2];

  // Count steps and held count compares, from registers
  // The steps are written bit by bit, so that synthesis keeps them ahead of the late
  // allocation select instead of merging them into one adder behind it.
  logic [    COUNT_W-1:0] held_up         [PARTS];
  logic [    COUNT_W-1:0] held_down       [PARTS];
  logic [    COUNT_W-1:0] free_count_up;
  logic [    COUNT_W-1:0] free_count_down;
  logic [UNMET_SUM_W-1:0] unmet_sum_up;
  logic [UNMET_SUM_W-1:0] unmet_sum_down;

  always_comb begin
    for (int b = 0; b < COUNT_W; b++) begin
      free_count_up[b]   = free_count_r[b] ^ (&(free_count_r | ~COUNT_W'((1 << b) - 1)));
      free_count_down[b] = free_count_r[b] ^ !(|(free_count_r & COUNT_W'((1 << b) - 1)));
    end
    for (int b = 0; b < UNMET_SUM_W; b++) begin
      unmet_sum_up[b]   = unmet_sum_r[b] ^ (&(unmet_sum_r | ~UNMET_SUM_W'((1 << b) - 1)));
      unmet_sum_down[b] = unmet_sum_r[b] ^ !(|(unmet_sum_r & UNMET_SUM_W'((1 << b) - 1)));
    end
    for (int p = 0; p < PARTS; p++) begin
      for (int b = 0; b < COUNT_W; b++) begin
        held_up[p][b]   = held_r[p][b] ^ (&(held_r[p] | ~COUNT_W'((1 << b) - 1)));
        held_down[p][b] = held_r[p][b] ^ !(|(held_r[p] & COUNT_W'((1 << b) - 1)));
      end
      held_below[p]    = held_r[p] < PART_MIN;
      held_below_up[p] = held_r[p] < PART_MIN - 1'b1;
      held_at_most[p]  = held_r[p] <= PART_MIN;
    end
  end

  // Free count against the unmet sum, for a net step of -2 to +2 stored with an offset of two
  always_comb begin
    for (int k = 0; k < 5; k++) begin
      free_beyond[k] = (COMPARE_W + 1)'(free_count_r) + (COMPARE_W + 1)'(k) >
          (COMPARE_W + 1)'(unmet_sum_r) + (COMPARE_W + 1)'(2);
    end
  end

  always_comb begin
    for (int p = 0; p < PARTS; p++) begin
      alloc_part[p]   = i_alloc_valid && (i_alloc.part == part_t'(p));
      release_part[p] = i_free_valid && (i_free_part == part_t'(p));
    end
    part_up   = alloc_part & ~release_part;
    part_down = release_part & ~alloc_part;
    free_up   = i_free_valid && !i_alloc_valid;
    free_down = i_alloc_valid && !i_free_valid;

    for (int p = 0; p < PARTS; p++) begin
      if (part_up[p]) held_nxt[p] = held_up[p];
      else if (part_down[p]) held_nxt[p] = held_down[p];
      else held_nxt[p] = held_r[p];
    end

    if (free_up) free_count_nxt = free_count_up;
    else if (free_down) free_count_nxt = free_count_down;
    else free_count_nxt = free_count_r;
  end

  // The allocation comes last, from the AR user bits through the acceptance, so the flags are
  // worked out for both of its values and the allocation only selects
  always_comb begin
    for (int taken = 0; taken < 2; taken++) begin
      for (int p = 0; p < PARTS; p++) begin
        alloc_part_if[taken][p] = (taken == 1) && (i_alloc.part == part_t'(p));
      end
      part_up_if[taken] = alloc_part_if[taken] & ~release_part;
      part_down_if[taken] = release_part & ~alloc_part_if[taken];
      unmet_down_if[taken] = (part_up_if[taken] & held_below) != '0;
      unmet_up_if[taken] = (part_down_if[taken] & held_at_most) != '0;
      free_up_if[taken] = i_free_valid && (taken == 0);
      free_down_if[taken] = (taken == 1) && !i_free_valid;

      // Unmet sum after the cycle
      if (unmet_up_if[taken] && !unmet_down_if[taken]) unmet_sum_if[taken] = unmet_sum_up;
      else if (unmet_down_if[taken] && !unmet_up_if[taken]) unmet_sum_if[taken] = unmet_sum_down;
      else unmet_sum_if[taken] = unmet_sum_r;

      // Free entries left after the cycle, and the free count step net of the unmet sum step
      free_left_if[taken] = free_up_if[taken] ||
          (free_down_if[taken] ? free_count_r != COUNT_W'(1) : free_count_r != '0);
      step_if[taken] = 3'd2 + 3'(free_up_if[taken]) + 3'(unmet_down_if[taken]) -
          3'(free_down_if[taken]) - 3'(unmet_up_if[taken]);
      free_ahead_if[taken] = (free_beyond & (5'b1 << step_if[taken])) != '0;

      for (int p = 0; p < PARTS; p++) begin
        if (part_up_if[taken][p]) held_below_if[taken][p] = held_below_up[p];
        else if (part_down_if[taken][p]) held_below_if[taken][p] = held_at_most[p];
        else held_below_if[taken][p] = held_below[p];
        part_ok_if[taken][p] = free_left_if[taken] &&
            (held_below_if[taken][p] || free_ahead_if[taken]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      free_count_r <= COUNT_W'(ENTRIES);
      unmet_sum_r  <= UNMET_SUM_W'(PARTS * TRACKER_PART_MIN);
      part_ok_r    <= '1;
      for (int p = 0; p < PARTS; p++) held_r[p] <= '0;
    end else begin
      free_count_r <= free_count_nxt;
      unmet_sum_r  <= i_alloc_valid ? unmet_sum_if[1] : unmet_sum_if[0];
      for (int p = 0; p < PARTS; p++) begin
        held_r[p]    <= held_nxt[p];
        part_ok_r[p] <= i_alloc_valid ? part_ok_if[1][p] : part_ok_if[0][p];
      end
    end
  end

  assign o_part_ok = part_ok_r;

  // Assertions
`ifndef SYNTHESIS
  // Allocation order per entry, kept for the order check only
  logic         [           31:0] alloc_count_r;
  logic         [           31:0] alloc_seq_r          [ENTRIES];
  logic                           issue_older_pending;
  logic                           bypass_older_pending;
  tracker_idx_t                   issue_index;
  logic         [UNMET_SUM_W-1:0] unmet_sum_check;
  logic         [      PARTS-1:0] part_ok_check;

  // Successors found from prev_now, and beat count of the picked entry, kept for the checks only
  entry_mask_t                    issue_pass;
  logic         [      LEN_W-1:0] issue_beats;

  assign issue_index = o_issue_index;
  assign issue_beats = beats_r[issue_index];

  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      issue_pass[e] = valid_r[e] && !head_now[e] && (prev_now[e] == o_issue_index);
    end
  end

  // Head bits after an immediate update, kept for the late bypass checks only
  entry_mask_t              pass_onehot;
  entry_mask_t              next_head_check;
  logic        [GROUPS-1:0] next_group_check;
  logic        [GROUPS-1:0] bypass_group_check;
  entry_mask_t              arrival_pass_check;
  entry_mask_t              data_pass;
  logic                     tail_data;
  entry_mask_t              bypass_next;

  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      data_pass[e] = valid_r[e] && !head_now[e] && (prev_now[e] == i_data_tracker);
    end
    tail_data   = (tail_hit & data_onehot) != '0;
    bypass_next = data_pass | (tail_data ? alloc_onehot : '0);
    for (int g = 0; g < GROUPS; g++) next_group_check[g] = |bypass_next[g*GROUP+:GROUP];

    arrival_pass_check = '0;
    bypass_group_check = (i_alloc_valid && alloc_link && alloc_behind_bypass) ? free_group : '0;
    for (int k = 0; k < LOOKUPS; k++) begin
      if (i_arrival_lookup[k]) arrival_pass_check |= lookup_pass[k];
      for (int g = 0; g < GROUPS; g++) begin
        if (i_bypass_lookup[k] && lookup_pass[k][g*GROUP+:GROUP] != '0) begin
          bypass_group_check[g] = 1'b1;
        end
      end
    end
  end

  assign pass_onehot = issue_hands_over ? issue_pass : '0;
  assign next_head_check = (head_now & ~alloc_onehot) | pass_onehot |
      ((tail_link != '0) ? '0 : alloc_onehot) | (i_data_bypass ? bypass_next : '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) alloc_count_r <= '0;
    else if (i_alloc_valid) alloc_count_r <= alloc_count_r + 1'b1;
    if (i_alloc_valid) alloc_seq_r[o_free_index] <= alloc_count_r;
  end

  always_comb begin
    issue_older_pending  = 1'b0;
    bypass_older_pending = 1'b0;
    for (int e = 0; e < ENTRIES; e++) begin
      if (valid_r[e] && !issued_now[e] && (id_r[e] == id_r[issue_index]) &&
          (alloc_seq_r[e] < alloc_seq_r[issue_index])) begin
        issue_older_pending = 1'b1;
      end
      if (valid_r[e] && !issued_now[e] && (id_r[e] == id_r[i_data_tracker]) &&
          (alloc_seq_r[e] < alloc_seq_r[i_data_tracker])) begin
        bypass_older_pending = 1'b1;
      end
    end
  end

  // The rule itself, worked out from the registered counts
  always_comb begin
    unmet_sum_check = '0;
    for (int p = 0; p < PARTS; p++) begin
      if (held_r[p] < PART_MIN) unmet_sum_check += UNMET_SUM_W'(PART_MIN - held_r[p]);
    end
    for (int p = 0; p < PARTS; p++) begin
      part_ok_check[p] = (free_count_r != '0) &&
          ((held_r[p] < PART_MIN) || (COMPARE_W'(free_count_r) > COMPARE_W'(unmet_sum_check)));
    end
  end

  a_alloc_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_alloc_valid |-> !valid_r[o_free_index]);
  a_alloc_allowed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_alloc_valid |-> o_part_ok[i_alloc.part]);
  a_part_ok_rule :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      unmet_sum_r == unmet_sum_check && part_ok_r == part_ok_check);
  a_alloc_single_beat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_alloc_valid && !i_alloc.error |-> i_alloc.len == '0);
  a_one_tail :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(tail_hit));
  a_last_beat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      issue_fire |-> issue_last == (issue_beats == '0));
  a_data_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_data_valid |-> valid_r[i_data_tracker] && !ready_r[i_data_tracker]);
  a_prefetch_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_prefetch_ack_valid |-> valid_r[i_prefetch_ack] && !ready_r[i_prefetch_ack]);
  a_one_completion :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_data_valid && i_prefetch_ack_valid |-> i_data_tracker != i_prefetch_ack);
  a_bypass_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_data_bypass |-> i_data_valid && head_now[i_data_tracker] && !issued_now[i_data_tracker]);
  a_free_issued :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_free_valid |-> valid_r[i_free_index] && issued_now[i_free_index]);
  a_free_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      free_count_r == COUNT_W'(ENTRIES - $countones(
      valid_r
  )));
  a_issue_in_id_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) issue_fire |-> !issue_older_pending);
  a_bypass_lookup :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      i_bypass_lookup
  ) && i_data_bypass == (i_bypass_lookup != '0));
  for (genvar k = 0; k < LOOKUPS; k++) begin : g_bypass_checks
    a_bypass_source :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_bypass_lookup[k] |-> i_lookup_index[k] == i_data_tracker);
  end
  a_bypass_bank_picked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_bypass_lookup[BANK_LOOKUPS-1:0] & ~i_bank_picked) == '0);
  a_rotate_pick :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      issue_onehot == ((eligible_upper != '0) ? lowest_set(
      eligible_upper
  ) : lowest_set(
      eligible
  )));
  a_eligible_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (eligible & ~valid_r) == '0);
  a_rotate_after_pick :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      issue_fire |=> rotate_mask_r == ~((entry_mask_t'(2) << $past(
      o_issue_index
  )) - 1'b1));
  a_arrival_lookup :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      i_arrival_lookup
  ) && i_data_valid == (i_arrival_lookup != '0));
  for (genvar k = 0; k < LOOKUPS; k++) begin : g_arrival_checks
    a_arrival_source :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_arrival_lookup[k] |-> i_lookup_index[k] == i_data_tracker);
  end
  a_arrival_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      data_onehot == (i_data_valid ? entry_mask_t'(1) << i_data_tracker : '0));
  a_arrival_successor :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_data_valid |-> arrival_pass_check == data_pass);
  a_bypass_successor :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_data_bypass |-> data_pass == (linked_r[i_data_tracker] ?
          entry_mask_t'(1) << next_r[i_data_tracker] : '0));
  a_bypass_head_groups :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      bypass_group_check == (i_data_bypass ? next_group_check : '0));
  a_bypass_late_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_data_bypass |=> head_now == $past(
      next_head_check
  ));
  // Head bits formed in a reset cycle still come from the state before it, so in the first
  // cycle after a reset we expect the cleared bits instead
  a_late_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) head_now == ($past(
      i_rst_n
  ) ? $past(
      next_head_check
  ) : '0));
  a_issue_successor :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      issue_hands_over |-> issue_pass == entry_mask_t'(1) << next_r[issue_index]);
  a_bypass_in_id_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_data_bypass |-> !bypass_older_pending);
`endif

endmodule
