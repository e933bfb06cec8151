// Write queues of the regulator. Every partition has a circular queue of DEPTH entries behind a
// registered AWREADY and a one-entry skid register, with the same-ID links of the read queues.
// W beats are taken in AW acceptance order. A beat goes to the oldest write still waiting for
// beats, else to the write entering its queue in the same cycle, else into a one-beat early
// register that is handed to the next write to enter. A single beat is kept in the beat RAM at its
// entry index and read in the grant cycle, and a burst's beats are counted and dropped.
module crl_mbr_write_queues
  import crl_mbr_pkg::*;
#(
    parameter int unsigned ID_W  = DEFAULT_ID_W,
    parameter int unsigned PARTS = DEFAULT_PARTS,
    parameter int unsigned DEPTH = DEFAULT_WRITE_DEPTH
) (
    input logic i_clk,
    input logic i_rst_n,

    // Upstream write address
    input  logic                    i_s_awvalid,
    output logic                    o_s_awready,
    input  logic         [ID_W-1:0] i_s_awid,
    input  addr_fields_t            i_s_aw,

    // Upstream write data
    input  logic              i_s_wvalid,
    output logic              o_s_wready,
    input  logic [DATA_W-1:0] i_s_wdata,
    input  logic [STRB_W-1:0] i_s_wstrb,

    output logic [PARTS-1:0] o_credit,

    // Arbitration
    input  logic [HASHES-1:0] i_hash_blocked,
    input  logic              i_slot_busy,
    input  logic              i_issue_ready,
    output logic [ PARTS-1:0] o_eligible,
    output logic [ PARTS-1:0] o_waiting,
    input  logic [ PARTS-1:0] i_grant,

    // Granted head
    output logic         [  ID_W-1:0] o_issue_id,
    output addr_fields_t              o_issue_fields,
    output logic                      o_issue_burst,
    output logic         [HASHES-1:0] o_issue_hash,
    output logic         [HASHES-1:0] o_burst_hash,

    // Beat of the write granted in the previous cycle
    output logic        o_wbeat_valid,
    output write_beat_t o_wbeat
);

  localparam int unsigned ENTRIES = PARTS * DEPTH;
  localparam int unsigned SLOT_W = $clog2(DEPTH);
  localparam int unsigned SELECT_W = $clog2(PARTS);
  localparam int unsigned INDEX_W = $clog2(ENTRIES);
  localparam int unsigned FILL_W = $clog2(DEPTH + 1);
  localparam int unsigned FIELDS_W = $bits(addr_fields_t);
  localparam int unsigned ORDER_W = $clog2(ENTRIES + 1);
  localparam int unsigned WBEAT_W = $bits(write_beat_t);

  if (DEPTH < 2 || (DEPTH & (DEPTH - 1)) != 0) begin : g_bad_depth
    $error("DEPTH must be a power of two of at least 2");
  end
  if (PARTS < 2 || (PARTS & (PARTS - 1)) != 0 || PARTS > (1 << PART_W)) begin : g_bad_parts
    $error("PARTS must be a power of two from 2 to 2**PART_W");
  end

  // Entries
  logic         [ ENTRIES-1:0] valid_r;
  logic         [ ENTRIES-1:0] youngest_r;
  logic         [ ENTRIES-1:0] link_valid_r;
  logic         [ INDEX_W-1:0] link_r            [ENTRIES];
  logic         [    ID_W-1:0] id_r              [ENTRIES];
  hash_t                       hash_r            [ENTRIES];
  logic         [ ENTRIES-1:0] burst_r;
  logic         [ ENTRIES-1:0] beat_done_r;
  addr_fields_t                fields_r          [ENTRIES];

  // Queue pointers
  logic         [  SLOT_W-1:0] head_r            [  PARTS];
  logic         [   DEPTH-1:0] head_onehot_r     [  PARTS];
  logic         [  SLOT_W-1:0] tail_r            [  PARTS];
  logic         [  FILL_W-1:0] fill_r            [  PARTS];
  logic         [   PARTS-1:0] full;

  // Port and skid
  logic                        ready_r;
  logic                        ready_nxt;
  logic                        skid_valid_r;
  logic                        skid_valid_nxt;
  logic         [    ID_W-1:0] skid_id_r;
  addr_fields_t                skid_fields_r;
  logic                        handshake;

  // New request, parked or presented
  logic                        new_valid;
  logic         [    ID_W-1:0] new_id;
  addr_fields_t                new_fields;
  logic         [SELECT_W-1:0] new_part;
  logic                        push;
  logic         [   PARTS-1:0] push_part;
  logic         [ ENTRIES-1:0] push_entry;

  // Same-ID links
  logic         [ ENTRIES-1:0] id_match;
  logic         [   PARTS-1:0] new_link_valid;
  logic         [ INDEX_W-1:0] new_link;
  logic         [   PARTS-1:0] link_at_head      [ENTRIES];
  logic         [ ENTRIES-1:0] link_resolve;

  // Issue
  logic                        issue;
  logic         [ ENTRIES-1:0] issue_entry;
  logic         [SELECT_W-1:0] issue_part;
  logic         [  SLOT_W-1:0] issue_slot;
  logic         [ INDEX_W-1:0] issue_index;
  logic         [   PARTS-1:0] credit_r;

  // Heads
  logic         [   PARTS-1:0] head_valid;
  logic         [   PARTS-1:0] head_link;
  logic         [   PARTS-1:0] head_burst;
  hash_t                       head_hash         [  PARTS];
  logic         [    ID_W-1:0] head_id           [  PARTS];
  logic         [FIELDS_W-1:0] head_fields       [  PARTS];
  logic         [FIELDS_W-1:0] issue_fields_bits;
  logic         [   PARTS-1:0] head_done;
  logic         [ ENTRIES-1:0] entry_ready;
  logic         [  HASHES-1:0] head_hash_onehot  [  PARTS];

  // W order and beats
  logic         [ INDEX_W-1:0] order_r           [ENTRIES];
  logic         [ INDEX_W-1:0] order_head_r;
  logic         [ INDEX_W-1:0] order_tail_r;
  logic         [ ORDER_W-1:0] order_fill_r;
  logic         [ ORDER_W-1:0] order_fill_nxt;
  logic         [   LEN_W-1:0] beat_count_r;
  logic                        wready_r;
  logic                        wready_nxt;
  logic         [         1:0] order_step;
  logic                        w_handshake;
  write_beat_t                 w_beat;
  logic         [ INDEX_W-1:0] w_index;
  logic         [   LEN_W-1:0] w_len_r;
  logic         [   LEN_W-1:0] w_len_nxt;
  logic         [ INDEX_W-1:0] w_next_index;
  logic         [   LEN_W-1:0] w_next_len;
  logic                        w_burst;
  logic                        w_last;
  logic                        w_pop;
  logic         [ ENTRIES-1:0] w_done_entry;
  logic                        order_waiting;
  logic                        order_push;
  logic                        w_to_head;

  // Beat of the new request
  logic         [ INDEX_W-1:0] new_index;
  logic                        new_burst;
  logic                        new_beat;
  logic                        new_done;
  logic                        new_write;
  logic                        push_full;

  // Early register
  write_beat_t                 early_beat_r;
  logic                        early_valid_r;
  logic                        early_valid_nxt;
  logic                        deferred_r;
  logic                        deferred_nxt;
  logic         [ INDEX_W-1:0] deferred_index_r;

  // Beat RAM
  logic                        ram_rd_en;
  logic                        ram_wr_en;
  logic         [ INDEX_W-1:0] ram_wr_addr;
  write_beat_t                 ram_wr_data;
  logic         [ WBEAT_W-1:0] ram_rd_data;
  logic                        wbeat_valid_r;

  function automatic logic [INDEX_W-1:0] entry_index(input int unsigned part,
                                                     input int unsigned slot);
    return INDEX_W'(part * DEPTH + slot);
  endfunction

  // Registered ready, the reset input keeps it low during reset
  assign o_s_awready = ready_r && i_rst_n;
  assign handshake = i_s_awvalid && o_s_awready;

  // A parked request comes first, the channel is not ready while it waits
  assign new_valid = skid_valid_r || handshake;
  assign new_id = skid_valid_r ? skid_id_r : i_s_awid;
  assign new_fields = skid_valid_r ? skid_fields_r : i_s_aw;
  assign new_part = new_fields.user[SELECT_W-1:0];

  always_comb begin
    for (int p = 0; p < PARTS; p++) full[p] = fill_r[p] == FILL_W'(DEPTH);
  end

  // An entry freeing in this cycle makes room for the new request. The grant bit of each
  // partition goes straight into its own push term, because it arrives late.
  always_comb begin
    for (int p = 0; p < PARTS; p++) begin
      push_part[p] = new_valid && new_part == SELECT_W'(p) && (!full[p] || i_grant[p]);
      for (int s = 0; s < DEPTH; s++) begin
        push_entry[p*DEPTH+s] = push_part[p] && tail_r[p] == SLOT_W'(s);
      end
    end
  end

  assign push = |push_part;
  assign skid_valid_nxt = new_valid && !push;
  assign ready_nxt = !skid_valid_nxt;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ready_r <= 1'b1;
      skid_valid_r <= 1'b0;
    end else begin
      ready_r <= ready_nxt;
      skid_valid_r <= skid_valid_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (handshake) begin
      skid_id_r <= i_s_awid;
      skid_fields_r <= i_s_aw;
    end
  end

  // Issue of the granted head
  always_comb begin
    issue_part = '0;
    issue_slot = '0;
    for (int p = 0; p < PARTS; p++) begin
      issue_part |= i_grant[p] ? SELECT_W'(p) : '0;
      issue_slot |= i_grant[p] ? head_r[p] : '0;
      for (int s = 0; s < DEPTH; s++) begin
        issue_entry[p*DEPTH+s] = i_grant[p] && head_r[p] == SLOT_W'(s);
      end
    end
  end

  assign issue = |i_grant;
  assign issue_index = {issue_part, issue_slot};

  // Youngest held entry of the new ID. It needs no link when it is in the same partition, where
  // queue order covers it, or when it issues in this cycle. The link bit is formed once for each
  // partition the request may enter, so that neither the partition nor the grant meets a
  // broadcast to every entry.
  always_comb begin
    new_link = '0;
    for (int e = 0; e < ENTRIES; e++) begin
      id_match[e] = valid_r[e] && youngest_r[e] && id_r[e] == new_id;
      new_link |= id_match[e] ? INDEX_W'(e) : '0;
    end
    for (int p = 0; p < PARTS; p++) begin
      new_link_valid[p] = 1'b0;
      for (int e = 0; e < ENTRIES; e++) begin
        if (e / DEPTH != p) new_link_valid[p] |= id_match[e] && !issue_entry[e];
      end
    end
  end

  // A link resolves when its target issues. The target's place at its queue head is decoded from
  // registers, so that the late grant only meets an AND-OR at the end.
  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      for (int p = 0; p < PARTS; p++) begin
        link_at_head[e][p] = link_r[e][INDEX_W-1:SLOT_W] == SELECT_W'(p) &&
            head_r[p] == link_r[e][SLOT_W-1:0];
      end
      link_resolve[e] = |(i_grant & link_at_head[e]);
    end
  end

  // Entry state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
      youngest_r <= '0;
      link_valid_r <= '0;
      beat_done_r <= '0;
    end else begin
      for (int e = 0; e < ENTRIES; e++) begin
        if (push_entry[e]) begin
          valid_r[e] <= 1'b1;
          youngest_r[e] <= 1'b1;
          link_valid_r[e] <= new_link_valid[e/DEPTH];
          beat_done_r[e] <= new_done;
        end else begin
          if (w_done_entry[e]) beat_done_r[e] <= 1'b1;
          if (issue_entry[e]) valid_r[e] <= 1'b0;
          if (issue_entry[e] || (push && id_match[e])) youngest_r[e] <= 1'b0;
          if (link_resolve[e]) link_valid_r[e] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int e = 0; e < ENTRIES; e++) begin
      if (push_entry[e]) begin
        link_r[e] <= new_link;
        id_r[e] <= new_id;
        hash_r[e] <= id_hash(32'(new_id));
        burst_r[e] <= new_fields.len != '0;
        fields_r[e] <= new_fields;
      end
    end
  end

  // Queue pointers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int p = 0; p < PARTS; p++) begin
        head_r[p] <= '0;
        head_onehot_r[p] <= DEPTH'(1);
        tail_r[p] <= '0;
        fill_r[p] <= '0;
      end
    end else begin
      for (int p = 0; p < PARTS; p++) begin
        if (i_grant[p]) begin
          head_r[p] <= head_r[p] + SLOT_W'(1);
          head_onehot_r[p] <= {head_onehot_r[p][DEPTH-2:0], head_onehot_r[p][DEPTH-1]};
        end
        if (push_part[p]) tail_r[p] <= tail_r[p] + SLOT_W'(1);
        if (push_part[p] && !i_grant[p]) begin
          fill_r[p] <= fill_r[p] + FILL_W'(1);
        end else if (i_grant[p] && !push_part[p]) begin
          fill_r[p] <= fill_r[p] - FILL_W'(1);
        end
      end
    end
  end

  // Heads and eligibility, from registers only. Every entry is checked against the hash
  // blocks first, and a one-hot copy of the head pointer selects last. The eligible bits start
  // the arbiter loop, and the binary pointer has a large fan-out.
  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      entry_ready[e] = valid_r[e] && beat_done_r[e] && !link_valid_r[e] &&
          !i_hash_blocked[hash_r[e]];
    end
  end

  always_comb begin
    for (int p = 0; p < PARTS; p++) begin
      o_waiting[p] = (head_onehot_r[p] & entry_ready[p*DEPTH+:DEPTH]) != '0 &&
          !(i_slot_busy && (head_onehot_r[p] & burst_r[p*DEPTH+:DEPTH]) != '0);
      o_eligible[p] = i_issue_ready && o_waiting[p];
    end
  end

  always_comb begin
    for (int p = 0; p < PARTS; p++) begin
      head_valid[p] = 1'b0;
      head_link[p] = 1'b0;
      head_burst[p] = 1'b0;
      head_done[p] = 1'b0;
      head_hash[p] = '0;
      head_id[p] = '0;
      head_fields[p] = '0;
      for (int s = 0; s < DEPTH; s++) begin
        if (head_r[p] == SLOT_W'(s)) begin
          head_valid[p] = valid_r[entry_index(p, s)];
          head_link[p] = link_valid_r[entry_index(p, s)];
          head_burst[p] = burst_r[entry_index(p, s)];
          head_done[p] = beat_done_r[entry_index(p, s)];
          head_hash[p] = hash_r[entry_index(p, s)];
          head_id[p] = id_r[entry_index(p, s)];
          head_fields[p] = fields_r[entry_index(p, s)];
        end
      end
      head_hash_onehot[p] = HASHES'(1) << head_hash[p];
    end
  end

  // Granted head out. Its ID hash goes out one-hot as well, apart for a request and a burst, so
  // that the outstanding counts and the error slot take the late grant through an AND-OR alone.
  always_comb begin
    o_issue_id = '0;
    issue_fields_bits = '0;
    o_issue_burst = 1'b0;
    o_issue_hash = '0;
    o_burst_hash = '0;
    for (int p = 0; p < PARTS; p++) begin
      o_issue_hash |= head_hash_onehot[p] & {HASHES{i_grant[p] && !head_burst[p]}};
      o_burst_hash |= head_hash_onehot[p] & {HASHES{i_grant[p] && head_burst[p]}};
      o_issue_id |= head_id[p] & {ID_W{i_grant[p]}};
      issue_fields_bits |= head_fields[p] & {FIELDS_W{i_grant[p]}};
      o_issue_burst |= head_burst[p] && i_grant[p];
    end
  end

  assign o_issue_fields = addr_fields_t'(issue_fields_bits);

  // Credits
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      credit_r <= '0;
    end else begin
      credit_r <= i_grant;
    end
  end

  assign o_credit = credit_r & {PARTS{i_rst_n}};

  // W port
  assign o_s_wready = wready_r && i_rst_n;
  assign w_handshake = i_s_wvalid && o_s_wready;
  assign w_beat = '{strb: i_s_wstrb, data: i_s_wdata};
  assign order_waiting = order_fill_r != '0;
  assign w_to_head = w_handshake && order_waiting;

  // Beat for the new request
  assign new_index = {new_part, tail_r[new_part]};
  assign new_burst = new_fields.len != '0;
  assign new_beat = early_valid_r || (w_handshake && !order_waiting);
  assign new_done = new_beat && !new_burst;
  assign push_full = (push_part & full) != '0;

  // A new request with room in its queue always enters, so the direct write needs no grant
  assign new_write = new_valid && new_done && !full[new_part];

  // A write that enters a full queue in the cycle its head issues takes the slot being read, and
  // a RAM read and write of one word in a cycle returns unknown data. Its beat stays in the early
  // register and is written in the next cycle, with WREADY low for that cycle. The entry is not
  // at its queue head before then, because DEPTH is at least 2.
  assign deferred_nxt = push_full && new_done;
  assign early_valid_nxt = new_beat && !push;
  assign wready_nxt = !(early_valid_nxt || deferred_nxt);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      early_valid_r <= 1'b0;
      deferred_r <= 1'b0;
      wready_r <= 1'b1;
    end else begin
      early_valid_r <= early_valid_nxt;
      deferred_r <= deferred_nxt;
      wready_r <= wready_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (w_handshake && !order_waiting) early_beat_r <= w_beat;
    if (deferred_nxt) deferred_index_r <= new_index;
  end

  // W order of the writes still waiting for beats
  always_comb begin
    w_index = '0;
    w_next_index = '0;
    for (int k = 0; k < ENTRIES; k++) begin
      if (order_head_r == INDEX_W'(k)) w_index = order_r[k];
      if (order_head_r + INDEX_W'(1) == INDEX_W'(k)) w_next_index = order_r[k];
    end
    w_next_len = '0;
    for (int e = 0; e < ENTRIES; e++) begin
      if (w_next_index == INDEX_W'(e)) w_next_len = fields_r[e].len;
    end
  end

  // The length of the write at the W head is kept in a register, loaded ahead from the order
  // queue or from a push into an empty one, to keep the two index muxes off the beat count.
  always_comb begin
    w_len_nxt = w_len_r;
    if (order_fill_r == '0) begin
      w_len_nxt = new_fields.len;
    end else if (w_pop) begin
      w_len_nxt = (order_fill_r == ORDER_W'(1)) ? new_fields.len : w_next_len;
    end
  end

  assign w_burst = w_len_r != '0;

  // A burst takes AWLEN + 1 beats, the last one completes the write
  assign w_last  = beat_count_r == w_len_r;
  assign w_pop   = w_to_head && w_last;

  always_comb begin
    for (int e = 0; e < ENTRIES; e++) w_done_entry[e] = w_pop && w_index == INDEX_W'(e);
  end

  assign order_push = push && !new_done;
  assign order_step = {order_push, w_pop};

  always_comb begin
    case (order_step)
      2'b10:   order_fill_nxt = order_fill_r + ORDER_W'(1);
      2'b01:   order_fill_nxt = order_fill_r - ORDER_W'(1);
      default: order_fill_nxt = order_fill_r;
    endcase
  end

  // A burst that took its first beat on entry is the only write waiting, so it starts the count
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      order_head_r <= '0;
      order_tail_r <= '0;
      order_fill_r <= '0;
      beat_count_r <= '0;
      w_len_r <= '0;
    end else begin
      if (w_pop) order_head_r <= order_head_r + INDEX_W'(1);
      if (order_push) order_tail_r <= order_tail_r + INDEX_W'(1);
      order_fill_r <= order_fill_nxt;
      if (w_to_head) begin
        beat_count_r <= w_last ? '0 : beat_count_r + LEN_W'(1);
      end else if (push && new_beat && new_burst) begin
        beat_count_r <= LEN_W'(1);
      end
      w_len_r <= w_len_nxt;
    end
  end

  // The free slot at the tail takes the new index in every cycle, so the late push only moves
  // the tail. A full order queue has no free slot unless its head leaves in the same cycle.
  always_ff @(posedge i_clk) begin
    if (order_fill_r != ORDER_W'(ENTRIES) || w_pop) order_r[order_tail_r] <= new_index;
  end

  // Beat RAM. The address select comes from registers, only the new index meets the AW input.
  assign ram_wr_en   = (w_to_head && !w_burst) || new_write || deferred_r;
  assign ram_wr_addr = order_waiting ? w_index : deferred_r ? deferred_index_r : new_index;
  assign ram_wr_data = (early_valid_r || deferred_r) ? early_beat_r : w_beat;
  assign ram_rd_en   = issue && !o_issue_burst;

  crl_ram_1r1w #(
      .DEPTH(ENTRIES),
      .WIDTH(WBEAT_W)
  ) u_beats (
      .i_clk    (i_clk),
      .i_rd_en  (ram_rd_en),
      .i_rd_addr(issue_index),
      .o_rd_data(ram_rd_data),
      .i_wr_en  (ram_wr_en),
      .i_wr_addr(ram_wr_addr),
      .i_wr_data(ram_wr_data),
      .i_wr_mask({WBEAT_W{1'b1}})
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wbeat_valid_r <= 1'b0;
    end else begin
      wbeat_valid_r <= ram_rd_en;
    end
  end

  assign o_wbeat_valid = wbeat_valid_r;
  assign o_wbeat = write_beat_t'(ram_rd_data);

`ifndef SYNTHESIS
  // Entries taken less credits returned, per partition
  int credit_balance[PARTS];
  logic [ENTRIES-1:0] link_ok;
  logic [ENTRIES-1:0] youngest_ok;
  logic [PARTS-1:0] head_blocked;

  always_comb begin
    for (int p = 0; p < PARTS; p++) head_blocked[p] = i_hash_blocked[head_hash[p]];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int p = 0; p < PARTS; p++) credit_balance[p] <= 0;
    end else begin
      for (int p = 0; p < PARTS; p++) begin
        credit_balance[p] <= credit_balance[p] + int'(push_part[p]) - int'(o_credit[p]);
      end
    end
  end

  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      link_ok[e] = !(valid_r[e] && link_valid_r[e]) ||
          (valid_r[link_r[e]] && id_r[link_r[e]] == id_r[e] &&
           link_r[e][INDEX_W-1:SLOT_W] != SELECT_W'(e / DEPTH));
      youngest_ok[e] = valid_r[e] || !youngest_r[e];
    end
  end

  // Some checks are gated by the sampled reset as well, because the simulator can miss the last
  // reset cycle in disable iff when the bench releases the reset in the time step of the edge.
  // After a one-cycle reset that cycle still holds the state from before the reset.
  for (genvar p = 0; p < PARTS; p++) begin : g_part_checks
    a_credit_outstanding :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_rst_n |-> credit_balance[p] >= int'(o_credit[p]) &&
        credit_balance[p] - int'(o_credit[p]) <= int'(DEPTH));
    a_push_room :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        push_part[p] |-> !full[p] || i_grant[p]);
    a_head_onehot :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        head_onehot_r[p] == DEPTH'(1) << head_r[p]);
    a_fill :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) fill_r[p] <= FILL_W'(DEPTH));
  end

  a_no_handshake_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_s_awready);
  a_no_credit_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> o_credit == '0);
  a_grant_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(i_grant));
  a_grant_eligible :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_grant & ~o_eligible) == '0);
  a_parked_not_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) skid_valid_r |-> !o_s_awready);
  a_ready_follows_skid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ready_r == !skid_valid_r);
  a_parked_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && skid_valid_r && !push |=> skid_valid_r && $stable(
      skid_id_r
  ) && $stable(
      skid_fields_r
  ));
  a_one_youngest :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) new_valid |-> $onehot0(id_match));
  a_youngest_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) &youngest_ok);
  a_wready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      wready_r == !(early_valid_r || deferred_r));
  a_order_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      order_push |-> order_fill_r < ORDER_W'(ENTRIES) || w_pop);
  a_w_head_waits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      order_fill_r != '0 |-> valid_r[w_index] && !beat_done_r[w_index]);
  a_beat_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      order_fill_r != '0 |-> beat_count_r <= w_len_r);
  a_beat_count_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      order_fill_r == '0 |-> beat_count_r == '0);
  a_w_len :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      order_fill_r != '0 |-> w_len_r == fields_r[w_index].len);
  a_ram_no_collision :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ram_rd_en && ram_wr_en |-> issue_index != ram_wr_addr);

  // Early register
  a_early_no_overwrite :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      early_valid_r || deferred_r |-> !w_handshake);
  a_early_exclusive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(early_valid_r && deferred_r));
  a_early_no_waiting :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      early_valid_r || deferred_r |-> order_fill_r == '0);
  a_early_wready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      early_valid_r && order_fill_r == '0 |-> !o_s_wready);
  a_early_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && early_valid_r && !push |=> early_valid_r && $stable(
      early_beat_r
  ));
  a_early_to_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      early_valid_r && push && !new_burst && !push_full |->
      ram_wr_en && ram_wr_addr == new_index && ram_wr_data == early_beat_r);
  a_early_to_burst :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && early_valid_r && push && new_burst |=>
      order_fill_r != '0 && beat_count_r == LEN_W'(1) && w_index == $past(
      new_index
  ));
  a_deferred_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      deferred_r |-> ram_wr_en && ram_wr_addr == deferred_index_r && ram_wr_data == early_beat_r);
  a_deferred_not_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      deferred_r |-> !(issue && issue_index == deferred_index_r));
  a_link_target :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) &link_ok);
  a_issue_hash :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_issue_hash | o_burst_hash) == ((i_grant != '0) ? HASHES'(1) << id_hash(
      32'(o_issue_id)
  ) : '0));
  a_burst_hash :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_burst_hash != '0) == (i_grant != '0 && o_issue_burst));
  a_eligible_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_eligible == (i_issue_ready ? head_valid & head_done & ~head_link &
      ~(head_burst & {PARTS{i_slot_busy}}) & ~head_blocked : '0));
`endif

endmodule
