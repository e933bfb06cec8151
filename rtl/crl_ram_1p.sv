// One-port RAM wrapper
module crl_ram_1p #(
    parameter int unsigned DEPTH = 64,
    parameter int unsigned WIDTH = 32,
    localparam int unsigned AW = $clog2(DEPTH)
) (
    input  logic             i_clk,
    input  logic             i_en,
    input  logic             i_we,
    input  logic [   AW-1:0] i_addr,
    input  logic [WIDTH-1:0] i_wdata,
    output logic [WIDTH-1:0] o_rdata
);

`ifdef CRL_USE_MACROS
  localparam bit USE_MACROS = DEPTH * WIDTH > 4096;
`else
  localparam bit USE_MACROS = 1'b0;
`endif

`ifdef CRL_USE_MACROS
  // Synthesis maps large arrays to macros
  if (USE_MACROS) begin : g_macros
    crl_ram_tile_1p #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_tile (
        .i_clk  (i_clk),
        .i_en   (i_en),
        .i_we   (i_we),
        .i_addr (i_addr),
        .i_wdata(i_wdata),
        .o_rdata(o_rdata)
    );
  end
`endif

  if (!USE_MACROS) begin : g_flops
    logic [WIDTH-1:0] mem_r[DEPTH];
    logic [WIDTH-1:0] rdata_r;

    // Read data is defined only in the cycle after a read
    always_ff @(posedge i_clk) begin
      if (i_en && i_we) begin
        mem_r[i_addr] <= i_wdata;
        rdata_r       <= 'x;
      end else if (i_en) begin
        rdata_r <= mem_r[i_addr];
      end else begin
        rdata_r <= 'x;
      end
    end

    assign o_rdata = rdata_r;
  end

endmodule
