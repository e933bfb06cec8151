// Prefetch feedback: per-core prefetch counts, pollution filters and throttle levels.
// Each cycle one registered event from the tag pipeline updates the counters and the per-core
// Bloom filters of lines evicted by prefetch fills. At the end of each interval the counts are
// copied out and cleared, and a pipelined evaluator steps through the cores one per cycle to set
// their levels, which are then sent together with a one-cycle strobe.
module crl_feedback
  import crl_pkg::*;
#(
    parameter bit FEEDBACK_EN = 1'b1
) (
    input logic i_clk,
    input logic i_rst_n,

    input feedback_config_t i_config,

    input logic            i_event_valid,
    input feedback_event_t i_event,

    output logic                     o_throttle_valid,
    output logic [CORES*LEVEL_W-1:0] o_throttle_level,

    output feedback_status_t o_status[CORES]
);

  // Products of a count and a percentage, as a sum and a carry one bit wider than the product
  localparam int unsigned SPLIT_W = FEEDBACK_COUNT_W + FEEDBACK_PERCENT_W + 1;
  localparam logic [FEEDBACK_PERCENT_W-1:0] HUNDRED = FEEDBACK_PERCENT_W'(100);

  typedef logic [SPLIT_W-1:0] split_word_t;
  typedef struct packed {
    split_word_t carry;
    split_word_t sum;
  } split_product_t;

  function automatic feedback_count_t saturating_increment(input feedback_count_t count);
    return count == '1 ? count : count + FEEDBACK_COUNT_W'(1);
  endfunction

  if (FEEDBACK_EN) begin : g_feedback

    // Interval timer
    logic            [                    31:0] timer_r;
    logic                                       enabled;
    logic                                       busy;
    logic                                       interval_end;

    // Working counts and filters
    feedback_count_t                            fills_r          [CORES];
    feedback_count_t                            used_r           [CORES];
    feedback_count_t                            late_r           [CORES];
    feedback_count_t                            pollution_r      [CORES];
    logic            [FEEDBACK_FILTER_BITS-1:0] filter_r         [CORES];
    filter_index_t                              victim_hash_a;
    filter_index_t                              victim_hash_b;
    filter_index_t                              miss_hash_a;
    filter_index_t                              miss_hash_b;
    logic                                       count_fill;
    logic                                       count_used;
    logic                                       count_late;
    logic                                       count_pollution;
    logic                                       insert_victim;

    // Last interval
    feedback_count_t                            last_fills_r     [CORES];
    feedback_count_t                            last_used_r      [CORES];
    feedback_count_t                            last_late_r      [CORES];
    feedback_count_t                            last_pollution_r [CORES];

    // Evaluator, stage 1 selects a core, stage 2 compares, stage 3 sets its level
    logic                                       select_valid_r;
    core_t                                      select_core_r;
    logic                                       operand_valid_r;
    core_t                                      operand_core_r;
    feedback_count_t                            select_fills;
    feedback_count_t                            select_used;
    feedback_count_t                            select_late;
    feedback_count_t                            select_pollution;
    logic                                       decide_valid_r;
    core_t                                      decide_core_r;
    logic                                       no_fills_r;
    logic                                       accuracy_low_r;
    logic                                       step_up_r;
    logic                                       step_down_r;
    level_t                                     decide_level;
    level_t                                     level_nxt;
    level_t                                     level_r          [CORES];
    logic                                       send_r;
    logic                                       throttle_valid_r;
    logic            [       CORES*LEVEL_W-1:0] throttle_level_r;

    // Interval timer
    assign enabled = i_config.interval != '0;
    assign busy = select_valid_r || operand_valid_r || decide_valid_r || send_r;
    assign interval_end = enabled && !busy && timer_r >= i_config.interval;

    // The timer counts the cycles of the interval so far, the current one included
    always_ff @(posedge i_clk) begin
      if (!i_rst_n || !enabled) begin
        timer_r <= '0;
      end else if (interval_end) begin
        timer_r <= 32'd1;
      end else if (timer_r != '1) begin
        timer_r <= timer_r + 32'd1;
      end
    end

    // Event decode
    assign victim_hash_a = filter_hash_a(i_event.victim_line);
    assign victim_hash_b = filter_hash_b(i_event.victim_line);
    assign miss_hash_a = filter_hash_a(i_event.line);
    assign miss_hash_b = filter_hash_b(i_event.line);

    assign count_fill = i_event_valid && i_event.prefetch_alloc;
    assign insert_victim = count_fill && i_event.victim_valid;
    assign count_used = i_event_valid && i_event.used;
    assign count_late = i_event_valid && i_event.late;

    // An event in the interval's last cycle belongs to the next interval, so its lookup must
    // not see the filter that is being cleared
    assign count_pollution = i_event_valid && i_event.demand_miss && !interval_end
        && filter_r[i_event.core][miss_hash_a] && filter_r[i_event.core][miss_hash_b];

    // Counters, restarted with the current event at an interval end
    always_ff @(posedge i_clk) begin
      if (!i_rst_n || !enabled) begin
        for (int core = 0; core < CORES; core++) begin
          fills_r[core] <= '0;
          used_r[core] <= '0;
          late_r[core] <= '0;
          pollution_r[core] <= '0;
        end
      end else if (interval_end) begin
        for (int core = 0; core < CORES; core++) begin
          fills_r[core] <= FEEDBACK_COUNT_W'(count_fill && i_event.core == CORE_W'(core));
          used_r[core] <= FEEDBACK_COUNT_W'(count_used && i_event.used_core == CORE_W'(core));
          late_r[core] <= FEEDBACK_COUNT_W'(count_late && i_event.late_core == CORE_W'(core));
          pollution_r[core] <= '0;
        end
      end else begin
        if (count_fill) begin
          fills_r[i_event.core] <= saturating_increment(fills_r[i_event.core]);
        end
        if (count_used) begin
          used_r[i_event.used_core] <= saturating_increment(used_r[i_event.used_core]);
        end
        if (count_late) begin
          late_r[i_event.late_core] <= saturating_increment(late_r[i_event.late_core]);
        end
        if (count_pollution) begin
          pollution_r[i_event.core] <= saturating_increment(pollution_r[i_event.core]);
        end
      end
    end

    // Filters
    always_ff @(posedge i_clk) begin
      if (!i_rst_n || !enabled) begin
        for (int core = 0; core < CORES; core++) begin
          filter_r[core] <= '0;
        end
      end else begin
        if (interval_end) begin
          for (int core = 0; core < CORES; core++) begin
            filter_r[core] <= '0;
          end
        end
        if (insert_victim) begin
          filter_r[i_event.core][victim_hash_a] <= 1'b1;
          filter_r[i_event.core][victim_hash_b] <= 1'b1;
        end
      end
    end

    // Last interval's counts
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        for (int core = 0; core < CORES; core++) begin
          last_fills_r[core] <= '0;
          last_used_r[core] <= '0;
          last_late_r[core] <= '0;
          last_pollution_r[core] <= '0;
        end
      end else if (interval_end) begin
        last_fills_r <= fills_r;
        last_used_r <= used_r;
        last_late_r <= late_r;
        last_pollution_r <= pollution_r;
      end
    end

    // Stage 1, one core per cycle
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        select_valid_r <= 1'b0;
        select_core_r  <= '0;
      end else if (interval_end) begin
        select_valid_r <= 1'b1;
        select_core_r  <= '0;
      end else if (select_valid_r) begin
        select_valid_r <= select_core_r != CORE_W'(CORES - 1);
        select_core_r  <= select_core_r + CORE_W'(1);
      end
    end

    // The products are formed in carry-save form as the counts are selected, and compared in
    // the next stage.
    assign select_fills = last_fills_r[select_core_r];
    assign select_used = last_used_r[select_core_r];
    assign select_late = last_late_r[select_core_r];
    assign select_pollution = last_pollution_r[select_core_r];

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        operand_valid_r <= 1'b0;
        operand_core_r  <= '0;
      end else begin
        operand_valid_r <= select_valid_r;
        operand_core_r  <= select_core_r;
      end
    end

    logic           operand_no_fills_r;
    split_product_t used_scaled_r;
    split_product_t late_scaled_r;
    split_product_t pollution_scaled_r;
    split_product_t fills_low_r;
    split_product_t fills_high_r;
    split_product_t fills_pollution_r;
    split_product_t used_late_r;

    always_ff @(posedge i_clk) begin
      operand_no_fills_r <= select_fills == '0;
      used_scaled_r <= scale(select_used, HUNDRED);
      late_scaled_r <= scale(select_late, HUNDRED);
      pollution_scaled_r <= scale(select_pollution, HUNDRED);
      fills_low_r <= scale(select_fills, i_config.accuracy_low);
      fills_high_r <= scale(select_fills, i_config.accuracy_high);
      fills_pollution_r <= scale(select_fills, i_config.pollution_high);
      used_late_r <= scale(select_used, i_config.late_high);
    end

    // Stage 2, ratios compared as products
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        decide_valid_r <= 1'b0;
        decide_core_r <= '0;
        no_fills_r <= 1'b0;
        accuracy_low_r <= 1'b0;
        step_up_r <= 1'b0;
        step_down_r <= 1'b0;
      end else begin
        decide_valid_r <= operand_valid_r;
        decide_core_r <= operand_core_r;
        no_fills_r <= operand_no_fills_r;
        accuracy_low_r <= !at_least(used_scaled_r, fills_low_r);
        step_up_r <= at_least(used_scaled_r, fills_high_r) && at_least(late_scaled_r, used_late_r);
        step_down_r <= at_least(pollution_scaled_r, fills_pollution_r);
      end
    end

    // Stage 3, level step
    assign decide_level = level_r[decide_core_r];

    always_comb begin
      level_nxt = decide_level;
      if (no_fills_r) begin
        level_nxt = decide_level;
      end else if (accuracy_low_r) begin
        level_nxt = i_config.min_level;
      end else if (step_up_r) begin
        if (decide_level != LEVEL_MAX) begin
          level_nxt = decide_level + LEVEL_W'(1);
        end
      end else if (step_down_r) begin
        if (decide_level > i_config.min_level) begin
          level_nxt = decide_level - LEVEL_W'(1);
        end
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        for (int core = 0; core < CORES; core++) begin
          level_r[core] <= LEVEL_MAX;
        end
        send_r <= 1'b0;
      end else begin
        if (decide_valid_r) begin
          level_r[decide_core_r] <= level_nxt;
        end
        send_r <= decide_valid_r && decide_core_r == CORE_W'(CORES - 1);
      end
    end

    // Sideband, every level at once
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        throttle_valid_r <= 1'b0;
        throttle_level_r <= '1;
      end else begin
        throttle_valid_r <= send_r;
        if (send_r) begin
          for (int core = 0; core < CORES; core++) begin
            throttle_level_r[core*LEVEL_W+:LEVEL_W] <= level_r[core];
          end
        end
      end
    end

    assign o_throttle_valid = throttle_valid_r && i_rst_n;
    assign o_throttle_level = throttle_level_r;

    always_comb begin
      for (int core = 0; core < CORES; core++) begin
        o_status[core].fills = last_fills_r[core];
        o_status[core].used = last_used_r[core];
        o_status[core].late = last_late_r[core];
        o_status[core].pollution = last_pollution_r[core];
        o_status[core].level = throttle_level_r[core*LEVEL_W+:LEVEL_W];
      end
    end

    // Evaluation timing
    a_strobe_after_evaluation :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        interval_end |-> ##20 o_throttle_valid);

    a_strobe_only_after_evaluation :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !interval_end [* 20] |=> !o_throttle_valid);

    a_single_strobe :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_throttle_valid |=> !o_throttle_valid);

    a_no_strobe_in_reset :
    assert property (@(posedge i_clk) !i_rst_n |-> !o_throttle_valid);

    a_levels_sent_with_strobe :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
        i_rst_n
    ) && $changed(
        o_throttle_level
    ) |-> o_throttle_valid);

    // One step at a time, except the drop to the minimum
    a_level_step :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) decide_valid_r |->
        level_nxt == decide_level || level_nxt == i_config.min_level
        || (decide_level != LEVEL_MAX && level_nxt == decide_level + LEVEL_W'(1))
        || (decide_level != '0 && level_nxt == decide_level - LEVEL_W'(1)));

    // Counters only grow within an interval, so they saturate rather than wrap
    typedef feedback_count_t [CORES-1:0] count_vector_t;

    function automatic logic no_decrease(input count_vector_t now_value,
                                         input count_vector_t past_value);
      logic grown = 1'b1;
      for (int core = 0; core < CORES; core++) begin
        grown &= now_value[core] >= past_value[core];
      end
      return grown;
    endfunction

    count_vector_t fills_vector;
    count_vector_t used_vector;
    count_vector_t late_vector;
    count_vector_t pollution_vector;

    always_comb begin
      for (int core = 0; core < CORES; core++) begin
        fills_vector[core] = fills_r[core];
        used_vector[core] = used_r[core];
        late_vector[core] = late_r[core];
        pollution_vector[core] = pollution_r[core];
      end
    end

    a_fills_saturate :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        enabled && !interval_end |=> no_decrease(
        fills_vector, $past(fills_vector)
    ));

    a_used_saturate :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        enabled && !interval_end |=> no_decrease(
        used_vector, $past(used_vector)
    ));

    a_late_saturate :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        enabled && !interval_end |=> no_decrease(
        late_vector, $past(late_vector)
    ));

    a_pollution_saturate :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        enabled && !interval_end |=> no_decrease(
        pollution_vector, $past(pollution_vector)
    ));

  end else begin : g_no_feedback

    // Levels rest at the maximum and the strobe never fires
    logic unused_inputs;
    assign unused_inputs = ^{i_config, i_event_valid, i_event};

    assign o_throttle_valid = 1'b0;
    assign o_throttle_level = '1;

    always_comb begin
      for (int core = 0; core < CORES; core++) begin
        o_status[core] = '0;
        o_status[core].level = LEVEL_MAX;
      end
    end

    a_no_strobe :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !o_throttle_valid && o_throttle_level == '1);

  end

  // Carry-save product. Synthesis builds a multiplier as a carry chain, so we add the shifted
  // rows with full adders only and leave the one carry chain to the compare.
  function automatic split_product_t scale(input feedback_count_t count, input percent_t percent);
    split_product_t product;
    split_word_t    row;
    split_word_t    sum;
    product.sum   = percent[0] ? SPLIT_W'(count) : '0;
    product.carry = percent[1] ? SPLIT_W'(count) << 1 : '0;
    for (int i = 2; i < FEEDBACK_PERCENT_W; i++) begin
      row = percent[i] ? SPLIT_W'(count) << i : '0;
      sum = product.sum ^ product.carry ^ row;
      product.carry = ((product.sum & product.carry) | (product.sum & row) |
                       (product.carry & row)) << 1;
      product.sum = sum;
    end
    return product;
  endfunction

  // Whether one product is at least another. Both are below 2^(SPLIT_W-1), so the top bit
  // of their difference in SPLIT_W bits is its sign. The negated sum and carry each add one.
  function automatic logic at_least(input split_product_t a, input split_product_t b);
    split_word_t first_sum;
    split_word_t first_carry;
    split_word_t second_sum;
    split_word_t second_carry;
    split_word_t difference;
    first_sum = a.sum ^ a.carry ^ ~b.sum;
    first_carry = (((a.sum & a.carry) | (a.sum & ~b.sum) | (a.carry & ~b.sum)) << 1) | SPLIT_W'(1);
    second_sum = first_sum ^ first_carry ^ ~b.carry;
    second_carry = (((first_sum & first_carry) | (first_sum & ~b.carry) |
                     (first_carry & ~b.carry)) << 1) | SPLIT_W'(1);
    difference = second_sum + second_carry;
    return !difference[SPLIT_W-1];
  endfunction

endmodule
