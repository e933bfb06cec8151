// Unit testbench of the MSHR file
`timescale 1ns / 1ps

module tb_mshr_file
  import crl_pkg::*;
#(
    parameter int unsigned SETS  = 2048,
    parameter int unsigned MSHRS = 48
);

  localparam int MAX_RECORDS = 1 << 15;
  localparam int SET_W = $clog2(SETS);
  localparam int WINDOW = 8;

  // Knobs, set by plusargs
  longint unsigned seed = 1;
  int cycles = 20000;
  int p_cmd = 70;
  int p_merge = 50;
  int p_write = 40;
  int p_prefetch = 15;
  int p_no_allocate = 10;
  int p_error = 5;
  int p_ready = 80;
  int p_ar_ready = 80;
  int lat_min = 0;
  int lat_max = 40;
  int marker_max = 30;
  int parts_used = 4;
  int tags_used = 6;
  int sets_used = 8;
  int use_reserve = 0;
  int chase = 0;
  int check_window = 0;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = !clk;

  // DUT signals
  logic                             init_done;
  config_t                          cfg;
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
  line_data_t                       rdata_mem;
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

  crl_mshr_file #(
      .SETS (SETS),
      .MSHRS(MSHRS)
  ) dut (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_init_done       (init_done),
      .i_config          (cfg),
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
      .i_m_rdata         (rdata_mem),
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

  // Random numbers, xorshift so a seed gives the same run on every simulator
  longint unsigned rng_state;

  function automatic int unsigned rnd();
    rng_state = rng_state ^ (rng_state << 13);
    rng_state = rng_state ^ (rng_state >> 7);
    rng_state = rng_state ^ (rng_state << 17);
    return int'(rng_state[40:9]);
  endfunction

  function automatic int range(input int low, input int high);
    int unsigned span;
    if (high <= low) return low;
    span = high - low + 1;
    return low + int'(rnd() % span);
  endfunction

  function automatic bit chance(input int percent);
    return int'(rnd() % 100) < percent;
  endfunction

  function automatic line_data_t random_line();
    line_data_t value;
    for (int w = 0; w < DATA_W / 32; w++) value[32*w+:32] = rnd();
    return value;
  endfunction

  function automatic line_strb_t random_strobes();
    line_strb_t value;
    int kind;
    kind = range(0, 3);
    for (int w = 0; w < STRB_W / 32; w++) value[32*w+:32] = rnd();
    if (kind == 0) value = line_strb_t'(1) << range(0, STRB_W - 1);
    if (kind == 1) value = ~value;
    if (value == '0) value[0] = 1'b1;
    if (value == '1) value[STRB_W-1] = 1'b0;
    return value;
  endfunction

  // Byte overlay, written apart from the design on purpose
  function automatic line_data_t overlay(input line_data_t base, input line_data_t top,
                                         input line_strb_t strb);
    line_data_t result;
    result = base;
    for (int b = 0; b < STRB_W; b++) begin
      if (strb[b]) result[8*b+:8] = top[8*b+:8];
    end
    return result;
  endfunction

  // Reference model: one record per allocation
  int         records = 0;
  line_addr_t r_line                 [MAX_RECORDS];
  way_t       r_way                  [MAX_RECORDS];
  bit         r_no_allocate          [MAX_RECORDS];
  bit         r_prefetch             [MAX_RECORDS];
  part_t      r_part                 [MAX_RECORDS];
  core_t      r_core                 [MAX_RECORDS];
  int         r_mshr                 [MAX_RECORDS];
  int         r_targets              [MAX_RECORDS];
  int         r_reads                [MAX_RECORDS];
  int         r_tracker              [MAX_RECORDS] [MSHR_TARGETS];
  line_data_t r_wdata                [MAX_RECORDS];
  line_strb_t r_wstrb                [MAX_RECORDS];
  bit         r_ar_done              [MAX_RECORDS];
  bit         r_beat_sent            [MAX_RECORDS];
  longint     r_beat_cycle           [MAX_RECORDS];
  line_data_t r_mem                  [MAX_RECORDS];
  bit         r_error                [MAX_RECORDS];
  bit         r_marked               [MAX_RECORDS];
  bit         r_handed               [MAX_RECORDS];
  int         r_slot                 [MAX_RECORDS];
  bit         r_bank_written         [MAX_RECORDS];
  int         r_delivered            [MAX_RECORDS];
  bit         r_wt_done              [MAX_RECORDS];
  bit         r_inval_sent           [MAX_RECORDS];
  bit         r_inval_done           [MAX_RECORDS];
  bit         r_error_logged         [MAX_RECORDS];
  bit         r_finished             [MAX_RECORDS];

  int         mshr_record            [      MSHRS];
  int         slot_record            [ FILL_SLOTS];
  int         busy_line              [longint];
  int         tracker_record         [   TRACKERS];
  int         tracker_position       [   TRACKERS];
  int         ar_order               [          $];
  int         held                   [      PARTS];
  int         prefetch_held = 0;

  // Memory, bank and tag pipeline stand-ins
  int         r_pending              [          $];
  longint     r_due                  [MAX_RECORDS];
  bit         r_presented;
  int         r_presented_record;
  int         marker_queue           [      BANKS] [           $];
  longint     marker_due             [MAX_RECORDS];
  int         inval_queue            [          $];
  longint     inval_due              [          $];

  longint     cycle = 0;
  int         errors = 0;
  bit         stop_commands = 0;
  int         window_hits            [  -1:WINDOW];
  int         stat_alloc = 0;
  int         stat_merge = 0;
  int         stat_promote = 0;
  int         stat_error_fill = 0;
  int         stat_write_through = 0;
  int         stat_reads = 0;
  int         stat_late_marker = 0;

  task automatic fail(input string text);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, text);
  endtask

  function automatic line_data_t expected_line(input int rec);
    return overlay(r_mem[rec], r_wdata[rec], r_wstrb[rec]);
  endfunction

  function automatic set_t set_of(input line_addr_t line);
    return set_t'(line[SET_W-1:0]);
  endfunction

  function automatic bit record_complete(input int rec);
    bit need_bank;
    bit need_wt;
    bit need_inval;
    need_bank  = !r_no_allocate[rec] && !r_error[rec];
    need_wt    = r_error[rec] && (r_wstrb[rec] != '0);
    need_inval = r_error[rec] && !r_no_allocate[rec];
    return r_handed[rec] && (r_bank_written[rec] || !need_bank) && (r_delivered[rec] == r_reads[rec])
        && (r_wt_done[rec] || !need_wt) && (r_inval_done[rec] || !need_inval)
        && (r_error_logged[rec] || !r_error[rec]);
  endfunction

  // Expected permits, from the model's own counts
  function automatic bit model_demand_ok(input int p);
    int free_count;
    int unmet;
    free_count = 0;
    for (int m = 0; m < MSHRS; m++) if (mshr_record[m] < 0) free_count++;
    unmet = 0;
    for (int q = 0; q < PARTS; q++) begin
      if (q != p && held[q] < int'(cfg.mshr_reserve[q]))
        unmet += int'(cfg.mshr_reserve[q]) - held[q];
    end
    return (held[p] < int'(cfg.mshr_reserve[p])) || (free_count > unmet);
  endfunction

  // Monitor: every handshake of the cycle that just ended
  always @(posedge clk) begin
    if (rst_n) begin
      int handed_count;
      cycle++;

      // Downstream R, ahead of the command so that a merge in the beat cycle has age 0
      if (rvalid && rready) begin
        r_beat_sent[r_presented_record] = 1;
        r_beat_cycle[r_presented_record] = cycle;
        r_presented = 0;
      end

      // Command from the tag pipeline
      if (cmd_valid) begin
        int rec;
        int m;
        m = int'(cmd.index);
        if (cmd.cmd == MSHR_ALLOC) begin
          rec = records++;
          stat_alloc++;
          if (mshr_record[m] >= 0) fail($sformatf("ALLOC into busy MSHR %0d", m));
          mshr_record[m] = rec;
          busy_line[longint'(cmd.line)] = rec;
          r_line[rec] = cmd.line;
          r_way[rec] = cmd.way;
          r_no_allocate[rec] = cmd.no_allocate;
          r_prefetch[rec] = cmd.prefetch;
          r_part[rec] = cmd.part;
          r_core[rec] = cmd.core;
          r_mshr[rec] = m;
          r_targets[rec] = 0;
          r_reads[rec] = 0;
          r_wdata[rec] = '0;
          r_wstrb[rec] = '0;
          r_ar_done[rec] = 0;
          r_beat_sent[rec] = 0;
          r_marked[rec] = cmd.no_allocate;
          r_handed[rec] = 0;
          r_slot[rec] = -1;
          r_bank_written[rec] = 0;
          r_delivered[rec] = 0;
          r_wt_done[rec] = 0;
          r_inval_sent[rec] = 0;
          r_inval_done[rec] = 0;
          r_error_logged[rec] = 0;
          r_finished[rec] = 0;
          r_mem[rec] = random_line();
          r_error[rec] = chance(p_error);
          held[cmd.part]++;
          if (cmd.prefetch) prefetch_held++;
          ar_order.push_back(m);
          if (!cmd.no_allocate) begin
            marker_due[rec] = cycle + longint'(range(1, marker_max));
            marker_queue[int'(cmd.line[1:0])].push_back(rec);
          end
        end else begin
          rec = mshr_record[m];
          stat_merge++;
          if (rec < 0) begin
            fail($sformatf("MERGE into free MSHR %0d", m));
            rec = 0;
          end
          if (r_beat_sent[rec]) begin
            longint age;
            age = cycle - r_beat_cycle[rec];
            window_hits[(age>WINDOW)?WINDOW : int'(age)]++;
            if (age > 0) fail($sformatf("merge into MSHR %0d %0d cycles after its beat", m, age));
          end else if (r_presented && r_presented_record == rec) begin
            window_hits[-1]++;
          end
          if (cmd.promote && r_prefetch[rec]) begin
            r_prefetch[rec] = 0;
            prefetch_held--;
            stat_promote++;
          end
        end
        if (cmd.read_target || cmd.write_target) r_targets[rec]++;
        if (cmd.read_target) begin
          r_tracker[rec][r_reads[rec]]  = int'(cmd.tracker);
          tracker_record[cmd.tracker]   = rec;
          tracker_position[cmd.tracker] = r_reads[rec];
          r_reads[rec]++;
        end
        if (cmd.write_target) begin
          r_wdata[rec] = overlay(r_wdata[rec], cmd.wdata.data, cmd.wdata.strb);
          r_wstrb[rec] = r_wstrb[rec] | cmd.wdata.strb;
        end
      end

      // Downstream AR, in allocation order
      if (arvalid && arready) begin
        int m;
        m = int'(arid);
        if (ar_order.size() == 0) begin
          fail("AR with no allocation waiting");
        end else begin
          if (ar_order[0] != m) fail($sformatf("AR for MSHR %0d, oldest is %0d", m, ar_order[0]));
          void'(ar_order.pop_front());
        end
        if (mshr_record[m] < 0) begin
          fail($sformatf("AR for free MSHR %0d", m));
        end else begin
          int rec;
          rec = mshr_record[m];
          if (araddr != {r_line[rec], 6'b0})
            fail($sformatf("AR address %h for MSHR %0d", araddr, m));
          if (r_ar_done[rec]) fail($sformatf("second AR for MSHR %0d", m));
          r_ar_done[rec] = 1;
          r_due[rec] = cycle + longint'(range(lat_min, lat_max));
          r_pending.push_back(rec);
        end
      end

      // Markers, ahead of the release, which may use a marker of the same cycle
      for (int b = 0; b < BANKS; b++) begin
        if (marker_valid[b]) begin
          int rec;
          rec = mshr_record[marker_mshr[b]];
          if (rec < 0) fail("marker for a free MSHR");
          else begin
            r_marked[rec] = 1;
            if (r_beat_sent[rec]) stat_late_marker++;
          end
        end
      end

      // Release, at most one per cycle
      handed_count = 0;
      for (int m = 0; m < MSHRS; m++) begin
        if (freed[m]) begin
          int rec;
          handed_count++;
          rec = mshr_record[m];
          if (rec < 0) begin
            fail($sformatf("free MSHR %0d released", m));
          end else begin
            if (!r_beat_sent[rec]) fail($sformatf("MSHR %0d released before its beat", m));
            else if (cycle - r_beat_cycle[rec] < 1)
              fail($sformatf(
                   "MSHR %0d released %0d cycles after its beat", m, cycle - r_beat_cycle[rec]));
            if (!r_marked[rec]) fail($sformatf("MSHR %0d released before its marker", m));
            r_handed[rec]  = 1;
            mshr_record[m] = -1;
            held[r_part[rec]]--;
            if (r_prefetch[rec]) prefetch_held--;
          end
        end
      end
      if (handed_count > 1) fail("more than one MSHR released in a cycle");

      // Fill slot work
      for (int f = 0; f < FILL_SLOTS; f++) begin
        if (fill_wr_valid[f] && fill_wr_ready[f]) begin
          int rec;
          rec = slot_record[f];
          if (rec < 0) fail($sformatf("bank write from idle slot %0d", f));
          else begin
            if (r_no_allocate[rec] || r_error[rec])
              fail("bank write for no-allocate or error fill");
            if (r_bank_written[rec]) fail("second bank write");
            if (fill_wr[f].set != set_of(r_line[rec]) || fill_wr[f].way != r_way[rec])
              fail($sformatf("bank write to set %0d way %0d", fill_wr[f].set, fill_wr[f].way));
            if (fill_wr[f].data != expected_line(rec))
              fail($sformatf("bank write data wrong for line %h", r_line[rec]));
            r_bank_written[rec] = 1;
          end
        end
      end

      if (rdata_valid && rdata_ready) begin
        int rec;
        int t;
        t   = int'(rdata.tracker);
        rec = tracker_record[t];
        stat_reads++;
        if (rec < 0) fail($sformatf("read data for idle tracker %0d", t));
        else begin
          if (!r_handed[rec]) fail("read data before hand-over");
          if (tracker_position[t] != r_delivered[rec])
            fail($sformatf("read target %0d out of order", t));
          if (r_error[rec]) begin
            if (!rdata.error || rdata.data != '0) fail("error fill read not SLVERR with zero data");
          end else begin
            if (rdata.error) fail("read data flagged as error");
            if (rdata.data != expected_line(rec))
              fail($sformatf("read data wrong for tracker %0d line %h", t, r_line[rec]));
          end
          r_delivered[rec]++;
          tracker_record[t] = -1;
        end
      end

      if (wt_valid && wt_ready) begin
        int rec;
        stat_write_through++;
        rec = busy_line.exists(longint'(wt.line)) ? busy_line[longint'(wt.line)] : -1;
        if (rec < 0) fail("write-through for an unknown line");
        else begin
          if (!r_error[rec] || r_wstrb[rec] == '0) fail("write-through not expected");
          if (r_wt_done[rec]) fail("second write-through");
          if (wt.wdata.strb != r_wstrb[rec]) fail("write-through strobes wrong");
          if (overlay('0, wt.wdata.data, r_wstrb[rec]) != overlay('0, r_wdata[rec], r_wstrb[rec]))
            fail("write-through data wrong");
          if (wt.part != r_part[rec]) fail("write-through partition wrong");
          r_wt_done[rec] = 1;
        end
      end

      if (inval_valid && inval_ready) begin
        int rec;
        rec = slot_record[inval.slot];
        if (rec < 0) fail("invalidate from idle slot");
        else begin
          if (!r_error[rec] || r_no_allocate[rec]) fail("invalidate not expected");
          if (r_inval_sent[rec]) fail("second invalidate");
          if (inval.line != r_line[rec] || inval.way != r_way[rec] || inval.set != set_of(
                  r_line[rec]
              ))
            fail("invalidate fields wrong");
          r_inval_sent[rec] = 1;
          inval_queue.push_back(int'(inval.slot));
          inval_due.push_back(cycle + longint'(range(1, 12)));
        end
      end

      if (inval_done_valid) begin
        int rec;
        rec = slot_record[inval_done_slot];
        if (rec >= 0) r_inval_done[rec] = 1;
      end

      if (fill_error_valid) begin
        int rec;
        rec = busy_line.exists(longint'(fill_error_line)) ? busy_line[longint'(fill_error_line)] :
            -1;
        if (rec < 0 || !r_error[rec]) fail("error pulse for a line without an error fill");
        else if (r_error_logged[rec]) fail("second error pulse");
        else begin
          r_error_logged[rec] = 1;
          stat_error_fill++;
        end
      end

      for (int f = 0; f < FILL_SLOTS; f++) begin
        if (fill_freed[f]) begin
          int rec;
          rec = slot_record[f];
          if (rec < 0) fail($sformatf("idle slot %0d freed", f));
          else begin
            if (!record_complete(rec)) fail($sformatf("slot %0d freed with work left", f));
            r_finished[rec] = 1;
            busy_line.delete(longint'(r_line[rec]));
            slot_record[f] = -1;
          end
        end
      end
    end
  end

  // Status checks, once the state of the new cycle has settled
  task automatic check_status();
    for (int m = 0; m < MSHRS; m++) begin
      int rec;
      rec = mshr_record[m];
      if (rec < 0) begin
        if (status[m].valid) fail($sformatf("MSHR %0d valid, model has it free", m));
      end else begin
        if (!status[m].valid) fail($sformatf("MSHR %0d free, model has it valid", m));
        if (status[m].line != r_line[rec] || status[m].way != r_way[rec]
            || status[m].no_allocate != r_no_allocate[rec] || status[m].part != r_part[rec]
            || status[m].core != r_core[rec])
          fail($sformatf("MSHR %0d status fields wrong", m));
        if (int'(status[m].targets) != r_targets[rec]) fail($sformatf("MSHR %0d target count", m));
        if (status[m].has_read != (r_reads[rec] != 0)) fail($sformatf("MSHR %0d has_read", m));
        if (status[m].prefetch != r_prefetch[rec]) fail($sformatf("MSHR %0d prefetch flag", m));
        if (!status[m].open && !r_beat_sent[rec])
          fail($sformatf("MSHR %0d closed before its beat", m));
      end
    end
    begin
      int lowest;
      lowest = -1;
      for (int m = MSHRS - 1; m >= 0; m--) if (mshr_record[m] < 0) lowest = m;
      if (free_any != (lowest >= 0)) fail("free_any wrong");
      if (lowest >= 0 && int'(free_index) != lowest) fail("free_index is not the lowest free MSHR");
    end
    for (int p = 0; p < PARTS; p++) begin
      if (demand_ok[p] != model_demand_ok(p)) fail($sformatf("demand_ok[%0d] wrong", p));
      if (prefetch_ok[p] != (model_demand_ok(p) && prefetch_held < PREFETCH_MSHR_MAX))
        fail($sformatf("prefetch_ok[%0d] wrong", p));
    end

    // Slot assignment from the visible fill status
    for (int f = 0; f < FILL_SLOTS; f++) begin
      if (fill_status[f].valid && slot_record[f] < 0) begin
        int rec;
        rec = busy_line.exists(longint'(fill_status[f].line)) ?
            busy_line[longint'(fill_status[f].line)] : -1;
        if (rec < 0 || !r_handed[rec] || r_slot[rec] >= 0)
          fail($sformatf("slot %0d holds an unknown fill", f));
        else begin
          slot_record[f] = rec;
          r_slot[rec] = f;
          if (fill_status[f].way != r_way[rec] || fill_status[f].no_allocate != r_no_allocate[rec])
            fail($sformatf("slot %0d status fields wrong", f));
        end
      end
      if (!fill_status[f].valid && slot_record[f] >= 0)
        fail($sformatf("slot %0d dropped its fill", f));
    end
    for (int rec = 0; rec < records; rec++) begin
      if (r_handed[rec] && r_slot[rec] < 0 && !r_finished[rec])
        fail("hand-over with no slot shown");
    end
  endtask

  // Picks a line that no MSHR or fill slot holds
  function automatic line_addr_t pick_line();
    line_addr_t line;
    for (int tries = 0; tries < 64; tries++) begin
      line = '0;
      line[SET_W-1:0] = SET_W'(range(0, sets_used - 1) * 5);
      line[SET_W+:8] = 8'(range(0, tags_used - 1));
      if (!busy_line.exists(longint'(line))) return line;
    end
    line = {rnd(), rnd()};
    return busy_line.exists(longint'(line)) ? '1 : line;
  endfunction

  function automatic int pick_tracker();
    int t;
    t = range(0, TRACKERS - 1);
    for (int k = 0; k < TRACKERS; k++) begin
      if (tracker_record[(t+k)%TRACKERS] < 0) return (t + k) % TRACKERS;
    end
    return -1;
  endfunction

  // Merge candidate, favouring MSHRs whose fill is close when chasing
  function automatic int pick_merge_target();
    int start;
    start = range(0, MSHRS - 1);
    if (chase != 0 && rvalid && !r_beat_sent[r_presented_record]) begin
      int m;
      m = r_mshr[r_presented_record];
      if (mshr_record[m] == r_presented_record && status[m].open && status[m].targets < 4) return m;
    end
    if (chase != 0) begin
      for (int k = 0; k < MSHRS; k++) begin
        int m;
        m = (start + k) % MSHRS;
        if (mshr_record[m] >= 0 && status[m].open && status[m].targets < 4 && r_beat_sent[mshr_record[m]])
          return m;
      end
    end
    for (int k = 0; k < MSHRS; k++) begin
      int m;
      m = (start + k) % MSHRS;
      if (mshr_record[m] >= 0 && status[m].open && status[m].targets < 4) return m;
    end
    return -1;
  endfunction

  // Tag pipeline stand-in, one command per cycle
  task automatic drive_command();
    int p;
    int tracker;
    cmd_valid = 1'b0;
    cmd = '0;
    if (stop_commands || !chance(p_cmd)) return;
    tracker = pick_tracker();
    p = range(0, parts_used - 1);
    if (chance(p_merge)) begin
      int m;
      bit write;
      m = pick_merge_target();
      if (m < 0) return;
      write = chance(p_write) && !status[m].has_read && !status[m].no_allocate;
      if (!write && tracker < 0) return;
      cmd.cmd = MSHR_MERGE;
      cmd.index = mshr_idx_t'(m);
      cmd.line = status[m].line;
      cmd.set = set_of(status[m].line);
      cmd.way = status[m].way;
      cmd.part = status[m].part;
      cmd.core = status[m].core;
      cmd.promote = status[m].prefetch;
      cmd.read_target = !write;
      cmd.write_target = write;
      cmd.tracker = tracker_idx_t'(write ? 0 : tracker);
      if (write) begin
        cmd.wdata.data = random_line();
        cmd.wdata.strb = random_strobes();
      end
      cmd_valid = 1'b1;
    end else begin
      bit prefetch;
      bit no_allocate;
      bit write;
      if (!free_any) return;
      prefetch = chance(p_prefetch);
      no_allocate = !prefetch && chance(p_no_allocate);
      write = !prefetch && !no_allocate && chance(p_write);
      if (prefetch ? !prefetch_ok[p] : !demand_ok[p]) return;
      if (!prefetch && !write && tracker < 0) return;
      cmd.cmd   = MSHR_ALLOC;
      cmd.index = free_index;
      cmd.line  = pick_line();
      if (cmd.line == '1) return;
      cmd.set = set_of(cmd.line);
      cmd.way = way_t'(range(0, WAYS - 1));
      cmd.no_allocate = no_allocate;
      cmd.prefetch = prefetch;
      cmd.part = part_t'(p);
      cmd.core = core_t'(range(0, CORES - 1));
      cmd.read_target = !prefetch && !write;
      cmd.write_target = write;
      cmd.tracker = tracker_idx_t'(cmd.read_target ? tracker : 0);
      if (write) begin
        cmd.wdata.data = random_line();
        cmd.wdata.strb = random_strobes();
      end
      cmd_valid = 1'b1;
    end
  endtask

  // Memory, banks and the other units
  task automatic drive_environment();
    arready = chance(p_ar_ready);
    fill_wr_ready = '0;
    for (int f = 0; f < FILL_SLOTS; f++) fill_wr_ready[f] = chance(p_ready);
    rdata_ready = chance(p_ready);
    wt_ready = chance(p_ready);
    inval_ready = chance(p_ready);

    // R beats leave memory out of order once due
    if (!r_presented) begin
      int choice;
      int count;
      count  = 0;
      choice = -1;
      for (int k = 0; k < r_pending.size(); k++) begin
        if (r_due[r_pending[k]] <= cycle) begin
          count++;
          if (range(1, count) == 1) choice = k;
        end
      end
      if (choice >= 0) begin
        r_presented = 1;
        r_presented_record = r_pending[choice];
        r_pending.delete(choice);
      end
    end
    rvalid = r_presented;
    if (r_presented) begin
      rid = MEM_ID_W'(r_mshr[r_presented_record]);
      rdata_mem = r_mem[r_presented_record];
      rresp = r_error[r_presented_record] ? RESP_SLVERR : RESP_OKAY;
    end else begin
      rid = '0;
      rdata_mem = random_line();
      rresp = '0;
    end

    // Markers, one per bank per cycle
    marker_valid = '0;
    for (int b = 0; b < BANKS; b++) begin
      marker_mshr[b] = '0;
      for (int k = 0; k < marker_queue[b].size(); k++) begin
        int rec;
        rec = marker_queue[b][k];
        if (marker_due[rec] <= cycle) begin
          marker_valid[b] = 1'b1;
          marker_mshr[b]  = mshr_idx_t'(r_mshr[rec]);
          marker_queue[b].delete(k);
          break;
        end
      end
    end

    inval_done_valid = 1'b0;
    inval_done_slot  = '0;
    if (inval_queue.size() != 0 && inval_due[0] <= cycle) begin
      inval_done_valid = 1'b1;
      inval_done_slot  = fill_idx_t'(inval_queue.pop_front());
      void'(inval_due.pop_front());
    end
  endtask

  always @(negedge clk) begin
    if (rst_n && init_done) begin
      check_status();
      drive_command();
      drive_environment();
    end
  end

  function automatic bit all_done();
    for (int m = 0; m < MSHRS; m++) if (mshr_record[m] >= 0) return 0;
    for (int f = 0; f < FILL_SLOTS; f++) if (slot_record[f] >= 0 || fill_status[f].valid) return 0;
    return 1;
  endfunction

  initial begin
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("cycles=%d", cycles));
    void'($value$plusargs("p_cmd=%d", p_cmd));
    void'($value$plusargs("p_merge=%d", p_merge));
    void'($value$plusargs("p_write=%d", p_write));
    void'($value$plusargs("p_prefetch=%d", p_prefetch));
    void'($value$plusargs("p_no_allocate=%d", p_no_allocate));
    void'($value$plusargs("p_error=%d", p_error));
    void'($value$plusargs("p_ready=%d", p_ready));
    void'($value$plusargs("p_ar_ready=%d", p_ar_ready));
    void'($value$plusargs("lat_min=%d", lat_min));
    void'($value$plusargs("lat_max=%d", lat_max));
    void'($value$plusargs("marker_max=%d", marker_max));
    void'($value$plusargs("parts_used=%d", parts_used));
    void'($value$plusargs("tags_used=%d", tags_used));
    void'($value$plusargs("sets_used=%d", sets_used));
    void'($value$plusargs("use_reserve=%d", use_reserve));
    void'($value$plusargs("chase=%d", chase));
    void'($value$plusargs("check_window=%d", check_window));
    rng_state = seed * 64'h9E37_79B9_7F4A_7C15 + 64'h1234_5678;
    if (rng_state == 0) rng_state = 1;

    for (int m = 0; m < MSHRS; m++) mshr_record[m] = -1;
    for (int f = 0; f < FILL_SLOTS; f++) slot_record[f] = -1;
    for (int t = 0; t < TRACKERS; t++) tracker_record[t] = -1;
    for (int p = 0; p < PARTS; p++) held[p] = 0;
    for (int k = -1; k <= WINDOW; k++) window_hits[k] = 0;
    r_presented = 0;
    r_presented_record = 0;

    cfg = '0;
    if (use_reserve != 0) begin
      int left;
      left = int'(MSHRS) - 2;
      for (int p = 0; p < parts_used && p < PARTS; p++) begin
        int give;
        give = range(0, left / 2);
        cfg.mshr_reserve[p] = MSHR_W'(give);
        left -= give;
      end
    end

    init_done = 1'b0;
    cmd_valid = 1'b0;
    cmd = '0;
    arready = 1'b0;
    rvalid = 1'b0;
    rid = '0;
    rdata_mem = '0;
    rresp = '0;
    marker_valid = '0;
    for (int b = 0; b < BANKS; b++) marker_mshr[b] = '0;
    fill_wr_ready = '0;
    rdata_ready = 1'b0;
    wt_ready = 1'b0;
    inval_ready = 1'b0;
    inval_done_valid = 1'b0;
    inval_done_slot = '0;

    repeat (4) @(posedge clk);
    #0.5 rst_n = 1'b1;
    repeat (4) @(posedge clk);
    #0.5 init_done = 1'b1;

    repeat (cycles) @(posedge clk);
    stop_commands = 1;
    for (int k = 0; k < 20000 && !all_done(); k++) @(posedge clk);
    repeat (4) @(posedge clk);

    if (!all_done()) fail("MSHRs or fill slots still busy at the end");
    for (int t = 0; t < TRACKERS; t++)
    if (tracker_record[t] >= 0) fail($sformatf("tracker %0d never answered", t));
    for (int rec = 0; rec < records; rec++) begin
      if (!r_finished[rec])
        fail($sformatf("allocation %0d (line %h) never finished", rec, r_line[rec]));
    end
    // An MSHR refuses merges from the cycle after its R handshake, so merges land only while the
    // beat is offered and in the handshake cycle
    if (check_window != 0) begin
      for (int k = -1; k <= 0; k++) begin
        if (window_hits[k] == 0) fail($sformatf("no merge %0d cycles after a fill beat", k));
      end
    end

    $display(
        "allocations %0d merges %0d promotions %0d reads %0d error fills %0d write-throughs %0d late markers %0d",
        stat_alloc, stat_merge, stat_promote, stat_reads, stat_error_fill, stat_write_through,
        stat_late_marker);
    $write("merges by cycles after the beat (-1 = beat offered):");
    for (int k = -1; k <= WINDOW; k++) $write(" %0d:%0d", k, window_hits[k]);
    $write("\n");
    if (errors == 0 && stat_alloc > 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d errors)", errors);
    $finish;
  end

endmodule
