// Replay waits of the request table. Every entry holds the event that T3 named when it replayed
// it, and this unit registers the wake events and decides which entries wake in each cycle. An
// index wait wakes on its own bit of an event vector, and a capacity wait wakes through one
// crl_ingress_wake per class, which hands each freed entry to the oldest allowed waiter.
module crl_ingress_wait
  import crl_pkg::*;
#(
    parameter int unsigned ENTRIES = TABLE_ENTRIES,
    parameter int unsigned MSHRS   = 48
) (
    input logic i_clk,
    input logic i_rst_n,

    // Table state
    input logic [ENTRIES-1:0]              i_valid,
    input logic [ENTRIES-1:0][  PARTS-1:0] i_part_onehot,
    input logic [ENTRIES-1:0][ENTRIES-1:0] i_older,
    // verilator lint_off UNUSEDSIGNAL
    // New entries, only checked to be awake
    input logic [ENTRIES-1:0]              i_alloc,
    // verilator lint_on UNUSEDSIGNAL

    // Registered replay result
    input logic                          i_replay,
    input table_idx_t                    i_replay_entry,
    input wait_kind_e                    i_replay_kind,
    input logic       [WAIT_INDEX_W-1:0] i_replay_index,

    // Wake events and allocation flags
    input logic [      MSHRS-1:0] i_mshr_freed,
    input logic [      PARTS-1:0] i_mshr_demand_ok,
    input logic [WBB_ENTRIES-1:0] i_wbb_wake,
    input logic [WBB_ENTRIES-1:0] i_wbb_freed,
    input logic [      PARTS-1:0] i_wbb_part_ok,
    input logic [ FILL_SLOTS-1:0] i_fill_freed,
    input logic [      BANKS-1:0] i_bank_freed,

    // Entries awake after this cycle, the allocation aside, and entries asleep now
    output logic [ENTRIES-1:0] o_awake,
    output logic [ENTRIES-1:0] o_asleep
);

  localparam int unsigned WAIT_SLOTS = 2 ** WAIT_INDEX_W;

  wait_kind_e                    wait_kind_r        [ENTRIES];
  wait_kind_e                    wait_kind_nxt      [ENTRIES];
  logic       [WAIT_INDEX_W-1:0] wait_index_r       [ENTRIES];
  logic       [WAIT_INDEX_W-1:0] wait_index_nxt     [ENTRIES];

  // Registered events
  logic       [  WAIT_SLOTS-1:0] mshr_freed_r;
  logic       [ WBB_ENTRIES-1:0] wbb_wake_r;
  logic       [ WBB_ENTRIES-1:0] wbb_freed_r;
  logic       [  FILL_SLOTS-1:0] fill_freed_r;
  logic       [       BANKS-1:0] bank_freed_r;

  // Wake decision
  wait_kind_e                    kind_now           [ENTRIES];
  logic       [WAIT_INDEX_W-1:0] index_now          [ENTRIES];
  logic       [     ENTRIES-1:0] mshr_waiting;
  logic       [     ENTRIES-1:0] wbb_waiting;
  logic       [     ENTRIES-1:0] mshr_allowed;
  logic       [     ENTRIES-1:0] wbb_allowed;
  logic       [     ENTRIES-1:0] mshr_capacity_wake;
  logic       [     ENTRIES-1:0] wbb_capacity_wake;
  logic       [     ENTRIES-1:0] woken;

  // Wait of each entry with the replay of this cycle applied
  always_comb begin
    for (int i = 0; i < ENTRIES; i++) begin
      if (i_replay && (i_replay_entry == table_idx_t'(i))) begin
        kind_now[i]  = i_replay_kind;
        index_now[i] = i_replay_index;
      end else begin
        kind_now[i]  = wait_kind_r[i];
        index_now[i] = wait_index_r[i];
      end
      mshr_waiting[i] = i_valid[i] && (kind_now[i] == WAIT_MSHR_ANY);
      wbb_waiting[i]  = i_valid[i] && (kind_now[i] == WAIT_WBB_ANY);
      mshr_allowed[i] = (i_part_onehot[i] & i_mshr_demand_ok) != '0;
      wbb_allowed[i]  = (i_part_onehot[i] & i_wbb_part_ok) != '0;
    end
  end

  // Capacity waits
  crl_ingress_wake #(
      .ENTRIES(ENTRIES),
      .EVENTS (MSHRS)
  ) u_mshr_wake (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_freed  (mshr_freed_r[MSHRS-1:0]),
      .i_waiting(mshr_waiting),
      .i_allowed(mshr_allowed),
      .i_older  (i_older),
      .o_wake   (mshr_capacity_wake)
  );

  crl_ingress_wake #(
      .ENTRIES(ENTRIES),
      .EVENTS (WBB_ENTRIES)
  ) u_wbb_wake (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_freed  (wbb_freed_r),
      .i_waiting(wbb_waiting),
      .i_allowed(wbb_allowed),
      .i_older  (i_older),
      .o_wake   (wbb_capacity_wake)
  );

  // Index waits
  always_comb begin
    for (int i = 0; i < ENTRIES; i++) begin
      unique case (kind_now[i])
        WAIT_NONE: woken[i] = 1'b1;
        WAIT_MSHR_ANY: woken[i] = mshr_capacity_wake[i];
        WAIT_MSHR_IDX: woken[i] = mshr_freed_r[index_now[i]];
        WAIT_WBB_ANY: woken[i] = wbb_capacity_wake[i];
        WAIT_WBB_IDX: woken[i] = wbb_wake_r[index_now[i][WBB_W-1:0]];
        WAIT_FILL_IDX: woken[i] = fill_freed_r[index_now[i][FILL_W-1:0]];
        WAIT_FILL_ANY: woken[i] = (fill_freed_r != '0) || (mshr_freed_r != '0);
        WAIT_BANK: woken[i] = bank_freed_r[index_now[i][BANK_W-1:0]];
        default: woken[i] = 1'b0;
      endcase
    end
  end

  // Next wait state. A free entry is always awake, so a new entry needs no term of its own,
  // which keeps the slot choice off these registers.
  always_comb begin
    for (int i = 0; i < ENTRIES; i++) begin
      o_awake[i] = woken[i];
      o_asleep[i] = wait_kind_r[i] != WAIT_NONE;
      wait_kind_nxt[i] = woken[i] ? WAIT_NONE : kind_now[i];
      wait_index_nxt[i] = index_now[i];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mshr_freed_r <= '0;
      wbb_wake_r   <= '0;
      wbb_freed_r  <= '0;
      fill_freed_r <= '0;
      bank_freed_r <= '0;
      for (int i = 0; i < ENTRIES; i++) begin
        wait_kind_r[i] <= WAIT_NONE;
      end
    end else begin
      mshr_freed_r <= WAIT_SLOTS'(i_mshr_freed);
      wbb_wake_r   <= i_wbb_wake;
      wbb_freed_r  <= i_wbb_freed;
      fill_freed_r <= i_fill_freed;
      bank_freed_r <= i_bank_freed;
      wait_kind_r  <= wait_kind_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    wait_index_r <= wait_index_nxt;
  end

`ifndef SYNTHESIS
  a_mshr_freed_single :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(i_mshr_freed));
  a_replay_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_replay |-> i_valid[i_replay_entry]);
  a_free_awake :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (~i_valid & o_asleep) == '0);
  a_new_entry_awake :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_alloc & o_asleep) == '0);
`endif

endmodule
