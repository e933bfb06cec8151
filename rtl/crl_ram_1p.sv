// One-port RAM wrapper
//
// The inputs may come in several copies to keep the fan-out of each register low in front of
// a wide macro tile. Copy k serves the k-th of COPIES equal parts of the address range and is
// enabled only for addresses in that part, so every access uses exactly one copy.
module crl_ram_1p #(
    parameter int unsigned DEPTH = 64,
    parameter int unsigned WIDTH = 32,
    parameter int unsigned COPIES = 1,
    localparam int unsigned AW = $clog2(DEPTH)
) (
    input  logic                         i_clk,
    input  logic [COPIES-1:0]            i_en,
    input  logic [COPIES-1:0]            i_we,
    input  logic [COPIES-1:0][   AW-1:0] i_addr,
    input  logic [COPIES-1:0][WIDTH-1:0] i_wdata,
    output logic [ WIDTH-1:0]            o_rdata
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
        .DEPTH (DEPTH),
        .WIDTH (WIDTH),
        .COPIES(COPIES)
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
    logic [WIDTH-1:0] mem_r   [DEPTH];
    logic [WIDTH-1:0] rdata_r;
    logic             en;
    logic             we;
    logic [   AW-1:0] addr;
    logic [WIDTH-1:0] wdata;

    // Enabled copy
    always_comb begin
      en    = 1'b0;
      we    = 1'b0;
      addr  = '0;
      wdata = '0;
      for (int k = 0; k < COPIES; k++) begin
        if (i_en[k]) begin
          en    = 1'b1;
          we    = i_we[k];
          addr  = i_addr[k];
          wdata = i_wdata[k];
        end
      end
    end

    // Read data is defined only in the cycle after a read
    always_ff @(posedge i_clk) begin
      if (en && we) begin
        mem_r[addr] <= wdata;
        rdata_r     <= 'x;
      end else if (en) begin
        rdata_r <= mem_r[addr];
      end else begin
        rdata_r <= 'x;
      end
    end

    assign o_rdata = rdata_r;
  end

endmodule
