// Ingress of the slice. AR and AW take turns at one acceptance slot per cycle, and an
// accepted request waits in the 32-entry request table, with its write data in a RAM beside it,
// until it leaves T3 with a final outcome. In every granted cycle a weighted round-robin picks
// a partition and its oldest eligible entry issues. A request to the line of an older entry
// waits for that entry to finish, and a replayed entry sleeps until the event named by T3.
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
    // The offset bits are unused, every transfer names a whole line
    // verilator lint_off UNUSEDSIGNAL
    input  logic [  ADDR_W-1:0] i_s_awaddr,
    // verilator lint_on UNUSEDSIGNAL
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
    // verilator lint_off UNUSEDSIGNAL
    input  logic [  ADDR_W-1:0] i_s_araddr,
    // verilator lint_on UNUSEDSIGNAL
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
  localparam int unsigned COUNT_W = $clog2(ENTRIES + 1);
  localparam int unsigned WAIT_SLOTS = 2 ** WAIT_INDEX_W;
  localparam int unsigned LINE_W = $bits(write_line_t);

  function automatic logic [ENTRIES-1:0] oldest_of(input logic [ENTRIES-1:0] candidates,
                                                   input logic [ENTRIES-1:0][ENTRIES-1:0] older);
    logic [ENTRIES-1:0] oldest;
    for (int i = 0; i < ENTRIES; i++) begin
      oldest[i] = candidates[i] && ((candidates & older[i]) == '0);
    end
    return oldest;
  endfunction

  function automatic table_idx_t index_of(input logic [ENTRIES-1:0] onehot);
    table_idx_t index;
    index = '0;
    for (int i = 0; i < ENTRIES; i++) begin
      if (onehot[i]) begin
        index |= table_idx_t'(i);
      end
    end
    return index;
  endfunction

  // Request table
  logic       [     ENTRIES-1:0]              valid_r;
  logic       [     ENTRIES-1:0]              valid_nxt;
  logic       [     ENTRIES-1:0]              valid_kept;
  logic       [     ENTRIES-1:0]              data_r;
  logic       [     ENTRIES-1:0]              data_nxt;
  logic       [     ENTRIES-1:0]              data_kept;
  logic       [     ENTRIES-1:0]              tail_r;
  logic       [     ENTRIES-1:0]              tail_nxt;
  logic       [     ENTRIES-1:0]              tail_kept;
  logic       [     ENTRIES-1:0]              in_pipe_r;
  logic       [     ENTRIES-1:0]              in_pipe_nxt;
  logic       [     ENTRIES-1:0]              in_pipe_kept;
  logic       [     ENTRIES-1:0]              dep_valid_r;
  logic       [     ENTRIES-1:0]              dep_valid_nxt;
  logic       [     ENTRIES-1:0]              dep_valid_kept;
  table_idx_t                                 dep_index_r        [ENTRIES];
  table_idx_t                                 dep_index_nxt      [ENTRIES];
  wait_kind_e                                 wait_kind_r        [ENTRIES];
  wait_kind_e                                 wait_kind_nxt      [ENTRIES];
  wait_kind_e                                 wait_kind_kept     [ENTRIES];
  logic       [WAIT_INDEX_W-1:0]              wait_index_r       [ENTRIES];
  logic       [WAIT_INDEX_W-1:0]              wait_index_nxt     [ENTRIES];
  issue_op_t                                  op_r               [ENTRIES];
  issue_op_t                                  op_nxt             [ENTRIES];
  logic       [     ENTRIES-1:0][  PARTS-1:0] part_onehot_r;
  logic       [     ENTRIES-1:0][  PARTS-1:0] part_onehot_nxt;

  // Age matrices, bit [i][j] set when entry j is older than entry i, the second one only
  // for entries of the same partition
  logic       [     ENTRIES-1:0][ENTRIES-1:0] older_r;
  logic       [     ENTRIES-1:0][ENTRIES-1:0] older_nxt;
  logic       [     ENTRIES-1:0][ENTRIES-1:0] older_same_r;
  logic       [     ENTRIES-1:0][ENTRIES-1:0] older_same_nxt;
  logic       [     ENTRIES-1:0]              ar_same_part;
  logic       [     ENTRIES-1:0]              aw_same_part;

  // Occupancy
  logic       [     COUNT_W-1:0]              part_count_r       [  PARTS];
  logic       [     COUNT_W-1:0]              part_count_nxt     [  PARTS];
  logic       [     COUNT_W-1:0]              spare_r;
  logic       [     COUNT_W-1:0]              spare_nxt;
  logic       [       PARTS-1:0]              part_empty;
  logic       [       PARTS-1:0]              part_single;
  logic                                       spare_used;
  logic                                       ar_spare_used;
  logic                                       aw_spare_used;
  logic                                       ar_finish_part;
  logic                                       aw_finish_part;
  logic                                       spare_freed;
  logic       [       PARTS-1:0]              alloc_part;
  logic       [       PARTS-1:0]              finish_part;
  logic       [       PARTS-1:0]              may_take;
  logic       [       PARTS-1:0]              ar_part_ok;

  // Acceptance
  // A read has no stash flag and a write no prefetch flag
  // verilator lint_off UNUSEDSIGNAL
  axi_user_t                                  ar_user;
  axi_user_t                                  aw_user;
  // verilator lint_on UNUSEDSIGNAL
  logic                                       accepting;
  logic                                       ar_error;
  logic                                       aw_error;
  logic                                       ar_can;
  logic                                       aw_can;
  logic                                       ar_want;
  logic                                       aw_want;
  logic                                       take_ar;
  logic                                       take_aw;
  logic                                       read_first_r;
  logic                                       read_first_nxt;
  logic                                       alloc;
  logic                                       alloc_ar;
  logic                                       alloc_aw;
  logic       [     ENTRIES-1:0]              free_onehot;
  table_idx_t                                 free_index;
  issue_op_t                                  new_op;
  issue_op_t                                  ar_op;
  issue_op_t                                  aw_op;
  logic       [       PARTS-1:0]              ar_part_onehot;
  logic       [       PARTS-1:0]              aw_part_onehot;
  logic       [       PARTS-1:0]              new_part_onehot;
  logic       [     ENTRIES-1:0]              ar_line_match;
  logic       [     ENTRIES-1:0]              aw_line_match;
  logic       [     ENTRIES-1:0]              ar_line_hit;
  logic       [     ENTRIES-1:0]              aw_line_hit;
  logic                                       ar_line_any;
  logic                                       aw_line_any;
  logic                                       dep_hit;
  table_idx_t                                 dep_index_new;

  // Write queue and data RAM
  logic                                       queue_room;
  logic                                       wdata_valid;
  table_idx_t                                 wdata_entry;
  logic       [      LINE_W-1:0]              wdata_line;
  logic       [      LINE_W-1:0]              wdata_read;

  // Issue
  logic       [     ENTRIES-1:0]              issuable_r;
  logic       [     ENTRIES-1:0]              issuable_nxt;
  logic       [     ENTRIES-1:0]              issuable_kept;
  logic       [     ENTRIES-1:0]              eligible;
  logic       [       PARTS-1:0][ENTRIES-1:0] part_members;
  logic       [       PARTS-1:0]              part_request;
  logic       [       PARTS-1:0]              part_grant;
  logic       [     ENTRIES-1:0]              part_oldest;
  logic       [     ENTRIES-1:0]              issue_pick;
  logic                                       issue;
  issue_op_t                                  issue_op;
  logic                                       issue_valid_r;
  issue_op_t                                  issue_op_r;

  // Registered T3 result and wake events
  logic                                       result_valid_r;
  t3_result_t                                 result_r;
  logic       [  WAIT_SLOTS-1:0]              mshr_freed_r;
  logic       [ WBB_ENTRIES-1:0]              wbb_wake_r;
  logic       [ WBB_ENTRIES-1:0]              wbb_freed_r;
  logic       [  FILL_SLOTS-1:0]              fill_freed_r;
  logic       [       BANKS-1:0]              bank_freed_r;
  logic                                       finish;
  logic                                       replay;
  logic       [     ENTRIES-1:0]              finish_onehot;

  // Wake
  wait_kind_e                                 kind_now           [ENTRIES];
  logic       [WAIT_INDEX_W-1:0]              index_now          [ENTRIES];
  logic       [     ENTRIES-1:0]              mshr_waiting;
  logic       [     ENTRIES-1:0]              wbb_waiting;
  logic       [     ENTRIES-1:0]              mshr_allowed;
  logic       [     ENTRIES-1:0]              wbb_allowed;
  logic       [     ENTRIES-1:0]              mshr_capacity_wake;
  logic       [     ENTRIES-1:0]              wbb_capacity_wake;
  logic       [     ENTRIES-1:0]              woken;

  // Table room per partition. The spare count is the number of free entries beyond one for
  // every empty partition, kept as a register so that no count sits in front of the ready path.
  always_comb begin
    for (int p = 0; p < PARTS; p++) begin
      part_empty[p]  = part_count_r[p] == '0;
      part_single[p] = part_count_r[p] == COUNT_W'(1);
    end
  end

  assign may_take = part_empty | {PARTS{spare_r != '0}};
  assign ar_part_ok = i_tracker_part_ok & may_take;

  // Acceptance slot
  assign ar_user = axi_user_t'(i_s_aruser);
  assign aw_user = axi_user_t'(i_s_awuser);
  assign accepting = i_rst_n && i_init_done;
  assign ar_error = i_s_arlen != '0;
  assign aw_error = i_s_awlen != '0;

  assign ar_can = accepting && (ar_error ? i_tracker_part_ok[ar_user.part] : ar_part_ok[ar_user.part]);
  assign aw_can = accepting && queue_room && (aw_error || may_take[aw_user.part]);
  assign ar_want = i_s_arvalid && ar_can;
  assign aw_want = i_s_awvalid && aw_can;
  assign take_ar = ar_want && (!aw_want || read_first_r);
  assign take_aw = aw_want && (!ar_want || !read_first_r);

  // Ready follows the partition of the presented request and the other channel's valid, so it
  // stays combinational from the address channel inputs. Only a 16:1 mux of registered flags
  // and the slot choice lie on that path.
  assign o_s_arready = ar_can && !take_aw;
  assign o_s_awready = aw_can && !take_ar;

  always_comb begin
    read_first_nxt = read_first_r;
    if (take_ar) begin
      read_first_nxt = 1'b0;
    end else if (take_aw) begin
      read_first_nxt = 1'b1;
    end
  end

  // Read tracker entry, also for error bursts
  assign o_tracker_alloc_valid = take_ar;
  assign o_tracker_alloc = '{id: i_s_arid, part: ar_user.part, error: ar_error, len: i_s_arlen};

  // New table entry
  assign alloc_ar = take_ar && !ar_error;
  assign alloc_aw = take_aw && !aw_error;
  assign alloc = alloc_ar || alloc_aw;

  // Lowest free entry
  always_comb begin
    for (int i = 0; i < ENTRIES; i++) begin
      free_onehot[i] = !valid_r[i] && ((~valid_r & ((ENTRIES'(1) << i) - ENTRIES'(1))) == '0);
    end
  end

  assign free_index = index_of(free_onehot);
  assign ar_part_onehot = PARTS'(1) << ar_user.part;
  assign aw_part_onehot = PARTS'(1) << aw_user.part;
  assign new_part_onehot = take_ar ? ar_part_onehot : aw_part_onehot;

  // Both channels' fields are built apart, so the slot choice only steers the last mux
  always_comb begin
    ar_op = '0;
    ar_op.entry = free_index;
    ar_op.part = ar_user.part;
    ar_op.kind = ar_user.prefetch ? REQ_PREFETCH : REQ_READ;
    ar_op.join_build = ar_user.join_build;
    ar_op.line = i_s_araddr[ADDR_W-1:OFFSET_W];
    ar_op.core = ar_user.core;
    ar_op.signature = ar_user.signature;
    ar_op.tracker = i_tracker_free_index;

    aw_op = '0;
    aw_op.entry = free_index;
    aw_op.part = aw_user.part;
    aw_op.kind = REQ_WRITE;
    aw_op.stash = aw_user.stash;
    aw_op.join_build = aw_user.join_build;
    aw_op.line = i_s_awaddr[ADDR_W-1:OFFSET_W];
    aw_op.core = aw_user.core;
    aw_op.signature = aw_user.signature;

    new_op = take_ar ? ar_op : aw_op;
  end

  // Same-line hazard. Only the youngest entry of a line has its tail bit set, so at most one
  // entry matches. An entry that finishes in this cycle is left out, because its dependents
  // are released now and a new dependent would never be. Both address channels are compared,
  // so that the slot choice comes in only at the end.
  always_comb begin
    for (int i = 0; i < ENTRIES; i++) begin
      ar_line_match[i] = op_r[i].line == i_s_araddr[ADDR_W-1:OFFSET_W];
      aw_line_match[i] = op_r[i].line == i_s_awaddr[ADDR_W-1:OFFSET_W];
    end
    ar_line_hit = valid_r & tail_r & ~finish_onehot & ar_line_match;
    aw_line_hit = valid_r & tail_r & ~finish_onehot & aw_line_match;
    ar_line_any = ar_line_hit != '0;
    aw_line_any = aw_line_hit != '0;
  end

  assign dep_hit = take_ar ? ar_line_any : aw_line_any;
  assign dep_index_new = take_ar ? index_of(ar_line_hit) : index_of(aw_line_hit);

  // Write order, W beats and B
  crl_ingress_write_queue #(
      .DEPTH(ENTRIES)
  ) u_write_queue (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_enable    (accepting),
      .i_push      (take_aw),
      .i_push_id   (i_s_awid),
      .i_push_error(aw_error),
      .i_push_len  (i_s_awlen),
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

  // Eligibility and issue
  // Everything but the in-pipe bit is registered as one flag, to keep the start of the issue
  // path off the fan-out of the entry state
  always_comb begin
    for (int i = 0; i < ENTRIES; i++) begin
      issuable_kept[i] = valid_kept[i] && data_kept[i] && !dep_valid_kept[i] &&
          (wait_kind_kept[i] == WAIT_NONE);
      issuable_nxt[i] = free_onehot[i] ? alloc_ar && !ar_line_any : issuable_kept[i];
      eligible[i] = issuable_r[i] && !in_pipe_r[i];
    end
  end

  // Eligible entries of each partition, through the one-hot partition copy
  always_comb begin
    for (int p = 0; p < PARTS; p++) begin
      for (int i = 0; i < ENTRIES; i++) begin
        part_members[p][i] = part_onehot_r[i][p];
      end
      part_request[p] = (eligible & part_members[p]) != '0;
    end
  end

  assign issue = i_grant && (eligible != '0);

  crl_wrr_arbiter #(
      .REQUESTERS(PARTS),
      .WEIGHT_W  (4)
  ) u_arbiter (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_request(part_request),
      .i_weight (i_config.weight),
      .i_advance(issue),
      .o_grant  (part_grant)
  );

  // The oldest eligible entry of every partition is found in parallel with the arbiter, which
  // keeps the age compare off the path through the arbiter
  always_comb begin
    part_oldest = oldest_of(eligible, older_same_r);
    for (int i = 0; i < ENTRIES; i++) begin
      issue_pick[i] = part_oldest[i] && ((part_onehot_r[i] & part_grant) != '0);
    end
    issue_op = '0;
    for (int i = 0; i < ENTRIES; i++) begin
      issue_op |= op_r[i] & {$bits(issue_op_t) {issue_pick[i]}};
    end
  end

  assign o_issue_valid = issue_valid_r;
  assign o_issue_op = issue_op_r;

  // T3 results and events are registered and applied together one cycle later, so an event
  // of the cycle a replay is reported in still wakes it
  assign finish = result_valid_r && result_r.done;
  assign replay = result_valid_r && !result_r.done;
  assign finish_onehot = finish ? (ENTRIES'(1) << result_r.entry) : '0;

  always_comb begin
    for (int i = 0; i < ENTRIES; i++) begin
      if (replay && (result_r.entry == table_idx_t'(i))) begin
        kind_now[i]  = result_r.wait_kind;
        index_now[i] = result_r.wait_index;
      end else begin
        kind_now[i]  = wait_kind_r[i];
        index_now[i] = wait_index_r[i];
      end
      mshr_waiting[i] = valid_r[i] && (kind_now[i] == WAIT_MSHR_ANY);
      wbb_waiting[i]  = valid_r[i] && (kind_now[i] == WAIT_WBB_ANY);
      mshr_allowed[i] = (part_onehot_r[i] & i_mshr_demand_ok) != '0;
      wbb_allowed[i]  = (part_onehot_r[i] & i_wbb_part_ok) != '0;
    end
  end

  // Capacity waits
  crl_ingress_wake #(
      .ENTRIES(ENTRIES),
      .EVENTS (MSHRS)
  ) u_mshr_wake (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_freed  (mshr_freed_r[MSHRS-1:0]),
      .i_waiting(mshr_waiting),
      .i_allowed(mshr_allowed),
      .i_older  (older_r),
      .o_wake   (mshr_capacity_wake)
  );

  crl_ingress_wake #(
      .ENTRIES(ENTRIES),
      .EVENTS (WBB_ENTRIES)
  ) u_wbb_wake (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_freed  (wbb_freed_r),
      .i_waiting(wbb_waiting),
      .i_allowed(wbb_allowed),
      .i_older  (older_r),
      .o_wake   (wbb_capacity_wake)
  );

  // Index waits
  always_comb begin
    for (int i = 0; i < ENTRIES; i++) begin
      unique case (kind_now[i])
        WAIT_NONE: woken[i] = 1'b1;
        WAIT_MSHR_ANY: woken[i] = mshr_capacity_wake[i];
        WAIT_MSHR_IDX: woken[i] = mshr_freed_r[index_now[i]];
        WAIT_WBB_ANY: woken[i] = wbb_capacity_wake[i];
        WAIT_WBB_IDX: woken[i] = wbb_wake_r[index_now[i][WBB_W-1:0]];
        WAIT_FILL_IDX: woken[i] = fill_freed_r[index_now[i][FILL_W-1:0]];
        WAIT_FILL_ANY: woken[i] = (fill_freed_r != '0) || (mshr_freed_r != '0);
        WAIT_BANK: woken[i] = bank_freed_r[index_now[i][BANK_W-1:0]];
        default: woken[i] = 1'b0;
      endcase
    end
  end

  // An entry whose result is being applied is left out, because the tag pipeline reported
  // that result a cycle earlier
  always_comb begin
    for (int i = 0; i < ENTRIES; i++) begin
      o_write_entries[i] = valid_r[i] && (op_r[i].kind == REQ_WRITE) && !finish_onehot[i];
    end
  end

  // Entry next state
  always_comb begin
    valid_kept = valid_r;
    data_kept = data_r;
    tail_kept = tail_r;
    in_pipe_kept = in_pipe_r;
    dep_valid_kept = dep_valid_r;
    dep_index_nxt = dep_index_r;
    op_nxt = op_r;
    part_onehot_nxt = part_onehot_r;
    older_nxt = older_r;
    older_same_nxt = older_same_r;

    for (int i = 0; i < ENTRIES; i++) begin
      wait_kind_kept[i] = woken[i] ? WAIT_NONE : kind_now[i];
      wait_index_nxt[i] = index_now[i];
      if (finish && (dep_index_r[i] == result_r.entry)) begin
        dep_valid_kept[i] = 1'b0;
      end
    end

    if (result_valid_r) begin
      in_pipe_kept[result_r.entry] = 1'b0;
    end
    if (finish) begin
      valid_kept[result_r.entry] = 1'b0;
      tail_kept[result_r.entry]  = 1'b0;
    end

    if (issue) begin
      in_pipe_kept |= issue_pick;
    end

    if (wdata_valid) begin
      data_kept[wdata_entry] = 1'b1;
      op_nxt[wdata_entry].full_line = &i_s_wstrb;
      op_nxt[wdata_entry].no_strobe = ~|i_s_wstrb;
    end

    // The payload and the age row and column of the lowest free entry are written in every
    // cycle, taken or not, so that the acceptance does not fan out to them. Only valid entries
    // read them.
    for (int j = 0; j < ENTRIES; j++) begin
      if (free_onehot[j]) begin
        for (int i = 0; i < ENTRIES; i++) begin
          older_nxt[i][j] = 1'b0;
          older_same_nxt[i][j] = 1'b0;
        end
      end
    end
    for (int i = 0; i < ENTRIES; i++) begin
      if (free_onehot[i]) begin
        dep_index_nxt[i] = dep_index_new;
        op_nxt[i] = new_op;
        part_onehot_nxt[i] = new_part_onehot;
        older_nxt[i] = valid_r;
        older_same_nxt[i] = take_ar ? ar_same_part : aw_same_part;
      end
    end
  end

  // New entry, younger than every valid one
  // The kept state is worked out without the acceptance, and the slot choice only selects
  // between it and the new entry's bits. The tail bits are prepared for both channels.
  always_comb begin
    for (int i = 0; i < ENTRIES; i++) begin
      if (alloc && free_onehot[i]) begin
        valid_nxt[i] = 1'b1;
        data_nxt[i] = take_ar;
        in_pipe_nxt[i] = 1'b0;
        dep_valid_nxt[i] = dep_hit;
        wait_kind_nxt[i] = WAIT_NONE;
      end else begin
        valid_nxt[i] = valid_kept[i];
        data_nxt[i] = data_kept[i];
        in_pipe_nxt[i] = in_pipe_kept[i];
        dep_valid_nxt[i] = dep_valid_kept[i];
        wait_kind_nxt[i] = wait_kind_kept[i];
      end
    end

    if (alloc_ar) tail_nxt = (tail_kept & ~ar_line_hit) | free_onehot;
    else if (alloc_aw) tail_nxt = (tail_kept & ~aw_line_hit) | free_onehot;
    else tail_nxt = tail_kept;
  end

  // Valid entries of the partition of each address channel
  always_comb begin
    for (int i = 0; i < ENTRIES; i++) begin
      ar_same_part[i] = valid_r[i] && ((part_onehot_r[i] & ar_part_onehot) != '0);
      aw_same_part[i] = valid_r[i] && ((part_onehot_r[i] & aw_part_onehot) != '0);
    end
  end

  // Occupancy next state. A new entry uses up a spare one unless its partition was empty, and
  // a freed entry becomes spare unless it leaves its partition empty.
  assign alloc_part = ({PARTS{alloc_ar}} & ar_part_onehot) | ({PARTS{alloc_aw}} & aw_part_onehot);
  assign finish_part = finish ? part_onehot_r[result_r.entry] : '0;

  // The flags of both channels are ready before the slot choice, which only selects one
  assign ar_spare_used = (ar_part_onehot & ~part_empty) != '0;
  assign aw_spare_used = (aw_part_onehot & ~part_empty) != '0;
  assign ar_finish_part = (ar_part_onehot & finish_part) != '0;
  assign aw_finish_part = (aw_part_onehot & finish_part) != '0;
  assign spare_used = (alloc_ar && ar_spare_used) || (alloc_aw && aw_spare_used);
  assign spare_freed = ((finish_part & ~part_single) != '0) || (alloc_ar && ar_finish_part) ||
      (alloc_aw && aw_finish_part);

  always_comb begin
    for (int p = 0; p < PARTS; p++) begin
      part_count_nxt[p] = part_count_r[p] + COUNT_W'(alloc_part[p]) - COUNT_W'(finish_part[p]);
    end
    if (spare_freed && !spare_used) begin
      spare_nxt = spare_r + COUNT_W'(1);
    end else if (spare_used && !spare_freed) begin
      spare_nxt = spare_r - COUNT_W'(1);
    end else begin
      spare_nxt = spare_r;
    end
  end

  // Control state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
      data_r <= '0;
      tail_r <= '0;
      in_pipe_r <= '0;
      dep_valid_r <= '0;
      issuable_r <= '0;
      spare_r <= COUNT_W'(ENTRIES - PARTS);
      read_first_r <= 1'b1;
      issue_valid_r <= 1'b0;
      result_valid_r <= 1'b0;
      mshr_freed_r <= '0;
      wbb_wake_r <= '0;
      wbb_freed_r <= '0;
      fill_freed_r <= '0;
      bank_freed_r <= '0;
      for (int i = 0; i < ENTRIES; i++) begin
        wait_kind_r[i] <= WAIT_NONE;
      end
      for (int p = 0; p < PARTS; p++) begin
        part_count_r[p] <= '0;
      end
    end else begin
      valid_r <= valid_nxt;
      data_r <= data_nxt;
      tail_r <= tail_nxt;
      in_pipe_r <= in_pipe_nxt;
      dep_valid_r <= dep_valid_nxt;
      issuable_r <= issuable_nxt;
      spare_r <= spare_nxt;
      read_first_r <= read_first_nxt;
      issue_valid_r <= issue;
      result_valid_r <= i_result_valid;
      mshr_freed_r <= WAIT_SLOTS'(i_mshr_freed);
      wbb_wake_r <= i_wbb_wake;
      wbb_freed_r <= i_wbb_freed;
      fill_freed_r <= i_fill_freed;
      bank_freed_r <= i_bank_freed;
      wait_kind_r <= wait_kind_nxt;
      part_count_r <= part_count_nxt;
    end
  end

  // Payload and age order, meaningful only under the valid bits
  always_ff @(posedge i_clk) begin
    dep_index_r <= dep_index_nxt;
    wait_index_r <= wait_index_nxt;
    op_r <= op_nxt;
    part_onehot_r <= part_onehot_nxt;
    older_r <= older_nxt;
    older_same_r <= older_same_nxt;
    result_r <= i_result;
    if (issue) begin
      issue_op_r <= issue_op;
    end
  end

`ifndef SYNTHESIS
  logic [ENTRIES-1:0] dep_ordered;
  logic [ENTRIES-1:0] age_consistent;
  logic [ENTRIES-1:0] part_consistent;
  int                 part_total;
  int                 spare_expected;
  logic [ENTRIES-1:0] kind_waiting;

  always_comb begin
    for (int i = 0; i < ENTRIES; i++) begin
      part_consistent[i] = !valid_r[i] || (part_onehot_r[i] == (PARTS'(1) << op_r[i].part));
    end
    part_total = 0;
    for (int p = 0; p < PARTS; p++) begin
      part_total += int'(part_count_r[p]);
    end
    spare_expected = int'(ENTRIES) - $countones(valid_r) - $countones(part_empty);
    for (int i = 0; i < ENTRIES; i++) kind_waiting[i] = wait_kind_r[i] != WAIT_NONE;
  end

  always_comb begin
    for (int i = 0; i < ENTRIES; i++) begin
      dep_ordered[i] = !dep_valid_r[i] || (valid_r[dep_index_r[i]] && older_r[i][dep_index_r[i]] &&
          !tail_r[dep_index_r[i]] && (op_r[dep_index_r[i]].line == op_r[i].line));
    end
  end

  always_comb begin
    for (int i = 0; i < ENTRIES; i++) begin
      age_consistent[i] = !valid_r[i];
      if (valid_r[i]) begin
        age_consistent[i] = 1'b1;
        for (int j = 0; j < ENTRIES; j++) begin
          if (valid_r[j] && (older_same_r[i][j] !=
              (older_r[i][j] && (op_r[i].part == op_r[j].part)))) begin
            age_consistent[i] = 1'b0;
          end
          if (valid_r[j] && (i != j) && (older_r[i][j] == older_r[j][i])) begin
            age_consistent[i] = 1'b0;
          end
        end
      end
    end
  end

  a_one_acceptance :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(take_ar && take_aw));
  a_table_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) part_total == $countones(valid_r));
  a_table_alloc_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) alloc |-> !valid_r[free_index]);
  a_table_alloc_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) alloc |-> free_onehot != '0);
  a_table_share :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(spare_r) == spare_expected);
  a_single_ar_tail :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(ar_line_hit));
  a_single_aw_tail :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(aw_line_hit));
  a_part_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) part_consistent == '1);
  a_issuable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      issuable_r == (valid_r & data_r & ~dep_valid_r & ~kind_waiting));
  a_age_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) age_consistent == '1);
  a_dep_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (dep_ordered & valid_r) == valid_r);
  a_result_in_pipe :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_result_valid |-> valid_r[i_result.entry] && in_pipe_r[i_result.entry]);
  a_done_no_dependency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_result_valid && i_result.done |-> !dep_valid_r[i_result.entry]);
  a_issue_after_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_issue_valid |-> $past(i_grant));
  a_issue_pick :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) issue |-> $onehot(issue_pick));
  a_wdata_read_issued :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_wdata_rd_en |-> valid_r[i_wdata_rd_entry] && in_pipe_r[i_wdata_rd_entry] &&
          data_r[i_wdata_rd_entry]);
  a_wdata_write_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      wdata_valid |-> valid_r[wdata_entry] && !data_r[wdata_entry]);
  a_mshr_freed_single :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(i_mshr_freed));
  a_not_ready_in_init :
  assert property (@(posedge i_clk) !i_init_done |-> !o_s_arready && !o_s_awready && !o_s_wready);
`endif

endmodule
