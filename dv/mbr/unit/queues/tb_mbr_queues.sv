// Unit testbench of the regulator's read and write queues
`timescale 1ns / 1ps

module tb_mbr_queues
  import crl_mbr_pkg::*;
#(
    parameter bit          WRITE = 1'b0,
    parameter int unsigned ID_W  = DEFAULT_ID_W,
    parameter int unsigned PARTS = DEFAULT_PARTS,
    parameter int unsigned DEPTH = DEFAULT_READ_DEPTH
);

  // Knobs, set by plusargs
  longint unsigned seed = 1;
  int cycles = 20000;
  int p_valid = 60;
  int p_wvalid = 70;
  int p_burst = 10;
  int p_grant = 70;
  int p_block = 5;
  int p_busy = 20;
  int p_ready = 85;
  int ids_used = 4;
  int parts_used = PARTS;
  int len_max = 3;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = !clk;

  // DUT signals
  logic                      avalid;
  logic                      aready;
  logic         [  ID_W-1:0] aid;
  addr_fields_t              afields;
  logic                      wvalid;
  logic                      wready;
  logic         [DATA_W-1:0] wdata;
  logic         [STRB_W-1:0] wstrb;
  logic         [ PARTS-1:0] credit;
  logic         [HASHES-1:0] hash_blocked;
  logic                      slot_busy;
  logic                      issue_ready;
  logic         [ PARTS-1:0] eligible;
  logic         [ PARTS-1:0] grant;
  logic         [  ID_W-1:0] issue_id;
  addr_fields_t              issue_fields;
  logic                      issue_burst;
  logic                      wbeat_valid;
  write_beat_t               wbeat;

  if (WRITE) begin : g_write
    crl_mbr_write_queues #(
        .ID_W (ID_W),
        .PARTS(PARTS),
        .DEPTH(DEPTH)
    ) u_dut (
        .i_clk         (clk),
        .i_rst_n       (rst_n),
        .i_s_awvalid   (avalid),
        .o_s_awready   (aready),
        .i_s_awid      (aid),
        .i_s_aw        (afields),
        .i_s_wvalid    (wvalid),
        .o_s_wready    (wready),
        .i_s_wdata     (wdata),
        .i_s_wstrb     (wstrb),
        .o_credit      (credit),
        .i_hash_blocked(hash_blocked),
        .i_slot_busy   (slot_busy),
        .i_issue_ready (issue_ready),
        .o_eligible    (eligible),
        .i_grant       (grant),
        .o_issue_id    (issue_id),
        .o_issue_fields(issue_fields),
        .o_issue_burst (issue_burst),
        .o_wbeat_valid (wbeat_valid),
        .o_wbeat       (wbeat)
    );
  end else begin : g_read
    crl_mbr_read_queues #(
        .ID_W (ID_W),
        .PARTS(PARTS),
        .DEPTH(DEPTH)
    ) u_dut (
        .i_clk         (clk),
        .i_rst_n       (rst_n),
        .i_s_arvalid   (avalid),
        .o_s_arready   (aready),
        .i_s_arid      (aid),
        .i_s_ar        (afields),
        .o_credit      (credit),
        .i_hash_blocked(hash_blocked),
        .i_slot_busy   (slot_busy),
        .i_issue_ready (issue_ready),
        .o_eligible    (eligible),
        .i_grant       (grant),
        .o_issue_id    (issue_id),
        .o_issue_fields(issue_fields),
        .o_issue_burst (issue_burst)
    );
    assign wready = 1'b0;
    assign wbeat_valid = 1'b0;
    assign wbeat = '0;
  end

  // Random numbers, xorshift so a seed gives the same run on every simulator
  longint unsigned rng_state;

  function automatic int unsigned rnd();
    rng_state = rng_state ^ (rng_state << 13);
    rng_state = rng_state ^ (rng_state >> 7);
    rng_state = rng_state ^ (rng_state << 17);
    return int'(rng_state[40:9]);
  endfunction

  function automatic int range(input int low, input int high);
    int unsigned span;
    if (high <= low) return low;
    span = high - low + 1;
    return low + int'(rnd() % span);
  endfunction

  function automatic bit chance(input int percent);
    return int'(rnd() % 100) < percent;
  endfunction

  // Reference model
  typedef struct {
    logic [ID_W-1:0] id;
    addr_fields_t    fields;
    int              seq;
    int              beats_needed;
    int              beats_taken;
    write_beat_t     beat;
  } record_t;

  record_t records[int];
  int queue[PARTS][$];
  int order[$];
  int next_record = 0;
  int next_seq = 0;
  bit parked = 1'b0;
  int parked_record;
  logic [PARTS-1:0] expect_credit = '0;
  bit expect_wbeat_valid = 1'b0;
  write_beat_t expect_wbeat;
  logic [PARTS-1:0] expect_eligible;

  // Statistics
  int errors = 0;
  int stat_accepted = 0;
  int stat_granted = 0;
  int stat_parked = 0;
  int stat_held_by_order = 0;
  int stat_bursts = 0;
  int stat_beats = 0;

  function automatic logic [3:0] fold_id(input logic [ID_W-1:0] id);
    logic [31:0] wide;
    logic [ 3:0] folded;
    wide   = 32'(id);
    folded = '0;
    for (int k = 0; k < 8; k++) folded = folded ^ wide[4*k+:4];
    return folded;
  endfunction

  function automatic int part_of(input int r);
    return int'(records[r].fields.user) % PARTS;
  endfunction

  // A request waits while an older one of its ID is held in any queue
  function automatic bit older_same_id(input int r);
    for (int p = 0; p < PARTS; p++) begin
      for (int k = 0; k < queue[p].size(); k++) begin
        if (records[queue[p][k]].id == records[r].id && records[queue[p][k]].seq < records[r].seq)
          return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic void model_eligible();
    for (int p = 0; p < PARTS; p++) begin
      expect_eligible[p] = 1'b0;
      if (queue[p].size() != 0) begin
        int r;
        bit burst;
        r = queue[p][0];
        burst = records[r].fields.len != '0;
        expect_eligible[p] = records[r].beats_taken == records[r].beats_needed && !older_same_id(r)
            && !hash_blocked[fold_id(records[r].id)] && issue_ready && !(burst && slot_busy);
        if (records[r].beats_taken == records[r].beats_needed && older_same_id(r)) begin
          stat_held_by_order++;
        end
      end
    end
  endfunction

  function automatic void error(input string text);
    errors++;
    if (errors <= 20) $display("ERROR %0t: %s", $time, text);
  endfunction

  // Stimulus of one cycle, AXI valids held until their handshake
  bit a_taken = 1'b0;
  bit w_taken = 1'b0;

  task automatic drive();
    if (avalid && !a_taken) begin
      // held request stays
    end else if (chance(p_valid)) begin
      avalid = 1'b1;
      aid = ID_W'(range(0, ids_used - 1));
      afields.addr = {16'(rnd()), 32'(rnd())};
      afields.len = chance(p_burst) ? LEN_W'(range(1, len_max)) : '0;
      afields.size = 3'(rnd());
      afields.burst = 2'(rnd());
      afields.lock = 1'(rnd());
      afields.cache = 4'(rnd());
      afields.prot = 3'(rnd());
      afields.qos = 4'(rnd());
      afields.user = PART_W'(range(0, parts_used - 1));
    end else begin
      avalid = 1'b0;
    end
    if (wvalid && !w_taken) begin
      // held beat stays
    end else if (chance(p_wvalid)) begin
      wvalid = 1'b1;
      for (int k = 0; k < DATA_W / 32; k++) wdata[32*k+:32] = rnd();
      for (int k = 0; k < STRB_W / 32; k++) wstrb[32*k+:32] = rnd();
    end else begin
      wvalid = 1'b0;
    end
    for (int h = 0; h < HASHES; h++) hash_blocked[h] = chance(p_block);
    slot_busy   = chance(p_busy);
    issue_ready = chance(p_ready);
  endtask

  task automatic check_outputs(input int cycle);
    model_eligible();
    if (aready !== !parked) error($sformatf("cycle %0d: address ready %b", cycle, aready));
    if (WRITE && wready !== (order.size() != 0)) begin
      error($sformatf("cycle %0d: WREADY %b, %0d writes wait", cycle, wready, order.size()));
    end
    if (credit !== expect_credit) begin
      error($sformatf("cycle %0d: credit %h, expected %h", cycle, credit, expect_credit));
    end
    if (eligible !== expect_eligible) begin
      error($sformatf("cycle %0d: eligible %h, expected %h", cycle, eligible, expect_eligible));
    end
    if (WRITE && wbeat_valid !== expect_wbeat_valid) begin
      error($sformatf("cycle %0d: beat valid %b", cycle, wbeat_valid));
    end
    if (WRITE && expect_wbeat_valid && wbeat !== expect_wbeat) begin
      error($sformatf("cycle %0d: beat data differs", cycle));
    end
  endtask

  task automatic choose_grant();
    int count;
    int pick;
    grant = '0;
    count = $countones(expect_eligible);
    if (count != 0 && chance(p_grant)) begin
      pick = range(0, count - 1);
      for (int p = 0; p < PARTS; p++) begin
        if (expect_eligible[p]) begin
          if (pick == 0) grant[p] = 1'b1;
          pick--;
        end
      end
    end
  endtask

  task automatic check_issue(input int cycle);
    for (int p = 0; p < PARTS; p++) begin
      if (grant[p]) begin
        int r;
        r = queue[p][0];
        if (issue_id !== records[r].id || issue_fields !== records[r].fields ||
            issue_burst !== (records[r].fields.len != '0)) begin
          error($sformatf(
                "cycle %0d: issue of partition %0d is id %h, expected %h",
                cycle,
                p,
                issue_id,
                records[r].id
                ));
        end
      end
    end
    if (grant == '0 && (issue_id !== '0 || issue_burst !== 1'b0)) begin
      error($sformatf("cycle %0d: issue bus not zero without a grant", cycle));
    end
  endtask

  // Model step at the clock edge
  task automatic update();
    bit handshake;
    bit have_new;
    int r;
    int p;

    handshake = avalid && aready;
    a_taken = handshake;
    w_taken = wvalid && wready;
    expect_credit = grant;
    expect_wbeat_valid = 1'b0;
    for (int g = 0; g < PARTS; g++) begin
      if (grant[g]) begin
        r = queue[g].pop_front();
        stat_granted++;
        if (WRITE && records[r].fields.len == '0) begin
          expect_wbeat_valid = 1'b1;
          expect_wbeat = records[r].beat;
        end
      end
    end

    if (WRITE && wvalid && wready) begin
      r = order[0];
      records[r].beats_taken++;
      stat_beats++;
      if (records[r].fields.len == '0) records[r].beat = '{strb: wstrb, data: wdata};
      if (records[r].beats_taken == records[r].beats_needed) r = order.pop_front();
    end

    have_new = 1'b0;
    if (parked) begin
      r = parked_record;
      have_new = 1'b1;
    end else if (handshake) begin
      r = next_record++;
      records[r] = '{
          id: aid,
          fields: afields,
          seq: 0,
          beats_needed: WRITE ? int'(afields.len) + 1 : 0,
          beats_taken: 0,
          beat: '0
      };
      have_new = 1'b1;
    end
    if (have_new) begin
      p = part_of(r);
      if (queue[p].size() < DEPTH) begin
        records[r].seq = next_seq++;
        queue[p].push_back(r);
        if (WRITE) order.push_back(r);
        parked = 1'b0;
        stat_accepted++;
        if (records[r].fields.len != '0) stat_bursts++;
      end else begin
        if (!parked) stat_parked++;
        parked = 1'b1;
        parked_record = r;
      end
    end
  endtask

  initial begin
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("cycles=%d", cycles));
    void'($value$plusargs("p_valid=%d", p_valid));
    void'($value$plusargs("p_wvalid=%d", p_wvalid));
    void'($value$plusargs("p_burst=%d", p_burst));
    void'($value$plusargs("p_grant=%d", p_grant));
    void'($value$plusargs("p_block=%d", p_block));
    void'($value$plusargs("p_busy=%d", p_busy));
    void'($value$plusargs("p_ready=%d", p_ready));
    void'($value$plusargs("ids_used=%d", ids_used));
    void'($value$plusargs("parts_used=%d", parts_used));
    void'($value$plusargs("len_max=%d", len_max));
    rng_state = seed * 64'h9E37_79B9_7F4A_7C15 + 64'h1234_5678;

    avalid = 1'b0;
    aid = '0;
    afields = '0;
    wvalid = 1'b0;
    wdata = '0;
    wstrb = '0;
    hash_blocked = '0;
    slot_busy = 1'b0;
    issue_ready = 1'b0;
    grant = '0;

    repeat (4) @(posedge clk);
    #0.2;
    if (aready !== 1'b0 || wready !== 1'b0) error("ready during reset");
    @(posedge clk);
    #0.1 rst_n = 1'b1;

    for (int cycle = 0; cycle < cycles; cycle++) begin
      drive();
      #0.2;
      check_outputs(cycle);
      choose_grant();
      #0.2;
      check_issue(cycle);
      update();
      @(posedge clk);
      #0.1;
    end

    $display("accepted %0d, granted %0d, parked %0d, held by ID order %0d, bursts %0d, beats %0d",
             stat_accepted, stat_granted, stat_parked, stat_held_by_order, stat_bursts, stat_beats);
    if (stat_granted == 0 || stat_held_by_order == 0) error("stimulus reached too little");
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED, %0d errors", errors);
    $finish;
  end

endmodule
