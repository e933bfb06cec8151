// SRRIP victim choice over the candidate ways of one set.
// An invalid candidate wins first, then a candidate at the distant RRPV. Otherwise every
// candidate ages by the distance of the oldest candidate from the distant RRPV, which makes
// the oldest candidates distant, and the lowest-index one of them is taken. Ways outside the
// candidate mask keep their RRPV.
module crl_victim_select
  import crl_pkg::*;
(
    input  way_mask_t  i_candidates,
    input  way_mask_t  i_valid,
    input  set_state_t i_state,
    output logic       o_found,
    output way_t       o_victim,
    output way_mask_t  o_one_hot,
    output set_state_t o_aged_state
);

  localparam rrpv_t RRPV_DISTANT = '1;
  localparam int unsigned RRPV_VALUES = 1 << $bits(rrpv_t);

  way_mask_t invalid_candidates;
  way_mask_t candidates_at      [RRPV_VALUES];
  rrpv_t     oldest;
  rrpv_t     age_step;
  way_mask_t oldest_candidates;
  way_mask_t chosen_mask;
  way_mask_t lowest_one_hot;

  // Oldest candidate RRPV
  // Every RRPV value gets its own candidate mask, so the search is one OR over the ways and a
  // short priority over the values instead of a compare chain through the 16 ways.
  always_comb begin
    for (int value = 0; value < RRPV_VALUES; value++) begin
      for (int way = 0; way < WAYS; way++) begin
        candidates_at[value][way] = i_candidates[way] && (i_state[way].rrpv == rrpv_t'(value));
      end
    end

    oldest = '0;
    oldest_candidates = candidates_at[0];
    for (int value = 1; value < RRPV_VALUES; value++) begin
      if (candidates_at[value] != '0) begin
        oldest = rrpv_t'(value);
        oldest_candidates = candidates_at[value];
      end
    end
  end

  assign invalid_candidates = i_candidates & ~i_valid;
  assign chosen_mask = (invalid_candidates != '0) ? invalid_candidates : oldest_candidates;

  // Lowest chosen way
  always_comb begin
    for (int way = 0; way < WAYS; way++) begin
      lowest_one_hot[way] = chosen_mask[way] && ((chosen_mask & WAYS'((1 << way) - 1)) == '0);
    end
  end

  assign o_found   = (i_candidates != '0);
  assign o_one_hot = lowest_one_hot;

  always_comb begin
    o_victim = '0;
    for (int way = 0; way < WAYS; way++) begin
      if (lowest_one_hot[way]) begin
        o_victim |= way_t'(way);
      end
    end
  end

  // Candidate ageing, skipped when an invalid way is taken
  assign age_step = (invalid_candidates != '0) ? '0 : RRPV_DISTANT - oldest;

  always_comb begin
    o_aged_state = i_state;
    for (int way = 0; way < WAYS; way++) begin
      if (i_candidates[way]) begin
        o_aged_state[way].rrpv = i_state[way].rrpv + age_step;
      end
    end
  end

endmodule
