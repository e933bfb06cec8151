// Unit testbench of the data banks
module tb_banks;
  import crl_pkg::*;

  localparam int SETS = 256;
  localparam int USED_SETS = 16;
  localparam int REQUEST_WAYS = 8;
  localparam int IDLE_TIMEOUT = 5000;

  logic clk = 1'b0;
  logic rst_n;

  always #5 clk = ~clk;

  // DUT pins
  logic                          req_valid;
  bank_req_t                     req;
  logic         [     BANKS-1:0] space;
  logic         [     BANKS-1:0] freed;
  logic         [FILL_SLOTS-1:0] fill_valid;
  fill_write_t                   fill_write   [FILL_SLOTS];
  logic         [FILL_SLOTS-1:0] fill_ready;
  logic         [     BANKS-1:0] marker_valid;
  mshr_idx_t                     marker_mshr  [     BANKS];
  logic                          victim_valid;
  victim_data_t                  victim;
  logic                          victim_ready;
  logic                          rdata_valid;
  read_data_t                    rdata;
  logic                          rdata_ready;
  tracker_idx_t                  rdata_tracker[     BANKS];
  logic         [     BANKS-1:0] rdata_picked;

  crl_data_banks #(
      .SETS(SETS)
  ) dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_req_valid    (req_valid),
      .i_req          (req),
      .o_space        (space),
      .o_freed        (freed),
      .i_fill_wr_valid(fill_valid),
      .i_fill_wr      (fill_write),
      .o_fill_wr_ready(fill_ready),
      .o_marker_valid (marker_valid),
      .o_marker_mshr  (marker_mshr),
      .o_victim_valid (victim_valid),
      .o_victim       (victim),
      .i_victim_ready (victim_ready),
      .o_rdata_valid  (rdata_valid),
      .o_rdata        (rdata),
      .i_rdata_ready  (rdata_ready),
      .o_rdata_tracker(rdata_tracker),
      .o_rdata_picked (rdata_picked)
  );

  // Reference model. Each bank runs its requests in order, so a request sees the line as
  // every earlier request of its bank left it, and every fill written before its push.
  typedef struct {
    bit           victim;
    bit           read;
    bit           marker;
    wbb_idx_t     entry;
    tracker_idx_t tracker;
    mshr_idx_t    mshr;
    line_data_t   data;
  } expect_t;

  line_data_t mem             [int];
  expect_t    pending         [     BANKS] [$];
  int         outstanding     [     BANKS];
  bit         marker_seen     [ MAX_MSHRS];

  // Stimulus
  bank_req_t  req_queue       [         $];
  bit         random_on;
  int         request_pct;
  int         fill_pct;
  int         ready_pct;
  int         sequence_number;
  bit         fill_busy       [FILL_SLOTS];
  int         fill_word       [FILL_SLOTS];
  line_data_t fill_data       [FILL_SLOTS];

  // Results
  int         cycle;
  int         errors;
  int         passed;
  int         failed;
  int         victims;
  int         reads;
  int         markers;
  int         fills;

  function automatic void check(input bit ok, input string what);
    if (!ok) begin
      errors++;
      if (errors <= 10) $display("  error at cycle %0d: %s", cycle, what);
    end
  endfunction

  function automatic bit chance(input int pct);
    return int'($urandom_range(99)) < pct;
  endfunction

  function automatic line_data_t random_line();
    line_data_t line;
    for (int w = 0; w < DATA_W / 32; w++) line[32*w+:32] = $urandom();
    return line;
  endfunction

  function automatic int word_of(input int set, input int way);
    return set * WAYS + way;
  endfunction

  function automatic bank_req_t new_request(input int word);
    bank_req_t request;
    request = '0;
    request.set = set_t'(word / WAYS);
    request.way = way_t'(word % WAYS);
    request.victim_entry = wbb_idx_t'(sequence_number);
    request.tracker = tracker_idx_t'(sequence_number);
    request.marker_mshr = mshr_idx_t'(sequence_number % MAX_MSHRS);
    request.wdata.data = random_line();
    for (int i = 0; i < STRB_W; i++) request.wdata.strb[i] = chance(50);
    sequence_number++;
    return request;
  endfunction

  function automatic bank_req_t random_request();
    bank_req_t request;
    request = new_request(word_of($urandom_range(USED_SETS - 1), $urandom_range(REQUEST_WAYS - 1)));
    request.victim_read = chance(25);
    request.data_read = chance(50);
    request.data_write = chance(50);
    request.full_line = chance(40);
    request.marker = chance(30);
    return request;
  endfunction

  function automatic bit fill_word_busy(input int word);
    for (int f = 0; f < FILL_SLOTS; f++) if (fill_busy[f] && fill_word[f] == word) return 1'b1;
    return 1'b0;
  endfunction

  function automatic void start_fill(input int slot, input int word);
    fill_busy[slot] = 1'b1;
    fill_word[slot] = word;
    fill_data[slot] = random_line();
  endfunction

  // Request model at push time
  function automatic void model_push(input bank_req_t request);
    expect_t    expected;
    line_data_t line;
    int         word;
    int         bank;
    word = word_of(int'(request.set), int'(request.way));
    bank = int'(bank_of(request.set));
    expected.victim = request.victim_read;
    expected.read = request.data_read;
    expected.marker = request.marker;
    expected.entry = request.victim_entry;
    expected.tracker = request.tracker;
    expected.mshr = request.marker_mshr;
    expected.data = mem.exists(word) ? mem[word] : 'x;
    if (request.data_write) begin
      line = expected.data;
      for (int i = 0; i < STRB_W; i++) begin
        if (request.full_line || request.wdata.strb[i]) line[8*i+:8] = request.wdata.data[8*i+:8];
      end
      mem[word] = line;
    end
    if (request.marker) marker_seen[request.marker_mshr] = 1'b0;
    pending[bank].push_back(expected);
    outstanding[bank]++;
  endfunction

  // Drive inputs for one cycle
  task automatic drive();
    bank_req_t request;
    int        word;
    req_valid = 1'b0;
    req = '0;
    if (req_queue.size() != 0) begin
      if (space[bank_of(req_queue[0].set)]) begin
        req = req_queue.pop_front();
        req_valid = 1'b1;
      end
    end else if (random_on && chance(request_pct)) begin
      request = random_request();
      if (space[bank_of(request.set)]) begin
        req = request;
        req_valid = 1'b1;
      end
    end
    for (int f = 0; f < FILL_SLOTS; f++) begin
      if (random_on && !fill_busy[f] && chance(fill_pct)) begin
        word = word_of($urandom_range(USED_SETS - 1),
                       REQUEST_WAYS + $urandom_range(WAYS - REQUEST_WAYS - 1));
        if (!fill_word_busy(word)) start_fill(f, word);
      end
      fill_valid[f] = fill_busy[f];
      fill_write[f].set = set_t'(fill_word[f] / WAYS);
      fill_write[f].way = way_t'(fill_word[f] % WAYS);
      fill_write[f].data = fill_data[f];
    end
    victim_ready = chance(ready_pct);
    rdata_ready  = chance(ready_pct);
  endtask

  // Check outputs for one cycle
  function automatic void sample ();
    bit found;
    cycle++;

    // A fill written in this cycle is seen by a request pushed in it
    for (int f = 0; f < FILL_SLOTS; f++) begin
      if (fill_valid[f] && fill_ready[f]) begin
        mem[fill_word[f]] = fill_data[f];
        fill_busy[f] = 1'b0;
        fills++;
      end
    end
    if (req_valid) model_push(req);

    // Each bank sends its lines in order, and the line data tells the banks apart
    if (victim_valid && victim_ready) begin
      found = 1'b0;
      for (int b = 0; b < BANKS && !found; b++) begin
        foreach (pending[b][i]) begin
          if (pending[b][i].victim) begin
            if (pending[b][i].entry == victim.entry && pending[b][i].data === victim.data) begin
              pending[b][i].victim = 1'b0;
              found = 1'b1;
              victims++;
            end
            break;
          end
        end
      end
      check(found, $sformatf("unexpected victim line for entry %0d", victim.entry));
    end
    if (rdata_valid && rdata_ready) begin
      found = 1'b0;
      for (int b = 0; b < BANKS && !found; b++) begin
        foreach (pending[b][i]) begin
          if (pending[b][i].read) begin
            if (pending[b][i].tracker == rdata.tracker && pending[b][i].data === rdata.data &&
                !rdata.error) begin
              pending[b][i].read = 1'b0;
              found = 1'b1;
              reads++;
              check(rdata_picked == BANKS'(1) << b && rdata_tracker[b] == rdata.tracker, $sformatf(
                    "read line of bank %0d shown as picked %b", b, rdata_picked));
            end
            break;
          end
        end
      end
      check(found, $sformatf("unexpected read line for tracker %0d", rdata.tracker));
    end

    // A marker retires its request and every older one of its bank
    for (int b = 0; b < BANKS; b++) begin
      outstanding[b] -= int'(freed[b]);
      if (marker_valid[b]) begin
        found = 1'b0;
        while (pending[b].size() != 0 && !found) begin
          check(!pending[b][0].victim && !pending[b][0].read, $sformatf(
                "bank %0d marker before the lines of an earlier request", b));
          if (pending[b][0].marker) begin
            found = 1'b1;
            check(
                pending[b][0].mshr == marker_mshr[b], $sformatf(
                "bank %0d marker for MSHR %0d, expected %0d", b, marker_mshr[b], pending[b][0].mshr
                ));
            marker_seen[marker_mshr[b]] = 1'b1;
            markers++;
          end
          void'(pending[b].pop_front());
        end
        check(found, $sformatf("bank %0d marker with no marker request", b));
      end
    end
  endfunction

  task automatic step(input int cycles);
    repeat (cycles) begin
      @(negedge clk);
      drive();
      #4;
      sample ();
    end
  endtask

  function automatic bit idle();
    if (req_queue.size() != 0) return 1'b0;
    for (int f = 0; f < FILL_SLOTS; f++) if (fill_busy[f]) return 1'b0;
    for (int b = 0; b < BANKS; b++) begin
      if (outstanding[b] != 0) return 1'b0;
      foreach (pending[b][i]) if (pending[b][i].victim || pending[b][i].read) return 1'b0;
    end
    return 1'b1;
  endfunction

  // Run until every request and fill is done, with the outputs always ready
  task automatic drain();
    int waited;
    random_on = 1'b0;
    ready_pct = 100;
    waited = 0;
    while (!idle() && waited < IDLE_TIMEOUT) begin
      step(1);
      waited++;
    end
    check(idle(), "banks did not drain");
    step(4);
    for (int b = 0; b < BANKS; b++) begin
      foreach (pending[b][i]) check(!pending[b][i].marker, $sformatf("bank %0d marker missing", b));
      pending[b].delete();
    end
  endtask

  task automatic reset_dut();
    rst_n = 1'b0;
    req_valid = 1'b0;
    fill_valid = '0;
    victim_ready = 1'b0;
    rdata_ready = 1'b0;
    random_on = 1'b0;
    ready_pct = 100;
    req_queue.delete();
    for (int b = 0; b < BANKS; b++) begin
      pending[b].delete();
      outstanding[b] = 0;
    end
    for (int f = 0; f < FILL_SLOTS; f++) fill_busy[f] = 1'b0;
    repeat (3) @(negedge clk);
    rst_n   = 1'b1;
    errors  = 0;
    victims = 0;
    reads   = 0;
    markers = 0;
    fills   = 0;
  endtask

  task automatic finish_test(input string name);
    if (errors == 0) begin
      passed++;
      $display("PASS %s", name);
    end else begin
      failed++;
      $display("FAIL %s (%0d errors)", name, errors);
    end
  endtask

  // Every used word gets a known line
  task automatic fill_memory();
    mem.delete();
    for (int word = 0; word < USED_SETS * WAYS; word++) begin
      bank_req_t request;
      request = new_request(word);
      request.data_write = 1'b1;
      request.full_line = 1'b1;
      req_queue.push_back(request);
    end
    drain();
  endtask

  // Read every used word back and compare with the model
  task automatic read_back();
    for (int word = 0; word < USED_SETS * WAYS; word++) begin
      bank_req_t request;
      request = new_request(word);
      request.data_read = 1'b1;
      req_queue.push_back(request);
    end
    drain();
  endtask

  // Random requests on the low ways, random fills on the high ways
  task automatic test_random(input int seed, input int ready);
    reset_dut();
    void'($urandom(seed));
    fill_memory();
    request_pct = 70;
    fill_pct = 20;
    ready_pct = ready;
    random_on = 1'b1;
    step(20000);
    drain();
    read_back();
    check(victims > 0 && reads > 0 && markers > 0 && fills > 0, $sformatf(
          "too little traffic: %0d victims, %0d reads, %0d markers, %0d fills",
          victims,
          reads,
          markers,
          fills
          ));
    finish_test($sformatf("random seed %0d ready %0d", seed, ready));
  endtask

  // Bursts of requests on one word queued behind each other, under back-pressure
  task automatic test_same_word();
    bank_req_t request;
    int        word;
    reset_dut();
    void'($urandom(11));
    fill_memory();
    for (int burst = 0; burst < 24; burst++) begin
      word = word_of($urandom_range(USED_SETS - 1), $urandom_range(WAYS - 1));
      for (int kind = 0; kind < 8; kind++) begin
        request = new_request(word);
        unique case (kind)
          0: request.data_write = 1'b1;
          1: request.data_read = 1'b1;
          2: begin
            request.data_read  = 1'b1;
            request.data_write = 1'b1;
          end
          3: begin
            request.victim_read = 1'b1;
            request.data_write  = 1'b1;
            request.full_line   = 1'b1;
          end
          4: begin
            request.victim_read = 1'b1;
            request.data_read   = 1'b1;
          end
          5: begin
            request.data_write = 1'b1;
            request.full_line  = 1'b1;
          end
          6: request.data_write = 1'b1;
          default: begin
            request.data_read = 1'b1;
            request.marker    = 1'b1;
          end
        endcase
        req_queue.push_back(request);
      end
      ready_pct = 30 + 10 * (burst % 8);
      step(20);
    end
    drain();
    read_back();
    check(markers == 24, $sformatf("%0d of 24 markers", markers));
    finish_test("same_word");
  endtask

  // The fill of a word follows the marker of the requests before it and precedes the ones
  // after it, while requests to other ways of the bank compete for the RAM
  task automatic test_fill_after_marker();
    bank_req_t request;
    int        word;
    int        set;
    int        mshr;
    int        waited;
    reset_dut();
    void'($urandom(12));
    fill_memory();
    for (int round = 0; round < 32; round++) begin
      set = $urandom_range(USED_SETS - 1);
      word = word_of(set, REQUEST_WAYS + $urandom_range(WAYS - REQUEST_WAYS - 1));
      request = new_request(word);
      request.data_write = 1'b1;
      req_queue.push_back(request);
      request = new_request(word);
      request.victim_read = 1'b1;
      request.marker = 1'b1;
      mshr = int'(request.marker_mshr);
      req_queue.push_back(request);
      ready_pct = 50;
      waited = 0;
      while (!marker_seen[mshr] && waited < IDLE_TIMEOUT) begin
        step(1);
        waited++;
      end
      check(marker_seen[mshr], $sformatf("marker for MSHR %0d missing", mshr));

      start_fill(round % FILL_SLOTS, word);
      for (int i = 0; i < 3; i++) begin
        request = new_request(word_of(set, $urandom_range(REQUEST_WAYS - 1)));
        request.data_read = 1'b1;
        request.data_write = chance(50);
        req_queue.push_back(request);
      end
      waited = 0;
      while (fill_busy[round%FILL_SLOTS] && waited < IDLE_TIMEOUT) begin
        step(1);
        waited++;
      end
      request = new_request(word);
      request.data_read = 1'b1;
      req_queue.push_back(request);
      request = new_request(word);
      request.data_write = 1'b1;
      request.data_read = 1'b1;
      req_queue.push_back(request);
    end
    drain();
    read_back();
    check(fills == 32, $sformatf("%0d of 32 fills", fills));
    finish_test("fill_after_marker");
  endtask

  // A read hit of a clean victim waits in the queue behind stalled outputs while the marker of
  // the miss that replaces it follows. The fill is driven only once that marker is done, so the
  // read must still return the old line.
  task automatic test_clean_victim_refill();
    bank_req_t request;
    int        set;
    int        word;
    int        slot;
    int        mshr;
    int        waited;
    reset_dut();
    void'($urandom(13));
    fill_memory();
    for (int round = 0; round < 32; round++) begin
      set = $urandom_range(USED_SETS - 1);
      word = word_of(set, $urandom_range(WAYS - 1));
      slot = round % FILL_SLOTS;

      // Other ways of the set fill the result queue
      ready_pct = 0;
      for (int i = 0; i < 3; i++) begin
        request = new_request(word_of(set, (word % WAYS + 1 + i) % WAYS));
        request.data_read = 1'b1;
        req_queue.push_back(request);
      end
      request = new_request(word);
      request.data_read = 1'b1;
      request.data_write = (round % 2) == 1;
      req_queue.push_back(request);
      request = new_request(word);
      request.marker = 1'b1;
      mshr = int'(request.marker_mshr);
      req_queue.push_back(request);
      step(12);

      ready_pct = 50;
      waited = 0;
      while (!marker_seen[mshr] && waited < IDLE_TIMEOUT) begin
        step(1);
        waited++;
      end
      check(marker_seen[mshr], $sformatf("marker for MSHR %0d missing", mshr));

      start_fill(slot, word);
      waited = 0;
      while (fill_busy[slot] && waited < IDLE_TIMEOUT) begin
        step(1);
        waited++;
      end
      request = new_request(word);
      request.data_read = 1'b1;
      req_queue.push_back(request);
    end
    drain();
    read_back();
    check(fills == 32, $sformatf("%0d of 32 fills", fills));
    finish_test("clean_victim_refill");
  endtask

  // With the outputs always ready, a bank starts one read per cycle, and fill writes with an
  // empty queue are written one per cycle
  task automatic test_issue_rate();
    bank_req_t request;
    int        first;
    int        last;
    int        count;
    reset_dut();
    void'($urandom(14));
    fill_memory();

    for (int i = 0; i < 12; i++) begin
      request = new_request(word_of(BANKS * (i % (USED_SETS / BANKS)), i % WAYS));
      request.data_read = 1'b1;
      req_queue.push_back(request);
    end
    count = 0;
    first = 0;
    last  = 0;
    for (int i = 0; i < 40; i++) begin
      step(1);
      if (freed[0]) begin
        if (count == 0) first = cycle;
        last = cycle;
        count++;
      end
    end
    check(count == 12 && last - first == 11, $sformatf(
          "12 reads started over %0d cycles (%0d seen)", last - first + 1, count));
    drain();

    for (int f = 0; f < FILL_SLOTS; f++) start_fill(f, word_of(BANKS * f, WAYS - 1));
    count = 0;
    first = 0;
    last  = 0;
    for (int i = 0; i < 20; i++) begin
      step(1);
      if (fill_ready != '0) begin
        if (count == 0) first = cycle;
        last = cycle;
        count++;
      end
    end
    check(count == FILL_SLOTS && last - first == FILL_SLOTS - 1, $sformatf(
          "%0d fill writes over %0d cycles (%0d seen)", FILL_SLOTS, last - first + 1, count));
    drain();
    read_back();
    finish_test("issue_rate");
  endtask

  initial begin
    passed = 0;
    failed = 0;
    cycle = 0;
    sequence_number = 0;
    request_pct = 0;
    fill_pct = 0;
    for (int m = 0; m < MAX_MSHRS; m++) marker_seen[m] = 1'b0;
    test_random(1, 60);
    test_random(2, 100);
    test_random(3, 20);
    test_same_word();
    test_fill_after_marker();
    test_clean_victim_refill();
    test_issue_rate();
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
