// Random legal traffic for the regulator properties
module tb_crl_mbr_formal;
  import crl_mbr_pkg::*;

  localparam int unsigned ID_W = 1;
  localparam int unsigned PARTS = 2;
  localparam int unsigned IDS = 1 << ID_W;
  localparam int unsigned CONTROLLER_MAX = 7;
  localparam int unsigned DRAIN_CYCLES = 3000;

  // Cycles a watched request may wait for its issue or its error response
  localparam int unsigned WATCH_BOUND = 1500;

  logic clk = 1'b0;
  logic rst_n;

  always #5 clk = !clk;

  // Upstream
  logic              s_awvalid;
  logic              s_awready;
  logic [  ID_W-1:0] s_awid;
  logic [ADDR_W-1:0] s_awaddr;
  logic [ LEN_W-1:0] s_awlen;
  logic [       2:0] s_awsize;
  logic [       1:0] s_awburst;
  logic              s_awlock;
  logic [       3:0] s_awcache;
  logic [       2:0] s_awprot;
  logic [       3:0] s_awqos;
  logic [PART_W-1:0] s_awuser;
  logic              s_wvalid;
  logic              s_wready;
  logic [DATA_W-1:0] s_wdata;
  logic [STRB_W-1:0] s_wstrb;
  logic              s_wlast;
  logic              s_bvalid;
  logic              s_bready;
  logic [  ID_W-1:0] s_bid;
  logic [       1:0] s_bresp;
  logic              s_arvalid;
  logic              s_arready;
  logic [  ID_W-1:0] s_arid;
  logic [ADDR_W-1:0] s_araddr;
  logic [ LEN_W-1:0] s_arlen;
  logic [       2:0] s_arsize;
  logic [       1:0] s_arburst;
  logic              s_arlock;
  logic [       3:0] s_arcache;
  logic [       2:0] s_arprot;
  logic [       3:0] s_arqos;
  logic [PART_W-1:0] s_aruser;
  logic              s_rvalid;
  logic              s_rready;
  logic [  ID_W-1:0] s_rid;
  logic [DATA_W-1:0] s_rdata;
  logic [       1:0] s_rresp;
  logic              s_rlast;
  logic [ PARTS-1:0] rd_credit;
  logic [ PARTS-1:0] wr_credit;

  // Controller
  logic              m_awvalid;
  logic              m_awready;
  logic [  ID_W-1:0] m_awid;
  logic [ADDR_W-1:0] m_awaddr;
  logic [ LEN_W-1:0] m_awlen;
  logic [       2:0] m_awsize;
  logic [       1:0] m_awburst;
  logic              m_awlock;
  logic [       3:0] m_awcache;
  logic [       2:0] m_awprot;
  logic [       3:0] m_awqos;
  logic [PART_W-1:0] m_awuser;
  logic              m_wvalid;
  logic              m_wready;
  logic [DATA_W-1:0] m_wdata;
  logic [STRB_W-1:0] m_wstrb;
  logic              m_wlast;
  logic              m_bvalid;
  logic              m_bready;
  logic [  ID_W-1:0] m_bid;
  logic [       1:0] m_bresp;
  logic              m_arvalid;
  logic              m_arready;
  logic [  ID_W-1:0] m_arid;
  logic [ADDR_W-1:0] m_araddr;
  logic [ LEN_W-1:0] m_arlen;
  logic [       2:0] m_arsize;
  logic [       1:0] m_arburst;
  logic              m_arlock;
  logic [       3:0] m_arcache;
  logic [       2:0] m_arprot;
  logic [       3:0] m_arqos;
  logic [PART_W-1:0] m_aruser;
  logic              m_rvalid;
  logic              m_rready;
  logic [  ID_W-1:0] m_rid;
  logic [DATA_W-1:0] m_rdata;
  logic [       1:0] m_rresp;
  logic              m_rlast;

  // APB
  logic              apb_psel;
  logic              apb_penable;
  logic              apb_pwrite;
  logic [      11:0] apb_paddr;
  logic [      31:0] apb_pwdata;
  logic [       3:0] apb_pstrb;
  logic [       2:0] apb_pprot;
  logic              apb_pready;
  logic [      31:0] apb_prdata;
  logic              apb_pslverr;
  logic              irq;

  crl_mbr_formal #(
      .ID_W       (ID_W),
      .PARTS      (PARTS),
      .READ_DEPTH (2),
      .WRITE_DEPTH(2)
  ) u_harness (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_s_awvalid  (s_awvalid),
      .o_s_awready  (s_awready),
      .i_s_awid     (s_awid),
      .i_s_awaddr   (s_awaddr),
      .i_s_awlen    (s_awlen),
      .i_s_awsize   (s_awsize),
      .i_s_awburst  (s_awburst),
      .i_s_awlock   (s_awlock),
      .i_s_awcache  (s_awcache),
      .i_s_awprot   (s_awprot),
      .i_s_awqos    (s_awqos),
      .i_s_awuser   (s_awuser),
      .i_s_wvalid   (s_wvalid),
      .o_s_wready   (s_wready),
      .i_s_wdata    (s_wdata),
      .i_s_wstrb    (s_wstrb),
      .i_s_wlast    (s_wlast),
      .o_s_bvalid   (s_bvalid),
      .i_s_bready   (s_bready),
      .o_s_bid      (s_bid),
      .o_s_bresp    (s_bresp),
      .i_s_arvalid  (s_arvalid),
      .o_s_arready  (s_arready),
      .i_s_arid     (s_arid),
      .i_s_araddr   (s_araddr),
      .i_s_arlen    (s_arlen),
      .i_s_arsize   (s_arsize),
      .i_s_arburst  (s_arburst),
      .i_s_arlock   (s_arlock),
      .i_s_arcache  (s_arcache),
      .i_s_arprot   (s_arprot),
      .i_s_arqos    (s_arqos),
      .i_s_aruser   (s_aruser),
      .o_s_rvalid   (s_rvalid),
      .i_s_rready   (s_rready),
      .o_s_rid      (s_rid),
      .o_s_rdata    (s_rdata),
      .o_s_rresp    (s_rresp),
      .o_s_rlast    (s_rlast),
      .o_rd_credit  (rd_credit),
      .o_wr_credit  (wr_credit),
      .o_m_awvalid  (m_awvalid),
      .i_m_awready  (m_awready),
      .o_m_awid     (m_awid),
      .o_m_awaddr   (m_awaddr),
      .o_m_awlen    (m_awlen),
      .o_m_awsize   (m_awsize),
      .o_m_awburst  (m_awburst),
      .o_m_awlock   (m_awlock),
      .o_m_awcache  (m_awcache),
      .o_m_awprot   (m_awprot),
      .o_m_awqos    (m_awqos),
      .o_m_awuser   (m_awuser),
      .o_m_wvalid   (m_wvalid),
      .i_m_wready   (m_wready),
      .o_m_wdata    (m_wdata),
      .o_m_wstrb    (m_wstrb),
      .o_m_wlast    (m_wlast),
      .i_m_bvalid   (m_bvalid),
      .o_m_bready   (m_bready),
      .i_m_bid      (m_bid),
      .i_m_bresp    (m_bresp),
      .o_m_arvalid  (m_arvalid),
      .i_m_arready  (m_arready),
      .o_m_arid     (m_arid),
      .o_m_araddr   (m_araddr),
      .o_m_arlen    (m_arlen),
      .o_m_arsize   (m_arsize),
      .o_m_arburst  (m_arburst),
      .o_m_arlock   (m_arlock),
      .o_m_arcache  (m_arcache),
      .o_m_arprot   (m_arprot),
      .o_m_arqos    (m_arqos),
      .o_m_aruser   (m_aruser),
      .i_m_rvalid   (m_rvalid),
      .o_m_rready   (m_rready),
      .i_m_rid      (m_rid),
      .i_m_rdata    (m_rdata),
      .i_m_rresp    (m_rresp),
      .i_m_rlast    (m_rlast),
      .i_apb_psel   (apb_psel),
      .i_apb_penable(apb_penable),
      .i_apb_pwrite (apb_pwrite),
      .i_apb_paddr  (apb_paddr),
      .i_apb_pwdata (apb_pwdata),
      .i_apb_pstrb  (apb_pstrb),
      .i_apb_pprot  (apb_pprot),
      .o_apb_pready (apb_pready),
      .o_apb_prdata (apb_prdata),
      .o_apb_pslverr(apb_pslverr),
      .o_irq        (irq)
  );

  // Testbench state
  int cycles;
  bit traffic_on;
  int w_owed;
  int controller_reads[IDS];
  int controller_writes[IDS];
  int apb_phase;
  int watched[2];
  int issued[2];
  int errors[2];
  int apb_writes;
  int held_off;

  function automatic logic [ADDR_W-1:0] random_addr(bit mark, bit follow);
    logic [ADDR_W-1:0] addr;
    addr = {$urandom, $urandom};
    addr[0] = mark;
    addr[1] = follow;
    return addr;
  endfunction

  function automatic logic [LEN_W-1:0] random_len();
    return $urandom_range(7) == 0 ? LEN_W'($urandom_range(1, 5)) : '0;
  endfunction

  // A new request may carry the mark only while none of its channel is watched, and a follower
  // only while a single request is watched
  task automatic drive_ar();
    bit mark;
    bit follow;
    if (s_arvalid || !traffic_on || $urandom_range(9) >= 6) return;
    mark = !u_harness.held_r[0] && $urandom_range(3) == 0;
    follow = u_harness.held_r[0] && !u_harness.held_burst_r[0] && !u_harness.follow_r[0]
        && $urandom_range(1) == 0;
    s_arvalid = 1'b1;
    s_arid = follow ? u_harness.held_id_r[0] : ID_W'($urandom_range(IDS - 1));
    s_araddr = random_addr(mark, follow);
    s_arlen = follow ? '0 : random_len();
    s_arsize = 3'($urandom);
    s_arburst = 2'($urandom);
    s_arlock = 1'($urandom);
    s_arcache = 4'($urandom);
    s_arprot = 3'($urandom);
    s_arqos = 4'($urandom);
    s_aruser = PART_W'($urandom);
  endtask

  task automatic drive_aw();
    bit mark;
    bit follow;
    if (s_awvalid || !traffic_on || $urandom_range(9) >= 6) return;
    mark = !u_harness.held_r[1] && $urandom_range(3) == 0;
    follow = u_harness.held_r[1] && !u_harness.held_burst_r[1] && !u_harness.follow_r[1]
        && $urandom_range(1) == 0;
    s_awvalid = 1'b1;
    s_awid = follow ? u_harness.held_id_r[1] : ID_W'($urandom_range(IDS - 1));
    s_awaddr = random_addr(mark, follow);
    s_awlen = follow ? '0 : random_len();
    s_awsize = 3'($urandom);
    s_awburst = 2'($urandom);
    s_awlock = 1'($urandom);
    s_awcache = 4'($urandom);
    s_awprot = 3'($urandom);
    s_awqos = 4'($urandom);
    s_awuser = PART_W'($urandom);
  endtask

  task automatic drive_w();
    if (s_wvalid || w_owed == 0 || $urandom_range(3) == 0) return;
    s_wvalid = 1'b1;
    for (int k = 0; k < DATA_W / 32; k++) s_wdata[32*k+:32] = $urandom;
    s_wstrb = {$urandom, $urandom};
    s_wlast = 1'($urandom);
  endtask

  // The controller answers the requests it holds, in any ID order
  task automatic drive_controller();
    int id;
    m_arready = $urandom_range(3) != 0 && controller_reads[m_arid] < CONTROLLER_MAX;
    m_awready = $urandom_range(3) != 0 && controller_writes[m_awid] < CONTROLLER_MAX;
    m_wready  = $urandom_range(3) != 0;
    s_rready  = $urandom_range(4) != 0;
    s_bready  = $urandom_range(4) != 0;
    if (!m_rvalid && $urandom_range(2) == 0) begin
      id = $urandom_range(IDS - 1);
      if (controller_reads[id] != 0) begin
        m_rvalid = 1'b1;
        m_rid    = ID_W'(id);
        m_rdata  = {16{$urandom}};
        m_rresp  = $urandom_range(5) == 0 ? 2'b11 : 2'b00;
        m_rlast  = 1'b1;
      end
    end
    if (!m_bvalid && $urandom_range(2) == 0) begin
      id = $urandom_range(IDS - 1);
      if (controller_writes[id] != 0) begin
        m_bvalid = 1'b1;
        m_bid    = ID_W'(id);
        m_bresp  = $urandom_range(5) == 0 ? 2'b11 : 2'b00;
      end
    end
  endtask

  // Register writes keep MAX_RATE and PORT_RATE at an eighth of a beat per cycle or more,
  // whatever the strobes, so a partition is never starved for good
  task automatic drive_apb();
    int part;
    int pick;
    if (apb_phase == 1) begin
      apb_penable = 1'b1;
      apb_phase   = 2;
      return;
    end
    apb_psel    = 1'b0;
    apb_penable = 1'b0;
    apb_phase   = 0;
    if ($urandom_range(29) != 0) return;
    part = $urandom_range(PARTS - 1);
    pick = $urandom_range(7);
    apb_psel = 1'b1;
    apb_pwrite = pick != 7;
    apb_pstrb = $urandom_range(3) == 0 ? 4'($urandom) : 4'hf;
    apb_pprot = 3'($urandom);
    case (pick)
      0: begin
        apb_paddr  = 12'h100 + 12'(64 * part);
        apb_pwdata = $urandom_range(16'h3fff);
      end
      1: begin
        apb_paddr = 12'h104 + 12'(64 * part);
        apb_pwdata = $urandom_range(1) ? $urandom_range(16'h0200, 16'h0600) :
            $urandom_range(16'h0200, 16'h3fff);
      end
      2: begin
        apb_paddr  = 12'h108 + 12'(64 * part);
        apb_pwdata = $urandom_range(8);
      end
      3: begin
        apb_paddr  = 12'h10c + 12'(64 * part);
        apb_pwdata = $urandom_range(1);
      end
      4: begin
        apb_paddr  = 12'h008;
        apb_pwdata = $urandom_range(3) != 0;
      end
      5: begin
        apb_paddr  = 12'h00c;
        apb_pwdata = $urandom_range(16'h0200, 16'h3fff);
      end
      6: begin
        apb_paddr  = 12'h100 + 12'(64 * part) + 12'(4 * $urandom_range(4, 6));
        apb_pwdata = $urandom;
      end
      default: begin
        apb_paddr  = 12'($urandom_range(16'h017f));
        apb_pwdata = $urandom;
      end
    endcase
    apb_phase = 1;
  endtask

  // Handshakes of the cycle, taken just before the clock edge and applied after it
  bit ar_took;
  bit aw_took;
  bit w_took;
  bit m_ar_took;
  bit m_aw_took;
  bit m_r_took;
  bit m_b_took;
  logic [ID_W-1:0] m_ar_id_took;
  logic [ID_W-1:0] m_aw_id_took;

  task automatic sample ();
    ar_took = s_arvalid && s_arready;
    aw_took = s_awvalid && s_awready;
    w_took = s_wvalid && s_wready;
    m_ar_took = m_arvalid && m_arready;
    m_aw_took = m_awvalid && m_awready;
    m_r_took = m_rvalid && m_rready;
    m_b_took = m_bvalid && m_bready;
    m_ar_id_took = m_arid;
    m_aw_id_took = m_awid;
    if (apb_phase == 2 && apb_pwrite) apb_writes++;
    for (int p = 0; p < PARTS; p++) begin
      if (u_harness.ref_enable_r && u_harness.ref_limit_r[p] && u_harness.ref_max_level_r[p] < 0
          && (u_harness.u_dut.rd_eligible[p] || u_harness.u_dut.wr_eligible[p])) begin
        held_off++;
      end
    end
    for (int c = 0; c < 2; c++) begin
      if (u_harness.accept[c] && u_harness.accept_mark[c]) watched[c]++;
      if (u_harness.out[c]) issued[c]++;
      if (u_harness.error_end[c]) errors[c]++;
    end
  endtask

  task automatic apply();
    if (ar_took) s_arvalid = 1'b0;
    if (aw_took) begin
      s_awvalid = 1'b0;
      w_owed += int'(s_awlen) + 1;
    end
    if (w_took) begin
      s_wvalid = 1'b0;
      w_owed--;
    end
    if (m_ar_took) controller_reads[m_ar_id_took]++;
    if (m_aw_took) controller_writes[m_aw_id_took]++;
    if (m_r_took) begin
      controller_reads[m_rid]--;
      m_rvalid = 1'b0;
    end
    if (m_b_took) begin
      controller_writes[m_bid]--;
      m_bvalid = 1'b0;
    end
  endtask

  initial begin
    int seed;
    bit drained;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 4000;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    rst_n = 1'b0;
    {s_arvalid, s_arid, s_araddr, s_arlen, s_arsize, s_arburst, s_arlock, s_arcache} = '0;
    {s_arprot, s_arqos, s_aruser} = '0;
    {s_awvalid, s_awid, s_awaddr, s_awlen, s_awsize, s_awburst, s_awlock, s_awcache} = '0;
    {s_awprot, s_awqos, s_awuser} = '0;
    {s_wvalid, s_wdata, s_wstrb, s_wlast, s_rready, s_bready} = '0;
    {m_arready, m_awready, m_wready} = '0;
    {m_rvalid, m_rid, m_rdata, m_rresp, m_rlast, m_bvalid, m_bid, m_bresp} = '0;
    {apb_psel, apb_penable, apb_pwrite, apb_paddr, apb_pwdata, apb_pstrb, apb_pprot} = '0;
    w_owed = 0;
    apb_phase = 0;
    apb_writes = 0;
    held_off = 0;
    for (int i = 0; i < IDS; i++) begin
      controller_reads[i]  = 0;
      controller_writes[i] = 0;
    end
    for (int c = 0; c < 2; c++) begin
      watched[c] = 0;
      issued[c]  = 0;
      errors[c]  = 0;
    end

    repeat (4) @(posedge clk);
    #1 rst_n = 1'b1;
    traffic_on = 1'b1;

    // Traffic, then a drain in which only the controller and the W beats still move
    for (int c = 0; c < cycles + DRAIN_CYCLES; c++) begin
      if (c == cycles) traffic_on = 1'b0;
      drive_ar();
      drive_aw();
      drive_w();
      drive_controller();
      drive_apb();
      #7 sample ();
      @(posedge clk);
      #1 apply();
    end

    drained = u_harness.held_r == '0;
    for (int c = 0; c < 2; c++) begin
      for (int i = 0; i < IDS; i++) begin
        drained &= u_harness.single_r[c][i] == '0 && u_harness.burst_r[c][i] == '0;
      end
    end

    $display("watched AR %0d AW %0d, issued AR %0d AW %0d, error responses R %0d B %0d",
             watched[0], watched[1], issued[0], issued[1], errors[0], errors[1]);
    $display("%0d APB writes, %0d cycles with an eligible head in class NONE", apb_writes,
             held_off);
    if (!drained) $error("requests still held after the drain");
    else if (watched[0] == 0 || watched[1] == 0 || issued[0] == 0 || issued[1] == 0
        || errors[0] == 0 || errors[1] == 0 || apb_writes == 0 || held_off == 0) begin
      $error("traffic missed a kind of request");
    end else begin
      $display("TEST PASSED");
    end
    $finish;
  end

  // Properties in simulation
  // Same-ID order towards the controller
  for (genvar c = 0; c < 2; c++) begin : g_channel
    a_same_id_order :
    assert property (@(posedge clk) disable iff (!rst_n)
        u_harness.out[c] && u_harness.out_follow[c]
        |-> u_harness.follow_r[c] && !u_harness.follow_wait_r[c]);

    // Issued once, answered once, and never lost
    a_issued_once :
    assert property (@(posedge clk) disable iff (!rst_n)
        u_harness.out[c] && u_harness.out_mark[c]
        |-> u_harness.held_r[c] && !u_harness.held_burst_r[c]
        ##1 !(u_harness.out[c] && u_harness.out_mark[c]) until u_harness.held_r[c]);
    a_no_burst_out :
    assert property (@(posedge clk) disable iff (!rst_n) u_harness.out[c] |-> !u_harness.out_burst[c]);
    a_held_once :
    assert property (@(posedge clk) disable iff (!rst_n) u_harness.copies_ok[c]);
    a_error_expected :
    assert property (@(posedge clk) disable iff (!rst_n)
        u_harness.error_end[c] |-> u_harness.burst_r[c][u_harness.back_id[c]] != '0);
    a_error_length :
    assert property (@(posedge clk) disable iff (!rst_n)
        u_harness.held_r[c] && u_harness.held_burst_r[c] && u_harness.error_beat[c]
        && u_harness.back_id[c] == u_harness.held_id_r[c] && u_harness.ahead_r[c] == '0
        |-> u_harness.back_last[c] == (u_harness.sent_r[c] == u_harness.held_beats_r[c]));
    a_error_together :
    assert property (@(posedge clk) disable iff (!rst_n)
        u_harness.held_r[c] && u_harness.held_burst_r[c] && u_harness.ahead_r[c] == '0
        && u_harness.sent_r[c] != '0 && u_harness.back[c]
        |-> u_harness.error_beat[c] && u_harness.back_id[c] == u_harness.held_id_r[c]);
    a_watched_leaves :
    assert property (@(posedge clk) disable iff (!rst_n)
        u_harness.accept[c] && u_harness.accept_mark[c]
        |=> ##[0:WATCH_BOUND] !u_harness.held_r[c]);
  end

  // Buckets and classes
  for (genvar p = 0; p < PARTS; p++) begin : g_part
    a_settings :
    assert property (@(posedge clk) disable iff (!rst_n) u_harness.settings_ok[p]);
    a_levels :
    assert property (@(posedge clk) disable iff (!rst_n) u_harness.levels_ok[p]);
    a_min_bucket :
    assert property (@(posedge clk) disable iff (!rst_n)
        1'b1 |=> u_harness.u_dut.min_level[p] >= LEVEL_FLOOR
        && u_harness.u_dut.min_level[p] <= level_t'({$past(
        u_harness.ref_burst_r[p]
    ), 12'd0}));
    a_max_bucket :
    assert property (@(posedge clk) disable iff (!rst_n)
        1'b1 |=> u_harness.u_dut.max_level[p] >= LEVEL_FLOOR
        && u_harness.u_dut.max_level[p] <= level_t'({$past(
        u_harness.ref_burst_r[p]
    ), 12'd0}));
    a_none_not_granted :
    assert property (@(posedge clk) disable iff (!rst_n)
        u_harness.rd_grant[p] || u_harness.wr_grant[p]
        |-> !(u_harness.ref_enable_r && u_harness.ref_limit_r[p]
              && u_harness.ref_max_level_r[p] < 0));
  end

  a_port_bucket :
  assert property (@(posedge clk) disable iff (!rst_n) u_harness.port_ok);

endmodule
