// Random testbench of the ingress unit against a small tag pipeline model
module crl_ingress_tb;
  import crl_pkg::*;

  localparam int unsigned MSHRS = 48;
  localparam int unsigned LATENCY = 4;
  localparam int unsigned LINES = 6;
  localparam int unsigned TRAFFIC_CYCLES = 20000;
  localparam int unsigned DRAIN_CYCLES = 4000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic init_done = 1'b0;
  config_t config_q;

  logic aw_valid = 1'b0;
  logic aw_ready;
  logic [AXI_ID_W-1:0] aw_id;
  logic [ADDR_W-1:0] aw_addr;
  logic [LEN_W-1:0] aw_len;
  axi_user_t aw_user;
  logic w_valid = 1'b0;
  logic w_ready;
  logic [DATA_W-1:0] w_data;
  logic [STRB_W-1:0] w_strb;
  logic w_last;
  logic b_valid;
  logic b_ready = 1'b0;
  logic [AXI_ID_W-1:0] b_id;
  logic [1:0] b_resp;
  logic ar_valid = 1'b0;
  logic ar_ready;
  logic [AXI_ID_W-1:0] ar_id;
  logic [ADDR_W-1:0] ar_addr;
  logic [LEN_W-1:0] ar_len;
  axi_user_t ar_user;

  logic tracker_alloc_valid;
  tracker_alloc_t tracker_alloc;
  tracker_idx_t tracker_free_index = '0;
  logic [PARTS-1:0] tracker_part_ok = '1;

  logic grant = 1'b0;
  logic issue_valid;
  issue_op_t issue_op;
  logic wdata_rd_en = 1'b0;
  table_idx_t wdata_rd_entry = '0;
  write_line_t wdata;
  logic result_valid = 1'b0;
  t3_result_t result;

  logic [MSHRS-1:0] mshr_freed = '0;
  logic [PARTS-1:0] mshr_demand_ok = '1;
  logic [WBB_ENTRIES-1:0] wbb_wake = '0;
  logic [WBB_ENTRIES-1:0] wbb_freed = '0;
  logic [PARTS-1:0] wbb_part_ok = '1;
  logic [FILL_SLOTS-1:0] fill_freed = '0;
  logic [BANKS-1:0] bank_freed = '0;

  crl_ingress #(
      .MSHRS(MSHRS)
  ) dut (
      .i_clk                (clk),
      .i_rst_n              (rst_n),
      .i_init_done          (init_done),
      .i_config             (config_q),
      .i_s_awvalid          (aw_valid),
      .o_s_awready          (aw_ready),
      .i_s_awid             (aw_id),
      .i_s_awaddr           (aw_addr),
      .i_s_awlen            (aw_len),
      .i_s_awuser           (aw_user),
      .i_s_wvalid           (w_valid),
      .o_s_wready           (w_ready),
      .i_s_wdata            (w_data),
      .i_s_wstrb            (w_strb),
      .i_s_wlast            (w_last),
      .o_s_bvalid           (b_valid),
      .i_s_bready           (b_ready),
      .o_s_bid              (b_id),
      .o_s_bresp            (b_resp),
      .i_s_arvalid          (ar_valid),
      .o_s_arready          (ar_ready),
      .i_s_arid             (ar_id),
      .i_s_araddr           (ar_addr),
      .i_s_arlen            (ar_len),
      .i_s_aruser           (ar_user),
      .o_tracker_alloc_valid(tracker_alloc_valid),
      .o_tracker_alloc      (tracker_alloc),
      .i_tracker_free_index (tracker_free_index),
      .i_tracker_part_ok    (tracker_part_ok),
      .i_grant              (grant),
      .o_issue_valid        (issue_valid),
      .o_issue_op           (issue_op),
      .i_wdata_rd_en        (wdata_rd_en),
      .i_wdata_rd_entry     (wdata_rd_entry),
      .o_wdata              (wdata),
      .i_result_valid       (result_valid),
      .i_result             (result),
      .i_mshr_freed         (mshr_freed),
      .i_mshr_demand_ok     (mshr_demand_ok),
      .i_wbb_wake           (wbb_wake),
      .i_wbb_freed          (wbb_freed),
      .i_wbb_part_ok        (wbb_part_ok),
      .i_fill_freed         (fill_freed),
      .i_bank_freed         (bank_freed)
  );

  always #5 clk = ~clk;

  // Scoreboard, indexed by table entry
  typedef struct {
    int unsigned seq;
    issue_op_t   op;
    write_line_t line;
    wait_kind_e  wait_kind;
    int unsigned wait_index;
    int          woken_cycle;
  } expect_t;

  // Address handshakes not yet in the table, at most the one parked in the skid register
  typedef struct {
    issue_op_t op;
    write_line_t line;
    logic [AXI_ID_W-1:0] id;
    logic [LEN_W-1:0] len;
  } parked_t;

  expect_t table_q[TABLE_ENTRIES];
  parked_t ar_parked[$];
  parked_t aw_parked[$];
  int unsigned ar_parked_cycles = 0;
  int unsigned aw_parked_cycles = 0;
  bit table_busy[TABLE_ENTRIES];
  int unsigned line_order[LINES][$];
  bit in_pipe[TABLE_ENTRIES];
  bit ar_taken = 1'b0;
  bit aw_taken = 1'b0;
  bit w_taken = 1'b0;
  write_line_t w_queue[$];
  bit w_last_queue[$];
  logic [AXI_ID_W+1:0] b_queue[$];
  int unsigned pipe_entry[LATENCY+1];
  bit pipe_valid[LATENCY+1];
  int cycle = 0;
  int unsigned seq = 0;
  int unsigned errors = 0;
  int unsigned finished = 0;
  int unsigned replays = 0;
  int unsigned woken_waits = 0;
  int unsigned b_count = 0;
  int unsigned issues_per_part[PARTS];
  bit traffic = 1'b1;
  // Light load first, so that most requests pass the skid registers by, then heavy load
  int unsigned request_percent = 5;
  int unsigned passed_by = 0;

  // Expected op of an address handshake, before its kind and write fields
  function automatic issue_op_t request_op(input axi_user_t user, input logic [ADDR_W-1:0] addr);
    issue_op_t op = '0;
    op.join_build = user.join_build;
    op.line = addr[ADDR_W-1:OFFSET_W];
    op.part = user.part;
    op.core = user.core;
    op.signature = user.signature;
    return op;
  endfunction

  function automatic int unsigned line_slot(input line_addr_t line);
    return int'(line[2:0]) % LINES;
  endfunction

  function automatic bit wait_event(input wait_kind_e kind, input int unsigned index);
    case (kind)
      WAIT_MSHR_IDX: return mshr_freed[index];
      WAIT_WBB_IDX: return wbb_wake[index];
      WAIT_FILL_IDX: return fill_freed[index];
      WAIT_FILL_ANY: return (fill_freed != '0) || (mshr_freed != '0);
      WAIT_BANK: return bank_freed[index];
      default: return 1'b1;
    endcase
  endfunction

  task automatic fail(input string message);
    errors++;
    if (errors < 20) $display("ERROR cycle %0d: %s", cycle, message);
  endtask

  // Observe every handshake at the clock edge
  always @(posedge clk) begin
    if (rst_n) begin
      cycle++;

      if (ar_parked.size() != 0) ar_parked_cycles++;
      if (aw_parked.size() != 0) aw_parked_cycles++;
      if (ar_parked.size() != 0 && ar_ready) fail("AR ready while a read is parked");
      if (aw_parked.size() != 0 && aw_ready) fail("AW ready while a write is parked");

      if (ar_valid && ar_ready) begin
        automatic parked_t request;
        ar_taken = 1'b1;
        request.op = request_op(ar_user, ar_addr);
        request.op.kind = ar_user.prefetch ? REQ_PREFETCH : REQ_READ;
        request.id = ar_id;
        request.len = ar_len;
        ar_parked.push_back(request);
      end

      // A read enters the table and the tracker together
      if (tracker_alloc_valid) begin
        if (ar_parked.size() == 0) begin
          fail("tracker allocation without AR");
        end else begin
          automatic parked_t request = ar_parked.pop_front();
          if (tracker_alloc.id != request.id || tracker_alloc.error != (request.len != 0) ||
              tracker_alloc.len != request.len || tracker_alloc.part != request.op.part)
            fail("tracker allocation does not match AR");
          if (request.len == 0) begin
            automatic table_idx_t entry = dut.free_index;
            if (table_busy[entry]) fail("read took a busy entry");
            table_busy[entry] = 1'b1;
            table_q[entry].seq = seq;
            table_q[entry].op = request.op;
            table_q[entry].op.entry = entry;
            table_q[entry].op.tracker = tracker_free_index;
            table_q[entry].wait_kind = WAIT_NONE;
            line_order[line_slot(request.op.line)].push_back(seq);
            seq++;
          end
          tracker_free_index <= tracker_free_index + 1'b1;
        end
      end
      if (ar_valid && ar_ready && ar_parked.size() == 0) passed_by++;
      if (ar_parked.size() > 1) fail("more than one read held at the port");

      if (aw_valid && aw_ready) begin
        automatic parked_t request;
        aw_taken = 1'b1;
        request.line.data = {16{$urandom()}};
        case ($urandom_range(
            3
        ))
          0: request.line.strb = '1;
          1: request.line.strb = '0;
          default: request.line.strb = {$urandom(), $urandom()};
        endcase
        for (int beat = 0; beat <= int'(aw_len); beat++) begin
          w_queue.push_back(request.line);
          w_last_queue.push_back(beat == int'(aw_len));
        end
        b_queue.push_back({aw_id, (aw_len != 0) ? RESP_SLVERR : RESP_OKAY});
        request.op = request_op(aw_user, aw_addr);
        request.op.kind = REQ_WRITE;
        request.op.full_line = &request.line.strb;
        request.op.no_strobe = ~|request.line.strb;
        request.op.stash = aw_user.stash;
        request.id = aw_id;
        request.len = aw_len;
        aw_parked.push_back(request);
      end

      // A write enters the table and the write queue together
      if (dut.take_aw) begin
        if (aw_parked.size() == 0) begin
          fail("write queue push without AW");
        end else begin
          automatic parked_t request = aw_parked.pop_front();
          if (request.len == 0) begin
            automatic table_idx_t entry = dut.free_index;
            if (table_busy[entry]) fail("write took a busy entry");
            table_busy[entry] = 1'b1;
            table_q[entry].seq = seq;
            table_q[entry].op = request.op;
            table_q[entry].op.entry = entry;
            table_q[entry].line = request.line;
            table_q[entry].wait_kind = WAIT_NONE;
            line_order[line_slot(request.op.line)].push_back(seq);
            seq++;
          end
        end
      end
      if (aw_valid && aw_ready && aw_parked.size() == 0) passed_by++;
      if (aw_parked.size() > 1) fail("more than one write held at the port");

      if (w_valid && w_ready) begin
        w_taken = 1'b1;
        void'(w_queue.pop_front());
        void'(w_last_queue.pop_front());
      end

      if (b_valid && b_ready) begin
        if (b_queue.size() == 0) begin
          fail("B without a write");
        end else begin
          automatic logic [AXI_ID_W+1:0] expected = b_queue.pop_front();
          if ({b_id, b_resp} != expected) fail("B out of order or wrong response");
          b_count++;
        end
      end

      // Index waits may only issue after their event
      for (int i = 0; i < TABLE_ENTRIES; i++) begin
        if (table_busy[i] && table_q[i].woken_cycle < 0 && wait_event(
                table_q[i].wait_kind, table_q[i].wait_index
            )) begin
          table_q[i].woken_cycle = cycle;
        end
      end

      if (issue_valid) begin
        automatic int unsigned entry = int'(issue_op.entry);
        if (!table_busy[entry]) fail("issue of an empty entry");
        else if (issue_op != table_q[entry].op)
          fail($sformatf("issued op differs, entry %0d", entry));
        for (int i = 0; i < TABLE_ENTRIES; i++) begin
          if (in_pipe[i] && table_q[i].op.line == issue_op.line)
            fail("two ops of one line in the pipeline");
        end
        in_pipe[entry] = 1'b1;
        if (table_q[entry].wait_kind inside {WAIT_MSHR_IDX, WAIT_WBB_IDX, WAIT_FILL_IDX,
                                             WAIT_FILL_ANY, WAIT_BANK} &&
            (table_q[entry].woken_cycle < 0 || table_q[entry].woken_cycle + 3 > cycle))
          fail($sformatf("entry %0d issued before its wake", entry));
        if (table_q[entry].wait_kind != WAIT_NONE) woken_waits++;
        table_q[entry].wait_kind = WAIT_NONE;
        issues_per_part[issue_op.part]++;
      end

      // T2 write data read and T3 check
      if (pipe_valid[LATENCY] && table_q[pipe_entry[LATENCY]].op.kind == REQ_WRITE &&
          wdata != table_q[pipe_entry[LATENCY]].line)
        fail("write data differs");

      if (result_valid) begin
        automatic int unsigned entry = int'(result.entry);
        automatic int unsigned slot = line_slot(table_q[entry].op.line);
        in_pipe[entry] = 1'b0;
        if (result.done) begin
          if (line_order[slot].size() == 0 || line_order[slot][0] != table_q[entry].seq)
            fail($sformatf("line order broken at entry %0d", entry));
          else void'(line_order[slot].pop_front());
          table_busy[entry] = 1'b0;
          finished++;
        end else begin
          replays++;
          table_q[entry].wait_kind = result.wait_kind;
          table_q[entry].wait_index = result.wait_index;
          table_q[entry].woken_cycle = wait_event(result.wait_kind, result.wait_index) ? cycle : -1;
        end
      end
    end
  end

  // Drive the next cycle
  always @(negedge clk) begin
    automatic int unsigned done_percent = traffic ? 60 : 100;
    automatic wait_kind_e  wait_kind;

    // Pipeline model
    for (int s = LATENCY; s > 0; s--) begin
      pipe_valid[s] = pipe_valid[s-1];
      pipe_entry[s] = pipe_entry[s-1];
    end
    pipe_valid[0] = issue_valid;
    pipe_entry[0] = issue_op.entry;
    wdata_rd_en <= pipe_valid[LATENCY-1] && table_q[pipe_entry[LATENCY-1]].op.kind == REQ_WRITE;
    wdata_rd_entry <= table_idx_t'(pipe_entry[LATENCY-1]);
    result_valid <= pipe_valid[LATENCY];
    result.entry <= table_idx_t'(pipe_entry[LATENCY]);
    result.done <= ($urandom_range(99) < done_percent);
    wait_kind = wait_kind_e'($urandom_range(7));
    result.wait_kind <= wait_kind;
    case (wait_kind)
      WAIT_MSHR_IDX: result.wait_index <= WAIT_INDEX_W'($urandom_range(MSHRS - 1));
      WAIT_WBB_IDX: result.wait_index <= WAIT_INDEX_W'($urandom_range(WBB_ENTRIES - 1));
      WAIT_FILL_IDX, WAIT_BANK: result.wait_index <= WAIT_INDEX_W'($urandom_range(3));
      default: result.wait_index <= '0;
    endcase
    grant <= ($urandom_range(99) < 80);

    // Wake events
    mshr_freed <= ($urandom_range(7) == 0) ? (MSHRS'(1) << $urandom_range(MSHRS - 1)) : '0;
    wbb_wake <= ($urandom_range(7) == 0) ? WBB_ENTRIES'($urandom()) : '0;
    wbb_freed <= ($urandom_range(
        7
    ) == 0) ? (WBB_ENTRIES'(1) << $urandom_range(
        WBB_ENTRIES - 1
    )) : '0;
    fill_freed <= ($urandom_range(7) == 0) ? FILL_SLOTS'($urandom()) : '0;
    bank_freed <= ($urandom_range(7) == 0) ? BANKS'($urandom()) : '0;
    mshr_demand_ok <= ($urandom_range(3) == 0) ? PARTS'($urandom()) : '1;
    wbb_part_ok <= ($urandom_range(3) == 0) ? PARTS'($urandom()) : '1;
    tracker_part_ok <= ($urandom_range(9) == 0) ? PARTS'($urandom()) : '1;

    // Upstream requests, held until accepted
    if (!ar_valid || ar_taken) begin
      ar_taken = 1'b0;
      ar_valid <= traffic && ($urandom_range(99) < request_percent);
      ar_id <= AXI_ID_W'($urandom());
      ar_addr <= {ADDR_W'($urandom_range(LINES - 1)) << OFFSET_W} | ADDR_W'($urandom_range(63));
      ar_len <= ($urandom_range(19) == 0) ? LEN_W'($urandom_range(1, 3)) : '0;
      ar_user <= axi_user_t'($urandom());
      ar_user.part <= part_t'($urandom_range(3));
    end
    if (!aw_valid || aw_taken) begin
      aw_taken = 1'b0;
      aw_valid <= traffic && ($urandom_range(99) < request_percent);
      aw_id <= AXI_ID_W'($urandom());
      aw_addr <= ADDR_W'($urandom_range(LINES - 1)) << OFFSET_W;
      aw_len <= ($urandom_range(19) == 0) ? LEN_W'($urandom_range(1, 3)) : '0;
      aw_user <= axi_user_t'($urandom());
      aw_user.part <= part_t'($urandom_range(3));
    end
    if (!w_valid || w_taken) begin
      w_taken = 1'b0;
      w_valid <= (w_queue.size() != 0) && ($urandom_range(99) < 80);
      if (w_queue.size() != 0) begin
        w_data <= w_queue[0].data;
        w_strb <= w_queue[0].strb;
        w_last <= w_last_queue[0];
      end
    end
    b_ready <= ($urandom_range(99) < 70);
  end

  initial begin
    config_q = '0;
    config_q.weight[0] = 4'd3;
    config_q.weight[1] = 4'd1;
    config_q.weight[2] = 4'd0;
    config_q.weight[3] = 4'd2;
    for (int i = 0; i < TABLE_ENTRIES; i++) in_pipe[i] = 1'b0;
    for (int i = 0; i < TABLE_ENTRIES; i++) table_busy[i] = 1'b0;
    for (int s = 0; s <= LATENCY; s++) pipe_valid[s] = 1'b0;

    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (10) @(posedge clk);
    if (ar_ready || aw_ready || w_ready) fail("ready before init done");
    init_done <= 1'b1;

    repeat (TRAFFIC_CYCLES / 4) @(posedge clk);
    request_percent = 50;
    repeat (TRAFFIC_CYCLES - TRAFFIC_CYCLES / 4) @(posedge clk);
    traffic = 1'b0;
    repeat (DRAIN_CYCLES) @(posedge clk);

    if (seq != finished) fail($sformatf("%0d of %0d requests never finished", seq - finished, seq));
    if (b_queue.size() != 0) fail($sformatf("%0d B responses missing", b_queue.size()));
    if (ar_parked.size() != 0 || aw_parked.size() != 0) fail("requests left at the port");
    if (passed_by == 0) fail("no request passed a skid register by");
    if (ar_parked_cycles == 0 || aw_parked_cycles == 0)
      fail("no request waited in a skid register");
    if (dut.u_table.valid_r != '0) fail("table not empty after drain");
    $display("requests %0d finished %0d replays %0d waits woken %0d B %0d", seq, finished, replays,
             woken_waits, b_count);
    $display("cycles with a parked read %0d, with a parked write %0d, requests passed by %0d",
             ar_parked_cycles, aw_parked_cycles, passed_by);
    $display("issues per partition 0..3: %0d %0d %0d %0d", issues_per_part[0], issues_per_part[1],
             issues_per_part[2], issues_per_part[3]);
    if (errors != 0 || seq < 1000) begin
      $display("FAIL: %0d errors", errors);
      $fatal(1);
    end
    $display("PASS");
    $finish;
  end

endmodule
