// Memory-bandwidth regulator top: read and write queues, budgets, one arbiter per channel,
// downstream and registers
module crl_mbr
  import crl_mbr_pkg::*;
#(
    parameter int unsigned ID_W = DEFAULT_ID_W,
    parameter int unsigned PARTS = DEFAULT_PARTS,
    parameter int unsigned READ_DEPTH = DEFAULT_READ_DEPTH,
    parameter int unsigned WRITE_DEPTH = DEFAULT_WRITE_DEPTH
) (
    input logic i_clk,
    input logic i_rst_n,

    // Upstream write address
    input  logic              i_s_awvalid,
    output logic              o_s_awready,
    input  logic [  ID_W-1:0] i_s_awid,
    input  logic [ADDR_W-1:0] i_s_awaddr,
    input  logic [ LEN_W-1:0] i_s_awlen,
    input  logic [       2:0] i_s_awsize,
    input  logic [       1:0] i_s_awburst,
    input  logic              i_s_awlock,
    input  logic [       3:0] i_s_awcache,
    input  logic [       2:0] i_s_awprot,
    input  logic [       3:0] i_s_awqos,
    input  logic [PART_W-1:0] i_s_awuser,

    // Upstream write data
    input  logic              i_s_wvalid,
    output logic              o_s_wready,
    input  logic [DATA_W-1:0] i_s_wdata,
    input  logic [STRB_W-1:0] i_s_wstrb,
    input  logic              i_s_wlast,

    // Upstream write response
    output logic            o_s_bvalid,
    input  logic            i_s_bready,
    output logic [ID_W-1:0] o_s_bid,
    output logic [     1:0] o_s_bresp,

    // Upstream read address
    input  logic              i_s_arvalid,
    output logic              o_s_arready,
    input  logic [  ID_W-1:0] i_s_arid,
    input  logic [ADDR_W-1:0] i_s_araddr,
    input  logic [ LEN_W-1:0] i_s_arlen,
    input  logic [       2:0] i_s_arsize,
    input  logic [       1:0] i_s_arburst,
    input  logic              i_s_arlock,
    input  logic [       3:0] i_s_arcache,
    input  logic [       2:0] i_s_arprot,
    input  logic [       3:0] i_s_arqos,
    input  logic [PART_W-1:0] i_s_aruser,

    // Upstream read data
    output logic              o_s_rvalid,
    input  logic              i_s_rready,
    output logic [  ID_W-1:0] o_s_rid,
    output logic [DATA_W-1:0] o_s_rdata,
    output logic [       1:0] o_s_rresp,
    output logic              o_s_rlast,

    // Credits, one pulse per freed queue entry
    output logic [PARTS-1:0] o_rd_credit,
    output logic [PARTS-1:0] o_wr_credit,

    // Downstream write address
    output logic              o_m_awvalid,
    input  logic              i_m_awready,
    output logic [  ID_W-1:0] o_m_awid,
    output logic [ADDR_W-1:0] o_m_awaddr,
    output logic [ LEN_W-1:0] o_m_awlen,
    output logic [       2:0] o_m_awsize,
    output logic [       1:0] o_m_awburst,
    output logic              o_m_awlock,
    output logic [       3:0] o_m_awcache,
    output logic [       2:0] o_m_awprot,
    output logic [       3:0] o_m_awqos,
    output logic [PART_W-1:0] o_m_awuser,

    // Downstream write data
    output logic              o_m_wvalid,
    input  logic              i_m_wready,
    output logic [DATA_W-1:0] o_m_wdata,
    output logic [STRB_W-1:0] o_m_wstrb,
    output logic              o_m_wlast,

    // Downstream write response
    input  logic            i_m_bvalid,
    output logic            o_m_bready,
    input  logic [ID_W-1:0] i_m_bid,
    input  logic [     1:0] i_m_bresp,

    // Downstream read address
    output logic              o_m_arvalid,
    input  logic              i_m_arready,
    output logic [  ID_W-1:0] o_m_arid,
    output logic [ADDR_W-1:0] o_m_araddr,
    output logic [ LEN_W-1:0] o_m_arlen,
    output logic [       2:0] o_m_arsize,
    output logic [       1:0] o_m_arburst,
    output logic              o_m_arlock,
    output logic [       3:0] o_m_arcache,
    output logic [       2:0] o_m_arprot,
    output logic [       3:0] o_m_arqos,
    output logic [PART_W-1:0] o_m_aruser,

    // Downstream read data
    input  logic              i_m_rvalid,
    output logic              o_m_rready,
    input  logic [  ID_W-1:0] i_m_rid,
    input  logic [DATA_W-1:0] i_m_rdata,
    input  logic [       1:0] i_m_rresp,
    input  logic              i_m_rlast,

    // Registers
    input  logic                  i_apb_psel,
    input  logic                  i_apb_penable,
    input  logic                  i_apb_pwrite,
    input  logic [APB_ADDR_W-1:0] i_apb_paddr,
    input  logic [APB_DATA_W-1:0] i_apb_pwdata,
    input  logic [           3:0] i_apb_pstrb,
    input  logic [           2:0] i_apb_pprot,
    output logic                  o_apb_pready,
    output logic [APB_DATA_W-1:0] o_apb_prdata,
    output logic                  o_apb_pslverr,

    output logic o_irq
);

  // Upstream address fields
  addr_fields_t s_ar;
  addr_fields_t s_aw;

  always_comb begin
    s_ar.addr  = i_s_araddr;
    s_ar.len   = i_s_arlen;
    s_ar.size  = i_s_arsize;
    s_ar.burst = i_s_arburst;
    s_ar.lock  = i_s_arlock;
    s_ar.cache = i_s_arcache;
    s_ar.prot  = i_s_arprot;
    s_ar.qos   = i_s_arqos;
    s_ar.user  = i_s_aruser;

    s_aw.addr  = i_s_awaddr;
    s_aw.len   = i_s_awlen;
    s_aw.size  = i_s_awsize;
    s_aw.burst = i_s_awburst;
    s_aw.lock  = i_s_awlock;
    s_aw.cache = i_s_awcache;
    s_aw.prot  = i_s_awprot;
    s_aw.qos   = i_s_awqos;
    s_aw.user  = i_s_awuser;
  end

  // Read queues
  logic         [HASHES-1:0] rd_hash_blocked;
  logic                      rd_slot_busy;
  logic                      ar_ready;
  logic         [ PARTS-1:0] rd_eligible;
  logic         [ PARTS-1:0] rd_waiting;
  logic         [ PARTS-1:0] rd_grant;
  logic         [  ID_W-1:0] rd_issue_id;
  addr_fields_t              rd_issue_fields;
  logic                      rd_issue_burst;
  logic         [HASHES-1:0] rd_issue_hash;
  logic         [HASHES-1:0] rd_burst_hash;
  logic                      rd_issue;

  crl_mbr_read_queues #(
      .ID_W (ID_W),
      .PARTS(PARTS),
      .DEPTH(READ_DEPTH)
  ) u_read_queues (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_s_arvalid   (i_s_arvalid),
      .o_s_arready   (o_s_arready),
      .i_s_arid      (i_s_arid),
      .i_s_ar        (s_ar),
      .o_credit      (o_rd_credit),
      .i_hash_blocked(rd_hash_blocked),
      .i_slot_busy   (rd_slot_busy),
      .i_issue_ready (ar_ready),
      .o_eligible    (rd_eligible),
      .o_waiting     (rd_waiting),
      .i_grant       (rd_grant),
      .o_issue_id    (rd_issue_id),
      .o_issue_fields(rd_issue_fields),
      .o_issue_burst (rd_issue_burst),
      .o_issue_hash  (rd_issue_hash),
      .o_burst_hash  (rd_burst_hash)
  );

  assign rd_issue = rd_grant != '0;

  // Write queues
  logic         [HASHES-1:0] wr_hash_blocked;
  logic                      wr_slot_busy;
  logic                      aw_ready;
  logic         [ PARTS-1:0] wr_eligible;
  logic         [ PARTS-1:0] wr_waiting;
  logic         [ PARTS-1:0] wr_grant;
  logic         [  ID_W-1:0] wr_issue_id;
  addr_fields_t              wr_issue_fields;
  logic                      wr_issue_burst;
  logic         [HASHES-1:0] wr_issue_hash;
  logic         [HASHES-1:0] wr_burst_hash;
  logic                      wr_issue;
  logic                      wbeat_valid;
  write_beat_t               wbeat;

  crl_mbr_write_queues #(
      .ID_W (ID_W),
      .PARTS(PARTS),
      .DEPTH(WRITE_DEPTH)
  ) u_write_queues (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_s_awvalid   (i_s_awvalid),
      .o_s_awready   (o_s_awready),
      .i_s_awid      (i_s_awid),
      .i_s_aw        (s_aw),
      .i_s_wvalid    (i_s_wvalid),
      .o_s_wready    (o_s_wready),
      .i_s_wdata     (i_s_wdata),
      .i_s_wstrb     (i_s_wstrb),
      .o_credit      (o_wr_credit),
      .i_hash_blocked(wr_hash_blocked),
      .i_slot_busy   (wr_slot_busy),
      .i_issue_ready (aw_ready),
      .o_eligible    (wr_eligible),
      .o_waiting     (wr_waiting),
      .i_grant       (wr_grant),
      .o_issue_id    (wr_issue_id),
      .o_issue_fields(wr_issue_fields),
      .o_issue_burst (wr_issue_burst),
      .o_issue_hash  (wr_issue_hash),
      .o_burst_hash  (wr_burst_hash),
      .o_wbeat_valid (wbeat_valid),
      .o_wbeat       (wbeat)
  );

  assign wr_issue = wr_grant != '0;

  // Arbiters
  class_e [PARTS-1:0] part_class;
  logic               rd_port_ok;
  logic               rd_class_0_queued;
  logic               wr_class_0_queued;
  logic               rd_issue_class_0;
  logic               wr_issue_class_0;
  logic   [PARTS-1:0] class_0;
  logic               wr_port_ok;

  crl_mbr_arbiter #(
      .PARTS(PARTS)
  ) u_read_arbiter (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_eligible(rd_eligible),
      .i_class   (part_class),
      .i_port_ok (rd_port_ok),
      .o_grant   (rd_grant)
  );

  crl_mbr_arbiter #(
      .PARTS(PARTS)
  ) u_write_arbiter (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_eligible(wr_eligible),
      .i_class   (part_class),
      .i_port_ok (wr_port_ok),
      .o_grant   (wr_grant)
  );

  // Budgets
  rate_t  [PARTS-1:0] min_rate;
  rate_t  [PARTS-1:0] max_rate;
  burst_t [PARTS-1:0] burst;
  logic   [PARTS-1:0] hard_limit;
  rate_t              port_rate;
  logic               enable;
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
  ) u_budget (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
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
      .o_class            (part_class),
      .i_rd_waiting       (rd_waiting),
      .i_wr_waiting       (wr_waiting),
      .i_rd_room          (ar_ready),
      .i_wr_room          (aw_ready),
      .i_rd_class_0_queued(rd_class_0_queued),
      .i_wr_class_0_queued(wr_class_0_queued),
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

  // Class of each issue, kept with it in the output queues
  always_comb begin
    for (int p = 0; p < PARTS; p++) class_0[p] = part_class[p] == CLASS_0;
  end

  assign rd_issue_class_0 = (rd_grant & class_0) != '0;
  assign wr_issue_class_0 = (wr_grant & class_0) != '0;

  // Downstream
  crl_mbr_downstream #(
      .ID_W(ID_W)
  ) u_downstream (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_ar_issue         (rd_issue),
      .i_ar_id            (rd_issue_id),
      .i_ar_hash          (rd_issue_hash),
      .i_ar_burst_hash    (rd_burst_hash),
      .i_ar_fields        (rd_issue_fields),
      .i_ar_burst         (rd_issue_burst),
      .i_ar_class_0       (rd_issue_class_0),
      .o_ar_ready         (ar_ready),
      .o_ar_class_0_queued(rd_class_0_queued),
      .o_rd_hash_blocked  (rd_hash_blocked),
      .o_rd_slot_busy     (rd_slot_busy),
      .i_aw_issue         (wr_issue),
      .i_aw_id            (wr_issue_id),
      .i_aw_hash          (wr_issue_hash),
      .i_aw_burst_hash    (wr_burst_hash),
      .i_aw_fields        (wr_issue_fields),
      .i_aw_burst         (wr_issue_burst),
      .i_aw_class_0       (wr_issue_class_0),
      .o_aw_class_0_queued(wr_class_0_queued),
      .i_wbeat_valid      (wbeat_valid),
      .i_wbeat            (wbeat),
      .o_aw_ready         (aw_ready),
      .o_wr_hash_blocked  (wr_hash_blocked),
      .o_wr_slot_busy     (wr_slot_busy),
      .o_m_awvalid        (o_m_awvalid),
      .i_m_awready        (i_m_awready),
      .o_m_awid           (o_m_awid),
      .o_m_awaddr         (o_m_awaddr),
      .o_m_awlen          (o_m_awlen),
      .o_m_awsize         (o_m_awsize),
      .o_m_awburst        (o_m_awburst),
      .o_m_awlock         (o_m_awlock),
      .o_m_awcache        (o_m_awcache),
      .o_m_awprot         (o_m_awprot),
      .o_m_awqos          (o_m_awqos),
      .o_m_awuser         (o_m_awuser),
      .o_m_wvalid         (o_m_wvalid),
      .i_m_wready         (i_m_wready),
      .o_m_wdata          (o_m_wdata),
      .o_m_wstrb          (o_m_wstrb),
      .o_m_wlast          (o_m_wlast),
      .i_m_bvalid         (i_m_bvalid),
      .o_m_bready         (o_m_bready),
      .i_m_bid            (i_m_bid),
      .i_m_bresp          (i_m_bresp),
      .o_m_arvalid        (o_m_arvalid),
      .i_m_arready        (i_m_arready),
      .o_m_arid           (o_m_arid),
      .o_m_araddr         (o_m_araddr),
      .o_m_arlen          (o_m_arlen),
      .o_m_arsize         (o_m_arsize),
      .o_m_arburst        (o_m_arburst),
      .o_m_arlock         (o_m_arlock),
      .o_m_arcache        (o_m_arcache),
      .o_m_arprot         (o_m_arprot),
      .o_m_arqos          (o_m_arqos),
      .o_m_aruser         (o_m_aruser),
      .i_m_rvalid         (i_m_rvalid),
      .o_m_rready         (o_m_rready),
      .i_m_rid            (i_m_rid),
      .i_m_rdata          (i_m_rdata),
      .i_m_rresp          (i_m_rresp),
      .i_m_rlast          (i_m_rlast),
      .o_s_rvalid         (o_s_rvalid),
      .i_s_rready         (i_s_rready),
      .o_s_rid            (o_s_rid),
      .o_s_rdata          (o_s_rdata),
      .o_s_rresp          (o_s_rresp),
      .o_s_rlast          (o_s_rlast),
      .o_s_bvalid         (o_s_bvalid),
      .i_s_bready         (i_s_bready),
      .o_s_bid            (o_s_bid),
      .o_s_bresp          (o_s_bresp)
  );

  // Registers
  crl_mbr_regs #(
      .ID_W       (ID_W),
      .PARTS      (PARTS),
      .READ_DEPTH (READ_DEPTH),
      .WRITE_DEPTH(WRITE_DEPTH)
  ) u_regs (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_apb_psel       (i_apb_psel),
      .i_apb_penable    (i_apb_penable),
      .i_apb_pwrite     (i_apb_pwrite),
      .i_apb_paddr      (i_apb_paddr),
      .i_apb_pwdata     (i_apb_pwdata),
      .i_apb_pstrb      (i_apb_pstrb),
      .i_apb_pprot      (i_apb_pprot),
      .o_apb_pready     (o_apb_pready),
      .o_apb_prdata     (o_apb_prdata),
      .o_apb_pslverr    (o_apb_pslverr),
      .o_min_rate       (min_rate),
      .o_max_rate       (max_rate),
      .o_burst          (burst),
      .o_hard_limit     (hard_limit),
      .o_port_rate      (port_rate),
      .o_enable         (enable),
      .i_min_level      (min_level),
      .i_max_level      (max_level),
      .i_port_level     (port_level),
      .i_rd_beats       (rd_beats),
      .i_wr_beats       (wr_beats),
      .i_throttled      (throttled),
      .o_clear_rd_beats (clear_rd_beats),
      .o_clear_wr_beats (clear_wr_beats),
      .o_clear_throttled(clear_throttled),
      .i_rd_error       (rd_issue && rd_issue_burst),
      .i_rd_error_id    (rd_issue_id),
      .i_rd_error_addr  (rd_issue_fields.addr),
      .i_wr_error       (wr_issue && wr_issue_burst),
      .i_wr_error_id    (wr_issue_id),
      .i_wr_error_addr  (wr_issue_fields.addr),
      .o_irq            (o_irq)
  );

  // Assertions
`ifndef SYNTHESIS
  a_rd_grant_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(rd_grant));
  a_wr_grant_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(wr_grant));
  a_rd_grant_eligible :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (rd_grant & ~rd_eligible) == '0);
  a_wr_grant_eligible :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (wr_grant & ~wr_eligible) == '0);
`endif

endmodule

