// Capacity wake for one resource class: one waiter per freed entry, oldest allowed first
module crl_ingress_wake
  import crl_pkg::*;
#(
    parameter int unsigned ENTRIES = TABLE_ENTRIES,
    parameter int unsigned EVENTS = WBB_ENTRIES,
    parameter int unsigned QUIET_CYCLES = 8,
    parameter int unsigned CREDIT_MAX = 15
) (
    input  logic                            i_clk,
    input  logic                            i_rst_n,
    input  logic [ EVENTS-1:0]              i_freed,
    input  logic [ENTRIES-1:0]              i_waiting,
    input  logic [ENTRIES-1:0]              i_allowed,
    input  logic [ENTRIES-1:0][ENTRIES-1:0] i_older,
    output logic [ENTRIES-1:0]              o_wake
);

  localparam int unsigned CREDIT_W = $clog2(CREDIT_MAX + 1);
  localparam int unsigned SUM_W = $clog2(CREDIT_MAX + EVENTS + 1);
  localparam int unsigned QUIET_W = $clog2(QUIET_CYCLES + 1);
  localparam int unsigned LEVELS = $clog2(EVENTS);
  localparam int unsigned LEAVES = 2 ** LEVELS;

  logic [CREDIT_W-1:0] credit_r;
  logic [CREDIT_W-1:0] credit_nxt;
  logic [ QUIET_W-1:0] quiet_r;
  logic [ QUIET_W-1:0] quiet_nxt;

  logic [  LEAVES-1:0] freed_leaves;
  logic [   SUM_W-1:0] partial      [LEVELS+1][LEAVES];
  logic [   SUM_W-1:0] freed_count;
  logic [   SUM_W-1:0] pending;
  logic [   SUM_W-1:0] remaining;
  logic [ ENTRIES-1:0] candidates;
  logic [ ENTRIES-1:0] oldest;
  logic                timeout;
  logic                fire;

  // Freed count as an adder tree
  assign freed_leaves = LEAVES'(i_freed);

  always_comb begin
    for (int i = 0; i < LEAVES; i++) begin
      partial[0][i] = SUM_W'(freed_leaves[i]);
    end
    for (int level = 1; level <= LEVELS; level++) begin
      for (int i = 0; i < LEAVES; i++) begin
        if (i < (LEAVES >> level)) begin
          partial[level][i] = partial[level-1][2*i] + partial[level-1][2*i+1];
        end else begin
          partial[level][i] = '0;
        end
      end
    end
    freed_count = partial[LEVELS][0];
  end

  assign pending = SUM_W'(credit_r) + freed_count;
  assign timeout = quiet_r == QUIET_W'(QUIET_CYCLES);
  assign candidates = i_waiting & i_allowed;

  // Oldest allowed waiter
  always_comb begin
    for (int i = 0; i < ENTRIES; i++) begin
      oldest[i] = candidates[i] && ((candidates & i_older[i]) == '0);
    end
  end

  assign fire   = (candidates != '0) && ((pending != '0) || timeout);
  assign o_wake = fire ? oldest : '0;

  // Wakes owed for frees not yet handed out. They are dropped when nobody waits,
  // because a later replay sees the free entry in the unit status anyway.
  always_comb begin
    remaining = pending;
    if (fire && (pending != '0)) begin
      remaining = pending - SUM_W'(1);
    end
    if (i_waiting == '0) begin
      credit_nxt = '0;
    end else if (remaining > SUM_W'(CREDIT_MAX)) begin
      credit_nxt = CREDIT_W'(CREDIT_MAX);
    end else begin
      credit_nxt = CREDIT_W'(remaining);
    end
  end

  always_comb begin
    if (fire) begin
      quiet_nxt = '0;
    end else if (timeout) begin
      quiet_nxt = quiet_r;
    end else begin
      quiet_nxt = quiet_r + QUIET_W'(1);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      credit_r <= '0;
      quiet_r  <= '0;
    end else begin
      credit_r <= credit_nxt;
      quiet_r  <= quiet_nxt;
    end
  end

`ifndef SYNTHESIS
  a_wake_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_wake));
  a_wake_allowed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_wake & ~candidates) == '0);
  a_wake_on_demand :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (candidates != '0) && (freed_count != '0) |-> (o_wake != '0));
`endif

endmodule
