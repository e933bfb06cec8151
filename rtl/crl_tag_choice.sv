// T2 way match and allocation choice of the tag pipeline. From the set's tag and state
// words, the pending-fill ways and the partition limit flags we find the hit way, form the
// candidate ways of an allocation, pick the SRRIP victim and age the state word, so that T3
// only checks the choice. Join ways and join lines are kept out of every candidate mask but a
// join build's.
module crl_tag_choice
  import crl_pkg::*;
#(
    parameter int unsigned SETS = 2048,
    parameter bit PREDICTOR_EN = 1'b1,
    localparam int unsigned SET_W = $clog2(SETS),
    localparam int unsigned TAG_W = LINE_ADDR_W - SET_W,
    localparam int unsigned TAG_WORD_W   = TAG_W + 1 + PART_W + CORE_W + 1 + (PREDICTOR_EN ? SIG_W : 0)
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic i_valid,

    // Allocation settings of the op and the owners of the set's lines, registered in T1. A
    // line owner is one-hot, and zero for an invalid way.
    input alloc_setting_t             i_alloc,
    input logic           [PARTS-1:0] i_line_owners[WAYS],
    input way_mask_t                  i_own_lines,
    input way_mask_t                  i_join_lines,

    // verilator lint_off UNUSEDSIGNAL
    // Only the line of the op is read
    input issue_op_t i_op,
    // verilator lint_on UNUSEDSIGNAL

    // Set words
    input logic       [TAG_WORD_W-1:0] i_tag_words[WAYS],
    input set_state_t                  i_state,
    input way_mask_t                   i_pending,

    // Limit flags and predictor
    input logic [PARTS-1:0] i_at_max,
    input logic [PARTS-1:0] i_protected,
    input logic             i_distant,

    output tag_choice_t             o_choice,
    output way_mask_t               o_valid_ways,
    output way_mask_t               o_hits,
    output part_t                   o_owners       [WAYS],
    output logic        [TAG_W-1:0] o_tags         [WAYS],
    output way_mask_t               o_candidates,
    output logic        [PARTS-1:0] o_alloc_one_hot,
    output logic        [PARTS-1:0] o_guard_parts
);

  localparam rrpv_t RRPV_INSERT = 2'd2;
  localparam rrpv_t RRPV_DISTANT = 2'd3;

  way_mask_t             valid_ways;
  part_t                 owners         [WAYS];
  part_t                 alloc_part;
  way_mask_t             allowed;
  way_mask_t             victim_one_hot;
  logic      [TAG_W-1:0] victim_tag;
  logic                  join_active;
  logic                  join_build;
  way_mask_t             join_ways;
  way_mask_t             join_lines;
  way_mask_t             own_lines;
  way_mask_t             other_lines;
  way_mask_t             masked;
  logic                  alloc_at_max;

  // Join partition
  assign join_active = i_alloc.join_active;
  assign join_build  = i_alloc.join_build;
  assign join_ways   = i_alloc.join_ways;
  assign join_lines  = i_join_lines;
  assign own_lines   = i_own_lines;

  // Way compare and the fields of the hit and victim ways
  crl_tag_ways #(
      .SETS        (SETS),
      .PREDICTOR_EN(PREDICTOR_EN)
  ) u_ways (
      .i_tag_words       (i_tag_words),
      .i_state           (i_state),
      .i_tag             (i_op.line[LINE_ADDR_W-1:SET_W]),
      .i_victim_one_hot  (victim_one_hot),
      .o_valid_ways      (valid_ways),
      .o_hits            (o_hits),
      .o_owners          (owners),
      .o_tags            (o_tags),
      .o_hit_way         (o_choice.hit_way),
      .o_hit_reuse       (o_choice.hit_reuse),
      .o_hit_prefetched  (o_choice.hit_prefetched),
      .o_hit_owner       (o_choice.hit_owner),
      .o_hit_signature   (o_choice.hit_signature),
      .o_hit_core        (o_choice.hit_core),
      .o_victim_valid    (o_choice.victim_valid),
      .o_victim_dirty    (o_choice.victim_dirty),
      .o_victim_reuse    (o_choice.victim_reuse),
      .o_victim_owner    (o_choice.victim_owner),
      .o_victim_signature(o_choice.victim_signature),
      .o_victim_tag      (victim_tag)
  );

  assign o_owners = owners;
  assign o_valid_ways = valid_ways;
  assign o_choice.hit = (o_hits != '0);
  assign o_choice.victim_line = line_addr_t'({victim_tag, i_op.line[SET_W-1:0]});

  // Allocating partition
  assign alloc_part = i_alloc.part;
  assign o_choice.alloc_part = alloc_part;

  assign o_alloc_one_hot = i_alloc.part_one_hot;
  assign alloc_at_max = (i_at_max & i_alloc.part_one_hot) != '0;

  // Allowed ways
  // A join build allocates only in the join ways, which are the join partition's own mask,
  // and no allocation replaces a join line.
  assign masked = i_alloc.ways & ~join_lines;

  always_comb begin
    o_guard_parts = '0;
    for (int way = 0; way < WAYS; way++) begin
      other_lines[way] = valid_ways[way] && !own_lines[way];
      allowed[way] = masked[way] &&
          !(other_lines[way] && ((i_line_owners[way] & i_protected) != '0)) &&
          (!alloc_at_max || own_lines[way]);
      if (masked[way] && !i_pending[way] && other_lines[way]) begin
        o_guard_parts |= i_line_owners[way];
      end
    end
  end

  assign o_candidates = allowed & ~i_pending;
  assign o_choice.allowed_any = (allowed != '0);

  // SRRIP victim
  crl_victim_select u_victim_select (
      .i_candidates(o_candidates),
      .i_valid     (valid_ways),
      .i_state     (i_state),
      .o_found     (o_choice.victim_found),
      .o_victim    (o_choice.victim_way),
      .o_one_hot   (victim_one_hot),
      .o_aged_state(o_choice.aged_state)
  );

  // Insertion
  assign o_choice.insert_rrpv = (PREDICTOR_EN && i_distant) ? RRPV_DISTANT : RRPV_INSERT;

  // Assertions
`ifndef SYNTHESIS
  // The checks start at the first reset, because every input may be unknown or random before it
  bit reset_seen;

  crl_reset_seen u_reset_seen (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .o_seen (reset_seen)
  );

  a_join_ways_only_for_builds :
  assert final (!reset_seen || !i_valid || join_build || ((o_candidates & join_ways) == '0));

  // The line flags registered in T1 agree with the words of T2
  way_mask_t own_check;
  way_mask_t join_check;
  way_mask_t owner_check;

  always_comb begin
    for (int way = 0; way < WAYS; way++) begin
      own_check[way]   = valid_ways[way] && (owners[way] == alloc_part);
      join_check[way]  = join_active && valid_ways[way] && i_alloc.join_one_hot[owners[way]];
      owner_check[way] = i_line_owners[way] == (valid_ways[way] ? PARTS'(1) << owners[way] : '0);
    end
  end

  a_line_flags :
  assert final (!reset_seen || !i_valid ||
      (own_lines == own_check && join_lines == join_check && owner_check == '1));

  a_no_join_line_candidate :
  assert final (!reset_seen || !i_valid || ((o_candidates & join_lines) == '0));
`endif

endmodule
