// 1R1W RAM with bit write enables, built from ASAP7 fakeregfile macros tiled in depth and
// width. The macro is chosen at elaboration as the one that covers the array for the least
// cost. Reads and writes enable only the row of macros that holds their word, and the read
// row is registered so that the output mux follows the macros' one-cycle latency.
module crl_ram_tile_1r1w #(
    parameter int unsigned DEPTH = 2048,
    parameter int unsigned WIDTH = 64,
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

  // Macro table
  localparam int unsigned MACROS = 3;
  localparam int unsigned MACRO_DEPTH[MACROS] = '{128, 64, 32};
  localparam int unsigned MACRO_WIDTH[MACROS] = '{64, 64, 46};
  localparam int unsigned MACRO_AREA[MACROS] = '{275, 229, 82};

  // Every macro is charged about the area of its placement halo on top of its own, so that
  // a few large macros win over many small ones of nearly the same area.
  localparam int unsigned MACRO_OVERHEAD = 150;

  function automatic int unsigned tiles(input int unsigned size, input int unsigned unit);
    return (size + unit - 1) / unit;
  endfunction

  function automatic int unsigned best_macro();
    int unsigned best;
    int unsigned best_cost;
    int unsigned cost;
    best = 0;
    best_cost = '1;
    for (int unsigned kind = 0; kind < MACROS; kind++) begin
      cost = tiles(DEPTH, MACRO_DEPTH[kind]) * tiles(WIDTH, MACRO_WIDTH[kind]) *
          (MACRO_AREA[kind] + MACRO_OVERHEAD);
      if (cost < best_cost) begin
        best = kind;
        best_cost = cost;
      end
    end
    return best;
  endfunction

  localparam int unsigned KIND = best_macro();
  localparam int unsigned MD = MACRO_DEPTH[KIND];
  localparam int unsigned MW = MACRO_WIDTH[KIND];
  localparam int unsigned MAW = $clog2(MD);
  localparam int unsigned ROWS = tiles(DEPTH, MD);
  localparam int unsigned COLS = tiles(WIDTH, MW);
  localparam int unsigned ROW_W = ROWS > 1 ? $clog2(ROWS) : 1;
  localparam int unsigned PAD_W = COLS * MW;
  localparam int unsigned ROW_SLOTS = 1 << ROW_W;

  // Address split
  logic [  MAW-1:0] rd_word;
  logic [  MAW-1:0] wr_word;
  logic [ROW_W-1:0] rd_row;
  logic [ROW_W-1:0] wr_row;
  logic [ROW_W-1:0] read_row_r;
  logic [PAD_W-1:0] wr_data_pad;
  logic [PAD_W-1:0] wr_mask_pad;
  logic [PAD_W-1:0] rd_data_rows[ROW_SLOTS];

  if (AW >= MAW) begin : g_word_cut
    assign rd_word = i_rd_addr[MAW-1:0];
    assign wr_word = i_wr_addr[MAW-1:0];
  end else begin : g_word_pad
    assign rd_word = {{(MAW - AW) {1'b0}}, i_rd_addr};
    assign wr_word = {{(MAW - AW) {1'b0}}, i_wr_addr};
  end

  if (ROWS > 1) begin : g_rows
    assign rd_row = ROW_W'(i_rd_addr >> MAW);
    assign wr_row = ROW_W'(i_wr_addr >> MAW);
  end else begin : g_one_row
    assign rd_row = '0;
    assign wr_row = '0;
  end

  // Padding bits are never written
  assign wr_data_pad = PAD_W'(i_wr_data);
  assign wr_mask_pad = PAD_W'(i_wr_mask);

  // Read row
  always_ff @(posedge i_clk) begin
    if (i_rd_en) begin
      read_row_r <= rd_row;
    end
  end

  assign o_rd_data = rd_data_rows[read_row_r][WIDTH-1:0];

  // Unused row slots keep the read mux a power of two wide
  for (genvar r = ROWS; r < ROW_SLOTS; r++) begin : g_no_row
    assign rd_data_rows[r] = '0;
  end

  // Macro array
  for (genvar r = 0; r < ROWS; r++) begin : g_row
    logic rd_en;
    logic wr_en;

    assign rd_en = i_rd_en && (rd_row == ROW_W'(r));
    assign wr_en = i_wr_en && (wr_row == ROW_W'(r));

    for (genvar c = 0; c < COLS; c++) begin : g_col
      if (KIND == 0) begin : g_128x64
        fakeregfile_128x64 u_macro (
            .rclk     (i_clk),
            .wclk     (i_clk),
            .ren_in   (rd_en),
            .raddr_in (rd_word),
            .rdata_out(rd_data_rows[r][c*MW+:MW]),
            .wen_in   (wr_en),
            .waddr_in (wr_word),
            .wdata_in (wr_data_pad[c*MW+:MW]),
            .wmask_in (wr_mask_pad[c*MW+:MW])
        );
      end else if (KIND == 1) begin : g_64x64
        fakeregfile_64x64 u_macro (
            .rclk     (i_clk),
            .wclk     (i_clk),
            .ren_in   (rd_en),
            .raddr_in (rd_word),
            .rdata_out(rd_data_rows[r][c*MW+:MW]),
            .wen_in   (wr_en),
            .waddr_in (wr_word),
            .wdata_in (wr_data_pad[c*MW+:MW]),
            .wmask_in (wr_mask_pad[c*MW+:MW])
        );
      end else begin : g_32x46
        fakeregfile_32x46 u_macro (
            .rclk     (i_clk),
            .wclk     (i_clk),
            .ren_in   (rd_en),
            .raddr_in (rd_word),
            .rdata_out(rd_data_rows[r][c*MW+:MW]),
            .wen_in   (wr_en),
            .waddr_in (wr_word),
            .wdata_in (wr_data_pad[c*MW+:MW]),
            .wmask_in (wr_mask_pad[c*MW+:MW])
        );
      end
    end
  end

endmodule
