// The insertion predictor holds 16K saturating 3-bit counters, eight to a word, in two RAM copies.
// Lookups read one copy and training reads the other, and every update writes its merged word to
// both copies three cycles after the request. Words still in flight are forwarded to a younger
// update of the same word, and a lookup that meets a write to its word takes the written word.
module crl_predictor
  import crl_pkg::*;
(
    input  logic i_clk,
    input  logic i_rst_n,
    output logic o_init_done,

    // Lookup at T0, result at T1
    input  logic        i_lookup_valid,
    input  pred_index_t i_lookup_index,
    output logic        o_lookup_distant,

    // Training at T3
    input logic        i_train_valid,
    input pred_index_t i_train_index,
    input logic        i_train_increment
);

  localparam pred_counter_t COUNTER_MAX = '1;

  // Init walk
  pred_addr_t walk_addr_r;
  logic       init_done_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      walk_addr_r <= '0;
      init_done_r <= 1'b0;
    end else if (!init_done_r) begin
      walk_addr_r <= walk_addr_r + pred_addr_t'(1);
      init_done_r <= walk_addr_r == pred_addr_t'(PRED_WORDS - 1);
    end
  end

  assign o_init_done = init_done_r;

  // Request register
  // The index comes out of the T3 decision, so we register it before it reaches the RAM address.
  logic       request_valid_r;
  pred_addr_t request_addr_r;
  pred_slot_t request_slot_r;
  logic       request_increment_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      request_valid_r <= 1'b0;
    end else begin
      request_valid_r <= i_train_valid && init_done_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_train_valid) begin
      request_addr_r      <= i_train_index.addr;
      request_slot_r      <= i_train_index.slot;
      request_increment_r <= i_train_increment;
    end
  end

  // Update stage
  logic          update_valid_r;
  pred_addr_t    update_addr_r;
  pred_slot_t    update_slot_r;
  logic          update_increment_r;
  logic          update_from_write_r;
  logic          update_from_last_r;
  pred_word_t    train_rd_data;
  pred_word_t    update_base;
  pred_counter_t update_old;
  pred_counter_t update_new;
  pred_word_t    update_word;

  // Write stage, and the word written in the cycle before
  logic          write_valid_r;
  pred_addr_t    write_addr_r;
  pred_slot_t    write_slot_r;
  pred_word_t    write_word_r;
  pred_word_t    last_word_r;

  // The read of the training copy misses the two older updates still in flight. The one in the
  // update stage is taken from the write register next cycle, and the one writing now (whose
  // read data will be unknown) from the last-word register.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      update_valid_r <= 1'b0;
    end else begin
      update_valid_r <= request_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (request_valid_r) begin
      update_addr_r       <= request_addr_r;
      update_slot_r       <= request_slot_r;
      update_increment_r  <= request_increment_r;
      update_from_write_r <= update_valid_r && update_addr_r == request_addr_r;
      update_from_last_r  <= write_valid_r && write_addr_r == request_addr_r;
    end
  end

  always_comb begin
    if (update_from_write_r) begin
      update_base = write_word_r;
    end else if (update_from_last_r) begin
      update_base = last_word_r;
    end else begin
      update_base = train_rd_data;
    end

    update_old = update_base[update_slot_r];
    if (update_increment_r) begin
      update_new = (update_old == COUNTER_MAX) ? update_old : update_old + pred_counter_t'(1);
    end else begin
      update_new = (update_old == '0) ? update_old : update_old - pred_counter_t'(1);
    end

    update_word = update_base;
    update_word[update_slot_r] = update_new;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_valid_r <= 1'b0;
    end else begin
      write_valid_r <= update_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (update_valid_r) begin
      write_addr_r <= update_addr_r;
      write_slot_r <= update_slot_r;
      write_word_r <= update_word;
    end
    if (write_valid_r) begin
      last_word_r <= write_word_r;
    end
  end

  // Shared write port
  logic       ram_wr_en;
  pred_addr_t ram_wr_addr;
  pred_word_t ram_wr_data;
  pred_word_t ram_wr_mask;

  always_comb begin
    ram_wr_mask = '0;
    if (!init_done_r) begin
      ram_wr_en   = 1'b1;
      ram_wr_addr = walk_addr_r;
      ram_wr_data = '0;
      ram_wr_mask = '1;
    end else begin
      ram_wr_en                 = write_valid_r;
      ram_wr_addr               = write_addr_r;
      ram_wr_data               = write_word_r;
      ram_wr_mask[write_slot_r] = COUNTER_MAX;
    end
  end

  // Counter copies
  pred_word_t lookup_rd_data;

  crl_ram_1r1w #(
      .DEPTH(PRED_WORDS),
      .WIDTH($bits(pred_word_t))
  ) u_lookup_copy (
      .i_clk    (i_clk),
      .i_rd_en  (i_lookup_valid),
      .i_rd_addr(i_lookup_index.addr),
      .o_rd_data(lookup_rd_data),
      .i_wr_en  (ram_wr_en),
      .i_wr_addr(ram_wr_addr),
      .i_wr_data(ram_wr_data),
      .i_wr_mask(ram_wr_mask)
  );

  crl_ram_1r1w #(
      .DEPTH(PRED_WORDS),
      .WIDTH($bits(pred_word_t))
  ) u_train_copy (
      .i_clk    (i_clk),
      .i_rd_en  (request_valid_r),
      .i_rd_addr(request_addr_r),
      .o_rd_data(train_rd_data),
      .i_wr_en  (ram_wr_en),
      .i_wr_addr(ram_wr_addr),
      .i_wr_data(ram_wr_data),
      .i_wr_mask(ram_wr_mask)
  );

  // Lookup result
  // A lookup of the word being written gets unknown read data, so we keep the written counter.
  pred_slot_t lookup_slot_r;
  logic       lookup_forward_r;
  logic       lookup_forward_distant_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lookup_forward_r <= 1'b0;
    end else begin
      lookup_forward_r <= i_lookup_valid && ram_wr_en && ram_wr_addr == i_lookup_index.addr;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_lookup_valid) begin
      lookup_slot_r            <= i_lookup_index.slot;
      lookup_forward_distant_r <= ram_wr_data[i_lookup_index.slot] == '0;
    end
  end

  assign o_lookup_distant = lookup_forward_r ? lookup_forward_distant_r :
      lookup_rd_data[lookup_slot_r] == '0;

  // Assertions
`ifndef SYNTHESIS
  a_train_after_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_train_valid |-> init_done_r);

  a_walk_from_zero :
  assert property (@(posedge i_clk) !$past(
      i_rst_n
  ) && i_rst_n |-> walk_addr_r == '0 && !init_done_r);

  a_walk_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !init_done_r |=> init_done_r || walk_addr_r == $past(
      walk_addr_r
  ) + pred_addr_t'(1));

  a_walk_ends_on_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !init_done_r |=> !init_done_r || $past(
      walk_addr_r
  ) == pred_addr_t'(PRED_WORDS - 1));

  a_init_done_holds :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) init_done_r |=> init_done_r);

  a_walk_clears :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !init_done_r |-> ram_wr_en && ram_wr_addr == walk_addr_r && ram_wr_data == '0);

  a_one_update :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ram_wr_en && init_done_r |-> ram_wr_mask == pred_word_t'(COUNTER_MAX) << (PRED_COUNTER_W *
      write_slot_r));

  // Shadow counters, updated in request order when a request is taken
  localparam int unsigned WRITE_DELAY = 3;
  localparam int unsigned LAST_STAGE = WRITE_DELAY - 1;

  pred_word_t shadow_r                [ PRED_WORDS];
  pred_word_t shadow_visible_r        [ PRED_WORDS];
  logic       shadow_valid_r          [WRITE_DELAY];
  pred_addr_t shadow_addr_r           [WRITE_DELAY];
  pred_word_t shadow_word_r           [WRITE_DELAY];
  pred_word_t shadow_next;
  pred_word_t shadow_lookup_word;
  logic       shadow_lookup_check_r;
  logic       shadow_lookup_distant_r;

  always_comb begin
    shadow_next = shadow_r[i_train_index.addr];
    if (i_train_increment) begin
      if (shadow_next[i_train_index.slot] != COUNTER_MAX) begin
        shadow_next[i_train_index.slot] += pred_counter_t'(1);
      end
    end else if (shadow_next[i_train_index.slot] != '0) begin
      shadow_next[i_train_index.slot] -= pred_counter_t'(1);
    end

    shadow_lookup_word = shadow_visible_r[i_lookup_index.addr];
    if (shadow_valid_r[LAST_STAGE] && shadow_addr_r[LAST_STAGE] == i_lookup_index.addr) begin
      shadow_lookup_word = shadow_word_r[LAST_STAGE];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int word = 0; word < PRED_WORDS; word++) begin
        shadow_r[word]         <= '0;
        shadow_visible_r[word] <= '0;
      end
      for (int stage = 0; stage < WRITE_DELAY; stage++) begin
        shadow_valid_r[stage] <= 1'b0;
      end
      shadow_lookup_check_r <= 1'b0;
    end else begin
      if (i_train_valid) begin
        shadow_r[i_train_index.addr] <= shadow_next;
      end
      shadow_valid_r[0] <= i_train_valid;
      shadow_addr_r[0]  <= i_train_index.addr;
      shadow_word_r[0]  <= shadow_next;
      for (int stage = 1; stage < WRITE_DELAY; stage++) begin
        shadow_valid_r[stage] <= shadow_valid_r[stage-1];
        shadow_addr_r[stage]  <= shadow_addr_r[stage-1];
        shadow_word_r[stage]  <= shadow_word_r[stage-1];
      end
      if (shadow_valid_r[LAST_STAGE]) begin
        shadow_visible_r[shadow_addr_r[LAST_STAGE]] <= shadow_word_r[LAST_STAGE];
      end
      shadow_lookup_check_r   <= i_lookup_valid && init_done_r;
      shadow_lookup_distant_r <= shadow_lookup_word[i_lookup_index.slot] == '0;
    end
  end

  a_no_lost_update :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      write_valid_r |-> shadow_valid_r[LAST_STAGE] && write_addr_r == shadow_addr_r[LAST_STAGE] &&
      write_word_r == shadow_word_r[LAST_STAGE]);

  a_lookup_sees_updates :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      shadow_lookup_check_r |-> o_lookup_distant == shadow_lookup_distant_r);
`endif

endmodule
