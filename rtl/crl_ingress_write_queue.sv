// Accepted writes in AW order: W beat matching and the B channel
module crl_ingress_write_queue
  import crl_pkg::*;
#(
    parameter  int unsigned DEPTH  = TABLE_ENTRIES,
    localparam int unsigned SLOT_W = $clog2(DEPTH),
    localparam int unsigned PTR_W  = SLOT_W + 1
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_enable,

    // Accepted AW
    input  logic                   i_push,
    input  axi_id_t                i_push_id,
    input  logic                   i_push_error,
    input  logic       [LEN_W-1:0] i_push_len,
    input  table_idx_t             i_push_entry,
    output logic                   o_room,

    // Upstream W
    input  logic       i_wvalid,
    output logic       o_wready,
    input  logic       i_wlast,
    output logic       o_data_valid,
    output table_idx_t o_data_entry,

    // Upstream B
    output logic          o_bvalid,
    input  logic          i_bready,
    output axi_id_t       o_bid,
    output logic    [1:0] o_bresp
);

  axi_id_t                 id_r         [DEPTH];
  logic                    error_r      [DEPTH];
  logic       [ LEN_W-1:0] len_r        [DEPTH];
  table_idx_t              entry_r      [DEPTH];

  logic       [ PTR_W-1:0] push_ptr_r;
  logic       [ PTR_W-1:0] data_ptr_r;
  logic       [ PTR_W-1:0] resp_ptr_r;
  logic       [ LEN_W-1:0] beat_r;
  logic       [ PTR_W-1:0] push_ptr_nxt;
  logic       [ PTR_W-1:0] data_ptr_nxt;
  logic       [ PTR_W-1:0] resp_ptr_nxt;
  logic       [ LEN_W-1:0] beat_nxt;

  logic       [SLOT_W-1:0] push_slot;
  logic       [SLOT_W-1:0] data_slot;
  logic       [SLOT_W-1:0] resp_slot;
  logic                    data_pending;
  logic                    resp_pending;
  logic                    last_beat;
  logic                    w_fire;
  logic                    b_fire;

  assign push_slot = push_ptr_r[SLOT_W-1:0];
  assign data_slot = data_ptr_r[SLOT_W-1:0];
  assign resp_slot = resp_ptr_r[SLOT_W-1:0];

  assign o_room = (push_ptr_r ^ resp_ptr_r) != {1'b1, {SLOT_W{1'b0}}};
  assign data_pending = push_ptr_r != data_ptr_r;
  assign resp_pending = data_ptr_r != resp_ptr_r;

  // W beats, several for an error burst
  assign o_wready = i_enable && data_pending;
  assign w_fire = i_wvalid && o_wready;
  assign last_beat = beat_r == len_r[data_slot];
  assign o_data_valid = w_fire && !error_r[data_slot];
  assign o_data_entry = entry_r[data_slot];

  // B once the W data is in
  assign o_bvalid = i_rst_n && resp_pending;
  assign o_bid = id_r[resp_slot];
  assign o_bresp = error_r[resp_slot] ? RESP_SLVERR : RESP_OKAY;
  assign b_fire = o_bvalid && i_bready;

  always_comb begin
    push_ptr_nxt = push_ptr_r;
    data_ptr_nxt = data_ptr_r;
    resp_ptr_nxt = resp_ptr_r;
    beat_nxt = beat_r;

    if (i_push) begin
      push_ptr_nxt = push_ptr_r + PTR_W'(1);
    end

    if (w_fire) begin
      if (last_beat) begin
        data_ptr_nxt = data_ptr_r + PTR_W'(1);
        beat_nxt = '0;
      end else begin
        beat_nxt = beat_r + LEN_W'(1);
      end
    end

    if (b_fire) begin
      resp_ptr_nxt = resp_ptr_r + PTR_W'(1);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      push_ptr_r <= '0;
      data_ptr_r <= '0;
      resp_ptr_r <= '0;
      beat_r <= '0;
    end else begin
      push_ptr_r <= push_ptr_nxt;
      data_ptr_r <= data_ptr_nxt;
      resp_ptr_r <= resp_ptr_nxt;
      beat_r <= beat_nxt;
    end
  end

  // Response fields, reset because BID and BRESP show the slot under the response pointer
  // while BVALID is low
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      id_r <= '{default: '0};
      error_r <= '{default: 1'b0};
    end else if (i_push) begin
      id_r[push_slot] <= i_push_id;
      error_r[push_slot] <= i_push_error;
    end
  end

  // Payload, no reset
  always_ff @(posedge i_clk) begin
    if (i_push) begin
      len_r[push_slot] <= i_push_len;
      entry_r[push_slot] <= i_push_entry;
    end
  end

`ifndef SYNTHESIS
  a_push_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push |-> o_room);
  a_push_len :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push && !i_push_error |-> i_push_len == '0);
  a_wlast :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) w_fire |-> i_wlast == last_beat);
  a_bvalid_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_bvalid && !i_bready |=> o_bvalid && $stable(
      o_bid
  ) && $stable(
      o_bresp
  ));
  a_pointer_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      PTR_W'(push_ptr_r - resp_ptr_r) >= PTR_W'(data_ptr_r - resp_ptr_r));
`endif

endmodule
