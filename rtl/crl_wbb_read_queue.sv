// Read hits of the write-back buffer on their way to the responses. A read command waits one
// cycle for the data RAM port, the RAM answers in the next cycle and the line goes into a
// four-entry queue that the responses drain. Space is counted on every read already accepted,
// so the queue shows full early and an accepted read always finds its place.
module crl_wbb_read_queue
  import crl_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Read command from T3
    input logic         i_cmd_read,
    input wbb_idx_t     i_cmd_entry,
    input tracker_idx_t i_cmd_tracker,

    // Data RAM read of the waiting command
    output logic       o_ram_read,
    output wbb_idx_t   o_ram_entry,
    input  line_data_t i_ram_data,

    // Queue full, and the cycle in which it stops being full
    output logic o_full,
    output logic o_drained,

    // Responses
    output logic       o_rdata_valid,
    output read_data_t o_rdata,
    input  logic       i_rdata_ready
);

  localparam int unsigned READ_QUEUE_DEPTH = 4;
  localparam int unsigned READ_COUNT_W = $clog2(READ_QUEUE_DEPTH + 1);
  localparam int unsigned READ_PTR_W = $clog2(READ_QUEUE_DEPTH);

  read_data_t                      read_queue_r       [READ_QUEUE_DEPTH];
  logic         [READ_COUNT_W-1:0] read_count_r;
  logic         [  READ_PTR_W-1:0] read_head_r;
  logic         [  READ_PTR_W-1:0] read_tail_r;
  logic                            read_cmd_r;
  wbb_idx_t                        read_entry_r;
  tracker_idx_t                    read_cmd_tracker_r;
  logic                            read_pending_r;
  tracker_idx_t                    read_tracker_r;
  logic                            read_full_r;
  logic                            read_full_nxt;
  logic                            read_push;
  logic                            read_pop;

  assign read_push = read_pending_r;
  assign read_pop = o_rdata_valid && i_rdata_ready;

  // Space is judged on every read already accepted
  assign read_full_nxt = (read_count_r + READ_COUNT_W'(read_push) - READ_COUNT_W'(read_pop)
      + READ_COUNT_W'(read_cmd_r) + READ_COUNT_W'(i_cmd_read)) >= READ_COUNT_W'(READ_QUEUE_DEPTH);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_cmd_r     <= 1'b0;
      read_pending_r <= 1'b0;
      read_count_r   <= '0;
      read_head_r    <= '0;
      read_tail_r    <= '0;
      read_full_r    <= 1'b0;
    end else begin
      read_cmd_r     <= i_cmd_read;
      read_pending_r <= read_cmd_r;
      if (read_push) begin
        read_tail_r <= read_tail_r + 1'b1;
      end
      if (read_pop) begin
        read_head_r <= read_head_r + 1'b1;
      end
      read_count_r <= read_count_r + READ_COUNT_W'(read_push) - READ_COUNT_W'(read_pop);
      read_full_r  <= read_full_nxt;
    end
  end

  // Tracker pipeline and queue entries
  always_ff @(posedge i_clk) begin
    read_entry_r       <= i_cmd_entry;
    read_cmd_tracker_r <= i_cmd_tracker;
    read_tracker_r     <= read_cmd_tracker_r;
    if (read_push) begin
      read_queue_r[read_tail_r].tracker <= read_tracker_r;
      read_queue_r[read_tail_r].error   <= 1'b0;
      read_queue_r[read_tail_r].data    <= i_ram_data;
    end
  end

  assign o_ram_read    = read_cmd_r;
  assign o_ram_entry   = read_entry_r;
  assign o_full        = read_full_r;
  assign o_drained     = read_full_r && !read_full_nxt;
  assign o_rdata_valid = read_count_r != '0;
  assign o_rdata       = read_queue_r[read_head_r];

  // Assertions
`ifndef SYNTHESIS
  bit   reset_seen;
  logic check_off;

  crl_reset_seen u_reset_seen (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .o_seen (reset_seen)
  );

  assign check_off = !i_rst_n || !reset_seen;

  a_read_stable :
  assert property (@(posedge i_clk) disable iff (check_off)
      o_rdata_valid && !i_rdata_ready |=> o_rdata_valid && $stable(
      o_rdata
  ));

  a_read_room :
  assert property (@(posedge i_clk) disable iff (check_off)
      read_push |-> read_count_r < READ_COUNT_W'(READ_QUEUE_DEPTH) || read_pop);

  a_read_count :
  assert property (@(posedge i_clk) disable iff (check_off)
      read_count_r <= READ_COUNT_W'(READ_QUEUE_DEPTH));
`endif

endmodule
