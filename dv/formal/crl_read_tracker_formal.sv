// Read tracker with its input contract and the same-ID order and release properties
module crl_read_tracker_formal
  import crl_pkg::*;
#(
    parameter int unsigned ENTRIES = 4,
    parameter int unsigned ISSUE_BOUND = 4,
    parameter bit CHECK_ORDER = 1'b1,
    parameter bit CHECK_BOUND = 1'b1,
    parameter bit CHECK_STATE = 1'b1
) (
    input logic i_clk,
    input logic i_rst_n,

    input  logic                       i_alloc_valid,
    input  tracker_alloc_t             i_alloc,
    output tracker_idx_t               o_free_index,
    output logic           [PARTS-1:0] o_part_ok,

    input  logic         i_data_valid,
    input  tracker_idx_t i_data_tracker,
    input  logic         i_data_error,
    input  logic         i_data_bypass,
    output logic         o_data_head,
    input  logic         i_prefetch_ack_valid,
    input  tracker_idx_t i_prefetch_ack,

    input  logic         i_issue_enable,
    output logic         o_issue_valid,
    output tracker_idx_t o_issue_index,
    output axi_id_t      o_issue_id,
    output part_t        o_issue_part,
    output logic         o_issue_last,
    output logic         o_issue_zero,
    output logic         o_issue_error,

    input logic         i_free_valid,
    input tracker_idx_t i_free_index,
    input part_t        i_free_part
);

  localparam int unsigned INDEX_W = $clog2(ENTRIES);
  localparam int unsigned BEATS_W = LEN_W + 1;
  localparam int unsigned WAIT_W = $clog2(ISSUE_BOUND + 2);
  localparam int unsigned COUNT_W = $clog2(ENTRIES + 1);

  // The data source looks up the head bit of the line it offers, as the response unit does. It
  // stands for one bank that is always picked, and its lookup is the line that arrives.
  logic         [0:0] lookup_head;
  logic         [0:0] bypass_lookup;
  logic         [0:0] bank_picked;
  logic         [0:0] arrival_lookup;
  tracker_idx_t       lookup_index   [1];
  axi_id_t            lookup_id      [1];
  part_t              lookup_part    [1];

  assign lookup_index[0]   = i_data_tracker;
  assign bypass_lookup[0]  = i_data_bypass;
  assign bank_picked[0]    = 1'b1;
  assign arrival_lookup[0] = i_data_valid;
  assign o_data_head       = lookup_head[0];

  crl_read_tracker #(
      .LOOKUPS(1),
      .BANK_LOOKUPS(1),
      .ENTRIES(ENTRIES)
  ) u_dut (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_alloc_valid       (i_alloc_valid),
      .i_alloc             (i_alloc),
      .o_free_index        (o_free_index),
      .o_part_ok           (o_part_ok),
      .i_lookup_index      (lookup_index),
      .i_bank_picked       (bank_picked),
      .i_arrival_lookup    (arrival_lookup),
      .o_lookup_head       (lookup_head),
      .o_lookup_id         (lookup_id),
      .o_lookup_part       (lookup_part),
      .i_data_valid        (i_data_valid),
      .i_data_tracker      (i_data_tracker),
      .i_data_error        (i_data_error),
      .i_data_bypass       (i_data_bypass),
      .i_bypass_lookup     (bypass_lookup),
      .i_prefetch_ack_valid(i_prefetch_ack_valid),
      .i_prefetch_ack      (i_prefetch_ack),
      .i_issue_enable      (i_issue_enable),
      .o_issue_valid       (o_issue_valid),
      .o_issue_index       (o_issue_index),
      .o_issue_id          (o_issue_id),
      .o_issue_part        (o_issue_part),
      .o_issue_last        (o_issue_last),
      .o_issue_zero        (o_issue_zero),
      .o_issue_error       (o_issue_error),
      .i_free_valid        (i_free_valid),
      .i_free_index        (i_free_index),
      .i_free_part         (i_free_part)
  );

`ifdef FORMAL
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) started_r <= 1'b1;

  always_comb begin
    if (!started_r) assume (!i_rst_n);
  end
`endif

  // Reference state per entry, built from the ports alone
  logic    [ENTRIES-1:0]              valid_r;
  logic    [ENTRIES-1:0]              data_r;
  logic    [ENTRIES-1:0]              zero_r;
  logic    [ENTRIES-1:0]              error_r;
  logic    [ENTRIES-1:0][ENTRIES-1:0] older_r;
  logic    [BEATS_W-1:0]              beats_r         [ENTRIES];
  axi_id_t                            id_r            [ENTRIES];
  part_t                              part_r          [ENTRIES];
  logic    [ WAIT_W-1:0]              issue_wait_r    [ENTRIES];

  logic    [INDEX_W-1:0]              alloc_index;
  logic    [INDEX_W-1:0]              data_index;
  logic    [INDEX_W-1:0]              ack_index;
  logic    [INDEX_W-1:0]              issue_index;
  logic    [INDEX_W-1:0]              free_index;
  logic    [ENTRIES-1:0]              sent_now;
  logic    [ENTRIES-1:0]              eligible;
  logic    [ENTRIES-1:0]              pending_same_id;

  assign alloc_index = INDEX_W'(o_free_index);
  assign data_index  = INDEX_W'(i_data_tracker);
  assign ack_index   = INDEX_W'(i_prefetch_ack);
  assign issue_index = INDEX_W'(o_issue_index);
  assign free_index  = INDEX_W'(i_free_index);

  // An entry has sent once its last beat issued or its line took the bypass
  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      sent_now[e] = (o_issue_valid && o_issue_last && issue_index == INDEX_W'(e))
          || (i_data_bypass && data_index == INDEX_W'(e));
      eligible[e] = valid_r[e] && data_r[e] && beats_r[e] != '0 && older_r[e] == '0;
      pending_same_id[e] = valid_r[e] && beats_r[e] != '0 && id_r[e] == i_alloc.id;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
      data_r  <= '0;
      zero_r  <= '0;
      error_r <= '0;
      for (int e = 0; e < ENTRIES; e++) begin
        older_r[e]      <= '0;
        beats_r[e]      <= '0;
        id_r[e]         <= '0;
        part_r[e]       <= '0;
        issue_wait_r[e] <= '0;
      end
    end else begin
      for (int e = 0; e < ENTRIES; e++) begin
        older_r[e] <= older_r[e] & ~sent_now;
        if (i_alloc_valid && alloc_index == INDEX_W'(e)) begin
          valid_r[e] <= 1'b1;
          data_r[e]  <= i_alloc.error;
          zero_r[e]  <= i_alloc.error;
          error_r[e] <= i_alloc.error;
          older_r[e] <= pending_same_id & ~sent_now;
          beats_r[e] <= i_alloc.error ? BEATS_W'(i_alloc.len) + 1'b1 : BEATS_W'(1);
          id_r[e]    <= i_alloc.id;
          part_r[e]  <= i_alloc.part;
        end else begin
          if (i_free_valid && free_index == INDEX_W'(e)) valid_r[e] <= 1'b0;
          if (i_data_valid && data_index == INDEX_W'(e)) begin
            data_r[e]  <= 1'b1;
            zero_r[e]  <= i_data_error;
            error_r[e] <= i_data_error;
          end
          if (i_prefetch_ack_valid && ack_index == INDEX_W'(e)) begin
            data_r[e]  <= 1'b1;
            zero_r[e]  <= 1'b1;
            error_r[e] <= 1'b0;
          end
          if (i_data_bypass && data_index == INDEX_W'(e)) beats_r[e] <= '0;
          else if (o_issue_valid && issue_index == INDEX_W'(e)) beats_r[e] <= beats_r[e] - 1'b1;
        end

        if (eligible[e] && i_issue_enable && !(o_issue_valid && issue_index == INDEX_W'(e))) begin
          issue_wait_r[e] <= issue_wait_r[e] + WAIT_W'(1);
        end else begin
          issue_wait_r[e] <= '0;
        end
      end
    end
  end

  // Input contract
  // Allocation follows the registered limits, data and prefetch acknowledges come once for a
  // waiting entry, the bypass is taken only by a chain head, and the R path frees an entry
  // once its last beat has been sent.
  logic alloc_ok;
  logic data_ok;
  logic ack_ok;
  logic free_ok;

  always_comb begin
    alloc_ok = !i_alloc_valid || (o_part_ok[i_alloc.part] && (i_alloc.error || i_alloc.len == '0));
    data_ok = !i_data_valid
        || (i_data_tracker < tracker_idx_t'(ENTRIES) && valid_r[data_index] && !data_r[data_index]);
    data_ok &= !i_data_bypass || (i_data_valid && lookup_head[0]);
    ack_ok = !i_prefetch_ack_valid
        || (i_prefetch_ack < tracker_idx_t'(ENTRIES) && valid_r[ack_index] && !data_r[ack_index]
            && !(i_data_valid && i_data_tracker == i_prefetch_ack));
    free_ok = !i_free_valid
        || (i_free_index < tracker_idx_t'(ENTRIES) && valid_r[free_index]
            && beats_r[free_index] == '0 && i_free_part == part_r[free_index]
            && !(o_issue_valid && issue_index == free_index));
  end

  as_alloc :
  assume property (@(posedge i_clk) !i_rst_n || alloc_ok);

  // The proof takes four IDs, two partitions and bursts of up to four beats. With four entries
  // that still gives every pattern of equal and distinct IDs.
`ifdef FORMAL
  as_small_domain :
  assume property (@(posedge i_clk) !i_rst_n || !i_alloc_valid
      || (i_alloc.id < axi_id_t'(4) && i_alloc.part < part_t'(2) && i_alloc.len < LEN_W'(4)));
`endif  as_data :
  assume property (@(posedge i_clk) !i_rst_n || data_ok);
  as_prefetch_ack :
  assume property (@(posedge i_clk) !i_rst_n || ack_ok);
  as_free :
  assume property (@(posedge i_clk) !i_rst_n || free_ok);

  // Proof forms
  logic               issue_ok;
  logic               bypass_ok;
  logic [ENTRIES-1:0] wait_ok;

  always_comb begin
    issue_ok = !o_issue_valid
        || (o_issue_index < tracker_idx_t'(ENTRIES) && valid_r[issue_index]
            && beats_r[issue_index] != '0
            && o_issue_last == (beats_r[issue_index] == BEATS_W'(1))
            && o_issue_id == id_r[issue_index] && o_issue_part == part_r[issue_index]
            && o_issue_zero == zero_r[issue_index] && o_issue_error == error_r[issue_index]);
    bypass_ok = !i_data_bypass || beats_r[data_index] == BEATS_W'(1);
    for (int e = 0; e < ENTRIES; e++) wait_ok[e] = issue_wait_r[e] < WAIT_W'(ISSUE_BOUND);
  end

  // The tracker state against the reference
  logic [ENTRIES-1:0] state_ok;
  logic [ENTRIES-1:0] chain_ok;
  logic               count_ok;
  logic [ENTRIES-1:0] younger;
  logic [ENTRIES-1:0] younger_found;
  logic [INDEX_W-1:0] older_index   [ENTRIES];
  logic [COUNT_W-1:0] held_count    [  PARTS];
  logic [COUNT_W-1:0] free_count;
  logic [        6:0] unmet_sum;
  logic [  PARTS-1:0] part_ok_rule;
  logic [ENTRIES-1:0] rotate;

  always_comb begin
    // Next younger and next older entry of the same chain
    for (int e = 0; e < ENTRIES; e++) begin
      younger_found[e] = 1'b0;
      older_index[e]   = '0;
      for (int f = 0; f < ENTRIES; f++) begin
        if (valid_r[f] && beats_r[f] != '0 && older_r[f][e]
            && (older_r[f] & ~(ENTRIES'(1) << e)) == older_r[e]) begin
          younger_found[e] = 1'b1;
        end
        if (older_r[e][f] && (older_r[e] & ~(ENTRIES'(1) << f)) == older_r[f]) begin
          older_index[e] = INDEX_W'(f);
        end
      end
    end

    for (int e = 0; e < ENTRIES; e++) begin
      state_ok[e] = u_dut.valid_r[e] == valid_r[e] && !older_r[e][e]
          && (valid_r[e] || beats_r[e] == '0) && (beats_r[e] != '0 || older_r[e] == '0);
      if (valid_r[e]) begin
        state_ok[e] &= u_dut.id_r[e] == id_r[e] && u_dut.part_r[e] == part_r[e]
            && u_dut.ready_r[e] == data_r[e] && u_dut.issued_now[e] == (beats_r[e] == '0);
        if (data_r[e])
          state_ok[e] &= u_dut.zero_r[e] == zero_r[e] && u_dut.error_r[e] == error_r[e];
        else state_ok[e] &= beats_r[e] == BEATS_W'(1) && !zero_r[e] && !error_r[e];
      end
      chain_ok[e] = 1'b1;
      if (valid_r[e] && beats_r[e] != '0) begin
        chain_ok[e] = u_dut.last_r[e] == (beats_r[e] == BEATS_W'(1))
            && BEATS_W'(u_dut.beats_r[e]) == beats_r[e] - 1'b1
            && u_dut.head_now[e] == (older_r[e] == '0)
            && u_dut.linked_r[e] == younger_found[e]
            && (older_r[e] == '0 || INDEX_W'(u_dut.prev_now[e]) == older_index[e]);
      end
      for (int f = 0; f < ENTRIES; f++) begin
        if (older_r[e][f]) begin
          chain_ok[e] &= valid_r[f] && beats_r[f] != '0 && id_r[f] == id_r[e] && !older_r[f][e]
              && (older_r[f] & ~older_r[e]) == '0;
        end
        if (f != e && valid_r[e] && valid_r[f] && beats_r[e] != '0 && beats_r[f] != '0
            && id_r[e] == id_r[f]) begin
          chain_ok[e] &= older_r[e][f] || older_r[f][e];
        end
      end
      chain_ok[e] &= issue_wait_r[e] == '0 || eligible[e];
    end

    free_count = COUNT_W'(ENTRIES);
    for (int p = 0; p < PARTS; p++) held_count[p] = '0;
    for (int e = 0; e < ENTRIES; e++) begin
      if (valid_r[e]) begin
        free_count = free_count - 1'b1;
        held_count[part_r[e]] = held_count[part_r[e]] + 1'b1;
      end
    end
    unmet_sum = '0;
    for (int p = 0; p < PARTS; p++) begin
      if (held_count[p] < COUNT_W'(TRACKER_PART_MIN)) begin
        unmet_sum = unmet_sum + 7'(TRACKER_PART_MIN) - 7'(held_count[p]);
      end
    end
    count_ok = u_dut.free_count_r == free_count && u_dut.unmet_sum_r == unmet_sum;
    for (int p = 0; p < PARTS; p++) begin
      part_ok_rule[p] = free_count != '0
          && (held_count[p] < COUNT_W'(TRACKER_PART_MIN) || 7'(free_count) > unmet_sum);
      count_ok &= u_dut.held_r[p] == held_count[p];
    end
    count_ok &= u_dut.part_ok_r == part_ok_rule;

    // The round-robin mask is always the entries above the last pick
    rotate = u_dut.rotate_mask_r;
    count_ok &= !rotate[0] && ((rotate << 1) & ~rotate) == '0;
  end

  if (CHECK_STATE) begin : g_state
    ap_state :
    assert property (@(posedge i_clk) !i_rst_n || &state_ok);
    ap_chain :
    assert property (@(posedge i_clk) !i_rst_n || &chain_ok);
    ap_counts :
    assert property (@(posedge i_clk) !i_rst_n || count_ok);
  end

  if (CHECK_ORDER) begin : g_order
    ap_alloc_free :
    assert property (@(posedge i_clk) !i_rst_n || !i_alloc_valid
        || (o_free_index < tracker_idx_t'(ENTRIES) && !valid_r[alloc_index]));
    ap_issue_order :
    assert property (@(posedge i_clk) !i_rst_n || !o_issue_valid || older_r[issue_index] == '0);
    ap_bypass_order :
    assert property (@(posedge i_clk) !i_rst_n || !i_data_bypass || older_r[data_index] == '0);
    ap_issue_data :
    assert property (@(posedge i_clk) !i_rst_n || !o_issue_valid || data_r[issue_index]);
    ap_issue_once :
    assert property (@(posedge i_clk) !i_rst_n || issue_ok);
    ap_bypass_once :
    assert property (@(posedge i_clk) !i_rst_n || bypass_ok);
  end

  if (CHECK_BOUND) begin : g_bound
    ap_issue_bound :
    assert property (@(posedge i_clk) !i_rst_n || &wait_ok);
  end

  // Simulation forms
`ifndef FORMAL
  for (genvar e = 0; e < ENTRIES; e++) begin : g_entry
    logic alloc_here;
    logic issue_here;
    logic sent_here;

    assign alloc_here = i_alloc_valid && alloc_index == INDEX_W'(e);
    assign issue_here = o_issue_valid && issue_index == INDEX_W'(e);
    assign sent_here  = sent_now[e];

    a_alloc_free :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) alloc_here |-> !valid_r[e]);
    a_send_order :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        issue_here || (i_data_bypass && data_index == INDEX_W'(e)) |-> older_r[e] == '0);
    a_send_after_data :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) issue_here |-> data_r[e]);
    a_send_once :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        sent_here |=> !(issue_here || (i_data_bypass && data_index == INDEX_W'(e))) until alloc_here);
    a_release_once :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        alloc_here |=> !alloc_here until_with (i_free_valid && free_index == INDEX_W'(e)));
    a_issue_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        eligible[e] && i_issue_enable |-> ##[0:ISSUE_BOUND-1] (issue_here || !i_issue_enable));
  end
`endif

endmodule
