// Unit testbench of the insertion predictor
module tb_predictor;
  import crl_pkg::*;

  localparam int COUNTERS = 16384;
  localparam int PER_WORD = 8;
  localparam int WORDS = COUNTERS / PER_WORD;
  localparam int COUNTER_MAX = 7;
  localparam int INIT_CYCLES = 2048;
  localparam int VISIBLE_AFTER = 3;
  localparam int REPORT_LIMIT = 10;
  localparam int CYCLE_LIMIT = 2_000_000;

  logic clk = 1'b0;
  logic rst_n;

  always #5 clk = ~clk;

  // DUT pins
  logic        init_done;
  logic        lookup_valid;
  pred_index_t lookup_index;
  logic        lookup_distant;
  logic        train_valid;
  pred_index_t train_index;
  logic        train_increment;

  crl_predictor dut (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .o_init_done      (init_done),
      .i_lookup_valid   (lookup_valid),
      .i_lookup_index   (lookup_index),
      .o_lookup_distant (lookup_distant),
      .i_train_valid    (train_valid),
      .i_train_index    (train_index),
      .i_train_increment(train_increment)
  );

  // Reference model
  // Updates join the counters that lookups see three cycles after their request.
  typedef struct {
    int index;
    bit increment;
    int cycle;
  } update_t;

  int      m_counter        [COUNTERS];
  update_t m_pending        [       $];
  bit      m_check;
  bit      m_expect_distant;
  int      m_expect_index;
  int      cycle;
  bit      in_reset;

  // Stimulus
  int      lookup_pct;
  int      train_pct;
  int      increment_pct;
  int      hot_words;
  int      hot_base;
  int      same_counter_pct;
  int      same_word_pct;
  int      collide_pct;
  int      last_train_index;
  bit      random_on;
  int      directed_lookup  [       $];
  update_t directed_train   [       $];

  // Results
  int      errors;
  int      checks;
  int      passed;
  int      failed;

  function automatic void check(input bit ok, input string message);
    checks++;
    if (!ok) begin
      errors++;
      if (errors <= REPORT_LIMIT) $display("cycle %0d: %s", cycle, message);
    end
  endfunction

  function automatic void model_reset();
    foreach (m_counter[i]) m_counter[i] = 0;
    m_pending.delete();
    m_check = 1'b0;
  endfunction

  function automatic void model_apply(input int now);
    while (m_pending.size() > 0 && m_pending[0].cycle <= now - VISIBLE_AFTER) begin
      update_t u = m_pending.pop_front();
      if (u.increment) begin
        if (m_counter[u.index] < COUNTER_MAX) m_counter[u.index]++;
      end else if (m_counter[u.index] > 0) begin
        m_counter[u.index]--;
      end
    end
  endfunction

  function automatic int pick_index();
    int word = (hot_base + $urandom_range(hot_words - 1)) % WORDS;
    return word * PER_WORD + $urandom_range(PER_WORD - 1);
  endfunction

  // Index of the update requested a given number of cycles ago, if any
  function automatic int recent_index(input int age);
    foreach (m_pending[i]) begin
      if (m_pending[i].cycle == cycle - age) return m_pending[i].index;
    end
    return -1;
  endfunction

  // One cycle: check last cycle's lookup, then drive and record this cycle's requests
  task automatic step(input int cycles = 1);
    repeat (cycles) begin
      @(negedge clk);
      cycle++;

      // A directed queue drains only while the DUT trains and looks up, so a stuck DUT would
      // otherwise hold the run forever.
      if (cycle > CYCLE_LIMIT) begin
        $display("error at cycle %0d: the tests did not end within %0d cycles", cycle, CYCLE_LIMIT);
        $fatal(1, "cycle watchdog");
      end

      if (m_check) begin
        check(lookup_distant === m_expect_distant, $sformatf(
              "lookup of counter %0d: distant %b, expected %b",
              m_expect_index,
              lookup_distant,
              m_expect_distant
              ));
      end
      m_check = 1'b0;

      lookup_valid = 1'b0;
      train_valid = 1'b0;
      lookup_index = pred_index_t'($urandom);
      train_index = pred_index_t'($urandom);
      train_increment = 1'($urandom);

      if (directed_lookup.size() > 0) begin
        lookup_valid = 1'b1;
        lookup_index = pred_index_t'(directed_lookup.pop_front());
      end else if (random_on && $urandom_range(99) < lookup_pct) begin
        int age = $urandom_range(VISIBLE_AFTER, 0);
        int recent = recent_index(age);
        lookup_valid = 1'b1;
        if (recent >= 0 && $urandom_range(99) < collide_pct) begin
          lookup_index = pred_index_t'(recent);
        end else begin
          lookup_index = pred_index_t'(pick_index());
        end
      end

      if (!init_done || in_reset) begin
        // Training waits for the init walk
      end else if (directed_train.size() > 0) begin
        update_t u = directed_train.pop_front();
        train_valid = 1'b1;
        train_index = pred_index_t'(u.index);
        train_increment = u.increment;
      end else if (random_on && $urandom_range(99) < train_pct) begin
        int roll = $urandom_range(99);
        train_valid = 1'b1;
        if (roll < same_counter_pct && last_train_index >= 0) begin
          train_index = pred_index_t'(last_train_index);
        end else if (roll < same_counter_pct + same_word_pct && last_train_index >= 0) begin
          train_index =
              pred_index_t'((last_train_index & ~(PER_WORD - 1)) + $urandom_range(PER_WORD - 1));
        end else begin
          train_index = pred_index_t'(pick_index());
        end
        train_increment = $urandom_range(99) < increment_pct;
      end

      if (in_reset) continue;

      if (train_valid) begin
        update_t u;
        u.index = int'(train_index);
        u.increment = train_increment;
        u.cycle = cycle;
        m_pending.push_back(u);
        last_train_index = u.index;
      end

      // A result is defined once the walk has ended
      model_apply(cycle);
      if (lookup_valid && init_done) begin
        m_check = 1'b1;
        m_expect_index = int'(lookup_index);
        m_expect_distant = m_counter[m_expect_index] == 0;
      end
    end
  endtask

  task automatic idle(input int cycles);
    bit saved = random_on;
    random_on = 1'b0;
    step(cycles);
    random_on = saved;
  endtask

  // Reset for a few cycles and check that the walk takes exactly its 2,048 cycles
  task automatic reset_dut(input int cycles = 3);
    int waited = 0;
    m_check = 1'b0;
    in_reset = 1'b1;
    rst_n = 1'b0;
    step(cycles);
    rst_n = 1'b1;
    in_reset = 1'b0;
    model_reset();
    last_train_index = -1;
    while (!init_done && waited <= INIT_CYCLES) begin
      step();
      waited++;
    end
    check(waited == INIT_CYCLES, $sformatf(
          "init done %0d cycles after reset, expected %0d", waited, INIT_CYCLES));
  endtask

  // Every counter through the lookup port, then both RAM copies directly
  task automatic sweep();
    bit saved = random_on;
    random_on = 1'b0;
    idle(VISIBLE_AFTER + 1);
    for (int i = 0; i < COUNTERS; i++) directed_lookup.push_back(i);
    while (directed_lookup.size() > 0) step();
    idle(2);
    compare_copies();
    random_on = saved;
  endtask

  task automatic compare_copies();
    int mismatches = 0;
    for (int word = 0; word < WORDS; word++) begin
      for (int slot = 0; slot < PER_WORD; slot++) begin
        int expected = m_counter[word*PER_WORD+slot];
        logic [2:0] lookup_copy = dut.u_lookup_copy.g_flops.mem_r[word][3*slot+:3];
        logic [2:0] train_copy = dut.u_train_copy.g_flops.mem_r[word][3*slot+:3];
        if (lookup_copy !== 3'(expected) || train_copy !== 3'(expected)) begin
          mismatches++;
          check(1'b0, $sformatf(
                "counter %0d holds %0d and %0d, expected %0d",
                word * PER_WORD + slot,
                lookup_copy,
                train_copy,
                expected
                ));
        end
      end
    end
    check(mismatches == 0, $sformatf("%0d counters differ from the model", mismatches));
  endtask

  task automatic start_test();
    errors = 0;
    checks = 0;
    random_on = 1'b0;
    lookup_pct = 0;
    train_pct = 0;
    increment_pct = 50;
    hot_words = WORDS;
    hot_base = 0;
    same_counter_pct = 0;
    same_word_pct = 0;
    collide_pct = 0;
  endtask

  task automatic finish_test(input string name);
    if (errors == 0 && checks > 0) begin
      passed++;
      $display("PASS %s (%0d checks)", name, checks);
    end else begin
      failed++;
      $display("FAIL %s (%0d of %0d checks)", name, errors, checks);
    end
  endtask

  function automatic void queue_train(input int index, input bit increment, input int count = 1);
    update_t u;
    u.index = index;
    u.increment = increment;
    u.cycle = 0;
    repeat (count) directed_train.push_back(u);
  endfunction

  // Tests

  // Random RAM contents before the first walk, so every word must be cleared
  task automatic test_init_walk();
    start_test();
    lookup_pct = 100;
    random_on  = 1'b1;
    reset_dut();
    random_on = 1'b0;
    sweep();
    finish_test("init_walk");
  endtask

  // Back-to-back updates of one counter, looked up in every cycle
  task automatic test_same_counter();
    int index = 5 * PER_WORD + 3;
    start_test();
    queue_train(index, 1'b1, 10);
    queue_train(index, 1'b0, 9);
    for (int i = 0; i < 6; i++) begin
      queue_train(index, 1'b1);
      queue_train(index, 1'b0);
    end
    queue_train(index, 1'b1, 2);
    queue_train(index, 1'b0, 1);
    queue_train(index, 1'b1, 1);
    queue_train(index, 1'b0, 3);
    repeat (directed_train.size() + 8) directed_lookup.push_back(index);
    while (directed_train.size() > 0 || directed_lookup.size() > 0) step();
    sweep();
    finish_test("same_counter");
  endtask

  // Back-to-back updates of the eight counters of one word, with lookups of that word. The
  // last rounds alternate with a second word, so that each update of a word follows the
  // previous one by two cycles.
  task automatic test_same_word();
    int base = 77 * PER_WORD;
    int other = 1500 * PER_WORD;
    start_test();
    for (int round = 0; round < 6; round++) begin
      for (int slot = 0; slot < PER_WORD; slot++) queue_train(base + slot, round < 3);
      for (int slot = PER_WORD - 1; slot >= 0; slot -= 2) queue_train(base + slot, round >= 3);
    end
    for (int round = 0; round < 4; round++) begin
      for (int slot = 0; slot < PER_WORD; slot++) begin
        queue_train(base + slot, round < 2);
        queue_train(other + slot % 2, 1'b1);
      end
    end
    for (int i = 0; i < directed_train.size() + 8; i++) begin
      directed_lookup.push_back(base + i % PER_WORD);
    end
    while (directed_train.size() > 0 || directed_lookup.size() > 0) step();
    sweep();
    finish_test("same_word");
  endtask

  // Lookups aimed at the counters of updates in flight, the one being written included
  task automatic test_collisions();
    start_test();
    lookup_pct = 100;
    train_pct = 80;
    hot_words = 3;
    hot_base = 1000;
    collide_pct = 90;
    same_counter_pct = 30;
    same_word_pct = 30;
    random_on = 1'b1;
    step(20000);
    random_on = 1'b0;
    sweep();
    finish_test("collisions");
  endtask

  task automatic test_random(input int seed_mix, input int lookups, input int trains,
                             input int increments, input int words, input int same_counter,
                             input int same_word, input int collide);
    start_test();
    lookup_pct = lookups;
    train_pct = trains;
    increment_pct = increments;
    hot_words = words;
    hot_base = $urandom_range(WORDS - 1);
    same_counter_pct = same_counter;
    same_word_pct = same_word;
    collide_pct = collide;
    random_on = 1'b1;
    step(30000);
    random_on = 1'b0;
    sweep();
    finish_test($sformatf(
                "random %0d lookups %0d trains %0d words %0d", seed_mix, lookups, trains, words));
  endtask

  // Reset while updates are in flight, then check that the walk clears everything
  task automatic test_reset_traffic();
    start_test();
    lookup_pct = 90;
    train_pct = 90;
    increment_pct = 80;
    hot_words = 64;
    hot_base = 300;
    same_counter_pct = 20;
    same_word_pct = 30;
    collide_pct = 50;
    for (int round = 0; round < 4; round++) begin
      random_on = 1'b1;
      step($urandom_range(3000, 500));
      reset_dut($urandom_range(3, 1));
      step($urandom_range(2000, 200));
      random_on = 1'b0;
      sweep();
    end
    finish_test("reset_traffic");
  endtask

  initial begin
    passed = 0;
    failed = 0;
    cycle = 0;
    in_reset = 1'b1;
    rst_n = 1'b0;
    lookup_valid = 1'b0;
    train_valid = 1'b0;
    lookup_index = '0;
    train_index = '0;
    train_increment = 1'b0;
    last_train_index = -1;
    model_reset();
    test_init_walk();
    test_same_counter();
    test_same_word();
    test_collisions();
    test_random(1, 50, 50, 50, WORDS, 0, 0, 30);
    test_random(2, 90, 100, 70, 16, 20, 20, 60);
    test_random(3, 100, 100, 30, 2, 40, 40, 80);
    test_random(4, 20, 70, 55, 256, 10, 10, 20);
    test_reset_traffic();
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
