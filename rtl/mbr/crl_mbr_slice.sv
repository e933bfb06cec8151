// Register queue whose head entry drives the consumer straight from flops
module crl_mbr_slice #(
    parameter int unsigned WIDTH     = 8,
    parameter int unsigned DEPTH     = 2,
    // A free entry takes the push data in every cycle, so that a late push only sets a full bit
    parameter bit          LOAD_FREE = 1'b0
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic             i_push,
    input logic [WIDTH-1:0] i_push_data,

    // Room for one push in the next cycle, with one more entry kept back when i_reserve is set
    input  logic i_reserve,
    output logic o_room_nxt,

    output logic             o_valid,
    output logic [WIDTH-1:0] o_data,
    input  logic             i_pop
);

  // Entry k holds when full_r[k] is set, and the full entries are always the lowest ones
  logic [DEPTH-1:0] full_r;
  logic [WIDTH-1:0] entry_r    [DEPTH];

  logic [DEPTH-1:0] kept;
  logic [DEPTH-1:0] kept_below;
  logic [DEPTH-1:0] full_nxt;
  logic [DEPTH-1:0] load;
  logic [WIDTH-1:0] shift_in   [DEPTH];

  always_comb begin
    kept = i_pop ? full_r >> 1 : full_r;
    kept_below = {kept[DEPTH-2:0], 1'b1};
    load = (i_push || LOAD_FREE) ? kept_below & ~kept : '0;
    full_nxt = i_push ? kept_below : kept;
    o_room_nxt = i_reserve ? !full_nxt[DEPTH-2] : !full_nxt[DEPTH-1];

    for (int k = 0; k < DEPTH - 1; k++) shift_in[k] = entry_r[k+1];
    shift_in[DEPTH-1] = entry_r[DEPTH-1];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      full_r <= '0;
    end else begin
      full_r <= full_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int k = 0; k < DEPTH; k++) begin
      if (load[k]) begin
        entry_r[k] <= i_push_data;
      end else if (i_pop) begin
        entry_r[k] <= shift_in[k];
      end
    end
  end

  assign o_valid = full_r[0];
  assign o_data  = entry_r[0];

  // Assertions
`ifndef SYNTHESIS
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push |-> !full_r[DEPTH-1] || i_pop);
  a_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop |-> full_r[0]);
  a_thermometer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (full_r & (full_r + 1'b1)) == '0);
  a_one_load :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(load));
  if (!LOAD_FREE) begin : g_load_checks
    a_load_pushed :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) load != '0 |-> i_push);
  end
  // Some checks are gated by the sampled reset as well, because the simulator can miss the last
  // reset cycle in disable iff when the bench releases the reset in the time step of the edge.
  // After a one-cycle reset that cycle still holds the state from before the reset.
  a_head_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && o_valid && !i_pop |=> o_valid && $stable(
      o_data
  ));
`endif

endmodule
