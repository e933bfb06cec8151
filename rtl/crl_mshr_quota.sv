// MSHR occupancy per partition and the allocation permits derived from it
module crl_mshr_quota
  import crl_pkg::*;
#(
    parameter int unsigned MSHRS = 48
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic [PARTS-1:0][MSHR_W-1:0] i_reserve,

    input logic  i_alloc_valid,
    input part_t i_alloc_part,
    input logic  i_alloc_prefetch,
    input logic  i_promote,
    input logic  i_release_valid,
    input part_t i_release_part,
    input logic  i_release_prefetch,

    output logic [PARTS-1:0] o_demand_ok,
    output logic [PARTS-1:0] o_prefetch_ok
);

  localparam int unsigned COUNT_W = MSHR_W;
  localparam int unsigned UNMET_W = MSHR_W + PART_W;
  localparam int unsigned PREFETCH_W = $clog2(PREFETCH_MSHR_MAX + 1);

  logic [     PARTS-1:0][COUNT_W-1:0] held_r;
  logic [     PARTS-1:0][COUNT_W-1:0] held_nxt;
  logic [   UNMET_W-1:0]              unmet_nxt;
  logic [   COUNT_W-1:0]              free_r;
  logic [   COUNT_W-1:0]              free_nxt;
  logic [PREFETCH_W-1:0]              prefetch_r;
  logic [PREFETCH_W-1:0]              prefetch_nxt;

  // Compares of the counts, made one cycle ahead
  logic [     PARTS-1:0]              under_r;
  logic [     PARTS-1:0]              under_after_alloc_r;
  logic                               more_free_r;
  logic                               more_free_by_two_r;

  // The allocation comes late in the cycle from T3, so it is registered as it is and counted
  // one cycle later. The promotion comes in that later cycle already. The permits count the
  // waiting events on top.
  logic                               alloc_r;
  logic [     PARTS-1:0]              alloc_hit_r;
  logic                               alloc_prefetch_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      alloc_r     <= 1'b0;
      alloc_hit_r <= '0;
    end else begin
      alloc_r <= i_alloc_valid;
      for (int p = 0; p < PARTS; p++) begin
        alloc_hit_r[p] <= i_alloc_valid && i_alloc_part == part_t'(p);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    alloc_prefetch_r <= i_alloc_prefetch;
  end

  // Counts after the waiting allocation and this cycle's release
  // The release comes late from the fill slots, so the unmet sum is formed without it. A
  // release adds one free MSHR, and one unmet unit when its partition is at or under its
  // reservation, so it only picks among compares of the sum made in parallel.
  logic [  PARTS-1:0]              release_hit;
  logic [  PARTS-1:0][COUNT_W-1:0] held_kept;
  logic [  PARTS-1:0]              at_or_under;
  logic [COUNT_W-1:0]              free_kept;
  logic                            release_gains;

  always_comb begin
    unmet_nxt = '0;
    for (int p = 0; p < PARTS; p++) begin
      release_hit[p] = i_release_valid && i_release_part == part_t'(p);
      held_kept[p] = held_r[p] + COUNT_W'(alloc_hit_r[p]);
      held_nxt[p] = held_kept[p] - COUNT_W'(release_hit[p]);
      at_or_under[p] = held_kept[p] <= COUNT_W'(i_reserve[p]);
      if (held_kept[p] < COUNT_W'(i_reserve[p])) begin
        unmet_nxt = unmet_nxt + UNMET_W'(COUNT_W'(i_reserve[p]) - held_kept[p]);
      end
    end
    free_kept = free_r - COUNT_W'(alloc_r);
    free_nxt = free_kept + COUNT_W'(i_release_valid);
    release_gains = i_release_valid && (release_hit & at_or_under) == '0;
  end

  always_comb begin
    prefetch_nxt = prefetch_r;
    if (alloc_r && alloc_prefetch_r) begin
      prefetch_nxt = prefetch_nxt + PREFETCH_W'(1);
    end
    if (i_promote) begin
      prefetch_nxt = prefetch_nxt - PREFETCH_W'(1);
    end
    if (i_release_valid && i_release_prefetch) begin
      prefetch_nxt = prefetch_nxt - PREFETCH_W'(1);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_r     <= '0;
      free_r     <= COUNT_W'(MSHRS);
      prefetch_r <= '0;
    end else begin
      held_r     <= held_nxt;
      free_r     <= free_nxt;
      prefetch_r <= prefetch_nxt;
    end
  end

  // The reservations are compared with the counts of the next cycle, so a change of
  // mshr_reserve shows in the permits one cycle late.
  always_ff @(posedge i_clk) begin
    for (int p = 0; p < PARTS; p++) begin
      under_r[p] <= held_nxt[p] < COUNT_W'(i_reserve[p]);
      under_after_alloc_r[p] <= (UNMET_W'(held_nxt[p]) + UNMET_W'(1)) < UNMET_W'(i_reserve[p]);
    end
    if (release_gains) begin
      more_free_r <= UNMET_W'(free_kept) + UNMET_W'(1) > unmet_nxt;
      more_free_by_two_r <= UNMET_W'(free_kept) > unmet_nxt;
    end else begin
      more_free_r <= UNMET_W'(free_kept) > unmet_nxt;
      more_free_by_two_r <= UNMET_W'(free_kept) > unmet_nxt + UNMET_W'(1);
    end
  end

  // Permits
  // A partition still under its reservation may always allocate. Any other
  // partition needs more free MSHRs than the sum of every unmet reservation.
  // The waiting allocation takes one free MSHR, and it also meets one unit of
  // reservation if its partition was under its own, so the permits pick the
  // compare that matches the waiting event.
  logic free_enough;
  logic prefetch_room;

  always_comb begin
    free_enough = (alloc_r && (alloc_hit_r & under_r) == '0) ? more_free_by_two_r : more_free_r;

    unique case ({
      alloc_r && alloc_prefetch_r, i_promote
    })
      2'b10:   prefetch_room = prefetch_r < PREFETCH_W'(PREFETCH_MSHR_MAX - 1);
      2'b01:   prefetch_room = prefetch_r <= PREFETCH_W'(PREFETCH_MSHR_MAX);
      default: prefetch_room = prefetch_r < PREFETCH_W'(PREFETCH_MSHR_MAX);
    endcase

    for (int p = 0; p < PARTS; p++) begin
      o_demand_ok[p]   = (alloc_hit_r[p] ? under_after_alloc_r[p] : under_r[p]) || free_enough;
      o_prefetch_ok[p] = o_demand_ok[p] && prefetch_room;
    end
  end

  // Assertions
`ifndef SYNTHESIS
  a_prefetch_cap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      prefetch_r <= PREFETCH_W'(PREFETCH_MSHR_MAX));

  a_free_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) free_r <= COUNT_W'(MSHRS));

  a_alloc_has_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_alloc_valid |-> free_r > COUNT_W'(alloc_r));

  a_release_has_owner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_release_valid |-> held_r[i_release_part] + COUNT_W'(alloc_hit_r[i_release_part]) != '0);
`endif

endmodule
