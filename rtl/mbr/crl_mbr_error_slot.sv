// Outstanding requests of one channel by ID hash, and the channel's error slot.
// A burst waits in the slot until nothing of its hash is outstanding at the controller, then
// the slot offers its SLVERR beats back to back (AxLEN + 1 for a read, one B for a write).
// The hash stays blocked while the slot holds it, so no later request of that hash can
// overtake the error response, and the slot frees when its last beat is taken.
module crl_mbr_error_slot
  import crl_mbr_pkg::*;
#(
    parameter int unsigned ID_W = DEFAULT_ID_W
) (
    input logic i_clk,
    input logic i_rst_n,

    // Issue into the output queue
    input logic              i_issue,
    input logic [  ID_W-1:0] i_issue_id,
    input logic [HASHES-1:0] i_issue_hash,
    input logic [HASHES-1:0] i_load_hash,

    // Burst into the slot
    input logic             i_load,
    input logic [ ID_W-1:0] i_load_id,
    input logic [LEN_W-1:0] i_load_len,

    // Response beat taken from the controller
    input logic            i_response,
    input logic [ID_W-1:0] i_response_id,
    input logic            i_response_last,

    output logic [HASHES-1:0] o_hash_blocked,
    output logic              o_busy,

    // Error beats
    output logic            o_active,
    output logic            o_active_nxt,
    input  logic            i_beat_take,
    output logic [ID_W-1:0] o_beat_id,
    output logic            o_beat_last
);

  localparam logic [PENDING_W-1:0] PENDING_MAX = '1;

  // Outstanding counts. An issue and a burst come with their hash one-hot from the queues,
  // because the grant arrives late, and their IDs are only checked against it.
  logic  [PENDING_W-1:0] pending_r        [HASHES];
  logic  [   HASHES-1:0] pending_up;
  logic  [   HASHES-1:0] pending_down;
  logic  [   HASHES-1:0] pending_full_nxt;
  hash_t                 issue_hash;
  hash_t                 response_hash;

  assign issue_hash    = id_hash(32'(i_issue_id));
  assign response_hash = id_hash(32'(i_response_id));

  // A count is full after this cycle's changes when it is full and does not go down, or is one
  // short and goes up. Both compares come from registers.
  always_comb begin
    for (int h = 0; h < HASHES; h++) begin
      pending_up[h] = i_issue_hash[h];
      pending_down[h] = i_response && i_response_last && (response_hash == hash_t'(h));
      pending_full_nxt[h] = (pending_r[h] == PENDING_MAX && (pending_up[h] || !pending_down[h])) ||
          (pending_r[h] == PENDING_MAX - 1'b1 && pending_up[h] && !pending_down[h]);
    end
  end

  // Both next counts are ready before the late issue picks one, so that it does not enter
  // the carry chain of a shared adder
  logic [PENDING_W-1:0] pending_if_up  [HASHES];
  logic [PENDING_W-1:0] pending_if_idle[HASHES];

  always_comb begin
    for (int h = 0; h < HASHES; h++) begin
      pending_if_up[h]   = pending_down[h] ? pending_r[h] : pending_r[h] + 1'b1;
      pending_if_idle[h] = pending_down[h] ? pending_r[h] - 1'b1 : pending_r[h];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int h = 0; h < HASHES; h++) pending_r[h] <= '0;
    end else begin
      for (int h = 0; h < HASHES; h++) begin
        pending_r[h] <= pending_up[h] ? pending_if_up[h] : pending_if_idle[h];
      end
    end
  end

  // Slot, its hash kept one-hot
  logic              slot_valid_r;
  logic [  ID_W-1:0] slot_id_r;
  logic [HASHES-1:0] slot_hash_r;
  logic [ LEN_W-1:0] beats_left_r;
  logic              active_r;
  logic [HASHES-1:0] pending_zero;
  logic              slot_drained;
  logic              slot_done;

  always_comb begin
    for (int h = 0; h < HASHES; h++) pending_zero[h] = pending_r[h] == '0;
  end

  // The slot starts one cycle after its hash drains, so that the controller's ready, which
  // must come from a flop, can drop in the same cycle as the first error beat is offered
  assign slot_drained = (slot_hash_r & pending_zero) != '0;
  assign slot_done = i_beat_take && (beats_left_r == '0);
  assign o_active_nxt = slot_valid_r && slot_drained && !slot_done;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_valid_r <= 1'b0;
      slot_id_r    <= '0;
      slot_hash_r  <= '0;
      beats_left_r <= '0;
      active_r     <= 1'b0;
    end else begin
      active_r <= o_active_nxt;
      if (i_load) begin
        slot_valid_r <= 1'b1;
        slot_id_r    <= i_load_id;
        slot_hash_r  <= i_load_hash;
        beats_left_r <= i_load_len;
      end else if (slot_done) begin
        slot_valid_r <= 1'b0;
      end else if (i_beat_take) begin
        beats_left_r <= beats_left_r - 1'b1;
      end
    end
  end

  // Blocked hashes, registered from the next counts and slot, because they start the
  // eligibility of every queue entry and so the arbiter loop
  logic [HASHES-1:0] blocked_r;
  logic [HASHES-1:0] blocked_nxt;

  always_comb begin
    for (int h = 0; h < HASHES; h++) begin
      blocked_nxt[h] = pending_full_nxt[h] ||
          i_load_hash[h] || (slot_valid_r && !slot_done && slot_hash_r[h]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      blocked_r <= '0;
    end else begin
      blocked_r <= blocked_nxt;
    end
  end

  assign o_hash_blocked = blocked_r;

  assign o_busy         = slot_valid_r;
  assign o_active       = active_r;
  assign o_beat_id      = slot_id_r;
  assign o_beat_last    = beats_left_r == '0;

  // Assertions
`ifndef SYNTHESIS
  logic [HASHES-1:0] blocked_counts;

  always_comb begin
    for (int h = 0; h < HASHES; h++) blocked_counts[h] = pending_r[h] == PENDING_MAX;
  end

  a_issue_hash :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_issue_hash == (i_issue ? HASHES'(1) << issue_hash : '0));
  a_load_hash :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_load_hash == (i_load ? HASHES'(1) << id_hash(
      32'(i_load_id)
  ) : '0));
  a_slot_hash_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) slot_valid_r |-> $onehot(slot_hash_r));
  a_blocked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_hash_blocked == (blocked_counts | (slot_valid_r ? slot_hash_r : '0)));
  a_one_issue :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_issue && i_load));
  a_issue_unblocked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_issue |-> !o_hash_blocked[issue_hash]);
  a_pending_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_issue |-> pending_r[issue_hash] != PENDING_MAX);
  a_response_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_response |-> pending_r[response_hash] != '0);
  a_load_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_load |-> !slot_valid_r);
  a_take_active :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_beat_take |-> active_r);
  a_active_drained :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      active_r |-> slot_valid_r && slot_drained);
  // Some checks are gated by the sampled reset as well, because the simulator can miss the last
  // reset cycle in disable iff when the bench releases the reset in the time step of the edge.
  // After a one-cycle reset that cycle still holds the state from before the reset.
  a_active_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && active_r && !slot_done |=> active_r && $stable(
      slot_id_r
  ));
`endif

endmodule
