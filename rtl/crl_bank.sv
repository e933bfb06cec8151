// One data bank is a one-port RAM behind an in-order request queue.
// The issue stage picks the queue head, a fill write or a write-back and registers the RAM
// inputs, the RAM is read or written in the access stage, and in the result stage a partial
// write is merged for its write-back while the read line goes to a three-entry result queue
// toward the WBB and the responses.
module crl_bank
  import crl_pkg::*;
#(
    parameter int unsigned SETS = 2048
) (
    input logic i_clk,
    input logic i_rst_n,

    // Tag pipeline requests
    input  logic      i_req_valid,
    input  bank_req_t i_req,
    output logic      o_space,
    output logic      o_freed,

    // Fill writes
    input  logic        [FILL_SLOTS-1:0] i_fill_valid,
    input  fill_write_t                  i_fill      [FILL_SLOTS],
    output logic        [FILL_SLOTS-1:0] o_fill_ready,

    // Marker done
    output logic      o_marker_valid,
    output mshr_idx_t o_marker_mshr,

    // Victim line to the WBB
    output logic         o_victim_valid,
    output victim_data_t o_victim,
    input  logic         i_victim_ready,

    // Read data to the responses
    output logic       o_rdata_valid,
    output read_data_t o_rdata,
    input  logic       i_rdata_ready
);

  localparam int unsigned SET_W = $clog2(SETS);
  localparam int unsigned WORDS = SETS / BANKS * WAYS;
  localparam int unsigned WORD_W = $clog2(WORDS);
  localparam int unsigned DEPTH = BANK_QUEUE_DEPTH;
  localparam int unsigned PTR_W = $clog2(DEPTH);
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);
  localparam int unsigned HOLD_DEPTH = 3;
  localparam int unsigned HOLD_W = $clog2(HOLD_DEPTH + 1);
  localparam int unsigned HOLD_PTR_W = $clog2(HOLD_DEPTH);
  localparam int unsigned ROOM_W = $clog2(HOLD_DEPTH + 3);

  // The RAM inputs come from registers in this many copies, each driving a quarter of the
  // macro rows, because synthesis leaves the nets to the macro pins unbuffered.
  localparam int unsigned RAM_COPIES = 4;
  localparam int unsigned COPY_W = $clog2(RAM_COPIES);

  // The low set bits select the bank and are not part of the word address.
  // verilator lint_off UNUSEDSIGNAL
  function automatic bank_word_t word_of(input set_t set, input way_t way);
    return bank_word_t'({set[SET_W-1:BANK_W], way});
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  function automatic logic [HOLD_PTR_W-1:0] hold_next(input logic [HOLD_PTR_W-1:0] ptr);
    return (ptr == HOLD_PTR_W'(HOLD_DEPTH - 1)) ? '0 : ptr + 1'b1;
  endfunction

  // Request queue
  bank_req_t                     queue_r            [     DEPTH];
  logic         [     PTR_W-1:0] push_ptr_r;
  logic         [     PTR_W-1:0] issue_ptr_r;
  logic         [     PTR_W-1:0] free_ptr_r;
  logic         [   COUNT_W-1:0] count_r;
  logic         [   COUNT_W-1:0] waiting_r;

  // Access stage
  logic                          access_valid_r;
  logic                          access_read_r;
  logic                          access_write_r;
  bank_word_t                    access_addr_r;
  bank_result_t                  access_out_r;

  // Result stage
  logic                          result_valid_r;
  logic                          result_read_r;
  logic                          result_write_r;
  bank_word_t                    result_addr_r;
  bank_result_t                  result_out_r;
  write_line_t                   result_wdata_r;
  logic                          result_full_line_r;

  // Result queue
  bank_result_t                  hold_r             [HOLD_DEPTH];
  logic         [HOLD_DEPTH-1:0] hold_victim_sent_r;
  logic         [HOLD_DEPTH-1:0] hold_read_sent_r;
  logic         [    HOLD_W-1:0] hold_count_r;
  logic         [HOLD_PTR_W-1:0] hold_read_r;
  logic         [HOLD_PTR_W-1:0] hold_write_r;

  // Fill pick
  logic         [    FILL_W-1:0] fill_next_r;
  logic                          fill_first_r;

  logic                          queue_open;

  assign o_space = (count_r < COUNT_W'(DEPTH));
  assign o_freed = access_valid_r;

  // Issue stage
  // The issue stage reads the head request and the access stage the oldest one, and each
  // uses only its own fields.
  // verilator lint_off UNUSEDSIGNAL
  bank_req_t head;
  bank_req_t late;
  // verilator lint_on UNUSEDSIGNAL
  logic      head_valid;
  logic      head_read;
  logic      head_port;
  logic      port_free;
  logic      merge_ahead;
  logic      room;
  logic      head_can;
  logic      fill_any;
  logic      fill_can;
  logic      contest;
  logic      fill_go;
  logic      head_go;
  fill_idx_t fill_pick;

  always_comb begin
    head = queue_r[issue_ptr_r];
    late = queue_r[free_ptr_r];
    head_valid = (waiting_r != '0);
    head_read = head.victim_read || head.data_read || (head.data_write && !head.full_line);
    head_port = head_read || head.data_write;
    port_free = !(result_valid_r && result_write_r);
    room = (ROOM_W'(hold_count_r) + ROOM_W'(result_valid_r) + ROOM_W'(access_valid_r))
        < ROOM_W'(HOLD_DEPTH);

    // A partial write in the access stage writes its word back two cycles later, so a head on
    // the same word waits until then.
    merge_ahead = access_valid_r && access_write_r && word_of(head.set, head.way) == access_addr_r;
    head_can = head_valid && room && (!head_port || (port_free && !merge_ahead));

    fill_pick = fill_next_r;
    for (int k = FILL_SLOTS - 1; k >= 0; k--) begin
      if (i_fill_valid[fill_next_r+FILL_W'(k)]) fill_pick = fill_next_r + FILL_W'(k);
    end
    fill_any = (i_fill_valid != '0);
    fill_can = fill_any && port_free;

    // On a clash the side that lost last time goes first, so neither starves.
    contest = fill_can && head_can && head_port;
    fill_go = fill_can && (!contest || fill_first_r);
    head_go = head_can && (!contest || !fill_first_r);

    o_fill_ready = fill_go ? (FILL_SLOTS'(1) << fill_pick) : '0;
  end

  // Data RAM
  logic                                    ram_en;
  logic                                    ram_we;
  bank_word_t                              ram_addr;
  line_data_t                              ram_wdata;
  line_data_t                              ram_rdata;
  line_data_t                              merged;
  logic       [    COPY_W-1:0]             ram_copy;
  logic       [RAM_COPIES-1:0]             ram_en_r;
  logic       [RAM_COPIES-1:0]             ram_we_r;
  logic       [RAM_COPIES-1:0][WORD_W-1:0] ram_addr_r;
  line_data_t [RAM_COPIES-1:0]             ram_wdata_r;

  always_comb begin
    for (int i = 0; i < STRB_W; i++) begin
      merged[8*i+:8] = (result_full_line_r || result_wdata_r.strb[i]) ?
          result_wdata_r.data[8*i+:8] : ram_rdata[8*i+:8];
    end

    ram_en    = 1'b0;
    ram_we    = 1'b0;
    ram_addr  = word_of(head.set, head.way);
    ram_wdata = head.wdata.data;
    if (result_valid_r && result_write_r) begin
      ram_en    = 1'b1;
      ram_we    = 1'b1;
      ram_addr  = result_addr_r;
      ram_wdata = merged;
    end else if (fill_go) begin
      ram_en    = 1'b1;
      ram_we    = 1'b1;
      ram_addr  = word_of(i_fill[fill_pick].set, i_fill[fill_pick].way);
      ram_wdata = i_fill[fill_pick].data;
    end else if (head_go && head_port) begin
      ram_en = 1'b1;
      ram_we = !head_read;
    end
  end

  // RAM input registers
  assign ram_copy = ram_addr[WORD_W-1-:COPY_W];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ram_en_r <= '0;
      ram_we_r <= '0;
    end else begin
      for (int k = 0; k < RAM_COPIES; k++) begin
        ram_en_r[k] <= ram_en && ram_copy == COPY_W'(k);
        if (ram_en && ram_copy == COPY_W'(k)) begin
          ram_we_r[k] <= ram_we;
        end
      end
    end
  end

  // A copy loads only for its own part of the array, which also keeps synthesis from joining
  // the copies into one register.
  always_ff @(posedge i_clk) begin
    for (int k = 0; k < RAM_COPIES; k++) begin
      if (ram_en && ram_copy == COPY_W'(k)) begin
        ram_addr_r[k] <= ram_addr[WORD_W-1:0];
      end
      if (ram_en && ram_we && ram_copy == COPY_W'(k)) begin
        ram_wdata_r[k] <= ram_wdata;
      end
    end
  end

  crl_ram_1p #(
      .DEPTH (WORDS),
      .WIDTH (DATA_W),
      .COPIES(RAM_COPIES)
  ) u_ram (
      .i_clk  (i_clk),
      .i_en   (ram_en_r),
      .i_we   (ram_we_r),
      .i_addr (ram_addr_r),
      .i_wdata(ram_wdata_r),
      .o_rdata(ram_rdata)
  );

  // Queue and stage control
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      push_ptr_r     <= '0;
      issue_ptr_r    <= '0;
      free_ptr_r     <= '0;
      count_r        <= '0;
      waiting_r      <= '0;
      access_valid_r <= 1'b0;
      access_read_r  <= 1'b0;
      access_write_r <= 1'b0;
      result_valid_r <= 1'b0;
      result_read_r  <= 1'b0;
      result_write_r <= 1'b0;
      fill_next_r    <= '0;
      fill_first_r   <= 1'b0;
    end else begin
      if (i_req_valid) push_ptr_r <= push_ptr_r + 1'b1;
      if (head_go) issue_ptr_r <= issue_ptr_r + 1'b1;
      if (access_valid_r) free_ptr_r <= free_ptr_r + 1'b1;
      count_r <= count_r + COUNT_W'(i_req_valid) - COUNT_W'(access_valid_r);
      waiting_r <= waiting_r + COUNT_W'(i_req_valid) - COUNT_W'(head_go);

      access_valid_r <= head_go;
      access_read_r <= head_go && head_read;
      access_write_r <= head_go && head_read && head.data_write;
      result_valid_r <= access_valid_r;
      result_read_r <= access_read_r;
      result_write_r <= access_write_r;

      if (fill_go) fill_next_r <= fill_pick + 1'b1;
      if (contest) fill_first_r <= !fill_first_r;
    end
  end

  // The slot at the push pointer is free unless the queue is full, so it is written in every
  // such cycle and the late request valid never reaches the enables of the queue entries. The
  // oldest entry leaves in a cycle with access_valid_r, after its last read.
  assign queue_open = o_space || access_valid_r;

  always_ff @(posedge i_clk) begin
    if (queue_open) queue_r[push_ptr_r] <= i_req;
    if (head_go) begin
      access_addr_r <= word_of(head.set, head.way);
      access_out_r.victim <= head.victim_read;
      access_out_r.victim_entry <= head.victim_entry;
      access_out_r.read <= head.data_read;
      access_out_r.tracker <= head.tracker;
      access_out_r.marker <= head.marker;
      access_out_r.marker_mshr <= head.marker_mshr;
      access_out_r.data <= '0;
    end
    if (access_valid_r) begin
      result_addr_r <= access_addr_r;
      result_out_r  <= access_out_r;
    end
    if (access_valid_r && access_write_r) begin
      result_wdata_r     <= late.wdata;
      result_full_line_r <= late.full_line;
    end
  end

  // Result hand-off
  // The line mux takes its selects from registers of their own, a flag and a one-hot copy of
  // the read pointer, so their wide fan-out stays off the path from the queue state to the
  // valid and tracker outputs.
  bank_result_t                  fresh;
  bank_result_t                  front;
  bank_result_t                  hold_front;
  line_data_t                    hold_line;
  logic                          hold_line_r;
  logic         [HOLD_DEPTH-1:0] hold_line_pick_r;
  logic                          front_valid;
  logic                          front_victim_sent;
  logic                          front_read_sent;
  logic                          hold_any;
  logic                          victim_done;
  logic                          read_done;
  logic                          complete;
  logic                          hold_push;
  logic                          hold_pop;
  logic         [    HOLD_W-1:0] hold_count_done;
  logic         [    HOLD_W-1:0] hold_count_wait;

  always_comb begin
    fresh             = result_out_r;
    fresh.data        = ram_rdata;

    hold_front        = hold_r[0];
    front_victim_sent = 1'b0;
    front_read_sent   = 1'b0;
    for (int k = 1; k < HOLD_DEPTH; k++) begin
      if (hold_read_r == HOLD_PTR_W'(k)) hold_front = hold_r[k];
    end
    for (int k = 0; k < HOLD_DEPTH; k++) begin
      if (hold_read_r == HOLD_PTR_W'(k)) begin
        front_victim_sent = hold_victim_sent_r[k];
        front_read_sent   = hold_read_sent_r[k];
      end
    end

    hold_line = '0;
    for (int k = 0; k < HOLD_DEPTH; k++) begin
      hold_line |= hold_r[k].data & {DATA_W{hold_line_pick_r[k]}};
    end

    hold_any          = (hold_count_r != '0);
    front_valid       = hold_any || result_valid_r;
    front             = hold_any ? hold_front : fresh;
    front.data        = hold_line_r ? hold_line : fresh.data;
    front_victim_sent = hold_any && front_victim_sent;
    front_read_sent   = hold_any && front_read_sent;

    o_victim_valid    = front_valid && front.victim && !front_victim_sent;
    o_victim.entry    = front.victim_entry;
    o_victim.data     = front.data;
    o_rdata_valid     = front_valid && front.read && !front_read_sent;
    o_rdata.tracker   = front.tracker;
    o_rdata.error     = 1'b0;
    o_rdata.data      = front.data;
  end

  // Completion sits in its own block, so the simulator sees no loop through the ready inputs.
  // The WBB's victim ready comes late from the T3 command, so the next count is worked out
  // for a completed and a waiting front line, and completion only selects.
  always_comb begin
    victim_done = !o_victim_valid || i_victim_ready;
    read_done   = !o_rdata_valid || i_rdata_ready;
    complete    = front_valid && victim_done && read_done;

    hold_pop    = hold_any && complete;
    hold_push   = result_valid_r && (hold_any || !complete);

    hold_count_done = hold_any ? hold_count_r + HOLD_W'(result_valid_r) - 1'b1 : '0;
    hold_count_wait = hold_count_r + HOLD_W'(result_valid_r);
  end

  // A line shown straight from the RAM keeps what it already sent when it moves to the queue.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hold_count_r       <= '0;
      hold_read_r        <= '0;
      hold_write_r       <= '0;
      hold_victim_sent_r <= '0;
      hold_read_sent_r   <= '0;
      hold_line_r        <= 1'b0;
      hold_line_pick_r   <= HOLD_DEPTH'(1);
      o_marker_valid     <= 1'b0;
    end else begin
      hold_count_r <= complete ? hold_count_done : hold_count_wait;
      hold_line_r  <= complete ? hold_count_done != '0 : hold_count_wait != '0;
      if (hold_pop) begin
        hold_read_r <= hold_next(hold_read_r);
        hold_line_pick_r <= {hold_line_pick_r[HOLD_DEPTH-2:0], hold_line_pick_r[HOLD_DEPTH-1]};
      end
      if (hold_push) hold_write_r <= hold_next(hold_write_r);

      // The flags do not wait for completion, so the ready inputs reach them at the last gate.
      // A front entry that completes leaves the queue, and an entry written without a push is
      // outside it, so neither flag is read before the entry is pushed again.
      if (hold_any) begin
        hold_victim_sent_r[hold_read_r] <= front_victim_sent || (o_victim_valid && i_victim_ready);
        hold_read_sent_r[hold_read_r]   <= front_read_sent || (o_rdata_valid && i_rdata_ready);
      end
      if (result_valid_r) begin
        hold_victim_sent_r[hold_write_r] <= !hold_any && o_victim_valid && i_victim_ready;
        hold_read_sent_r[hold_write_r]   <= !hold_any && o_rdata_valid && i_rdata_ready;
      end
      o_marker_valid <= complete && front.marker;
    end
  end

  // The room check keeps a queue entry free for the result stage, so the line is written there
  // in every result cycle and the wide enable does not wait for the ready inputs.
  always_ff @(posedge i_clk) begin
    if (complete) o_marker_mshr <= front.marker_mshr;
    if (result_valid_r) hold_r[hold_write_r] <= fresh;
  end

  // Assertions
`ifndef SYNTHESIS
  a_one_copy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(ram_en_r));

  for (genvar k = 0; k < RAM_COPIES; k++) begin : g_copy_checks
    a_copy_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        ram_en_r[k] |-> ram_addr_r[k][WORD_W-1-:COPY_W] == COPY_W'(k));
  end

  a_queue_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_req_valid |-> o_space);
  a_hold_slot_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      result_valid_r |-> hold_count_r < HOLD_W'(HOLD_DEPTH));
  a_hold_count_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 1'b1 |=> hold_count_r == $past(
      hold_count_r + HOLD_W'(hold_push) - HOLD_W'(hold_pop)
  ));
  a_hold_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(hold_push && !hold_pop && hold_count_r == HOLD_W'(HOLD_DEPTH)));
  a_hold_line_select :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      hold_line_r == hold_any && hold_line_pick_r == HOLD_DEPTH'(1) << hold_read_r);
  a_hold_pointers :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      hold_read_r < HOLD_PTR_W'(HOLD_DEPTH) && hold_write_r < HOLD_PTR_W'(HOLD_DEPTH));
  a_read_data_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      result_valid_r && (result_out_r.victim || result_out_r.read) |-> result_read_r);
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
  a_fill_ready_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      o_fill_ready
  ) && ((o_fill_ready & ~i_fill_valid) == '0));
  a_count_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      count_r <= COUNT_W'(DEPTH) &&
      waiting_r + COUNT_W'(access_valid_r) == count_r);

  // Fill order. Lookups of a line replay while it sits in a fill slot, so every RAM access of
  // the filled word still queued here is older than the fill and must reach the RAM first.
  bank_word_t             fill_word;
  logic       [DEPTH-1:0] fill_queued;
  logic                   fill_passes;

  always_comb begin
    fill_word = word_of(i_fill[fill_pick].set, i_fill[fill_pick].way);
    for (int i = 0; i < DEPTH; i++) begin
      fill_queued[i] = COUNT_W'(PTR_W'(PTR_W'(i) - issue_ptr_r)) < waiting_r
          && (queue_r[i].victim_read || queue_r[i].data_read || queue_r[i].data_write)
          && word_of(queue_r[i].set, queue_r[i].way) == fill_word;
    end
    fill_passes = fill_queued != '0
        || (access_valid_r && access_write_r && access_addr_r == fill_word);
  end

  a_fill_after_older_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fill_go |-> !fill_passes);
`endif

endmodule
