// Status side of the APB register file: the statistics counters, the replay and visit counts,
// the sticky errors with their address, the maintenance status and the interrupt. Every event
// is registered once before it reaches its counter, and every counter has its own incrementer.
module crl_regs_status
  import crl_pkg::*;
  import crl_regs_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Events from the units
    input stat_event_t i_stat,
    input logic        i_replay_event,
    input logic        i_maint_visit,
    input logic        i_maint_complete,
    input logic        i_write_error,
    input line_addr_t  i_write_error_line,
    input logic        i_fill_error,
    input line_addr_t  i_fill_error_line,

    // Writes decoded by the configuration block
    input logic               i_counter_clear,
    input logic [ERROR_W-1:0] i_error_clear,
    input logic               i_done_clear,
    input logic               i_refused_clear,
    input logic               i_maint_request,
    input logic               i_maint_start,
    input logic [  IRQ_W-1:0] i_irq_enable,

    output logic       [COUNT_W-1:0] o_count        [COUNT_KINDS][PARTS],
    output logic       [COUNT_W-1:0] o_replay_count,
    output logic       [COUNT_W-1:0] o_visit_count,
    output logic       [ERROR_W-1:0] o_error,
    output line_addr_t               o_error_line,
    output logic                     o_maint_done,
    output logic                     o_maint_refused,
    output logic                     o_irq
);

  // Error capture
  logic        [    ERROR_W-1:0] error_r;
  logic        [    ERROR_W-1:0] error_kept;
  logic        [    ERROR_W-1:0] error_set;
  line_addr_t                    error_line_r;

  // Maintenance status
  logic                          maint_done_r;
  logic                          maint_refused_r;
  logic                          visit_r;
  logic        [    COUNT_W-1:0] visit_count_r;

  // Counters
  logic                          replay_r;
  logic        [    COUNT_W-1:0] replay_count_r;
  stat_event_t                   stat_r;
  logic        [COUNT_KINDS-1:0] stat_kinds;
  logic        [    COUNT_W-1:0] count_r         [COUNT_KINDS] [PARTS];
  logic        [    COUNT_W-1:0] count_next      [COUNT_KINDS] [PARTS];
  logic        [      PARTS-1:0] count_enable    [COUNT_KINDS];

  // Sticky errors
  assign error_set  = {i_fill_error, i_write_error};
  assign error_kept = error_r & ~i_error_clear;

  // A new error wins over a clear in the same cycle, so it is never lost. The address is
  // taken only when no error stays recorded, and a write error beats a fill error.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      error_r      <= '0;
      error_line_r <= '0;
    end else begin
      error_r <= error_kept | error_set;
      if (error_kept == '0 && i_write_error) begin
        error_line_r <= i_write_error_line;
      end else if (error_kept == '0 && i_fill_error) begin
        error_line_r <= i_fill_error_line;
      end
    end
  end

  assign o_error = error_r;
  assign o_error_line = error_line_r;

  // Maintenance status. As for the errors, a bit set by the engine or a refusal in the cycle
  // of its clear stays set.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      maint_done_r    <= 1'b0;
      maint_refused_r <= 1'b0;
    end else begin
      maint_done_r <= (maint_done_r && !i_done_clear && !i_maint_start) || i_maint_complete;
      maint_refused_r <= (maint_refused_r && !i_refused_clear) || (i_maint_request && !i_maint_start);
    end
  end

  assign o_maint_done = maint_done_r;
  assign o_maint_refused = maint_refused_r;
  assign o_irq = i_rst_n && (|(error_r & i_irq_enable[ERROR_W-1:0]) || (maint_done_r && i_irq_enable[ERROR_W]));

  // Maintenance ops sent into the tag pipeline since the last accepted start
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      visit_r <= 1'b0;
    end else begin
      visit_r <= i_maint_visit;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_maint_start) begin
      visit_count_r <= '0;
    end else if (visit_r) begin
      visit_count_r <= visit_count_r + COUNT_W'(1);
    end
  end

  assign o_visit_count = visit_count_r;

  // Replays of the tag pipeline, registered like the other events
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      replay_r <= 1'b0;
    end else begin
      replay_r <= i_replay_event;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_counter_clear) begin
      replay_count_r <= '0;
    end else if (replay_r) begin
      replay_count_r <= replay_count_r + COUNT_W'(1);
    end
  end

  assign o_replay_count = replay_count_r;

  // Statistics
  assign stat_kinds = {stat_r.writeback, stat_r.eviction, stat_r.miss, stat_r.hit};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stat_r <= '0;
    end else begin
      stat_r <= i_stat;
    end
  end

  // Every counter increments in parallel with the event decode, so no partition mux sits in
  // front of a 32-bit carry chain
  always_comb begin
    for (int kind = 0; kind < COUNT_KINDS; kind++) begin
      for (int part = 0; part < PARTS; part++) begin
        count_enable[kind][part] = stat_r.valid && stat_kinds[kind] && (stat_r.part == part_t'(part));
        count_next[kind][part] = count_r[kind][part] + COUNT_W'(1);
      end
    end
  end

  // A clear drops the registered event, which was decided before the clear's access cycle
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_counter_clear) begin
      for (int kind = 0; kind < COUNT_KINDS; kind++) begin
        for (int part = 0; part < PARTS; part++) begin
          count_r[kind][part] <= '0;
        end
      end
    end else begin
      for (int kind = 0; kind < COUNT_KINDS; kind++) begin
        for (int part = 0; part < PARTS; part++) begin
          if (count_enable[kind][part]) begin
            count_r[kind][part] <= count_next[kind][part];
          end
        end
      end
    end
  end

  assign o_count = count_r;

`ifndef SYNTHESIS
  // An error stays recorded until its clear, and a new one is always recorded
  a_error_sticky :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 1'b1 |=> (error_r & $past(
      error_kept | error_set
  )) == $past(
      error_kept | error_set
  ));

  a_error_cause :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 1'b1 |=> (error_r & ~$past(
      error_r | error_set
  )) == '0);

  // Counters step by one event a cycle
  a_replay_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !i_counter_clear |=> replay_count_r == $past(
      replay_count_r
  ) + COUNT_W'($past(
      replay_r
  )));

  a_visit_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !i_maint_start |=> visit_count_r == $past(
      visit_count_r
  ) + COUNT_W'($past(
      visit_r
  )));

  // The expected count is kept in a register of its own, because Verilator samples $past of
  // the decoded enable after the edge
  for (genvar kind = 0; kind < COUNT_KINDS; kind++) begin : g_count_checks
    for (genvar part = 0; part < PARTS; part++) begin : g_part
      logic [COUNT_W-1:0] count_expected_r;
      logic               count_checked_r;

      always_ff @(posedge i_clk) begin
        count_checked_r  <= i_rst_n && !i_counter_clear;
        count_expected_r <= count_r[kind][part] + COUNT_W'(count_enable[kind][part]);
      end

      a_count_step :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          count_checked_r |-> count_r[kind][part] == count_expected_r);
    end
  end

  // A refusal is only recorded for a request that was not started
  a_refused_cause :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $rose(
      maint_refused_r
  ) |-> $past(
      i_maint_request && !i_maint_start
  ));

  a_no_irq_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_irq);
`endif

endmodule
