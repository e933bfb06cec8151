// Unit testbench of the maintenance engine and its registers
module tb_maint;
  import crl_pkg::*;

  parameter int unsigned SETS = 32;

  localparam int SET_W = $clog2(SETS);
  localparam int MAX_ERRORS_SHOWN = 20;
  localparam int COMMAND_TIMEOUT = 200000;
  localparam int PARTS_USED = 4;
  localparam int WALK_ENTRIES = 4;

  localparam logic [11:0] REG_VERSION = 12'h004;
  localparam logic [11:0] REG_IRQ_ENABLE = 12'h018;
  localparam logic [11:0] REG_COUNTER_CLEAR = 12'h01c;
  localparam logic [11:0] REG_PIPE_REPLAYS = 12'h02c;
  localparam logic [11:0] REG_MAINT_CMD = 12'h100;
  localparam logic [11:0] REG_MAINT_TARGET = 12'h104;
  localparam logic [11:0] REG_MAINT_STATUS = 12'h108;
  localparam logic [11:0] REG_MAINT_VISITS = 12'h10c;

  localparam int STATUS_BUSY = 1;
  localparam int STATUS_DONE = 2;
  localparam int STATUS_REFUSED = 4;

  logic clk = 1'b0;
  logic rst_n;

  always #5 clk = ~clk;

  // APB
  logic                                 psel;
  logic                                 penable;
  logic                                 pwrite;
  logic             [   APB_ADDR_W-1:0] paddr;
  logic             [   APB_DATA_W-1:0] pwdata;
  logic             [              3:0] pstrb;
  logic                                 pready;
  logic             [   APB_DATA_W-1:0] prdata;
  logic                                 pslverr;

  // Register file surroundings
  // verilator lint_off UNUSEDSIGNAL
  config_t                              cfg;
  feedback_config_t                     feedback_cfg;
  // verilator lint_on UNUSEDSIGNAL
  logic                                 init_done;
  occupancy_t                           occupancy        [      PARTS];
  feedback_status_t                     feedback_status  [      CORES];
  logic                                 replay_event;
  logic                                 irq;

  // Registers to engine
  logic                                 start;
  maint_kind_e                          kind;
  maint_scope_e                         scope;
  set_t                                 target_set;
  way_t                                 target_way;
  part_t                                target_part;
  logic                                 busy;
  logic                                 complete;

  // Engine to the stand-ins
  logic             [TABLE_ENTRIES-1:0] write_entries;
  logic                                 write_parked;
  logic                                 result_valid;
  t3_result_t                           result;
  logic                                 maint_valid;
  maint_op_t                            maint_op;
  logic                                 maint_grant;
  logic                                 maint_done_valid;
  way_mask_t                            maint_remaining;
  logic                                 keep_wbb;
  wbb_status_t                          wbb_status       [WBB_ENTRIES];
  maint_report_t                        maint_report;
  tag_write_t                           tag_write;
  mshr_status_t                         mshr_status      [       WAYS];
  fill_status_t                         fill_status      [ FILL_SLOTS];
  logic                                 walk_held;

  crl_regs #(
      .SETS (SETS),
      .MSHRS(16)
  ) u_regs (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_apb_psel        (psel),
      .i_apb_penable     (penable),
      .i_apb_pwrite      (pwrite),
      .i_apb_paddr       (paddr),
      .i_apb_pwdata      (pwdata),
      .i_apb_pstrb       (pstrb),
      .i_apb_pprot       (3'd0),
      .o_apb_pready      (pready),
      .o_apb_prdata      (prdata),
      .o_apb_pslverr     (pslverr),
      .o_config          (cfg),
      .o_feedback_config (feedback_cfg),
      .i_init_done       (init_done),
      .i_stat            ('0),
      .i_occupancy       (occupancy),
      .i_write_error     (1'b0),
      .i_write_error_line('0),
      .i_fill_error      (1'b0),
      .i_fill_error_line ('0),
      .i_feedback_status (feedback_status),
      .i_replay_event    (replay_event),
      .i_maint_visit     (maint_grant),
      .o_maint_start     (start),
      .o_maint_kind      (kind),
      .o_maint_scope     (scope),
      .o_maint_set       (target_set),
      .o_maint_way       (target_way),
      .o_maint_part      (target_part),
      .i_maint_busy      (busy),
      .i_maint_complete  (complete),
      .o_irq             (irq)
  );

  crl_maint #(
      .SETS (SETS),
      .MSHRS(WAYS)
  ) dut (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_start           (start),
      .i_kind            (kind),
      .i_scope           (scope),
      .i_set             (target_set),
      .i_way             (target_way),
      .i_part            (target_part),
      .o_busy            (busy),
      .o_complete        (complete),
      .i_write_entries   (write_entries),
      .i_write_parked    (write_parked),
      .i_result_valid    (result_valid),
      .i_result          (result),
      .o_maint_valid     (maint_valid),
      .o_maint_op        (maint_op),
      .i_maint_grant     (maint_grant),
      .i_maint_done_valid(maint_done_valid),
      .i_maint_remaining (maint_remaining),
      .i_maint_report    (maint_report),
      .i_tag_write       (tag_write),
      .o_maint_keep_wbb  (keep_wbb),
      .i_mshr_status     (mshr_status),
      .i_fill_status     (fill_status),
      .i_wbb_status      (wbb_status),
      .i_walk_held       (walk_held)
  );

  always_comb begin
    for (int p = 0; p < PARTS; p++) occupancy[p] = '0;
    for (int c = 0; c < CORES; c++) feedback_status[c] = '0;
  end

  // Knobs of the stand-ins, set per test
  int p_grant = 60;
  int p_traffic = 0;
  int p_write = 0;
  int p_result = 40;
  int p_wbb_traffic = 0;
  int p_replay = 0;
  int p_traffic_fill = 0;
  int latency_min = 4;
  int latency_max = 7;
  int drain_min = 5;
  int drain_max = 40;
  int wbb_delay = 1;
  bit hold_wbb = 1'b0;
  bit result_at_start = 1'b0;
  int reused_entry = -1;

  // Stand-in cache contents
  bit m_valid[SETS][WAYS];
  bit m_dirty[SETS][WAYS];
  int m_part[SETS][WAYS];
  int m_fill[SETS][WAYS];
  bit m_noted[SETS][WAYS];
  bit m_touched[SETS][WAYS];
  int m_visits[SETS];
  int m_decided[SETS];
  int m_recorded[SETS];

  // Stand-in tag pipeline, one op in flight
  bit pipe_busy;
  int pipe_count;
  maint_op_t pipe_op;
  logic grant_ok;

  // Stand-in WBB. An entry is busy while its timer runs, and an allocation shows after
  // wbb_delay cycles.
  int w_timer[WBB_ENTRIES];
  int w_show[WBB_ENTRIES];
  bit [WBB_ENTRIES-1:0] w_must;
  int maint_writebacks;

  // The walk's entries, its claim and the entry held for it
  bit [WBB_ENTRIES-1:0] w_walk;
  bit w_claim;
  int w_held;
  int claims_held;
  int claims_used;

  // Stand-in request table
  typedef enum int {
    ENTRY_FREE,
    ENTRY_WRITE,
    ENTRY_CLOSING
  } entry_e;
  entry_e e_state[TABLE_ENTRIES];
  int e_closing[TABLE_ENTRIES];
  bit [TABLE_ENTRIES-1:0] e_must;
  int gate_ready_cycle;

  // Stand-in AW skid register: a write parked there enters the table later
  int p_park = 0;
  bit parked;
  int parked_timer;
  bit park_must;
  int parks_waited;
  int parked_entry = -1;
  int parked_hold_until;
  int gate_snapshot;
  int results_at_start;

  // Command in progress, as the testbench sees it
  bit cmd_active;
  maint_kind_e cmd_kind;
  maint_scope_e cmd_scope;
  int cmd_set;
  int cmd_way;
  int cmd_part;
  int cmd_start_cycle;
  bit walk_started;
  bit walk_ended;
  int walk_end_cycle;
  int exp_set;
  way_mask_t exp_ways;
  bit exp_first;
  way_mask_t exp_pending;
  bit exp_wbb_wait;
  int grants;
  int empty_ends;
  int complete_count;
  int same_cycle_clears;
  int replays_seen;

  longint cycle;
  int errors;
  int passed;
  int failed;

  function automatic void error(string text);
    errors++;
    if (errors <= MAX_ERRORS_SHOWN) $display("ERROR at cycle %0d: %s", cycle, text);
  endfunction

  function automatic bit chance(int percent);
    return $urandom_range(99) < percent;
  endfunction

  function automatic bit in_scope(int s, int w, maint_scope_e op_scope, int op_part);
    return m_valid[s][w] && (op_scope != SCOPE_PART || m_part[s][w] == op_part);
  endfunction

  function automatic bit wbb_busy(int e);
    return w_timer[e] > 0;
  endfunction

  function automatic int wbb_take();
    for (int e = 0; e < WBB_ENTRIES; e++) begin
      if (!wbb_busy(e) && e != w_held) begin
        w_timer[e] = $urandom_range(drain_max, drain_min) + wbb_delay;
        w_show[e]  = wbb_delay;
        return e;
      end
    end
    return -1;
  endfunction

  // One pass of an op over its set: every in-scope clean line and at most one dirty line, and
  // a line with a pending fill waits. The dirty line takes the entry held for the walk, or a
  // free one while the walk has fewer than four. Without an entry nothing changes, every way
  // in scope stays and the walk claims the next entry to free.
  function automatic way_mask_t model_pass(maint_op_t op, output maint_report_t report);
    int s;
    int pick;
    int entry;
    way_mask_t scope_ways;
    way_mask_t left;
    s = int'(op.set);
    pick = -1;
    scope_ways = '0;
    left = '0;
    report = '0;
    report.decided = 1'b1;
    for (int w = 0; w < WAYS; w++) begin
      if (!op.ways[w] || !in_scope(s, w, op.scope, int'(op.part))) continue;
      scope_ways[w] = 1'b1;
      if (m_fill[s][w] > 0) begin
        report.pending[w] = 1'b1;
        replays_seen++;
      end else if (m_dirty[s][w] && op.kind != MAINT_INVALIDATE && pick < 0) begin
        pick = w;
      end
    end
    entry = -1;
    if (pick >= 0) begin
      if (w_held >= 0) begin
        entry  = w_held;
        w_held = -1;
        claims_used++;
        w_timer[entry] = $urandom_range(drain_max, drain_min) + wbb_delay;
        w_show[entry]  = wbb_delay;
      end else if ($countones(w_walk) < WALK_ENTRIES) begin
        entry = wbb_take();
      end
      if (entry < 0) begin
        report.wbb_wait = 1'b1;
        w_claim = 1'b1;
        w_held = -1;
        return scope_ways;
      end
      w_must[entry] = 1'b1;
      w_walk[entry] = 1'b1;
      maint_writebacks++;
    end
    w_held = -1;
    for (int w = 0; w < WAYS; w++) begin
      if (!scope_ways[w]) continue;
      if (report.pending[w]) begin
        left[w] = 1'b1;
      end else if (w == pick) begin
        m_dirty[s][w] = 1'b0;
        if (op.kind == MAINT_FLUSH) m_valid[s][w] = 1'b0;
      end else if (m_dirty[s][w] && op.kind != MAINT_INVALIDATE) begin
        left[w] = 1'b1;
      end else if (op.kind != MAINT_CLEAN) begin
        m_valid[s][w] = 1'b0;
        m_dirty[s][w] = 1'b0;
      end
    end
    return left;
  endfunction

  // Grant offered at random, as when ingress ops take their turn
  assign maint_grant = maint_valid && grant_ok && !pipe_busy && !tag_write.valid;

  // Stand-in tag pipeline, WBB and request table. Everything the engine sees is driven with
  // nonblocking assignments, so the engine samples the values of the cycle that ends.
  always @(posedge clk) begin : stand_in
    int reported;
    reported = -1;
    cycle <= cycle + 1;
    grant_ok <= chance(p_grant);
    maint_done_valid <= 1'b0;
    result_valid <= 1'b0;
    tag_write.valid <= 1'b0;

    if (!rst_n) begin
      pipe_busy <= 1'b0;
      e_must = '0;
      parked = 1'b0;
      park_must = 1'b0;
      w_must = '0;
      w_walk = '0;
      w_claim = 1'b0;
      w_held = -1;
      for (int e = 0; e < TABLE_ENTRIES; e++) e_state[e] = ENTRY_FREE;
      for (int e = 0; e < WBB_ENTRIES; e++) begin
        w_timer[e] = 0;
        w_show[e]  = 0;
      end
    end else begin
      monitor();

      // Fills land
      for (int s = 0; s < SETS; s++) begin
        for (int w = 0; w < WAYS; w++) begin
          if (m_fill[s][w] > 0) m_fill[s][w]--;
        end
      end

      // WBB entries drain, and others arrive with traffic
      for (int e = 0; e < WBB_ENTRIES; e++) begin
        if (w_show[e] > 0) w_show[e]--;
        if (w_timer[e] > 0 && !(hold_wbb && w_must[e])) begin
          w_timer[e]--;
          if (w_timer[e] == 0) begin
            w_must[e] = 1'b0;
            if (w_claim && w_held < 0 && $countones(w_walk) - int'(w_walk[e]) < WALK_ENTRIES) begin
              w_held  = e;
              w_claim = 1'b0;
              claims_held++;
            end
            w_walk[e] = 1'b0;
          end
        end
      end
      if (chance(p_wbb_traffic)) void'(wbb_take());

      // Op into T0
      if (maint_grant) begin
        check_op();
        grants++;
        pipe_busy  <= 1'b1;
        pipe_count <= $urandom_range(latency_max, latency_min);
        pipe_op    <= maint_op;
      end

      // Op out of T3
      if (pipe_busy) begin
        if (pipe_count <= 1) begin : leave
          way_mask_t left;
          maint_report_t report;
          if (chance(p_replay)) begin
            left   = pipe_op.ways;
            report = '0;
          end else begin
            left = model_pass(pipe_op, report);
          end
          pipe_busy <= 1'b0;
          maint_done_valid <= 1'b1;
          maint_remaining <= left;
          maint_report <= report;
          op_done(left, report);
        end else begin
          pipe_count <= pipe_count - 1;
        end
      end

      // Traffic to the cache contents, marked when it lands behind the walk
      if (chance(p_traffic)) begin : traffic
        int s;
        int w;
        s = $urandom_range(SETS - 1);
        w = $urandom_range(WAYS - 1);
        if ((!pipe_busy || int'(pipe_op.set) != s) && m_fill[s][w] == 0) begin
          m_valid[s][w] = 1'b1;
          m_dirty[s][w] = chance(50);
          m_part[s][w]  = $urandom_range(PARTS_USED - 1);
          m_fill[s][w]  = chance(p_traffic_fill) ? $urandom_range(100, 10) : 0;
          if (m_visits[s] > 0) m_touched[s][w] = 1'b1;
          tag_write.valid <= 1'b1;
          tag_write.set   <= set_t'(s);
          tag_write.ways  <= WAYS'(1) << w;
          if (cmd_active && s == exp_set && !exp_first) exp_ways[w] = 1'b0;
        end
      end

      // A reported result drops the entry's bit in the next cycle and frees the entry one
      // cycle after that, as in the request table
      for (int e = 0; e < TABLE_ENTRIES; e++) begin
        if (e_state[e] == ENTRY_CLOSING) begin
          if (e_closing[e] <= 1) e_state[e] = ENTRY_FREE;
          else e_closing[e]--;
        end
      end
      if (result_valid && result.done) begin
        if (e_state[result.entry] != ENTRY_WRITE) error("result for an entry without a write");
        e_state[result.entry]   = ENTRY_CLOSING;
        e_closing[result.entry] = 2;
        if (e_must[result.entry]) begin
          e_must[result.entry] = 1'b0;
          gate_ready_cycle = int'(cycle);
        end
      end
      // A result can be forced into the access cycle of a start
      if (result_at_start) begin : forced
        int pick;
        pick = -1;
        for (int e = 0; e < TABLE_ENTRIES; e++) begin
          if (pick < 0 && e_state[e] == ENTRY_WRITE) pick = e;
        end
        if (pick >= 0) begin
          reused_entry = pick;
          reported = pick;
          result_valid <= 1'b1;
          result.entry <= table_idx_t'(pick);
          result.done <= 1'b1;
          result.wait_kind <= WAIT_NONE;
          result.wait_index <= '0;
        end
        result_at_start = 1'b0;
      end else if (chance(p_result)) begin : report
        int e;
        e = $urandom_range(TABLE_ENTRIES - 1);
        if (e_state[e] == ENTRY_WRITE && !(e == reused_entry && holding_reuse()) &&
            !(e == parked_entry && int'(cycle) < parked_hold_until)) begin
          bit done;
          done = chance(70);
          if (done) reported = e;
          result_valid <= 1'b1;
          result.entry <= table_idx_t'(e);
          result.done <= done;
          result.wait_kind <= WAIT_NONE;
          result.wait_index <= '0;
        end
      end
      if (reused_entry >= 0 && e_state[reused_entry] == ENTRY_FREE) begin
        e_state[reused_entry] = ENTRY_WRITE;
      end else if (chance(p_write)) begin : accept
        int e;
        e = $urandom_range(TABLE_ENTRIES - 1);
        if (e_state[e] == ENTRY_FREE) e_state[e] = ENTRY_WRITE;
      end

      // A parked write enters a free entry after a while. The engine then waits for every write
      // the table holds, less one whose final result is reported in that cycle.
      if (parked) begin : unpark
        int e;
        e = $urandom_range(TABLE_ENTRIES - 1);
        if (parked_timer > 0) begin
          parked_timer--;
        end else if (e_state[e] == ENTRY_FREE && e != reused_entry) begin
          e_state[e] = ENTRY_WRITE;
          parked = 1'b0;
          if (park_must) begin
            // Its result comes late, so that a walk started without it is seen
            park_must = 1'b0;
            parks_waited++;
            parked_entry = e;
            parked_hold_until = int'(cycle) + 2000;
            for (int w = 0; w < TABLE_ENTRIES; w++) begin
              if (e_state[w] == ENTRY_WRITE && w != reported) e_must[w] = 1'b1;
            end
            gate_ready_cycle = int'(cycle);
          end
        end
      end else if (chance(p_park)) begin
        parked = 1'b1;
        parked_timer = $urandom_range(40, 1);
      end
    end

    for (int e = 0; e < TABLE_ENTRIES; e++) write_entries[e] <= e_state[e] == ENTRY_WRITE;
    write_parked <= parked;
    // The fills of the walked set show in the MSHR status
    walk_held <= w_held >= 0;
    begin : fills
      int s;
      s = busy ? int'(maint_op.set) % SETS : 0;
      for (int w = 0; w < WAYS; w++) begin
        mshr_status[w] <= '0;
        mshr_status[w].valid <= busy && m_fill[s][w] > 0;
        mshr_status[w].line <= line_addr_t'(s);
        mshr_status[w].way <= way_t'(w);
      end
    end
    for (int f = 0; f < FILL_SLOTS; f++) fill_status[f] <= '0;
    for (int e = 0; e < WBB_ENTRIES; e++) begin
      wbb_status[e].state <= w_timer[e] > 0 && w_show[e] == 0 ? WBB_DATA : WBB_FREE;
      wbb_status[e].line  <= '0;
      wbb_status[e].full  <= 1'b0;
    end
  end

  // Expected walk
  function automatic void check_op();
    string text;
    if (!cmd_active) begin
      error("op offered without a command");
      return;
    end
    if (walk_ended) error("op offered after the walk ended");
    if (maint_op.kind != cmd_kind || maint_op.scope != cmd_scope ||
        (cmd_scope == SCOPE_PART && int'(maint_op.part) != cmd_part)) begin
      error("op command fields differ from the command");
    end
    // A record emptied by tag writes moves the walk on, with or without an empty op
    if (!exp_first && exp_ways == '0 && int'(maint_op.set) == exp_set + 1) begin
      exp_set++;
      exp_ways = '1;
      exp_first = 1'b1;
      exp_wbb_wait = 1'b0;
      empty_ends++;
    end
    if (int'(maint_op.set) != exp_set || maint_op.ways != exp_ways ||
        maint_op.first != exp_first) begin
      text = $sformatf(
          "op to set %0d ways %04h first %0d, expected set %0d ways %04h first %0d",
          maint_op.set,
          maint_op.ways,
          maint_op.first,
          exp_set,
          exp_ways,
          exp_first
      );
      error(text);
    end
    if (exp_first) begin
      for (int w = 0; w < WAYS; w++) begin
        if (maint_op.ways[w] && in_scope(exp_set, w, cmd_scope, cmd_part)) begin
          m_noted[exp_set][w] = 1'b1;
        end
      end
    end else begin
      for (int w = 0; w < WAYS; w++) begin
        if (maint_op.ways[w] && exp_pending[w] && m_fill[exp_set][w] > 0) begin
          error($sformatf("set %0d sent again before the fill of way %0d", exp_set, w));
        end
      end
      if (exp_wbb_wait && w_held < 0) error("set sent again before an entry was held");
    end
    m_visits[exp_set]++;
  endfunction

  function automatic void op_done(way_mask_t left, maint_report_t report);
    if (!report.decided) return;
    left &= exp_ways;
    if (exp_first) m_recorded[exp_set] = $countones(left);
    m_decided[exp_set]++;
    exp_first = 1'b0;
    exp_pending = report.pending;
    exp_wbb_wait = report.wbb_wait;
    if (left != '0) begin
      exp_ways = left;
    end else if (cmd_scope == SCOPE_LINE || exp_set == SETS - 1) begin
      walk_ended = 1'b1;
      walk_end_cycle = int'(cycle);
      // Entries busy when the walk ends, the write-back of this last pass included
      for (int e = 0; e < WBB_ENTRIES; e++) begin
        if (wbb_busy(e)) w_must[e] = 1'b1;
      end
    end else begin
      exp_set++;
      exp_ways  = '1;
      exp_first = 1'b1;
    end
  endfunction

  // The entry of a result in the start cycle is taken again at once, and its new write gets
  // no result until the walk should have started
  function automatic bit holding_reuse();
    return cmd_active && !walk_started &&
        (e_must != '0 || park_must || int'(cycle) <= gate_ready_cycle + 3);
  endfunction

  // Start gate, completion, keep flag and same-cycle clears
  function automatic void monitor();
    if (cmd_active && !walk_started && e_must == '0 && !park_must &&
        int'(cycle) == gate_ready_cycle + 3) begin
      error($sformatf(
            "walk not started two cycles after the writes ahead finished at %0d", gate_ready_cycle
            ));
    end
    if (cmd_active && maint_valid && !walk_started) begin
      walk_started = 1'b1;
      reused_entry = -1;
      if (e_must != '0 || park_must) begin
        error("op offered before the writes ahead of the start had finished");
      end
      if (int'(cycle) > gate_ready_cycle + 2) begin
        error($sformatf(
              "walk started at cycle %0d, writes ahead finished at %0d", cycle, gate_ready_cycle));
      end
    end
    if (complete) begin
      complete_count++;
      if (!walk_ended && !(exp_ways == '0 && !exp_first &&
            (cmd_scope == SCOPE_LINE || exp_set == SETS - 1))) begin
        error("completion before the walk ended");
      end
      if (w_must != '0) error($sformatf("completion with WBB entries %04h still busy", w_must));
    end
    if (busy && (keep_wbb != (cmd_kind != MAINT_INVALIDATE))) error("keep flag wrong");
    if (!busy && keep_wbb) error("keep flag without a command");
    if (complete && psel && penable && pwrite && paddr == REG_MAINT_STATUS && pwdata[1] &&
        pstrb[0]) begin
      same_cycle_clears++;
    end
  endfunction

  // APB master
  task automatic apb_access(input logic write, input logic [11:0] address, input logic [31:0] data,
                            input logic [3:0] strb, output logic [31:0] rdata, output logic err);
    psel    <= 1'b1;
    penable <= 1'b0;
    pwrite  <= write;
    paddr   <= address;
    pwdata  <= data;
    pstrb   <= write ? strb : 4'h0;
    @(posedge clk);
    penable <= 1'b1;
    @(posedge clk);
    rdata = prdata;
    err   = pslverr;
    if (!pready) error("PREADY low out of reset");
    psel    <= 1'b0;
    penable <= 1'b0;
  endtask

  task automatic reg_write(input logic [11:0] address, input logic [31:0] data,
                           input logic [3:0] strb = 4'hf, input bit expect_error = 1'b0);
    logic [31:0] rdata;
    logic err;
    apb_access(1'b1, address, data, strb, rdata, err);
    if (err != expect_error) error($sformatf("write to %03h PSLVERR %0d", address, err));
  endtask

  task automatic reg_read(input logic [11:0] address, output logic [31:0] data,
                          input bit expect_error = 1'b0);
    logic err;
    apb_access(1'b0, address, '0, 4'h0, data, err);
    if (err != expect_error) error($sformatf("read of %03h PSLVERR %0d", address, err));
  endtask

  task automatic expect_reg(input logic [11:0] address, input logic [31:0] expected,
                            input string what);
    logic [31:0] data;
    reg_read(address, data);
    if (data !== expected) begin
      error($sformatf("%s: %03h reads %08h, expected %08h", what, address, data, expected));
    end
  endtask

  task automatic cycles(int count);
    repeat (count) @(posedge clk);
  endtask

  task automatic apply_reset(int hold);
    rst_n <= 1'b0;
    cycles(hold);
    rst_n <= 1'b1;
    cycles(1);
    cmd_active   = 1'b0;
    walk_started = 1'b0;
    walk_ended   = 1'b0;
    reused_entry = -1;
  endtask

  // Cache contents
  task automatic clear_cache();
    for (int s = 0; s < SETS; s++) begin
      m_visits[s] = 0;
      for (int w = 0; w < WAYS; w++) begin
        m_valid[s][w]   = 1'b0;
        m_dirty[s][w]   = 1'b0;
        m_part[s][w]    = 0;
        m_fill[s][w]    = 0;
        m_noted[s][w]   = 1'b0;
        m_touched[s][w] = 1'b0;
      end
    end
  endtask

  task automatic random_cache(int p_line, int p_dirty, int p_fill);
    clear_cache();
    for (int s = 0; s < SETS; s++) begin
      for (int w = 0; w < WAYS; w++) begin
        m_valid[s][w] = chance(p_line);
        m_dirty[s][w] = m_valid[s][w] && chance(p_dirty);
        m_part[s][w]  = $urandom_range(PARTS_USED - 1);
        m_fill[s][w]  = m_valid[s][w] && chance(p_fill) ? $urandom_range(200, 20) : 0;
      end
    end
  endtask

  // Starts a command the testbench expects to be accepted, and notes the writes it waits for.
  // The snapshot is taken in the access cycle, where the start is decided.
  task automatic start_command(maint_kind_e op, maint_scope_e command_scope, int set_value,
                               int way_value, int part_value, bit force_result = 1'b0);
    logic [31:0] rdata;
    logic err;
    reg_write(REG_MAINT_TARGET, 32'(set_value) | 32'(way_value) << 16 | 32'(part_value) << 24);
    cmd_kind = op;
    cmd_scope = command_scope;
    cmd_set = set_value % SETS;
    cmd_way = way_value;
    cmd_part = part_value;
    walk_started = 1'b0;
    walk_ended = 1'b0;
    exp_set = command_scope == SCOPE_LINE ? cmd_set : 0;
    exp_ways = command_scope == SCOPE_LINE ? WAYS'(1) << way_value : '1;
    exp_first = 1'b1;
    exp_pending = '0;
    exp_wbb_wait = 1'b0;
    for (int s = 0; s < SETS; s++) begin
      m_visits[s]   = 0;
      m_decided[s]  = 0;
      m_recorded[s] = 0;
    end
    // Step off the clock edge, so that the stand-in sees the forced result at the end of the
    // setup cycle and not earlier
    #1;
    result_at_start = force_result;
    fork
      apb_access(1'b1, REG_MAINT_CMD, 32'(op) | 32'(command_scope) << 4, 4'hf, rdata, err);
      begin
        @(posedge clk);
        #1;
        if (!start) error("start not accepted");
        cmd_active = 1'b1;
        cmd_start_cycle = int'(cycle);
        grants = 0;
        gate_snapshot = 0;
        for (int e = 0; e < TABLE_ENTRIES; e++) begin
          e_must[e] = e_state[e] == ENTRY_WRITE &&
              !(result_valid && result.done && int'(result.entry) == e);
          gate_snapshot += int'(e_must[e]);
        end
        gate_ready_cycle = cmd_start_cycle;
        park_must = write_parked;
        if (result_valid && result.done && e_state[result.entry] == ENTRY_WRITE) begin
          results_at_start++;
        end
      end
    join
    if (err) error("start write answered PSLVERR");
    #1;
    if (!busy) error("BUSY not set after the start");
  endtask

  task automatic wait_complete();
    int limit;
    limit = COMMAND_TIMEOUT;
    while (!complete && limit > 0) begin
      @(posedge clk);
      limit--;
    end
    if (limit == 0) begin
      error("command did not complete");
      return;
    end
    @(posedge clk);
    cmd_active = 1'b0;
  endtask

  // Lines noted at their first visit are handled unless traffic rewrote them later
  task automatic check_contents();
    for (int s = 0; s < SETS; s++) begin
      bit wanted;
      wanted = cmd_scope != SCOPE_LINE || s == cmd_set;
      if (wanted && m_visits[s] == 0) error($sformatf("set %0d not visited", s));
      if (!wanted && m_visits[s] != 0) error($sformatf("set %0d visited", s));
      if (m_decided[s] > 1 + 2 * m_recorded[s]) begin
        error($sformatf(
              "set %0d decided %0d times with %0d ways recorded", s, m_decided[s], m_recorded[s]));
      end
      for (int w = 0; w < WAYS; w++) begin
        if (!m_noted[s][w] || m_touched[s][w]) continue;
        if (cmd_kind == MAINT_CLEAN && m_valid[s][w] && m_dirty[s][w]) begin
          error($sformatf("set %0d way %0d still dirty after clean", s, w));
        end
        if (cmd_kind != MAINT_CLEAN && m_valid[s][w] &&
            (cmd_scope != SCOPE_PART || m_part[s][w] == cmd_part)) begin
          error($sformatf("set %0d way %0d still valid", s, w));
        end
      end
    end
  endtask

  task automatic run_command(maint_kind_e op, maint_scope_e command_scope, int set_value,
                             int way_value, int part_value, bit force_result = 1'b0);
    for (int s = 0; s < SETS; s++) begin
      for (int w = 0; w < WAYS; w++) begin
        m_noted[s][w]   = 1'b0;
        m_touched[s][w] = 1'b0;
      end
    end
    start_command(op, command_scope, set_value, way_value, part_value, force_result);
    wait_complete();
    check_contents();
    expect_reg(REG_MAINT_VISITS, grants, "ops sent by the command");
    expect_reg(REG_MAINT_STATUS, STATUS_DONE, "status after completion");
    reg_write(REG_MAINT_STATUS, STATUS_DONE);
    expect_reg(REG_MAINT_STATUS, 0, "status after the clear");
  endtask

  task automatic finish_test(string name, int errors_before);
    if (errors == errors_before) begin
      passed++;
      $display("PASS %s", name);
    end else begin
      failed++;
      $display("FAIL %s (%0d errors)", name, errors - errors_before);
    end
  endtask

  task automatic quiet();
    p_traffic = 0;
    p_write = 0;
    p_wbb_traffic = 0;
    p_replay = 0;
    p_traffic_fill = 0;
    p_park = 0;
    hold_wbb = 1'b0;
    cycles(60);
    while (parked) @(posedge clk);
  endtask

  // Tests
  task automatic test_registers();
    int errors_at_start;
    logic [31:0] data;
    errors_at_start = errors;
    init_done = 1'b0;
    apply_reset(3);
    expect_reg(REG_VERSION, 32'h0001_0000, "version");
    expect_reg(REG_MAINT_STATUS, 0, "status out of reset");
    expect_reg(REG_MAINT_VISITS, 0, "visits out of reset");
    reg_write(REG_MAINT_VISITS, '1, 4'hf, 1'b1);
    expect_reg(REG_MAINT_VISITS, 0, "visits after a write");
    reg_read(12'h110, data, 1'b1);
    reg_write(12'h110, '1, 4'hf, 1'b1);
    reg_read(12'h030, data, 1'b1);

    // Refused during the init walk
    reg_write(REG_MAINT_CMD, 32'h21);
    expect_reg(REG_MAINT_STATUS, STATUS_REFUSED, "refused in init");
    expect_reg(REG_MAINT_CMD, 0, "command after a refusal");
    init_done = 1'b1;

    // Target under strobes
    reg_write(REG_MAINT_TARGET, 32'hffff_ffff);
    expect_reg(REG_MAINT_TARGET, 32'h0f0f_07ff, "target fields");
    reg_write(REG_MAINT_TARGET, 32'h0305_0123, 4'b0101);
    expect_reg(REG_MAINT_TARGET, 32'h0f05_0723, "target under strobes");

    // Writes that ask for nothing, and clears
    reg_write(REG_MAINT_CMD, 32'h0000_0020);
    reg_write(REG_MAINT_CMD, 32'h0000_0021, 4'b1110);
    expect_reg(REG_MAINT_STATUS, STATUS_REFUSED, "status after empty writes");
    reg_write(REG_MAINT_STATUS, STATUS_REFUSED, 4'b1110);
    expect_reg(REG_MAINT_STATUS, STATUS_REFUSED, "REFUSED kept without lane 0");
    reg_write(REG_MAINT_STATUS, STATUS_REFUSED | STATUS_BUSY);
    expect_reg(REG_MAINT_STATUS, 0, "REFUSED cleared");

    // Scope 3 is refused
    reg_write(REG_MAINT_CMD, 32'h0000_0031);
    expect_reg(REG_MAINT_STATUS, STATUS_REFUSED, "scope 3 refused");
    reg_write(REG_MAINT_STATUS, STATUS_REFUSED);
    if (busy) error("busy after refusals");

    // Replay counter
    for (int i = 0; i < 5; i++) begin
      replay_event <= 1'b1;
      @(posedge clk);
      replay_event <= 1'b0;
      @(posedge clk);
    end
    cycles(2);
    expect_reg(REG_PIPE_REPLAYS, 5, "replay count");
    reg_write(REG_PIPE_REPLAYS, 1, 4'hf, 1'b1);
    reg_write(REG_COUNTER_CLEAR, 0);
    expect_reg(REG_PIPE_REPLAYS, 0, "replay count after the clear");
    reg_write(REG_IRQ_ENABLE, 32'hffff_ffff);
    expect_reg(REG_IRQ_ENABLE, 32'h7, "interrupt enables");
    reg_write(REG_IRQ_ENABLE, 0);
    finish_test("registers", errors_at_start);
  endtask

  task automatic test_line_commands();
    int errors_at_start;
    errors_at_start = errors;
    quiet();
    wbb_delay = 2;
    drain_min = 1;
    drain_max = 4;
    clear_cache();
    m_valid[5][3] = 1'b1;
    m_dirty[5][3] = 1'b1;
    m_valid[5][4] = 1'b1;
    m_dirty[5][4] = 1'b1;
    m_valid[6][3] = 1'b1;
    m_dirty[6][3] = 1'b1;
    run_command(MAINT_CLEAN, SCOPE_LINE, 5, 3, 0);
    if (!m_valid[5][3] || m_dirty[5][3] || !m_dirty[5][4] || !m_dirty[6][3]) begin
      error("line clean touched the wrong lines");
    end
    expect_reg(REG_MAINT_CMD, 32'h01, "command read back");
    run_command(MAINT_FLUSH, SCOPE_LINE, 5, 4, 0);
    if (m_valid[5][4] || !m_valid[5][3]) error("line flush touched the wrong lines");

    // Set bits above the build's sets are dropped, and a pending fill holds the line
    m_fill[6][3] = 60;
    run_command(MAINT_INVALIDATE, SCOPE_LINE, 6 + SETS * 4, 3, 0);
    if (m_valid[6][3]) error("line invalidate left the line");
    expect_reg(REG_MAINT_TARGET, 32'(6 + SETS * 4) | 32'(3) << 16, "target read back");
    wbb_delay = 1;
    drain_min = 5;
    drain_max = 40;
    finish_test("line_commands", errors_at_start);
  endtask

  // Sixteen dirty lines of one partition in one set, with few WBB entries free
  task automatic test_dirty_set();
    int errors_at_start;
    int writebacks_before;
    errors_at_start = errors;
    quiet();
    clear_cache();
    for (int w = 0; w < WAYS; w++) begin
      m_valid[3][w] = 1'b1;
      m_dirty[3][w] = 1'b1;
      m_part[3][w]  = 2;
      m_valid[4][w] = 1'b1;
      m_dirty[4][w] = w < 13;
      m_part[4][w]  = w < 13 ? 1 : 3;
    end
    for (int e = 0; e < 13; e++) begin
      w_timer[e] = $urandom_range(300, 100);
    end
    writebacks_before = maint_writebacks;
    run_command(MAINT_FLUSH, SCOPE_PART, 0, 0, 2);
    if (m_visits[3] < WAYS) error($sformatf("set 3 visited %0d times", m_visits[3]));
    if (maint_writebacks - writebacks_before != WAYS) error("write-backs of the flush");
    writebacks_before = maint_writebacks;
    run_command(MAINT_CLEAN, SCOPE_PART, 0, 0, 1);
    if (m_visits[4] < 13) error($sformatf("set 4 visited %0d times", m_visits[4]));
    if (maint_writebacks - writebacks_before != 13) error("write-backs of the clean");
    finish_test("dirty_set", errors_at_start);
  endtask

  // Whole-slice and partition commands under traffic, fills and write gating
  task automatic test_random_walks(int rounds);
    int errors_at_start;
    maint_kind_e op;
    maint_scope_e command_scope;
    errors_at_start = errors;
    for (int round = 0; round < rounds; round++) begin
      quiet();
      random_cache(70, 40, 5);
      p_traffic = 20;
      p_write = 30;
      p_result = $urandom_range(60, 10);
      p_wbb_traffic = 5;
      p_replay = 10;
      p_traffic_fill = 20;
      p_grant = $urandom_range(90, 20);
      wbb_delay = $urandom_range(2, 1);
      cycles($urandom_range(80, 20));
      op = maint_kind_e'($urandom_range(3, 1));
      command_scope = chance(50) ? SCOPE_PART : SCOPE_ALL;
      run_command(op, command_scope, $urandom_range(MAX_SETS - 1), $urandom_range(WAYS - 1),
                  $urandom_range(PARTS_USED - 1));
    end
    wbb_delay = 1;
    finish_test("random_walks", errors_at_start);
  endtask

  // The start waits for the open writes of its access cycle, and for no later ones
  task automatic test_write_gate(int rounds);
    int errors_at_start;
    int gated;
    errors_at_start = errors;
    gated = 0;
    for (int round = 0; round < rounds; round++) begin
      quiet();
      random_cache(30, 30, 0);
      // The engine waits for every write in the table when a parked write enters it, the reused
      // entry's new write too, so parked writes stay out of the rounds with a forced result. A
      // round with parked writes has few writes in the table, so that only the parked one can
      // hold the walk.
      p_park   = round % 4 == 2 ? 30 : 0;
      p_write  = p_park != 0 ? 2 : 60;
      p_result = p_park != 0 ? 25 : $urandom_range(25, 3);
      cycles(100);
      run_command(MAINT_CLEAN, SCOPE_LINE, $urandom_range(SETS - 1), $urandom_range(WAYS - 1), 0,
                  round % 2 == 1);
      if (gate_snapshot > 0) gated++;
    end
    if (gated == 0) error("no start had writes to wait for");
    if (results_at_start == 0) error("no result met the access cycle of a start");
    if (parks_waited == 0) error("no start met a parked write");
    finish_test("write_gate", errors_at_start);
  endtask

  // Completion waits for the WBB, and a clear in the cycle DONE is set leaves it set
  task automatic test_completion();
    int errors_at_start;
    logic [31:0] rdata;
    logic err;
    errors_at_start = errors;
    quiet();
    clear_cache();
    reg_write(REG_IRQ_ENABLE, 32'h4);
    for (int round = 0; round < 3; round++) begin
      m_valid[7][0] = 1'b1;
      m_dirty[7][0] = 1'b1;
      hold_wbb = 1'b1;
      start_command(MAINT_CLEAN, SCOPE_LINE, 7, 0, 0);
      while (!walk_ended) @(posedge clk);
      cycles(20);
      if (complete || !busy) error("completion while a write-back is held");
      if (irq) error("interrupt errors_at_start completion");

      // The held entry shows free in the setup cycle of the clear, so that the engine
      // completes in its access cycle
      #1;
      for (int e = 0; e < WBB_ENTRIES; e++) if (w_must[e]) w_timer[e] = 1;
      hold_wbb = 1'b0;
      @(posedge clk);
      #1;
      psel    <= 1'b1;
      penable <= 1'b0;
      pwrite  <= 1'b1;
      paddr   <= REG_MAINT_STATUS;
      pwdata  <= STATUS_DONE;
      pstrb   <= 4'hf;
      @(posedge clk);
      penable <= 1'b1;
      @(posedge clk);
      psel    <= 1'b0;
      penable <= 1'b0;
      cmd_active = 1'b0;
      cycles(1);
      expect_reg(REG_MAINT_STATUS, STATUS_DONE, "DONE after a clear in its set cycle");
      if (!irq) error("interrupt not raised by DONE");
      reg_write(REG_MAINT_STATUS, STATUS_DONE);
      expect_reg(REG_MAINT_STATUS, 0, "DONE cleared");
      if (irq) error("interrupt after the clear");
    end
    if (same_cycle_clears == 0) error("no clear met the completion cycle");
    reg_write(REG_IRQ_ENABLE, 0);
    finish_test("completion", errors_at_start);
  endtask

  // A start while busy is refused and changes nothing, and reset ends a walk
  task automatic test_busy_and_reset();
    int errors_at_start;
    logic [31:0] data;
    errors_at_start = errors;
    quiet();
    random_cache(60, 50, 10);
    p_grant = 30;
    start_command(MAINT_FLUSH, SCOPE_ALL, 0, 0, 0);
    cycles(50);
    reg_write(REG_MAINT_CMD, 32'h12);
    expect_reg(REG_MAINT_STATUS, STATUS_BUSY | STATUS_REFUSED, "refused while busy");
    expect_reg(REG_MAINT_CMD, 32'h23, "command kept after a refusal");
    while (m_visits[SETS/2] == 0) @(posedge clk);
    apply_reset(2);
    clear_cache();
    cycles(20);
    if (busy || maint_valid) error("engine busy after reset");
    expect_reg(REG_MAINT_STATUS, 0, "status after reset");
    expect_reg(REG_MAINT_CMD, 0, "command after reset");

    // The next command runs normally, and a command completes into a set DONE again
    random_cache(50, 50, 0);
    run_command(MAINT_INVALIDATE, SCOPE_PART, 0, 0, 1);
    finish_test("busy_and_reset", errors_at_start);
  endtask

  initial begin
    int rounds;
    if (!$value$plusargs("rounds=%d", rounds)) rounds = 4;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    replay_event = 1'b0;
    result_valid = 1'b0;
    result = '0;
    maint_done_valid = 1'b0;
    maint_remaining = '0;
    maint_report = '0;
    tag_write = '0;
    grant_ok = 1'b0;
    w_held = -1;
    w_claim = 1'b0;
    w_walk = '0;
    claims_held = 0;
    claims_used = 0;
    parks_waited = 0;
    parked = 1'b0;
    park_must = 1'b0;
    write_parked = 1'b0;
    grants = 0;
    empty_ends = 0;
    cycle = 0;
    errors = 0;
    passed = 0;
    failed = 0;
    complete_count = 0;
    same_cycle_clears = 0;
    replays_seen = 0;
    results_at_start = 0;
    maint_writebacks = 0;
    for (int e = 0; e < WBB_ENTRIES; e++) begin
      w_timer[e] = 0;
      w_show[e]  = 0;
      w_must[e]  = 1'b0;
    end
    clear_cache();
    rst_n = 1'b0;

    test_registers();
    test_line_commands();
    test_dirty_set();
    test_write_gate(rounds * 4);
    test_completion();
    test_random_walks(rounds);
    test_busy_and_reset();

    if (replays_seen == 0) begin
      error("no pass met a pending fill");
      failed++;
    end
    if (claims_used == 0) begin
      error("no write-back used a held entry");
      failed++;
    end
    $display("%0d commands completed, %0d write-backs, %0d passes met a pending fill",
             complete_count, maint_writebacks, replays_seen);
    $display("%0d entries held for the walk, %0d used, %0d sets ended by tag writes", claims_held,
             claims_used, empty_ends);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "maintenance unit test failed");
    $finish;
  end

endmodule
