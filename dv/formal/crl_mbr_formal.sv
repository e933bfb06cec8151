// Regulator with legal AXI and APB peers, and its order, delivery and budget properties
module crl_mbr_formal
  import crl_mbr_pkg::*;
#(
    parameter int unsigned ID_W = 1,
    parameter int unsigned PARTS = 2,
    parameter int unsigned READ_DEPTH = 2,
    parameter int unsigned WRITE_DEPTH = 2,
    parameter bit CHECK_READ = 1'b1,
    parameter bit CHECK_WRITE = 1'b1,
    parameter bit CHECK_ORDER = 1'b1,
    parameter bit CHECK_ONCE = 1'b1,
    parameter bit CHECK_BUDGET = 1'b1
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

  localparam int unsigned IDS = 1 << ID_W;
  localparam int unsigned TALLY_W = 4;
  localparam int unsigned OUTSTANDING_W = 3;
  localparam int unsigned FIELDS_W = $bits(addr_fields_t);
  localparam int unsigned RD_ENTRIES = PARTS * READ_DEPTH;
  localparam int unsigned WR_ENTRIES = PARTS * WRITE_DEPTH;
  localparam int unsigned OUT_DEPTH = 2;

  crl_mbr #(
      .ID_W       (ID_W),
      .PARTS      (PARTS),
      .READ_DEPTH (READ_DEPTH),
      .WRITE_DEPTH(WRITE_DEPTH)
  ) u_dut (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_s_awvalid  (i_s_awvalid),
      .o_s_awready  (o_s_awready),
      .i_s_awid     (i_s_awid),
      .i_s_awaddr   (i_s_awaddr),
      .i_s_awlen    (i_s_awlen),
      .i_s_awsize   (i_s_awsize),
      .i_s_awburst  (i_s_awburst),
      .i_s_awlock   (i_s_awlock),
      .i_s_awcache  (i_s_awcache),
      .i_s_awprot   (i_s_awprot),
      .i_s_awqos    (i_s_awqos),
      .i_s_awuser   (i_s_awuser),
      .i_s_wvalid   (i_s_wvalid),
      .o_s_wready   (o_s_wready),
      .i_s_wdata    (i_s_wdata),
      .i_s_wstrb    (i_s_wstrb),
      .i_s_wlast    (i_s_wlast),
      .o_s_bvalid   (o_s_bvalid),
      .i_s_bready   (i_s_bready),
      .o_s_bid      (o_s_bid),
      .o_s_bresp    (o_s_bresp),
      .i_s_arvalid  (i_s_arvalid),
      .o_s_arready  (o_s_arready),
      .i_s_arid     (i_s_arid),
      .i_s_araddr   (i_s_araddr),
      .i_s_arlen    (i_s_arlen),
      .i_s_arsize   (i_s_arsize),
      .i_s_arburst  (i_s_arburst),
      .i_s_arlock   (i_s_arlock),
      .i_s_arcache  (i_s_arcache),
      .i_s_arprot   (i_s_arprot),
      .i_s_arqos    (i_s_arqos),
      .i_s_aruser   (i_s_aruser),
      .o_s_rvalid   (o_s_rvalid),
      .i_s_rready   (i_s_rready),
      .o_s_rid      (o_s_rid),
      .o_s_rdata    (o_s_rdata),
      .o_s_rresp    (o_s_rresp),
      .o_s_rlast    (o_s_rlast),
      .o_rd_credit  (o_rd_credit),
      .o_wr_credit  (o_wr_credit),
      .o_m_awvalid  (o_m_awvalid),
      .i_m_awready  (i_m_awready),
      .o_m_awid     (o_m_awid),
      .o_m_awaddr   (o_m_awaddr),
      .o_m_awlen    (o_m_awlen),
      .o_m_awsize   (o_m_awsize),
      .o_m_awburst  (o_m_awburst),
      .o_m_awlock   (o_m_awlock),
      .o_m_awcache  (o_m_awcache),
      .o_m_awprot   (o_m_awprot),
      .o_m_awqos    (o_m_awqos),
      .o_m_awuser   (o_m_awuser),
      .o_m_wvalid   (o_m_wvalid),
      .i_m_wready   (i_m_wready),
      .o_m_wdata    (o_m_wdata),
      .o_m_wstrb    (o_m_wstrb),
      .o_m_wlast    (o_m_wlast),
      .i_m_bvalid   (i_m_bvalid),
      .o_m_bready   (o_m_bready),
      .i_m_bid      (i_m_bid),
      .i_m_bresp    (i_m_bresp),
      .o_m_arvalid  (o_m_arvalid),
      .i_m_arready  (i_m_arready),
      .o_m_arid     (o_m_arid),
      .o_m_araddr   (o_m_araddr),
      .o_m_arlen    (o_m_arlen),
      .o_m_arsize   (o_m_arsize),
      .o_m_arburst  (o_m_arburst),
      .o_m_arlock   (o_m_arlock),
      .o_m_arcache  (o_m_arcache),
      .o_m_arprot   (o_m_arprot),
      .o_m_arqos    (o_m_arqos),
      .o_m_aruser   (o_m_aruser),
      .i_m_rvalid   (i_m_rvalid),
      .o_m_rready   (o_m_rready),
      .i_m_rid      (i_m_rid),
      .i_m_rdata    (i_m_rdata),
      .i_m_rresp    (i_m_rresp),
      .i_m_rlast    (i_m_rlast),
      .i_apb_psel   (i_apb_psel),
      .i_apb_penable(i_apb_penable),
      .i_apb_pwrite (i_apb_pwrite),
      .i_apb_paddr  (i_apb_paddr),
      .i_apb_pwdata (i_apb_pwdata),
      .i_apb_pstrb  (i_apb_pstrb),
      .i_apb_pprot  (i_apb_pprot),
      .o_apb_pready (o_apb_pready),
      .o_apb_prdata (o_apb_prdata),
      .o_apb_pslverr(o_apb_pslverr),
      .o_irq        (o_irq)
  );

`ifdef FORMAL
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) started_r <= 1'b1;

  always_comb begin
    if (!started_r) assume (!i_rst_n);
  end
`endif

  // Handshakes
  logic ar_accept;
  logic aw_accept;
  logic ar_out;
  logic aw_out;
  logic r_in;
  logic b_in;
  logic r_back;
  logic b_back;

  assign ar_accept = i_s_arvalid && o_s_arready;
  assign aw_accept = i_s_awvalid && o_s_awready;
  assign ar_out    = o_m_arvalid && i_m_arready;
  assign aw_out    = o_m_awvalid && i_m_awready;
  assign r_in      = i_m_rvalid && o_m_rready;
  assign b_in      = i_m_bvalid && o_m_bready;
  assign r_back    = o_s_rvalid && i_s_rready;
  assign b_back    = o_s_bvalid && i_s_bready;

  // AXI peers hold a valid until its ready, with a stable payload. A proof leaves the peers of
  // the parts it does not check unconstrained, so that their logic drops out of it.
  logic                ar_wait_r;
  logic                aw_wait_r;
  logic                w_wait_r;
  logic                r_wait_r;
  logic                b_wait_r;
  logic [  ID_W-1:0]   ar_id_r;
  logic [ADDR_W-1:0]   ar_addr_r;
  logic [ LEN_W-1:0]   ar_len_r;
  logic [PART_W-1:0]   ar_user_r;
  logic [  ID_W-1:0]   aw_id_r;
  logic [ADDR_W-1:0]   aw_addr_r;
  logic [ LEN_W-1:0]   aw_len_r;
  logic [PART_W-1:0]   aw_user_r;
  logic [  ID_W-1:0]   r_id_r;
  logic [       1:0]   r_resp_r;
  logic [  ID_W-1:0]   b_id_r;
  logic [       1:0]   b_resp_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ar_wait_r <= 1'b0;
      aw_wait_r <= 1'b0;
      w_wait_r  <= 1'b0;
      r_wait_r  <= 1'b0;
      b_wait_r  <= 1'b0;
    end else begin
      ar_wait_r <= i_s_arvalid && !o_s_arready;
      aw_wait_r <= i_s_awvalid && !o_s_awready;
      w_wait_r  <= i_s_wvalid && !o_s_wready;
      r_wait_r  <= i_m_rvalid && !o_m_rready;
      b_wait_r  <= i_m_bvalid && !o_m_bready;
    end
    ar_id_r   <= i_s_arid;
    ar_addr_r <= i_s_araddr;
    ar_len_r  <= i_s_arlen;
    ar_user_r <= i_s_aruser;
    aw_id_r   <= i_s_awid;
    aw_addr_r <= i_s_awaddr;
    aw_len_r  <= i_s_awlen;
    aw_user_r <= i_s_awuser;
    r_id_r    <= i_m_rid;
    r_resp_r  <= i_m_rresp;
    b_id_r    <= i_m_bid;
    b_resp_r  <= i_m_bresp;
  end

  // The proofs hold only the marks in the address stable. The other address bits pass through
  // untouched, and leaving them free keeps their copies out of the proof.
`ifdef FORMAL
  localparam logic [ADDR_W-1:0] ADDR_HELD = ADDR_W'(3);
`else
  localparam logic [ADDR_W-1:0] ADDR_HELD = '1;
`endif

  as_ar_hold :
  assume property (@(posedge i_clk) !i_rst_n || !CHECK_READ || !ar_wait_r || (i_s_arvalid && i_s_arid == ar_id_r
      && ((i_s_araddr ^ ar_addr_r) & ADDR_HELD) == '0 && i_s_arlen == ar_len_r
      && i_s_aruser == ar_user_r));
  as_aw_hold :
  assume property (@(posedge i_clk) !i_rst_n || !CHECK_WRITE || !aw_wait_r || (i_s_awvalid && i_s_awid == aw_id_r
      && ((i_s_awaddr ^ aw_addr_r) & ADDR_HELD) == '0 && i_s_awlen == aw_len_r
      && i_s_awuser == aw_user_r));
  as_w_hold :
  assume property (@(posedge i_clk) !i_rst_n || !CHECK_WRITE || !w_wait_r || i_s_wvalid);
  as_r_hold :
  assume property (@(posedge i_clk) !i_rst_n || !CHECK_READ || !r_wait_r
      || (i_m_rvalid && i_m_rid == r_id_r && i_m_rresp == r_resp_r));
  as_b_hold :
  assume property (@(posedge i_clk) !i_rst_n || !CHECK_WRITE || !b_wait_r
      || (i_m_bvalid && i_m_bid == b_id_r && i_m_bresp == b_resp_r));

  // The proof takes bursts of up to four beats
`ifdef FORMAL
  as_small_bursts :
  assume property (@(posedge i_clk) !i_rst_n
      || (i_s_arlen < LEN_W'(4) && i_s_awlen < LEN_W'(4)));
`endif

  // Controller: single-beat responses, only to requests it holds, never SLVERR, so that every
  // SLVERR upstream comes from an error slot. It holds a few requests of each ID at most.
  logic [IDS-1:0][OUTSTANDING_W-1:0] ctrl_reads_r;
  logic [IDS-1:0][OUTSTANDING_W-1:0] ctrl_writes_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int i = 0; i < IDS; i++) begin
        ctrl_reads_r[i]  <= '0;
        ctrl_writes_r[i] <= '0;
      end
    end else begin
      for (int i = 0; i < IDS; i++) begin
        ctrl_reads_r[i] <= ctrl_reads_r[i] + OUTSTANDING_W'(ar_out && o_m_arid == ID_W'(i))
            - OUTSTANDING_W'(r_in && i_m_rid == ID_W'(i));
        ctrl_writes_r[i] <= ctrl_writes_r[i] + OUTSTANDING_W'(aw_out && o_m_awid == ID_W'(i))
            - OUTSTANDING_W'(b_in && i_m_bid == ID_W'(i));
      end
    end
  end

  as_r_held :
  assume property (@(posedge i_clk) !i_rst_n || !CHECK_READ || !i_m_rvalid
      || (ctrl_reads_r[i_m_rid] != '0 && i_m_rlast && i_m_rresp != RESP_SLVERR));
  as_b_held :
  assume property (@(posedge i_clk) !i_rst_n || !CHECK_WRITE || !i_m_bvalid
      || (ctrl_writes_r[i_m_bid] != '0 && i_m_bresp != RESP_SLVERR));
  as_ar_room :
  assume property (@(posedge i_clk) !i_rst_n || !CHECK_READ || !ar_out || ctrl_reads_r[o_m_arid] != '1);
  as_aw_room :
  assume property (@(posedge i_clk) !i_rst_n || !CHECK_WRITE || !aw_out || ctrl_writes_r[o_m_awid] != '1);

  // APB: setup then one access cycle with the same request, and no access begun in reset
  logic apb_setup_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) apb_setup_r <= 1'b0;
    else apb_setup_r <= i_apb_psel && !i_apb_penable;
  end

  logic [APB_ADDR_W-1:0] apb_addr_r;
  logic [APB_DATA_W-1:0] apb_wdata_r;
  logic [           3:0] apb_strb_r;
  logic                  apb_write_r;

  always_ff @(posedge i_clk) begin
    apb_addr_r  <= i_apb_paddr;
    apb_wdata_r <= i_apb_pwdata;
    apb_strb_r  <= i_apb_pstrb;
    apb_write_r <= i_apb_pwrite;
  end

  as_apb_idle_in_reset :
  assume property (@(posedge i_clk) i_rst_n || !CHECK_BUDGET || !i_apb_psel);
  as_apb_access :
  assume property (@(posedge i_clk) !i_rst_n || !CHECK_BUDGET || (i_apb_penable == apb_setup_r
      && (!apb_setup_r || (i_apb_psel && i_apb_paddr == apb_addr_r && i_apb_pwdata == apb_wdata_r
          && i_apb_pstrb == apb_strb_r && i_apb_pwrite == apb_write_r))));

  // Watched requests
  logic [1:0] channel_on;

  assign channel_on = {CHECK_WRITE, CHECK_READ};

  // Channel 0 is AR, channel 1 is AW. A request presented with address bit 0 set is watched
  // from its acceptance until it reaches the controller or, for a burst, until its error
  // response has gone back upstream. Only one request of a channel is watched at a time.
  logic [       1:0]              accept;
  logic [1:0][ID_W-1:0] accept_id;
  logic [       1:0]              accept_mark;
  logic [       1:0]              accept_burst;
  logic [1:0][LEN_W-1:0] accept_len;
  logic [       1:0]              out;
  logic [1:0][ID_W-1:0] out_id;
  logic [       1:0]              out_mark;
  logic [       1:0]              out_burst;
  logic [       1:0]              back;
  logic [1:0][ID_W-1:0] back_id;
  logic [       1:0]              back_error;
  logic [       1:0]              back_last;
  logic [       1:0]              presented;

  logic [       1:0]              held_r;
  logic [1:0][ID_W-1:0] held_id_r;
  logic [       1:0]              held_burst_r;
  logic [1:0][LEN_W-1:0] held_beats_r;
  logic [       1:0]              follow_r;
  logic [       1:0]              follow_wait_r;
  logic [       1:0]              accept_follow;
  logic [       1:0]              out_follow;
  logic [       1:0]              presented_follow;
  logic [1:0][  ID_W-1:0]         presented_id;
  logic [       1:0]              presented_burst;
  logic [1:0][TALLY_W-1:0] ahead_r;
  logic [1:0][LEN_W-1:0] sent_r;
  logic [1:0][IDS-1:0][TALLY_W-1:0] single_r;
  logic [1:0][IDS-1:0][TALLY_W-1:0] burst_r;

  always_comb begin
    accept[0]       = ar_accept;
    accept_id[0]    = i_s_arid;
    accept_mark[0]  = i_s_araddr[0];
    accept_burst[0] = i_s_arlen != '0;
    accept_len[0]   = i_s_arlen;
    out[0]          = ar_out;
    out_id[0]       = o_m_arid;
    out_mark[0]     = o_m_araddr[0];
    out_burst[0]    = o_m_arlen != '0;
    back[0]         = r_back;
    back_id[0]      = o_s_rid;
    back_error[0]   = o_s_rresp == RESP_SLVERR;
    back_last[0]    = o_s_rlast;
    presented[0]    = i_s_arvalid && i_s_araddr[0];
    accept_follow[0] = i_s_araddr[1];
    out_follow[0]   = o_m_araddr[1];
    presented_follow[0] = i_s_arvalid && i_s_araddr[1];
    presented_id[0] = i_s_arid;
    presented_burst[0] = i_s_arlen != '0;

    // A write burst is answered with one B whatever its length
    accept[1]       = aw_accept;
    accept_id[1]    = i_s_awid;
    accept_mark[1]  = i_s_awaddr[0];
    accept_burst[1] = i_s_awlen != '0;
    accept_len[1]   = '0;
    out[1]          = aw_out;
    out_id[1]       = o_m_awid;
    out_mark[1]     = o_m_awaddr[0];
    out_burst[1]    = o_m_awlen != '0;
    back[1]         = b_back;
    back_id[1]      = o_s_bid;
    back_error[1]   = o_s_bresp == RESP_SLVERR;
    back_last[1]    = 1'b1;
    presented[1]    = i_s_awvalid && i_s_awaddr[0];
    accept_follow[1] = i_s_awaddr[1];
    out_follow[1]   = o_m_awaddr[1];
    presented_follow[1] = i_s_awvalid && i_s_awaddr[1];
    presented_id[1] = i_s_awid;
    presented_burst[1] = i_s_awlen != '0;
  end

  as_one_watched :
  assume property (@(posedge i_clk) !i_rst_n || (presented & held_r & channel_on) == '0);

  // Address bit 1 marks one follower: a younger single request of the watched ID, first
  // presented while a single watched request waits. Every trace in which a younger request
  // overtakes the watched one has such a follower.
  logic [1:0] follow_ok;
  logic [1:0] still_presented;

  assign still_presented = {aw_wait_r, ar_wait_r};

  always_comb begin
    for (int c = 0; c < 2; c++) begin
      follow_ok[c] = !presented_follow[c] || still_presented[c]
          || (held_r[c] && !held_burst_r[c] && !follow_r[c] && presented_id[c] == held_id_r[c]
              && !presented_burst[c] && !presented[c]);
    end
  end

  as_one_follower :
  assume property (@(posedge i_clk) !i_rst_n || (~follow_ok & channel_on) == '0);

  // Error beats and the ends of error responses of one channel and ID
  logic [1:0] error_beat;
  logic [1:0] error_end;

  always_comb begin
    for (int c = 0; c < 2; c++) begin
      error_beat[c] = back[c] && back_error[c];
      error_end[c]  = error_beat[c] && back_last[c];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_r       <= '0;
      held_burst_r <= '0;
      follow_r     <= '0;
      follow_wait_r <= '0;
      for (int c = 0; c < 2; c++) begin
        held_id_r[c]    <= '0;
        held_beats_r[c] <= '0;
        ahead_r[c]      <= '0;
        sent_r[c]       <= '0;
        for (int i = 0; i < IDS; i++) begin
          single_r[c][i] <= '0;
          burst_r[c][i]  <= '0;
        end
      end
    end else begin
      for (int c = 0; c < 2; c++) begin
        // Requests of each ID on their way, counted apart by kind
        for (int i = 0; i < IDS; i++) begin
          single_r[c][i] <= single_r[c][i]
              + TALLY_W'(accept[c] && !accept_burst[c] && accept_id[c] == ID_W'(i))
              - TALLY_W'(out[c] && out_id[c] == ID_W'(i));
          burst_r[c][i] <= burst_r[c][i]
              + TALLY_W'(accept[c] && accept_burst[c] && accept_id[c] == ID_W'(i))
              - TALLY_W'(error_end[c] && back_id[c] == ID_W'(i));
        end

        // The follower waits for its watched request, which a new watch does not replace
        if (accept[c] && accept_follow[c]) follow_r[c] <= 1'b1;
        else if (out[c] && out_follow[c]) follow_r[c] <= 1'b0;
        if (out[c] && out_mark[c]) follow_wait_r[c] <= 1'b0;
        else if (accept[c] && accept_follow[c]) follow_wait_r[c] <= held_r[c];

        if (accept[c] && accept_mark[c]) begin
          held_r[c]       <= 1'b1;
          held_id_r[c]    <= accept_id[c];
          held_burst_r[c] <= accept_burst[c];
          held_beats_r[c] <= accept_len[c];
          ahead_r[c] <= burst_r[c][accept_id[c]]
              - TALLY_W'(error_end[c] && back_id[c] == accept_id[c]);
          sent_r[c] <= '0;
        end else if (held_r[c] && !held_burst_r[c]) begin
          if (out[c] && out_id[c] == held_id_r[c]) begin
            if (out_mark[c]) held_r[c] <= 1'b0;
          end
        end else if (held_r[c]) begin
          if (error_beat[c] && back_id[c] == held_id_r[c]) begin
            if (ahead_r[c] != '0) begin
              if (back_last[c]) ahead_r[c] <= ahead_r[c] - 1'b1;
            end else begin
              sent_r[c] <= sent_r[c] + 1'b1;
              if (back_last[c]) held_r[c] <= 1'b0;
            end
          end
        end
      end
    end
  end

  // Copies of the watched request held in the skid register, the queues and the output queue
  logic         [  1:0] copies_ok;
  logic [1:0][2:0] copies;
  addr_fields_t         out_fields;

  always_comb begin
    copies[0] = 3'(u_dut.u_read_queues.skid_valid_r && u_dut.u_read_queues.skid_fields_r.addr[0]);
    for (int e = 0; e < RD_ENTRIES; e++) begin
      copies[0] += 3'(u_dut.u_read_queues.valid_r[e] && u_dut.u_read_queues.fields_r[e].addr[0]);
    end
    for (int k = 0; k < OUT_DEPTH; k++) begin
      out_fields = addr_fields_t'(u_dut.u_downstream.u_ar_queue.entry_r[k][FIELDS_W-1:0]);
      copies[0] += 3'(u_dut.u_downstream.u_ar_queue.full_r[k] && out_fields.addr[0]);
    end

    copies[1] = 3'(u_dut.u_write_queues.skid_valid_r
        && u_dut.u_write_queues.skid_fields_r.addr[0]);
    for (int e = 0; e < WR_ENTRIES; e++) begin
      copies[1] += 3'(u_dut.u_write_queues.valid_r[e]
          && u_dut.u_write_queues.fields_r[e].addr[0]);
    end
    for (int k = 0; k < OUT_DEPTH; k++) begin
      out_fields = addr_fields_t'(u_dut.u_downstream.u_aw_queue.entry_r[k][FIELDS_W-1:0]);
      copies[1] += 3'(u_dut.u_downstream.u_aw_queue.full_r[k] && out_fields.addr[0]);
    end

    // A watched burst leaves the queues for the error slot, so only its single copy is checked
    for (int c = 0; c < 2; c++) begin
      copies_ok[c] = held_r[c] ? (held_burst_r[c] ? copies[c] <= 3'd1 : copies[c] == 3'd1)
                               : copies[c] == 3'd0;
    end
  end

  // Property checks
  logic [1:0] younger_passed;
  logic [1:0] out_unexpected;
  logic [1:0] burst_out;
  logic [1:0] error_unexpected;
  logic [1:0] error_length_bad;
  logic [1:0] error_split;

  always_comb begin
    for (int c = 0; c < 2; c++) begin
      younger_passed[c] = out[c] && out_follow[c] && (follow_wait_r[c] || !follow_r[c]);
      out_unexpected[c] = out[c] && out_mark[c] && !(held_r[c] && !held_burst_r[c]);
      burst_out[c] = out[c] && out_burst[c];
      error_unexpected[c] = error_end[c] && burst_r[c][back_id[c]] == '0;
      error_length_bad[c] = held_r[c] && held_burst_r[c] && error_beat[c]
          && back_id[c] == held_id_r[c] && ahead_r[c] == '0
          && back_last[c] != (sent_r[c] == held_beats_r[c]);
      error_split[c] = held_r[c] && held_burst_r[c] && ahead_r[c] == '0 && sent_r[c] != '0
          && back[c] && !(error_beat[c] && back_id[c] == held_id_r[c]);
    end
  end

  if (CHECK_ORDER) begin : g_order
    ap_younger_not_first :
    assert property (@(posedge i_clk) !i_rst_n || (younger_passed & channel_on) == '0);
  end

  if (CHECK_ONCE) begin : g_once
    ap_issue_once :
    assert property (@(posedge i_clk) !i_rst_n || (out_unexpected & channel_on) == '0);
    ap_no_burst_out :
    assert property (@(posedge i_clk) !i_rst_n || (burst_out & channel_on) == '0);
    ap_held_once :
    assert property (@(posedge i_clk) !i_rst_n || (~copies_ok & channel_on) == '0);
    ap_error_once :
    assert property (@(posedge i_clk) !i_rst_n || (error_unexpected & channel_on) == '0);
    ap_error_length :
    assert property (@(posedge i_clk) !i_rst_n || (error_length_bad & channel_on) == '0);
    ap_error_together :
    assert property (@(posedge i_clk) !i_rst_n || (error_split & channel_on) == '0);
  end

  // Budget reference
  // Settings follow the APB writes alone, and the buckets follow the settings and the grants.
  localparam level_t BURST_LEVEL_RESET = level_t'(BURST_RESET) <<< FRAC_W;

  typedef logic signed [LEVEL_W+1:0] wide_t;

  function automatic level_t bucket_next(level_t level, rate_t rate, level_t cap,
                                         logic [1:0] beats);
    wide_t sum;
    sum = wide_t'(level) + wide_t'({1'b0, rate}) - wide_t'({beats, FRAC_W'(0)});
    if (sum < wide_t'(LEVEL_FLOOR)) sum = wide_t'(LEVEL_FLOOR);
    if (sum > wide_t'(cap)) sum = wide_t'(cap);
    return level_t'(sum);
  endfunction

  function automatic logic [31:0] strobed(logic [31:0] old, logic [31:0] data, logic [3:0] strb);
    logic [31:0] word;
    for (int b = 0; b < 4; b++) word[8*b+:8] = strb[b] ? data[8*b+:8] : old[8*b+:8];
    return word;
  endfunction

  logic                   ref_enable_r;
  rate_t                  ref_port_rate_r;
  rate_t  [PARTS-1:0]     ref_min_rate_r;
  rate_t  [PARTS-1:0]     ref_max_rate_r;
  burst_t [PARTS-1:0]     ref_burst_r;
  burst_t [PARTS-1:0]     ref_burst_used_r;
  logic   [PARTS-1:0]     ref_limit_r;
  level_t [PARTS-1:0]     ref_min_level_r;
  level_t [PARTS-1:0]     ref_max_level_r;
  level_t                 ref_port_level_r;

  logic                   apb_write;
  logic   [          5:0] apb_block;
  logic   [          3:0] apb_slot;
  logic   [         31:0] ctrl_word;
  logic   [         31:0] port_rate_word;
  logic   [PARTS-1:0][31:0] min_rate_word;
  logic   [PARTS-1:0][31:0] max_rate_word;
  logic   [PARTS-1:0][31:0] burst_word;
  logic   [PARTS-1:0][31:0] limit_word;
  logic   [PARTS-1:0][1:0] charge;
  logic   [          1:0] port_charge;
  logic   [PARTS-1:0]     rd_grant;
  logic   [PARTS-1:0]     wr_grant;

  assign rd_grant = u_dut.rd_grant;
  assign wr_grant = u_dut.wr_grant;
  assign apb_write = i_apb_psel && i_apb_penable && i_apb_pwrite;
  assign apb_block = i_apb_paddr[11:6];
  assign apb_slot = i_apb_paddr[5:2];

  always_comb begin
    for (int p = 0; p < PARTS; p++) charge[p] = 2'(rd_grant[p]) + 2'(wr_grant[p]);
    port_charge = 2'(rd_grant != '0) + 2'(wr_grant != '0);
  end

  // Written words merged under the strobes
  always_comb begin
    ctrl_word = strobed(32'(ref_enable_r), i_apb_pwdata, i_apb_pstrb);
    port_rate_word = strobed(32'(ref_port_rate_r), i_apb_pwdata, i_apb_pstrb);
    for (int p = 0; p < PARTS; p++) begin
      min_rate_word[p] = strobed(32'(ref_min_rate_r[p]), i_apb_pwdata, i_apb_pstrb);
      max_rate_word[p] = strobed(32'(ref_max_rate_r[p]), i_apb_pwdata, i_apb_pstrb);
      burst_word[p] = strobed(32'(ref_burst_r[p]), i_apb_pwdata, i_apb_pstrb);
      limit_word[p] = strobed(32'(ref_limit_r[p]), i_apb_pwdata, i_apb_pstrb);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ref_enable_r     <= 1'b1;
      ref_port_rate_r  <= PORT_RATE_RESET;
      ref_port_level_r <= PORT_BURST;
      for (int p = 0; p < PARTS; p++) begin
        ref_min_rate_r[p]   <= MIN_RATE_RESET;
        ref_max_rate_r[p]   <= MAX_RATE_RESET;
        ref_burst_r[p]      <= BURST_RESET;
        ref_burst_used_r[p] <= BURST_RESET;
        ref_limit_r[p]      <= 1'b0;
        ref_min_level_r[p]  <= BURST_LEVEL_RESET;
        ref_max_level_r[p]  <= BURST_LEVEL_RESET;
      end
    end else begin
      ref_port_level_r <= bucket_next(ref_port_level_r, ref_port_rate_r, PORT_BURST, port_charge);
      for (int p = 0; p < PARTS; p++) begin
        ref_burst_used_r[p] <= ref_burst_r[p];
        ref_min_level_r[p] <= bucket_next(ref_min_level_r[p], ref_min_rate_r[p],
                                          level_t'({ref_burst_r[p], FRAC_W'(0)}), charge[p]);
        ref_max_level_r[p] <= bucket_next(ref_max_level_r[p], ref_max_rate_r[p],
                                          level_t'({ref_burst_r[p], FRAC_W'(0)}), charge[p]);
      end

      if (apb_write && apb_block == 6'd0) begin
        if (apb_slot == 4'h2) ref_enable_r <= ctrl_word[0];
        if (apb_slot == 4'h3) ref_port_rate_r <= rate_t'(port_rate_word);
      end
      for (int p = 0; p < PARTS; p++) begin
        if (apb_write && apb_block == 6'(4 + p)) begin
          case (apb_slot)
            4'h0: ref_min_rate_r[p] <= rate_t'(min_rate_word[p]);
            4'h1: ref_max_rate_r[p] <= rate_t'(max_rate_word[p]);
            4'h2: ref_burst_r[p] <= burst_word[p][11:0] == '0 ? burst_t'(1) : burst_word[p][11:0];
            4'h3: ref_limit_r[p] <= limit_word[p][0];
            default: begin
            end
          endcase
        end
      end
    end
  end

  // Bucket ranges and the class NONE rule
  logic [PARTS-1:0] settings_ok;
  logic [PARTS-1:0] levels_ok;
  logic [PARTS-1:0] range_ok;
  logic             port_ok;
  logic [PARTS-1:0] none_granted;
  level_t           cap_used;

  always_comb begin
    port_ok = u_dut.port_level >= LEVEL_FLOOR && u_dut.port_level <= PORT_BURST
        && u_dut.port_level == ref_port_level_r && u_dut.enable == ref_enable_r
        && u_dut.port_rate == ref_port_rate_r;
    for (int p = 0; p < PARTS; p++) begin
      settings_ok[p] = u_dut.min_rate[p] == ref_min_rate_r[p]
          && u_dut.max_rate[p] == ref_max_rate_r[p] && u_dut.burst[p] == ref_burst_r[p]
          && u_dut.hard_limit[p] == ref_limit_r[p];
      levels_ok[p] = u_dut.min_level[p] == ref_min_level_r[p]
          && u_dut.max_level[p] == ref_max_level_r[p];
      cap_used = level_t'({ref_burst_used_r[p], FRAC_W'(0)});
      range_ok[p] = u_dut.min_level[p] >= LEVEL_FLOOR && u_dut.min_level[p] <= cap_used
          && u_dut.max_level[p] >= LEVEL_FLOOR && u_dut.max_level[p] <= cap_used;
      none_granted[p] = ref_enable_r && ref_limit_r[p] && ref_max_level_r[p] < 0
          && (rd_grant[p] || wr_grant[p]);
    end
  end

  if (CHECK_BUDGET) begin : g_budget
    ap_settings :
    assert property (@(posedge i_clk) !i_rst_n || &settings_ok);
    ap_levels :
    assert property (@(posedge i_clk) !i_rst_n || &levels_ok);
    ap_bucket_range :
    assert property (@(posedge i_clk) !i_rst_n || &range_ok);
    ap_port_bucket :
    assert property (@(posedge i_clk) !i_rst_n || port_ok);
    ap_none_not_granted :
    assert property (@(posedge i_clk) !i_rst_n || none_granted == '0);
  end

endmodule
