// Behavioural core of the one-port fakeram models
module crl_fakeram_model #(
    parameter DEPTH = 256,
    parameter WIDTH = 256,
    parameter AW = 8
) (
    input              clk,
    input              ce_in,
    input              we_in,
    input  [   AW-1:0] addr_in,
    input  [WIDTH-1:0] wd_in,
    output [WIDTH-1:0] rd_out
);

  reg [WIDTH-1:0] mem[0:DEPTH-1];
  reg [WIDTH-1:0] rd_out_r;

  // The output holds while the macro is idle and is unknown after a write
  always @(posedge clk) begin
    if (ce_in === 1'b1) begin
      if (we_in === 1'b1) begin
        mem[addr_in] <= wd_in;
        rd_out_r <= {WIDTH{1'bx}};
      end else if (we_in === 1'b0) begin
        rd_out_r <= mem[addr_in];
      end else begin
        mem[addr_in] <= {WIDTH{1'bx}};
        rd_out_r <= {WIDTH{1'bx}};
      end
    end else if (ce_in !== 1'b0) begin
      rd_out_r <= {WIDTH{1'bx}};
    end
  end

  assign rd_out = rd_out_r;

endmodule
