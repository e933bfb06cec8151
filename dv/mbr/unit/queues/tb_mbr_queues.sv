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
  bit script = 1'b0;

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
  bit early_valid = 1'b0;
  write_beat_t early_beat;
  bit deferred = 1'b0;

  // Statistics
  int errors = 0;
  int stat_accepted = 0;
  int stat_granted = 0;
  int stat_parked = 0;
  int stat_held_by_order = 0;
  int stat_bursts = 0;
  int stat_beats = 0;
  int stat_with_aw = 0;
  int stat_early = 0;
  int stat_early_waits = 0;
  int stat_early_burst = 0;
  int stat_early_parked = 0;
  int stat_deferred = 0;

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

  task automatic new_request();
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
  endtask

  task automatic new_beat();
    wvalid = 1'b1;
    for (int k = 0; k < DATA_W / 32; k++) wdata[32*k+:32] = rnd();
    for (int k = 0; k < STRB_W / 32; k++) wstrb[32*k+:32] = rnd();
  endtask

  // Directed steps, each applied after its gap once the channels it uses are free
  typedef struct {
    int gap;
    bit aw;
    int part;
    int len;
    bit w;
    bit grants;
  } step_t;

  step_t steps[$];
  int step_index = 0;
  int step_wait = 0;
  bit grants_on = 1'b1;

  function automatic void add_step(input int gap, input bit aw, input int part, input int len,
                                   input bit w, input bit grants);
    steps.push_back('{gap: gap, aw: aw, part: part % PARTS, len: len, w: w, grants: grants});
  endfunction

  function automatic void build_script();
    // W together with its AW
    add_step(2, 1, 0, 0, 1, 1);

    // One early beat, then its AW
    add_step(4, 0, 0, 0, 1, 1);
    add_step(2, 1, 1, 0, 0, 1);

    // A second early beat waits until the first has found its write
    add_step(4, 0, 0, 0, 1, 1);
    add_step(1, 0, 0, 0, 1, 1);
    add_step(3, 1, 2, 0, 0, 1);
    add_step(3, 1, 2, 0, 0, 1);

    // Early first beat of a three-beat burst
    add_step(4, 0, 0, 0, 1, 1);
    add_step(2, 1, 3, 2, 0, 1);
    add_step(1, 0, 0, 0, 1, 1);
    add_step(1, 0, 0, 0, 1, 1);

    // Full queue with grants held off, one more write parked and its beat sent early
    add_step(4, 1, 4, 0, 1, 0);
    repeat (DEPTH - 1) add_step(1, 1, 4, 0, 1, 0);
    add_step(2, 1, 4, 0, 0, 0);
    add_step(2, 0, 0, 0, 1, 0);
    add_step(3, 0, 0, 0, 0, 1);

    // A write with its beat reaches a full queue in the cycle its head issues
    add_step(20, 1, 5, 0, 1, 0);
    repeat (DEPTH - 1) add_step(1, 1, 5, 0, 1, 0);
    add_step(2, 1, 5, 0, 1, 1);
  endfunction

  task automatic drive_script();
    if (a_taken) avalid = 1'b0;
    if (w_taken) wvalid = 1'b0;
    step_wait++;
    if (step_index < steps.size()) begin
      step_t step;
      step = steps[step_index];
      if (step_wait >= step.gap && !(step.aw && avalid) && !(step.w && wvalid)) begin
        if (step.aw) begin
          new_request();
          afields.len  = LEN_W'(step.len);
          afields.user = PART_W'(step.part);
        end
        if (step.w) new_beat();
        grants_on = step.grants;
        step_index++;
        step_wait = 0;
      end
    end
  endtask

  task automatic drive();
    if (script) begin
      drive_script();
    end else begin
      if (avalid && !a_taken) begin
        // held request stays
      end else if (chance(p_valid)) begin
        new_request();
      end else begin
        avalid = 1'b0;
      end
      if (wvalid && !w_taken) begin
        // held beat stays
      end else if (chance(p_wvalid)) begin
        new_beat();
      end else begin
        wvalid = 1'b0;
      end
    end
    for (int h = 0; h < HASHES; h++) hash_blocked[h] = chance(p_block);
    slot_busy   = chance(p_busy);
    issue_ready = chance(p_ready);
  endtask

  task automatic check_outputs(input int cycle);
    model_eligible();
    if (aready !== !parked) error($sformatf("cycle %0d: address ready %b", cycle, aready));
    if (WRITE && wready !== ((order.size() != 0 || !early_valid) && !deferred)) begin
      error($sformatf(
            "cycle %0d: WREADY %b, %0d writes wait, early beat %b, late beat %b",
            cycle,
            wready,
            order.size(),
            early_valid,
            deferred
            ));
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
    if (count != 0 && grants_on && chance(p_grant)) begin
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

  // Model step at the clock edge. A W beat goes to the oldest write still waiting for beats,
  // else to the write entering its queue in this cycle, else into the early register, whose beat
  // goes to the next write to enter. A single write that enters a full queue in the cycle its
  // head issues has its beat written one cycle late, and WREADY is low in that cycle.
  task automatic update();
    bit handshake;
    bit have_new;
    bit enter;
    bit was_full;
    bit beat_for_new;
    write_beat_t beat;
    int r;
    int p;

    handshake = avalid && aready;
    a_taken = handshake;
    w_taken = wvalid && wready;
    expect_credit = grant;
    expect_wbeat_valid = 1'b0;
    deferred = 1'b0;
    if (WRITE && wvalid && !wready && early_valid) stat_early_waits++;

    // New request, parked or presented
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
    enter = 1'b0;
    was_full = 1'b0;
    if (have_new) begin
      p = part_of(r);
      was_full = queue[p].size() == DEPTH;
      enter = queue[p].size() - int'(grant[p]) < DEPTH;
    end

    // Grants
    for (int g = 0; g < PARTS; g++) begin
      if (grant[g]) begin
        int issued;
        issued = queue[g].pop_front();
        stat_granted++;
        if (WRITE && records[issued].fields.len == '0) begin
          expect_wbeat_valid = 1'b1;
          expect_wbeat = records[issued].beat;
        end
      end
    end

    // W beat
    beat_for_new = 1'b0;
    if (WRITE && w_taken) begin
      stat_beats++;
      beat = '{strb: wstrb, data: wdata};
      if (order.size() != 0) begin
        int owner;
        owner = order[0];
        records[owner].beats_taken++;
        if (records[owner].fields.len == '0) records[owner].beat = beat;
        if (records[owner].beats_taken == records[owner].beats_needed) owner = order.pop_front();
      end else if (enter) begin
        beat_for_new = 1'b1;
        stat_with_aw++;
      end else begin
        early_valid = 1'b1;
        early_beat  = beat;
        stat_early++;
      end
    end else if (WRITE && early_valid && enter) begin
      beat_for_new = 1'b1;
      beat = early_beat;
      early_valid = 1'b0;
      if (parked) stat_early_parked++;
      if (records[r].fields.len != '0) stat_early_burst++;
    end

    // New request enters its queue or parks
    if (have_new) begin
      if (enter) begin
        records[r].seq = next_seq++;
        queue[p].push_back(r);
        if (WRITE && beat_for_new) begin
          records[r].beats_taken = 1;
          if (records[r].fields.len == '0) begin
            records[r].beat = beat;
            deferred = was_full;
            if (was_full) stat_deferred++;
          end
        end
        if (WRITE && records[r].beats_taken < records[r].beats_needed) order.push_back(r);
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
    void'($value$plusargs("script=%d", script));
    rng_state = seed * 64'h9E37_79B9_7F4A_7C15 + 64'h1234_5678;
    if (script) build_script();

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
    if (WRITE) begin
      $display("beats with their AW %0d, early %0d, cycles a second one waited %0d", stat_with_aw,
               stat_early, stat_early_waits);
      $display("early beats of bursts %0d, of parked writes %0d, beats written late %0d",
               stat_early_burst, stat_early_parked, stat_deferred);
    end
    if (script) begin
      if (step_index != steps.size() || stat_granted != stat_accepted || stat_with_aw == 0 ||
          stat_early == 0 || stat_early_waits == 0 || stat_early_burst == 0 ||
          stat_early_parked == 0 || stat_deferred == 0) begin
        error("directed steps did not all take effect");
      end
    end else begin
      if (stat_granted == 0 || stat_held_by_order == 0) error("stimulus reached too little");
    end
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED, %0d errors", errors);
    $finish;
  end

endmodule
