// One-port RAM built from ASAP7 fakeram macros, tiled in depth and width.
// The macro is chosen at elaboration as the one that covers the array for the least cost.
// A read enables only the row of macros that holds the word, and the row index is
// registered with the read so that the output mux follows the macros' one-cycle latency.
// Each input copy drives only the rows of its own part of the address range.
module crl_ram_tile_1p #(
    parameter int unsigned DEPTH = 8192,
    parameter int unsigned WIDTH = 512,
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

  // Macro table
  localparam int unsigned MACROS = 3;
  localparam int unsigned MACRO_DEPTH[MACROS] = '{256, 2048, 256};
  localparam int unsigned MACRO_WIDTH[MACROS] = '{256, 39, 32};
  localparam int unsigned MACRO_AREA[MACROS] = '{2752, 3354, 344};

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

  // Rows per copy, or copies per row where the tile has fewer rows than copies
  localparam int unsigned ROWS_PER_COPY = ROWS >= COPIES ? ROWS / COPIES : 1;
  localparam int unsigned COPIES_PER_ROW = ROWS >= COPIES ? 1 : COPIES / ROWS;

  function automatic logic [MAW-1:0] word_of(input logic [AW-1:0] addr);
    return MAW'(addr);
  endfunction

  // verilator lint_off UNUSEDSIGNAL
  function automatic logic [ROW_W-1:0] row_of(input logic [AW-1:0] addr);
    return ROWS > 1 ? ROW_W'(addr >> MAW) : '0;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  logic [ROW_W-1:0] read_row_r;
  logic [ROW_W-1:0] read_row;
  logic             read_any;
  logic [PAD_W-1:0] rdata_rows [ROW_SLOTS];

  // Read row
  always_comb begin
    read_any = 1'b0;
    read_row = '0;
    for (int k = 0; k < COPIES; k++) begin
      if (i_en[k] && !i_we[k]) begin
        read_any = 1'b1;
        read_row = row_of(i_addr[k]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (read_any) begin
      read_row_r <= read_row;
    end
  end

  assign o_rdata = rdata_rows[read_row_r][WIDTH-1:0];

  // Unused row slots keep the read mux a power of two wide
  for (genvar r = ROWS; r < ROW_SLOTS; r++) begin : g_no_row
    assign rdata_rows[r] = '0;
  end

  // Macro array
  for (genvar r = 0; r < ROWS; r++) begin : g_row
    localparam int unsigned FIRST_COPY = ROWS >= COPIES ? r / ROWS_PER_COPY : r * COPIES_PER_ROW;

    logic             row_en;
    logic             row_we;
    logic [  MAW-1:0] word_addr;
    logic [PAD_W-1:0] wdata_pad;

    always_comb begin
      row_en    = 1'b0;
      row_we    = i_we[FIRST_COPY];
      word_addr = word_of(i_addr[FIRST_COPY]);
      wdata_pad = PAD_W'(i_wdata[FIRST_COPY]);
      for (int k = FIRST_COPY; k < FIRST_COPY + COPIES_PER_ROW; k++) begin
        if (i_en[k] && row_of(i_addr[k]) == ROW_W'(r)) begin
          row_en    = 1'b1;
          row_we    = i_we[k];
          word_addr = word_of(i_addr[k]);
          wdata_pad = PAD_W'(i_wdata[k]);
        end
      end
    end

    for (genvar c = 0; c < COLS; c++) begin : g_col
      if (KIND == 0) begin : g_256x256
        fakeram7_256x256 u_macro (
            .clk    (i_clk),
            .ce_in  (row_en),
            .we_in  (row_we),
            .addr_in(word_addr),
            .wd_in  (wdata_pad[c*MW+:MW]),
            .rd_out (rdata_rows[r][c*MW+:MW])
        );
      end else if (KIND == 1) begin : g_2048x39
        fakeram7_2048x39 u_macro (
            .clk    (i_clk),
            .ce_in  (row_en),
            .we_in  (row_we),
            .addr_in(word_addr),
            .wd_in  (wdata_pad[c*MW+:MW]),
            .rd_out (rdata_rows[r][c*MW+:MW])
        );
      end else begin : g_256x32
        fakeram7_256x32 u_macro (
            .clk    (i_clk),
            .ce_in  (row_en),
            .we_in  (row_we),
            .addr_in(word_addr),
            .wd_in  (wdata_pad[c*MW+:MW]),
            .rd_out (rdata_rows[r][c*MW+:MW])
        );
      end
    end
  end

endmodule
