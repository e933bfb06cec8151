// Behavioural core of the 1R1W fakeregfile models
module crl_fakeregfile_model #(
    parameter DEPTH = 128,
    parameter WIDTH = 64,
    parameter AW = 7
) (
    input              rclk,
    input              wclk,
    input              ren_in,
    input  [   AW-1:0] raddr_in,
    output [WIDTH-1:0] rdata_out,
    input              wen_in,
    input  [   AW-1:0] waddr_in,
    input  [WIDTH-1:0] wdata_in,
    input  [WIDTH-1:0] wmask_in
);

  reg [WIDTH-1:0] mem[0:DEPTH-1];
  reg [WIDTH-1:0] rdata_r;

  // Write under the mask
  always @(posedge wclk) begin
    if (wen_in === 1'b1) begin
      mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end else if (wen_in !== 1'b0) begin
      mem[waddr_in] <= {WIDTH{1'bx}};
    end
  end

  // A read of the word being written returns unknown data. The output holds while idle.
  always @(posedge rclk) begin
    if (ren_in === 1'b1) begin
      if (wen_in !== 1'b0 && waddr_in === raddr_in) begin
        rdata_r <= {WIDTH{1'bx}};
      end else begin
        rdata_r <= mem[raddr_in];
      end
    end else if (ren_in !== 1'b0) begin
      rdata_r <= {WIDTH{1'bx}};
    end
  end

  assign rdata_out = rdata_r;

endmodule
