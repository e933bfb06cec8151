// Maintenance engine of the slice. An accepted start first waits until every write that the
// ingress held at that moment has its final outcome. The engine then walks the sets in
// ascending order through the tag pipeline with one op in flight, and sends a set again with
// the ways that its last visit left until none are left. After the walk it waits for the WBB
// entries present at that moment to drain, and then reports completion.
module crl_maint
  import crl_pkg::*;
#(
    parameter int unsigned SETS = 2048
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
    input logic                           i_result_valid,
    // Only the entry and the final flag are used here
    // verilator lint_off UNUSEDSIGNAL
    input t3_result_t                     i_result,
    // verilator lint_on UNUSEDSIGNAL

    // Tag pipeline
    output logic      o_maint_valid,
    output maint_op_t o_maint_op,
    input  logic      i_maint_grant,
    input  logic      i_maint_done_valid,
    input  way_mask_t i_maint_remaining,
    output logic      o_maint_keep_wbb,

    // WBB entries behind the walk
    // verilator lint_off UNUSEDSIGNAL
    input wbb_status_t i_wbb_status[WBB_ENTRIES]
    // verilator lint_on UNUSEDSIGNAL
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
  logic                             last_set;

  // Start and completion gates
  logic         [TABLE_ENTRIES-1:0] result_done;
  logic         [TABLE_ENTRIES-1:0] write_pending_r;
  logic         [TABLE_ENTRIES-1:0] write_pending_nxt;
  logic         [  WBB_ENTRIES-1:0] wbb_busy;
  logic         [  WBB_ENTRIES-1:0] wbb_pending_r;
  logic         [  WBB_ENTRIES-1:0] wbb_pending_nxt;
  logic         [     SETTLE_W-1:0] settle_r;
  logic         [     SETTLE_W-1:0] settle_nxt;

  // Final outcomes reported by T3
  assign result_done = i_result_valid && i_result.done ? TABLE_ENTRIES'(1) << i_result.entry : '0;

  always_comb begin
    for (int e = 0; e < WBB_ENTRIES; e++) begin
      wbb_busy[e] = i_wbb_status[e].state != WBB_FREE;
    end
  end

  // A line command visits only its own set
  assign last_set = scope_r == SCOPE_LINE || set_r == SET_LAST;

  // Next state
  always_comb begin
    state_nxt = state_r;
    set_nxt = set_r;
    ways_nxt = ways_r;
    write_pending_nxt = write_pending_r & ~result_done;
    wbb_pending_nxt = wbb_pending_r & wbb_busy;
    settle_nxt = settle_r;

    unique case (state_r)
      STATE_IDLE: begin
        if (i_start) begin
          state_nxt = STATE_GATE;
          write_pending_nxt = i_write_entries & ~result_done;
          if (i_scope == SCOPE_LINE) begin
            set_nxt  = set_t'(i_set[SET_W-1:0]);
            ways_nxt = WAYS'(1) << i_way;
          end else begin
            set_nxt  = '0;
            ways_nxt = '1;
          end
        end
      end

      STATE_GATE: begin
        if (write_pending_r == '0) begin
          state_nxt = STATE_ISSUE;
        end
      end

      STATE_ISSUE: begin
        if (i_maint_grant) begin
          state_nxt = STATE_VISIT;
        end
      end

      STATE_VISIT: begin
        if (i_maint_done_valid) begin
          if (i_maint_remaining != '0) begin
            state_nxt = STATE_ISSUE;
            ways_nxt  = i_maint_remaining;
          end else if (last_set) begin
            state_nxt  = STATE_SETTLE;
            settle_nxt = SETTLE_W'(SETTLE_CYCLES - 1);
          end else begin
            state_nxt = STATE_ISSUE;
            set_nxt   = set_r + 1'b1;
            ways_nxt  = '1;
          end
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
  end

  // Control state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r         <= STATE_IDLE;
      write_pending_r <= '0;
      wbb_pending_r   <= '0;
      settle_r        <= '0;
    end else begin
      state_r         <= state_nxt;
      write_pending_r <= write_pending_nxt;
      wbb_pending_r   <= wbb_pending_nxt;
      settle_r        <= settle_nxt;
    end
  end

  // Command and walk position, meaningful only while busy
  always_ff @(posedge i_clk) begin
    if (state_r == STATE_IDLE && i_start) begin
      kind_r  <= i_kind;
      scope_r <= i_scope;
      part_r  <= i_part;
    end
    set_r  <= set_nxt;
    ways_r <= ways_nxt;
  end

  // Outputs
  assign o_busy = state_r != STATE_IDLE;
  assign o_complete = state_r == STATE_DRAIN && wbb_pending_r == '0;
  assign o_maint_valid = state_r == STATE_ISSUE;
  assign o_maint_op = '{kind: kind_r, scope: scope_r, set: set_r, part: part_r, ways: ways_r};
  assign o_maint_keep_wbb = o_busy && kind_r != MAINT_INVALIDATE;

  // Commands from the registers
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> !o_busy);

  a_start_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_start |-> i_kind != MAINT_NONE && i_scope inside {SCOPE_LINE, SCOPE_PART, SCOPE_ALL});

  // One op in flight, offered only after the start gate
  a_op_while_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_maint_valid |-> o_busy && write_pending_r == '0);

  a_op_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_maint_valid && !i_maint_grant |=> o_maint_valid && $stable(
      o_maint_op
  ));

  a_grant_offered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_maint_grant |-> o_maint_valid);

  a_done_in_flight :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_maint_done_valid |-> state_r == STATE_VISIT);

  a_remaining_subset :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_maint_done_valid |-> (i_maint_remaining & ~ways_r) == '0);

  // Walk order
  a_set_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_maint_valid |-> int'(o_maint_op.set) < SETS);

  a_set_ascending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_maint_valid && $past(
      state_r == STATE_VISIT
  ) |-> o_maint_op.set == $past(
      set_r
  ) || o_maint_op.set == $past(
      set_r
  ) + 1'b1);

  a_first_visit_every_way :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_maint_valid && o_maint_op.scope != SCOPE_LINE && $past(
      state_r == STATE_VISIT
  ) && o_maint_op.set != $past(
      set_r
  ) |-> o_maint_op.ways == '1);

  a_line_one_way :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_maint_valid && o_maint_op.scope == SCOPE_LINE |-> $onehot(
      o_maint_op.ways
  ));

  a_ways_not_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_maint_valid |-> o_maint_op.ways != '0);

  // Write-backs kept for clean and flush
  a_keep_wbb :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_busy && kind_r inside {MAINT_CLEAN, MAINT_FLUSH} |-> o_maint_keep_wbb);

  a_complete_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_complete |=> !o_busy && !o_complete);

endmodule
