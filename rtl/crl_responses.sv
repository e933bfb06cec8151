// The response unit returns read data on the upstream R channel in ID order.
// Lines from the banks, the fill slots and the WBB are taken one per cycle, and a line whose
// entry heads its ID chain while the R path is nearly empty goes straight to the R output.
// Any other line is read back from the response buffer when its entry issues.
// Issued beats pass a buffer read stage, the R register and a two-beat skid buffer.
module crl_responses
  import crl_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Tracker allocation
    input  logic                       i_alloc_valid,
    input  tracker_alloc_t             i_alloc,
    output tracker_idx_t               o_free_index,
    output logic           [PARTS-1:0] o_part_ok,

    // Prefetch completion
    input logic         i_prefetch_ack_valid,
    input tracker_idx_t i_prefetch_ack,

    // Read data sources. The tracker index offered by every bank and the bank picked are
    // looked up ahead of the bank pick.
    input  logic                     i_bank_valid,
    input  read_data_t               i_bank,
    output logic                     o_bank_ready,
    input  tracker_idx_t             i_bank_trackers[BANKS],
    input  logic         [BANKS-1:0] i_bank_picked,
    input  logic                     i_fill_valid,
    input  read_data_t               i_fill,
    output logic                     o_fill_ready,
    input  logic                     i_wbb_valid,
    input  read_data_t               i_wbb,
    output logic                     o_wbb_ready,

    // Upstream read data
    output logic                o_s_rvalid,
    input  logic                i_s_rready,
    output logic [AXI_ID_W-1:0] o_s_rid,
    output logic [  DATA_W-1:0] o_s_rdata,
    output logic [         1:0] o_s_rresp,
    output logic                o_s_rlast
);

  localparam int unsigned SOURCES = 3;
  localparam int unsigned LOOKUPS = BANKS + 2;
  localparam int unsigned FILL_LOOKUP = BANKS;
  localparam int unsigned WBB_LOOKUP = BANKS + 1;
  localparam int unsigned SKID_DEPTH = 2;
  localparam int unsigned PATH_DEPTH = 1 + SKID_DEPTH;
  localparam int unsigned PATH_W = $clog2(PATH_DEPTH + 1);

  // Source pick
  logic       [SOURCES-1:0] source_valid;
  logic       [SOURCES-1:0] source_upper_r;
  logic       [SOURCES-1:0] source_upper_nxt;
  logic       [SOURCES-1:0] source_first;
  logic       [SOURCES-1:0] source_first_upper;
  logic       [SOURCES-1:0] source_grant;
  logic       [SOURCES-1:0] source_wait;
  logic                     bank_ready_r;
  logic                     bank_take;
  read_data_t               source_data        [SOURCES];
  read_data_t               arrival;
  logic                     arrival_valid;

  assign source_valid = {i_wbb_valid, i_fill_valid, i_bank_valid};
  assign source_data[0] = i_bank;
  assign source_data[1] = i_fill;
  assign source_data[2] = i_wbb;

  // The bank's ready is a register, so the late fill and WBB valids never reach the result
  // queues of the banks. It drops only for a fill or WBB line that waited a cycle and comes
  // before the bank in the round robin, and such a line is then taken. A line that has just
  // arrived loses to a bank line in that cycle and takes its turn in the next.
  assign bank_take = i_bank_valid && bank_ready_r;

  // Round robin among the fill slots and the WBB, with source_upper_r marking the sources
  // after the last one taken. The bank comes first in the order, so it is never marked.
  always_comb begin
    for (int s = 0; s < SOURCES; s++) begin
      source_first[s] = (s != 0) && source_valid[s]
          && ((source_valid & SOURCES'((1 << s) - 2)) == '0);
      source_first_upper[s] = (s != 0) && source_valid[s] && source_upper_r[s]
          && ((source_valid & source_upper_r & SOURCES'((1 << s) - 2)) == '0);
    end
    if (bank_take) begin
      source_grant = SOURCES'(1);
    end else if ((source_valid & source_upper_r) != '0) begin
      source_grant = source_first_upper;
    end else begin
      source_grant = source_first;
    end
    arrival_valid = bank_take || (source_valid[SOURCES-1:1] != '0);

    arrival = '0;
    for (int s = 0; s < SOURCES; s++) begin
      arrival |= source_grant[s] ? source_data[s] : '0;
    end

    source_upper_nxt = source_upper_r;
    if (arrival_valid) begin
      for (int s = 0; s < SOURCES; s++) begin
        source_upper_nxt[s] = (source_grant & SOURCES'((1 << s) - 1)) != '0;
      end
    end
    source_wait = source_valid & ~source_grant;
  end

  assign o_bank_ready = bank_ready_r;
  assign o_fill_ready = source_grant[1];
  assign o_wbb_ready  = source_grant[2];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      source_upper_r <= '0;
      bank_ready_r   <= 1'b1;
    end else begin
      source_upper_r <= source_upper_nxt;
      bank_ready_r   <= (source_wait & source_upper_nxt) == '0;
    end
  end

  // Output path
  r_beat_t                    out_r;
  logic                       out_valid_r;
  r_beat_t                    skid_r          [SKID_DEPTH];
  logic         [        1:0] skid_count_r;
  logic                       skid_read_r;
  logic                       skid_write_r;
  logic                       pop;
  logic                       out_load;
  logic                       skid_push;
  logic                       skid_pop;

  // Tracker
  logic                       path_inflight_r;
  logic         [ PATH_W-1:0] path_count_r;
  logic                       bypass_room;
  logic                       bypass;
  tracker_idx_t               lookup_index    [   LOOKUPS];
  logic         [LOOKUPS-1:0] arrival_lookup;
  logic         [LOOKUPS-1:0] bypass_lookup;
  logic         [LOOKUPS-1:0] lookup_head;
  axi_id_t                    lookup_id       [   LOOKUPS];
  part_t                      lookup_part     [   LOOKUPS];
  axi_id_t                    data_id;
  part_t                      data_part;
  logic                       issue_enable;
  logic                       issue_valid;
  tracker_idx_t               issue_index;
  axi_id_t                    issue_id;
  part_t                      issue_part;
  logic                       issue_last;
  logic                       issue_zero;
  logic                       issue_error;
  logic                       free_valid;

  // The path holds at most PATH_DEPTH beats, counted from issue, so a beat read from the
  // buffer always finds room in the cycle its RAM data is valid.
  assign issue_enable = (path_count_r < PATH_W'(PATH_DEPTH));
  assign bypass_room  = !path_inflight_r && (path_count_r < PATH_W'(PATH_DEPTH - 1));

  // The chain state of every source, and of every bank's line, is looked up before the
  // source and bank picks, so that the bypass decision waits for the picks only at its last
  // gates. The bank pick drives the wide data mux and comes too late for the lookup.
  always_comb begin
    for (int b = 0; b < BANKS; b++) lookup_index[b] = i_bank_trackers[b];
    lookup_index[FILL_LOOKUP] = i_fill.tracker;
    lookup_index[WBB_LOOKUP] = i_wbb.tracker;

    arrival_lookup = '0;
    arrival_lookup[BANKS-1:0] = source_grant[0] ? i_bank_picked : '0;
    arrival_lookup[FILL_LOOKUP] = source_grant[1];
    arrival_lookup[WBB_LOOKUP] = source_grant[2];

    data_id = '0;
    data_part = '0;
    for (int k = 0; k < LOOKUPS; k++) begin
      data_id |= arrival_lookup[k] ? lookup_id[k] : '0;
      data_part |= arrival_lookup[k] ? lookup_part[k] : '0;
    end
    bypass_lookup = bypass_room ? arrival_lookup & lookup_head : '0;
    bypass = bypass_lookup != '0;
  end

  crl_read_tracker #(
      .LOOKUPS(LOOKUPS)
  ) u_tracker (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_alloc_valid       (i_alloc_valid),
      .i_alloc             (i_alloc),
      .o_free_index        (o_free_index),
      .o_part_ok           (o_part_ok),
      .i_lookup_index      (lookup_index),
      .i_bank_picked       (i_bank_picked),
      .i_arrival_lookup    (arrival_lookup),
      .o_lookup_head       (lookup_head),
      .o_lookup_id         (lookup_id),
      .o_lookup_part       (lookup_part),
      .i_data_valid        (arrival_valid),
      .i_data_tracker      (arrival.tracker),
      .i_data_error        (arrival.error),
      .i_data_bypass       (bypass),
      .i_bypass_lookup     (bypass_lookup),
      .i_prefetch_ack_valid(i_prefetch_ack_valid),
      .i_prefetch_ack      (i_prefetch_ack),
      .i_issue_enable      (issue_enable),
      .o_issue_valid       (issue_valid),
      .o_issue_index       (issue_index),
      .o_issue_id          (issue_id),
      .o_issue_part        (issue_part),
      .o_issue_last        (issue_last),
      .o_issue_zero        (issue_zero),
      .o_issue_error       (issue_error),
      .i_free_valid        (free_valid),
      .i_free_index        (out_r.tracker),
      .i_free_part         (out_r.part)
  );

  // Response buffer
  // A line is written even when it takes the bypass, because its entry never reads it back
  // and the write enable then does not wait for the bypass decision.
  line_data_t buffer_rdata;

  crl_ram_1r1w #(
      .DEPTH(TRACKERS),
      .WIDTH(DATA_W)
  ) u_buffer (
      .i_clk    (i_clk),
      .i_rd_en  (issue_valid && !issue_zero),
      .i_rd_addr(issue_index),
      .o_rd_data(buffer_rdata),
      .i_wr_en  (arrival_valid && !arrival.error),
      .i_wr_addr(arrival.tracker),
      .i_wr_data(arrival.data),
      .i_wr_mask({DATA_W{1'b1}})
  );

  // Buffer read stage
  r_beat_t inflight_r;
  logic    inflight_zero_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      path_inflight_r <= 1'b0;
    end else begin
      path_inflight_r <= issue_valid;
    end
  end

  // Loaded every cycle and looked at only with path_inflight_r set
  always_ff @(posedge i_clk) begin
    inflight_r.tracker <= issue_index;
    inflight_r.part    <= issue_part;
    inflight_r.id      <= issue_id;
    inflight_r.resp    <= issue_error ? RESP_SLVERR : RESP_OKAY;
    inflight_r.last    <= issue_last;
    inflight_r.data    <= '0;
    inflight_zero_r    <= issue_zero;
  end

  // Beat into the output path
  logic    push_valid;
  r_beat_t push_beat;

  always_comb begin
    push_valid = path_inflight_r || bypass;
    if (path_inflight_r) begin
      push_beat      = inflight_r;
      push_beat.data = inflight_zero_r ? '0 : buffer_rdata;
    end else begin
      push_beat.tracker = arrival.tracker;
      push_beat.part    = data_part;
      push_beat.id      = data_id;
      push_beat.resp    = arrival.error ? RESP_SLVERR : RESP_OKAY;
      push_beat.last    = 1'b1;
      push_beat.data    = arrival.error ? '0 : arrival.data;
    end
  end

  // R register and skid buffer
  // The counts are worked out for a pushed beat and for none, and the bypass decision, which
  // comes last, only selects.
  logic              skid_take;
  logic [       1:0] skid_count_push;
  logic [       1:0] skid_count_hold;
  logic [PATH_W-1:0] path_count_base;

  always_comb begin
    pop             = out_valid_r && i_s_rready;
    out_load        = !out_valid_r || pop;
    skid_pop        = out_load && (skid_count_r != '0);
    skid_take       = !(out_load && (skid_count_r == '0));
    skid_push       = push_valid && skid_take;
    skid_count_push = skid_count_r + 2'(skid_take) - 2'(skid_pop);
    skid_count_hold = skid_count_r - 2'(skid_pop);
    path_count_base = path_count_r + PATH_W'(issue_valid) - PATH_W'(pop);
  end

  assign free_valid = pop && out_r.last;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r  <= 1'b0;
      skid_count_r <= '0;
      skid_read_r  <= 1'b0;
      skid_write_r <= 1'b0;
      path_count_r <= '0;
    end else begin
      if (out_load) out_valid_r <= skid_pop || push_valid;
      if (skid_pop) skid_read_r <= !skid_read_r;
      if (skid_push) skid_write_r <= !skid_write_r;
      skid_count_r <= push_valid ? skid_count_push : skid_count_hold;
      path_count_r <= bypass ? path_count_base + 1'b1 : path_count_base;
    end
  end

  // The free skid entry takes every beat, pushed or not, so its enable comes from registers
  // only. Only the write pointer waits for the push.
  always_ff @(posedge i_clk) begin
    if (out_load) out_r <= (skid_count_r != '0) ? skid_r[skid_read_r] : push_beat;
    if (skid_count_r != 2'(SKID_DEPTH)) skid_r[skid_write_r] <= push_beat;
  end

  assign o_s_rvalid = out_valid_r && i_rst_n;
  assign o_s_rid    = out_r.id;
  assign o_s_rdata  = out_r.data;
  assign o_s_rresp  = out_r.resp;
  assign o_s_rlast  = out_r.last;

  // Assertions
`ifndef SYNTHESIS
  a_no_rvalid_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_s_rvalid);
  a_r_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_s_rvalid && !i_s_rready |=> o_s_rvalid && $stable(
      {o_s_rid, o_s_rdata, o_s_rresp, o_s_rlast}
  ));
  a_one_source :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {i_bank_valid && o_bank_ready, o_fill_ready, o_wbb_ready}
  ));
  a_bank_held_for_waiting :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !o_bank_ready |-> o_fill_ready || o_wbb_ready);
  a_bank_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_bank_valid && !o_bank_ready |=> i_bank_valid && $stable(
      i_bank
  ));
  a_fill_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_fill_valid && !o_fill_ready |=> i_fill_valid && $stable(
      i_fill
  ));
  a_wbb_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_wbb_valid && !o_wbb_ready |=> i_wbb_valid && $stable(
      i_wbb
  ));
  a_path_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      path_count_r == PATH_W'(path_inflight_r) + PATH_W'(out_valid_r) + PATH_W'(skid_count_r));
  a_skid_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      skid_push |-> skid_count_r < 2'(SKID_DEPTH) || skid_pop);
  a_bank_picked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_bank_valid |-> $onehot(i_bank_picked));
  for (genvar b = 0; b < BANKS; b++) begin : g_bank_checks
    a_bank_tracker :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_bank_valid && i_bank_picked[b] |-> i_bank_trackers[b] == i_bank.tracker);
  end
  a_bypass_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) bypass |-> !path_inflight_r);
`endif

endmodule
