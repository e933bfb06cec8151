// Maintenance engine of the slice. An accepted start first waits until every write that the
// ingress held at that moment has its final outcome. The engine then walks the sets in
// ascending order through the tag pipeline with one op in flight. The first visit of a set
// records the ways it left, and the set is sent again with those until none are left, once
// their pending fills have freed and the WBB holds an entry for a refused write-back. A tag
// write to a recorded way takes it out of the record. After the walk we wait for the WBB
// entries present at that moment to drain, and then report completion.
module crl_maint
  import crl_pkg::*;
#(
    parameter int unsigned SETS  = 2048,
    parameter int unsigned MSHRS = 48
) (
    input logic i_clk,
    input logic i_rst_n,

    // Command from the registers
    input  logic         i_start,
    input  maint_kind_e  i_kind,
    input  maint_scope_e i_scope,
    input  set_t         i_set,
    input  way_t         i_way,
    input  part_t        i_part,
    output logic         o_busy,
    output logic         o_complete,

    // Writes ahead of the start
    input logic       [TABLE_ENTRIES-1:0] i_write_entries,
    input logic                           i_write_parked,
    input logic                           i_result_valid,
    // Only the entry and the final flag are used here
    // verilator lint_off UNUSEDSIGNAL
    input t3_result_t                     i_result,
    // verilator lint_on UNUSEDSIGNAL

    // Tag pipeline
    output logic          o_maint_valid,
    output maint_op_t     o_maint_op,
    input  logic          i_maint_grant,
    input  logic          i_maint_done_valid,
    input  way_mask_t     i_maint_remaining,
    input  maint_report_t i_maint_report,
    input  tag_write_t    i_tag_write,
    output logic          o_maint_keep_wbb,

    // Pending fills of the walked set
    // verilator lint_off UNUSEDSIGNAL
    input mshr_status_t i_mshr_status[MSHRS],
    input fill_status_t i_fill_status[FILL_SLOTS],

    // WBB entries behind the walk
    input wbb_status_t i_wbb_status[WBB_ENTRIES],
    // verilator lint_on UNUSEDSIGNAL
    input logic        i_walk_held
);

  localparam int unsigned SET_W = $clog2(SETS);
  localparam set_t SET_LAST = set_t'(SETS - 1);

  // A write-back chosen by the last op of the walk shows in the WBB status one cycle after the
  // op has left T3, or two if the command reaches the WBB through a register. The snapshot is
  // taken two cycles after the walk ends, so that write-back is always in it.
  localparam int unsigned SETTLE_CYCLES = 2;
  localparam int unsigned SETTLE_W = $clog2(SETTLE_CYCLES);

  typedef enum logic [2:0] {
    STATE_IDLE,
    STATE_GATE,
    STATE_ISSUE,
    STATE_VISIT,
    STATE_WAIT,
    STATE_SETTLE,
    STATE_DRAIN
  } state_e;

  // Command
  state_e                           state_r;
  state_e                           state_nxt;
  maint_kind_e                      kind_r;
  maint_scope_e                     scope_r;
  part_t                            part_r;

  // Walk position
  set_t                             set_r;
  set_t                             set_nxt;
  way_mask_t                        ways_r;
  way_mask_t                        ways_nxt;
  logic                             first_r;
  logic                             first_nxt;
  logic                             last_set;
  set_t                             following_set;

  // Record upkeep and waits between visits
  way_mask_t                        dropped;
  way_mask_t                        ways_kept;
  way_mask_t                        recorded;
  way_mask_t                        fill_busy;
  way_mask_t                        fill_busy_r;
  way_mask_t                        fill_wait_r;
  way_mask_t                        fill_wait_nxt;
  logic                             wbb_wait_r;
  logic                             wbb_wait_nxt;

  // Start and completion gates
  logic         [TABLE_ENTRIES-1:0] result_done;
  logic         [TABLE_ENTRIES-1:0] write_pending_r;
  logic         [TABLE_ENTRIES-1:0] write_pending_nxt;
  logic                             parked_wait_r;
  logic                             parked_wait_nxt;
  logic         [  WBB_ENTRIES-1:0] wbb_busy;
  logic         [  WBB_ENTRIES-1:0] wbb_pending_r;
  logic         [  WBB_ENTRIES-1:0] wbb_pending_nxt;
  logic         [     SETTLE_W-1:0] settle_r;
  logic         [     SETTLE_W-1:0] settle_nxt;

  // Visit results for each report of the op in flight
  localparam int unsigned REPORTS = 2;
  localparam int unsigned REPORT_REPLAYED = 0;
  localparam int unsigned REPORT_DECIDED = 1;

  logic                     set_done;
  state_e                   visit_state    [REPORTS];
  set_t                     visit_set      [REPORTS];
  way_mask_t                visit_ways     [REPORTS];
  logic      [ REPORTS-1:0] visit_first;
  way_mask_t                visit_fill_wait[REPORTS];
  logic      [ REPORTS-1:0] visit_wbb_wait;
  logic      [SETTLE_W-1:0] visit_settle   [REPORTS];
  logic      [ REPORTS-1:0] visit_set_done;

  // Final outcomes reported by T3
  assign result_done = i_result_valid && i_result.done ? TABLE_ENTRIES'(1) << i_result.entry : '0;

  always_comb begin
    for (int e = 0; e < WBB_ENTRIES; e++) begin
      wbb_busy[e] = i_wbb_status[e].state != WBB_FREE;
    end
  end

  // A line command visits only its own set
  assign last_set  = scope_r == SCOPE_LINE || set_r == SET_LAST;

  // A tag write to the walked set replaces the lines of its ways, and the new ones came after
  // the command. The first visit still takes every way, because it covers what it finds.
  assign dropped   = i_tag_write.valid && i_tag_write.set == set_r ? i_tag_write.ways : '0;
  assign ways_kept = first_r ? ways_r : ways_r & ~dropped;
  assign recorded  = i_maint_remaining & ways_kept;

  // Ways of the walked set that wait for a fill, seen one cycle late
  always_comb begin
    fill_busy = '0;
    for (int m = 0; m < MSHRS; m++) begin
      if (i_mshr_status[m].valid && !i_mshr_status[m].no_allocate &&
          i_mshr_status[m].line[SET_W-1:0] == set_r[SET_W-1:0]) begin
        fill_busy[i_mshr_status[m].way] = 1'b1;
      end
    end
    for (int f = 0; f < FILL_SLOTS; f++) begin
      if (i_fill_status[f].valid && !i_fill_status[f].no_allocate &&
          i_fill_status[f].line[SET_W-1:0] == set_r[SET_W-1:0]) begin
        fill_busy[i_fill_status[f].way] = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    fill_busy_r <= fill_busy;
  end

  // Set after the walked one
  assign following_set = set_r + 1'b1;

  // Next state
  // The op's report comes late from T3, and it only changes the fields of a visit. Everything
  // else is worked out once, without the report, and for a visit the fields are also worked
  // out for a replayed and a decided op, so the report only selects at the end.
  always_comb begin
    state_nxt = state_r;
    set_nxt = set_r;
    ways_nxt = ways_kept;
    first_nxt = first_r;
    fill_wait_nxt = fill_wait_r & fill_busy_r & ways_kept;
    wbb_wait_nxt = wbb_wait_r;
    write_pending_nxt = write_pending_r & ~result_done;
    parked_wait_nxt = parked_wait_r;
    wbb_pending_nxt = wbb_pending_r & wbb_busy;
    settle_nxt = settle_r;
    set_done = 1'b0;

    unique case (state_r)
      STATE_IDLE: begin
        if (i_start) begin
          state_nxt = STATE_GATE;
          write_pending_nxt = i_write_entries & ~result_done;
          parked_wait_nxt = i_write_parked;
          first_nxt = 1'b1;
          fill_wait_nxt = '0;
          wbb_wait_nxt = 1'b0;
          if (i_scope == SCOPE_LINE) begin
            set_nxt  = set_t'(i_set[SET_W-1:0]);
            ways_nxt = WAYS'(1) << i_way;
          end else begin
            set_nxt  = '0;
            ways_nxt = '1;
          end
        end
      end

      // A write parked in the AW skid register at the start was accepted before the command.
      // It enters the table in the cycle its parked flag falls, and we add every write the
      // table holds then, which can only be more than needed.
      STATE_GATE: begin
        if (parked_wait_r && !i_write_parked) begin
          parked_wait_nxt   = 1'b0;
          write_pending_nxt = write_pending_nxt | (i_write_entries & ~result_done);
        end
        if (write_pending_r == '0 && !parked_wait_r) begin
          state_nxt = STATE_ISSUE;
        end
      end

      STATE_ISSUE: begin
        if (i_maint_grant) begin
          state_nxt = STATE_VISIT;
        end
      end

      // Without a report the op stays in flight
      STATE_VISIT: begin
      end

      // Wait for the recorded fills and the held WBB entry, or move on once no way is left
      STATE_WAIT: begin
        if (ways_kept == '0) begin
          set_done = 1'b1;
        end else if (fill_wait_r == '0 && (!wbb_wait_r || i_walk_held)) begin
          state_nxt = STATE_ISSUE;
          wbb_wait_nxt = 1'b0;
        end
      end

      // Entries busy in the last settle cycle make the snapshot
      STATE_SETTLE: begin
        wbb_pending_nxt = wbb_busy;
        if (settle_r == '0) begin
          state_nxt = STATE_DRAIN;
        end else begin
          settle_nxt = settle_r - 1'b1;
        end
      end

      STATE_DRAIN: begin
        if (wbb_pending_r == '0) begin
          state_nxt = STATE_IDLE;
        end
      end

      default: begin
        state_nxt = STATE_IDLE;
      end
    endcase

    // Next set, or the end of the walk
    if (set_done) begin
      fill_wait_nxt = '0;
      wbb_wait_nxt  = 1'b0;
      if (last_set) begin
        state_nxt  = STATE_SETTLE;
        settle_nxt = SETTLE_W'(SETTLE_CYCLES - 1);
      end else begin
        state_nxt = STATE_ISSUE;
        set_nxt   = following_set;
        ways_nxt  = '1;
        first_nxt = 1'b1;
      end
    end

    // A replayed op goes again with the ways still recorded. A decided one leaves the record.
    for (int k = 0; k < REPORTS; k++) begin
      visit_set[k] = set_r;
      visit_settle[k] = settle_r;
      if (k == REPORT_REPLAYED) begin
        visit_set_done[k] = ways_kept == '0;
        visit_state[k] = STATE_ISSUE;
        visit_ways[k] = ways_kept;
        visit_first[k] = first_r;
        visit_fill_wait[k] = fill_wait_r & fill_busy_r & ways_kept;
        visit_wbb_wait[k] = wbb_wait_r;
      end else begin
        visit_set_done[k] = recorded == '0;
        visit_state[k] = STATE_WAIT;
        visit_ways[k] = recorded;
        visit_first[k] = 1'b0;
        visit_fill_wait[k] = i_maint_report.pending & recorded;
        visit_wbb_wait[k] = i_maint_report.wbb_wait;
      end

      if (visit_set_done[k]) begin
        visit_fill_wait[k] = '0;
        visit_wbb_wait[k]  = 1'b0;
        if (last_set) begin
          visit_state[k]  = STATE_SETTLE;
          visit_settle[k] = SETTLE_W'(SETTLE_CYCLES - 1);
        end else begin
          visit_state[k] = STATE_ISSUE;
          visit_set[k]   = following_set;
          visit_ways[k]  = '1;
          visit_first[k] = 1'b1;
        end
      end
    end

    // The report of the op in flight selects a visit result. The start gate and the WBB
    // snapshot do not depend on it.
    if (state_r == STATE_VISIT && i_maint_done_valid) begin
      if (i_maint_report.decided) begin
        state_nxt     = visit_state[REPORT_DECIDED];
        set_nxt       = visit_set[REPORT_DECIDED];
        ways_nxt      = visit_ways[REPORT_DECIDED];
        first_nxt     = visit_first[REPORT_DECIDED];
        fill_wait_nxt = visit_fill_wait[REPORT_DECIDED];
        wbb_wait_nxt  = visit_wbb_wait[REPORT_DECIDED];
        settle_nxt    = visit_settle[REPORT_DECIDED];
      end else begin
        state_nxt     = visit_state[REPORT_REPLAYED];
        set_nxt       = visit_set[REPORT_REPLAYED];
        ways_nxt      = visit_ways[REPORT_REPLAYED];
        first_nxt     = visit_first[REPORT_REPLAYED];
        fill_wait_nxt = visit_fill_wait[REPORT_REPLAYED];
        wbb_wait_nxt  = visit_wbb_wait[REPORT_REPLAYED];
        settle_nxt    = visit_settle[REPORT_REPLAYED];
      end
    end
  end

  // Control state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r         <= STATE_IDLE;
      write_pending_r <= '0;
      parked_wait_r   <= 1'b0;
      wbb_pending_r   <= '0;
      settle_r        <= '0;
      fill_wait_r     <= '0;
      wbb_wait_r      <= 1'b0;
    end else begin
      state_r         <= state_nxt;
      write_pending_r <= write_pending_nxt;
      parked_wait_r   <= parked_wait_nxt;
      wbb_pending_r   <= wbb_pending_nxt;
      settle_r        <= settle_nxt;
      fill_wait_r     <= fill_wait_nxt;
      wbb_wait_r      <= wbb_wait_nxt;
    end
  end

  // Command and walk position, meaningful only while busy
  always_ff @(posedge i_clk) begin
    if (state_r == STATE_IDLE && i_start) begin
      kind_r  <= i_kind;
      scope_r <= i_scope;
      part_r  <= i_part;
    end
    set_r   <= set_nxt;
    ways_r  <= ways_nxt;
    first_r <= first_nxt;
  end

  // Outputs
  assign o_busy = state_r != STATE_IDLE;
  assign o_complete = state_r == STATE_DRAIN && wbb_pending_r == '0;
  assign o_maint_valid = state_r == STATE_ISSUE;
  assign o_maint_op = '{
          kind: kind_r,
          scope: scope_r,
          set: set_r,
          part: part_r,
          ways: ways_r,
          first: first_r
      };
  assign o_maint_keep_wbb = o_busy && kind_r != MAINT_INVALIDATE;

  // Commands from the registers
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> !o_busy);

  a_start_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_start |-> i_kind != MAINT_NONE && i_scope inside {SCOPE_LINE, SCOPE_PART, SCOPE_ALL});

  // One op in flight, offered only after the start gate and the waits
  a_op_while_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_maint_valid |-> o_busy && write_pending_r == '0 && !parked_wait_r && fill_wait_r == '0);

  // A held op keeps its fields, and later visits may only lose ways to tag writes
  a_op_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_maint_valid && !i_maint_grant |=> o_maint_valid && $stable(
      {o_maint_op.kind, o_maint_op.scope, o_maint_op.set, o_maint_op.part, o_maint_op.first}
  ) && (o_maint_op.ways & ~$past(
      o_maint_op.ways
  )) == '0);

  a_grant_offered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_maint_grant |-> o_maint_valid);

  a_done_in_flight :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_maint_done_valid |-> state_r == STATE_VISIT);

  // The record only shrinks between the visits of a set
  a_record_shrinks :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_busy && !first_r && $past(
      o_busy && !first_r
  ) && set_r == $past(
      set_r
  ) |-> (ways_r & ~$past(
      ways_r
  )) == '0);

  a_wait_within_record :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (fill_wait_r & ~ways_r) == '0);

  // Walk order
  a_set_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_maint_valid |-> int'(o_maint_op.set) < SETS);

  a_set_ascending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_maint_valid && $past(
      state_r inside {STATE_VISIT, STATE_WAIT}
  ) |-> o_maint_op.set == $past(
      set_r
  ) || o_maint_op.set == $past(
      set_r
  ) + 1'b1);

  a_first_visit_every_way :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_maint_valid && o_maint_op.scope != SCOPE_LINE && o_maint_op.first |-> o_maint_op.ways == '1);

  a_new_set_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_maint_valid && $past(
      state_r inside {STATE_VISIT, STATE_WAIT}
  ) && o_maint_op.set != $past(
      set_r
  ) |-> o_maint_op.first);

  a_line_one_way :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_maint_valid && o_maint_op.scope == SCOPE_LINE |-> $countones(
      o_maint_op.ways
  ) <= 1);

  // Ways may run out only while an op waits for the grant, and the op then finds nothing
  a_ways_not_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_maint_valid && !$past(
      o_maint_valid
  ) |-> o_maint_op.ways != '0);

  // Write-backs kept for clean and flush
  a_keep_wbb :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_busy && kind_r inside {MAINT_CLEAN, MAINT_FLUSH} |-> o_maint_keep_wbb);

  a_complete_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_complete |=> !o_busy && !o_complete);

endmodule
