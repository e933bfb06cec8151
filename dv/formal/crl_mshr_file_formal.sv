// MSHR file with its input contract and the merge, delivery and retire properties
module crl_mshr_file_formal
  import crl_pkg::*;
#(
    parameter int unsigned SETS = 16,
    parameter int unsigned MSHRS = 4,
    parameter int unsigned WAY_COUNT = 4,
    parameter int unsigned RETIRE_BOUND = 2,
    // A lane from 0 to 63 fixes the tracked byte, which lets the proof drop the other lanes
    parameter int LANE = -1,
    // The proof runs each group as its own task, so that each carries only its own logic
    parameter bit CHECK_CONTROL = 1'b1,
    parameter bit CHECK_DELIVERY = 1'b1
) (
    input logic    i_clk,
    input logic    i_rst_n,
    input logic    i_init_done,
    input config_t i_config,

    // Tracked read target and byte lane, both sampled in reset
    input tracker_idx_t                i_track_tracker,
    input logic         [OFFSET_W-1:0] i_track_byte,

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

    output logic                o_m_arvalid,
    input  logic                i_m_arready,
    output logic [MEM_ID_W-1:0] o_m_arid,
    output logic [  ADDR_W-1:0] o_m_araddr,
    input  logic                i_m_rvalid,
    output logic                o_m_rready,
    input  logic [MEM_ID_W-1:0] i_m_rid,
    input  logic [  DATA_W-1:0] i_m_rdata,
    input  logic [         1:0] i_m_rresp,
    input  logic                i_m_rlast,

    input  logic        [     BANKS-1:0] i_marker_valid,
    input  mshr_idx_t                    i_marker_mshr  [     BANKS],
    output logic        [FILL_SLOTS-1:0] o_fill_wr_valid,
    output fill_write_t                  o_fill_wr      [FILL_SLOTS],
    input  logic        [FILL_SLOTS-1:0] i_fill_wr_ready,

    output logic       o_rdata_valid,
    output read_data_t o_rdata,
    input  logic       i_rdata_ready,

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
  localparam int unsigned WAIT_W = $clog2(RETIRE_BOUND + 2);

  // Tracked target states
  localparam logic [1:0] TRACK_IDLE = 2'd0;
  localparam logic [1:0] TRACK_MSHR = 2'd1;
  localparam logic [1:0] TRACK_HANDOVER = 2'd2;
  localparam logic [1:0] TRACK_SLOT = 2'd3;

  // The proof runs without MSHR reservations, which only gate the permits
  config_t dut_config;

`ifdef FORMAL
  assign dut_config = '0;
`else
  assign dut_config = i_config;
`endif

  crl_mshr_file #(
      .SETS     (SETS),
      .MSHRS    (MSHRS),
      .WAY_COUNT(WAY_COUNT)
  ) u_dut (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_init_done       (i_init_done),
      .i_config          (dut_config),
      .i_cmd_valid       (i_cmd_valid),
      .i_cmd             (i_cmd),
      .o_status          (o_status),
      .o_free_any        (o_free_any),
      .o_free_index      (o_free_index),
      .o_demand_ok       (o_demand_ok),
      .o_prefetch_ok     (o_prefetch_ok),
      .o_freed           (o_freed),
      .o_fill_status     (o_fill_status),
      .o_fill_freed      (o_fill_freed),
      .o_m_arvalid       (o_m_arvalid),
      .i_m_arready       (i_m_arready),
      .o_m_arid          (o_m_arid),
      .o_m_araddr        (o_m_araddr),
      .i_m_rvalid        (i_m_rvalid),
      .o_m_rready        (o_m_rready),
      .i_m_rid           (i_m_rid),
      .i_m_rdata         (i_m_rdata),
      .i_m_rresp         (i_m_rresp),
      .i_m_rlast         (i_m_rlast),
      .i_marker_valid    (i_marker_valid),
      .i_marker_mshr     (i_marker_mshr),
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

  // Reset at the start of every trace
`ifdef FORMAL
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) started_r <= 1'b1;

  always_comb begin
    if (!started_r) assume (!i_rst_n);
  end
`endif

  // Tracked tracker and byte lane
  tracker_idx_t                track_tracker_r;
  logic         [OFFSET_W-1:0] track_lane_r;
  logic         [OFFSET_W-1:0] track_byte_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      track_tracker_r <= i_track_tracker;
      track_lane_r    <= i_track_byte;
    end
  end

  if (LANE >= 0) begin : g_fixed_lane
    assign track_byte_r = OFFSET_W'(LANE);
  end else begin : g_random_lane
    assign track_byte_r = track_lane_r;
  end

  // Command decode
  logic               alloc;
  logic               merge;
  logic [INDEX_W-1:0] cmd_index;
  logic [  MSHRS-1:0] alloc_hit;
  logic [  MSHRS-1:0] merge_hit;
  logic               cmd_has_target;
  logic               cmd_byte_written;
  logic [        7:0] cmd_byte;
  logic               place_track;

  assign alloc = i_cmd_valid && i_cmd.cmd == MSHR_ALLOC;
  assign merge = i_cmd_valid && i_cmd.cmd == MSHR_MERGE;
  assign cmd_index = INDEX_W'(i_cmd.index);
  assign cmd_has_target = i_cmd.read_target || i_cmd.write_target;
  assign cmd_byte_written = i_cmd.write_target && i_cmd.wdata.strb[track_byte_r];
  assign cmd_byte = i_cmd.wdata.data[8*track_byte_r+:8];
  assign place_track = (alloc || merge) && i_cmd.read_target && i_cmd.tracker == track_tracker_r;

  always_comb begin
    for (int m = 0; m < MSHRS; m++) begin
      alloc_hit[m] = alloc && cmd_index == INDEX_W'(m);
      merge_hit[m] = merge && cmd_index == INDEX_W'(m);
    end
  end

  // Handshakes
  logic               ar_fire;
  logic               r_fire;
  logic [INDEX_W-1:0] r_index;
  logic               deliver_track;
  logic               inval_fire;

  assign ar_fire = o_m_arvalid && i_m_arready;
  assign r_fire = i_m_rvalid && o_m_rready;
  assign r_index = INDEX_W'(i_m_rid);
  assign deliver_track = o_rdata_valid && i_rdata_ready && o_rdata.tracker == track_tracker_r;
  assign inval_fire = o_inval_valid && i_inval_ready;

  // Reference state of every MSHR, built from the ports alone
  logic [       MSHRS-1:0] busy_r;
  logic [       MSHRS-1:0] marked_r;
  logic [       MSHRS-1:0] has_read_r;
  logic [TARGET_CNT_W-1:0] targets_r     [MSHRS];
  logic [      BANK_W-1:0] bank_r        [MSHRS];
  set_t                    set_r         [MSHRS];
  way_t                    way_r         [MSHRS];
  logic [       MSHRS-1:0] ar_sent_r;
  logic [       MSHRS-1:0] r_seen_r;
  logic [       MSHRS-1:0] written_r;
  logic [             7:0] written_byte_r[MSHRS];
  logic [             7:0] fill_byte_r   [MSHRS];
  logic [       MSHRS-1:0] fill_error_r;
  logic [       MSHRS-1:0] merge_prev_r;
  logic [      WAIT_W-1:0] retire_wait_r [MSHRS];

  // R beats in arrival order, waiting to be taken
  logic [             1:0] beat_count_r;
  logic [     INDEX_W-1:0] beat_order_r  [    2];
  logic [       MSHRS-1:0] beat_head;
  logic                    slot_any_free;
  logic [       MSHRS-1:0] retire_ready;

  always_comb begin
    slot_any_free = 1'b0;
    for (int f = 0; f < FILL_SLOTS; f++) slot_any_free |= !o_fill_status[f].valid;
    for (int m = 0; m < MSHRS; m++) begin
      beat_head[m] = beat_count_r != '0 && beat_order_r[0] == INDEX_W'(m);
      retire_ready[m] = busy_r[m] && marked_r[m] && beat_head[m] && !o_freed[m];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beat_count_r <= '0;
    end else begin
      if (r_fire && o_freed == '0) begin
        beat_order_r[beat_count_r[0]] <= r_index;
        beat_count_r <= beat_count_r + 2'd1;
      end else if (!r_fire && o_freed != '0) begin
        beat_order_r[0] <= beat_order_r[1];
        beat_count_r <= beat_count_r - 2'd1;
      end else if (r_fire && beat_count_r == 2'd1) begin
        beat_order_r[0] <= r_index;
      end else if (r_fire) begin
        beat_order_r[0] <= beat_order_r[1];
        beat_order_r[1] <= r_index;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r       <= '0;
      marked_r     <= '0;
      has_read_r   <= '0;
      ar_sent_r    <= '0;
      r_seen_r     <= '0;
      written_r    <= '0;
      fill_error_r <= '0;
      merge_prev_r <= '0;
      for (int m = 0; m < MSHRS; m++) begin
        targets_r[m]      <= '0;
        bank_r[m]         <= '0;
        set_r[m]          <= '0;
        way_r[m]          <= '0;
        written_byte_r[m] <= '0;
        fill_byte_r[m]    <= '0;
        retire_wait_r[m]  <= '0;
      end
    end else begin
      merge_prev_r <= merge_hit;
      for (int m = 0; m < MSHRS; m++) begin
        if (alloc_hit[m]) begin
          busy_r[m]         <= 1'b1;
          marked_r[m]       <= i_cmd.no_allocate;
          has_read_r[m]     <= i_cmd.read_target;
          targets_r[m]      <= TARGET_CNT_W'(cmd_has_target);
          bank_r[m]         <= i_cmd.line[BANK_W-1:0];
          set_r[m]          <= i_cmd.set;
          way_r[m]          <= i_cmd.way;
          ar_sent_r[m]      <= 1'b0;
          r_seen_r[m]       <= 1'b0;
          written_r[m]      <= cmd_byte_written;
          written_byte_r[m] <= cmd_byte;
        end else begin
          if (o_freed[m]) busy_r[m] <= 1'b0;
          if (merge_hit[m]) begin
            targets_r[m] <= targets_r[m] + TARGET_CNT_W'(1);
            if (i_cmd.read_target) has_read_r[m] <= 1'b1;
            if (cmd_byte_written) begin
              written_r[m]      <= 1'b1;
              written_byte_r[m] <= cmd_byte;
            end
          end
          for (int b = 0; b < BANKS; b++) begin
            if (i_marker_valid[b] && INDEX_W'(i_marker_mshr[b]) == INDEX_W'(m)) marked_r[m] <= 1'b1;
          end
          if (ar_fire && INDEX_W'(o_m_arid) == INDEX_W'(m)) ar_sent_r[m] <= 1'b1;
          if (r_fire && r_index == INDEX_W'(m)) begin
            r_seen_r[m]     <= 1'b1;
            fill_byte_r[m]  <= i_m_rdata[8*track_byte_r+:8];
            fill_error_r[m] <= i_m_rresp != RESP_OKAY;
          end
        end

        // The wait holds while every fill slot is busy, which only the ready inputs end
        if (!retire_ready[m]) retire_wait_r[m] <= '0;
        else if (slot_any_free) retire_wait_r[m] <= retire_wait_r[m] + WAIT_W'(1);
      end
    end
  end

  // Hand-over to a fill slot. The slot taken is the one whose status turns valid a cycle later.
  logic [FILL_SLOTS-1:0] slot_valid_prev_r;
  logic [FILL_SLOTS-1:0] slot_rise;
  logic                  handover_r;
  logic                  handover_track_r;
  logic [   INDEX_W-1:0] freed_index;
  logic [           7:0] expect_byte;
  logic [           7:0] handover_byte_r;
  logic                  handover_error_r;
  set_t                  handover_set_r;
  way_t                  handover_way_r;
  logic [           7:0] slot_byte_r       [FILL_SLOTS];
  set_t                  slot_set_r        [FILL_SLOTS];
  way_t                  slot_way_r        [FILL_SLOTS];
  logic [FILL_SLOTS-1:0] slot_error_r;
  logic [FILL_SLOTS-1:0] inval_wait_r;

  always_comb begin
    freed_index = '0;
    for (int m = 0; m < MSHRS; m++) begin
      if (o_freed[m]) freed_index = INDEX_W'(m);
    end
    expect_byte = written_r[freed_index] ? written_byte_r[freed_index] : fill_byte_r[freed_index];
    for (int f = 0; f < FILL_SLOTS; f++)
    slot_rise[f] = o_fill_status[f].valid && !slot_valid_prev_r[f];
  end

  // Expected slot contents, valid from the cycle the slot turns valid
  logic [           7:0] slot_byte  [FILL_SLOTS];
  logic [FILL_SLOTS-1:0] slot_error;
  set_t                  slot_set   [FILL_SLOTS];
  way_t                  slot_way   [FILL_SLOTS];

  always_comb begin
    for (int f = 0; f < FILL_SLOTS; f++) begin
      slot_byte[f]  = slot_byte_r[f];
      slot_error[f] = slot_error_r[f];
      slot_set[f]   = slot_set_r[f];
      slot_way[f]   = slot_way_r[f];
      if (slot_rise[f]) begin
        slot_byte[f]  = handover_byte_r;
        slot_error[f] = handover_error_r;
        slot_set[f]   = handover_set_r;
        slot_way[f]   = handover_way_r;
      end
    end
  end

  // Tracked target
  logic      [        1:0] track_state_r;
  logic      [INDEX_W-1:0] track_mshr_r;
  fill_idx_t               track_slot_r;
  fill_idx_t               rise_slot;
  fill_idx_t               track_slot;
  logic                    rise_one;
  logic                    track_in_slot;

  always_comb begin
    rise_slot = '0;
    for (int f = 0; f < FILL_SLOTS; f++) begin
      if (slot_rise[f]) rise_slot = fill_idx_t'(f);
    end
    rise_one = slot_rise != '0 && (slot_rise & (slot_rise - 1'b1)) == '0;
    track_in_slot = track_state_r == TRACK_HANDOVER || track_state_r == TRACK_SLOT;
    track_slot = (track_state_r == TRACK_HANDOVER) ? rise_slot : track_slot_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_valid_prev_r <= '0;
      handover_r        <= 1'b0;
      handover_track_r  <= 1'b0;
      handover_byte_r   <= '0;
      handover_error_r  <= 1'b0;
      handover_set_r    <= '0;
      handover_way_r    <= '0;
      slot_error_r      <= '0;
      inval_wait_r      <= '0;
      track_state_r     <= TRACK_IDLE;
      track_mshr_r      <= '0;
      track_slot_r      <= '0;
      for (int f = 0; f < FILL_SLOTS; f++) begin
        slot_byte_r[f] <= '0;
        slot_set_r[f]  <= '0;
        slot_way_r[f]  <= '0;
      end
    end else begin
      for (int f = 0; f < FILL_SLOTS; f++) slot_valid_prev_r[f] <= o_fill_status[f].valid;
      handover_r       <= o_freed != '0;
      handover_track_r <= track_state_r == TRACK_MSHR && o_freed[track_mshr_r];
      handover_byte_r  <= expect_byte;
      handover_error_r <= fill_error_r[freed_index];
      handover_set_r   <= set_r[freed_index];
      handover_way_r   <= way_r[freed_index];
      if (handover_r) begin
        slot_byte_r[rise_slot]  <= handover_byte_r;
        slot_error_r[rise_slot] <= handover_error_r;
        slot_set_r[rise_slot]   <= handover_set_r;
        slot_way_r[rise_slot]   <= handover_way_r;
      end
      for (int f = 0; f < FILL_SLOTS; f++) begin
        if (inval_fire && o_inval.slot == fill_idx_t'(f)) inval_wait_r[f] <= 1'b1;
        else if (i_inval_done_valid && i_inval_done_slot == fill_idx_t'(f)) inval_wait_r[f] <= 1'b0;
      end

      case (track_state_r)
        TRACK_IDLE:
        if (place_track) begin
          track_state_r <= TRACK_MSHR;
          track_mshr_r  <= cmd_index;
        end
        TRACK_MSHR: if (o_freed[track_mshr_r]) track_state_r <= TRACK_HANDOVER;
        TRACK_HANDOVER: begin
          track_state_r <= deliver_track ? TRACK_IDLE : TRACK_SLOT;
          track_slot_r  <= rise_slot;
        end
        default: if (deliver_track) track_state_r <= TRACK_IDLE;
      endcase
    end
  end

  // Input contract
  // The tag pipeline acts on the registered status, the memory answers each AR once with a
  // single beat, markers come once per allocating MSHR from the bank of its set, and trackers
  // are unique while their read is in flight.
  logic cmd_ok;
  logic marker_ok;
  logic r_ok;

  always_comb begin
    cmd_ok = 1'b1;
    if (i_cmd_valid) begin
      cmd_ok = i_init_done && i_cmd.index < mshr_idx_t'(MSHRS)
          && !(i_cmd.read_target && i_cmd.write_target);
    end
    if (alloc) begin
      cmd_ok &= o_free_any && i_cmd.index == o_free_index
          && i_cmd.prefetch == !cmd_has_target
          && (i_cmd.prefetch ? o_prefetch_ok[i_cmd.part] : o_demand_ok[i_cmd.part])
          && i_cmd.set == set_t'(i_cmd.line[SET_W-1:0]) && !i_cmd.promote
          && i_cmd.way < way_t'(WAY_COUNT);
    end
    if (merge) begin
      cmd_ok &= o_status[cmd_index].open && cmd_has_target
          && o_status[cmd_index].targets < TARGET_CNT_W'(MSHR_TARGETS)
          && !(i_cmd.write_target && o_status[cmd_index].has_read)
          && !(i_cmd.promote && !i_cmd.read_target);
    end
    if (place_track) cmd_ok &= track_state_r == TRACK_IDLE;

    marker_ok = 1'b1;
    for (int b = 0; b < BANKS; b++) begin
      if (i_marker_valid[b]) begin
        marker_ok &= i_marker_mshr[b] < mshr_idx_t'(MSHRS)
            && busy_r[INDEX_W'(i_marker_mshr[b])] && !marked_r[INDEX_W'(i_marker_mshr[b])]
            && bank_r[INDEX_W'(i_marker_mshr[b])] == BANK_W'(b);
      end
    end

    r_ok = !i_m_rvalid || (i_m_rid < MEM_ID_W'(MSHRS) && i_m_rlast
        && busy_r[r_index] && ar_sent_r[r_index] && !r_seen_r[r_index]);
  end

  // The R beat holds until taken
  logic                r_wait_r;
  logic [MEM_ID_W-1:0] r_id_r;
  logic [  DATA_W-1:0] r_data_r;
  logic [         1:0] r_resp_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) r_wait_r <= 1'b0;
    else r_wait_r <= i_m_rvalid && !o_m_rready;
    r_id_r   <= i_m_rid;
    r_data_r <= i_m_rdata;
    r_resp_r <= i_m_rresp;
  end

  as_cmd :
  assume property (@(posedge i_clk) !i_rst_n || cmd_ok);
  as_marker :
  assume property (@(posedge i_clk) !i_rst_n || marker_ok);
  as_r_beat :
  assume property (@(posedge i_clk) !i_rst_n || r_ok);
  as_r_hold :
  assume property (@(posedge i_clk) !i_rst_n || !r_wait_r
      || (i_m_rvalid && i_m_rid == r_id_r && i_m_rdata == r_data_r && i_m_rresp == r_resp_r));
  as_inval_done :
  assume property (@(posedge i_clk) !i_rst_n || !i_inval_done_valid
      || inval_wait_r[i_inval_done_slot]);

  // Invariants
  // The induction step starts from any state that meets the assertions, so these tie each unit
  // register that a property reads to the reference state or to the unit's other registers.
  logic [     INDEX_W-1:0] pending_index;
  logic [       MSHRS-1:0] pending_alloc;
  logic [       MSHRS-1:0] pending_merge;
  logic [       MSHRS-1:0] pending_written;
  logic [       MSHRS-1:0] pending_track;
  logic [TARGET_CNT_W-1:0] mshr_track_count[     MSHRS];
  logic [TARGET_CNT_W-1:0] slot_track_count[FILL_SLOTS];
  logic                    queue_head;
  logic                    queue_first;
  logic                    queue_second;
  logic [             7:0] buffer_byte     [     MSHRS];
  logic                    command_ok;
  logic                    queue_ok;
  logic [       MSHRS-1:0] entry_ok;
  logic [       MSHRS-1:0] retire_wait_ok;
  logic [       MSHRS-1:0] entry_data_ok;
  logic [             1:0] beat_data_ok;
  logic                    buffer_ok;
  logic                    load_ok;
  logic [  FILL_SLOTS-1:0] slot_ok;
  logic                    track_state_ok;
  logic [       MSHRS-1:0] track_mshr_ok;
  logic [  FILL_SLOTS-1:0] track_slot_ok;

  always_comb begin
    pending_index = INDEX_W'(u_dut.cmd_r.index);
    for (int m = 0; m < MSHRS; m++) begin
      pending_alloc[m] = u_dut.alloc_r && pending_index == INDEX_W'(m);
      pending_merge[m] = u_dut.merge_r && pending_index == INDEX_W'(m);
      pending_written[m] = u_dut.buffer_wr_r && u_dut.buffer_wr_index_r == INDEX_W'(m)
          && u_dut.buffer_wr_strb_r[track_byte_r];
      pending_track[m] = (pending_alloc[m] || pending_merge[m]) && u_dut.cmd_r.read_target
          && u_dut.cmd_r.tracker == track_tracker_r;
      buffer_byte[m] = u_dut.u_line_buffer.g_flops.mem_r[m][8*track_byte_r+:8];

      // A pending allocation replaces the stale tracker list
      mshr_track_count[m] = TARGET_CNT_W'(pending_track[m]);
      for (int k = 0; k < MSHR_TARGETS; k++) begin
        if (!pending_alloc[m] && TARGET_CNT_W'(k) < u_dut.reads_r[m]
            && u_dut.trackers_r[m][k] == track_tracker_r) begin
          mshr_track_count[m] += TARGET_CNT_W'(1);
        end
      end
    end

    // Reads still to send, from the start of the list until the slot is loaded
    for (int f = 0; f < FILL_SLOTS; f++) begin
      slot_track_count[f] = '0;
      for (int k = 0; k < MSHR_TARGETS; k++) begin
        if (u_dut.u_fill_slots.valid_r[f] && TARGET_CNT_W'(k) < u_dut.u_fill_slots.read_count_r[f]
            && (!u_dut.u_fill_slots.loaded_r[f]
                || TARGET_CNT_W'(k) >= u_dut.u_fill_slots.read_next_r[f])
            && u_dut.u_fill_slots.reads_r[f][k] == track_tracker_r) begin
          slot_track_count[f] += TARGET_CNT_W'(1);
        end
      end
    end

    queue_head   = u_dut.input_head_r;
    queue_first  = u_dut.input_valid_r[queue_head];
    queue_second = u_dut.input_valid_r[!queue_head];
  end

  // Command of the last cycle, still to be applied by the unit
  always_comb begin
    command_ok = !(u_dut.alloc_r && u_dut.merge_r) && merge_prev_r == pending_merge
        && u_dut.merge_prev_r == u_dut.merge_r
        && (!u_dut.merge_r || u_dut.merge_prev_index_r == pending_index)
        && u_dut.buffer_wr_r == ((u_dut.alloc_r || u_dut.merge_r) && u_dut.cmd_r.write_target)
        && (!u_dut.buffer_wr_r || u_dut.buffer_wr_index_r == pending_index);
    if (u_dut.alloc_r) begin
      command_ok &= u_dut.cmd_r.index < mshr_idx_t'(MSHRS) && !u_dut.valid_r[pending_index]
          && !(u_dut.cmd_r.read_target && u_dut.cmd_r.write_target)
          && u_dut.cmd_r.way < way_t'(WAY_COUNT);
    end
    if (u_dut.merge_r) begin
      command_ok &= u_dut.cmd_r.index < mshr_idx_t'(MSHRS) && u_dut.valid_r[pending_index]
          && u_dut.targets_r[pending_index] < TARGET_CNT_W'(MSHR_TARGETS)
          && u_dut.cmd_r.read_target != u_dut.cmd_r.write_target
          && !(u_dut.cmd_r.write_target && u_dut.reads_r[pending_index] != '0);
    end
  end

  // R input queue against the beats in arrival order
  always_comb begin
    queue_ok = (queue_first ? (queue_second ? u_dut.input_tail_r == queue_head
                                             : u_dut.input_tail_r != queue_head)
                             : (!queue_second && u_dut.input_tail_r == queue_head))
        && beat_count_r == {1'b0, queue_first} + {1'b0, queue_second}
        && (!queue_first || beat_order_r[0] == u_dut.input_id_r[queue_head])
        && (!queue_second || beat_order_r[1] == u_dut.input_id_r[!queue_head])
        && !(queue_first && queue_second && u_dut.input_id_r[0] == u_dut.input_id_r[1])
        && u_dut.head_valid_r == queue_first
        && (!queue_first || (u_dut.head_mshr_r == u_dut.input_id_r[queue_head]
            && u_dut.head_select_r == u_dut.input_select_r[queue_head]));
    for (int k = 0; k < 2; k++) begin
      queue_ok &= !u_dut.input_valid_r[k]
          || u_dut.input_select_r[k] == MSHRS'(1) << u_dut.input_id_r[k];
    end
  end

  // Entry state against the reference
  always_comb begin
    for (int m = 0; m < MSHRS; m++) begin
      entry_ok[m] = busy_r[m] == (u_dut.valid_r[m] || pending_alloc[m])
          && u_dut.reads_r[m] <= u_dut.targets_r[m]
          && u_dut.targets_r[m] <= TARGET_CNT_W'(MSHR_TARGETS)
          && (!u_dut.queued[m] || u_dut.valid_r[m]);
      if (busy_r[m]) begin
        entry_ok[m] &= targets_r[m] == o_status[m].targets
            && has_read_r[m] == o_status[m].has_read
            && marked_r[m] == (pending_alloc[m] ? u_dut.cmd_r.no_allocate : u_dut.marked_r[m])
            && r_seen_r[m] == u_dut.queued[m] && (!r_seen_r[m] || ar_sent_r[m])
            && (!ar_sent_r[m] || u_dut.valid_r[m]);
      end

      // A wait starts only behind a merge of the cycle of the R beat
      retire_wait_ok[m] = retire_wait_r[m] == '0 || (beat_head[m] && !merge_prev_r[m]);

      // Merged write bytes and the fields that the slot takes over
      entry_data_ok[m] = !busy_r[m]
          || (set_r[m] == set_t'(o_status[m].line[SET_W-1:0]) && way_r[m] == o_status[m].way
              && bank_r[m] == o_status[m].line[BANK_W-1:0]
              && written_r[m] == (pending_written[m]
                                  || (!pending_alloc[m] && u_dut.strb_r[m][track_byte_r]))
              && (!written_r[m] || written_byte_r[m] == (pending_written[m]
                  ? u_dut.buffer_wr_data_r[8*track_byte_r+:8] : buffer_byte[m])));
    end

    // The line buffer write of a pending command carries the command's own bytes
    buffer_ok = !u_dut.buffer_wr_r
        || (u_dut.buffer_wr_strb_r[track_byte_r] == u_dut.cmd_r.wdata.strb[track_byte_r]
            && u_dut.buffer_wr_data_r[8*track_byte_r+:8]
                == u_dut.cmd_r.wdata.data[8*track_byte_r+:8]);

    for (int k = 0; k < 2; k++) begin
      beat_data_ok[k] = !u_dut.input_valid_r[k]
          || (u_dut.input_data_r[k][8*track_byte_r+:8] == fill_byte_r[u_dut.input_id_r[k]]
              && u_dut.input_error_r[k] == fill_error_r[u_dut.input_id_r[k]]);
    end
  end

  // Fill slots: taken, loaded one cycle later, freed when done
  always_comb begin
    load_ok = handover_r == u_dut.load_valid_r
        && (!u_dut.load_valid_r || handover_byte_r == u_dut.load_data[8*track_byte_r+:8]);
    for (int f = 0; f < FILL_SLOTS; f++) begin
      slot_ok[f] = (u_dut.u_fill_slots.valid_r[f] || !u_dut.u_fill_slots.loaded_r[f])
          && (u_dut.u_fill_slots.loaded_r[f] || !(u_dut.u_fill_slots.bank_due_r[f]
              || u_dut.u_fill_slots.wt_due_r[f] || u_dut.u_fill_slots.inval_due_r[f]
              || u_dut.u_fill_slots.inval_wait_r[f]))
          && (u_dut.load_valid_r && u_dut.load_slot_r == fill_idx_t'(f))
              == (u_dut.u_fill_slots.valid_r[f] && !u_dut.u_fill_slots.loaded_r[f])
          && slot_rise[f] == (u_dut.u_fill_slots.valid_r[f] && !u_dut.u_fill_slots.loaded_r[f])
          && u_dut.u_fill_slots.read_count_r[f] <= TARGET_CNT_W'(MSHR_TARGETS)
          && (!u_dut.u_fill_slots.loaded_r[f]
              || u_dut.u_fill_slots.read_next_r[f] <= u_dut.u_fill_slots.read_count_r[f])
          && (!u_dut.u_fill_slots.inval_due_r[f] || u_dut.u_fill_slots.inval_wait_r[f])
          && inval_wait_r[f] == (u_dut.u_fill_slots.inval_wait_r[f]
                                 && !u_dut.u_fill_slots.inval_due_r[f]);
      if (u_dut.u_fill_slots.valid_r[f]) begin
        slot_ok[f] &= u_dut.u_fill_slots.error_r[f] == slot_error[f]
            && set_t'(u_dut.u_fill_slots.line_r[f][SET_W-1:0]) == slot_set[f]
            && u_dut.u_fill_slots.way_r[f] == slot_way[f];
      end
      if (u_dut.u_fill_slots.loaded_r[f]) begin
        slot_ok[f] &= u_dut.u_fill_slots.data_r[f][8*track_byte_r+:8] == slot_byte_r[f];
      end
    end
  end

  // The tracked target sits in exactly one place until it is delivered
  always_comb begin
    track_state_ok = (track_state_r != TRACK_MSHR || busy_r[track_mshr_r])
        && (track_state_r != TRACK_HANDOVER || u_dut.load_valid_r)
        && (track_state_r != TRACK_SLOT || u_dut.u_fill_slots.loaded_r[track_slot_r]);
    for (int m = 0; m < MSHRS; m++) begin
      track_mshr_ok[m] = !busy_r[m] || mshr_track_count[m]
          == TARGET_CNT_W'(track_state_r == TRACK_MSHR && track_mshr_r == INDEX_W'(m));
    end
    for (int f = 0; f < FILL_SLOTS; f++) begin
      track_slot_ok[f] = slot_track_count[f]
          == TARGET_CNT_W'(track_in_slot && track_slot == fill_idx_t'(f));
    end
  end

  // Proof forms: one expression per clocked assertion
  logic [     MSHRS-1:0] status_ok;
  logic [     MSHRS-1:0] take_ok;
  logic [     MSHRS-1:0] closed_ok;
  logic [     MSHRS-1:0] merge_lands;
  logic [     MSHRS-1:0] retire_ok;
  logic                  release_order_ok;
  logic [FILL_SLOTS-1:0] bank_byte_ok;
  logic [FILL_SLOTS-1:0] bank_place_ok;
  logic [FILL_SLOTS-1:0] slot_kept;
  logic                  delivered_byte;

  always_comb begin
    for (int m = 0; m < MSHRS; m++) begin
      status_ok[m] = o_status[m].valid == busy_r[m]
          && (!busy_r[m] || (o_status[m].targets == targets_r[m]
                             && o_status[m].has_read == has_read_r[m]
                             && o_status[m].targets <= TARGET_CNT_W'(MSHR_TARGETS)));
      take_ok[m] = !o_freed[m] || (!merge_hit[m] && !merge_prev_r[m]);
      closed_ok[m] = !(busy_r[m] && r_seen_r[m] && o_status[m].open);
      merge_lands[m] = !merge_prev_r[m] || (o_status[m].valid && !o_freed[m]);
      retire_ok[m] = retire_wait_r[m] < WAIT_W'(RETIRE_BOUND);
    end
    release_order_ok = o_freed == '0 || (o_freed & beat_head) == o_freed;
    for (int f = 0; f < FILL_SLOTS; f++) begin
      bank_byte_ok[f] = !o_fill_wr_valid[f] || o_fill_wr[f].data[8*track_byte_r+:8] == slot_byte[f];
      bank_place_ok[f] = !o_fill_wr_valid[f]
          || (o_fill_wr[f].set == slot_set[f] && o_fill_wr[f].way == slot_way[f]);
      slot_kept[f] = !(track_in_slot && track_slot == fill_idx_t'(f) && o_fill_freed[f]);
    end
    delivered_byte = o_rdata.error == slot_error[track_slot]
        && o_rdata.data[8*track_byte_r+:8] == (slot_error[track_slot] ? 8'd0 : slot_byte[track_slot]);
  end

  ap_pending_command :
  assert property (@(posedge i_clk) !i_rst_n || command_ok);
  ap_beat_queue :
  assert property (@(posedge i_clk) !i_rst_n || queue_ok);
  ap_entry_state :
  assert property (@(posedge i_clk) !i_rst_n || &entry_ok);

  if (CHECK_CONTROL) begin : g_control
    ap_retire_wait :
    assert property (@(posedge i_clk) !i_rst_n || &retire_wait_ok);
    ap_alloc_free :
    assert property (@(posedge i_clk) !i_rst_n || !alloc || !busy_r[cmd_index]);
    ap_status :
    assert property (@(posedge i_clk) !i_rst_n || &status_ok);
    ap_merge_lands :
    assert property (@(posedge i_clk) !i_rst_n || &merge_lands);
    ap_closed_after_beat :
    assert property (@(posedge i_clk) !i_rst_n || &closed_ok);
    ap_no_write_behind_read :
    assert property (@(posedge i_clk) !i_rst_n || !(merge && i_cmd.write_target)
        || !has_read_r[cmd_index]);
    ap_beat_after_merge :
    assert property (@(posedge i_clk) !i_rst_n || &take_ok);
    ap_release_order :
    assert property (@(posedge i_clk) !i_rst_n || release_order_ok);
    ap_retire :
    assert property (@(posedge i_clk) !i_rst_n || &retire_ok);
  end

  if (CHECK_DELIVERY) begin : g_delivery
    ap_entry_data :
    assert property (@(posedge i_clk) !i_rst_n || (&entry_data_ok && &beat_data_ok && buffer_ok));
    ap_line_load :
    assert property (@(posedge i_clk) !i_rst_n || load_ok);
    ap_slot_state :
    assert property (@(posedge i_clk) !i_rst_n || &slot_ok);
    ap_track_place :
    assert property (@(posedge i_clk) !i_rst_n
        || (track_state_ok && &track_mshr_ok && &track_slot_ok));
    ap_handover_slot :
    assert property (@(posedge i_clk) !i_rst_n || (handover_r ? rise_one : slot_rise == '0));
    ap_track_not_reused :
    assert property (@(posedge i_clk) !i_rst_n || track_state_r != TRACK_MSHR
        || !alloc_hit[track_mshr_r]);
    ap_track_kept :
    assert property (@(posedge i_clk) !i_rst_n || &slot_kept);
    ap_track_once :
    assert property (@(posedge i_clk) !i_rst_n || !deliver_track || track_in_slot);
    ap_track_data :
    assert property (@(posedge i_clk) !i_rst_n || !deliver_track || delivered_byte);
    ap_bank_data :
    assert property (@(posedge i_clk) !i_rst_n || &bank_byte_ok);
    ap_bank_place :
    assert property (@(posedge i_clk) !i_rst_n || &bank_place_ok);
  end

  // Simulation forms: concurrent SVA
`ifndef FORMAL
  logic track_lost;

  assign track_lost = !slot_kept[track_slot]
      || (track_state_r == TRACK_MSHR && alloc_hit[track_mshr_r]);

  a_track_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      deliver_track |=> !deliver_track until place_track);
  a_track_not_lost :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      place_track |-> !track_lost until_with deliver_track);
  a_track_data :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) deliver_track |-> delivered_byte);
  a_handover_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_freed != '0 |=> rise_one);

  a_pending_command :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) command_ok);
  a_beat_queue :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) queue_ok);
  a_buffer_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) u_dut.buffer_wr_r |-> buffer_ok);
  a_line_load :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) load_ok);
  a_track_state :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) track_state_ok);

  for (genvar k = 0; k < 2; k++) begin : g_beat
    a_beat_data :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        u_dut.input_valid_r[k] |-> beat_data_ok[k]);
  end

  for (genvar m = 0; m < MSHRS; m++) begin : g_entry
    a_entry_state :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) entry_ok[m]);
    a_retire_wait :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        retire_wait_r[m] != '0 |-> beat_head[m] && !merge_prev_r[m]);
    a_entry_data :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) busy_r[m] |-> entry_data_ok[m]);
    a_track_mshr :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) busy_r[m] |-> track_mshr_ok[m]);
    a_alloc_free :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) alloc_hit[m] |-> !busy_r[m]);
    a_freed_status :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_freed[m] |=> !o_status[m].valid);
    a_target_count :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        merge_hit[m] |=> o_status[m].targets == $past(
        o_status[m].targets
    ) + 1'b1 && o_status[m].targets <= TARGET_CNT_W'(MSHR_TARGETS));
    a_read_kept :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (alloc_hit[m] || merge_hit[m]) && i_cmd.read_target |=> o_status[m].has_read until o_freed[m]);
    a_no_write_behind_read :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        merge_hit[m] && i_cmd.write_target |-> !has_read_r[m]);
    a_merge_lands :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        merge_hit[m] |=> o_status[m].valid && !o_freed[m]);
    a_closed_after_beat :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        r_fire && r_index == INDEX_W'(m) |=> !o_status[m].open until o_freed[m]);
    a_beat_after_merge :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) merge_hit[m] |-> !o_freed[m] ##1 !o_freed[m]);
    a_release_order :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_freed[m] |-> beat_head[m]);
    a_retire :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        retire_ready[m] && slot_any_free |-> ##[0:RETIRE_BOUND-1] o_freed[m]);
  end

  for (genvar f = 0; f < FILL_SLOTS; f++) begin : g_slot
    a_slot_state :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) slot_ok[f]);
    a_track_slot :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) track_slot_ok[f]);
    a_bank_data :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_fill_wr_valid[f] |-> o_fill_wr[f].data[8*track_byte_r+:8] == slot_byte[f]);
    a_bank_place :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_fill_wr_valid[f] |-> o_fill_wr[f].set == slot_set[f] && o_fill_wr[f].way == slot_way[f]);
  end
`endif

endmodule
