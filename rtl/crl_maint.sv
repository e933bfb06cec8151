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

  // Next state for each outcome of the op in flight
  localparam int unsigned OUTCOMES = 3;
  localparam logic [1:0] OUTCOME_NONE = 2'd0;
  localparam logic [1:0] OUTCOME_REPLAYED = 2'd1;
  localparam logic [1:0] OUTCOME_DECIDED = 2'd2;

  logic      [              1:0] outcome;
  state_e                        state_if        [OUTCOMES];
  set_t                          set_if          [OUTCOMES];
  way_mask_t                     ways_if         [OUTCOMES];
  logic      [     OUTCOMES-1:0] first_if;
  way_mask_t                     fill_wait_if    [OUTCOMES];
  logic      [     OUTCOMES-1:0] wbb_wait_if;
  logic      [TABLE_ENTRIES-1:0] write_pending_if[OUTCOMES];
  logic      [     OUTCOMES-1:0] parked_wait_if;
  logic      [  WBB_ENTRIES-1:0] wbb_pending_if  [OUTCOMES];
  logic      [     SETTLE_W-1:0] settle_if       [OUTCOMES];
  logic      [     OUTCOMES-1:0] set_done_if;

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

  // Next state
  // The op's report comes late from T3, so the next state is worked out for no report, a
  // replayed op and a decided op, and the report only selects one of the three.
  always_comb begin
    for (int k = 0; k < OUTCOMES; k++) begin
      state_if[k] = state_r;
      set_if[k] = set_r;
      ways_if[k] = ways_kept;
      first_if[k] = first_r;
      fill_wait_if[k] = fill_wait_r & fill_busy_r & ways_kept;
      wbb_wait_if[k] = wbb_wait_r;
      write_pending_if[k] = write_pending_r & ~result_done;
      parked_wait_if[k] = parked_wait_r;
      wbb_pending_if[k] = wbb_pending_r & wbb_busy;
      settle_if[k] = settle_r;
      set_done_if[k] = 1'b0;

      unique case (state_r)
        STATE_IDLE: begin
          if (i_start) begin
            state_if[k] = STATE_GATE;
            write_pending_if[k] = i_write_entries & ~result_done;
            parked_wait_if[k] = i_write_parked;
            first_if[k] = 1'b1;
            fill_wait_if[k] = '0;
            wbb_wait_if[k] = 1'b0;
            if (i_scope == SCOPE_LINE) begin
              set_if[k]  = set_t'(i_set[SET_W-1:0]);
              ways_if[k] = WAYS'(1) << i_way;
            end else begin
              set_if[k]  = '0;
              ways_if[k] = '1;
            end
          end
        end

        // A write parked in the AW skid register at the start was accepted before the command.
        // It enters the table in the cycle its parked flag falls, and we add every write the
        // table holds then, which can only be more than needed.
        STATE_GATE: begin
          if (parked_wait_r && !i_write_parked) begin
            parked_wait_if[k]   = 1'b0;
            write_pending_if[k] = write_pending_if[k] | (i_write_entries & ~result_done);
          end
          if (write_pending_r == '0 && !parked_wait_r) begin
            state_if[k] = STATE_ISSUE;
          end
        end

        STATE_ISSUE: begin
          if (i_maint_grant) begin
            state_if[k] = STATE_VISIT;
          end
        end

        // A replayed op goes again with the ways still recorded. A decided one leaves the record.
        STATE_VISIT: begin
          if (2'(k) != OUTCOME_NONE) begin
            if (2'(k) == OUTCOME_REPLAYED) begin
              set_done_if[k] = ways_kept == '0;
              state_if[k] = STATE_ISSUE;
            end else begin
              set_done_if[k] = recorded == '0;
              first_if[k] = 1'b0;
              ways_if[k] = recorded;
              fill_wait_if[k] = i_maint_report.pending & recorded;
              wbb_wait_if[k] = i_maint_report.wbb_wait;
              state_if[k] = STATE_WAIT;
            end
          end
        end

        // Wait for the recorded fills and the held WBB entry, or move on once no way is left
        STATE_WAIT: begin
          if (ways_kept == '0) begin
            set_done_if[k] = 1'b1;
          end else if (fill_wait_r == '0 && (!wbb_wait_r || i_walk_held)) begin
            state_if[k] = STATE_ISSUE;
            wbb_wait_if[k] = 1'b0;
          end
        end

        // Entries busy in the last settle cycle make the snapshot
        STATE_SETTLE: begin
          wbb_pending_if[k] = wbb_busy;
          if (settle_r == '0) begin
            state_if[k] = STATE_DRAIN;
          end else begin
            settle_if[k] = settle_r - 1'b1;
          end
        end

        STATE_DRAIN: begin
          if (wbb_pending_r == '0) begin
            state_if[k] = STATE_IDLE;
          end
        end

        default: begin
          state_if[k] = STATE_IDLE;
        end
      endcase

      // Next set, or the end of the walk
      if (set_done_if[k]) begin
        fill_wait_if[k] = '0;
        wbb_wait_if[k]  = 1'b0;
        if (last_set) begin
          state_if[k]  = STATE_SETTLE;
          settle_if[k] = SETTLE_W'(SETTLE_CYCLES - 1);
        end else begin
          state_if[k] = STATE_ISSUE;
          set_if[k]   = set_r + 1'b1;
          ways_if[k]  = '1;
          first_if[k] = 1'b1;
        end
      end
    end

    if (!i_maint_done_valid) begin
      outcome = OUTCOME_NONE;
    end else if (!i_maint_report.decided) begin
      outcome = OUTCOME_REPLAYED;
    end else begin
      outcome = OUTCOME_DECIDED;
    end
    state_nxt         = state_if[outcome];
    set_nxt           = set_if[outcome];
    ways_nxt          = ways_if[outcome];
    first_nxt         = first_if[outcome];
    fill_wait_nxt     = fill_wait_if[outcome];
    wbb_wait_nxt      = wbb_wait_if[outcome];
    settle_nxt        = settle_if[outcome];

    // The start gate and the WBB snapshot do not depend on the report
    write_pending_nxt = write_pending_if[OUTCOME_NONE];
    parked_wait_nxt   = parked_wait_if[OUTCOME_NONE];
    wbb_pending_nxt   = wbb_pending_if[OUTCOME_NONE];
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
