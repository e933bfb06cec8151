// Downstream side of the regulator: output queues towards the controller and the response
// path back upstream. Issued requests wait in two-entry AR and AW queues and write beats in a
// three-entry W queue, all driving the controller from flops. Responses return through
// two-entry R and B slices, where the channel's error slot merges its SLVERR beats.
module crl_mbr_downstream
  import crl_mbr_pkg::*;
#(
    parameter int unsigned ID_W = DEFAULT_ID_W
) (
    input logic i_clk,
    input logic i_rst_n,

    // Read issue
    input  logic                      i_ar_issue,
    input  logic         [  ID_W-1:0] i_ar_id,
    input  logic         [HASHES-1:0] i_ar_hash,
    input  logic         [HASHES-1:0] i_ar_burst_hash,
    input  addr_fields_t              i_ar_fields,
    input  logic                      i_ar_burst,
    input  logic                      i_ar_class_0,
    output logic                      o_ar_ready,
    output logic                      o_ar_class_0_queued,
    output logic         [HASHES-1:0] o_rd_hash_blocked,
    output logic                      o_rd_slot_busy,

    // Write issue and its beat, one cycle later
    input  logic                      i_aw_issue,
    input  logic         [  ID_W-1:0] i_aw_id,
    input  logic         [HASHES-1:0] i_aw_hash,
    input  logic         [HASHES-1:0] i_aw_burst_hash,
    input  addr_fields_t              i_aw_fields,
    input  logic                      i_aw_burst,
    input  logic                      i_aw_class_0,
    output logic                      o_aw_class_0_queued,
    input  logic                      i_wbeat_valid,
    input  write_beat_t               i_wbeat,
    output logic                      o_aw_ready,
    output logic         [HASHES-1:0] o_wr_hash_blocked,
    output logic                      o_wr_slot_busy,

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

    // Upstream read data
    output logic              o_s_rvalid,
    input  logic              i_s_rready,
    output logic [  ID_W-1:0] o_s_rid,
    output logic [DATA_W-1:0] o_s_rdata,
    output logic [       1:0] o_s_rresp,
    output logic              o_s_rlast,

    // Upstream write response
    output logic            o_s_bvalid,
    input  logic            i_s_bready,
    output logic [ID_W-1:0] o_s_bid,
    output logic [     1:0] o_s_bresp
);

  localparam int unsigned ADDR_DEPTH = 2;
  localparam int unsigned WDATA_DEPTH = 3;
  localparam int unsigned RESP_DEPTH = 2;

  typedef struct packed {
    logic            class_0;
    logic [ID_W-1:0] id;
    addr_fields_t    fields;
  } request_t;

  typedef struct packed {
    logic [ID_W-1:0]   id;
    logic [DATA_W-1:0] data;
    logic [1:0]        resp;
    logic              last;
  } r_beat_t;

  typedef struct packed {
    logic [ID_W-1:0] id;
    logic [1:0]      resp;
  } b_beat_t;

  // Ready registers
  // The controller's R and B readies drop while the error slot of the channel sends, so that
  // no controller beat lands between the beats of an error response.
  logic ar_ready_r;
  logic aw_ready_r;
  logic rready_r;
  logic bready_r;
  logic r_room_r;
  logic b_room_r;

  logic ar_room_nxt;
  logic aw_room_nxt;
  logic w_room_nxt;
  logic r_room_nxt;
  logic b_room_nxt;
  logic rd_active_nxt;
  logic wr_active_nxt;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ar_ready_r <= 1'b1;
      aw_ready_r <= 1'b1;
      rready_r   <= 1'b1;
      bready_r   <= 1'b1;
      r_room_r   <= 1'b1;
      b_room_r   <= 1'b1;
    end else begin
      ar_ready_r <= ar_room_nxt;
      aw_ready_r <= aw_room_nxt && w_room_nxt;
      rready_r   <= r_room_nxt && !rd_active_nxt;
      bready_r   <= b_room_nxt && !wr_active_nxt;
      r_room_r   <= r_room_nxt;
      b_room_r   <= b_room_nxt;
    end
  end

  assign o_ar_ready = ar_ready_r;
  assign o_aw_ready = aw_ready_r;

  // AR output queue
  logic     ar_push;
  logic     ar_valid;
  request_t ar_head;

  assign ar_push = i_ar_issue && !i_ar_burst;

  crl_mbr_slice #(
      .WIDTH    ($bits(request_t)),
      .DEPTH    (ADDR_DEPTH),
      .LOAD_FREE(1'b1)
  ) u_ar_queue (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_push     (ar_push),
      .i_push_data({i_ar_class_0, i_ar_id, i_ar_fields}),
      .i_reserve  (1'b0),
      .o_room_nxt (ar_room_nxt),
      .o_valid    (ar_valid),
      .o_data     (ar_head),
      .i_pop      (o_m_arvalid && i_m_arready)
  );

  assign o_m_arvalid = ar_valid && i_rst_n;
  assign o_m_arid    = ar_head.id;
  assign o_m_araddr  = ar_head.fields.addr;
  assign o_m_arlen   = ar_head.fields.len;
  assign o_m_arsize  = ar_head.fields.size;
  assign o_m_arburst = ar_head.fields.burst;
  assign o_m_arlock  = ar_head.fields.lock;
  assign o_m_arcache = ar_head.fields.cache;
  assign o_m_arprot  = ar_head.fields.prot;
  assign o_m_arqos   = ar_head.fields.qos;
  assign o_m_aruser  = ar_head.fields.user;

  // AW output queue
  logic     aw_push;
  logic     aw_valid;
  request_t aw_head;

  assign aw_push = i_aw_issue && !i_aw_burst;

  crl_mbr_slice #(
      .WIDTH    ($bits(request_t)),
      .DEPTH    (ADDR_DEPTH),
      .LOAD_FREE(1'b1)
  ) u_aw_queue (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_push     (aw_push),
      .i_push_data({i_aw_class_0, i_aw_id, i_aw_fields}),
      .i_reserve  (1'b0),
      .o_room_nxt (aw_room_nxt),
      .o_valid    (aw_valid),
      .o_data     (aw_head),
      .i_pop      (o_m_awvalid && i_m_awready)
  );

  assign o_m_awvalid = aw_valid && i_rst_n;
  assign o_m_awid    = aw_head.id;
  assign o_m_awaddr  = aw_head.fields.addr;
  assign o_m_awlen   = aw_head.fields.len;
  assign o_m_awsize  = aw_head.fields.size;
  assign o_m_awburst = aw_head.fields.burst;
  assign o_m_awlock  = aw_head.fields.lock;
  assign o_m_awcache = aw_head.fields.cache;
  assign o_m_awprot  = aw_head.fields.prot;
  assign o_m_awqos   = aw_head.fields.qos;
  assign o_m_awuser  = aw_head.fields.user;

  // Requests granted in class 0 that wait in each output queue. The budget holds classes 1 and 2
  // of the other channel while there are any.
  logic [1:0] ar_class_0_count_r;
  logic [1:0] aw_class_0_count_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ar_class_0_count_r <= '0;
      aw_class_0_count_r <= '0;
    end else begin
      ar_class_0_count_r <= ar_class_0_count_r + 2'(ar_push && i_ar_class_0)
          - 2'(o_m_arvalid && i_m_arready && ar_head.class_0);
      aw_class_0_count_r <= aw_class_0_count_r + 2'(aw_push && i_aw_class_0)
          - 2'(o_m_awvalid && i_m_awready && aw_head.class_0);
    end
  end

  assign o_ar_class_0_queued = ar_class_0_count_r != '0;
  assign o_aw_class_0_queued = aw_class_0_count_r != '0;

  // W output queue
  // The beat of a write issued in this cycle is read from the beat RAM and arrives in the
  // next, so its entry is kept back when the room for the next AW issue is worked out.
  logic        w_valid;
  write_beat_t w_head;

  crl_mbr_slice #(
      .WIDTH($bits(write_beat_t)),
      .DEPTH(WDATA_DEPTH)
  ) u_w_queue (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_push     (i_wbeat_valid),
      .i_push_data(i_wbeat),
      .i_reserve  (aw_push),
      .o_room_nxt (w_room_nxt),
      .o_valid    (w_valid),
      .o_data     (w_head),
      .i_pop      (o_m_wvalid && i_m_wready)
  );

  assign o_m_wvalid = w_valid && i_rst_n;
  assign o_m_wdata  = w_head.data;
  assign o_m_wstrb  = w_head.strb;
  assign o_m_wlast  = 1'b1;

  // Read error slot
  logic            rd_active;
  logic            rd_take;
  logic [ID_W-1:0] rd_error_id;
  logic            rd_error_last;
  logic            r_from_controller;

  assign r_from_controller = i_m_rvalid && rready_r;
  assign rd_take = rd_active && r_room_r;

  crl_mbr_error_slot #(
      .ID_W(ID_W)
  ) u_rd_slot (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_issue        (ar_push),
      .i_issue_id     (i_ar_id),
      .i_issue_hash   (i_ar_hash),
      .i_load_hash    (i_ar_burst_hash),
      .i_load         (i_ar_issue && i_ar_burst),
      .i_load_id      (i_ar_id),
      .i_load_len     (i_ar_fields.len),
      .i_response     (r_from_controller),
      .i_response_id  (i_m_rid),
      .i_response_last(i_m_rlast),
      .o_hash_blocked (o_rd_hash_blocked),
      .o_busy         (o_rd_slot_busy),
      .o_active       (rd_active),
      .o_active_nxt   (rd_active_nxt),
      .i_beat_take    (rd_take),
      .o_beat_id      (rd_error_id),
      .o_beat_last    (rd_error_last)
  );

  // R slice
  r_beat_t r_push_beat;
  r_beat_t r_head;
  logic    r_valid;

  always_comb begin
    if (rd_active) begin
      r_push_beat.id   = rd_error_id;
      r_push_beat.data = '0;
      r_push_beat.resp = RESP_SLVERR;
      r_push_beat.last = rd_error_last;
    end else begin
      r_push_beat.id   = i_m_rid;
      r_push_beat.data = i_m_rdata;
      r_push_beat.resp = i_m_rresp;
      r_push_beat.last = i_m_rlast;
    end
  end

  crl_mbr_slice #(
      .WIDTH($bits(r_beat_t)),
      .DEPTH(RESP_DEPTH)
  ) u_r_slice (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_push     (r_from_controller || rd_take),
      .i_push_data(r_push_beat),
      .i_reserve  (1'b0),
      .o_room_nxt (r_room_nxt),
      .o_valid    (r_valid),
      .o_data     (r_head),
      .i_pop      (o_s_rvalid && i_s_rready)
  );

  assign o_m_rready = rready_r && i_rst_n;
  assign o_s_rvalid = r_valid && i_rst_n;
  assign o_s_rid    = r_head.id;
  assign o_s_rdata  = r_head.data;
  assign o_s_rresp  = r_head.resp;
  assign o_s_rlast  = r_head.last;

  // Write error slot
  logic            wr_active;
  logic            wr_take;
  logic [ID_W-1:0] wr_error_id;
  logic            wr_error_last;
  logic            b_from_controller;

  assign b_from_controller = i_m_bvalid && bready_r;
  assign wr_take = wr_active && b_room_r;

  crl_mbr_error_slot #(
      .ID_W(ID_W)
  ) u_wr_slot (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_issue        (aw_push),
      .i_issue_id     (i_aw_id),
      .i_issue_hash   (i_aw_hash),
      .i_load_hash    (i_aw_burst_hash),
      .i_load         (i_aw_issue && i_aw_burst),
      .i_load_id      (i_aw_id),
      .i_load_len     ('0),
      .i_response     (b_from_controller),
      .i_response_id  (i_m_bid),
      .i_response_last(1'b1),
      .o_hash_blocked (o_wr_hash_blocked),
      .o_busy         (o_wr_slot_busy),
      .o_active       (wr_active),
      .o_active_nxt   (wr_active_nxt),
      .i_beat_take    (wr_take),
      .o_beat_id      (wr_error_id),
      .o_beat_last    (wr_error_last)
  );

  // B slice
  b_beat_t b_push_beat;
  b_beat_t b_head;
  logic    b_valid;

  always_comb begin
    if (wr_active) begin
      b_push_beat.id   = wr_error_id;
      b_push_beat.resp = RESP_SLVERR;
    end else begin
      b_push_beat.id   = i_m_bid;
      b_push_beat.resp = i_m_bresp;
    end
  end

  crl_mbr_slice #(
      .WIDTH($bits(b_beat_t)),
      .DEPTH(RESP_DEPTH)
  ) u_b_slice (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_push     (b_from_controller || wr_take),
      .i_push_data(b_push_beat),
      .i_reserve  (1'b0),
      .o_room_nxt (b_room_nxt),
      .o_valid    (b_valid),
      .o_data     (b_head),
      .i_pop      (o_s_bvalid && i_s_bready)
  );

  assign o_m_bready = bready_r && i_rst_n;
  assign o_s_bvalid = b_valid && i_rst_n;
  assign o_s_bid    = b_head.id;
  assign o_s_bresp  = b_head.resp;

  // Assertions
`ifndef SYNTHESIS
  a_class_0_counts :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ar_class_0_count_r <= 2'(ADDR_DEPTH) && aw_class_0_count_r <= 2'(ADDR_DEPTH) &&
      (ar_valid || ar_class_0_count_r == '0) && (aw_valid || aw_class_0_count_r == '0));

  a_ar_issue_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_ar_issue |-> ar_ready_r);
  a_aw_issue_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_aw_issue |-> aw_ready_r);
  a_rd_burst_slot_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_ar_issue && i_ar_burst |-> !o_rd_slot_busy);
  a_wr_burst_slot_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_aw_issue && i_aw_burst |-> !o_wr_slot_busy);
  a_rd_burst_long :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_ar_issue |-> i_ar_burst == (i_ar_fields.len != '0));
  a_wr_burst_long :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_aw_issue |-> i_aw_burst == (i_aw_fields.len != '0));
  // Some checks are gated by the sampled reset as well, because the simulator can miss the last
  // reset cycle in disable iff when the bench releases the reset in the time step of the edge.
  // After a one-cycle reset that cycle still holds the state from before the reset.
  a_wbeat_follows :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n && aw_push |=> i_wbeat_valid);
  a_wbeat_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !aw_push |=> !i_wbeat_valid);

  a_ar_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_m_arvalid && !i_m_arready |=> o_m_arvalid && $stable(
      ar_head
  ));
  a_aw_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_m_awvalid && !i_m_awready |=> o_m_awvalid && $stable(
      aw_head
  ));
  a_w_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_m_wvalid && !i_m_wready |=> o_m_wvalid && $stable(
      w_head
  ));
  a_r_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_s_rvalid && !i_s_rready |=> o_s_rvalid && $stable(
      r_head
  ));
  a_b_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_s_bvalid && !i_s_bready |=> o_s_bvalid && $stable(
      b_head
  ));

  a_rready_held_off :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rready_r == (r_room_r && !rd_active));
  a_bready_held_off :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) bready_r == (b_room_r && !wr_active));
  a_r_one_source :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(r_from_controller && rd_take));
  a_b_single :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wr_take |-> wr_error_last);
  a_b_one_source :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(b_from_controller && wr_take));
  a_controller_single_beat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_m_rvalid |-> i_m_rlast);
`endif

endmodule
