// Occupancy counts, partition limit flags and statistics events of the tag pipeline.
// A T3 change is registered as it comes and counted one cycle later. The limit flags of
// the next cycle are compared ahead for one more line, no change and one line fewer, so
// the flags seen in T2 hold every change up to the op directly ahead, whose change the
// onto flags report to T3 one cycle after it was made. We also tell T3 when a register
// write has changed the allocation settings under the op that T2 handled a cycle earlier.
module crl_tag_occupancy
  import crl_pkg::*;
#(
    parameter int unsigned SETS = 2048
) (
    input logic i_clk,
    input logic i_rst_n,

    // verilator lint_off UNUSEDSIGNAL
    // Only the allocation settings are read
    input config_t i_config,
    // verilator lint_on UNUSEDSIGNAL

    // T3 changes
    input logic            i_inc,
    input part_t           i_inc_part,
    input logic  [WAY_W:0] i_dec_counts [PARTS],
    input logic            i_evict_other,
    input part_t           i_evict_part,

    // Limit flags
    output logic       [PARTS-1:0] o_at_max,
    output logic       [PARTS-1:0] o_protected,
    output logic       [PARTS-1:0] o_onto_max,
    output logic       [PARTS-1:0] o_onto_min,
    output logic                   o_unsure,
    output logic                   o_config_changed,
    output occupancy_t             o_occupancy     [PARTS],

    // Statistics
    input  logic        i_count_hit,
    input  logic        i_count_miss,
    input  logic        i_count_eviction,
    input  logic        i_count_writeback,
    input  part_t       i_request_part,
    input  part_t       i_victim_owner,
    output stat_event_t o_stat
);

  // Stage distance from the T3 decision of an allocation to its empty T3 slot
  localparam int unsigned EMPTY_SLOT_DELAY = 4;

  typedef logic [WAY_W:0] way_count_t;

  // Allocation settings
  typedef struct packed {
    logic [PARTS-1:0][WAYS-1:0]  way_mask;
    logic [PARTS-1:0][OCC_W-1:0] min_lines;
    logic [PARTS-1:0][OCC_W-1:0] max_lines;
    part_t                       stash_part;
    logic                        join_enable;
    part_t                       join_part;
  } alloc_config_t;

  alloc_config_t             alloc_config;
  alloc_config_t             alloc_config_r;
  logic                      config_changed;
  logic                      config_changed_r;

  occupancy_t                occupancy_r      [           PARTS];
  occupancy_t                occupancy_nxt    [           PARTS];
  logic          [PARTS-1:0] up_r;
  way_count_t                down_r           [           PARTS];
  logic          [PARTS-1:0] single_down;
  logic          [PARTS-1:0] many_down;
  logic          [PARTS-1:0] at_max_up_r;
  logic          [PARTS-1:0] at_max_same_r;
  logic          [PARTS-1:0] at_max_down_r;
  logic          [PARTS-1:0] protected_up_r;
  logic          [PARTS-1:0] protected_same_r;
  logic          [PARTS-1:0] protected_down_r;
  logic          [PARTS-1:0] at_max_last_r;
  logic          [PARTS-1:0] protected_last_r;
  logic          [PARTS-1:0] evict_other_r;
  logic          [OCC_W-1:0] max_last_r       [           PARTS];
  logic          [OCC_W-1:0] min_last_r       [           PARTS];
  stat_event_t               t3_stat;
  stat_event_t               deferred_stat;
  stat_event_t               deferred_stat_r  [EMPTY_SLOT_DELAY];

  // Change register
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      up_r <= '0;
      evict_other_r <= '0;
      for (int part = 0; part < PARTS; part++) begin
        down_r[part] <= '0;
      end
    end else begin
      for (int part = 0; part < PARTS; part++) begin
        up_r[part] <= i_inc && (i_inc_part == part_t'(part));
        down_r[part] <= i_dec_counts[part];
        evict_other_r[part] <= i_evict_other && (i_evict_part == part_t'(part));
      end
    end
  end

  // Counts
  always_comb begin
    for (int part = 0; part < PARTS; part++) begin
      single_down[part] = (down_r[part] == way_count_t'(1));
      many_down[part] = (down_r[part] > way_count_t'(1));
      occupancy_nxt[part] = occupancy_r[part] + OCC_W'(up_r[part]) - OCC_W'(down_r[part]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int part = 0; part < PARTS; part++) begin
        occupancy_r[part] <= '0;
      end
    end else begin
      occupancy_r <= occupancy_nxt;
    end
  end

  assign o_occupancy = occupancy_r;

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

  // Flags with the change of the last T3
  // A decrement by more than one line, which only maintenance makes, is not among the three
  // cases. For that cycle we mark the partition protected, which is the safe side, and
  // report the flags as unsure so that allocations decided from them go round again.
  always_comb begin
    for (int part = 0; part < PARTS; part++) begin
      if (many_down[part]) begin
        o_at_max[part] = at_max_down_r[part];
        o_protected[part] = 1'b1;
      end else if (up_r[part] && !single_down[part]) begin
        o_at_max[part] = at_max_up_r[part];
        o_protected[part] = protected_up_r[part];
      end else if (single_down[part] && !up_r[part]) begin
        o_at_max[part] = at_max_down_r[part];
        o_protected[part] = protected_down_r[part];
      end else begin
        o_at_max[part] = at_max_same_r[part];
        o_protected[part] = protected_same_r[part];
      end
    end
  end

  assign o_unsure = (many_down != '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      at_max_last_r <= '0;
      protected_last_r <= '0;
    end else begin
      at_max_last_r <= o_at_max;
      protected_last_r <= o_protected;
    end
  end

  assign o_onto_max = o_at_max & ~at_max_last_r;
  assign o_onto_min = o_protected & ~protected_last_r;

  // Register writes
  always_comb begin
    alloc_config.way_mask    = i_config.way_mask;
    alloc_config.min_lines   = i_config.min_lines;
    alloc_config.max_lines   = i_config.max_lines;
    alloc_config.stash_part  = i_config.stash_part;
    alloc_config.join_enable = i_config.join_enable;
    alloc_config.join_part   = i_config.join_part;
  end

  assign config_changed = (alloc_config != alloc_config_r);

  always_ff @(posedge i_clk) begin
    alloc_config_r <= alloc_config;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      config_changed_r <= 1'b0;
    end else begin
      config_changed_r <= config_changed;
    end
  end

  // The limit flags are compared from the settings of the cycle before, so a change counts
  // for two cycles
  assign o_config_changed = config_changed || config_changed_r;

  // Statistics
  // An event carries one partition. When an allocation evicts a line of another partition
  // than the requester, we send the eviction four cycles later, in the T3 slot that the
  // allocation's own tag-write bubble leaves empty.
  always_comb begin
    t3_stat       = '0;
    deferred_stat = '0;
    if (i_count_eviction && (i_count_hit || i_count_miss) && (i_victim_owner != i_request_part)) begin
      t3_stat.valid           = 1'b1;
      t3_stat.part            = i_request_part;
      t3_stat.hit             = i_count_hit;
      t3_stat.miss            = i_count_miss;
      deferred_stat.valid     = 1'b1;
      deferred_stat.part      = i_victim_owner;
      deferred_stat.eviction  = 1'b1;
      deferred_stat.writeback = i_count_writeback;
    end else if (i_count_hit || i_count_miss) begin
      t3_stat.valid     = 1'b1;
      t3_stat.part      = i_request_part;
      t3_stat.hit       = i_count_hit;
      t3_stat.miss      = i_count_miss;
      t3_stat.eviction  = i_count_eviction;
      t3_stat.writeback = i_count_writeback;
    end else if (i_count_eviction || i_count_writeback) begin
      t3_stat.valid     = 1'b1;
      t3_stat.part      = i_victim_owner;
      t3_stat.eviction  = i_count_eviction;
      t3_stat.writeback = i_count_writeback;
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

  // Limits of the last decision
  always_ff @(posedge i_clk) begin
    for (int part = 0; part < PARTS; part++) begin
      max_last_r[part] <= i_config.max_lines[part];
      min_last_r[part] <= i_config.min_lines[part];
    end
  end

  // Assertions
  a_deferred_slot_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      deferred_stat_r[EMPTY_SLOT_DELAY-1].valid |-> !t3_stat.valid);

  for (genvar part = 0; part < PARTS; part++) begin : g_checks
    a_occupancy_no_underflow :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        OCC_W'(down_r[part]) <= occupancy_r[part] + OCC_W'(up_r[part]));

    a_occupancy_no_overflow :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        occupancy_r[part] <= OCC_W'(SETS * WAYS));

    // An allocation that adds a line was decided below the maximum of its cycle
    a_allocation_below_maximum :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        up_r[part] && (down_r[part] == '0) |-> occupancy_r[part] < max_last_r[part]);

    // A line taken from another partition left it above its minimum
    a_eviction_above_minimum :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        evict_other_r[part] |-> occupancy_r[part] > min_last_r[part]);
  end

endmodule
