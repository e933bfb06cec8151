// Upstream acceptance of the ingress. ARREADY and AWREADY come from registers, gated only by the
// reset input, and each address channel has a one-entry skid register behind its ready. The AR
// and AW requests share one slot per cycle into the request table, taken in turn when both fit.
// A request that fits in its handshake cycle passes its skid register by, and one that does not
// waits there with its channel not ready.
module crl_ingress_accept
  import crl_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_init_done,

    // Upstream read address
    input  logic                i_s_arvalid,
    output logic                o_s_arready,
    input  logic [AXI_ID_W-1:0] i_s_arid,
    // The offset bits are unused, every transfer names a whole line
    // verilator lint_off UNUSEDSIGNAL
    input  logic [  ADDR_W-1:0] i_s_araddr,
    // verilator lint_on UNUSEDSIGNAL
    input  logic [   LEN_W-1:0] i_s_arlen,
    input  logic [  USER_W-1:0] i_s_aruser,

    // Upstream write address
    input  logic                i_s_awvalid,
    output logic                o_s_awready,
    input  logic [AXI_ID_W-1:0] i_s_awid,
    // verilator lint_off UNUSEDSIGNAL
    input  logic [  ADDR_W-1:0] i_s_awaddr,
    // verilator lint_on UNUSEDSIGNAL
    input  logic [   LEN_W-1:0] i_s_awlen,
    input  logic [  USER_W-1:0] i_s_awuser,

    // Room behind the port
    input logic [PARTS-1:0] i_may_take,
    input logic [PARTS-1:0] i_tracker_part_ok,
    input logic             i_queue_room,

    // Request of each channel and the slot choice. The parked and the presented lines are also
    // given apart, so the table can compare both before the skid mux.
    output upstream_req_t o_ar_req,
    output upstream_req_t o_aw_req,
    output logic          o_ar_parked,
    output logic          o_aw_parked,
    output line_addr_t    o_ar_parked_line,
    output line_addr_t    o_aw_parked_line,
    output line_addr_t    o_ar_port_line,
    output line_addr_t    o_aw_port_line,
    output part_t         o_ar_parked_part,
    output part_t         o_aw_parked_part,
    output part_t         o_ar_port_part,
    output part_t         o_aw_port_part,
    output logic          o_take_ar,
    output logic          o_take_aw,
    output logic          o_alloc_ar,
    output logic          o_alloc_aw,

    // Read tracker
    output logic           o_tracker_alloc_valid,
    output tracker_alloc_t o_tracker_alloc
);

  // Port state
  logic          ar_ready_r;
  logic          ar_ready_nxt;
  logic          aw_ready_r;
  logic          aw_ready_nxt;
  logic          ar_skid_valid_r;
  logic          ar_skid_valid_nxt;
  logic          aw_skid_valid_r;
  logic          aw_skid_valid_nxt;
  upstream_req_t ar_skid_r;
  upstream_req_t aw_skid_r;
  logic          read_first_r;
  logic          read_first_nxt;

  // Slot choice
  logic          ar_parked_can;
  logic          aw_parked_can;
  logic          ar_port_can;
  logic          aw_port_can;
  logic          ar_handshake;
  logic          aw_handshake;
  upstream_req_t ar_port_req;
  upstream_req_t aw_port_req;
  logic          ar_present;
  logic          aw_present;
  // A read has no stash flag and a write no prefetch flag
  // verilator lint_off UNUSEDSIGNAL
  axi_user_t     ar_user;
  // verilator lint_on UNUSEDSIGNAL
  logic          accepting;
  logic          ar_error;
  logic          ar_can;
  logic          aw_can;
  logic          ar_want;
  logic          aw_want;
  logic          take_ar;
  logic          take_aw;

  // Registered readies. The AND with the reset input keeps a transfer from completing on the
  // edge where reset is first sampled, while the ready register still holds its old value.
  assign o_s_arready = ar_ready_r && i_rst_n;
  assign o_s_awready = aw_ready_r && i_rst_n;
  assign ar_handshake = i_s_arvalid && o_s_arready;
  assign aw_handshake = i_s_awvalid && o_s_awready;

  assign ar_port_req = '{
          id: i_s_arid,
          line: i_s_araddr[ADDR_W-1:OFFSET_W],
          len: i_s_arlen,
          user: axi_user_t'(i_s_aruser)
      };
  assign aw_port_req = '{
          id: i_s_awid,
          line: i_s_awaddr[ADDR_W-1:OFFSET_W],
          len: i_s_awlen,
          user: axi_user_t'(i_s_awuser)
      };

  // A parked request comes first. Its channel is not ready, so no handshake competes with it.
  assign ar_present = ar_skid_valid_r || ar_handshake;
  assign aw_present = aw_skid_valid_r || aw_handshake;
  assign o_ar_req = ar_skid_valid_r ? ar_skid_r : ar_port_req;
  assign o_aw_req = aw_skid_valid_r ? aw_skid_r : aw_port_req;

  assign o_ar_parked = ar_skid_valid_r;
  assign o_aw_parked = aw_skid_valid_r;
  assign o_ar_parked_line = ar_skid_r.line;
  assign o_aw_parked_line = aw_skid_r.line;
  assign o_ar_port_line = ar_port_req.line;
  assign o_aw_port_line = aw_port_req.line;
  assign o_ar_parked_part = ar_skid_r.user.part;
  assign o_aw_parked_part = aw_skid_r.user.part;
  assign o_ar_port_part = ar_port_req.user.part;
  assign o_aw_port_part = aw_port_req.user.part;

  // Room checks, made for the parked and the presented request apart, so that the port inputs
  // meet the skid mux only at the end
  function automatic logic read_fits(input logic [LEN_W-1:0] len, input part_t part,
                                     input logic [PARTS-1:0] part_ok,
                                     input logic [PARTS-1:0] may_take);
    return part_ok[part] && ((len != '0) || may_take[part]);
  endfunction

  function automatic logic write_fits(input logic [LEN_W-1:0] len, input part_t part,
                                      input logic [PARTS-1:0] may_take);
    return (len != '0) || may_take[part];
  endfunction

  assign ar_user = o_ar_req.user;
  assign accepting = i_rst_n && i_init_done;
  assign ar_error = o_ar_req.len != '0;

  assign ar_parked_can = read_fits(
      ar_skid_r.len, ar_skid_r.user.part, i_tracker_part_ok, i_may_take
  );
  assign ar_port_can = read_fits(
      ar_port_req.len, ar_port_req.user.part, i_tracker_part_ok, i_may_take
  );
  assign aw_parked_can = write_fits(aw_skid_r.len, aw_skid_r.user.part, i_may_take);
  assign aw_port_can = write_fits(aw_port_req.len, aw_port_req.user.part, i_may_take);

  assign ar_can = accepting && (ar_skid_valid_r ? ar_parked_can : ar_port_can);
  assign aw_can = accepting && i_queue_room && (aw_skid_valid_r ? aw_parked_can : aw_port_can);
  assign ar_want = ar_present && ar_can;
  assign aw_want = aw_present && aw_can;

  // Table slot, in turn when both fit
  assign take_ar = ar_want && (!aw_want || read_first_r);
  assign take_aw = aw_want && (!ar_want || !read_first_r);
  assign o_take_ar = take_ar;
  assign o_take_aw = take_aw;

  // A taken request with AxLEN zero gets a table entry. The length is checked before the skid
  // mux for the same reason as the room.
  assign o_alloc_ar = take_ar && (ar_skid_valid_r ? (ar_skid_r.len == '0) : (i_s_arlen == '0));
  assign o_alloc_aw = take_aw && (aw_skid_valid_r ? (aw_skid_r.len == '0) : (i_s_awlen == '0));

  always_comb begin
    read_first_nxt = read_first_r;
    if (take_ar) begin
      read_first_nxt = 1'b0;
    end else if (take_aw) begin
      read_first_nxt = 1'b1;
    end
  end

  // Read tracker entry, also for error bursts
  assign o_tracker_alloc_valid = take_ar;
  assign o_tracker_alloc = '{
          id: o_ar_req.id,
          part: ar_user.part,
          error: ar_error,
          len: o_ar_req.len
      };

  // Skid registers and readies
  assign ar_skid_valid_nxt = ar_present && !take_ar;
  assign aw_skid_valid_nxt = aw_present && !take_aw;
  assign ar_ready_nxt = i_init_done && !ar_skid_valid_nxt;
  assign aw_ready_nxt = i_init_done && !aw_skid_valid_nxt;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ar_ready_r <= 1'b0;
      aw_ready_r <= 1'b0;
      ar_skid_valid_r <= 1'b0;
      aw_skid_valid_r <= 1'b0;
      read_first_r <= 1'b1;
    end else begin
      ar_ready_r <= ar_ready_nxt;
      aw_ready_r <= aw_ready_nxt;
      ar_skid_valid_r <= ar_skid_valid_nxt;
      aw_skid_valid_r <= aw_skid_valid_nxt;
      read_first_r <= read_first_nxt;
    end
  end

  // Parked requests, meaningful only under their valid bits
  always_ff @(posedge i_clk) begin
    if (ar_handshake) begin
      ar_skid_r <= ar_port_req;
    end
    if (aw_handshake) begin
      aw_skid_r <= aw_port_req;
    end
  end

`ifndef SYNTHESIS
  // Handshakes not yet taken into the table, which must be the parked request alone
  int ar_held;
  int aw_held;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ar_held <= 0;
      aw_held <= 0;
    end else begin
      ar_held <= ar_held + int'(ar_handshake) - int'(take_ar);
      aw_held <= aw_held + int'(aw_handshake) - int'(take_aw);
    end
  end

  a_one_acceptance :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(take_ar && take_aw));
  a_no_handshake_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_s_arready && !o_s_awready);
  a_not_ready_in_init :
  assert property (@(posedge i_clk) !i_init_done |-> !o_s_arready && !o_s_awready);
  a_ar_parked_not_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ar_skid_valid_r |-> !o_s_arready);
  a_aw_parked_not_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) aw_skid_valid_r |-> !o_s_awready);
  a_ar_parked_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ar_skid_valid_r && !take_ar |=> ar_skid_valid_r && $stable(
      ar_skid_r
  ));
  a_aw_parked_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      aw_skid_valid_r && !take_aw |=> aw_skid_valid_r && $stable(
      aw_skid_r
  ));
  a_ar_take_present :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) take_ar |-> ar_present);
  a_aw_take_present :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) take_aw |-> aw_present);
  a_ar_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ar_held == int'(ar_skid_valid_r));
  a_aw_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) aw_held == int'(aw_skid_valid_r));
`endif

endmodule
