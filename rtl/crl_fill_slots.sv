// Fill slots: finish a fill after its MSHR has been released.
// The fill beat takes a slot with the fields of its MSHR, which is released in
// the same cycle, so the slot is visible to the tag pipeline from the next
// cycle. The merged line follows one cycle after the beat, and the slot then
// writes its way, returns the line to each read target in order and frees
// once every job is done. An error fill skips the bank write and instead
// pushes the merged write bytes to the WBB and asks the tag pipeline to
// invalidate the way.
module crl_fill_slots
  import crl_pkg::*;
#(
    parameter int unsigned SETS = 2048
) (
    input logic i_clk,
    input logic i_rst_n,

    // Fields of the released MSHR at the fill beat
    input  logic                            i_take_valid,
    input  fill_idx_t                       i_take_slot,
    input  line_addr_t                      i_take_line,
    input  way_t                            i_take_way,
    input  logic                            i_take_no_allocate,
    input  part_t                           i_take_part,
    input  logic                            i_take_error,
    input  line_strb_t                      i_take_strb,
    input  tracker_idx_t [MSHR_TARGETS-1:0] i_take_reads,
    input  logic         [TARGET_CNT_W-1:0] i_take_read_count,
    output logic         [  FILL_SLOTS-1:0] o_free,

    // Merged line, one cycle after the beat
    input logic       i_load_valid,
    input fill_idx_t  i_load_slot,
    input line_data_t i_load_data,

    output fill_status_t                  o_fill_status[FILL_SLOTS],
    output logic         [FILL_SLOTS-1:0] o_fill_freed,

    output logic        [FILL_SLOTS-1:0] o_fill_wr_valid,
    output fill_write_t                  o_fill_wr      [FILL_SLOTS],
    input  logic        [FILL_SLOTS-1:0] i_fill_wr_ready,

    output logic       o_rdata_valid,
    output read_data_t o_rdata,
    input  logic       i_rdata_ready,

    output logic           o_wt_valid,
    output write_through_t o_wt,
    input  logic           i_wt_ready,

    output logic            o_inval_valid,
    output invalidate_req_t o_inval,
    input  logic            i_inval_ready,
    input  logic            i_inval_done_valid,
    input  fill_idx_t       i_inval_done_slot,

    output logic       o_fill_error_valid,
    output line_addr_t o_fill_error_line
);

  localparam int unsigned SET_W = $clog2(SETS);
  localparam int unsigned TARGET_W = $clog2(MSHR_TARGETS);

  // Slot state
  logic         [  FILL_SLOTS-1:0] loaded_r;
  logic         [  FILL_SLOTS-1:0] valid_r;
  line_addr_t                      line_r        [FILL_SLOTS];
  way_t                            way_r         [FILL_SLOTS];
  logic         [  FILL_SLOTS-1:0] no_allocate_r;
  part_t                           part_r        [FILL_SLOTS];
  logic         [  FILL_SLOTS-1:0] error_r;
  line_strb_t                      strb_r        [FILL_SLOTS];
  line_data_t                      data_r        [FILL_SLOTS];
  tracker_idx_t [MSHR_TARGETS-1:0] reads_r       [FILL_SLOTS];
  logic         [TARGET_CNT_W-1:0] read_count_r  [FILL_SLOTS];
  logic         [TARGET_CNT_W-1:0] read_next_r   [FILL_SLOTS];

  // Jobs still open per slot
  logic         [  FILL_SLOTS-1:0] bank_due_r;
  logic         [  FILL_SLOTS-1:0] wt_due_r;
  logic         [  FILL_SLOTS-1:0] inval_due_r;
  logic         [  FILL_SLOTS-1:0] inval_wait_r;

  fill_write_t  [  FILL_SLOTS-1:0] fill_wr;
  logic         [  FILL_SLOTS-1:0] read_due;
  logic         [  FILL_SLOTS-1:0] done;
  logic         [  FILL_SLOTS-1:0] take;
  logic         [  FILL_SLOTS-1:0] load;
  logic         [  FILL_SLOTS-1:0] inval_done;

  // One shared port each for read data, write-through and invalidate
  fill_idx_t                       read_slot_r;
  fill_idx_t                       wt_slot_r;
  fill_idx_t                       inval_slot_r;
  logic                            read_fire;
  logic                            read_last;
  logic                            wt_fire;
  logic                            inval_fire;

  logic                            error_pulse_r;
  line_addr_t                      error_line_r;

  // The set is the low end of the line address
  // verilator lint_off UNUSEDSIGNAL
  function automatic set_t set_of(input line_addr_t line);
    return set_t'(line[SET_W-1:0]);
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // Round-robin pick, starting after the given slot
  function automatic fill_idx_t pick_after(input fill_idx_t last,
                                           input logic [FILL_SLOTS-1:0] want);
    fill_idx_t pick;
    fill_idx_t candidate;
    pick = last;
    for (int k = FILL_SLOTS; k >= 1; k--) begin
      candidate = last + fill_idx_t'(k);
      if (want[candidate]) begin
        pick = candidate;
      end
    end
    return pick;
  endfunction

  always_comb begin
    for (int f = 0; f < FILL_SLOTS; f++) begin
      read_due[f] = loaded_r[f] && (read_next_r[f] != read_count_r[f]);
      inval_done[f] = i_inval_done_valid && (i_inval_done_slot == fill_idx_t'(f));
      done[f] = loaded_r[f] && !bank_due_r[f] && !read_due[f] && !wt_due_r[f]
          && !inval_due_r[f] && !inval_wait_r[f];
      take[f] = i_take_valid && (i_take_slot == fill_idx_t'(f));
      load[f] = i_load_valid && (i_load_slot == fill_idx_t'(f));
    end
  end

  // Take and load
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      loaded_r <= '0;
      valid_r  <= '0;
    end else begin
      for (int f = 0; f < FILL_SLOTS; f++) begin
        if (take[f]) begin
          valid_r[f] <= 1'b1;
        end else if (done[f]) begin
          valid_r[f] <= 1'b0;
        end
        if (load[f]) begin
          loaded_r[f] <= 1'b1;
        end else if (done[f]) begin
          loaded_r[f] <= 1'b0;
        end
      end
    end
  end

  // Slot contents, with the control fields reset so that no status bit is unknown
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int f = 0; f < FILL_SLOTS; f++) begin
        line_r[f]        <= '0;
        way_r[f]         <= '0;
        no_allocate_r[f] <= 1'b0;
        part_r[f]        <= '0;
        error_r[f]       <= 1'b0;
        reads_r[f]       <= '0;
        read_count_r[f]  <= '0;
      end
    end else begin
      for (int f = 0; f < FILL_SLOTS; f++) begin
        if (take[f]) begin
          line_r[f]        <= i_take_line;
          way_r[f]         <= i_take_way;
          no_allocate_r[f] <= i_take_no_allocate;
          part_r[f]        <= i_take_part;
          error_r[f]       <= i_take_error;
          reads_r[f]       <= i_take_reads;
          read_count_r[f]  <= i_take_read_count;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int f = 0; f < FILL_SLOTS; f++) begin
      if (take[f]) begin
        strb_r[f] <= i_take_strb;
      end
      if (load[f]) begin
        data_r[f] <= i_load_data;
      end
    end
  end

  // Job flags
  // The jobs are armed when the merged line is loaded.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bank_due_r   <= '0;
      wt_due_r     <= '0;
      inval_due_r  <= '0;
      inval_wait_r <= '0;
    end else begin
      for (int f = 0; f < FILL_SLOTS; f++) begin
        if (load[f]) begin
          bank_due_r[f]   <= !no_allocate_r[f] && !error_r[f];
          wt_due_r[f]     <= error_r[f] && (strb_r[f] != '0);
          inval_due_r[f]  <= error_r[f] && !no_allocate_r[f];
          inval_wait_r[f] <= error_r[f] && !no_allocate_r[f];
        end else begin
          if (o_fill_wr_valid[f] && i_fill_wr_ready[f]) begin
            bank_due_r[f] <= 1'b0;
          end
          if (wt_fire && wt_slot_r == fill_idx_t'(f)) begin
            wt_due_r[f] <= 1'b0;
          end
          if (inval_fire && inval_slot_r == fill_idx_t'(f)) begin
            inval_due_r[f] <= 1'b0;
          end
          if (inval_done[f]) begin
            inval_wait_r[f] <= 1'b0;
          end
        end
      end
    end
  end

  // Bank write
  always_comb begin
    for (int f = 0; f < FILL_SLOTS; f++) begin
      fill_wr[f].set  = set_of(line_r[f]);
      fill_wr[f].way  = way_r[f];
      fill_wr[f].data = data_r[f];
      o_fill_wr[f]    = fill_wr[f];
    end
  end

  assign o_fill_wr_valid = bank_due_r;

  // Read targets
  // The port stays on one slot until its last read target is taken, and then
  // moves round-robin. A slot loaded in this cycle is seen next cycle.
  assign o_rdata_valid = read_due[read_slot_r];
  assign read_fire = o_rdata_valid && i_rdata_ready;
  assign read_last = read_next_r[read_slot_r] + TARGET_CNT_W'(1) == read_count_r[read_slot_r];

  always_comb begin
    o_rdata.tracker = reads_r[read_slot_r][read_next_r[read_slot_r][TARGET_W-1:0]];
    o_rdata.error   = error_r[read_slot_r];
    o_rdata.data    = error_r[read_slot_r] ? '0 : data_r[read_slot_r];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_slot_r <= '0;
    end else if (!o_rdata_valid || (read_fire && read_last)) begin
      read_slot_r <= pick_after(read_slot_r, read_due & ~(FILL_SLOTS'(1) << read_slot_r));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int f = 0; f < FILL_SLOTS; f++) begin
        read_next_r[f] <= '0;
      end
    end else begin
      for (int f = 0; f < FILL_SLOTS; f++) begin
        if (load[f]) begin
          read_next_r[f] <= '0;
        end else if (read_fire && read_slot_r == fill_idx_t'(f)) begin
          read_next_r[f] <= read_next_r[f] + TARGET_CNT_W'(1);
        end
      end
    end
  end

  // Error write-through
  assign o_wt_valid = wt_due_r[wt_slot_r];
  assign wt_fire = o_wt_valid && i_wt_ready;

  always_comb begin
    o_wt.line       = line_r[wt_slot_r];
    o_wt.part       = part_r[wt_slot_r];
    o_wt.wdata.strb = strb_r[wt_slot_r];
    o_wt.wdata.data = data_r[wt_slot_r];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wt_slot_r <= '0;
    end else if (!o_wt_valid || wt_fire) begin
      wt_slot_r <= pick_after(wt_slot_r, wt_due_r & ~(FILL_SLOTS'(wt_fire) << wt_slot_r));
    end
  end

  // Error invalidate
  assign o_inval_valid = inval_due_r[inval_slot_r];
  assign inval_fire = o_inval_valid && i_inval_ready;

  always_comb begin
    o_inval.line = line_r[inval_slot_r];
    o_inval.set  = set_of(line_r[inval_slot_r]);
    o_inval.way  = way_r[inval_slot_r];
    o_inval.slot = inval_slot_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      inval_slot_r <= '0;
    end else if (!o_inval_valid || inval_fire) begin
      inval_slot_r <=
          pick_after(inval_slot_r, inval_due_r & ~(FILL_SLOTS'(inval_fire) << inval_slot_r));
    end
  end

  // Error record, one cycle after the load
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      error_pulse_r <= 1'b0;
    end else begin
      error_pulse_r <= i_load_valid && error_r[i_load_slot];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      error_line_r <= '0;
    end else if (i_load_valid) begin
      error_line_r <= line_r[i_load_slot];
    end
  end

  assign o_fill_error_valid = error_pulse_r;
  assign o_fill_error_line  = error_line_r;

  // Status
  always_comb begin
    for (int f = 0; f < FILL_SLOTS; f++) begin
      o_fill_status[f].valid       = valid_r[f];
      o_fill_status[f].line        = line_r[f];
      o_fill_status[f].way         = way_r[f];
      o_fill_status[f].no_allocate = no_allocate_r[f];
    end
  end

  assign o_free = ~valid_r;
  assign o_fill_freed = done;

  // Assertions
`ifndef SYNTHESIS
  a_take_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_take_valid |-> o_free[i_take_slot]);

  a_load_after_take :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_take_valid |=> i_load_valid && i_load_slot == $past(
      i_take_slot
  ));

  a_load_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_load_valid |-> valid_r[i_load_slot] && !loaded_r[i_load_slot]);

  a_read_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_take_valid |-> i_take_read_count <= TARGET_CNT_W'(MSHR_TARGETS));

  a_inval_done_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_inval_done_valid |-> inval_wait_r[i_inval_done_slot] && !inval_due_r[i_inval_done_slot]);

  a_rdata_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_rdata_valid && !i_rdata_ready |=> o_rdata_valid && $stable(
      o_rdata
  ));

  a_wt_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_wt_valid && !i_wt_ready |=> o_wt_valid && $stable(
      o_wt
  ));

  a_inval_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_inval_valid && !i_inval_ready |=> o_inval_valid && $stable(
      o_inval
  ));

  for (genvar f = 0; f < FILL_SLOTS; f++) begin : g_slot_checks
    a_fill_wr_stable :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_fill_wr_valid[f] && !i_fill_wr_ready[f] |=> o_fill_wr_valid[f] && $stable(
        fill_wr[f]
    ));

    a_no_bank_write_on_error :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_fill_wr_valid[f] |-> !error_r[f] && !no_allocate_r[f]);
  end
`endif

endmodule
