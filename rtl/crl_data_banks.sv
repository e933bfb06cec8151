// Four data banks behind one request port, with shared victim and read data outputs
module crl_data_banks
  import crl_pkg::*;
#(
    parameter int unsigned SETS = 2048
) (
    input logic i_clk,
    input logic i_rst_n,

    // Tag pipeline requests
    input  logic                  i_req_valid,
    input  bank_req_t             i_req,
    output logic      [BANKS-1:0] o_space,
    output logic      [BANKS-1:0] o_freed,

    // Fill writes
    input  logic        [FILL_SLOTS-1:0] i_fill_wr_valid,
    input  fill_write_t                  i_fill_wr      [FILL_SLOTS],
    output logic        [FILL_SLOTS-1:0] o_fill_wr_ready,

    // Marker done per bank
    output logic      [BANKS-1:0] o_marker_valid,
    output mshr_idx_t             o_marker_mshr [BANKS],

    // Victim line to the WBB
    output logic         o_victim_valid,
    output victim_data_t o_victim,
    input  logic         i_victim_ready,

    // Read data to the responses, with the tracker index of every bank's line and the bank
    // picked, which the responses look up ahead of the pick
    output logic                     o_rdata_valid,
    output read_data_t               o_rdata,
    input  logic                     i_rdata_ready,
    output tracker_idx_t             o_rdata_tracker[BANKS],
    output logic         [BANKS-1:0] o_rdata_picked
);

  logic         [     BANKS-1:0] req_valid;
  logic         [FILL_SLOTS-1:0] fill_valid   [BANKS];
  logic         [FILL_SLOTS-1:0] fill_ready   [BANKS];
  logic         [     BANKS-1:0] victim_valid;
  victim_data_t                  victim       [BANKS];
  logic         [     BANKS-1:0] victim_ready;
  logic         [     BANKS-1:0] rdata_valid;
  read_data_t                    rdata        [BANKS];
  logic         [     BANKS-1:0] rdata_ready;

  // Routing
  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      req_valid[b] = i_req_valid && (bank_of(i_req.set) == BANK_W'(b));
      for (int f = 0; f < FILL_SLOTS; f++) begin
        fill_valid[b][f] = i_fill_wr_valid[f] && (bank_of(i_fill_wr[f].set) == BANK_W'(b));
      end
    end
    o_fill_wr_ready = '0;
    for (int b = 0; b < BANKS; b++) o_fill_wr_ready |= fill_ready[b];
  end

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    crl_bank #(
        .SETS(SETS)
    ) u_bank (
        .i_clk         (i_clk),
        .i_rst_n       (i_rst_n),
        .i_req_valid   (req_valid[b]),
        .i_req         (i_req),
        .o_space       (o_space[b]),
        .o_freed       (o_freed[b]),
        .i_fill_valid  (fill_valid[b]),
        .i_fill        (i_fill_wr),
        .o_fill_ready  (fill_ready[b]),
        .o_marker_valid(o_marker_valid[b]),
        .o_marker_mshr (o_marker_mshr[b]),
        .o_victim_valid(victim_valid[b]),
        .o_victim      (victim[b]),
        .i_victim_ready(victim_ready[b]),
        .o_rdata_valid (rdata_valid[b]),
        .o_rdata       (rdata[b]),
        .i_rdata_ready (rdata_ready[b])
    );
  end

  // Output arbiters
  // The pick stays on a bank while its line waits for ready, so the payload cannot change.
  logic [BANK_W-1:0] victim_next_r;
  logic [BANK_W-1:0] victim_pick;
  logic              victim_lock_r;
  logic [BANK_W-1:0] victim_lock_bank_r;
  logic [BANK_W-1:0] rdata_next_r;
  logic [BANK_W-1:0] rdata_pick;
  logic              rdata_lock_r;
  logic [BANK_W-1:0] rdata_lock_bank_r;

  function automatic logic [BANK_W-1:0] rotate_pick(input logic [BANKS-1:0] valid,
                                                    input logic [BANK_W-1:0] start);
    rotate_pick = start;
    for (int k = BANKS - 1; k >= 0; k--) begin
      if (valid[start+BANK_W'(k)]) rotate_pick = start + BANK_W'(k);
    end
  endfunction

  always_comb begin
    victim_pick = victim_lock_r ? victim_lock_bank_r : rotate_pick(victim_valid, victim_next_r);
    rdata_pick = rdata_lock_r ? rdata_lock_bank_r : rotate_pick(rdata_valid, rdata_next_r);
    o_victim = victim[victim_pick];
    o_rdata = rdata[rdata_pick];
    for (int b = 0; b < BANKS; b++) begin
      o_rdata_tracker[b] = rdata[b].tracker;
      o_rdata_picked[b]  = (rdata_pick == BANK_W'(b));
    end
  end

  // The valid outputs do not wait for the pick. A locked bank keeps its line offered, and
  // otherwise the pick finds a bank with a line whenever there is one.
  always_comb begin
    o_victim_valid = victim_lock_r ? victim_valid[victim_lock_bank_r] : victim_valid != '0;
    o_rdata_valid  = rdata_lock_r ? rdata_valid[rdata_lock_bank_r] : rdata_valid != '0;
  end

  always_comb begin
    victim_ready = '0;
    victim_ready[victim_pick] = i_victim_ready;
  end

  always_comb begin
    rdata_ready = '0;
    rdata_ready[rdata_pick] = i_rdata_ready;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      victim_next_r <= '0;
      victim_lock_r <= 1'b0;
      rdata_next_r  <= '0;
      rdata_lock_r  <= 1'b0;
    end else begin
      victim_lock_r <= o_victim_valid && !i_victim_ready;
      if (o_victim_valid && i_victim_ready) victim_next_r <= victim_pick + 1'b1;
      rdata_lock_r <= o_rdata_valid && !i_rdata_ready;
      if (o_rdata_valid && i_rdata_ready) rdata_next_r <= rdata_pick + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    victim_lock_bank_r <= victim_pick;
    rdata_lock_bank_r  <= rdata_pick;
  end

  // Assertions
`ifndef SYNTHESIS
  a_victim_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_victim_valid && !i_victim_ready |=> o_victim_valid && $stable(
      o_victim
  ));
  a_rdata_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_rdata_valid && !i_rdata_ready |=> o_rdata_valid && $stable(
      o_rdata
  ));
  a_victim_valid_picked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_victim_valid == victim_valid[victim_pick]);
  a_rdata_valid_picked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_rdata_valid == rdata_valid[rdata_pick]);
  a_one_push :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(req_valid));
  a_push_with_space :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_req_valid |-> |(req_valid & o_space));
  a_fill_ready_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_fill_wr_ready & ~i_fill_wr_valid) == '0);
  a_fill_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_fill_wr_valid & ~o_fill_wr_ready) != '0 |=>
      (($past(
      i_fill_wr_valid & ~o_fill_wr_ready
  ) & ~i_fill_wr_valid) == '0));
`endif

endmodule
