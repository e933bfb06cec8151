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
  logic [     PARTS-1:0][COUNT_W-1:0] kept;
  logic [     PARTS-1:0]              kept_under;
  logic [   UNMET_W-1:0]              unmet_base;
  logic [   UNMET_W-1:0]              unmet_less;
  logic [     PARTS-1:0][COUNT_W-1:0] kept_more;
  logic [   UNMET_W-1:0]              unmet_r;
  logic [   UNMET_W-1:0]              unmet_nxt;
  logic [   COUNT_W-1:0]              free_r;
  logic [   COUNT_W-1:0]              free_nxt;
  logic [PREFETCH_W-1:0]              prefetch_r;
  logic [PREFETCH_W-1:0]              prefetch_nxt;

  // Counts after this cycle's release
  always_comb begin
    unmet_base = '0;
    for (int p = 0; p < PARTS; p++) begin
      kept[p] = held_r[p];
      if (i_release_valid && i_release_part == part_t'(p)) begin
        kept[p] = held_r[p] - COUNT_W'(1);
      end
      kept_under[p] = kept[p] < COUNT_W'(i_reserve[p]);
      if (kept_under[p]) begin
        unmet_base = unmet_base + UNMET_W'(COUNT_W'(i_reserve[p]) - kept[p]);
      end
    end
  end

  // The allocation arrives late in the cycle, so it only picks between sums
  // that are ready before it
  assign unmet_less = unmet_base - UNMET_W'(1);

  always_comb begin
    for (int p = 0; p < PARTS; p++) begin
      kept_more[p] = kept[p] + COUNT_W'(1);
      held_nxt[p]  = (i_alloc_valid && i_alloc_part == part_t'(p)) ? kept_more[p] : kept[p];
    end
    unmet_nxt = (i_alloc_valid && kept_under[i_alloc_part]) ? unmet_less : unmet_base;
  end

  always_comb begin
    free_nxt = free_r;
    if (i_alloc_valid && !i_release_valid) begin
      free_nxt = free_r - COUNT_W'(1);
    end else if (!i_alloc_valid && i_release_valid) begin
      free_nxt = free_r + COUNT_W'(1);
    end
  end

  always_comb begin
    prefetch_nxt = prefetch_r;
    if (i_alloc_valid && i_alloc_prefetch) begin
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
      unmet_r    <= '0;
      free_r     <= COUNT_W'(MSHRS);
      prefetch_r <= '0;
    end else begin
      held_r     <= held_nxt;
      unmet_r    <= unmet_nxt;
      free_r     <= free_nxt;
      prefetch_r <= prefetch_nxt;
    end
  end

  // Permits
  // A partition still under its reservation may always allocate. Any other
  // partition needs more free MSHRs than the sum of every unmet reservation.
  // The sum is registered, so a reservation change is seen one cycle late.
  always_comb begin
    for (int p = 0; p < PARTS; p++) begin
      o_demand_ok[p]   = (held_r[p] < COUNT_W'(i_reserve[p])) || (UNMET_W'(free_r) > unmet_r);
      o_prefetch_ok[p] = o_demand_ok[p] && (prefetch_r < PREFETCH_W'(PREFETCH_MSHR_MAX));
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
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_alloc_valid |-> free_r != '0);

  a_release_has_owner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_release_valid |-> held_r[i_release_part] != '0);
`endif

endmodule
