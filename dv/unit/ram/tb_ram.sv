// RAM wrapper testbench, run once on the flop model and once on the macro mapping
module tb_ram;

  // Shapes of the slice's RAMs at both sizes, with the macro tiling we expect for each.
  // A zero row count marks an array that stays in flops.
  localparam int unsigned CASES_1P = 5;
  localparam int unsigned SHAPE_1P[CASES_1P][6] = '{
      '{8192, 512, 32, 2, 256, 256},
      '{2048, 55, 1, 2, 2048, 39},
      '{1024, 512, 4, 2, 256, 256},
      '{256, 55, 1, 2, 256, 32},
      '{64, 32, 0, 0, 0, 0}
  };
  localparam int unsigned CASES_1R1W = 9;
  localparam int unsigned SHAPE_1R1W[CASES_1R1W][6] = '{
      '{2048, 64, 16, 1, 128, 64},
      '{128, 512, 1, 8, 128, 64},
      '{32, 576, 1, 13, 32, 46},
      '{48, 512, 1, 8, 64, 64},
      '{16, 512, 1, 12, 32, 46},
      '{2048, 24, 16, 1, 128, 64},
      '{256, 64, 2, 1, 128, 64},
      '{16, 576, 1, 13, 32, 46},
      '{16, 32, 0, 0, 0, 0}
  };
  localparam int unsigned CASES = CASES_1P + CASES_1R1W;

  logic             clk;
  logic [CASES-1:0] done;
  logic [CASES-1:0] pass;

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  for (genvar index = 0; index < CASES_1P; index++) begin : g_1p
    tb_ram_1p_case #(
        .DEPTH      (SHAPE_1P[index][0]),
        .WIDTH      (SHAPE_1P[index][1]),
        .ROWS       (SHAPE_1P[index][2]),
        .COLS       (SHAPE_1P[index][3]),
        .MACRO_DEPTH(SHAPE_1P[index][4]),
        .MACRO_WIDTH(SHAPE_1P[index][5])
    ) u_case (
        .i_clk (clk),
        .o_done(done[index]),
        .o_pass(pass[index])
    );
  end

  for (genvar index = 0; index < CASES_1R1W; index++) begin : g_1r1w
    tb_ram_1r1w_case #(
        .DEPTH      (SHAPE_1R1W[index][0]),
        .WIDTH      (SHAPE_1R1W[index][1]),
        .ROWS       (SHAPE_1R1W[index][2]),
        .COLS       (SHAPE_1R1W[index][3]),
        .MACRO_DEPTH(SHAPE_1R1W[index][4]),
        .MACRO_WIDTH(SHAPE_1R1W[index][5])
    ) u_case (
        .i_clk (clk),
        .o_done(done[CASES_1P+index]),
        .o_pass(pass[CASES_1P+index])
    );
  end

  // Summary
  initial begin
    int unsigned passed;
    wait (&done === 1'b1);
    passed = $countones(pass);
    $display("%0d passed, %0d failed", passed, CASES - passed);
    if (passed != CASES) begin
      $error("RAM wrapper check failed");
    end
    $finish;
  end

  initial begin
    #200000;
    $display("0 passed, %0d failed", CASES);
    $fatal(1, "time-out");
  end

endmodule
