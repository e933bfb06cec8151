// MSHR file: one entry per outstanding line miss, with its targets.
// The tag pipeline allocates and merges through one command per cycle, and
// every status bit it reads back comes from registers. Write targets go into
// a line buffer RAM. An MSHR closes to merges once its fill beat is queued.
// The beat is taken, once the victim marker is done and no merge is still on
// its way, by a free fill slot, which takes the MSHR's fields, and the MSHR is
// released in that cycle.
module crl_mshr_file
  import crl_pkg::*;
#(
    parameter int unsigned SETS = 2048,
    parameter int unsigned MSHRS = 48,
    parameter int unsigned WAY_COUNT = WAYS
) (
    input logic    i_clk,
    input logic    i_rst_n,
    input logic    i_init_done,
    // Only the MSHR reservations are used here
    // verilator lint_off UNUSEDSIGNAL
    input config_t i_config,
    // verilator lint_on UNUSEDSIGNAL

    // Tag pipeline
    input  logic                     i_cmd_valid,
    input  mshr_cmd_t                i_cmd,
    output mshr_status_t             o_status     [MSHRS],
    output logic                     o_free_any,
    output mshr_idx_t                o_free_index,
    output logic         [PARTS-1:0] o_demand_ok,
    output logic         [PARTS-1:0] o_prefetch_ok,
    output logic         [MSHRS-1:0] o_freed,

    output fill_status_t                  o_fill_status[FILL_SLOTS],
    output logic         [FILL_SLOTS-1:0] o_fill_freed,

    // Downstream read
    output logic                 o_m_arvalid,
    input  logic                 i_m_arready,
    output logic  [MEM_ID_W-1:0] o_m_arid,
    output logic  [  ADDR_W-1:0] o_m_araddr,
    output part_t                o_m_aruser,
    input  logic                 i_m_rvalid,
    output logic                 o_m_rready,
    input  logic  [MEM_ID_W-1:0] i_m_rid,
    input  logic  [  DATA_W-1:0] i_m_rdata,
    input  logic  [         1:0] i_m_rresp,
    input  logic                 i_m_rlast,

    // Data banks
    input  logic        [     BANKS-1:0] i_marker_valid,
    input  mshr_idx_t                    i_marker_mshr  [     BANKS],
    output logic        [FILL_SLOTS-1:0] o_fill_wr_valid,
    output fill_write_t                  o_fill_wr      [FILL_SLOTS],
    input  logic        [FILL_SLOTS-1:0] i_fill_wr_ready,

    // Responses
    output logic       o_rdata_valid,
    output read_data_t o_rdata,
    input  logic       i_rdata_ready,

    // Error fill
    output logic            o_wt_valid,
    output write_through_t  o_wt,
    input  logic            i_wt_ready,
    output logic            o_inval_valid,
    output invalidate_req_t o_inval,
    input  logic            i_inval_ready,
    input  logic            i_inval_done_valid,
    input  fill_idx_t       i_inval_done_slot,
    output logic            o_fill_error_valid,
    output line_addr_t      o_fill_error_line
);

  localparam int unsigned SET_W = $clog2(SETS);
  localparam int unsigned INDEX_W = $clog2(MSHRS);
  localparam int unsigned WAY_BITS = $clog2(WAY_COUNT);
  localparam int unsigned TARGET_W = $clog2(MSHR_TARGETS);
  localparam int unsigned BEATS = 2;

  // MSHR entries
  logic         [       MSHRS-1:0] valid_r;
  logic         [       MSHRS-1:0] queued;
  logic         [       MSHRS-1:0] marked_r;
  line_addr_t                      line_r             [MSHRS];
  logic         [    WAY_BITS-1:0] way_r              [MSHRS];
  logic         [       MSHRS-1:0] no_allocate_r;
  logic         [       MSHRS-1:0] prefetch_r;
  part_t                           part_r             [MSHRS];
  core_t                           core_r             [MSHRS];
  logic         [TARGET_CNT_W-1:0] targets_r          [MSHRS];
  logic         [TARGET_CNT_W-1:0] reads_r            [MSHRS];
  tracker_idx_t [MSHR_TARGETS-1:0] trackers_r         [MSHRS];
  line_strb_t                      strb_r             [MSHRS];

  // Tag pipeline command
  logic                            alloc;
  logic                            merge;
  logic                            cmd_write;
  logic                            promote;
  logic         [     INDEX_W-1:0] cmd_index;
  logic         [     INDEX_W-1:0] marker_index       [BANKS];
  logic         [       MSHRS-1:0] cmd_hit;
  logic         [       MSHRS-1:0] alloc_hit;
  logic         [       MSHRS-1:0] merge_hit;
  logic         [       MSHRS-1:0] merge_read;
  logic                            merge_prev_r;

  // Command applied to the entries one cycle late, of which the entries read most fields
  logic                            alloc_r;
  logic                            merge_r;
  // verilator lint_off UNUSEDSIGNAL
  mshr_cmd_t                       cmd_r;
  // verilator lint_on UNUSEDSIGNAL
  line_addr_t                      status_line        [MSHRS];
  part_t                           status_part        [MSHRS];
  logic         [     INDEX_W-1:0] merge_prev_index_r;

  // Fill beat and hand-over
  logic                            beat_take;
  logic         [     INDEX_W-1:0] beat_mshr;
  fill_idx_t                       beat_slot;
  logic         [       MSHRS-1:0] marker_seen;
  logic         [       MSHRS-1:0] head_select;
  logic                            head_marked;
  logic                            head_prefetch;
  part_t                           head_part;
  line_addr_t                      head_line;
  way_t                            head_way;
  logic                            head_no_allocate;
  line_strb_t                      head_strb;
  tracker_idx_t [MSHR_TARGETS-1:0] head_reads;
  logic         [TARGET_CNT_W-1:0] head_read_count;
  logic                            slot_any_free;
  logic                            head_merged;

  // Line buffer write stage
  logic                            buffer_wr_r;
  logic         [     INDEX_W-1:0] buffer_wr_index_r;
  line_data_t                      buffer_wr_data_r;
  line_strb_t                      buffer_wr_strb_r;
  line_data_t                      buffer_wr_mask;
  logic                            buffer_rd;
  logic         [     INDEX_W-1:0] buffer_rd_index;
  line_data_t                      buffer_rd_data;

  // R input queue
  logic         [       BEATS-1:0] input_valid_r;
  logic         [     INDEX_W-1:0] input_id_r         [BEATS];
  logic         [       MSHRS-1:0] input_select_r     [BEATS];
  line_data_t                      input_data_r       [BEATS];
  logic         [       BEATS-1:0] input_error_r;
  logic                            input_head_r;
  logic                            input_tail_r;
  logic                            input_push;
  logic                            input_pop;
  logic                            head_valid;
  logic         [     INDEX_W-1:0] head_mshr;

  // Copy of the queue head, kept so that the take starts from flops without a pointer mux
  logic                            head_valid_r;
  logic         [     INDEX_W-1:0] head_mshr_r;
  logic         [       MSHRS-1:0] head_select_r;

  // Fill slot interface
  logic         [  FILL_SLOTS-1:0] slot_free;
  logic                            load_valid_r;
  fill_idx_t                       load_slot_r;
  line_strb_t                      load_strb_r;
  line_data_t                      load_beat_r;
  line_data_t                      load_mask;
  line_data_t                      load_data;

  function automatic line_data_t bytes_to_bits(input line_strb_t strb);
    line_data_t bits;
    for (int b = 0; b < STRB_W; b++) begin
      bits[8*b+:8] = {8{strb[b]}};
    end
    return bits;
  endfunction

  // Command decode
  // The command comes late from T3, so the entries take it one cycle later from a register, and
  // until then the status shows the entry as the command leaves it.
  assign alloc = i_cmd_valid && (i_cmd.cmd == MSHR_ALLOC);
  assign merge = i_cmd_valid && (i_cmd.cmd == MSHR_MERGE);
  assign cmd_write = i_cmd_valid && i_cmd.write_target;
  assign cmd_index = INDEX_W'(i_cmd.index);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      alloc_r <= 1'b0;
      merge_r <= 1'b0;
    end else begin
      alloc_r <= alloc;
      merge_r <= merge;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_cmd_valid) begin
      cmd_r <= i_cmd;
    end
  end

  always_comb begin
    for (int m = 0; m < MSHRS; m++) begin
      cmd_hit[m] = INDEX_W'(cmd_r.index) == INDEX_W'(m);
      alloc_hit[m] = alloc_r && cmd_hit[m];
      merge_hit[m] = merge_r && cmd_hit[m];
      merge_read[m] = merge_hit[m] && cmd_r.read_target;
    end
  end

  // Promotion of a prefetch entry, found in the cycle the merge is applied. The entry's
  // prefetch flag still holds its value from before the merge then, and the T3 index is
  // too late to select it in the command cycle.
  assign promote = cmd_r.promote && (merge_hit & prefetch_r) != '0;

  // Marker done per MSHR
  always_comb begin
    marker_seen = '0;
    for (int b = 0; b < BANKS; b++) begin
      marker_index[b] = INDEX_W'(i_marker_mshr[b]);
      if (i_marker_valid[b]) begin
        marker_seen[marker_index[b]] = 1'b1;
      end
    end
  end

  // Entry state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r  <= '0;
      marked_r <= '0;
    end else begin
      for (int m = 0; m < MSHRS; m++) begin
        if (alloc_hit[m]) begin
          valid_r[m]  <= 1'b1;
          // The bank may finish the marker in the very cycle the allocation is applied
          marked_r[m] <= cmd_r.no_allocate || marker_seen[m];
        end else begin
          if (o_freed[m]) begin
            valid_r[m] <= 1'b0;
          end
          if (marker_seen[m]) begin
            marked_r[m] <= 1'b1;
          end
        end
      end
    end
  end

  // Allocation and merge
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int m = 0; m < MSHRS; m++) begin
        line_r[m]        <= '0;
        way_r[m]         <= '0;
        no_allocate_r[m] <= 1'b0;
        prefetch_r[m]    <= 1'b0;
        part_r[m]        <= '0;
        core_r[m]        <= '0;
        targets_r[m]     <= '0;
        reads_r[m]       <= '0;
      end
    end else begin
      for (int m = 0; m < MSHRS; m++) begin
        if (alloc_hit[m]) begin
          line_r[m]        <= cmd_r.line;
          way_r[m]         <= WAY_BITS'(cmd_r.way);
          no_allocate_r[m] <= cmd_r.no_allocate;
          prefetch_r[m]    <= cmd_r.prefetch;
          part_r[m]        <= cmd_r.part;
          core_r[m]        <= cmd_r.core;
          targets_r[m]     <= TARGET_CNT_W'(cmd_r.read_target || cmd_r.write_target);
          reads_r[m]       <= TARGET_CNT_W'(cmd_r.read_target);
        end else if (merge_hit[m]) begin
          targets_r[m] <= targets_r[m] + TARGET_CNT_W'(cmd_r.read_target || cmd_r.write_target);
          reads_r[m]   <= reads_r[m] + TARGET_CNT_W'(cmd_r.read_target);
          if (cmd_r.promote) begin
            prefetch_r[m] <= 1'b0;
          end
        end
      end
    end
  end

  // Targets
  // Read trackers are listed in arrival order. A write target only ORs its
  // strobes in, because its bytes go to the line buffer.
  always_ff @(posedge i_clk) begin
    for (int m = 0; m < MSHRS; m++) begin
      for (int k = 0; k < MSHR_TARGETS; k++) begin
        if ((alloc_hit[m] && k == 0)
            || (merge_read[m] && reads_r[m][TARGET_W-1:0] == TARGET_W'(k))) begin
          trackers_r[m][k] <= cmd_r.tracker;
        end
      end
      if (alloc_hit[m] || (merge_hit[m] && cmd_r.write_target)) begin
        strb_r[m] <= (strb_r[m] & {STRB_W{!alloc_r}}) |
            (cmd_r.wdata.strb & {STRB_W{cmd_r.write_target}});
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      merge_prev_r <= 1'b0;
    end else begin
      merge_prev_r <= merge;
    end
  end

  always_ff @(posedge i_clk) begin
    if (merge) begin
      merge_prev_index_r <= cmd_index;
    end
  end

  // Line buffer
  // Write targets reach the RAM one cycle after their command, which keeps
  // the late T3 command off the RAM pins.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      buffer_wr_r <= 1'b0;
    end else begin
      buffer_wr_r <= cmd_write;
    end
  end

  always_ff @(posedge i_clk) begin
    if (cmd_write) begin
      buffer_wr_index_r <= cmd_index;
      buffer_wr_data_r  <= i_cmd.wdata.data;
      buffer_wr_strb_r  <= i_cmd.wdata.strb;
    end
  end

  assign buffer_wr_mask = bytes_to_bits(buffer_wr_strb_r);

  crl_ram_1r1w #(
      .DEPTH(MSHRS),
      .WIDTH(DATA_W)
  ) u_line_buffer (
      .i_clk    (i_clk),
      .i_rd_en  (buffer_rd),
      .i_rd_addr(buffer_rd_index),
      .o_rd_data(buffer_rd_data),
      .i_wr_en  (buffer_wr_r),
      .i_wr_addr(buffer_wr_index_r),
      .i_wr_data(buffer_wr_data_r),
      .i_wr_mask(buffer_wr_mask)
  );

  // R input queue
  assign o_m_rready = i_rst_n && !(&input_valid_r);
  assign input_push = i_m_rvalid && o_m_rready;
  assign head_valid = head_valid_r;
  assign head_mshr  = head_mshr_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      input_valid_r <= '0;
      input_head_r  <= 1'b0;
      input_tail_r  <= 1'b0;
    end else begin
      if (input_push) begin
        input_valid_r[input_tail_r] <= 1'b1;
        input_tail_r <= !input_tail_r;
      end
      if (input_pop) begin
        input_valid_r[input_head_r] <= 1'b0;
        input_head_r <= !input_head_r;
      end
    end
  end

  // Head copy: the older entry after a pop, else the new beat when the queue runs empty
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_valid_r <= 1'b0;
    end else if (input_pop || !head_valid_r) begin
      head_valid_r <= (input_pop && input_valid_r[!input_head_r]) || input_push;
    end
  end

  always_ff @(posedge i_clk) begin
    if (input_pop && input_valid_r[!input_head_r]) begin
      head_mshr_r   <= input_id_r[!input_head_r];
      head_select_r <= input_select_r[!input_head_r];
    end else if ((input_pop || !head_valid_r) && input_push) begin
      head_mshr_r   <= INDEX_W'(i_m_rid);
      head_select_r <= MSHRS'(1) << i_m_rid[INDEX_W-1:0];
    end
  end

  // MSHRs whose beat waits in the queue
  always_comb begin
    queued = '0;
    for (int k = 0; k < BEATS; k++) begin
      for (int m = 0; m < MSHRS; m++) begin
        if (input_valid_r[k] && input_id_r[k] == INDEX_W'(m)) begin
          queued[m] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (input_push) begin
      input_id_r[input_tail_r]    <= INDEX_W'(i_m_rid);
      input_select_r[input_tail_r] <= MSHRS'(1) << i_m_rid[INDEX_W-1:0];
      input_data_r[input_tail_r]  <= i_m_rdata;
      input_error_r[input_tail_r] <= i_m_rresp != RESP_OKAY;
    end
  end

  // Fill beat
  // An MSHR whose beat sits in the input queue refuses merges, so T3 never merges into the head
  // MSHR and the beat is taken from registered state alone. The beat still waits for a merge
  // of the last cycle, whose write is in flight to the line buffer row that the beat reads,
  // and for the victim marker of its allocation.
  assign head_merged = merge_prev_r && merge_prev_index_r == head_mshr;
  assign slot_any_free = |slot_free;
  assign beat_take = head_valid && slot_any_free && !head_merged && head_marked;
  assign beat_mshr = head_mshr;
  assign input_pop = beat_take;

  always_comb begin
    beat_slot = '0;
    for (int f = FILL_SLOTS - 1; f >= 0; f--) begin
      if (slot_free[f]) begin
        beat_slot = fill_idx_t'(f);
      end
    end
  end

  // Head entry, read by one-hot select. The select is decoded when the beat is queued, which
  // keeps the decoder off the path from the queue head to the fill slots.
  assign head_select = head_select_r;

  always_comb begin
    head_marked      = 1'b0;
    head_prefetch    = 1'b0;
    head_part        = '0;
    head_line        = '0;
    head_way         = '0;
    head_no_allocate = 1'b0;
    head_strb        = '0;
    head_reads       = '0;
    head_read_count  = '0;
    for (int m = 0; m < MSHRS; m++) begin
      head_marked |= head_select[m] && (marked_r[m] || marker_seen[m]);
      head_prefetch |= head_select[m] && prefetch_r[m];
      head_part |= part_r[m] & {$bits(part_t) {head_select[m]}};
      head_line |= line_r[m] & {$bits(line_addr_t) {head_select[m]}};
      head_way |= way_t'(way_r[m]) & {$bits(way_t) {head_select[m]}};
      head_no_allocate |= no_allocate_r[m] && head_select[m];
      head_strb |= strb_r[m] & {STRB_W{head_select[m]}};
      head_reads |= trackers_r[m] & {($bits(tracker_idx_t) * MSHR_TARGETS) {head_select[m]}};
      head_read_count |= reads_r[m] & {TARGET_CNT_W{head_select[m]}};
    end
  end

  // The line buffer is read for the head beat whether or not it is taken
  assign buffer_rd = head_valid;
  assign buffer_rd_index = head_mshr;

  // Merged line, one cycle after the beat
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      load_valid_r <= 1'b0;
    end else begin
      load_valid_r <= beat_take;
    end
  end

  always_ff @(posedge i_clk) begin
    if (head_valid) begin
      load_slot_r <= beat_slot;
      load_strb_r <= head_strb;
      load_beat_r <= input_data_r[input_head_r];
    end
  end

  assign load_mask = bytes_to_bits(load_strb_r);
  assign load_data = (load_beat_r & ~load_mask) | (buffer_rd_data & load_mask);

  // Release
  // The taken beat releases its MSHR at once. Its fields move to the fill slot in the same
  // cycle, so the line shows in the fill status from the next cycle, when the MSHR is free.
  always_comb begin
    o_freed = '0;
    if (beat_take) begin
      o_freed = head_select;
    end
  end

  // Downstream AR
  crl_mshr_ar_queue #(
      .MSHRS(MSHRS)
  ) u_ar_queue (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(alloc),
      .i_push_index(cmd_index),
      .i_push_line (i_cmd.line),
      .i_push_part (i_cmd.part),
      .i_line      (status_line),
      .i_part      (status_part),
      .o_m_arvalid (o_m_arvalid),
      .i_m_arready (i_m_arready),
      .o_m_arid    (o_m_arid),
      .o_m_araddr  (o_m_araddr),
      .o_m_aruser  (o_m_aruser)
  );

  // Allocation permits
  crl_mshr_quota #(
      .MSHRS(MSHRS)
  ) u_quota (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_reserve         (i_config.mshr_reserve),
      .i_alloc_valid     (alloc),
      .i_alloc_part      (i_cmd.part),
      .i_alloc_prefetch  (i_cmd.prefetch),
      .i_promote         (promote),
      .i_release_valid   (beat_take),
      .i_release_part    (head_part),
      .i_release_prefetch(head_prefetch),
      .o_demand_ok       (o_demand_ok),
      .o_prefetch_ok     (o_prefetch_ok)
  );

  // Status
  always_comb begin
    o_free_any   = 1'b0;
    o_free_index = '0;
    for (int m = MSHRS - 1; m >= 0; m--) begin
      if (!valid_r[m] && !alloc_hit[m]) begin
        o_free_any   = 1'b1;
        o_free_index = mshr_idx_t'(m);
      end
    end
  end

  always_comb begin
    for (int m = 0; m < MSHRS; m++) begin
      status_line[m] = o_status[m].line;
      status_part[m] = o_status[m].part;
    end
  end

  // The command of the last cycle shows in the status as if it were applied already
  always_comb begin
    for (int m = 0; m < MSHRS; m++) begin
      o_status[m].valid       = valid_r[m];
      o_status[m].line        = line_r[m];
      o_status[m].way         = way_t'(way_r[m]);
      o_status[m].no_allocate = no_allocate_r[m];
      o_status[m].open        = valid_r[m] && !queued[m];
      o_status[m].has_read    = reads_r[m] != '0;
      o_status[m].targets     = targets_r[m];
      o_status[m].prefetch    = prefetch_r[m];
      o_status[m].part        = part_r[m];
      o_status[m].core        = core_r[m];
      if (alloc_hit[m]) begin
        o_status[m].valid       = 1'b1;
        o_status[m].line        = cmd_r.line;
        o_status[m].way         = cmd_r.way;
        o_status[m].no_allocate = cmd_r.no_allocate;
        o_status[m].open        = 1'b1;
        o_status[m].has_read    = cmd_r.read_target;
        o_status[m].targets     = TARGET_CNT_W'(cmd_r.read_target || cmd_r.write_target);
        o_status[m].prefetch    = cmd_r.prefetch;
        o_status[m].part        = cmd_r.part;
        o_status[m].core        = cmd_r.core;
      end else if (merge_hit[m]) begin
        o_status[m].has_read = reads_r[m] != '0 || cmd_r.read_target;
        o_status[m].targets = targets_r[m] + TARGET_CNT_W'(cmd_r.read_target || cmd_r.write_target);
        o_status[m].prefetch = prefetch_r[m] && !cmd_r.promote;
      end
    end
  end

  // Fill slots
  crl_fill_slots #(
      .SETS(SETS)
  ) u_fill_slots (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_take_valid      (beat_take),
      .i_take_slot       (beat_slot),
      .i_take_line       (head_line),
      .i_take_way        (head_way),
      .i_take_no_allocate(head_no_allocate),
      .i_take_part       (head_part),
      .i_take_error      (input_error_r[input_head_r]),
      .i_take_strb       (head_strb),
      .i_take_reads      (head_reads),
      .i_take_read_count (head_read_count),
      .o_free            (slot_free),
      .i_load_valid      (load_valid_r),
      .i_load_slot       (load_slot_r),
      .i_load_data       (load_data),
      .o_fill_status     (o_fill_status),
      .o_fill_freed      (o_fill_freed),
      .o_fill_wr_valid   (o_fill_wr_valid),
      .o_fill_wr         (o_fill_wr),
      .i_fill_wr_ready   (i_fill_wr_ready),
      .o_rdata_valid     (o_rdata_valid),
      .o_rdata           (o_rdata),
      .i_rdata_ready     (i_rdata_ready),
      .o_wt_valid        (o_wt_valid),
      .o_wt              (o_wt),
      .i_wt_ready        (i_wt_ready),
      .o_inval_valid     (o_inval_valid),
      .o_inval           (o_inval),
      .i_inval_ready     (i_inval_ready),
      .i_inval_done_valid(i_inval_done_valid),
      .i_inval_done_slot (i_inval_done_slot),
      .o_fill_error_valid(o_fill_error_valid),
      .o_fill_error_line (o_fill_error_line)
  );

  // Assertions
`ifndef SYNTHESIS
  a_head_select :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      head_valid |-> head_select == MSHRS'(1) << head_mshr);

  a_head_copy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      head_valid_r == input_valid_r[input_head_r]
          && (!head_valid_r || (head_mshr_r == input_id_r[input_head_r]
              && head_select_r == input_select_r[input_head_r])));
  a_cmd_after_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_cmd_valid |-> i_init_done);

  a_alloc_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      alloc |-> o_free_any && i_cmd.index == o_free_index && !o_status[cmd_index].valid);

  a_alloc_one_target :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      alloc |-> !(i_cmd.read_target && i_cmd.write_target)
          && (i_cmd.prefetch == !(i_cmd.read_target || i_cmd.write_target)));

  a_alloc_set :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      alloc |-> i_cmd.set == set_t'(i_cmd.line[SET_W-1:0]));

  a_merge_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) merge |-> o_status[cmd_index].open);

  a_merge_one_target :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      merge |-> i_cmd.read_target != i_cmd.write_target);

  a_merge_target_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      merge |-> o_status[cmd_index].targets < TARGET_CNT_W'(MSHR_TARGETS));

  a_no_write_behind_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      merge && i_cmd.write_target |-> !o_status[cmd_index].has_read);

  a_prefetch_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $countones(
      valid_r & prefetch_r
  ) <= PREFETCH_MSHR_MAX);

  a_freed_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_freed));

  a_beat_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      input_push |-> i_m_rid < MEM_ID_W'(MSHRS) && valid_r[INDEX_W'(i_m_rid)]
          && !queued[INDEX_W'(i_m_rid)] && i_m_rlast);

  a_buffer_no_collision :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      beat_take && buffer_wr_r |-> buffer_wr_index_r != head_mshr);

  a_take_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      beat_take |-> valid_r[beat_mshr] && !o_status[beat_mshr].open && !alloc_hit[beat_mshr]
          && (marked_r[beat_mshr] || marker_seen[beat_mshr]));

  // The slot's fields were read from the entry at the beat, and no command changed them since
  a_take_settled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      beat_take |-> !(merge_r && cmd_hit[beat_mshr]));

  a_rready_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_m_rready);

  for (genvar b = 0; b < BANKS; b++) begin : g_marker_checks
    a_marker_expected :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_marker_valid[b] |-> i_marker_mshr[b] < mshr_idx_t'(MSHRS)
            && o_status[marker_index[b]].valid
            && (alloc_hit[marker_index[b]] ? !cmd_r.no_allocate : !marked_r[marker_index[b]])
            && o_status[marker_index[b]].line[BANK_W-1:0] == BANK_W'(b));
  end

  // Command of the last cycle, applied now
  a_pending_alloc :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      alloc_r |-> !merge_r && cmd_r.index < mshr_idx_t'(MSHRS) && !valid_r[INDEX_W'(cmd_r.index)]);

  a_pending_merge :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      merge_r |-> cmd_r.index < mshr_idx_t'(MSHRS) && valid_r[INDEX_W'(cmd_r.index)]
          && targets_r[INDEX_W'(cmd_r.index)] < TARGET_CNT_W'(MSHR_TARGETS)
          && !(cmd_r.write_target && reads_r[INDEX_W'(cmd_r.index)] != '0));

  a_merge_prev :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      merge_prev_r == merge_r && (!merge_r || merge_prev_index_r == INDEX_W'(cmd_r.index)));

  a_buffer_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      buffer_wr_r == ((alloc_r || merge_r) && cmd_r.write_target)
          && (!buffer_wr_r || (buffer_wr_index_r == INDEX_W'(cmd_r.index)
              && buffer_wr_strb_r == cmd_r.wdata.strb && buffer_wr_data_r == cmd_r.wdata.data)));

  // R input queue
  a_input_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      input_valid_r[input_head_r]
          ? input_valid_r[!input_head_r] == (input_tail_r == input_head_r)
          : !input_valid_r[!input_head_r] && input_tail_r == input_head_r);

  a_input_distinct :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      &input_valid_r |-> input_id_r[0] != input_id_r[1]);

  for (genvar k = 0; k < BEATS; k++) begin : g_input_checks
    a_input_select :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        input_valid_r[k] |-> input_select_r[k] == MSHRS'(1) << input_id_r[k]);
  end

  for (genvar m = 0; m < MSHRS; m++) begin : g_entry_checks
    a_targets_max :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        targets_r[m] <= TARGET_CNT_W'(MSHR_TARGETS) && reads_r[m] <= targets_r[m]);

    a_queued_valid :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) queued[m] |-> valid_r[m]);
  end

  // A slot is taken but not yet loaded exactly in the cycle after the beat, and its jobs are
  // armed only by the load.
  for (genvar f = 0; f < FILL_SLOTS; f++) begin : g_slot_checks
    a_slot_phase :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (load_valid_r && load_slot_r == fill_idx_t'(f))
            == (u_fill_slots.valid_r[f] && !u_fill_slots.loaded_r[f]));

    a_slot_loaded :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        u_fill_slots.loaded_r[f] |-> u_fill_slots.valid_r[f]);

    a_slot_jobs :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !u_fill_slots.loaded_r[f] |-> !u_fill_slots.bank_due_r[f] && !u_fill_slots.wt_due_r[f]
            && !u_fill_slots.inval_due_r[f] && !u_fill_slots.inval_wait_r[f]);

    a_slot_inval_wait :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        u_fill_slots.inval_due_r[f] |-> u_fill_slots.inval_wait_r[f]);

    a_slot_reads :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        u_fill_slots.read_count_r[f] <= TARGET_CNT_W'(MSHR_TARGETS)
            && (!u_fill_slots.loaded_r[f]
                || u_fill_slots.read_next_r[f] <= u_fill_slots.read_count_r[f]));
  end
`endif

endmodule
