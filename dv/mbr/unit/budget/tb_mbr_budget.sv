// Unit testbench of the regulator budgets against an integer model of the buckets
module tb_mbr_budget;
  import crl_mbr_pkg::*;

  localparam int PARTS = 16;
  localparam int ONE = 1 << FRAC_W;
  localparam int FLOOR = -2 * ONE;
  localparam int PORT_CAP = 4 * ONE;
  localparam int RATE_MAX = (1 << RATE_W) - 1;
  localparam int BURST_MAX = (1 << BURST_W) - 1;
  localparam int MAX_ERRORS_SHOWN = 20;

  logic clk = 1'b0;
  logic rst_n;

  always #5 clk = ~clk;

  // DUT pins
  rate_t  [PARTS-1:0] min_rate;
  rate_t  [PARTS-1:0] max_rate;
  burst_t [PARTS-1:0] burst;
  logic   [PARTS-1:0] hard_limit;
  rate_t              port_rate;
  logic               enable;
  logic   [PARTS-1:0] rd_grant;
  logic   [PARTS-1:0] wr_grant;
  logic   [PARTS-1:0] rd_eligible;
  logic   [PARTS-1:0] wr_eligible;
  class_e [PARTS-1:0] class_out;
  logic   [PARTS-1:0] rd_waiting;
  logic   [PARTS-1:0] wr_waiting;
  logic               rd_room;
  logic               rd_queued;
  logic               wr_queued;
  logic               wr_room;
  logic               rd_port_ok;
  logic               wr_port_ok;
  level_t [PARTS-1:0] min_level;
  level_t [PARTS-1:0] max_level;
  level_t             port_level;
  count_t [PARTS-1:0] rd_beats;
  count_t [PARTS-1:0] wr_beats;
  count_t [PARTS-1:0] throttled;
  logic   [PARTS-1:0] clear_rd_beats;
  logic   [PARTS-1:0] clear_wr_beats;
  logic   [PARTS-1:0] clear_throttled;

  crl_mbr_budget #(
      .PARTS(PARTS)
  ) dut (
      .i_clk              (clk),
      .i_rst_n            (rst_n),
      .i_min_rate         (min_rate),
      .i_max_rate         (max_rate),
      .i_burst            (burst),
      .i_hard_limit       (hard_limit),
      .i_port_rate        (port_rate),
      .i_enable           (enable),
      .i_rd_grant         (rd_grant),
      .i_wr_grant         (wr_grant),
      .i_rd_eligible      (rd_eligible),
      .i_wr_eligible      (wr_eligible),
      .o_class            (class_out),
      .i_rd_waiting       (rd_waiting),
      .i_wr_waiting       (wr_waiting),
      .i_rd_room          (rd_room),
      .i_wr_room          (wr_room),
      .i_rd_class_0_queued(rd_queued),
      .i_wr_class_0_queued(wr_queued),
      .o_rd_port_ok       (rd_port_ok),
      .o_wr_port_ok       (wr_port_ok),
      .o_min_level        (min_level),
      .o_max_level        (max_level),
      .o_port_level       (port_level),
      .o_rd_beats         (rd_beats),
      .o_wr_beats         (wr_beats),
      .o_throttled        (throttled),
      .i_clear_rd_beats   (clear_rd_beats),
      .i_clear_wr_beats   (clear_wr_beats),
      .i_clear_throttled  (clear_throttled)
  );

  // Model state, levels in 1/4096 beat
  int m_min[PARTS];
  int m_max[PARTS];
  int m_port;
  longint unsigned m_rd_beats[PARTS];
  longint unsigned m_wr_beats[PARTS];
  longint unsigned m_throttled[PARTS];

  int errors;
  int passed;
  int failed;
  longint checked_cycles;
  longint cross_holds;
  int held_by_kind[4];

  function automatic int bucket_next(int level, int rate, int cap, int charge);
    int next;
    next = level + rate - charge * ONE;
    if (next < FLOOR) next = FLOOR;
    if (next > cap) next = cap;
    return next;
  endfunction

  // Class as the model sees it, in the encoding of the package
  function automatic int model_class(int part);
    if (!enable) return 1;
    if (hard_limit[part] && m_max[part] < 0) return 3;
    if (m_min[part] >= 0) return 0;
    if (m_max[part] >= 0) return 1;
    return 2;
  endfunction

  // A class 0 head held only by a full output queue stops classes 1 and 2 on the other channel
  function automatic bit class_0_stalled(bit room, logic [PARTS-1:0] waiting);
    if (room) return 0;
    for (int p = 0; p < PARTS; p++) if (waiting[p] && model_class(p) == 0) return 1;
    return 0;
  endfunction

  // The hold takes effect in the cycle after the stall
  bit m_rd_hold;
  bit m_wr_hold;
  bit next_rd_hold;
  bit next_wr_hold;

  function automatic bit model_port_ok(bit write);
    if (!enable) return 1;
    if (m_port < 0) return 0;
    return write ? !(m_wr_hold || rd_queued) : !(m_rd_hold || wr_queued);
  endfunction

  function automatic bit may_issue(int part, bit write);
    int c;
    c = model_class(part);
    return c == 0 || (c != 3 && model_port_ok(write));
  endfunction

  task automatic error(string text);
    errors++;
    if (errors <= MAX_ERRORS_SHOWN) $display("ERROR at %0t: %s", $time, text);
  endtask

  // Check every cycle before the edge, then step the model
  always @(posedge clk) begin
    if (!rst_n) begin
      for (int p = 0; p < PARTS; p++) begin
        m_min[p] = 64 * ONE;
        m_max[p] = 64 * ONE;
        m_rd_beats[p] = 0;
        m_wr_beats[p] = 0;
        m_throttled[p] = 0;
      end
      m_port = PORT_CAP;
      m_rd_hold = 0;
      m_wr_hold = 0;
    end else begin
      checked_cycles++;
      if (int'(port_level) != m_port) begin
        error($sformatf("port level %0d, expected %0d", int'(port_level), m_port));
      end
      if (rd_port_ok !== model_port_ok(0)) error($sformatf("read port_ok %0b", rd_port_ok));
      if (wr_port_ok !== model_port_ok(1)) error($sformatf("write port_ok %0b", wr_port_ok));
      if (enable && m_port >= 0 && (rd_port_ok != wr_port_ok)) cross_holds++;
      for (int p = 0; p < PARTS; p++) begin
        if (int'(min_level[p]) != m_min[p]) begin
          error($sformatf(
                "partition %0d min level %0d, expected %0d", p, int'(min_level[p]), m_min[p]));
        end
        if (int'(max_level[p]) != m_max[p]) begin
          error($sformatf(
                "partition %0d max level %0d, expected %0d", p, int'(max_level[p]), m_max[p]));
        end
        if (int'(class_out[p]) != model_class(p)) begin
          error($sformatf(
                "partition %0d class %0d, expected %0d", p, int'(class_out[p]), model_class(p)));
        end
        if (rd_beats[p] !== 32'(m_rd_beats[p]) || wr_beats[p] !== 32'(m_wr_beats[p]) ||
            throttled[p] !== 32'(m_throttled[p])) begin
          error($sformatf(
                "partition %0d counters %0d %0d %0d, expected %0d %0d %0d",
                p,
                rd_beats[p],
                wr_beats[p],
                throttled[p],
                32'(m_rd_beats[p]),
                32'(m_wr_beats[p]),
                32'(m_throttled[p])
                ));
        end
      end

      next_rd_hold = class_0_stalled(wr_room, wr_waiting);
      next_wr_hold = class_0_stalled(rd_room, rd_waiting);
      for (int p = 0; p < PARTS; p++) begin
        int charge;
        bit held;
        charge = int'(rd_grant[p]) + int'(wr_grant[p]);
        held = (rd_eligible[p] &&
                (model_class(p) == 3 || (model_class(p) != 0 && !model_port_ok(0)))) ||
            (wr_eligible[p] && (model_class(p) == 3 || (model_class(p) != 0 && !model_port_ok(1))));
        m_rd_beats[p] = clear_rd_beats[p] ? 0 : m_rd_beats[p] + longint'(rd_grant[p]);
        m_wr_beats[p] = clear_wr_beats[p] ? 0 : m_wr_beats[p] + longint'(wr_grant[p]);
        m_throttled[p] = clear_throttled[p] ? 0 : m_throttled[p] + longint'(held);
        if (held) held_by_kind[model_class(p)]++;
        m_min[p] = bucket_next(m_min[p], int'(min_rate[p]), int'(burst[p]) * ONE, charge);
        m_max[p] = bucket_next(m_max[p], int'(max_rate[p]), int'(burst[p]) * ONE, charge);
      end
      m_port = bucket_next(m_port, int'(port_rate), PORT_CAP,
                           int'(rd_grant != '0) + int'(wr_grant != '0));
      m_rd_hold = next_rd_hold;
      m_wr_hold = next_wr_hold;
    end
  end

  // Stimulus
  task automatic idle_inputs();
    rd_grant = '0;
    wr_grant = '0;
    rd_eligible = '0;
    wr_eligible = '0;
    rd_waiting = '0;
    wr_waiting = '0;
    rd_room = 1'b1;
    wr_room = 1'b1;
    rd_queued = 1'b0;
    wr_queued = 1'b0;
    clear_rd_beats = '0;
    clear_wr_beats = '0;
    clear_throttled = '0;
  endtask

  task automatic default_config();
    for (int p = 0; p < PARTS; p++) begin
      min_rate[p] = MIN_RATE_RESET;
      max_rate[p] = MAX_RATE_RESET;
      burst[p] = BURST_RESET;
    end
    hard_limit = '0;
    port_rate = PORT_RATE_RESET;
    enable = 1'b1;
  endtask

  // Called at a falling edge, so nothing of the previous test is held into the reset
  task automatic apply_reset(int cycles);
    rst_n = 1'b0;
    idle_inputs();
    default_config();
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
  endtask

  function automatic rate_t random_rate();
    unique case ($urandom_range(
        0, 5
    ))
      0: return '0;
      1: return rate_t'(RATE_MAX);
      2: return rate_t'($urandom_range(0, ONE / 4));
      3: return rate_t'($urandom_range(ONE / 4, ONE));
      default: return rate_t'($urandom_range(0, RATE_MAX));
    endcase
  endfunction

  function automatic burst_t random_burst();
    unique case ($urandom_range(
        0, 5
    ))
      0: return burst_t'(1);
      1: return burst_t'(BURST_MAX);
      2: return burst_t'($urandom_range(1, 4));
      3: return BURST_RESET;
      default: return burst_t'($urandom_range(1, BURST_MAX));
    endcase
  endfunction

  // One grant per channel, only to a partition that may issue, and every grant eligible
  task automatic random_cycle(int grant_percent, int eligible_percent);
    int rd_candidates[$];
    int wr_candidates[$];
    idle_inputs();
    rd_room   = $urandom_range(0, 99) < 80;
    wr_room   = $urandom_range(0, 99) < 80;
    rd_queued = $urandom_range(0, 99) < 15;
    wr_queued = $urandom_range(0, 99) < 15;
    for (int p = 0; p < PARTS; p++) begin
      rd_waiting[p] = $urandom_range(0, 99) < eligible_percent;
      wr_waiting[p] = $urandom_range(0, 99) < eligible_percent;
    end
    for (int p = 0; p < PARTS; p++) begin
      if (rd_room && may_issue(p, 0)) rd_candidates.push_back(p);
      if (wr_room && may_issue(p, 1)) wr_candidates.push_back(p);
    end
    if (rd_candidates.size() != 0 && $urandom_range(0, 99) < grant_percent) begin
      int pick;
      pick = rd_candidates[$urandom_range(0, rd_candidates.size()-1)];
      rd_grant[pick] = 1'b1;
      rd_waiting[pick] = 1'b1;
    end
    if (wr_candidates.size() != 0 && $urandom_range(0, 99) < grant_percent) begin
      int pick;
      pick = wr_candidates[$urandom_range(0, wr_candidates.size()-1)];
      wr_grant[pick] = 1'b1;
      wr_waiting[pick] = 1'b1;
    end
    rd_eligible = rd_room ? rd_waiting : '0;
    wr_eligible = wr_room ? wr_waiting : '0;
    if ($urandom_range(0, 99) < 2) begin
      unique case ($urandom_range(
          0, 2
      ))
        0: clear_rd_beats[$urandom_range(0, PARTS-1)] = 1'b1;
        1: clear_wr_beats[$urandom_range(0, PARTS-1)] = 1'b1;
        default: clear_throttled[$urandom_range(0, PARTS-1)] = 1'b1;
      endcase
    end
  endtask

  task automatic finish_test(string name, int errors_before);
    if (errors == errors_before) begin
      passed++;
      $display("PASS %s", name);
    end else begin
      failed++;
      $display("FAIL %s (%0d errors)", name, errors - errors_before);
    end
  endtask

  // Tests
  task automatic test_reset_values();
    int errors_at_start;
    errors_at_start = errors;
    apply_reset(3);
    @(negedge clk);
    for (int p = 0; p < PARTS; p++) begin
      if (int'(min_level[p]) != 64 * ONE || int'(max_level[p]) != 64 * ONE) begin
        error($sformatf("partition %0d not full after reset", p));
      end
      if (class_out[p] != CLASS_0) error($sformatf("partition %0d not class 0 after reset", p));
    end
    if (int'(port_level) != PORT_CAP) error("port bucket not full after reset");
    finish_test("reset_values", errors_at_start);
  endtask

  // The largest BURST and rate over a long idle time: the level stops at 4095 beats
  task automatic test_full_burst();
    int errors_at_start;
    errors_at_start = errors;
    apply_reset(2);
    for (int p = 0; p < PARTS; p++) begin
      min_rate[p] = rate_t'(RATE_MAX);
      max_rate[p] = rate_t'(RATE_MAX);
      burst[p] = burst_t'(BURST_MAX);
    end
    port_rate = rate_t'(RATE_MAX);
    repeat (1100) @(negedge clk);
    for (int p = 0; p < PARTS; p++) begin
      if (int'(min_level[p]) != BURST_MAX * ONE || int'(max_level[p]) != BURST_MAX * ONE) begin
        error($sformatf("partition %0d at %0d after a long idle time", p, int'(min_level[p])));
      end
      if (class_out[p] != CLASS_0) error($sformatf("partition %0d lost class 0", p));
    end

    // Full charge at the cap, then a cut to the smallest BURST
    rd_grant[5] = 1'b1;
    wr_grant[5] = 1'b1;
    @(negedge clk);
    idle_inputs();
    burst[5] = burst_t'(1);
    @(negedge clk);
    if (int'(min_level[5]) != ONE) error("level not cut to a BURST of one beat");
    repeat (4) @(negedge clk);
    finish_test("full_burst", errors_at_start);
  endtask

  // No refill: a partition drains to the floor, through classes 0, 1 and 2, and a hard limit
  // stops it
  task automatic test_drain();
    int errors_at_start;
    errors_at_start = errors;
    apply_reset(2);
    burst[2] = burst_t'(4);
    min_rate[2] = '0;
    max_rate[2] = rate_t'(ONE / 2);
    port_rate = rate_t'(RATE_MAX);
    repeat (2) @(negedge clk);
    for (int i = 0; i < 12; i++) begin
      idle_inputs();
      rd_grant[2] = 1'b1;
      wr_grant[2] = 1'b1;
      rd_eligible[2] = 1'b1;
      wr_eligible[2] = 1'b1;
      @(negedge clk);
    end
    idle_inputs();
    if (int'(min_level[2]) != FLOOR) error("min bucket not at the floor");
    if (class_out[2] != CLASS_2) error("drained partition not class 2");
    hard_limit[2]  = 1'b1;
    rd_eligible[2] = 1'b1;
    #1;
    if (class_out[2] != CLASS_NONE) error("hard limit did not stop the partition");
    @(negedge clk);
    enable = 1'b0;
    #1;
    if (class_out[2] != CLASS_1 || !rd_port_ok || !wr_port_ok)
      error("disabled regulation not class 1");
    repeat (8) @(negedge clk);
    enable = 1'b1;
    repeat (8) @(negedge clk);
    finish_test("drain", errors_at_start);
  endtask

  // The port bucket below zero holds back classes 1 and 2, which counts as throttled
  task automatic test_port_throttle();
    int errors_at_start;
    errors_at_start = errors;
    apply_reset(2);
    port_rate = rate_t'(ONE / 4);
    for (int p = 0; p < PARTS; p++) begin
      min_rate[p] = '0;
      max_rate[p] = p % 2 == 0 ? rate_t'(ONE / 2) : '0;
      burst[p] = burst_t'(2);
      hard_limit[p] = p % 4 == 1;
    end
    held_by_kind = '{default: 0};
    repeat (2) @(negedge clk);
    for (int i = 0; i < 400; i++) begin
      random_cycle(90, 60);
      @(negedge clk);
    end
    for (int p = 0; p < PARTS; p++) begin
      if (m_throttled[p] == 0) error($sformatf("partition %0d never throttled", p));
    end
    for (int c = 1; c < 4; c++) begin
      if (held_by_kind[c] == 0) error($sformatf("no partition of class %0d held back", c));
    end
    finish_test("port_throttle", errors_at_start);
  endtask

  // Clears in the cycle of a count
  task automatic test_clears();
    int errors_at_start;
    errors_at_start = errors;
    apply_reset(2);
    for (int i = 0; i < 10; i++) begin
      idle_inputs();
      rd_grant[7] = 1'b1;
      wr_grant[7] = 1'b1;
      @(negedge clk);
    end
    idle_inputs();
    rd_grant[7] = 1'b1;
    wr_grant[7] = 1'b1;
    clear_rd_beats[7] = 1'b1;
    clear_wr_beats[7] = 1'b1;
    @(negedge clk);
    idle_inputs();
    if (rd_beats[7] != 0 || wr_beats[7] != 0) error("count won over a clear");
    @(negedge clk);
    finish_test("clears", errors_at_start);
  endtask

  // Random settings, grants and clears
  task automatic test_random(int rounds);
    int errors_at_start;
    errors_at_start = errors;
    apply_reset(2);
    for (int round = 0; round < rounds; round++) begin
      int grant_percent;
      grant_percent = $urandom_range(0, 100);
      for (int p = 0; p < PARTS; p++) begin
        if ($urandom_range(0, 3) == 0) min_rate[p] = random_rate();
        if ($urandom_range(0, 3) == 0) max_rate[p] = random_rate();
        if ($urandom_range(0, 3) == 0) burst[p] = random_burst();
        if ($urandom_range(0, 7) == 0) hard_limit[p] = !hard_limit[p];
      end
      if ($urandom_range(0, 3) == 0) port_rate = random_rate();
      if ($urandom_range(0, 9) == 0) enable = !enable;
      repeat ($urandom_range(
          20, 300
      )) begin
        random_cycle(grant_percent, $urandom_range(0, 100));
        @(negedge clk);
      end
    end
    idle_inputs();
    if (cross_holds == 0) error("no cycle held classes 1 and 2 on one channel only");
    finish_test("random", errors_at_start);
  endtask

  initial begin
    int rounds;
    errors = 0;
    passed = 0;
    failed = 0;
    checked_cycles = 0;
    cross_holds = 0;
    rst_n = 1'b0;
    idle_inputs();
    default_config();
    if (!$value$plusargs("rounds=%d", rounds)) rounds = 60;

    test_reset_values();
    test_full_burst();
    test_drain();
    test_port_throttle();
    test_clears();
    test_random(rounds);

    $display("checked %0d cycles", checked_cycles);
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
