// Downstream read address queue of the MSHR file, oldest allocation first
module crl_mshr_ar_queue
  import crl_pkg::*;
#(
    parameter  int unsigned MSHRS   = 48,
    localparam int unsigned INDEX_W = $clog2(MSHRS)
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic                     i_push_valid,
    input logic       [INDEX_W-1:0] i_push_index,
    input line_addr_t               i_push_line,
    input part_t                    i_push_part,

    // Line and partition of every MSHR, read when a queued index reaches the port
    input line_addr_t i_line[MSHRS],
    input part_t      i_part[MSHRS],

    output logic                 o_m_arvalid,
    input  logic                 i_m_arready,
    output logic  [MEM_ID_W-1:0] o_m_arid,
    output logic  [  ADDR_W-1:0] o_m_araddr,
    output part_t                o_m_aruser
);

  localparam int unsigned PTR_W = $clog2(MSHRS);
  localparam int unsigned COUNT_W = $clog2(MSHRS + 1);

  logic       [INDEX_W-1:0] queue_r      [MSHRS];
  logic       [  PTR_W-1:0] head_r;
  logic       [  PTR_W-1:0] tail_r;
  logic       [COUNT_W-1:0] count_r;
  logic                     port_valid_r;
  logic       [INDEX_W-1:0] port_index_r;
  line_addr_t               port_line_r;
  part_t                    port_part_r;

  logic                     port_open;
  logic                     queue_empty;
  logic                     pop;
  logic                     push;
  logic                     load_direct;
  logic       [INDEX_W-1:0] head_index;
  line_addr_t               head_line;
  part_t                    head_part;

  function automatic logic [PTR_W-1:0] ptr_next(input logic [PTR_W-1:0] ptr);
    return (ptr == PTR_W'(MSHRS - 1)) ? '0 : ptr + PTR_W'(1);
  endfunction

  assign queue_empty = count_r == '0;
  assign port_open = !port_valid_r || i_m_arready;

  // A new allocation bypasses the queue only when nothing older waits
  assign pop = port_open && !queue_empty;
  assign load_direct = port_open && queue_empty && i_push_valid;
  assign push = i_push_valid && !load_direct;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_r  <= '0;
      tail_r  <= '0;
      count_r <= '0;
    end else begin
      if (pop) begin
        head_r <= ptr_next(head_r);
      end
      if (push) begin
        tail_r <= ptr_next(tail_r);
      end
      if (push && !pop) begin
        count_r <= count_r + COUNT_W'(1);
      end else if (pop && !push) begin
        count_r <= count_r - COUNT_W'(1);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (push) begin
      queue_r[tail_r] <= i_push_index;
    end
  end

  // Queue head with its line and partition, read by compare so that no index passes the last
  // entry
  always_comb begin
    head_index = queue_r[0];
    for (int k = 1; k < MSHRS; k++) begin
      if (head_r == PTR_W'(k)) head_index = queue_r[k];
    end
    head_line = i_line[0];
    head_part = i_part[0];
    for (int m = 1; m < MSHRS; m++) begin
      if (head_index == INDEX_W'(m)) begin
        head_line = i_line[m];
        head_part = i_part[m];
      end
    end
  end

  // Port register
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      port_valid_r <= 1'b0;
    end else if (port_open) begin
      port_valid_r <= pop || load_direct;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      port_index_r <= '0;
      port_line_r  <= '0;
      port_part_r  <= '0;
    end else if (pop) begin
      port_index_r <= head_index;
      port_line_r  <= head_line;
      port_part_r  <= head_part;
    end else if (load_direct) begin
      port_index_r <= i_push_index;
      port_line_r  <= i_push_line;
      port_part_r  <= i_push_part;
    end
  end

  assign o_m_arvalid = i_rst_n && port_valid_r;
  assign o_m_arid = MEM_ID_W'(port_index_r);
  assign o_m_araddr = {port_line_r, OFFSET_W'(0)};
  assign o_m_aruser = port_part_r;

  // Assertions
`ifndef SYNTHESIS
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      push |-> (count_r < COUNT_W'(MSHRS)) || pop);

  a_ar_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_m_arvalid && !i_m_arready |=> o_m_arvalid && $stable(
      o_m_arid
  ) && $stable(
      o_m_araddr
  ) && $stable(
      o_m_aruser
  ));
`endif

endmodule
