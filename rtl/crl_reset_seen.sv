// Reset-seen flag that holds the assertions off until the first reset
`ifndef SYNTHESIS
module crl_reset_seen (
    input  logic i_clk,
    input  logic i_rst_n,
    output bit   o_seen
);

  // Cleared at time zero, after a random start has filled the state
  initial o_seen = 1'b0;

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_seen <= 1'b1;
    end
  end

endmodule
`endif
