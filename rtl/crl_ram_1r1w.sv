// Two-port RAM wrapper, one read and one write port with bit enables
module crl_ram_1r1w #(
    parameter int unsigned DEPTH = 64,
    parameter int unsigned WIDTH = 32,
    localparam int unsigned AW = $clog2(DEPTH)
) (
    input  logic             i_clk,
    input  logic             i_rd_en,
    input  logic [   AW-1:0] i_rd_addr,
    output logic [WIDTH-1:0] o_rd_data,
    input  logic             i_wr_en,
    input  logic [   AW-1:0] i_wr_addr,
    input  logic [WIDTH-1:0] i_wr_data,
    input  logic [WIDTH-1:0] i_wr_mask
);

`ifdef CRL_USE_MACROS
  localparam bit USE_MACROS = DEPTH * WIDTH > 4096;
`else
  localparam bit USE_MACROS = 1'b0;
`endif

`ifdef CRL_USE_MACROS
  // Synthesis maps large arrays to macros
  if (USE_MACROS) begin : g_macros
    crl_ram_tile_1r1w #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_tile (
        .i_clk    (i_clk),
        .i_rd_en  (i_rd_en),
        .i_rd_addr(i_rd_addr),
        .o_rd_data(o_rd_data),
        .i_wr_en  (i_wr_en),
        .i_wr_addr(i_wr_addr),
        .i_wr_data(i_wr_data),
        .i_wr_mask(i_wr_mask)
    );
  end
`endif

  if (!USE_MACROS) begin : g_flops
    logic [WIDTH-1:0] mem_r[DEPTH];
    logic [WIDTH-1:0] rd_data_r;
    logic [WIDTH-1:0] rd_word;

    // Word select by compare, so that an address past the last word reads nothing
    always_comb begin
      rd_word = '0;
      for (int k = 0; k < DEPTH; k++) begin
        if (i_rd_addr == AW'(k)) rd_word = mem_r[k];
      end
    end

    // A read of the word written in the same cycle returns unknown data
    always_ff @(posedge i_clk) begin
      if (i_rd_en && !(i_wr_en && i_wr_addr == i_rd_addr)) begin
        rd_data_r <= rd_word;
      end else begin
        rd_data_r <= 'x;
      end
      for (int k = 0; k < DEPTH; k++) begin
        if (i_wr_en && i_wr_addr == AW'(k)) begin
          mem_r[k] <= (mem_r[k] & ~i_wr_mask) | (i_wr_data & i_wr_mask);
        end
      end
    end

    assign o_rd_data = rd_data_r;
  end

endmodule
