// Ingress of the slice. AR and AW requests are accepted behind registered readies, each with
// a one-entry skid register, and enter the 32-entry request table one per cycle, with their
// write data in a RAM beside it. In every granted cycle one eligible entry issues to the tag
// pipeline, and an entry stays in the table until T3 reports it done.
module crl_ingress
  import crl_pkg::*;
#(
    parameter int unsigned MSHRS = 48
) (
    input logic    i_clk,
    input logic    i_rst_n,
    input logic    i_init_done,
    // Only the partition weights are used here
    // verilator lint_off UNUSEDSIGNAL
    input config_t i_config,
    // verilator lint_on UNUSEDSIGNAL

    // Upstream write address
    input  logic                i_s_awvalid,
    output logic                o_s_awready,
    input  logic [AXI_ID_W-1:0] i_s_awid,
    input  logic [  ADDR_W-1:0] i_s_awaddr,
    input  logic [   LEN_W-1:0] i_s_awlen,
    input  logic [  USER_W-1:0] i_s_awuser,

    // Upstream write data
    input  logic              i_s_wvalid,
    output logic              o_s_wready,
    input  logic [DATA_W-1:0] i_s_wdata,
    input  logic [STRB_W-1:0] i_s_wstrb,
    input  logic              i_s_wlast,

    // Upstream write response
    output logic                o_s_bvalid,
    input  logic                i_s_bready,
    output logic [AXI_ID_W-1:0] o_s_bid,
    output logic [         1:0] o_s_bresp,

    // Upstream read address
    input  logic                i_s_arvalid,
    output logic                o_s_arready,
    input  logic [AXI_ID_W-1:0] i_s_arid,
    input  logic [  ADDR_W-1:0] i_s_araddr,
    input  logic [   LEN_W-1:0] i_s_arlen,
    input  logic [  USER_W-1:0] i_s_aruser,

    // Read tracker
    output logic                       o_tracker_alloc_valid,
    output tracker_alloc_t             o_tracker_alloc,
    input  tracker_idx_t               i_tracker_free_index,
    input  logic           [PARTS-1:0] i_tracker_part_ok,

    // Tag pipeline
    input  logic        i_grant,
    output logic        o_issue_valid,
    output issue_op_t   o_issue_op,
    input  logic        i_wdata_rd_en,
    input  table_idx_t  i_wdata_rd_entry,
    output write_line_t o_wdata,
    input  logic        i_result_valid,
    input  t3_result_t  i_result,

    // Writes without a final outcome, for the maintenance start
    output logic [TABLE_ENTRIES-1:0] o_write_entries,
    output logic                     o_aw_parked,

    // Wake events and allocation flags
    input logic [      MSHRS-1:0] i_mshr_freed,
    input logic [      PARTS-1:0] i_mshr_demand_ok,
    input logic [WBB_ENTRIES-1:0] i_wbb_wake,
    input logic [WBB_ENTRIES-1:0] i_wbb_freed,
    input logic [      PARTS-1:0] i_wbb_part_ok,
    input logic [ FILL_SLOTS-1:0] i_fill_freed,
    input logic [      BANKS-1:0] i_bank_freed
);

  localparam int unsigned ENTRIES = TABLE_ENTRIES;
  localparam int unsigned LINE_W = $bits(write_line_t);

  // Acceptance
  upstream_req_t                                 ar_req;
  upstream_req_t                                 aw_req;
  logic                                          ar_parked;
  logic                                          aw_parked;
  line_addr_t                                    ar_parked_line;
  line_addr_t                                    aw_parked_line;
  line_addr_t                                    ar_port_line;
  line_addr_t                                    aw_port_line;
  part_t                                         ar_parked_part;
  part_t                                         aw_parked_part;
  part_t                                         ar_port_part;
  part_t                                         aw_port_part;
  logic                                          take_ar;
  logic                                          take_aw;
  logic                                          alloc_ar;
  logic                                          alloc_aw;
  logic          [       PARTS-1:0]              may_take;
  table_idx_t                                    free_index;

  // Write queue and data RAM
  logic                                          accepting;
  logic                                          aw_error;
  logic                                          queue_room;
  logic                                          wdata_valid;
  table_idx_t                                    wdata_entry;
  logic          [      LINE_W-1:0]              wdata_line;
  logic          [      LINE_W-1:0]              wdata_read;

  // Table state seen by issue and the waits
  logic          [     ENTRIES-1:0]              valid;
  logic          [     ENTRIES-1:0]              alloc;
  logic          [     ENTRIES-1:0]              eligible;
  logic          [     ENTRIES-1:0][  PARTS-1:0] part_eligible;
  logic          [     ENTRIES-1:0][  PARTS-1:0] part_onehot;
  logic          [     ENTRIES-1:0][ENTRIES-1:0] older;
  logic          [     ENTRIES-1:0][  PARTS-1:0] entry_part;
  logic          [     ENTRIES-1:0][ENTRIES-1:0] entry_older_same;
  issue_op_t     [     ENTRIES-1:0]              entry_op;
  logic                                          stage_eligible;
  logic          [     ENTRIES-1:0]              stage_onehot;
  logic          [       PARTS-1:0]              stage_part;
  logic          [     ENTRIES-1:0]              stage_older_same;
  issue_op_t                                     stage_op;
  logic                                          issue;
  logic          [     ENTRIES-1:0]              pick;

  // Replay waits
  logic                                          replay;
  table_idx_t                                    replay_entry;
  wait_kind_e                                    replay_kind;
  logic          [WAIT_INDEX_W-1:0]              replay_index;
  logic          [     ENTRIES-1:0]              awake;
  logic          [     ENTRIES-1:0]              asleep;

  crl_ingress_accept u_accept (
      .i_clk                (i_clk),
      .i_rst_n              (i_rst_n),
      .i_init_done          (i_init_done),
      .i_s_arvalid          (i_s_arvalid),
      .o_s_arready          (o_s_arready),
      .i_s_arid             (i_s_arid),
      .i_s_araddr           (i_s_araddr),
      .i_s_arlen            (i_s_arlen),
      .i_s_aruser           (i_s_aruser),
      .i_s_awvalid          (i_s_awvalid),
      .o_s_awready          (o_s_awready),
      .i_s_awid             (i_s_awid),
      .i_s_awaddr           (i_s_awaddr),
      .i_s_awlen            (i_s_awlen),
      .i_s_awuser           (i_s_awuser),
      .i_may_take           (may_take),
      .i_tracker_part_ok    (i_tracker_part_ok),
      .i_queue_room         (queue_room),
      .o_ar_req             (ar_req),
      .o_aw_req             (aw_req),
      .o_ar_parked          (ar_parked),
      .o_aw_parked          (aw_parked),
      .o_ar_parked_line     (ar_parked_line),
      .o_aw_parked_line     (aw_parked_line),
      .o_ar_port_line       (ar_port_line),
      .o_aw_port_line       (aw_port_line),
      .o_ar_parked_part     (ar_parked_part),
      .o_aw_parked_part     (aw_parked_part),
      .o_ar_port_part       (ar_port_part),
      .o_aw_port_part       (aw_port_part),
      .o_take_ar            (take_ar),
      .o_take_aw            (take_aw),
      .o_alloc_ar           (alloc_ar),
      .o_alloc_aw           (alloc_aw),
      .o_tracker_alloc_valid(o_tracker_alloc_valid),
      .o_tracker_alloc      (o_tracker_alloc)
  );

  crl_ingress_table #(
      .ENTRIES(ENTRIES)
  ) u_table (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_ar_req            (ar_req),
      .i_aw_req            (aw_req),
      .i_ar_parked         (ar_parked),
      .i_aw_parked         (aw_parked),
      .i_ar_parked_line    (ar_parked_line),
      .i_aw_parked_line    (aw_parked_line),
      .i_ar_port_line      (ar_port_line),
      .i_aw_port_line      (aw_port_line),
      .i_ar_parked_part    (ar_parked_part),
      .i_aw_parked_part    (aw_parked_part),
      .i_ar_port_part      (ar_port_part),
      .i_aw_port_part      (aw_port_part),
      .i_take_ar           (take_ar),
      .i_take_aw           (take_aw),
      .i_alloc_ar          (alloc_ar),
      .i_alloc_aw          (alloc_aw),
      .i_tracker_free_index(i_tracker_free_index),
      .o_may_take          (may_take),
      .o_free_index        (free_index),
      .i_wdata_valid       (wdata_valid),
      .i_wdata_entry       (wdata_entry),
      .i_wdata_strb        (i_s_wstrb),
      .o_eligible          (eligible),
      .o_part_eligible     (part_eligible),
      .o_part_onehot       (part_onehot),
      .o_older             (older),
      .o_entry_part        (entry_part),
      .o_entry_older_same  (entry_older_same),
      .o_entry_op          (entry_op),
      .o_stage_eligible    (stage_eligible),
      .o_stage_onehot      (stage_onehot),
      .o_stage_part        (stage_part),
      .o_stage_older_same  (stage_older_same),
      .o_stage_op          (stage_op),
      .i_issue             (issue),
      .i_pick              (pick),
      .o_valid             (valid),
      .o_alloc             (alloc),
      .o_replay            (replay),
      .o_replay_entry      (replay_entry),
      .o_replay_kind       (replay_kind),
      .o_replay_index      (replay_index),
      .i_awake             (awake),
      .i_asleep            (asleep),
      .i_result_valid      (i_result_valid),
      .i_result            (i_result),
      .i_wdata_rd_en       (i_wdata_rd_en),
      .i_wdata_rd_entry    (i_wdata_rd_entry),
      .o_write_entries     (o_write_entries)
  );

  assign o_aw_parked = aw_parked;

  crl_ingress_issue #(
      .ENTRIES(ENTRIES)
  ) u_issue (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_weight          (i_config.weight),
      .i_eligible        (eligible),
      .i_part_eligible   (part_eligible),
      .i_part_onehot     (entry_part),
      .i_older_same      (entry_older_same),
      .i_op              (entry_op),
      .i_stage_eligible  (stage_eligible),
      .i_stage_onehot    (stage_onehot),
      .i_stage_part      (stage_part),
      .i_stage_older_same(stage_older_same),
      .i_stage_op        (stage_op),
      .i_grant           (i_grant),
      .o_issue           (issue),
      .o_pick            (pick),
      .o_issue_valid     (o_issue_valid),
      .o_issue_op        (o_issue_op)
  );

  crl_ingress_wait #(
      .ENTRIES(ENTRIES),
      .MSHRS  (MSHRS)
  ) u_wait (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_valid         (valid),
      .i_part_onehot   (part_onehot),
      .i_older         (older),
      .i_alloc         (alloc),
      .i_replay        (replay),
      .i_replay_entry  (replay_entry),
      .i_replay_kind   (replay_kind),
      .i_replay_index  (replay_index),
      .i_mshr_freed    (i_mshr_freed),
      .i_mshr_demand_ok(i_mshr_demand_ok),
      .i_wbb_wake      (i_wbb_wake),
      .i_wbb_freed     (i_wbb_freed),
      .i_wbb_part_ok   (i_wbb_part_ok),
      .i_fill_freed    (i_fill_freed),
      .i_bank_freed    (i_bank_freed),
      .o_awake         (awake),
      .o_asleep        (asleep)
  );

  // Write order, W beats and B. A write enters the queue with its table entry, so WREADY
  // stays low for an AW that waits in its skid register.
  assign accepting = i_rst_n && i_init_done;
  assign aw_error  = aw_req.len != '0;

  crl_ingress_write_queue #(
      .DEPTH(ENTRIES)
  ) u_write_queue (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_enable    (accepting),
      .i_push      (take_aw),
      .i_push_id   (aw_req.id),
      .i_push_error(aw_error),
      .i_push_len  (aw_req.len),
      .i_push_entry(free_index),
      .o_room      (queue_room),
      .i_wvalid    (i_s_wvalid),
      .o_wready    (o_s_wready),
      .i_wlast     (i_s_wlast),
      .o_data_valid(wdata_valid),
      .o_data_entry(wdata_entry),
      .o_bvalid    (o_s_bvalid),
      .i_bready    (i_s_bready),
      .o_bid       (o_s_bid),
      .o_bresp     (o_s_bresp)
  );

  // Write data, one line per entry
  assign wdata_line = {i_s_wstrb, i_s_wdata};

  crl_ram_1r1w #(
      .DEPTH(ENTRIES),
      .WIDTH($bits(write_line_t))
  ) u_wdata_ram (
      .i_clk    (i_clk),
      .i_rd_en  (i_wdata_rd_en),
      .i_rd_addr(i_wdata_rd_entry),
      .o_rd_data(wdata_read),
      .i_wr_en  (wdata_valid),
      .i_wr_addr(wdata_entry),
      .i_wr_data(wdata_line),
      .i_wr_mask('1)
  );

  assign o_wdata = write_line_t'(wdata_read);

`ifndef SYNTHESIS
  a_not_ready_in_init :
  assert property (@(posedge i_clk) !i_init_done |-> !o_s_arready && !o_s_awready && !o_s_wready);
  a_no_handshake_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_s_arready && !o_s_awready && !o_s_wready);
`endif

endmodule
