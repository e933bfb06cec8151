// Random reads and writes on one one-port RAM shape, checked against an array model
module tb_ram_1p_case #(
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

  logic             en;
  logic             we;
  logic [   AW-1:0] addr;
  logic [WIDTH-1:0] wdata;
  logic [WIDTH-1:0] rdata;

  crl_ram_1p #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ram (
      .i_clk  (i_clk),
      .i_en   (en),
      .i_we   (we),
      .i_addr (addr),
      .i_wdata(wdata),
      .o_rdata(rdata)
  );

  // Reference model
  logic        [WIDTH-1:0] model          [int unsigned];
  logic        [WIDTH-1:0] expected;
  logic                    expected_valid;
  int unsigned             checks;
  int unsigned             errors;

  always @(posedge i_clk) begin
    expected_valid <= 1'b0;
    if (en && !we && model.exists(addr)) begin
      expected <= model[addr];
      expected_valid <= 1'b1;
    end
    if (en && we) begin
      model[addr] = wdata;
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
    o_done = 1'b0;
    o_pass = 1'b0;
    checks = 0;
    errors = 0;
    en = 1'b0;
    we = 1'b0;
    addr = '0;
    wdata = '0;
    pool[0] = '0;
    pool[1] = AW'(DEPTH - 1);
    for (int unsigned index = 2; index < POOL; index++) begin
      pool[index] = AW'($urandom_range(DEPTH - 1, 0));
    end

    for (int unsigned op = 0; op < OPS; op++) begin
      @(negedge i_clk);
      if (expected_valid) begin
        checks++;
        if (rdata !== expected) begin
          errors++;
          if (errors <= 5) begin
            $display("1p %0dx%0d: read data %h, expected %h", DEPTH, WIDTH, rdata, expected);
          end
        end
      end
      en = $urandom_range(3, 0) != 0;
      we = $urandom_range(4, 0) < 2;
      addr = pool[$urandom_range(POOL-1, 0)];
      wdata = random_word();
    end
    @(negedge i_clk);
    en = 1'b0;

    // Macro shape
    if (mapped_rows != ROWS || mapped_cols != COLS || mapped_depth != MACRO_DEPTH ||
        mapped_width != MACRO_WIDTH) begin
      errors++;
      $display("1p %0dx%0d: mapped to %0d x %0d macros of %0dx%0d, expected %0d x %0d of %0dx%0d",
               DEPTH, WIDTH, mapped_rows, mapped_cols, mapped_depth, mapped_width, ROWS, COLS,
               MACRO_DEPTH, MACRO_WIDTH);
    end

    o_pass = errors == 0 && checks >= MIN_CHECKS;
    $display("1p %0dx%0d: %0d reads checked, %0d errors", DEPTH, WIDTH, checks, errors);
    o_done = 1'b1;
  end

endmodule
