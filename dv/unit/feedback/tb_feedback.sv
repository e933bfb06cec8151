// Unit testbench of the prefetch feedback unit
module tb_feedback;
  import crl_pkg::*;

  localparam int EVALUATION_CYCLES = 20;
  localparam int COUNT_MAX = (1 << FEEDBACK_COUNT_W) - 1;
  localparam int MAX_ERRORS_SHOWN = 20;
  localparam int POOL = 8;

  logic clk = 1'b0;
  logic rst_n;

  always #5 clk = ~clk;

  // DUT pins
  feedback_config_t                     cfg;
  logic                                 event_valid;
  feedback_event_t                      event_in;
  logic                                 throttle_valid;
  logic             [CORES*LEVEL_W-1:0] throttle_level;
  feedback_status_t                     status         [CORES];
  logic                                 off_valid;
  logic             [CORES*LEVEL_W-1:0] off_level;
  feedback_status_t                     off_status     [CORES];

  crl_feedback #(
      .FEEDBACK_EN(1'b1)
  ) dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_config        (cfg),
      .i_event_valid   (event_valid),
      .i_event         (event_in),
      .o_throttle_valid(throttle_valid),
      .o_throttle_level(throttle_level),
      .o_status        (status)
  );

  crl_feedback #(
      .FEEDBACK_EN(1'b0)
  ) dut_off (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_config        (cfg),
      .i_event_valid   (event_valid),
      .i_event         (event_in),
      .o_throttle_valid(off_valid),
      .o_throttle_level(off_level),
      .o_status        (off_status)
  );

  // Reference model
  longint now;
  longint m_timer;
  longint m_free_at;
  int m_fills[CORES];
  int m_used[CORES];
  int m_late[CORES];
  int m_pollution[CORES];
  int m_last_fills[CORES];
  int m_last_used[CORES];
  int m_last_late[CORES];
  int m_last_pollution[CORES];
  bit m_filter[CORES][256];
  int m_level[CORES];
  int m_sent[CORES];
  longint m_strobe_at;
  int m_ends;
  int m_rises;
  int m_falls;
  int m_drops;
  int m_holds;

  int errors;
  int off_errors;
  int passed;
  int failed;

  function automatic int hash_a(longint line);
    int h = 0;
    while (line != 0) begin
      h ^= int'(line & 'hff);
      line = line >> 8;
    end
    return h;
  endfunction

  function automatic int hash_b(longint line);
    int h = 0;
    while (line != 0) begin
      h ^= int'(line & 'h1ff);
      line = line >> 9;
    end
    return (h & 'hff) ^ (h >> 8);
  endfunction

  function automatic int bump(int count);
    return count < COUNT_MAX ? count + 1 : count;
  endfunction

  function automatic void model_reset();
    m_timer = 0;
    m_free_at = 0;
    m_strobe_at = -1;
    for (int c = 0; c < CORES; c++) begin
      m_fills[c] = 0;
      m_used[c] = 0;
      m_late[c] = 0;
      m_pollution[c] = 0;
      m_last_fills[c] = 0;
      m_last_used[c] = 0;
      m_last_late[c] = 0;
      m_last_pollution[c] = 0;
      m_level[c] = 7;
      m_sent[c] = 7;
      for (int b = 0; b < 256; b++) m_filter[c][b] = 1'b0;
    end
  endfunction

  // Level rule for one core, on the counts of the interval just ended
  function automatic int next_level(int core);
    longint fills = m_last_fills[core];
    longint used = m_last_used[core];
    longint late = m_last_late[core];
    longint pollution = m_last_pollution[core];
    int level = m_level[core];
    if (fills == 0) begin
      m_holds++;
      return level;
    end
    if (used * 100 < fills * cfg.accuracy_low) begin
      if (int'(cfg.min_level) != level) m_drops++;
      return int'(cfg.min_level);
    end
    if (used * 100 >= fills * cfg.accuracy_high && late * 100 >= used * cfg.late_high) begin
      if (level < 7) m_rises++;
      return level < 7 ? level + 1 : level;
    end
    if (pollution * 100 >= fills * cfg.pollution_high) begin
      if (level > int'(cfg.min_level)) m_falls++;
      return level > int'(cfg.min_level) ? level - 1 : level;
    end
    m_holds++;
    return level;
  endfunction

  function automatic void model_clear_interval();
    for (int c = 0; c < CORES; c++) begin
      m_fills[c] = 0;
      m_used[c] = 0;
      m_late[c] = 0;
      m_pollution[c] = 0;
      for (int b = 0; b < 256; b++) m_filter[c][b] = 1'b0;
    end
  endfunction

  // One clock edge, with the inputs seen at that edge
  always @(posedge clk) begin
    if (!rst_n) begin
      model_reset();
    end else begin
      bit enabled;
      bit last_cycle;
      bit polluted;
      int core;
      enabled = cfg.interval != 0;
      last_cycle = enabled && now >= m_free_at && m_timer >= longint'(cfg.interval);
      core = int'(event_in.core);
      polluted = event_valid && event_in.demand_miss && !last_cycle && m_filter[core][
          hash_a(longint'(event_in.line))] && m_filter[core][hash_b(longint'(event_in.line))];

      if (last_cycle) begin
        m_ends++;
        for (int c = 0; c < CORES; c++) begin
          m_last_fills[c] = m_fills[c];
          m_last_used[c] = m_used[c];
          m_last_late[c] = m_late[c];
          m_last_pollution[c] = m_pollution[c];
        end
        for (int c = 0; c < CORES; c++) m_level[c] = next_level(c);
        m_strobe_at = now + EVALUATION_CYCLES;
        m_free_at   = now + EVALUATION_CYCLES;
        model_clear_interval();
      end
      if (!enabled) model_clear_interval();

      if (enabled && event_valid) begin
        if (event_in.prefetch_alloc) begin
          m_fills[core] = bump(m_fills[core]);
          if (event_in.victim_valid) begin
            m_filter[core][hash_a(longint'(event_in.victim_line))] = 1'b1;
            m_filter[core][hash_b(longint'(event_in.victim_line))] = 1'b1;
          end
        end
        if (polluted) m_pollution[core] = bump(m_pollution[core]);
        if (event_in.used) m_used[event_in.used_core] = bump(m_used[event_in.used_core]);
        if (event_in.late) m_late[event_in.late_core] = bump(m_late[event_in.late_core]);
      end

      if (!enabled) m_timer = 0;
      else if (last_cycle) m_timer = 1;
      else m_timer++;
    end
    now++;
  end

  // Compare after every edge
  function automatic void error(string text);
    errors++;
    if (errors <= MAX_ERRORS_SHOWN) $display("ERROR at %0t: %s", $time, text);
  endfunction

  always @(negedge clk) begin
    if (rst_n) begin
      bit strobe_due;
      strobe_due = now == m_strobe_at;
      if (throttle_valid != strobe_due) begin
        error($sformatf("throttle strobe %0b, model expects %0b", throttle_valid, strobe_due));
      end
      if (strobe_due) begin
        for (int c = 0; c < CORES; c++) m_sent[c] = m_level[c];
      end
      for (int c = 0; c < CORES; c++) begin
        if (int'(throttle_level[c*LEVEL_W+:LEVEL_W]) != m_sent[c]) begin
          error($sformatf(
                "core %0d level %0d, model %0d", c, throttle_level[c*LEVEL_W+:LEVEL_W], m_sent[c]));
        end
        if (int'(status[c].level) != m_sent[c]) begin
          error($sformatf("core %0d level register %0d, model %0d", c, status[c].level, m_sent[c]));
        end
        if (int'(status[c].fills) != m_last_fills[c] || int'(status[c].used) != m_last_used[c]
            || int'(status[c].late) != m_last_late[c]
            || int'(status[c].pollution) != m_last_pollution[c]) begin
          error($sformatf(
                "core %0d counts %0d/%0d/%0d/%0d, model %0d/%0d/%0d/%0d",
                c,
                status[c].fills,
                status[c].used,
                status[c].late,
                status[c].pollution,
                m_last_fills[c],
                m_last_used[c],
                m_last_late[c],
                m_last_pollution[c]
                ));
        end
      end
    end

    // The build without feedback never moves
    if (off_valid || off_level != '1) off_errors++;
    for (int c = 0; c < CORES; c++) begin
      if (off_status[c].level != LEVEL_MAX || off_status[c].fills != 0 || off_status[c].used != 0
          || off_status[c].late != 0 || off_status[c].pollution != 0) begin
        off_errors++;
      end
    end
  end

  // Stimulus
  real accuracy[CORES];
  real lateness[CORES];
  real pollution_share[CORES];
  longint pool[CORES][POOL];
  int pool_next[CORES];

  function automatic longint random_line();
    return {$urandom(), $urandom()} & ((64'd1 << LINE_ADDR_W) - 1);
  endfunction

  function automatic bit chance(real probability);
    return real'($urandom_range(0, 999_999)) < probability * 1_000_000.0;
  endfunction

  task automatic idle();
    event_valid <= 1'b0;
    event_in <= '0;
  endtask

  task automatic cycles(int count);
    repeat (count) @(negedge clk);
  endtask

  // One random event under the current per-core profiles
  task automatic random_event(real fill_rate);
    feedback_event_t next;
    int core;
    int used_core;
    int late_core;
    next = '0;
    core = $urandom_range(0, CORES - 1);
    used_core = $urandom_range(0, CORES - 1);
    late_core = $urandom_range(0, CORES - 1);
    next.core = core_t'(core);
    next.line = random_line();
    if (chance(fill_rate)) begin
      next.prefetch_alloc = 1'b1;
      if (chance(0.7)) begin
        next.victim_valid = 1'b1;
        next.victim_line = random_line();
        pool[core][pool_next[core]] = next.victim_line;
        pool_next[core] = (pool_next[core] + 1) % POOL;
      end
    end
    if (chance(0.4)) begin
      next.demand_miss = 1'b1;
      if (chance(pollution_share[core])) next.line = pool[core][$urandom_range(0, POOL-1)];
    end
    if (chance(fill_rate * accuracy[used_core])) begin
      next.used = 1'b1;
      next.used_core = core_t'(used_core);
    end
    if (chance(fill_rate * accuracy[late_core] * lateness[late_core])) begin
      next.late = 1'b1;
      next.late_core = core_t'(late_core);
    end
    event_valid <= chance(0.9);
    event_in <= next;
  endtask

  task automatic set_config(int interval, int accuracy_low, int accuracy_high, int late_high,
                            int pollution_high, int min_level);
    cfg.interval <= 32'(interval);
    cfg.accuracy_low <= percent_t'(accuracy_low);
    cfg.accuracy_high <= percent_t'(accuracy_high);
    cfg.late_high <= percent_t'(late_high);
    cfg.pollution_high <= percent_t'(pollution_high);
    cfg.min_level <= level_t'(min_level);
  endtask

  task automatic apply_reset();
    rst_n <= 1'b0;
    idle();
    set_config(0, 25, 70, 20, 15, 1);
    cycles(3);
    rst_n <= 1'b1;
    cycles(1);
  endtask

  task automatic random_profiles();
    real accuracies[4] = '{0.05, 0.35, 0.6, 0.95};
    real latenesses[2] = '{0.05, 0.6};
    real pollutions[3] = '{0.0, 0.2, 0.8};
    for (int c = 0; c < CORES; c++) begin
      accuracy[c] = accuracies[$urandom_range(0, 3)];
      lateness[c] = latenesses[$urandom_range(0, 1)];
      pollution_share[c] = pollutions[$urandom_range(0, 2)];
    end
  endtask

  task automatic wait_strobe(int limit);
    int waited = 0;
    while (!throttle_valid && waited < limit) begin
      @(negedge clk);
      waited++;
    end
    if (!throttle_valid) error("no throttle strobe");
  endtask

  task automatic finish_test(string name, int errors_before, int off_errors_before);
    if (errors == errors_before && off_errors == off_errors_before) begin
      passed++;
      $display("PASS %s", name);
    end else begin
      failed++;
      $display("FAIL %s (%0d errors, %0d on the build without feedback)", name,
               errors - errors_before, off_errors - off_errors_before);
    end
  endtask

  // Tests
  task automatic test_reset_values();
    apply_reset();
    for (int c = 0; c < CORES; c++) begin
      if (throttle_level[c*LEVEL_W+:LEVEL_W] != 3'd7) error("level after reset is not 7");
    end
    for (int cycle = 0; cycle < 300; cycle++) begin
      random_event(0.5);
      @(negedge clk);
      if (throttle_valid) error("strobe with the interval at zero");
    end
    idle();
  endtask

  task automatic test_hashes();
    if (hash_a('h12_3456_789a) != 'h92 || hash_b('h12_3456_789a) != 'hf4) begin
      error("model hashes disagree with the documented example");
    end
    if (filter_hash_a('h12_3456_789a) != 8'h92 || filter_hash_b('h12_3456_789a) != 8'hf4) begin
      error("package hashes disagree with the documented example");
    end
    for (int trial = 0; trial < 2000; trial++) begin
      longint line = random_line();
      if (int'(filter_hash_a(
              line
          )) != hash_a(
              line
          ) || int'(filter_hash_b(
              line
          )) != hash_b(
              line
          )) begin
        error($sformatf("hash mismatch on line %0h", line));
      end
    end
  endtask

  task automatic send(feedback_event_t next);
    event_valid <= 1'b1;
    event_in <= next;
    @(negedge clk);
    idle();
  endtask

  // Directed filter use, with the expected counts worked out by hand
  task automatic test_filter();
    feedback_event_t next;
    longint victim = 'h12_3456_789a;
    longint other = 'h12_3456_789b;
    apply_reset();
    set_config(400, 25, 70, 20, 15, 1);
    cycles(10);

    next = '0;
    next.core = 4'd3;
    next.prefetch_alloc = 1'b1;
    next.victim_valid = 1'b1;
    next.victim_line = victim;
    send(next);

    next = '0;
    next.demand_miss = 1'b1;
    next.core = 4'd3;
    next.line = victim;
    send(next);
    send(next);
    next.core = 4'd4;
    send(next);
    next.core = 4'd3;
    next.line = other;
    send(next);

    wait_strobe(500);
    if (status[3].fills != 1 || status[3].pollution != 2 || status[4].pollution != 0) begin
      error($sformatf(
            "filter: core 3 fills %0d pollution %0d, core 4 pollution %0d",
            status[3].fills,
            status[3].pollution,
            status[4].pollution
            ));
    end

    // The filter was cleared at the interval end
    next.line = victim;
    send(next);
    wait_strobe(500);
    if (status[3].pollution != 0 || status[3].fills != 0) error("filter not cleared");
    set_config(0, 25, 70, 20, 15, 1);
    cycles(30);
  endtask

  task automatic test_random();
    apply_reset();
    m_rises = 0;
    m_falls = 0;
    m_drops = 0;
    m_holds = 0;
    for (int phase = 0; phase < 12; phase++) begin
      int interval = $urandom_range(20, 600);
      idle();
      while (now < m_free_at) @(negedge clk);
      random_profiles();
      set_config(interval, $urandom_range(10, 40), $urandom_range(50, 90), $urandom_range(5, 50),
                 $urandom_range(5, 40), $urandom_range(0, 3));
      for (int cycle = 0; cycle < interval * 4; cycle++) begin
        random_event(0.5);
        @(negedge clk);
      end
    end
    idle();
    cycles(40);
    $display("random: %0d interval ends, %0d rises, %0d falls, %0d drops, %0d holds", m_ends,
             m_rises, m_falls, m_drops, m_holds);
    if (m_rises == 0 || m_falls == 0 || m_drops == 0 || m_holds == 0) begin
      error("random traffic did not exercise every level step");
    end
    set_config(0, 25, 70, 20, 15, 1);
    cycles(30);
  endtask

  // Accuracy falls at a random point of an interval. Intervals are counted from that point
  // to the first strobe that carries the minimum level.
  task automatic test_drop_to_minimum();
    int worst = 0;
    int interval = 4000;
    int histogram[6] = '{default: 0};
    for (int trial = 0; trial < 10; trial++) begin
      int offset;
      int intervals;
      longint fell_at;
      apply_reset();
      for (int c = 0; c < CORES; c++) begin
        accuracy[c] = 0.95;
        lateness[c] = 0.6;
        pollution_share[c] = 0.0;
      end
      set_config(interval, 40, 70, 20, 50, 2);
      cycles(interval * 2 + 30);
      offset = $urandom_range(0, interval - 1);
      for (int cycle = 0; cycle < offset; cycle++) begin
        random_event(0.5);
        @(negedge clk);
      end

      accuracy[5] = 0.1;
      fell_at = now;
      intervals = 0;
      while (intervals < 5) begin
        random_event(0.5);
        @(negedge clk);
        if (throttle_valid && now - EVALUATION_CYCLES >= fell_at) begin
          intervals++;
          if (throttle_level[5*LEVEL_W+:LEVEL_W] == 3'd2) break;
        end
      end
      idle();
      if (intervals > worst) worst = intervals;
      histogram[intervals]++;
      if (intervals > 2) error($sformatf("minimum reached after %0d intervals", intervals));
    end
    $display(
        "drop to minimum: at most %0d intervals after accuracy fell (10 trials, %0d took one, %0d took two)",
        worst, histogram[1], histogram[2]);
  endtask

  task automatic test_saturation();
    feedback_event_t next;
    apply_reset();
    set_config(COUNT_MAX + 5000, 25, 70, 20, 15, 1);
    next = '0;
    next.core = 4'd3;
    next.prefetch_alloc = 1'b1;
    next.victim_valid = 1'b1;
    next.victim_line = 'h55;
    send(next);
    next = '0;
    next.core = 4'd3;
    next.prefetch_alloc = 1'b1;
    next.demand_miss = 1'b1;
    next.line = 'h55;
    next.used = 1'b1;
    next.used_core = 4'd1;
    next.late = 1'b1;
    next.late_core = 4'd2;
    event_valid <= 1'b1;
    event_in <= next;
    wait_strobe(COUNT_MAX + 5100);
    idle();
    if (status[3].fills != 16'hffff || status[3].pollution != 16'hffff
        || status[1].used != 16'hffff || status[2].late != 16'hffff) begin
      error("counters did not saturate");
    end
    set_config(0, 25, 70, 20, 15, 1);
    cycles(30);
  endtask

  // Intervals shorter than an evaluation stretch to it
  task automatic test_short_interval();
    longint first;
    apply_reset();

    // The first interval holds 100 cycles from the one where the setting is seen, and its
    // strobe comes 21 cycles after its last one
    set_config(100, 25, 70, 20, 15, 1);
    first = now;
    wait_strobe(200);
    if (now != first + 100 + EVALUATION_CYCLES) begin
      error($sformatf("first strobe %0d cycles after the interval started", now - first));
    end
    apply_reset();

    set_config(5, 25, 70, 20, 15, 1);
    wait_strobe(100);
    first = now;
    @(negedge clk);
    wait_strobe(100);
    if (now - first != EVALUATION_CYCLES) begin
      error($sformatf("strobes %0d cycles apart", now - first));
    end
    for (int cycle = 0; cycle < 200; cycle++) begin
      random_event(0.5);
      @(negedge clk);
    end
    idle();
    set_config(0, 25, 70, 20, 15, 1);
    cycles(30);
  endtask

  // Reset in the middle of an evaluation, and the interval switched off and on again
  task automatic test_reset_and_disable();
    apply_reset();
    random_profiles();
    set_config(100, 25, 70, 20, 15, 1);
    for (int cycle = 0; cycle < 310; cycle++) begin
      random_event(0.5);
      @(negedge clk);
    end
    rst_n <= 1'b0;
    cycles(1);
    rst_n <= 1'b1;
    for (int cycle = 0; cycle < 250; cycle++) begin
      random_event(0.5);
      @(negedge clk);
      if (cycle == 120) set_config(0, 25, 70, 20, 15, 1);
      if (cycle == 140) set_config(60, 25, 70, 20, 15, 1);
    end
    idle();
    set_config(0, 25, 70, 20, 15, 1);
    cycles(30);
  endtask

  initial begin
    int errors_before;
    int off_before;
    now = 0;
    errors = 0;
    off_errors = 0;
    passed = 0;
    failed = 0;
    m_ends = 0;
    for (int c = 0; c < CORES; c++) pool_next[c] = 0;
    for (int c = 0; c < CORES; c++) for (int p = 0; p < POOL; p++) pool[c][p] = random_line();
    random_profiles();
    rst_n = 1'b0;
    idle();
    set_config(0, 25, 70, 20, 15, 1);

    errors_before = errors;
    off_before = off_errors;
    test_reset_values();
    finish_test("reset_values", errors_before, off_before);

    errors_before = errors;
    off_before = off_errors;
    test_hashes();
    finish_test("hashes", errors_before, off_before);

    errors_before = errors;
    off_before = off_errors;
    test_filter();
    finish_test("filter", errors_before, off_before);

    errors_before = errors;
    off_before = off_errors;
    test_random();
    finish_test("random_intervals", errors_before, off_before);

    errors_before = errors;
    off_before = off_errors;
    test_drop_to_minimum();
    finish_test("drop_to_minimum", errors_before, off_before);

    errors_before = errors;
    off_before = off_errors;
    test_saturation();
    finish_test("saturation", errors_before, off_before);

    errors_before = errors;
    off_before = off_errors;
    test_short_interval();
    finish_test("short_interval", errors_before, off_before);

    errors_before = errors;
    off_before = off_errors;
    test_reset_and_disable();
    finish_test("reset_and_disable", errors_before, off_before);

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "feedback unit test failed");
    $finish;
  end

endmodule
