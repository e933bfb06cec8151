// T2 way compare of the tag pipeline: splits the set's tag words into their fields, finds the
// hit way, and picks the fields of the hit way and of the chosen victim with one-hot masks.
module crl_tag_ways
  import crl_pkg::*;
#(
    parameter int unsigned SETS = 2048,
    parameter bit PREDICTOR_EN = 1'b1,
    localparam int unsigned SET_W = $clog2(SETS),
    localparam int unsigned TAG_W = LINE_ADDR_W - SET_W,
    localparam int unsigned TAG_WORD_W   = TAG_W + 1 + PART_W + CORE_W + 1 + (PREDICTOR_EN ? SIG_W : 0)
) (
    input logic       [TAG_WORD_W-1:0] i_tag_words     [WAYS],
    input set_state_t                  i_state,
    input logic       [     TAG_W-1:0] i_tag,
    input way_mask_t                   i_victim_one_hot,

    // Fields of every way
    output way_mask_t             o_valid_ways,
    output way_mask_t             o_hits,
    output part_t                 o_owners    [WAYS],
    output logic      [TAG_W-1:0] o_tags      [WAYS],

    // Hit way
    output way_t  o_hit_way,
    output logic  o_hit_reuse,
    output logic  o_hit_prefetched,
    output part_t o_hit_owner,
    output sig_t  o_hit_signature,
    output core_t o_hit_core,

    // Victim way
    output logic              o_victim_valid,
    output logic              o_victim_dirty,
    output logic              o_victim_reuse,
    output part_t             o_victim_owner,
    output sig_t              o_victim_signature,
    output logic  [TAG_W-1:0] o_victim_tag
);

  // Tag word fields, low to high. The signature is kept only for the predictor.
  localparam int unsigned VALID_BIT = TAG_W;
  localparam int unsigned OWNER_LSB = VALID_BIT + 1;
  localparam int unsigned CORE_LSB = OWNER_LSB + PART_W;
  localparam int unsigned PREFETCHED_BIT = CORE_LSB + CORE_W;
  localparam int unsigned SIG_LSB = PREFETCHED_BIT + 1;

  core_t     cores      [WAYS];
  sig_t      signatures [WAYS];
  way_mask_t prefetched;

  for (genvar way = 0; way < WAYS; way++) begin : g_fields
    assign o_valid_ways[way] = i_tag_words[way][VALID_BIT];
    assign o_hits[way] = o_valid_ways[way] && (i_tag_words[way][TAG_W-1:0] == i_tag);
    assign o_owners[way] = i_tag_words[way][OWNER_LSB+:PART_W];
    assign o_tags[way] = i_tag_words[way][TAG_W-1:0];
    assign cores[way] = i_tag_words[way][CORE_LSB+:CORE_W];
    assign prefetched[way] = i_tag_words[way][PREFETCHED_BIT];
    if (PREDICTOR_EN) begin : g_signature
      assign signatures[way] = i_tag_words[way][SIG_LSB+:SIG_W];
    end else begin : g_no_signature
      assign signatures[way] = '0;
    end
  end

  // Hit and victim fields
  always_comb begin
    o_hit_way = '0;
    o_hit_reuse = 1'b0;
    o_hit_prefetched = 1'b0;
    o_hit_owner = '0;
    o_hit_signature = '0;
    o_hit_core = '0;
    o_victim_valid = 1'b0;
    o_victim_dirty = 1'b0;
    o_victim_reuse = 1'b0;
    o_victim_owner = '0;
    o_victim_signature = '0;
    o_victim_tag = '0;
    for (int way = 0; way < WAYS; way++) begin
      if (o_hits[way]) begin
        o_hit_way |= way_t'(way);
        o_hit_reuse |= i_state[way].reuse;
        o_hit_prefetched |= prefetched[way];
        o_hit_owner |= o_owners[way];
        o_hit_signature |= signatures[way];
        o_hit_core |= cores[way];
      end
      if (i_victim_one_hot[way]) begin
        o_victim_valid |= o_valid_ways[way];
        o_victim_dirty |= i_state[way].dirty;
        o_victim_reuse |= i_state[way].reuse;
        o_victim_owner |= o_owners[way];
        o_victim_signature |= signatures[way];
        o_victim_tag |= o_tags[way];
      end
    end
  end

endmodule
