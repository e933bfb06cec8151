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
    input  part_t                     i_ar_parked_part,
    input  part_t                     i_aw_parked_part,
    input  part_t                     i_ar_port_part,
    input  part_t                     i_aw_port_part,
    input  logic                      i_take_ar,
    input  logic                      i_take_aw,
    input  logic                      i_alloc_ar,
    input  logic                      i_alloc_aw,
    input  tracker_idx_t              i_tracker_free_index,
    output logic          [PARTS-1:0] o_may_take,
    output table_idx_t                o_free_index,

    // Write data arrival
    input logic       i_wdata_valid,
    input table_idx_t i_wdata_entry,
    input line_strb_t i_wdata_strb,

    // Issue. A read in its first cycle is seen in the read stage register, apart from the entries.
    output logic      [ENTRIES-1:0]              o_eligible,
    output logic      [ENTRIES-1:0][  PARTS-1:0] o_part_eligible,
    output logic      [ENTRIES-1:0][  PARTS-1:0] o_part_onehot,
    output logic      [ENTRIES-1:0][ENTRIES-1:0] o_older,
    output logic      [ENTRIES-1:0][  PARTS-1:0] o_entry_part,
    output logic      [ENTRIES-1:0][ENTRIES-1:0] o_entry_older_same,
    output issue_op_t [ENTRIES-1:0]              o_entry_op,
    output logic                                 o_stage_eligible,
    output logic      [ENTRIES-1:0]              o_stage_onehot,
    output logic      [  PARTS-1:0]              o_stage_part,
    output logic      [ENTRIES-1:0]              o_stage_older_same,
    output issue_op_t                            o_stage_op,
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
  localparam int unsigned SPARE_MAX = ENTRIES - PARTS;

  typedef logic [SPARE_MAX-1:0] spare_t;

  function automatic spare_t spare_step(input spare_t spare, input logic freed, input logic used);
    if (freed && !used) begin
      return {spare[SPARE_MAX-2:0], 1'b1};
    end else if (used && !freed) begin
      return {1'b0, spare[SPARE_MAX-1:1]};
    end
    return spare;
  endfunction

  // A new entry uses up a spare one unless its partition is empty, and a freed entry becomes
  // spare unless it leaves its partition empty
  function automatic spare_t spare_after(
      input spare_t spare, input logic freed, input logic [PARTS-1:0] part,
      input logic [PARTS-1:0] empty, input logic [PARTS-1:0] finishing);
    return spare_step(spare, freed || ((part & finishing) != '0), (part & ~empty) != '0);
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
  table_idx_t                            dep_index_r        [ENTRIES];
  table_idx_t                            dep_index_nxt      [ENTRIES];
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
  logic       [COUNT_W-1:0]              part_count_r       [  PARTS];
  logic       [COUNT_W-1:0]              part_count_nxt     [  PARTS];
  logic       [COUNT_W-1:0]              count_now          [  PARTS];
  logic       [  PARTS-1:0]              alloc_part_r;
  spare_t                                spare_now;
  spare_t                                spare_ar_r;
  spare_t                                spare_aw_r;
  spare_t                                spare_kept_r;
  logic                                  alloc_ar_r;
  logic                                  alloc_aw_r;
  logic       [  PARTS-1:0]              part_empty;
  logic       [  PARTS-1:0]              part_single;
  spare_t                                spare_ar;
  spare_t                                spare_aw;
  spare_t                                spare_kept;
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
  logic       [  PARTS-1:0]              ar_parked_part;
  logic       [  PARTS-1:0]              aw_parked_part;
  logic       [  PARTS-1:0]              ar_port_part;
  logic       [  PARTS-1:0]              aw_port_part;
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
  logic       [ENTRIES-1:0][  PARTS-1:0] part_eligible_r;
  logic                                  stage_eligible_r;
  logic                                  stage_eligible_nxt;

  // Registered T3 result
  logic                                  result_valid_r;
  t3_result_t                            result_r;
  logic                                  finish;
  logic       [ENTRIES-1:0]              finish_onehot;

  // Table room per partition. The count registers take a new entry one cycle late, from the
  // registered partition of the entry, and the counts seen in a cycle add it back, so that the
  // slot choice only loads a register. The spare count is the number of free entries beyond
  // one for every empty partition, held as a thermometer code (bit k set while the count is
  // above k). Its next value is registered for an AR, for an AW and for no new entry, and the
  // registered slot choice selects among them in the next cycle.
  always_comb begin
    for (int p = 0; p < PARTS; p++) begin
      count_now[p]   = part_count_r[p] + COUNT_W'(alloc_part_r[p]);
      part_empty[p]  = (part_count_r[p] == '0) && !alloc_part_r[p];
      part_single[p] = count_now[p] == COUNT_W'(1);
    end
  end

  assign spare_now = alloc_ar_r ? spare_ar_r : (alloc_aw_r ? spare_aw_r : spare_kept_r);
  assign o_may_take = part_empty | {PARTS{spare_now[0]}};

  // New table entry
  assign ar_user = i_ar_req.user;
  assign aw_user = i_aw_req.user;
  assign alloc_ar = i_alloc_ar;
  assign alloc_aw = i_alloc_aw;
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
  // Partitions are decoded before the skid mux, like the lines
  assign ar_parked_part = PARTS'(1) << i_ar_parked_part;
  assign aw_parked_part = PARTS'(1) << i_aw_parked_part;
  assign ar_port_part = PARTS'(1) << i_ar_port_part;
  assign aw_port_part = PARTS'(1) << i_aw_port_part;
  assign ar_part_onehot = i_ar_parked ? ar_parked_part : ar_port_part;
  assign aw_part_onehot = i_aw_parked ? aw_parked_part : aw_port_part;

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
  // A new entry is eligible at once only as a read without a dependency. Its eligible bit is
  // held apart from the entry bits for its first cycle, because the issue then takes its fields
  // from the read's stage register. A staged write is never eligible, since it waits for its
  // data, so the issue needs no channel bit.
  always_comb begin
    for (int i = 0; i < ENTRIES; i++) begin
      issuable_kept[i] = valid_kept[i] && data_kept[i] && !dep_valid_kept[i] && i_awake[i];
      issuable_nxt[i]  = free_onehot[i] ? alloc_ar && !ar_line_any : issuable_kept[i];
      eligible_nxt[i]  = !free_onehot[i] && issuable_kept[i] && !in_pipe_kept[i];
    end
  end

  assign stage_eligible_nxt = alloc_ar && !ar_line_any;

  // The eligible bit is also registered in the column of the entry's partition, and the
  // partition requests are taken from that copy. The age compare alone then reads eligible_r,
  // which keeps the fan-out of both off the arbiter's path.
  assign o_eligible = eligible_r;
  assign o_part_eligible = part_eligible_r;
  assign o_entry_part = part_onehot_r;
  assign o_entry_older_same = older_same_r;
  assign o_entry_op = op_r;
  assign o_stage_eligible = stage_eligible_r;
  assign o_stage_onehot = stage_onehot_r;
  assign o_stage_part = ar_stage_part_r;
  assign o_stage_older_same = ar_stage_row_r;
  assign o_stage_op = ar_stage_op_r;
  assign o_valid = valid_r;
  assign o_part_onehot = part_view;
  assign o_older = older_r;

  // Valid entries of the partition of each address channel
  always_comb begin
    for (int i = 0; i < ENTRIES; i++) begin
      ar_same_part[i] = valid_r[i] && ((part_view[i] & ar_part_onehot) != '0);
      aw_same_part[i] = valid_r[i] && ((part_view[i] & aw_part_onehot) != '0);
    end
  end

  // Occupancy next state. A new entry uses up a spare one unless its partition was empty, and
  // a freed entry becomes spare unless it leaves its partition empty.
  assign alloc_part  = ({PARTS{alloc_ar}} & ar_part_onehot) | ({PARTS{alloc_aw}} & aw_part_onehot);
  // A finishing entry was issued at least four cycles ago, so its partition is in its entry
  // register and never in the stage register
  assign finish_part = finish ? part_onehot_r[result_r.entry] : '0;

  assign spare_freed = (finish_part & ~part_single) != '0;

  always_comb begin
    for (int p = 0; p < PARTS; p++) begin
      part_count_nxt[p] = count_now[p] - COUNT_W'(finish_part[p]);
    end
  end

  // Spare count for the parked and the presented request of each channel and for no new
  // entry, so that the skid mux and the slot choice only select
  always_comb begin
    spare_ar = i_ar_parked ?
        spare_after(spare_now, spare_freed, ar_parked_part, part_empty, finish_part) :
        spare_after(spare_now, spare_freed, ar_port_part, part_empty, finish_part);
    spare_aw = i_aw_parked ?
        spare_after(spare_now, spare_freed, aw_parked_part, part_empty, finish_part) :
        spare_after(spare_now, spare_freed, aw_port_part, part_empty, finish_part);
    spare_kept = spare_step(spare_now, spare_freed, 1'b0);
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
      part_eligible_r <= '0;
      stage_eligible_r <= 1'b0;
      stage_onehot_r <= '0;
      stage_ar_r <= 1'b0;
      spare_ar_r <= '1;
      spare_aw_r <= '1;
      spare_kept_r <= '1;
      alloc_ar_r <= 1'b0;
      alloc_aw_r <= 1'b0;
      alloc_part_r <= '0;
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
      for (int i = 0; i < ENTRIES; i++) begin
        part_eligible_r[i] <= eligible_nxt[i] ? part_onehot_nxt[i] : '0;
      end
      stage_eligible_r <= stage_eligible_nxt;
      stage_onehot_r <= stage_onehot_nxt;
      stage_ar_r <= i_take_ar;
      spare_ar_r <= spare_ar;
      spare_aw_r <= spare_aw;
      spare_kept_r <= spare_kept;
      alloc_ar_r <= alloc_ar;
      alloc_aw_r <= alloc_aw;
      alloc_part_r <= alloc_part;
      result_valid_r <= i_result_valid;
      part_count_r <= part_count_nxt;
    end
  end

  // The wait unit takes the replay from registers of its own, loaded only with a result, so
  // that synthesis keeps them apart from the result register and its fan-out into the table.
  table_idx_t                    replay_entry_r;
  wait_kind_e                    replay_kind_r;
  logic       [WAIT_INDEX_W-1:0] replay_index_r;

  always_ff @(posedge i_clk) begin
    if (i_result_valid) begin
      replay_entry_r <= i_result.entry;
      replay_kind_r  <= i_result.wait_kind;
      replay_index_r <= i_result.wait_index;
    end
  end

  assign o_replay_entry = replay_entry_r;
  assign o_replay_kind  = replay_kind_r;
  assign o_replay_index = replay_index_r;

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
  logic [ENTRIES-1:0] eligible;
  logic [ENTRIES-1:0] dep_ordered;
  logic [ENTRIES-1:0] age_consistent;
  logic [ENTRIES-1:0] part_consistent;
  int                 part_total;
  int                 spare_expected;

  assign eligible = eligible_r | (stage_eligible_r ? stage_onehot_r : '0);

  always_comb begin
    for (int i = 0; i < ENTRIES; i++) begin
      part_consistent[i] = !valid_r[i] || (part_view[i] == (PARTS'(1) << op_view[i].part));
    end
    part_total = 0;
    for (int p = 0; p < PARTS; p++) begin
      part_total += int'(count_now[p]);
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

  a_table_ar_part :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_take_ar |-> ar_part_onehot == (PARTS'(1) << ar_user.part));
  a_table_aw_part :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_take_aw |-> aw_part_onehot == (PARTS'(1) << aw_user.part));
  a_table_alloc_len :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      alloc_ar == (i_take_ar && (i_ar_req.len == '0)) &&
          alloc_aw == (i_take_aw && (i_aw_req.len == '0)));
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
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $countones(
      spare_now
  ) == spare_expected && (spare_now & (spare_now + SPARE_MAX'(1))) == '0);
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
  a_stage_eligible_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      stage_eligible_r |-> stage_ar_r && (stage_onehot_r != '0));
  a_stage_eligible_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (eligible_r & stage_onehot_r) == '0);
  a_eligible :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) eligible == (issuable_r & ~in_pipe_r));
  for (genvar i = 0; i < ENTRIES; i++) begin : g_part_eligible_checks
    a_part_eligible :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        part_eligible_r[i] == (eligible_r[i] ? part_onehot_r[i] : '0));
  end
  a_age_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) age_consistent == '1);
  a_dep_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (dep_ordered & valid_r) == valid_r);
  a_replay_copy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_replay |-> replay_entry_r == result_r.entry && replay_kind_r == result_r.wait_kind &&
          replay_index_r == result_r.wait_index);
  a_result_in_pipe :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_result_valid |-> valid_r[i_result.entry] && in_pipe_r[i_result.entry]);
  a_finish_not_staged :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) finish |-> !stage_onehot_r[result_r.entry]);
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
