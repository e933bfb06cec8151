// Request table of the ingress. It holds up to 32 accepted requests, shared by the 16 partitions,
// with two age matrices for the order of all entries and of the entries of one partition. A new
// request that names the line of an older entry records that entry as its dependency, so the
// requests to one line form a chain in the order they entered the table. An entry leaves when the
// registered T3 result reports it done, and a replayed entry goes back to waiting.
module crl_ingress_table
  import crl_pkg::*;
#(
    parameter int unsigned ENTRIES = TABLE_ENTRIES
) (
    input logic i_clk,
    input logic i_rst_n,

    // New request from the acceptance
    // The IDs go to the tracker and the write queue, not into the table
    // verilator lint_off UNUSEDSIGNAL
    input  upstream_req_t             i_ar_req,
    input  upstream_req_t             i_aw_req,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                      i_ar_parked,
    input  logic                      i_aw_parked,
    input  line_addr_t                i_ar_parked_line,
    input  line_addr_t                i_aw_parked_line,
    input  line_addr_t                i_ar_port_line,
    input  line_addr_t                i_aw_port_line,
    input  logic                      i_take_ar,
    input  logic                      i_take_aw,
    input  tracker_idx_t              i_tracker_free_index,
    output logic          [PARTS-1:0] o_may_take,
    output table_idx_t                o_free_index,

    // Write data arrival
    input logic       i_wdata_valid,
    input table_idx_t i_wdata_entry,
    input line_strb_t i_wdata_strb,

    // Issue
    output logic      [ENTRIES-1:0]              o_eligible,
    output logic      [ENTRIES-1:0][  PARTS-1:0] o_part_onehot,
    output logic      [ENTRIES-1:0][ENTRIES-1:0] o_older,
    output logic      [ENTRIES-1:0][ENTRIES-1:0] o_older_same,
    output issue_op_t [ENTRIES-1:0]              o_op,
    input  logic                                 i_issue,
    input  logic      [ENTRIES-1:0]              i_pick,

    // Replay waits
    output logic       [     ENTRIES-1:0] o_valid,
    output logic       [     ENTRIES-1:0] o_alloc,
    output logic                          o_replay,
    output table_idx_t                    o_replay_entry,
    output wait_kind_e                    o_replay_kind,
    output logic       [WAIT_INDEX_W-1:0] o_replay_index,
    input  logic       [     ENTRIES-1:0] i_awake,
    input  logic       [     ENTRIES-1:0] i_asleep,

    // Tag pipeline
    input logic       i_result_valid,
    input t3_result_t i_result,
    input logic       i_wdata_rd_en,
    input table_idx_t i_wdata_rd_entry,

    // Writes without a final outcome, for the maintenance start
    output logic [ENTRIES-1:0] o_write_entries
);

  localparam int unsigned COUNT_W = $clog2(ENTRIES + 1);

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

  // Entry state
  logic       [ENTRIES-1:0]              valid_r;
  logic       [ENTRIES-1:0]              valid_nxt;
  logic       [ENTRIES-1:0]              valid_kept;
  logic       [ENTRIES-1:0]              data_r;
  logic       [ENTRIES-1:0]              data_nxt;
  logic       [ENTRIES-1:0]              data_kept;
  logic       [ENTRIES-1:0]              tail_r;
  logic       [ENTRIES-1:0]              tail_nxt;
  logic       [ENTRIES-1:0]              tail_kept;
  logic       [ENTRIES-1:0]              in_pipe_r;
  logic       [ENTRIES-1:0]              in_pipe_nxt;
  logic       [ENTRIES-1:0]              in_pipe_kept;
  logic       [ENTRIES-1:0]              dep_valid_r;
  logic       [ENTRIES-1:0]              dep_valid_nxt;
  logic       [ENTRIES-1:0]              dep_valid_kept;
  table_idx_t                            dep_index_r      [ENTRIES];
  table_idx_t                            dep_index_nxt    [ENTRIES];
  issue_op_t  [ENTRIES-1:0]              op_r;
  issue_op_t  [ENTRIES-1:0]              op_nxt;
  logic       [ENTRIES-1:0][  PARTS-1:0] part_onehot_r;
  logic       [ENTRIES-1:0][  PARTS-1:0] part_onehot_nxt;


  // New entry fields, held for one cycle before they are written into the entry
  logic       [ENTRIES-1:0]              stage_onehot_r;
  logic       [ENTRIES-1:0]              stage_onehot_nxt;
  logic                                  stage_ar_r;
  issue_op_t                             ar_stage_op_r;
  issue_op_t                             aw_stage_op_r;
  logic       [  PARTS-1:0]              ar_stage_part_r;
  logic       [  PARTS-1:0]              aw_stage_part_r;
  logic       [ENTRIES-1:0]              ar_stage_row_r;
  logic       [ENTRIES-1:0]              aw_stage_row_r;
  issue_op_t                             stage_op;
  logic       [  PARTS-1:0]              stage_part;
  logic       [ENTRIES-1:0]              stage_row;
  issue_op_t  [ENTRIES-1:0]              op_view;
  logic       [ENTRIES-1:0][  PARTS-1:0] part_view;
  logic       [ENTRIES-1:0][ENTRIES-1:0] older_same_view;
  // Age matrices, bit [i][j] set when entry j is older than entry i, the second one only
  // for entries of the same partition
  logic       [ENTRIES-1:0][ENTRIES-1:0] older_r;
  logic       [ENTRIES-1:0][ENTRIES-1:0] older_nxt;
  logic       [ENTRIES-1:0][ENTRIES-1:0] older_same_r;
  logic       [ENTRIES-1:0][ENTRIES-1:0] older_same_nxt;
  logic       [ENTRIES-1:0]              ar_same_part;
  logic       [ENTRIES-1:0]              aw_same_part;

  // Occupancy
  logic       [COUNT_W-1:0]              part_count_r     [  PARTS];
  logic       [COUNT_W-1:0]              part_count_nxt   [  PARTS];
  logic       [COUNT_W-1:0]              spare_r;
  logic       [COUNT_W-1:0]              spare_nxt;
  logic       [  PARTS-1:0]              part_empty;
  logic       [  PARTS-1:0]              part_single;
  logic                                  spare_used;
  logic                                  ar_spare_used;
  logic                                  aw_spare_used;
  logic                                  ar_finish_part;
  logic                                  aw_finish_part;
  logic                                  spare_freed;
  logic       [  PARTS-1:0]              alloc_part;
  logic       [  PARTS-1:0]              finish_part;

  // New entry
  // A read has no stash flag and a write no prefetch flag
  // verilator lint_off UNUSEDSIGNAL
  axi_user_t                             ar_user;
  axi_user_t                             aw_user;
  // verilator lint_on UNUSEDSIGNAL
  logic                                  alloc;
  logic                                  alloc_ar;
  logic                                  alloc_aw;
  logic       [ENTRIES-1:0]              free_onehot;
  table_idx_t                            free_index;
  issue_op_t                             ar_op;
  issue_op_t                             aw_op;
  logic       [  PARTS-1:0]              ar_part_onehot;
  logic       [  PARTS-1:0]              aw_part_onehot;
  logic       [ENTRIES-1:0]              ar_line_match;
  logic       [ENTRIES-1:0]              aw_line_match;
  logic       [ENTRIES-1:0]              ar_line_hit;
  logic       [ENTRIES-1:0]              aw_line_hit;
  logic                                  ar_line_any;
  logic                                  aw_line_any;
  logic                                  dep_hit;
  table_idx_t                            dep_index_new;

  // Issue eligibility
  logic       [ENTRIES-1:0]              issuable_r;
  logic       [ENTRIES-1:0]              issuable_nxt;
  logic       [ENTRIES-1:0]              issuable_kept;
  logic       [ENTRIES-1:0]              eligible_r;
  logic       [ENTRIES-1:0]              eligible_nxt;

  // Registered T3 result
  logic                                  result_valid_r;
  t3_result_t                            result_r;
  logic                                  finish;
  logic       [ENTRIES-1:0]              finish_onehot;

  // Table room per partition. The spare count is the number of free entries beyond one for
  // every empty partition, kept as a register so that no count sits in front of the acceptance.
  always_comb begin
    for (int p = 0; p < PARTS; p++) begin
      part_empty[p]  = part_count_r[p] == '0;
      part_single[p] = part_count_r[p] == COUNT_W'(1);
    end
  end

  assign o_may_take = part_empty | {PARTS{spare_r != '0}};

  // New table entry
  assign ar_user = i_ar_req.user;
  assign aw_user = i_aw_req.user;
  assign alloc_ar = i_take_ar && (i_ar_req.len == '0);
  assign alloc_aw = i_take_aw && (i_aw_req.len == '0);
  assign alloc = alloc_ar || alloc_aw;

  // Lowest free entry
  always_comb begin
    for (int i = 0; i < ENTRIES; i++) begin
      free_onehot[i] = !valid_r[i] && ((~valid_r & ((ENTRIES'(1) << i) - ENTRIES'(1))) == '0);
    end
  end

  assign free_index = index_of(free_onehot);
  assign o_free_index = free_index;
  assign o_alloc = alloc ? free_onehot : '0;
  assign ar_part_onehot = PARTS'(1) << ar_user.part;
  assign aw_part_onehot = PARTS'(1) << aw_user.part;

  // Both channels' fields are built apart, so the slot choice only steers the last mux
  always_comb begin
    ar_op = '0;
    ar_op.entry = free_index;
    ar_op.part = ar_user.part;
    ar_op.kind = ar_user.prefetch ? REQ_PREFETCH : REQ_READ;
    ar_op.join_build = ar_user.join_build;
    ar_op.line = i_ar_req.line;
    ar_op.core = ar_user.core;
    ar_op.signature = ar_user.signature;
    ar_op.tracker = i_tracker_free_index;

    aw_op = '0;
    aw_op.entry = free_index;
    aw_op.part = aw_user.part;
    aw_op.kind = REQ_WRITE;
    aw_op.stash = aw_user.stash;
    aw_op.join_build = aw_user.join_build;
    aw_op.line = i_aw_req.line;
    aw_op.core = aw_user.core;
    aw_op.signature = aw_user.signature;
  end

  // Same-line hazard. Only the youngest entry of a line has its tail bit set, so at most one
  // entry matches. An entry that finishes in this cycle is left out, because its dependents
  // are released now and a new dependent would never be. Both address channels are compared,
  // so that the slot choice comes in only at the end, and the parked and the presented line of
  // each channel are compared apart, so that the skid mux comes after the compare.
  always_comb begin
    for (int i = 0; i < ENTRIES; i++) begin
      ar_line_match[i] = i_ar_parked ? (op_view[i].line == i_ar_parked_line) :
          (op_view[i].line == i_ar_port_line);
      aw_line_match[i] = i_aw_parked ? (op_view[i].line == i_aw_parked_line) :
          (op_view[i].line == i_aw_port_line);
    end
    ar_line_hit = valid_r & tail_r & ~finish_onehot & ar_line_match;
    aw_line_hit = valid_r & tail_r & ~finish_onehot & aw_line_match;
    ar_line_any = ar_line_hit != '0;
    aw_line_any = aw_line_hit != '0;
  end

  assign dep_hit = i_take_ar ? ar_line_any : aw_line_any;
  assign dep_index_new = i_take_ar ? index_of(ar_line_hit) : index_of(aw_line_hit);

  // T3 results are registered and applied one cycle later, together with the wake events
  assign finish = result_valid_r && result_r.done;
  assign finish_onehot = finish ? (ENTRIES'(1) << result_r.entry) : '0;
  assign o_replay = result_valid_r && !result_r.done;
  assign o_replay_entry = result_r.entry;
  assign o_replay_kind = result_r.wait_kind;
  assign o_replay_index = result_r.wait_index;

  // An entry whose result is being applied is left out, because the tag pipeline reported
  // that result a cycle earlier
  always_comb begin
    for (int i = 0; i < ENTRIES; i++) begin
      o_write_entries[i] = valid_r[i] && (op_view[i].kind == REQ_WRITE) && !finish_onehot[i];
    end
  end

  // New entry. Its fields are built for both channels and held for one cycle, and the slot
  // choice only loads the one-hot stage register and the channel bit. This keeps the slot
  // choice, which depends on the address channel inputs, away from the payload and age row
  // registers of every entry. Readers see the staged fields through the views below until
  // they are written into the entry in the next cycle.
  assign stage_onehot_nxt = alloc ? free_onehot : '0;
  assign stage_op = stage_ar_r ? ar_stage_op_r : aw_stage_op_r;
  assign stage_part = stage_ar_r ? ar_stage_part_r : aw_stage_part_r;
  assign stage_row = stage_ar_r ? ar_stage_row_r : aw_stage_row_r;

  always_comb begin
    for (int i = 0; i < ENTRIES; i++) begin
      op_view[i] = stage_onehot_r[i] ? stage_op : op_r[i];
      part_view[i] = stage_onehot_r[i] ? stage_part : part_onehot_r[i];
      older_same_view[i] = stage_onehot_r[i] ? stage_row : older_same_r[i];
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
    op_nxt = op_view;
    part_onehot_nxt = part_view;
    older_nxt = older_r;
    older_same_nxt = older_same_view;

    for (int i = 0; i < ENTRIES; i++) begin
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

    if (i_issue) begin
      in_pipe_kept |= i_pick;
    end

    if (i_wdata_valid) begin
      data_kept[i_wdata_entry] = 1'b1;
      op_nxt[i_wdata_entry].full_line = &i_wdata_strb;
      op_nxt[i_wdata_entry].no_strobe = ~|i_wdata_strb;
    end

    // The age row and column of the lowest free entry are written in every cycle, taken or
    // not, so that the acceptance does not fan out to them. Only valid entries read them. The
    // columns are cleared after the staged row is written, because the staged row was made a
    // cycle ago and may still name an entry that has been freed since.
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
        older_nxt[i] = valid_r;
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
        data_nxt[i] = i_take_ar;
        in_pipe_nxt[i] = 1'b0;
        dep_valid_nxt[i] = dep_hit;
      end else begin
        valid_nxt[i] = valid_kept[i];
        data_nxt[i] = data_kept[i];
        in_pipe_nxt[i] = in_pipe_kept[i];
        dep_valid_nxt[i] = dep_valid_kept[i];
      end
    end

    if (alloc_ar) tail_nxt = (tail_kept & ~ar_line_hit) | free_onehot;
    else if (alloc_aw) tail_nxt = (tail_kept & ~aw_line_hit) | free_onehot;
    else tail_nxt = tail_kept;
  end

  // Eligibility. Everything but the in-pipe bit is registered as one flag, and the eligible
  // bit is registered apart as well, so that the issue path starts at one register per entry.
  always_comb begin
    for (int i = 0; i < ENTRIES; i++) begin
      issuable_kept[i] = valid_kept[i] && data_kept[i] && !dep_valid_kept[i] && i_awake[i];
      issuable_nxt[i] = free_onehot[i] ? alloc_ar && !ar_line_any : issuable_kept[i];
      eligible_nxt[i] = free_onehot[i] ? alloc_ar && !ar_line_any :
          issuable_kept[i] && !in_pipe_kept[i];
    end
  end

  assign o_eligible = eligible_r;
  assign o_valid = valid_r;
  assign o_part_onehot = part_view;
  assign o_older = older_r;
  assign o_older_same = older_same_view;
  assign o_op = op_view;

  // Valid entries of the partition of each address channel
  always_comb begin
    for (int i = 0; i < ENTRIES; i++) begin
      ar_same_part[i] = valid_r[i] && ((part_view[i] & ar_part_onehot) != '0);
      aw_same_part[i] = valid_r[i] && ((part_view[i] & aw_part_onehot) != '0);
    end
  end

  // Occupancy next state. A new entry uses up a spare one unless its partition was empty, and
  // a freed entry becomes spare unless it leaves its partition empty.
  assign alloc_part = ({PARTS{alloc_ar}} & ar_part_onehot) | ({PARTS{alloc_aw}} & aw_part_onehot);
  assign finish_part = finish ? part_view[result_r.entry] : '0;

  // The flags of both channels are ready before the slot choice, which only selects one
  assign ar_spare_used = (ar_part_onehot & ~part_empty) != '0;
  assign aw_spare_used = (aw_part_onehot & ~part_empty) != '0;
  assign ar_finish_part = (ar_part_onehot & finish_part) != '0;
  assign aw_finish_part = (aw_part_onehot & finish_part) != '0;
  assign spare_used = (alloc_ar && ar_spare_used) || (alloc_aw && aw_spare_used);
  assign spare_freed = ((finish_part & ~part_single) != '0) || (alloc_ar && ar_finish_part) ||
      (alloc_aw && aw_finish_part);

  // The counts one up and one down come from registers, so the allocation only selects
  always_comb begin
    for (int p = 0; p < PARTS; p++) begin
      if (alloc_part[p] && !finish_part[p]) begin
        part_count_nxt[p] = part_count_r[p] + COUNT_W'(1);
      end else if (finish_part[p] && !alloc_part[p]) begin
        part_count_nxt[p] = part_count_r[p] - COUNT_W'(1);
      end else begin
        part_count_nxt[p] = part_count_r[p];
      end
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
      eligible_r <= '0;
      stage_onehot_r <= '0;
      stage_ar_r <= 1'b0;
      spare_r <= COUNT_W'(ENTRIES - PARTS);
      result_valid_r <= 1'b0;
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
      eligible_r <= eligible_nxt;
      stage_onehot_r <= stage_onehot_nxt;
      stage_ar_r <= i_take_ar;
      spare_r <= spare_nxt;
      result_valid_r <= i_result_valid;
      part_count_r <= part_count_nxt;
    end
  end

  // Payload and age order, meaningful only under the valid bits
  always_ff @(posedge i_clk) begin
    dep_index_r <= dep_index_nxt;
    op_r <= op_nxt;
    part_onehot_r <= part_onehot_nxt;
    older_r <= older_nxt;
    older_same_r <= older_same_nxt;
    result_r <= i_result;
    ar_stage_op_r <= ar_op;
    aw_stage_op_r <= aw_op;
    ar_stage_part_r <= ar_part_onehot;
    aw_stage_part_r <= aw_part_onehot;
    ar_stage_row_r <= ar_same_part;
    aw_stage_row_r <= aw_same_part;
  end

`ifndef SYNTHESIS
  logic [ENTRIES-1:0] dep_ordered;
  logic [ENTRIES-1:0] age_consistent;
  logic [ENTRIES-1:0] part_consistent;
  int                 part_total;
  int                 spare_expected;

  always_comb begin
    for (int i = 0; i < ENTRIES; i++) begin
      part_consistent[i] = !valid_r[i] || (part_view[i] == (PARTS'(1) << op_view[i].part));
    end
    part_total = 0;
    for (int p = 0; p < PARTS; p++) begin
      part_total += int'(part_count_r[p]);
    end
    spare_expected = int'(ENTRIES) - $countones(valid_r) - $countones(part_empty);
  end

  always_comb begin
    for (int i = 0; i < ENTRIES; i++) begin
      dep_ordered[i] = !dep_valid_r[i] || (valid_r[dep_index_r[i]] && older_r[i][dep_index_r[i]] &&
          !tail_r[dep_index_r[i]] && (op_view[dep_index_r[i]].line == op_view[i].line));
    end
  end

  always_comb begin
    for (int i = 0; i < ENTRIES; i++) begin
      age_consistent[i] = !valid_r[i];
      if (valid_r[i]) begin
        age_consistent[i] = 1'b1;
        for (int j = 0; j < ENTRIES; j++) begin
          if (valid_r[j] && (older_same_view[i][j] !=
              (older_r[i][j] && (op_view[i].part == op_view[j].part)))) begin
            age_consistent[i] = 1'b0;
          end
          if (valid_r[j] && (i != j) && (older_r[i][j] == older_r[j][i])) begin
            age_consistent[i] = 1'b0;
          end
        end
      end
    end
  end

  a_table_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) part_total == $countones(valid_r));
  a_table_alloc_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) alloc |-> !valid_r[free_index]);
  a_table_alloc_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) alloc |-> free_onehot != '0);
  a_table_alloc_share :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      alloc |-> o_may_take[i_take_ar ? ar_user.part : aw_user.part]);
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
      issuable_r == (valid_r & data_r & ~dep_valid_r & ~i_asleep));
  a_stage_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (stage_onehot_r & ~valid_r) == '0);
  a_eligible :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) eligible_r == (issuable_r & ~in_pipe_r));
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
  a_pick_eligible :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_issue |-> (i_pick & ~(valid_r & ~in_pipe_r & issuable_r)) == '0);
  a_wdata_read_issued :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_wdata_rd_en |-> valid_r[i_wdata_rd_entry] && in_pipe_r[i_wdata_rd_entry] &&
          data_r[i_wdata_rd_entry]);
  a_wdata_write_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_wdata_valid |-> valid_r[i_wdata_entry] && !data_r[i_wdata_entry]);
`endif

endmodule
