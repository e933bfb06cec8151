// Line compares of one lookup against the MSHRs, fill slots and WBB entries, and the
// pending-fill ways of its set. The MSHR compares and the fill slot set compares run in T1 and
// are registered, because their pending ways feed the T2 victim choice. An MSHR allocated
// after that compare with a way writes a tag of its set, so an op of that set is stale anyway,
// and one without a way is for another line. A fill slot that takes a way over in between
// comes from an MSHR that was pending in T1. The fill slot line and WBB compares run in T2. A line can have several WBB entries,
// and we keep their allocation order to pick the newest.
module crl_tag_match
  import crl_pkg::*;
#(
    parameter  int unsigned SETS  = 2048,
    parameter  int unsigned MSHRS = 48,
    localparam int unsigned SET_W = $clog2(SETS)
) (
    input logic i_clk,
    input logic i_rst_n,

    // verilator lint_off UNUSEDSIGNAL
    // Only the line, way and state fields take part in the compares
    input mshr_status_t i_mshr_status[MSHRS],
    input fill_status_t i_fill_status[FILL_SLOTS],
    input wbb_status_t i_wbb_status[WBB_ENTRIES],
    // verilator lint_on UNUSEDSIGNAL

    // T1
    input logic       i_t1_valid,
    input line_addr_t i_t1_line,

    // T2
    input  logic                        i_t2_valid,
    input  line_addr_t                  i_t2_line,
    output logic                        o_mshr_match,
    output logic       [     MSHRS-1:0] o_mshr_matches,
    output mshr_idx_t                   o_mshr_index,
    output way_mask_t                   o_mshr_pending,
    output logic                        o_fill_match,
    output fill_idx_t                   o_fill_index,
    output logic       [FILL_SLOTS-1:0] o_fill_pending,
    output way_mask_t                   o_fill_pending_ways,
    output logic                        o_wbb_match,
    output wbb_idx_t                    o_wbb_index
);

  logic      [      MSHRS-1:0] mshr_matches;
  mshr_idx_t                   mshr_index;
  way_mask_t                   mshr_pending;
  logic      [      MSHRS-1:0] mshr_matches_r;
  mshr_idx_t                   mshr_index_r;
  way_mask_t                   mshr_pending_r;
  logic      [ FILL_SLOTS-1:0] fill_matches;
  logic      [ FILL_SLOTS-1:0] fill_pending;
  way_mask_t                   fill_pending_ways;
  logic      [ FILL_SLOTS-1:0] fill_pending_r;
  way_mask_t                   fill_pending_ways_r;
  logic      [WBB_ENTRIES-1:0] wbb_matches;
  logic      [WBB_ENTRIES-1:0] wbb_unsent;
  logic      [WBB_ENTRIES-1:0] wbb_chosen;
  logic      [WBB_ENTRIES-1:0] wbb_taken;
  logic      [WBB_ENTRIES-1:0] wbb_used_r;
  logic      [WBB_ENTRIES-1:0] wbb_newer           [WBB_ENTRIES];
  logic      [WBB_ENTRIES-1:0] wbb_newer_r         [WBB_ENTRIES];
  logic      [      SET_W-1:0] t1_set;

  assign t1_set = i_t1_line[SET_W-1:0];

  // MSHRs and pending fill slots, in T1
  always_comb begin
    fill_pending_ways = '0;
    for (int slot = 0; slot < FILL_SLOTS; slot++) begin
      fill_pending[slot] = i_fill_status[slot].valid && !i_fill_status[slot].no_allocate &&
          (i_fill_status[slot].line[SET_W-1:0] == t1_set);
      if (fill_pending[slot]) begin
        fill_pending_ways[i_fill_status[slot].way] = 1'b1;
      end
    end
  end

  always_comb begin
    mshr_index   = '0;
    mshr_pending = '0;
    for (int index = 0; index < MSHRS; index++) begin
      mshr_matches[index] = i_mshr_status[index].valid && (i_mshr_status[index].line == i_t1_line);
      if (mshr_matches[index]) begin
        mshr_index |= mshr_idx_t'(index);
      end
      if (i_mshr_status[index].valid && !i_mshr_status[index].no_allocate &&
          (i_mshr_status[index].line[SET_W-1:0] == t1_set)) begin
        mshr_pending[i_mshr_status[index].way] = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_t1_valid) begin
      mshr_matches_r <= mshr_matches;
      mshr_index_r <= mshr_index;
      mshr_pending_r <= mshr_pending;
      fill_pending_r <= fill_pending;
      fill_pending_ways_r <= fill_pending_ways;
    end
  end

  assign o_mshr_match = (mshr_matches_r != '0);
  assign o_mshr_matches = mshr_matches_r;
  assign o_mshr_index = mshr_index_r;
  assign o_mshr_pending = mshr_pending_r;

  assign o_fill_pending = fill_pending_r;
  assign o_fill_pending_ways = fill_pending_ways_r;

  // Fill slot lines, in T2
  always_comb begin
    o_fill_index = '0;
    for (int slot = 0; slot < FILL_SLOTS; slot++) begin
      fill_matches[slot] = i_fill_status[slot].valid && (i_fill_status[slot].line == i_t2_line);
      if (fill_matches[slot]) begin
        o_fill_index |= fill_idx_t'(slot);
      end
    end
  end

  assign o_fill_match = (fill_matches != '0);

  // WBB allocation order, from the entries that left the free state. Row e holds the entries
  // allocated after entry e. The rows take an allocation one cycle late, so the compare applies
  // the entry taken in this cycle itself. A lookup in that cycle would otherwise see the new
  // entry's rows from its last use and pick an older entry of the line.
  always_comb begin
    for (int entry = 0; entry < WBB_ENTRIES; entry++) begin
      wbb_taken[entry] = (i_wbb_status[entry].state != WBB_FREE) && !wbb_used_r[entry];
    end
    for (int entry = 0; entry < WBB_ENTRIES; entry++) begin
      wbb_newer[entry] = wbb_taken[entry] ? '0 : (wbb_newer_r[entry] | wbb_taken);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wbb_used_r <= '0;
      for (int entry = 0; entry < WBB_ENTRIES; entry++) begin
        wbb_newer_r[entry] <= '0;
      end
    end else begin
      for (int entry = 0; entry < WBB_ENTRIES; entry++) begin
        wbb_used_r[entry]  <= (i_wbb_status[entry].state != WBB_FREE);
        wbb_newer_r[entry] <= wbb_newer[entry];
      end
    end
  end

  // WBB entries, in T2. A line can sit in sent entries and in unsent ones, and the newest
  // entry holds its latest data.
  always_comb begin
    o_wbb_index = '0;
    for (int entry = 0; entry < WBB_ENTRIES; entry++) begin
      wbb_matches[entry] = (i_wbb_status[entry].state != WBB_FREE) &&
          (i_wbb_status[entry].line == i_t2_line);
      wbb_unsent[entry] = wbb_matches[entry] && (i_wbb_status[entry].state != WBB_SENT);
    end
    for (int entry = 0; entry < WBB_ENTRIES; entry++) begin
      wbb_chosen[entry] = wbb_matches[entry] && ((wbb_matches & wbb_newer[entry]) == '0);
      if (wbb_chosen[entry]) begin
        o_wbb_index |= wbb_idx_t'(entry);
      end
    end
  end

  assign o_wbb_match = (wbb_matches != '0);

  // Assertions
  a_mshr_match_one_hot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_t1_valid |-> $onehot0(mshr_matches));

  a_fill_match_one_hot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_t2_valid |-> $onehot0(fill_matches));

  a_wbb_match_one_hot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_t2_valid |-> $onehot0(wbb_chosen));

  // A sent entry of a line is older than every unsent one
  a_newest_unsent_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_t2_valid && (wbb_unsent != '0) |-> (wbb_chosen & wbb_unsent) != '0);

endmodule
