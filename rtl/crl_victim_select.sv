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

  way_mask_t invalid_candidates;
  rrpv_t     oldest;
  rrpv_t     age_step;
  way_mask_t oldest_candidates;
  way_mask_t chosen_mask;
  way_mask_t lowest_one_hot;

  // Oldest candidate RRPV
  always_comb begin
    oldest = '0;
    for (int way = 0; way < WAYS; way++) begin
      if (i_candidates[way] && i_state[way].rrpv > oldest) begin
        oldest = i_state[way].rrpv;
      end
    end
  end

  always_comb begin
    for (int way = 0; way < WAYS; way++) begin
      oldest_candidates[way] = i_candidates[way] && (i_state[way].rrpv == oldest);
    end
  end

  assign invalid_candidates = i_candidates & ~i_valid;
  assign chosen_mask = (invalid_candidates != '0) ? invalid_candidates : oldest_candidates;
  assign lowest_one_hot = chosen_mask & (~chosen_mask + WAYS'(1));
  assign o_found = (i_candidates != '0);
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
