// Weighted round-robin arbiter with a per-requester run length
module crl_wrr_arbiter #(
    parameter int unsigned REQUESTERS = 16,
    parameter int unsigned WEIGHT_W   = 4
) (
    input  logic                                i_clk,
    input  logic                                i_rst_n,
    input  logic [REQUESTERS-1:0]               i_request,
    input  logic [REQUESTERS-1:0][WEIGHT_W-1:0] i_weight,
    input  logic                                i_advance,
    output logic [REQUESTERS-1:0]               o_grant
);

  // The holder is kept one-hot, so that the request path sees no decoder and no adder
  logic [REQUESTERS-1:0] holder_r;
  logic [REQUESTERS-1:0] holder_nxt;
  logic [  WEIGHT_W-1:0] run_r;
  logic [  WEIGHT_W-1:0] run_nxt;
  logic [  WEIGHT_W-1:0] holder_weight;
  logic                  under_weight;
  logic                  keep;
  logic [REQUESTERS-1:0] above_holder;
  logic [REQUESTERS-1:0] above;
  logic [REQUESTERS-1:0] first_above;
  logic [REQUESTERS-1:0] first_any;
  logic [REQUESTERS-1:0] next_grant;

  // Run length, from registers only
  always_comb begin
    holder_weight = '0;
    for (int i = 0; i < REQUESTERS; i++) begin
      holder_weight |= i_weight[i] & {WEIGHT_W{holder_r[i]}};
    end
    // A weight of zero still gives one issue per turn
    if (holder_weight == '0) begin
      holder_weight = WEIGHT_W'(1);
    end
    under_weight = run_r < holder_weight;
  end

  assign keep = ((i_request & holder_r) != '0) && under_weight;

  // Next requester after the holder, found with flat priority masks. The first requester above
  // the holder and the first one overall are found side by side, and the wrap only selects.
  always_comb begin
    for (int i = 0; i < REQUESTERS; i++) begin
      above_holder[i] = (holder_r & ((REQUESTERS'(1) << i) - REQUESTERS'(1))) != '0;
    end
    above = i_request & above_holder;
    for (int i = 0; i < REQUESTERS; i++) begin
      first_above[i] = above[i] && ((above & ((REQUESTERS'(1) << i) - REQUESTERS'(1))) == '0);
      first_any[i] = i_request[i] && ((i_request & ((REQUESTERS'(1) << i) - REQUESTERS'(1))) == '0);
    end
    next_grant = (above != '0) ? first_above : first_any;
  end

  assign o_grant = keep ? holder_r : next_grant;

  always_comb begin
    holder_nxt = holder_r;
    run_nxt = run_r;
    if (i_advance && (i_request != '0)) begin
      if (keep) begin
        run_nxt = run_r + WEIGHT_W'(1);
      end else begin
        holder_nxt = next_grant;
        run_nxt = WEIGHT_W'(1);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      holder_r <= REQUESTERS'(1);
      run_r <= '0;
    end else begin
      holder_r <= holder_nxt;
      run_r <= run_nxt;
    end
  end

`ifndef SYNTHESIS
  a_holder_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot(holder_r));
  a_grant_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_grant));
  a_grant_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_grant & ~i_request) == '0);
  a_grant_work_conserving :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_request != '0) |-> (o_grant != '0));
`endif

endmodule
