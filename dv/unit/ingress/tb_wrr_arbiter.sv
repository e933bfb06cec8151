// Issue order of the partition arbiter against the weighted round-robin rule
module tb_wrr_arbiter;

  localparam int PARTS = 16;
  localparam int WEIGHT_W = 4;
  localparam int RANDOM_CYCLES = 20000;
  localparam int REPORT_LIMIT = 10;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic [PARTS-1:0] request = '0;
  logic [PARTS-1:0][WEIGHT_W-1:0] weight = '0;
  logic advance = 1'b0;
  logic [PARTS-1:0] grant;

  crl_wrr_arbiter #(
      .REQUESTERS(PARTS),
      .WEIGHT_W  (WEIGHT_W)
  ) dut (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .i_request(request),
      .i_weight (weight),
      .i_advance(advance),
      .o_grant  (grant)
  );

  always #5 clk = ~clk;

  // Reference model
  int holder;
  int issued;
  int cycle;
  int errors;
  int checks;

  function automatic int turn_length(input int part);
    return (weight[part] == 0) ? 1 : int'(weight[part]);
  endfunction

  function automatic int model_grant();
    if (request[holder] && issued < turn_length(holder)) return holder;
    for (int step = 1; step <= PARTS; step++) begin
      int part = (holder + step) % PARTS;
      if (request[part]) return part;
    end
    return -1;
  endfunction

  function automatic void model_issue(input int part);
    if (part == holder && issued < turn_length(holder)) begin
      issued++;
    end else begin
      holder = part;
      issued = 1;
    end
  endfunction

  function automatic void model_reset();
    holder = 0;
    issued = 0;
  endfunction

  // One cycle: compare the grant of an issuing cycle, then step the model
  task automatic step(input int expected = -1);
    int part;
    #1;
    if (advance && request != '0) begin
      part = model_grant();
      if (expected >= 0 && part != expected) begin
        $display("error at cycle %0d: the model grants %0d where the example gives %0d", cycle,
                 part, expected);
        errors++;
      end
      checks++;
      if (grant != (PARTS'(1) << part)) begin
        errors++;
        if (errors <= REPORT_LIMIT)
          $display("error at cycle %0d: requests %h, grant %h, expected partition %0d", cycle,
                   request, grant, part);
      end
      model_issue(part);
    end
    @(posedge clk);
    #1;
    cycle++;
  endtask

  task automatic reset_dut();
    rst_n = 1'b0;
    request = '0;
    advance = 1'b0;
    repeat (3) @(posedge clk);
    #1;
    rst_n = 1'b1;
    model_reset();
  endtask

  // Example of the ingress document, from reset: weights 3, 1, 0 and 2, all four busy
  task automatic test_example();
    int pattern[7] = '{0, 0, 0, 1, 2, 3, 3};
    weight = '0;
    weight[0] = 4'd3;
    weight[1] = 4'd1;
    weight[2] = 4'd0;
    weight[3] = 4'd2;
    reset_dut();
    request = PARTS'(4'b1111);
    advance = 1'b1;
    for (int round = 0; round < 4; round++) begin
      foreach (pattern[i]) step(pattern[i]);
    end
  endtask

  // Random requests, issues and weights, with a reset now and then
  task automatic test_random();
    for (int p = 0; p < PARTS; p++) weight[p] = WEIGHT_W'($urandom_range(4));
    reset_dut();
    for (int i = 0; i < RANDOM_CYCLES; i++) begin
      if ($urandom_range(2999) == 0) begin
        reset_dut();
      end
      if ($urandom_range(3) == 0) begin
        request = PARTS'($urandom()) & PARTS'($urandom());
      end else if ($urandom_range(7) == 0) begin
        request = PARTS'(1) << $urandom_range(PARTS - 1);
      end
      advance = $urandom_range(99) < 70;
      step();
    end
  endtask

  initial begin
    errors = 0;
    checks = 0;
    cycle = 0;
    test_example();
    test_random();
    if (errors != 0 || checks == 0) begin
      $display("FAIL wrr_arbiter (%0d of %0d checks)", errors, checks);
      $fatal(1);
    end
    $display("PASS wrr_arbiter (%0d checks)", checks);
    $finish;
  end

endmodule
