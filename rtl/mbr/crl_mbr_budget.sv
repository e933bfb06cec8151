// Token buckets of the regulator: a minimum and a maximum bucket per partition and one port
// bucket, with the issue class of every partition and its statistics counters. Each bucket works
// out its next level for a charge of zero, one and two beats from registered values only, and
// the grants of the two arbiters just pick one of the three. The classes decode the sign bits of
// the registered levels, so they are ready early in the cycle for the arbiters.
module crl_mbr_budget
  import crl_mbr_pkg::*;
#(
    parameter int unsigned PARTS = DEFAULT_PARTS
) (
    input logic i_clk,
    input logic i_rst_n,

    // Configuration, straight from the register file
    input rate_t  [PARTS-1:0] i_min_rate,
    input rate_t  [PARTS-1:0] i_max_rate,
    input burst_t [PARTS-1:0] i_burst,
    input logic   [PARTS-1:0] i_hard_limit,
    input rate_t              i_port_rate,
    input logic               i_enable,

    // Arbiters
    input  logic   [PARTS-1:0] i_rd_grant,
    input  logic   [PARTS-1:0] i_wr_grant,
    input  logic   [PARTS-1:0] i_rd_eligible,
    input  logic   [PARTS-1:0] i_wr_eligible,
    input  logic   [PARTS-1:0] i_rd_waiting,
    input  logic   [PARTS-1:0] i_wr_waiting,
    input  logic               i_rd_room,
    input  logic               i_wr_room,
    input  logic               i_rd_class_0_queued,
    input  logic               i_wr_class_0_queued,
    output class_e [PARTS-1:0] o_class,
    output logic               o_rd_port_ok,
    output logic               o_wr_port_ok,

    // Levels
    output level_t [PARTS-1:0] o_min_level,
    output level_t [PARTS-1:0] o_max_level,
    output level_t o_port_level,

    // Statistics
    output count_t [PARTS-1:0] o_rd_beats,
    output count_t [PARTS-1:0] o_wr_beats,
    output count_t [PARTS-1:0] o_throttled,
    input  logic   [PARTS-1:0] i_clear_rd_beats,
    input  logic   [PARTS-1:0] i_clear_wr_beats,
    input  logic   [PARTS-1:0] i_clear_throttled
);

  // One bit more than a level, so a full bucket of 4095 beats plus its refill cannot wrap
  localparam int unsigned SUM_W = LEVEL_W + 1;
  localparam int unsigned CHARGES = 3;

  typedef logic signed [SUM_W-1:0] sum_t;

  localparam level_t BURST_RESET_LEVEL = level_t'(BURST_RESET) <<< FRAC_W;

  // Next level for a charge of k beats, clamped to the floor and the cap
  function automatic level_t refill(level_t level, rate_t rate, level_t cap, logic [1:0] k);
    sum_t sum;
    sum = sum_t'(level) + sum_t'({1'b0, rate}) - (sum_t'(k) <<< FRAC_W);
    if (sum < sum_t'(LEVEL_FLOOR)) begin
      return LEVEL_FLOOR;
    end else if (sum > sum_t'(cap)) begin
      return cap;
    end
    return level_t'(sum);
  endfunction

  function automatic level_t burst_cap(burst_t burst);
    return level_t'({burst, FRAC_W'(0)});
  endfunction

  // Charge of 0, 1 or 2 beats, picked with AND-OR. Behind a mux, synthesis shares the three
  // adders as one adder with a muxed operand, and the grant then runs through its carry chain.
  function automatic level_t pick(level_t [CHARGES-1:0] candidates, logic first, logic second);
    return ({LEVEL_W{!first && !second}} & candidates[0]) |
        ({LEVEL_W{first ^ second}} & candidates[1]) | ({LEVEL_W{first && second}} & candidates[2]);
  endfunction

  // Buckets
  level_t [  PARTS-1:0]              min_level_r;
  level_t [  PARTS-1:0]              max_level_r;
  level_t                            port_level_r;
  level_t [  PARTS-1:0][CHARGES-1:0] min_candidates;
  level_t [  PARTS-1:0][CHARGES-1:0] max_candidates;
  level_t [CHARGES-1:0]              port_candidates;
  level_t [  PARTS-1:0]              min_level_nxt;
  level_t [  PARTS-1:0]              max_level_nxt;
  level_t                            port_level_nxt;
  level_t [  PARTS-1:0]              caps;
  logic                              port_rd_charge;
  logic                              port_wr_charge;

  // Classes and counters
  logic   [  PARTS-1:0]              throttled;

  // Port bucket and cross-channel hold
  logic                              port_level_ok;
  logic   [  PARTS-1:0]              class_0;
  logic                              rd_class_0_stalled;
  logic                              wr_class_0_stalled;
  logic   [  PARTS-1:0]              rd_held;
  logic   [  PARTS-1:0]              wr_held;
  logic                              rd_hold_r;
  logic                              wr_hold_r;
  count_t [  PARTS-1:0]              rd_beats_r;
  count_t [  PARTS-1:0]              wr_beats_r;
  count_t [  PARTS-1:0]              throttled_r;
  logic   [  PARTS-1:0]              rd_step_r;
  logic   [  PARTS-1:0]              wr_step_r;
  logic   [  PARTS-1:0]              throttled_step_r;
  count_t [  PARTS-1:0]              rd_beats;
  count_t [  PARTS-1:0]              wr_beats;
  count_t [  PARTS-1:0]              throttled_count;

  // Candidates from registers only
  always_comb begin
    for (int part = 0; part < PARTS; part++) begin
      caps[part] = burst_cap(i_burst[part]);
      for (int k = 0; k < CHARGES; k++) begin
        min_candidates[part][k] = refill(min_level_r[part], i_min_rate[part], caps[part], 2'(k));
        max_candidates[part][k] = refill(max_level_r[part], i_max_rate[part], caps[part], 2'(k));
      end
    end
    for (int k = 0; k < CHARGES; k++) begin
      port_candidates[k] = refill(port_level_r, i_port_rate, PORT_BURST, 2'(k));
    end
  end

  // Grant selects
  assign port_rd_charge = |i_rd_grant;
  assign port_wr_charge = |i_wr_grant;

  always_comb begin
    for (int part = 0; part < PARTS; part++) begin
      min_level_nxt[part] = pick(min_candidates[part], i_rd_grant[part], i_wr_grant[part]);
      max_level_nxt[part] = pick(max_candidates[part], i_rd_grant[part], i_wr_grant[part]);
    end
    port_level_nxt = pick(port_candidates, port_rd_charge, port_wr_charge);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int part = 0; part < PARTS; part++) begin
        min_level_r[part] <= BURST_RESET_LEVEL;
        max_level_r[part] <= BURST_RESET_LEVEL;
      end
      port_level_r <= PORT_BURST;
    end else begin
      min_level_r  <= min_level_nxt;
      max_level_r  <= max_level_nxt;
      port_level_r <= port_level_nxt;
    end
  end

  assign o_min_level   = min_level_r;
  assign o_max_level   = max_level_r;
  assign o_port_level  = port_level_r;

  // Class decode
  assign port_level_ok = !port_level_r[LEVEL_W-1];

  always_comb begin
    for (int part = 0; part < PARTS; part++) begin
      if (!i_enable) begin
        o_class[part] = CLASS_1;
      end else if (i_hard_limit[part] && max_level_r[part][LEVEL_W-1]) begin
        o_class[part] = CLASS_NONE;
      end else if (!min_level_r[part][LEVEL_W-1]) begin
        o_class[part] = CLASS_0;
      end else if (!max_level_r[part][LEVEL_W-1]) begin
        o_class[part] = CLASS_1;
      end else begin
        o_class[part] = CLASS_2;
      end
    end
  end

  // A class 0 request waiting in one channel's output queue, or a class 0 head held only by a
  // full output queue in the cycle before, stops classes 1 and 2 on the other channel. A
  // controller that shares its bandwidth between the reads and writes it holds would otherwise
  // stay busy with their traffic and starve the class 0 partition. The stall is registered to
  // keep the class 0 search out of the arbiter loop.
  always_comb begin
    for (int part = 0; part < PARTS; part++) class_0[part] = o_class[part] == CLASS_0;
  end

  assign rd_class_0_stalled = !i_rd_room && (i_rd_waiting & class_0) != '0;
  assign wr_class_0_stalled = !i_wr_room && (i_wr_waiting & class_0) != '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_hold_r <= 1'b0;
      wr_hold_r <= 1'b0;
    end else begin
      rd_hold_r <= wr_class_0_stalled;
      wr_hold_r <= rd_class_0_stalled;
    end
  end

  assign o_rd_port_ok = !i_enable || (port_level_ok && !rd_hold_r && !i_wr_class_0_queued);
  assign o_wr_port_ok = !i_enable || (port_level_ok && !wr_hold_r && !i_rd_class_0_queued);

  // An eligible head held back by its budget. A head that lost to another partition of its
  // class is not counted.
  always_comb begin
    for (int part = 0; part < PARTS; part++) begin
      rd_held[part] = i_rd_eligible[part] &&
          (o_class[part] == CLASS_NONE || (o_class[part] != CLASS_0 && !o_rd_port_ok));
      wr_held[part] = i_wr_eligible[part] &&
          (o_class[part] == CLASS_NONE || (o_class[part] != CLASS_0 && !o_wr_port_ok));
      throttled[part] = rd_held[part] || wr_held[part];
    end
  end

  // Statistics counters. The event of a cycle waits in a step register and is added on the
  // way out, so no carry chain sits behind the arbiters. Synthesis folds a plain enable into
  // the incrementer as its carry in, which fails timing. A clear drops the event of its cycle.
  always_comb begin
    for (int part = 0; part < PARTS; part++) begin
      rd_beats[part] = rd_beats_r[part] + COUNT_W'(rd_step_r[part]);
      wr_beats[part] = wr_beats_r[part] + COUNT_W'(wr_step_r[part]);
      throttled_count[part] = throttled_r[part] + COUNT_W'(throttled_step_r[part]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int part = 0; part < PARTS; part++) begin
        rd_beats_r[part]  <= '0;
        wr_beats_r[part]  <= '0;
        throttled_r[part] <= '0;
      end
      rd_step_r <= '0;
      wr_step_r <= '0;
      throttled_step_r <= '0;
    end else begin
      for (int part = 0; part < PARTS; part++) begin
        rd_beats_r[part]  <= i_clear_rd_beats[part] ? '0 : rd_beats[part];
        wr_beats_r[part]  <= i_clear_wr_beats[part] ? '0 : wr_beats[part];
        throttled_r[part] <= i_clear_throttled[part] ? '0 : throttled_count[part];
      end
      rd_step_r <= i_rd_grant & ~i_clear_rd_beats;
      wr_step_r <= i_wr_grant & ~i_clear_wr_beats;
      throttled_step_r <= throttled & ~i_clear_throttled;
    end
  end

  assign o_rd_beats  = rd_beats;
  assign o_wr_beats  = wr_beats;
  assign o_throttled = throttled_count;

`ifndef SYNTHESIS
  // Grants
  a_rd_grant_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(i_rd_grant));
  a_wr_grant_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(i_wr_grant));

  // Port bucket and class decode
  a_port_level_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      port_level_r >= LEVEL_FLOOR && port_level_r <= PORT_BURST);

  a_port_ok_disabled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_enable |-> o_rd_port_ok && o_wr_port_ok);

  a_port_ok_level :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_enable && port_level_r < 0 |-> !o_rd_port_ok && !o_wr_port_ok);

  a_port_ok_queued_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_enable && i_rd_class_0_queued |-> !o_wr_port_ok);

  // Some checks are gated by the sampled reset as well, because the simulator can miss the last
  // reset cycle in disable iff when the bench releases the reset in the time step of the edge.
  // After a one-cycle reset that cycle still holds the state from before the reset.
  a_port_ok_cross_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && !i_rd_room && (i_rd_waiting & class_0) != '0 |=> !i_enable || !o_wr_port_ok);

  for (genvar part = 0; part < PARTS; part++) begin : g_checks
    // A level may sit above a BURST written in the last cycle, so the cap is checked on the
    // next level, which takes the new BURST
    a_min_level_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        min_level_nxt[part] >= LEVEL_FLOOR && min_level_nxt[part] <= caps[part]);

    a_max_level_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        max_level_nxt[part] >= LEVEL_FLOOR && max_level_nxt[part] <= caps[part]);

    a_disabled_class_1 :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !i_enable |-> o_class[part] == CLASS_1);

    a_hard_limit_none :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_class[part] == CLASS_NONE |-> i_enable && i_hard_limit[part] && max_level_r[part] < 0);

    a_throttled_not_granted :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !(rd_held[part] && i_rd_grant[part]) && !(wr_held[part] && i_wr_grant[part]));

    // Two grants charge two beats unless a clamp bites
    a_min_charged :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_rd_grant[part] && i_wr_grant[part] |->
        min_level_nxt[part] == LEVEL_FLOOR || min_level_nxt[part] == caps[part] ||
        min_level_nxt[part] == min_level_r[part] + level_t'(i_min_rate[part]) - (BEAT <<< 1));
  end
`endif

endmodule
