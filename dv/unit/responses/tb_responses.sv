// Unit testbench of the response unit
module tb_responses;
  import crl_pkg::*;

  localparam int SOURCES = 3;
  localparam int IDS = 1 << AXI_ID_W;
  localparam int TIMEOUT = 20000;

  logic clk = 1'b0;
  logic rst_n;

  always #5 clk = ~clk;

  // DUT pins
  logic                         alloc_valid;
  tracker_alloc_t               alloc;
  tracker_idx_t                 free_index;
  logic           [  PARTS-1:0] part_ok;
  logic                         prefetch_ack_valid;
  tracker_idx_t                 prefetch_ack;
  logic           [SOURCES-1:0] src_valid;
  read_data_t                   src_data           [SOURCES];
  logic           [SOURCES-1:0] src_ready;
  tracker_idx_t                 bank_trackers      [  BANKS];
  logic           [  BANKS-1:0] bank_picked;
  logic                         rvalid;
  logic                         rready;
  axi_id_t                      rid;
  line_data_t                   rdata;
  logic           [        1:0] rresp;
  logic                         rlast;

  crl_responses dut (
      .i_clk               (clk),
      .i_rst_n             (rst_n),
      .i_alloc_valid       (alloc_valid),
      .i_alloc             (alloc),
      .o_free_index        (free_index),
      .o_part_ok           (part_ok),
      .i_prefetch_ack_valid(prefetch_ack_valid),
      .i_prefetch_ack      (prefetch_ack),
      .i_bank_valid        (src_valid[0]),
      .i_bank              (src_data[0]),
      .o_bank_ready        (src_ready[0]),
      .i_bank_trackers     (bank_trackers),
      .i_bank_picked       (bank_picked),
      .i_fill_valid        (src_valid[1]),
      .i_fill              (src_data[1]),
      .o_fill_ready        (src_ready[1]),
      .i_wbb_valid         (src_valid[2]),
      .i_wbb               (src_data[2]),
      .o_wbb_ready         (src_ready[2]),
      .o_s_rvalid          (rvalid),
      .i_s_rready          (rready),
      .o_s_rid             (rid),
      .o_s_rdata           (rdata),
      .o_s_rresp           (rresp),
      .o_s_rlast           (rlast)
  );

  // Bank lines
  // The offered line sits in a bank that follows from its tracker index, so it holds while the
  // line waits, and the other banks offer other indices.
  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      bank_picked[b] = src_valid[0] && (src_data[0].tracker[1:0] == 2'(b));
      bank_trackers[b] = bank_picked[b] ? src_data[0].tracker : src_data[0].tracker ^ tracker_idx_t'(b + 1);
    end
  end

  // Reference model
  bit                                   m_valid             [TRACKERS];
  axi_id_t                              m_id                [TRACKERS];
  part_t                                m_part              [TRACKERS];
  int                                   m_beats             [TRACKERS];
  int                                   m_sent              [TRACKERS];
  bit                                   m_ready             [TRACKERS];
  logic           [                1:0] m_resp              [TRACKERS];
  line_data_t                           m_data              [TRACKERS];
  int                                   m_arrival_cycle     [TRACKERS];
  int                                   m_first_beat_cycle  [TRACKERS];
  int                                   m_order             [     IDS] [$];
  int                                   m_held              [   PARTS];
  int                                   m_free;
  int                                   pending_data        [       $];
  int                                   alloc_log           [       $];
  int                                   pending_prefetch    [       $];

  // Stimulus knobs
  int                                   alloc_pct;
  int                                   id_range;
  int                                   error_pct;
  int                                   error_len_max;
  int                                   prefetch_pct;
  int                                   hot_part;
  int                                   hot_pct;
  int                                   deliver_pct;
  int                                   fill_error_pct;
  int                                   ack_pct;
  int                                   rready_pct;
  bit                                   random_on;

  // Directed stimulus
  tracker_alloc_t                       alloc_queue         [       $];
  bit                                   alloc_prefetch_queue[       $];
  int                                   deliver_queue       [ SOURCES] [$];
  bit                                   deliver_error_queue [ SOURCES] [$];

  // Driver state
  bit                                   drv_valid           [ SOURCES];
  int                                   drv_tracker         [ SOURCES];
  bit                                   drv_error           [ SOURCES];
  line_data_t                           drv_data            [ SOURCES];
  bit                                   drv_alloc_prefetch;
  bit                                   drv_alloc_directed;

  // Results
  int                                   cycle;
  int                                   errors;
  int                                   passed;
  int                                   failed;
  int                                   beats_seen;
  int                                   beat_cycles         [       $];
  logic                                 last_rvalid;
  logic                                 last_rready;
  logic           [AXI_ID_W+DATA_W+2:0] last_payload;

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

  // Allocation rule, worked out from the model counts
  function automatic bit model_part_ok(input int p);
    int unmet_others;
    if (m_free == 0) return 1'b0;
    if (m_held[p] < TRACKER_PART_MIN) return 1'b1;
    unmet_others = 0;
    for (int q = 0; q < PARTS; q++) begin
      if (q != p && m_held[q] < TRACKER_PART_MIN) unmet_others += TRACKER_PART_MIN - m_held[q];
    end
    return m_free > unmet_others;
  endfunction

  function automatic void model_reset();
    for (int t = 0; t < TRACKERS; t++) begin
      m_valid[t] = 1'b0;
      m_ready[t] = 1'b0;
      m_first_beat_cycle[t] = -1;
    end
    for (int i = 0; i < IDS; i++) m_order[i].delete();
    for (int p = 0; p < PARTS; p++) m_held[p] = 0;
    m_free = TRACKERS;
    pending_data.delete();
    pending_prefetch.delete();
    alloc_log.delete();
    alloc_queue.delete();
    alloc_prefetch_queue.delete();
    for (int s = 0; s < SOURCES; s++) begin
      deliver_queue[s].delete();
      deliver_error_queue[s].delete();
      drv_valid[s] = 1'b0;
    end
    beat_cycles.delete();
    beats_seen  = 0;
    last_rvalid = 1'b0;
  endfunction

  function automatic bit model_empty();
    for (int t = 0; t < TRACKERS; t++) if (m_valid[t]) return 1'b0;
    return 1'b1;
  endfunction

  function automatic void remove_pending(input int tracker);
    foreach (pending_data[i]) begin
      if (pending_data[i] == tracker) begin
        pending_data.delete(i);
        return;
      end
    end
  endfunction

  // Drive inputs for one cycle
  task automatic drive();
    alloc_valid = 1'b0;
    alloc = '0;
    drv_alloc_directed = 1'b0;
    if (alloc_queue.size() != 0) begin
      if (model_part_ok(int'(alloc_queue[0].part))) begin
        alloc_valid = 1'b1;
        alloc = alloc_queue[0];
        drv_alloc_prefetch = alloc_prefetch_queue[0];
        drv_alloc_directed = 1'b1;
      end
    end else if (random_on && chance(alloc_pct)) begin
      alloc.id = axi_id_t'($urandom_range(id_range - 1));
      alloc.part = chance(hot_pct) ? part_t'(hot_part) : part_t'($urandom_range(PARTS - 1));
      alloc.error = chance(error_pct);
      alloc.len = alloc.error ? LEN_W'($urandom_range(error_len_max)) : '0;
      if (alloc.error && chance(5)) alloc.len = 8'hff;
      drv_alloc_prefetch = !alloc.error && chance(prefetch_pct);
      alloc_valid = model_part_ok(int'(alloc.part));
    end

    for (int s = 0; s < SOURCES; s++) begin
      if (!drv_valid[s] && deliver_queue[s].size() != 0) begin
        drv_valid[s]   = 1'b1;
        drv_tracker[s] = deliver_queue[s].pop_front();
        drv_error[s]   = deliver_error_queue[s].pop_front();
        drv_data[s]    = random_line();
        remove_pending(drv_tracker[s]);
      end else if (!drv_valid[s] && random_on && pending_data.size() != 0 && chance(
              deliver_pct
          )) begin
        int pick = $urandom_range(pending_data.size() - 1);
        drv_valid[s]   = 1'b1;
        drv_tracker[s] = pending_data[pick];
        drv_error[s]   = (s == 1) && chance(fill_error_pct);
        drv_data[s]    = random_line();
        pending_data.delete(pick);
      end
      src_valid[s] = drv_valid[s];
      src_data[s].tracker = tracker_idx_t'(drv_tracker[s]);
      src_data[s].error = drv_error[s];
      src_data[s].data = drv_data[s];
    end

    prefetch_ack_valid = 1'b0;
    prefetch_ack = '0;
    if (pending_prefetch.size() != 0 && (random_on ? chance(ack_pct) : 1'b1)) begin
      int pick = random_on ? int'($urandom_range(pending_prefetch.size() - 1)) : 0;
      prefetch_ack_valid = 1'b1;
      prefetch_ack = tracker_idx_t'(pending_prefetch[pick]);
      pending_prefetch.delete(pick);
    end

    rready = chance(rready_pct);
  endtask

  // Check outputs and update the model at the end of the cycle
  task automatic sample ();
    int taken;
    cycle++;

    for (int p = 0; p < PARTS; p++) begin
      check(part_ok[p] == model_part_ok(p), $sformatf("o_part_ok[%0d] is %0b", p, part_ok[p]));
    end

    if (last_rvalid && !last_rready) begin
      check(rvalid && ({rid, rdata, rresp, rlast} == last_payload), "R changed before RREADY");
    end
    last_rvalid  = rvalid;
    last_rready  = rready;
    last_payload = {rid, rdata, rresp, rlast};

    if (rvalid) begin
      int t;
      if (m_order[rid].size() == 0) begin
        check(1'b0, $sformatf("R beat for ID %0d with no read outstanding", rid));
      end else begin
        t = m_order[rid][0];
        check(m_ready[t], $sformatf("R beat for tracker %0d before its data", t));
        check(rresp == m_resp[t], $sformatf("RRESP %0d for tracker %0d", rresp, t));
        check(rdata == m_data[t], $sformatf("RDATA for tracker %0d", t));
        check(rlast == (m_sent[t] == m_beats[t] - 1), $sformatf("RLAST for tracker %0d", t));
        if (m_first_beat_cycle[t] < 0) m_first_beat_cycle[t] = cycle;
        if (rready) begin
          beats_seen++;
          beat_cycles.push_back(cycle);
          m_sent[t]++;
          if (m_sent[t] == m_beats[t]) begin
            void'(m_order[rid].pop_front());
            m_valid[t] = 1'b0;
            m_held[m_part[t]]--;
            m_free++;
          end
        end
      end
    end

    taken = 0;
    for (int s = 0; s < SOURCES; s++) begin
      if (src_valid[s] && src_ready[s]) begin
        int t = drv_tracker[s];
        taken++;
        check(m_valid[t] && !m_ready[t], $sformatf("data for tracker %0d not expected", t));
        m_ready[t] = 1'b1;
        m_resp[t] = drv_error[s] ? RESP_SLVERR : RESP_OKAY;
        m_data[t] = drv_error[s] ? '0 : drv_data[s];
        m_arrival_cycle[t] = cycle;
        drv_valid[s] = 1'b0;
      end
    end
    check(taken <= 1, "more than one source taken in a cycle");

    if (prefetch_ack_valid) begin
      m_ready[prefetch_ack] = 1'b1;
      m_resp[prefetch_ack]  = RESP_OKAY;
      m_data[prefetch_ack]  = '0;
    end

    if (alloc_valid) begin
      int t = int'(free_index);
      check(!m_valid[t], $sformatf("o_free_index %0d is in use", t));
      m_valid[t] = 1'b1;
      m_id[t] = alloc.id;
      m_part[t] = alloc.part;
      m_beats[t] = alloc.error ? int'(alloc.len) + 1 : 1;
      m_sent[t] = 0;
      m_ready[t] = alloc.error;
      m_resp[t] = alloc.error ? RESP_SLVERR : RESP_OKAY;
      m_data[t] = '0;
      m_first_beat_cycle[t] = -1;
      m_order[alloc.id].push_back(t);
      alloc_log.push_back(t);
      m_held[alloc.part]++;
      m_free--;
      if (!alloc.error) begin
        if (drv_alloc_prefetch) pending_prefetch.push_back(t);
        else pending_data.push_back(t);
      end
      if (drv_alloc_directed) begin
        void'(alloc_queue.pop_front());
        void'(alloc_prefetch_queue.pop_front());
      end
    end
  endtask

  task automatic step(input int cycles = 1);
    repeat (cycles) begin
      @(negedge clk);
      drive();
      #4;
      sample ();
    end
  endtask

  task automatic reset_dut();
    model_reset();
    random_on = 1'b0;
    rready_pct = 100;
    alloc_valid = 1'b0;
    prefetch_ack_valid = 1'b0;
    src_valid = '0;
    rready = 1'b0;
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n  = 1'b1;
    errors = 0;
  endtask

  task automatic drain();
    int waited = 0;
    alloc_pct = 0;
    alloc_queue.delete();
    deliver_pct = 100;
    ack_pct = 100;
    rready_pct = 100;
    random_on = 1'b1;
    while (!model_empty() && waited < TIMEOUT) begin
      step();
      waited++;
    end
    check(model_empty(), "reads left outstanding after drain");
    step(4);
    check(!rvalid, "R valid with nothing outstanding");
    check(part_ok == '1, "o_part_ok not all set when idle");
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

  function automatic void queue_alloc(input int id, input int part, input bit error = 1'b0,
                                      input int len = 0, input bit prefetch = 1'b0);
    tracker_alloc_t a;
    a.id = axi_id_t'(id);
    a.part = part_t'(part);
    a.error = error;
    a.len = LEN_W'(len);
    alloc_queue.push_back(a);
    alloc_prefetch_queue.push_back(prefetch);
  endfunction

  function automatic int newest_tracker(input int id);
    return m_order[id][m_order[id].size()-1];
  endfunction

  // Directed: an unloaded hit reaches R the cycle after its data is taken
  task automatic test_unloaded_hit();
    int t;
    reset_dut();
    for (int s = 0; s < SOURCES; s++) begin
      queue_alloc(3 + s, s);
      step(3);
      t = newest_tracker(3 + s);
      deliver_queue[s].push_back(t);
      deliver_error_queue[s].push_back(1'b0);
      step(4);
      check(m_first_beat_cycle[t] == m_arrival_cycle[t] + 1, $sformatf(
            "source %0d: data taken in cycle %0d, RVALID in cycle %0d",
            s,
            m_arrival_cycle[t],
            m_first_beat_cycle[t]
            ));
    end
    drain();
    finish_test("unloaded_hit");
  endtask

  // Directed: hits pass misses of other IDs, never of their own
  task automatic test_id_order();
    int a;
    int b;
    int c;
    reset_dut();
    queue_alloc(1, 0);
    queue_alloc(1, 0);
    queue_alloc(2, 0);
    step(5);
    a = m_order[1][0];
    b = m_order[1][1];
    c = m_order[2][0];
    deliver_queue[0].push_back(b);
    deliver_error_queue[0].push_back(1'b0);
    deliver_queue[2].push_back(c);
    deliver_error_queue[2].push_back(1'b0);
    step(10);
    check(m_first_beat_cycle[b] < 0, "second read of ID 1 sent before the first");
    check(m_first_beat_cycle[c] > 0, "read of ID 2 held behind a miss of ID 1");
    deliver_queue[1].push_back(a);
    deliver_error_queue[1].push_back(1'b1);
    step(10);
    check(m_first_beat_cycle[a] > 0 && m_first_beat_cycle[b] > m_first_beat_cycle[a],
          "ID 1 reads not sent in order");
    drain();
    finish_test("id_order");
  endtask

  // Directed: an error burst sits in its ID chain like any other read
  task automatic test_error_burst();
    int a;
    int e;
    int b;
    reset_dut();
    queue_alloc(5, 1);
    queue_alloc(5, 1, 1'b1, 3);
    queue_alloc(5, 1);
    queue_alloc(6, 2, 1'b1, 0);
    step(10);
    a = m_order[5][0];
    e = m_order[5][1];
    b = m_order[5][2];
    check(m_order[6].size() == 0, "single-beat error read of ID 6 not sent");
    deliver_queue[0].push_back(b);
    deliver_error_queue[0].push_back(1'b0);
    step(6);
    check(m_first_beat_cycle[e] < 0 && m_first_beat_cycle[b] < 0, "ID 5 chain sent out of order");
    deliver_queue[1].push_back(a);
    deliver_error_queue[1].push_back(1'b0);
    step(12);
    check(model_empty(), "ID 5 chain not complete");
    drain();
    finish_test("error_burst");
  endtask

  // Directed: prefetch completions return OKAY with zero data in ID order
  task automatic test_prefetch();
    reset_dut();
    queue_alloc(9, 4);
    queue_alloc(9, 4, 1'b0, 0, 1'b1);
    queue_alloc(9, 4, 1'b0, 0, 1'b1);
    step(8);
    check(m_order[9].size() == 3, "prefetch completion passed an older read of its ID");
    drain();
    finish_test("prefetch");
  endtask

  // Directed: one beat per cycle once the data of a long chain is buffered
  task automatic test_stream_rate();
    int span;
    reset_dut();
    rready_pct = 0;
    for (int i = 0; i < 96; i++) queue_alloc((i < 64) ? 7 : 8 + i % 4, i % PARTS);
    step(100);
    for (int i = 0; i < 96; i++) begin
      deliver_queue[i%SOURCES].push_back(alloc_log[i]);
      deliver_error_queue[i%SOURCES].push_back(1'b0);
    end
    step(40);
    rready_pct = 100;
    step(110);
    check(beats_seen == 96, $sformatf("%0d of 96 beats sent", beats_seen));
    if (beats_seen == 96) begin
      span = beat_cycles[95] - beat_cycles[0] + 1;
      check(span <= 98, $sformatf("96 buffered beats took %0d cycles", span));
    end
    drain();
    finish_test("stream_rate");
  endtask

  // Directed: a partition keeps its minimum while another fills the tracker
  task automatic test_part_limits();
    int hot_count;
    reset_dut();
    rready_pct = 0;
    for (int i = 0; i < TRACKERS; i++) queue_alloc(i % 16, 2);
    step(TRACKERS + 20);
    hot_count = m_held[2];
    check(hot_count == TRACKERS - (PARTS - 1) * TRACKER_PART_MIN, $sformatf(
          "busy partition took %0d entries", hot_count));
    check(!part_ok[2] && part_ok[0] && part_ok[15], "limit flags after filling one partition");
    alloc_queue.delete();
    alloc_prefetch_queue.delete();
    for (int p = 0; p < PARTS; p++) begin
      if (p != 2) for (int i = 0; i < TRACKER_PART_MIN; i++) queue_alloc(100 + p, p);
    end
    step(80);
    check(m_free == 0 && part_ok == '0, "tracker not full after every minimum was used");
    drain();
    finish_test("part_limits");
  endtask

  // Random traffic against the model
  task automatic test_random(input int seed, input int ids, input int rready, input int hot);
    reset_dut();
    void'($urandom(seed));
    alloc_pct = 60;
    id_range = ids;
    error_pct = 4;
    error_len_max = 6;
    prefetch_pct = 10;
    hot_part = seed % PARTS;
    hot_pct = hot;
    deliver_pct = 50;
    fill_error_pct = 5;
    ack_pct = 30;
    rready_pct = rready;
    random_on = 1'b1;
    step(4000);
    drain();
    finish_test($sformatf("random seed %0d ids %0d rready %0d hot %0d", seed, ids, rready, hot));
  endtask

  initial begin
    passed = 0;
    failed = 0;
    cycle = 0;
    alloc_pct = 0;
    id_range = 1;
    error_pct = 0;
    error_len_max = 0;
    prefetch_pct = 0;
    hot_part = 0;
    hot_pct = 0;
    deliver_pct = 0;
    fill_error_pct = 0;
    ack_pct = 0;
    test_unloaded_hit();
    test_id_order();
    test_error_burst();
    test_prefetch();
    test_stream_rate();
    test_part_limits();
    test_random(1, 4, 100, 0);
    test_random(2, 2, 60, 0);
    test_random(3, 64, 30, 50);
    test_random(4, 16, 90, 90);
    test_random(5, 1, 50, 20);
    test_random(6, 256, 10, 70);
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
