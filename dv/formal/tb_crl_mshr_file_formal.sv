// Random legal traffic for the MSHR file properties
module tb_crl_mshr_file_formal;
  import crl_pkg::*;

  localparam int unsigned SETS = 16;
  localparam int unsigned MSHRS = 4;
  localparam int unsigned WAY_COUNT = 4;
  localparam int unsigned POOL = 16;
  localparam int unsigned MEM_DEPTH = 8;

  logic                             clk = 1'b0;
  logic                             rst_n;
  config_t                          cfg;
  tracker_idx_t                     track_tracker;
  logic            [  OFFSET_W-1:0] track_byte;
  logic                             cmd_valid;
  mshr_cmd_t                        cmd;
  mshr_status_t                     status           [     MSHRS];
  logic                             free_any;
  mshr_idx_t                        free_index;
  logic            [     PARTS-1:0] demand_ok;
  logic            [     PARTS-1:0] prefetch_ok;
  logic            [     MSHRS-1:0] freed;
  fill_status_t                     fill_status      [FILL_SLOTS];
  logic            [FILL_SLOTS-1:0] fill_freed;
  logic                             arvalid;
  logic                             arready;
  logic            [  MEM_ID_W-1:0] arid;
  logic            [    ADDR_W-1:0] araddr;
  logic                             rvalid;
  logic                             rready;
  logic            [  MEM_ID_W-1:0] rid;
  logic            [    DATA_W-1:0] rdata_beat;
  logic            [           1:0] rresp;
  logic            [     BANKS-1:0] marker_valid;
  mshr_idx_t                        marker_mshr      [     BANKS];
  logic            [FILL_SLOTS-1:0] fill_wr_valid;
  fill_write_t                      fill_wr          [FILL_SLOTS];
  logic            [FILL_SLOTS-1:0] fill_wr_ready;
  logic                             rdata_valid;
  read_data_t                       rdata;
  logic                             rdata_ready;
  logic                             wt_valid;
  write_through_t                   wt;
  logic                             wt_ready;
  logic                             inval_valid;
  invalidate_req_t                  inval;
  logic                             inval_ready;
  logic                             inval_done_valid;
  fill_idx_t                        inval_done_slot;
  logic                             fill_error_valid;
  line_addr_t                       fill_error_line;

  always #5 clk = !clk;

  crl_mshr_file_formal #(
      .SETS     (SETS),
      .MSHRS    (MSHRS),
      .WAY_COUNT(WAY_COUNT)
  ) u_harness (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_init_done       (1'b1),
      .i_config          (cfg),
      .i_track_tracker   (track_tracker),
      .i_track_byte      (track_byte),
      .i_cmd_valid       (cmd_valid),
      .i_cmd             (cmd),
      .o_status          (status),
      .o_free_any        (free_any),
      .o_free_index      (free_index),
      .o_demand_ok       (demand_ok),
      .o_prefetch_ok     (prefetch_ok),
      .o_freed           (freed),
      .o_fill_status     (fill_status),
      .o_fill_freed      (fill_freed),
      .o_m_arvalid       (arvalid),
      .i_m_arready       (arready),
      .o_m_arid          (arid),
      .o_m_araddr        (araddr),
      .i_m_rvalid        (rvalid),
      .o_m_rready        (rready),
      .i_m_rid           (rid),
      .i_m_rdata         (rdata_beat),
      .i_m_rresp         (rresp),
      .i_m_rlast         (1'b1),
      .i_marker_valid    (marker_valid),
      .i_marker_mshr     (marker_mshr),
      .o_fill_wr_valid   (fill_wr_valid),
      .o_fill_wr         (fill_wr),
      .i_fill_wr_ready   (fill_wr_ready),
      .o_rdata_valid     (rdata_valid),
      .o_rdata           (rdata),
      .i_rdata_ready     (rdata_ready),
      .o_wt_valid        (wt_valid),
      .o_wt              (wt),
      .i_wt_ready        (wt_ready),
      .o_inval_valid     (inval_valid),
      .o_inval           (inval),
      .i_inval_ready     (inval_ready),
      .i_inval_done_valid(inval_done_valid),
      .i_inval_done_slot (inval_done_slot),
      .o_fill_error_valid(fill_error_valid),
      .o_fill_error_line (fill_error_line)
  );

  // Testbench state
  logic [POOL-1:0] tracker_busy;
  logic [MSHRS-1:0] marker_due;
  line_addr_t line_of[MSHRS];
  logic [MEM_ID_W-1:0] mem_id[$];
  int mem_delay[$];
  logic [FILL_SLOTS-1:0] inval_pending;
  logic r_hold;
  int cycles;
  int track_count;
  int allocs;
  int merges;
  int beats;
  int resets;
  int short_resets;

  function automatic int pick_tracker();
    int start;
    start = $urandom_range(POOL - 1);
    for (int k = 0; k < POOL; k++) begin
      if (!tracker_busy[(start+k)%POOL]) return (start + k) % POOL;
    end
    return -1;
  endfunction

  function automatic logic [DATA_W-1:0] random_line();
    logic [DATA_W-1:0] value;
    for (int w = 0; w < DATA_W / 32; w++) value[32*w+:32] = $urandom;
    return value;
  endfunction

  function automatic line_strb_t random_strb();
    line_strb_t value;
    value = {$urandom, $urandom};
    return $urandom_range(3) == 0 ? '1 : value;
  endfunction

  // Tag pipeline command, from the registered status
  task automatic drive_command();
    int tracker;
    int m;
    int kind;
    cmd_valid = 1'b0;
    cmd = '0;
    kind = $urandom_range(99);
    tracker = pick_tracker();
    if (kind < 30 && free_any) begin
      cmd.cmd = MSHR_ALLOC;
      cmd.index = free_index;
      cmd.line = line_addr_t'($urandom_range(63));
      cmd.set = set_t'(cmd.line[3:0]);
      cmd.way = way_t'($urandom_range(WAY_COUNT - 1));
      cmd.no_allocate = $urandom_range(4) == 0;
      cmd.part = part_t'($urandom_range(3));
      cmd.core = core_t'($urandom_range(15));
      case ($urandom_range(
          5
      ))
        0: cmd.prefetch = 1'b1;
        1, 2: cmd.write_target = 1'b1;
        default: cmd.read_target = tracker >= 0;
      endcase
      if (!cmd.read_target && !cmd.write_target) cmd.prefetch = 1'b1;
      cmd_valid = cmd.prefetch ? prefetch_ok[cmd.part] : demand_ok[cmd.part];
    end else if (kind < 80) begin
      m = $urandom_range(MSHRS - 1);
      if (status[m].open && status[m].targets < TARGET_CNT_W'(MSHR_TARGETS)) begin
        cmd.cmd   = MSHR_MERGE;
        cmd.index = mshr_idx_t'(m);
        cmd.line  = status[m].line;
        cmd.set   = set_t'(status[m].line[3:0]);
        cmd.part  = status[m].part;
        if (!status[m].has_read && $urandom_range(1)) cmd.write_target = 1'b1;
        else if (tracker >= 0) cmd.read_target = 1'b1;
        cmd.promote = cmd.read_target && status[m].prefetch && $urandom_range(1);
        cmd_valid   = cmd.read_target || cmd.write_target;
      end
    end
    cmd.tracker = tracker_idx_t'(tracker < 0 ? 0 : tracker);
    cmd.wdata.data = random_line();
    cmd.wdata.strb = random_strb();
  endtask

  // Markers from the bank of each line
  task automatic drive_markers();
    marker_valid = '0;
    for (int b = 0; b < BANKS; b++) marker_mshr[b] = '0;
    for (int m = 0; m < MSHRS; m++) begin
      if (marker_due[m] && status[m].valid && $urandom_range(
              3
          ) == 0 && !marker_valid[line_of[m][1:0]]) begin
        marker_valid[line_of[m][1:0]] = 1'b1;
        marker_mshr[line_of[m][1:0]]  = mshr_idx_t'(m);
      end
    end
  endtask

  // Memory returns each read once, after a random delay
  task automatic drive_memory();
    arready = $urandom_range(3) != 0;
    fill_wr_ready = FILL_SLOTS'($urandom);
    rdata_ready = $urandom_range(3) != 0;
    wt_ready = $urandom_range(1);
    inval_ready = $urandom_range(1);
    if (!r_hold) begin
      rvalid = 1'b0;
      if (mem_id.size() != 0 && mem_delay[0] == 0) begin
        rvalid = 1'b1;
        rid = mem_id[0];
        rdata_beat = random_line();
        rresp = $urandom_range(9) == 0 ? RESP_SLVERR : RESP_OKAY;
      end
    end
    inval_done_valid = 1'b0;
    inval_done_slot  = '0;
    for (int f = 0; f < FILL_SLOTS; f++) begin
      if (inval_pending[f] && $urandom_range(2) == 0 && !inval_done_valid) begin
        inval_done_valid = 1'b1;
        inval_done_slot  = fill_idx_t'(f);
      end
    end
  endtask

  // Handshakes seen before the clock edge
  task automatic observe();
    // A reset drops every command, read and slot, whatever the inputs of its cycle
    if (!rst_n) begin
      tracker_busy = '0;
      marker_due   = '0;
      mem_id.delete();
      mem_delay.delete();
      inval_pending = '0;
      r_hold = 1'b0;
      return;
    end
    if (cmd_valid && cmd.read_target) tracker_busy[cmd.tracker] = 1'b1;
    if (cmd_valid && cmd.cmd == MSHR_ALLOC) begin
      marker_due[cmd.index] = !cmd.no_allocate;
      line_of[cmd.index] = cmd.line;
      allocs++;
    end
    if (cmd_valid && cmd.cmd == MSHR_MERGE) merges++;
    for (int b = 0; b < BANKS; b++) if (marker_valid[b]) marker_due[marker_mshr[b]] = 1'b0;
    for (int k = 0; k < mem_delay.size(); k++) if (mem_delay[k] > 0) mem_delay[k]--;
    if (arvalid && arready) begin
      mem_id.push_back(arid);
      mem_delay.push_back($urandom_range(12));
    end
    r_hold = rvalid && !rready;
    if (rvalid && rready) begin
      void'(mem_id.pop_front());
      void'(mem_delay.pop_front());
      beats++;
    end
    if (rdata_valid && rdata_ready) begin
      tracker_busy[rdata.tracker] = 1'b0;
      if (rdata.tracker == track_tracker) track_count++;
    end
    if (inval_valid && inval_ready) inval_pending[inval.slot] = 1'b1;
    if (inval_done_valid) inval_pending[inval_done_slot] = 1'b0;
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
    cfg = '0;
    rst_n = 1'b0;
    cmd_valid = 1'b0;
    cmd = '0;
    marker_valid = '0;
    for (int b = 0; b < BANKS; b++) marker_mshr[b] = '0;
    arready = 1'b0;
    rvalid = 1'b0;
    rid = '0;
    rdata_beat = '0;
    rresp = RESP_OKAY;
    fill_wr_ready = '0;
    rdata_ready = 1'b0;
    wt_ready = 1'b0;
    inval_ready = 1'b0;
    inval_done_valid = 1'b0;
    inval_done_slot = '0;
    tracker_busy = '0;
    marker_due = '0;
    inval_pending = '0;
    r_hold = 1'b0;
    track_count = 0;
    allocs = 0;
    merges = 0;
    beats = 0;
    resets = 0;
    short_resets = 0;
    reset_left = 0;
    track_tracker = tracker_idx_t'($urandom_range(POOL - 1));
    track_byte = OFFSET_W'($urandom_range(63));
    for (int m = 0; m < MSHRS; m++) line_of[m] = '0;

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
      drive_command();
      drive_markers();
      drive_memory();
      #5 observe();
      @(posedge clk);
      #1;
      if (!rst_n && --reset_left == 0) begin
        rst_n = 1'b1;
        reset_at = c + 1 + reset_gap();
      end
    end
    cmd_valid = 1'b0;

    $display(
        "allocs %0d, merges %0d, beats %0d, tracked deliveries %0d, resets %0d (%0d of one cycle)",
        allocs, merges, beats, track_count, resets, short_resets);
    if (track_count == 0 || merges == 0) $error("traffic never reached the tracked target");
    else if (short_resets == 0) $error("no reset of one cycle in the run");
    else $display("TEST PASSED");
    $finish;
  end

endmodule
