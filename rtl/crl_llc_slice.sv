// Corrie-LLC slice top: ingress, tag pipeline, MSHR file, data banks, WBB, responses, registers and
// the maintenance engine
module crl_llc_slice
  import crl_pkg::*;
#(
    parameter int unsigned SETS = 2048,
    parameter int unsigned MSHRS = 48,
    parameter bit PREDICTOR_EN = 1'b1,
    parameter bit JOIN_EN = 1'b1,
    parameter bit FEEDBACK_EN = 1'b1
) (
    input logic i_clk,
    input logic i_rst_n,

    // Upstream write address
    input  logic                i_s_awvalid,
    output logic                o_s_awready,
    input  logic [AXI_ID_W-1:0] i_s_awid,
    input  logic [  ADDR_W-1:0] i_s_awaddr,
    input  logic [   LEN_W-1:0] i_s_awlen,
    input  logic [         2:0] i_s_awsize,
    input  logic [         1:0] i_s_awburst,
    input  logic                i_s_awlock,
    input  logic [         3:0] i_s_awcache,
    input  logic [         2:0] i_s_awprot,
    input  logic [         3:0] i_s_awqos,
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
    input  logic [         2:0] i_s_arsize,
    input  logic [         1:0] i_s_arburst,
    input  logic                i_s_arlock,
    input  logic [         3:0] i_s_arcache,
    input  logic [         2:0] i_s_arprot,
    input  logic [         3:0] i_s_arqos,
    input  logic [  USER_W-1:0] i_s_aruser,

    // Upstream read data
    output logic                o_s_rvalid,
    input  logic                i_s_rready,
    output logic [AXI_ID_W-1:0] o_s_rid,
    output logic [  DATA_W-1:0] o_s_rdata,
    output logic [         1:0] o_s_rresp,
    output logic                o_s_rlast,

    // Downstream write address
    output logic                 o_m_awvalid,
    input  logic                 i_m_awready,
    output logic  [MEM_ID_W-1:0] o_m_awid,
    output logic  [  ADDR_W-1:0] o_m_awaddr,
    output logic  [   LEN_W-1:0] o_m_awlen,
    output logic  [         2:0] o_m_awsize,
    output logic  [         1:0] o_m_awburst,
    output logic                 o_m_awlock,
    output logic  [         3:0] o_m_awcache,
    output logic  [         2:0] o_m_awprot,
    output logic  [         3:0] o_m_awqos,
    output part_t                o_m_awuser,

    // Downstream write data
    output logic              o_m_wvalid,
    input  logic              i_m_wready,
    output logic [DATA_W-1:0] o_m_wdata,
    output logic [STRB_W-1:0] o_m_wstrb,
    output logic              o_m_wlast,

    // Downstream write response
    input  logic                i_m_bvalid,
    output logic                o_m_bready,
    input  logic [MEM_ID_W-1:0] i_m_bid,
    input  logic [         1:0] i_m_bresp,

    // Downstream read address
    output logic                 o_m_arvalid,
    input  logic                 i_m_arready,
    output logic  [MEM_ID_W-1:0] o_m_arid,
    output logic  [  ADDR_W-1:0] o_m_araddr,
    output logic  [   LEN_W-1:0] o_m_arlen,
    output logic  [         2:0] o_m_arsize,
    output logic  [         1:0] o_m_arburst,
    output logic                 o_m_arlock,
    output logic  [         3:0] o_m_arcache,
    output logic  [         2:0] o_m_arprot,
    output logic  [         3:0] o_m_arqos,
    output part_t                o_m_aruser,

    // Downstream read data
    input  logic                i_m_rvalid,
    output logic                o_m_rready,
    input  logic [MEM_ID_W-1:0] i_m_rid,
    input  logic [  DATA_W-1:0] i_m_rdata,
    input  logic [         1:0] i_m_rresp,
    input  logic                i_m_rlast,

    // Registers
    input  logic                  i_apb_psel,
    input  logic                  i_apb_penable,
    input  logic                  i_apb_pwrite,
    input  logic [APB_ADDR_W-1:0] i_apb_paddr,
    input  logic [APB_DATA_W-1:0] i_apb_pwdata,
    input  logic [           3:0] i_apb_pstrb,
    input  logic [           2:0] i_apb_pprot,
    output logic                  o_apb_pready,
    output logic [APB_DATA_W-1:0] o_apb_prdata,
    output logic                  o_apb_pslverr,

    // Prefetch throttle sideband
    output logic                     o_throttle_valid,
    output logic [CORES*LEVEL_W-1:0] o_throttle_level,

    output logic o_irq
);

  // Configuration and init walk
  config_t                              config_q;
  logic                                 init_done;

  // Ingress and tag pipeline
  logic                                 grant;
  logic                                 issue_valid;
  issue_op_t                            issue_op;
  logic                                 wdata_rd_en;
  table_idx_t                           wdata_rd_entry;
  write_line_t                          wdata;
  logic                                 result_valid;
  t3_result_t                           result;

  // Read tracker
  logic                                 tracker_alloc_valid;
  tracker_alloc_t                       tracker_alloc;
  tracker_idx_t                         tracker_free_index;
  logic             [        PARTS-1:0] tracker_part_ok;
  logic                                 prefetch_ack_valid;
  tracker_idx_t                         prefetch_ack_tracker;

  // MSHR file
  logic                                 mshr_cmd_valid;
  mshr_cmd_t                            mshr_cmd;
  mshr_status_t                         mshr_status          [      MSHRS];
  logic                                 mshr_free_any;
  mshr_idx_t                            mshr_free_index;
  logic             [        PARTS-1:0] mshr_demand_ok;
  logic             [        PARTS-1:0] mshr_prefetch_ok;
  logic             [        MSHRS-1:0] mshr_freed;
  fill_status_t                         fill_status          [ FILL_SLOTS];
  logic             [   FILL_SLOTS-1:0] fill_freed;
  logic                                 inval_valid;
  invalidate_req_t                      inval;
  logic                                 inval_ready;
  logic                                 inval_done_valid;
  fill_idx_t                            inval_done_slot;
  logic                                 fill_error_valid;
  line_addr_t                           fill_error_line;

  // Data banks
  logic                                 bank_req_valid;
  bank_req_t                            bank_req;
  logic             [        BANKS-1:0] bank_space;
  logic             [        BANKS-1:0] bank_freed;
  logic             [        BANKS-1:0] marker_valid;
  mshr_idx_t                            marker_mshr          [      BANKS];
  logic             [   FILL_SLOTS-1:0] fill_wr_valid;
  fill_write_t                          fill_wr              [ FILL_SLOTS];
  logic             [   FILL_SLOTS-1:0] fill_wr_ready;
  logic                                 victim_valid;
  victim_data_t                         victim;
  logic                                 victim_ready;

  // WBB
  logic                                 wbb_cmd_valid;
  wbb_cmd_t                             wbb_cmd;
  wbb_status_t                          wbb_status           [WBB_ENTRIES];
  logic                                 wbb_free_any;
  wbb_idx_t                             wbb_free_index;
  logic             [        PARTS-1:0] wbb_part_ok;
  logic             [  WBB_ENTRIES-1:0] wbb_wake;
  logic             [  WBB_ENTRIES-1:0] wbb_freed;
  logic                                 write_through_valid;
  write_through_t                       write_through;
  logic                                 write_through_ready;
  logic                                 write_error_valid;
  line_addr_t                           write_error_line;

  // Read data into the responses
  logic                                 bank_rdata_valid;
  read_data_t                           bank_rdata;
  logic                                 bank_rdata_ready;
  tracker_idx_t                         bank_rdata_trackers  [      BANKS];
  logic             [        BANKS-1:0] bank_rdata_picked;
  logic                                 fill_rdata_valid;
  read_data_t                           fill_rdata;
  logic                                 fill_rdata_ready;
  logic                                 wbb_rdata_valid;
  read_data_t                           wbb_rdata;
  logic                                 wbb_rdata_ready;

  // Statistics
  stat_event_t                          stat;
  occupancy_t                           occupancy            [      PARTS];
  logic                                 replay_event;

  // Prefetch feedback
  logic                                 feedback_valid;
  feedback_event_t                      feedback_event;
  feedback_config_t                     feedback_config;
  feedback_status_t                     feedback_status      [      CORES];

  // Maintenance
  logic                                 maint_start;
  maint_kind_e                          maint_kind;
  maint_scope_e                         maint_scope;
  set_t                                 maint_set;
  way_t                                 maint_way;
  part_t                                maint_part;
  logic                                 maint_busy;
  logic                                 maint_complete;
  logic             [TABLE_ENTRIES-1:0] write_entries;
  logic                                 aw_parked;
  logic                                 maint_valid;
  maint_op_t                            maint_op;
  logic                                 maint_keep_wbb;
  logic                                 maint_grant;
  logic                                 maint_done_valid;
  way_mask_t                            maint_remaining;
  maint_report_t                        maint_report;
  tag_write_t                           tag_write;
  walk_wbb_t                            walk_wbb;
  walk_claim_t                          walk_claim;

  crl_ingress #(
      .MSHRS(MSHRS)
  ) u_ingress (
      .i_clk                (i_clk),
      .i_rst_n              (i_rst_n),
      .i_init_done          (init_done),
      .i_config             (config_q),
      .i_s_awvalid          (i_s_awvalid),
      .o_s_awready          (o_s_awready),
      .i_s_awid             (i_s_awid),
      .i_s_awaddr           (i_s_awaddr),
      .i_s_awlen            (i_s_awlen),
      .i_s_awuser           (i_s_awuser),
      .i_s_wvalid           (i_s_wvalid),
      .o_s_wready           (o_s_wready),
      .i_s_wdata            (i_s_wdata),
      .i_s_wstrb            (i_s_wstrb),
      .i_s_wlast            (i_s_wlast),
      .o_s_bvalid           (o_s_bvalid),
      .i_s_bready           (i_s_bready),
      .o_s_bid              (o_s_bid),
      .o_s_bresp            (o_s_bresp),
      .i_s_arvalid          (i_s_arvalid),
      .o_s_arready          (o_s_arready),
      .i_s_arid             (i_s_arid),
      .i_s_araddr           (i_s_araddr),
      .i_s_arlen            (i_s_arlen),
      .i_s_aruser           (i_s_aruser),
      .o_tracker_alloc_valid(tracker_alloc_valid),
      .o_tracker_alloc      (tracker_alloc),
      .i_tracker_free_index (tracker_free_index),
      .i_tracker_part_ok    (tracker_part_ok),
      .i_grant              (grant),
      .o_issue_valid        (issue_valid),
      .o_issue_op           (issue_op),
      .i_wdata_rd_en        (wdata_rd_en),
      .i_wdata_rd_entry     (wdata_rd_entry),
      .o_wdata              (wdata),
      .i_result_valid       (result_valid),
      .i_result             (result),
      .o_write_entries      (write_entries),
      .o_aw_parked          (aw_parked),
      .i_mshr_freed         (mshr_freed),
      .i_mshr_demand_ok     (mshr_demand_ok),
      .i_wbb_wake           (wbb_wake),
      .i_wbb_freed          (wbb_freed),
      .i_wbb_part_ok        (wbb_part_ok),
      .i_fill_freed         (fill_freed),
      .i_bank_freed         (bank_freed)
  );

  crl_tag_pipe #(
      .SETS        (SETS),
      .MSHRS       (MSHRS),
      .PREDICTOR_EN(PREDICTOR_EN),
      .JOIN_EN     (JOIN_EN),
      .FEEDBACK_EN (FEEDBACK_EN)
  ) u_tag_pipe (
      .i_clk                 (i_clk),
      .i_rst_n               (i_rst_n),
      .i_config              (config_q),
      .o_init_done           (init_done),
      .o_grant               (grant),
      .i_issue_valid         (issue_valid),
      .i_issue_op            (issue_op),
      .o_wdata_rd_en         (wdata_rd_en),
      .o_wdata_rd_entry      (wdata_rd_entry),
      .i_wdata               (wdata),
      .o_result_valid        (result_valid),
      .o_result              (result),
      .o_prefetch_ack_valid  (prefetch_ack_valid),
      .o_prefetch_ack_tracker(prefetch_ack_tracker),
      .i_mshr_status         (mshr_status),
      .i_mshr_free_any       (mshr_free_any),
      .i_mshr_free_index     (mshr_free_index),
      .i_mshr_demand_ok      (mshr_demand_ok),
      .i_mshr_prefetch_ok    (mshr_prefetch_ok),
      .o_mshr_cmd_valid      (mshr_cmd_valid),
      .o_mshr_cmd            (mshr_cmd),
      .i_fill_status         (fill_status),
      .i_inval_valid         (inval_valid),
      .i_inval               (inval),
      .o_inval_ready         (inval_ready),
      .o_inval_done_valid    (inval_done_valid),
      .o_inval_done_slot     (inval_done_slot),
      .i_maint_valid         (maint_valid),
      .i_maint_op            (maint_op),
      .o_maint_grant         (maint_grant),
      .o_maint_done_valid    (maint_done_valid),
      .o_maint_remaining     (maint_remaining),
      .i_maint_keep_wbb      (maint_keep_wbb),
      .o_maint_report        (maint_report),
      .o_tag_write           (tag_write),
      .o_bank_req_valid      (bank_req_valid),
      .o_bank_req            (bank_req),
      .i_bank_space          (bank_space),
      .i_wbb_status          (wbb_status),
      .i_wbb_free_any        (wbb_free_any),
      .i_wbb_free_index      (wbb_free_index),
      .i_wbb_part_ok         (wbb_part_ok),
      .o_wbb_cmd_valid       (wbb_cmd_valid),
      .o_wbb_cmd             (wbb_cmd),
      .i_walk_wbb            (walk_wbb),
      .o_walk_claim          (walk_claim),
      .o_stat                (stat),
      .o_occupancy           (occupancy),
      .o_replay_event        (replay_event),
      .o_feedback_valid      (feedback_valid),
      .o_feedback            (feedback_event)
  );

  crl_mshr_file #(
      .SETS (SETS),
      .MSHRS(MSHRS)
  ) u_mshr_file (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_init_done       (init_done),
      .i_config          (config_q),
      .i_cmd_valid       (mshr_cmd_valid),
      .i_cmd             (mshr_cmd),
      .o_status          (mshr_status),
      .o_free_any        (mshr_free_any),
      .o_free_index      (mshr_free_index),
      .o_demand_ok       (mshr_demand_ok),
      .o_prefetch_ok     (mshr_prefetch_ok),
      .o_freed           (mshr_freed),
      .o_fill_status     (fill_status),
      .o_fill_freed      (fill_freed),
      .o_m_arvalid       (o_m_arvalid),
      .i_m_arready       (i_m_arready),
      .o_m_arid          (o_m_arid),
      .o_m_araddr        (o_m_araddr),
      .o_m_aruser        (o_m_aruser),
      .i_m_rvalid        (i_m_rvalid),
      .o_m_rready        (o_m_rready),
      .i_m_rid           (i_m_rid),
      .i_m_rdata         (i_m_rdata),
      .i_m_rresp         (i_m_rresp),
      .i_m_rlast         (i_m_rlast),
      .i_marker_valid    (marker_valid),
      .i_marker_mshr     (marker_mshr),
      .o_fill_wr_valid   (fill_wr_valid),
      .o_fill_wr         (fill_wr),
      .i_fill_wr_ready   (fill_wr_ready),
      .o_rdata_valid     (fill_rdata_valid),
      .o_rdata           (fill_rdata),
      .i_rdata_ready     (fill_rdata_ready),
      .o_wt_valid        (write_through_valid),
      .o_wt              (write_through),
      .i_wt_ready        (write_through_ready),
      .o_inval_valid     (inval_valid),
      .o_inval           (inval),
      .i_inval_ready     (inval_ready),
      .i_inval_done_valid(inval_done_valid),
      .i_inval_done_slot (inval_done_slot),
      .o_fill_error_valid(fill_error_valid),
      .o_fill_error_line (fill_error_line)
  );

  crl_data_banks #(
      .SETS(SETS)
  ) u_data_banks (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_req_valid    (bank_req_valid),
      .i_req          (bank_req),
      .o_space        (bank_space),
      .o_freed        (bank_freed),
      .i_fill_wr_valid(fill_wr_valid),
      .i_fill_wr      (fill_wr),
      .o_fill_wr_ready(fill_wr_ready),
      .o_marker_valid (marker_valid),
      .o_marker_mshr  (marker_mshr),
      .o_victim_valid (victim_valid),
      .o_victim       (victim),
      .i_victim_ready (victim_ready),
      .o_rdata_valid  (bank_rdata_valid),
      .o_rdata        (bank_rdata),
      .i_rdata_ready  (bank_rdata_ready),
      .o_rdata_tracker(bank_rdata_trackers),
      .o_rdata_picked (bank_rdata_picked)
  );

  crl_wbb u_wbb (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_init_done   (init_done),
      .i_cmd_valid   (wbb_cmd_valid),
      .i_cmd         (wbb_cmd),
      .i_cmd_wdata   (wdata),
      .o_status      (wbb_status),
      .o_free_any    (wbb_free_any),
      .o_free_index  (wbb_free_index),
      .o_part_ok     (wbb_part_ok),
      .i_walk_busy   (maint_busy),
      .i_walk_claim  (walk_claim),
      .o_walk_wbb    (walk_wbb),
      .o_wake        (wbb_wake),
      .o_freed       (wbb_freed),
      .i_victim_valid(victim_valid),
      .i_victim      (victim),
      .o_victim_ready(victim_ready),
      .i_wt_valid    (write_through_valid),
      .i_wt          (write_through),
      .o_wt_ready    (write_through_ready),
      .o_rdata_valid (wbb_rdata_valid),
      .o_rdata       (wbb_rdata),
      .i_rdata_ready (wbb_rdata_ready),
      .o_m_awvalid   (o_m_awvalid),
      .i_m_awready   (i_m_awready),
      .o_m_awid      (o_m_awid),
      .o_m_awaddr    (o_m_awaddr),
      .o_m_awuser    (o_m_awuser),
      .o_m_wvalid    (o_m_wvalid),
      .i_m_wready    (i_m_wready),
      .o_m_wdata     (o_m_wdata),
      .o_m_wstrb     (o_m_wstrb),
      .i_m_bvalid    (i_m_bvalid),
      .o_m_bready    (o_m_bready),
      .i_m_bid       (i_m_bid),
      .i_m_bresp     (i_m_bresp),
      .o_werr_valid  (write_error_valid),
      .o_werr_line   (write_error_line)
  );

  crl_responses u_responses (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_alloc_valid       (tracker_alloc_valid),
      .i_alloc             (tracker_alloc),
      .o_free_index        (tracker_free_index),
      .o_part_ok           (tracker_part_ok),
      .i_prefetch_ack_valid(prefetch_ack_valid),
      .i_prefetch_ack      (prefetch_ack_tracker),
      .i_bank_valid        (bank_rdata_valid),
      .i_bank              (bank_rdata),
      .o_bank_ready        (bank_rdata_ready),
      .i_bank_trackers     (bank_rdata_trackers),
      .i_bank_picked       (bank_rdata_picked),
      .i_fill_valid        (fill_rdata_valid),
      .i_fill              (fill_rdata),
      .o_fill_ready        (fill_rdata_ready),
      .i_wbb_valid         (wbb_rdata_valid),
      .i_wbb               (wbb_rdata),
      .o_wbb_ready         (wbb_rdata_ready),
      .o_s_rvalid          (o_s_rvalid),
      .i_s_rready          (i_s_rready),
      .o_s_rid             (o_s_rid),
      .o_s_rdata           (o_s_rdata),
      .o_s_rresp           (o_s_rresp),
      .o_s_rlast           (o_s_rlast)
  );

  crl_regs #(
      .SETS        (SETS),
      .MSHRS       (MSHRS),
      .PREDICTOR_EN(PREDICTOR_EN),
      .JOIN_EN     (JOIN_EN),
      .FEEDBACK_EN (FEEDBACK_EN)
  ) u_regs (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_apb_psel        (i_apb_psel),
      .i_apb_penable     (i_apb_penable),
      .i_apb_pwrite      (i_apb_pwrite),
      .i_apb_paddr       (i_apb_paddr),
      .i_apb_pwdata      (i_apb_pwdata),
      .i_apb_pstrb       (i_apb_pstrb),
      .i_apb_pprot       (i_apb_pprot),
      .o_apb_pready      (o_apb_pready),
      .o_apb_prdata      (o_apb_prdata),
      .o_apb_pslverr     (o_apb_pslverr),
      .o_config          (config_q),
      .i_init_done       (init_done),
      .i_stat            (stat),
      .i_occupancy       (occupancy),
      .i_write_error     (write_error_valid),
      .i_write_error_line(write_error_line),
      .i_fill_error      (fill_error_valid),
      .i_fill_error_line (fill_error_line),
      .o_feedback_config (feedback_config),
      .i_feedback_status (feedback_status),
      .i_replay_event    (replay_event),
      .o_maint_start     (maint_start),
      .o_maint_kind      (maint_kind),
      .o_maint_scope     (maint_scope),
      .o_maint_set       (maint_set),
      .o_maint_way       (maint_way),
      .o_maint_part      (maint_part),
      .i_maint_busy      (maint_busy),
      .i_maint_complete  (maint_complete),
      .i_maint_visit     (maint_grant),
      .o_irq             (o_irq)
  );

  crl_maint #(
      .SETS (SETS),
      .MSHRS(MSHRS)
  ) u_maint (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_start           (maint_start),
      .i_kind            (maint_kind),
      .i_scope           (maint_scope),
      .i_set             (maint_set),
      .i_way             (maint_way),
      .i_part            (maint_part),
      .o_busy            (maint_busy),
      .o_complete        (maint_complete),
      .i_write_entries   (write_entries),
      .i_write_parked    (aw_parked),
      .i_result_valid    (result_valid),
      .i_result          (result),
      .o_maint_valid     (maint_valid),
      .o_maint_op        (maint_op),
      .i_maint_grant     (maint_grant),
      .i_maint_done_valid(maint_done_valid),
      .i_maint_remaining (maint_remaining),
      .i_maint_report    (maint_report),
      .i_tag_write       (tag_write),
      .o_maint_keep_wbb  (maint_keep_wbb),
      .i_mshr_status     (mshr_status),
      .i_fill_status     (fill_status),
      .i_wbb_status      (wbb_status),
      .i_walk_held       (walk_wbb.held)
  );

  crl_feedback #(
      .FEEDBACK_EN(FEEDBACK_EN)
  ) u_feedback (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_config        (feedback_config),
      .i_event_valid   (feedback_valid),
      .i_event         (feedback_event),
      .o_throttle_valid(o_throttle_valid),
      .o_throttle_level(o_throttle_level),
      .o_status        (feedback_status)
  );

  // Fixed downstream attributes: single-beat, full-line, normal non-cacheable bufferable
  assign o_m_awlen   = '0;
  assign o_m_awsize  = 3'd6;
  assign o_m_awburst = 2'b01;
  assign o_m_awlock  = 1'b0;
  assign o_m_awcache = 4'b0011;
  assign o_m_awprot  = 3'b000;
  assign o_m_awqos   = 4'd0;
  assign o_m_wlast   = 1'b1;
  assign o_m_arlen   = '0;
  assign o_m_arsize  = 3'd6;
  assign o_m_arburst = 2'b01;
  assign o_m_arlock  = 1'b0;
  assign o_m_arcache = 4'b0011;
  assign o_m_arprot  = 3'b000;
  assign o_m_arqos   = 4'd0;

endmodule
