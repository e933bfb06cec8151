// Random reads and masked writes on one 1R1W RAM shape, checked against an array model
module tb_ram_1r1w_case #(
    parameter int unsigned DEPTH = 64,
    parameter int unsigned WIDTH = 32,
    parameter int unsigned ROWS = 0,
    parameter int unsigned COLS = 0,
    parameter int unsigned MACRO_DEPTH = 0,
    parameter int unsigned MACRO_WIDTH = 0,
    parameter int unsigned OPS = 3000,
    localparam int unsigned AW = $clog2(DEPTH)
) (
    input  logic i_clk,
    output logic o_done,
    output logic o_pass
);

  localparam int unsigned POOL = 24;
  localparam int unsigned MIN_CHECKS = OPS / 8;

  logic             rd_en;
  logic [   AW-1:0] rd_addr;
  logic [WIDTH-1:0] rd_data;
  logic             wr_en;
  logic [   AW-1:0] wr_addr;
  logic [WIDTH-1:0] wr_data;
  logic [WIDTH-1:0] wr_mask;

  crl_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ram (
      .i_clk    (i_clk),
      .i_rd_en  (rd_en),
      .i_rd_addr(rd_addr),
      .o_rd_data(rd_data),
      .i_wr_en  (wr_en),
      .i_wr_addr(wr_addr),
      .i_wr_data(wr_data),
      .i_wr_mask(wr_mask)
  );

  // Reference model, with the bits that have been written
  logic        [WIDTH-1:0] model          [int unsigned];
  logic        [WIDTH-1:0] known          [int unsigned];
  logic        [WIDTH-1:0] expected;
  logic        [WIDTH-1:0] expected_known;
  logic                    expected_valid;
  int unsigned             checks;
  int unsigned             errors;

  always @(posedge i_clk) begin
    expected_valid <= 1'b0;
    if (rd_en && !(wr_en && wr_addr == rd_addr) && known.exists(rd_addr)) begin
      expected <= model[rd_addr];
      expected_known <= known[rd_addr];
      expected_valid <= 1'b1;
    end
    if (wr_en) begin
      if (!known.exists(wr_addr)) begin
        model[wr_addr] = '0;
        known[wr_addr] = '0;
      end
      model[wr_addr] = (model[wr_addr] & ~wr_mask) | (wr_data & wr_mask);
      known[wr_addr] = known[wr_addr] | wr_mask;
    end
  end

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word;
    for (int unsigned bit_index = 0; bit_index < WIDTH; bit_index += 32) begin
      word = (word << 32) | WIDTH'($urandom());
    end
    return word;
  endfunction

  // Tiling that synthesis will build, or zero where the array stays in flops
  int unsigned mapped_rows;
  int unsigned mapped_cols;
  int unsigned mapped_depth;
  int unsigned mapped_width;

`ifdef CRL_USE_MACROS
  if (ROWS != 0) begin : g_shape
    assign mapped_rows  = u_ram.g_macros.u_tile.ROWS;
    assign mapped_cols  = u_ram.g_macros.u_tile.COLS;
    assign mapped_depth = u_ram.g_macros.u_tile.MD;
    assign mapped_width = u_ram.g_macros.u_tile.MW;
  end else begin : g_no_shape
    assign mapped_rows  = 0;
    assign mapped_cols  = 0;
    assign mapped_depth = 0;
    assign mapped_width = 0;
  end
`else
  assign mapped_rows  = ROWS;
  assign mapped_cols  = COLS;
  assign mapped_depth = MACRO_DEPTH;
  assign mapped_width = MACRO_WIDTH;
`endif

  // Stimulus and check
  initial begin
    logic [AW-1:0] pool[POOL];
    o_done  = 1'b0;
    o_pass  = 1'b0;
    checks  = 0;
    errors  = 0;
    rd_en   = 1'b0;
    rd_addr = '0;
    wr_en   = 1'b0;
    wr_addr = '0;
    wr_data = '0;
    wr_mask = '0;
    pool[0] = '0;
    pool[1] = AW'(DEPTH - 1);
    for (int unsigned index = 2; index < POOL; index++) begin
      pool[index] = AW'($urandom_range(DEPTH - 1, 0));
    end

    for (int unsigned op = 0; op < OPS; op++) begin
      @(negedge i_clk);
      if (expected_valid) begin
        checks++;
        if (((rd_data ^ expected) & expected_known) !== '0) begin
          errors++;
          if (errors <= 5) begin
            $display("1r1w %0dx%0d: read data %h, expected %h under %h", DEPTH, WIDTH, rd_data,
                     expected, expected_known);
          end
        end
      end
      rd_en   = $urandom_range(3, 0) != 0;
      rd_addr = pool[$urandom_range(POOL-1, 0)];
      wr_en   = $urandom_range(1, 0) != 0;
      wr_addr = pool[$urandom_range(POOL-1, 0)];
      wr_data = random_word();
      // Full, random and single-bit masks
      case ($urandom_range(
          2, 0
      ))
        0: wr_mask = '1;
        1: wr_mask = random_word();
        default: wr_mask = WIDTH'(1) << $urandom_range(WIDTH - 1, 0);
      endcase
    end
    @(negedge i_clk);
    rd_en = 1'b0;
    wr_en = 1'b0;

    // Macro shape
    if (mapped_rows != ROWS || mapped_cols != COLS || mapped_depth != MACRO_DEPTH ||
        mapped_width != MACRO_WIDTH) begin
      errors++;
      $display("1r1w %0dx%0d: mapped to %0d x %0d macros of %0dx%0d, expected %0d x %0d of %0dx%0d",
               DEPTH, WIDTH, mapped_rows, mapped_cols, mapped_depth, mapped_width, ROWS, COLS,
               MACRO_DEPTH, MACRO_WIDTH);
    end

    o_pass = errors == 0 && checks >= MIN_CHECKS;
    $display("1r1w %0dx%0d: %0d reads checked, %0d errors", DEPTH, WIDTH, checks, errors);
    o_done = 1'b1;
  end

endmodule
