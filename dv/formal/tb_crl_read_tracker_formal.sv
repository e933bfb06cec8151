// Random legal traffic for the read tracker properties
module tb_crl_read_tracker_formal;
  import crl_pkg::*;

  localparam int unsigned ENTRIES = 4;

  logic                       clk = 1'b0;
  logic                       rst_n;
  logic                       alloc_valid;
  tracker_alloc_t             alloc;
  tracker_idx_t               free_index;
  logic           [PARTS-1:0] part_ok;
  logic                       data_valid;
  tracker_idx_t               data_tracker;
  logic                       data_error;
  logic                       data_bypass;
  logic                       data_head;
  logic                       ack_valid;
  tracker_idx_t               ack_index;
  logic                       issue_enable;
  logic                       issue_valid;
  tracker_idx_t               issue_index;
  axi_id_t                    issue_id;
  part_t                      issue_part;
  logic                       issue_last;
  logic                       issue_zero;
  logic                       issue_error;
  logic                       free_valid;
  tracker_idx_t               free_tracker;
  part_t                      free_part;

  always #5 clk = !clk;

  crl_read_tracker_formal #(
      .ENTRIES(ENTRIES)
  ) u_harness (
      .i_clk               (clk),
      .i_rst_n             (rst_n),
      .i_alloc_valid       (alloc_valid),
      .i_alloc             (alloc),
      .o_free_index        (free_index),
      .o_part_ok           (part_ok),
      .i_data_valid        (data_valid),
      .i_data_tracker      (data_tracker),
      .i_data_error        (data_error),
      .i_data_bypass       (data_bypass),
      .o_data_head         (data_head),
      .i_prefetch_ack_valid(ack_valid),
      .i_prefetch_ack      (ack_index),
      .i_issue_enable      (issue_enable),
      .o_issue_valid       (issue_valid),
      .o_issue_index       (issue_index),
      .o_issue_id          (issue_id),
      .o_issue_part        (issue_part),
      .o_issue_last        (issue_last),
      .o_issue_zero        (issue_zero),
      .o_issue_error       (issue_error),
      .i_free_valid        (free_valid),
      .i_free_index        (free_tracker),
      .i_free_part         (free_part)
  );

  // Testbench view of every entry
  logic [ENTRIES-1:0] busy;
  logic [ENTRIES-1:0] waiting;
  logic [ENTRIES-1:0] sent;
  part_t part_of[ENTRIES];
  int cycles;
  int issued;
  int bypassed;
  int released;
  int resets;
  int short_resets;

  task automatic drive();
    int e;
    int start;

    alloc_valid = 1'b0;
    alloc = '0;
    if ($urandom_range(9) < 4) begin
      alloc.id = axi_id_t'($urandom_range(2));
      alloc.part = part_t'($urandom_range(3));
      alloc.error = $urandom_range(9) == 0;
      alloc.len = alloc.error ? LEN_W'($urandom_range(3)) : '0;
      alloc_valid = part_ok[alloc.part];
    end

    data_valid = 1'b0;
    data_tracker = '0;
    data_error = 1'b0;
    ack_valid = 1'b0;
    ack_index = '0;
    start = $urandom_range(ENTRIES - 1);
    for (int k = 0; k < ENTRIES; k++) begin
      e = (start + k) % ENTRIES;
      if (waiting[e] && !data_valid && $urandom_range(2) == 0) begin
        data_valid   = 1'b1;
        data_tracker = tracker_idx_t'(e);
        data_error   = $urandom_range(9) == 0;
      end else if (waiting[e] && !ack_valid && $urandom_range(9) == 0) begin
        ack_valid = 1'b1;
        ack_index = tracker_idx_t'(e);
      end
    end

    issue_enable = $urandom_range(3) != 0;

    free_valid = 1'b0;
    free_tracker = '0;
    free_part = '0;
    start = $urandom_range(ENTRIES - 1);
    for (int k = 0; k < ENTRIES; k++) begin
      e = (start + k) % ENTRIES;
      if (sent[e] && !free_valid && $urandom_range(1)) begin
        free_valid = 1'b1;
        free_tracker = tracker_idx_t'(e);
        free_part = part_of[e];
      end
    end

    // The bypass needs the head bit of the offered line
    #1 data_bypass = data_valid && data_head && $urandom_range(1);
  endtask

  task automatic observe();
    // A reset drops every read, whatever the inputs of its cycle
    if (!rst_n) begin
      busy = '0;
      waiting = '0;
      sent = '0;
      return;
    end
    if (alloc_valid) begin
      busy[free_index] = 1'b1;
      waiting[free_index] = !alloc.error;
      sent[free_index] = 1'b0;
      part_of[free_index] = alloc.part;
    end
    if (data_valid) waiting[data_tracker] = 1'b0;
    if (ack_valid) waiting[ack_index] = 1'b0;
    if (data_bypass) begin
      sent[data_tracker] = 1'b1;
      bypassed++;
    end
    if (issue_valid) begin
      issued++;
      if (issue_last) sent[issue_index] = 1'b1;
    end
    if (free_valid) begin
      busy[free_tracker] = 1'b0;
      sent[free_tracker] = 1'b0;
      released++;
    end
  endtask

  // Cycles of normal traffic before the next reset
  function automatic int reset_gap();
    return $urandom_range(1200, 200);
  endfunction

  initial begin
    int seed;
    int reset_at;
    int reset_left;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 4000;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    rst_n = 1'b0;
    alloc_valid = 1'b0;
    alloc = '0;
    data_valid = 1'b0;
    data_tracker = '0;
    data_error = 1'b0;
    data_bypass = 1'b0;
    ack_valid = 1'b0;
    ack_index = '0;
    issue_enable = 1'b0;
    free_valid = 1'b0;
    free_tracker = '0;
    free_part = '0;
    busy = '0;
    waiting = '0;
    sent = '0;
    issued = 0;
    bypassed = 0;
    released = 0;
    resets = 0;
    short_resets = 0;
    reset_left = 0;
    for (int e = 0; e < ENTRIES; e++) part_of[e] = '0;

    repeat (4) @(posedge clk);
    #1 rst_n = 1'b1;
    reset_at = reset_gap();

    // Resets of one cycle in the middle of the traffic, and now and then a longer one. The
    // inputs of a reset cycle still follow the state from before it, as in the slice.
    for (int c = 0; c < cycles; c++) begin
      if (c == reset_at) begin
        rst_n = 1'b0;
        reset_left = ($urandom_range(3) == 0) ? $urandom_range(3, 2) : 1;
        resets++;
        if (reset_left == 1) short_resets++;
      end
      drive();
      #4 observe();
      @(posedge clk);
      #1;
      if (!rst_n && --reset_left == 0) begin
        rst_n = 1'b1;
        reset_at = c + 1 + reset_gap();
      end
    end

    $display("issued %0d, bypassed %0d, released %0d, resets %0d (%0d of one cycle)", issued,
             bypassed, released, resets, short_resets);
    if (issued == 0 || bypassed == 0 || released == 0) $error("traffic never sent a read");
    else if (short_resets == 0) $error("no reset of one cycle in the run");
    else $display("TEST PASSED");
    $finish;
  end

endmodule
