// Tag and state arrays of the slice: one one-port tag RAM per way and a 1R1W state RAM.
// After reset we walk every set once, writing invalid tag words and zero state words, and
// raise init done when the last set has been written. Reads return data in the next cycle.
module crl_tag_array
  import crl_pkg::*;
#(
    parameter int unsigned SETS = 2048,
    parameter int unsigned TAG_WORD_W = 55,
    localparam int unsigned SET_W = $clog2(SETS)
) (
    input logic i_clk,
    input logic i_rst_n,

    output logic o_init_done,

    // Lookup read
    input  logic                        i_read_en,
    input  logic       [     SET_W-1:0] i_read_set,
    output logic       [TAG_WORD_W-1:0] o_tag_words[WAYS],
    output set_state_t                  o_state,

    // Write from the write register
    input logic                        i_tag_write_en,
    input way_mask_t                   i_tag_write_ways,
    input logic       [TAG_WORD_W-1:0] i_tag_write_word,
    input logic                        i_state_write_en,
    input set_state_t                  i_state_write_word,
    input logic       [     SET_W-1:0] i_write_set
);

  localparam int unsigned STATE_W = $bits(set_state_t);
  localparam logic [SET_W-1:0] LAST_SET = SET_W'(SETS - 1);

  logic             init_done_r;
  logic [SET_W-1:0] init_set_r;

  // Init walk
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      init_done_r <= 1'b0;
      init_set_r  <= '0;
    end else if (!init_done_r) begin
      init_set_r <= init_set_r + SET_W'(1);
      if (init_set_r == LAST_SET) begin
        init_done_r <= 1'b1;
      end
    end
  end

  assign o_init_done = init_done_r;

  // Tag RAMs, one per way
  for (genvar way = 0; way < WAYS; way++) begin : g_way
    logic                  write_this;
    logic                  ram_en;
    logic                  ram_we;
    logic [     SET_W-1:0] ram_addr;
    logic [TAG_WORD_W-1:0] ram_wdata;

    assign write_this = i_tag_write_en && i_tag_write_ways[way];
    assign ram_we = !init_done_r || write_this;
    assign ram_en = ram_we || i_read_en;
    assign ram_addr = !init_done_r ? init_set_r : (write_this ? i_write_set : i_read_set);
    assign ram_wdata = !init_done_r ? '0 : i_tag_write_word;

    crl_ram_1p #(
        .DEPTH(SETS),
        .WIDTH(TAG_WORD_W)
    ) u_tag_ram (
        .i_clk  (i_clk),
        .i_en   (ram_en),
        .i_we   (ram_we),
        .i_addr (ram_addr),
        .i_wdata(ram_wdata),
        .o_rdata(o_tag_words[way])
    );
  end

  // State RAM
  logic                   state_we;
  logic       [SET_W-1:0] state_waddr;
  set_state_t             state_wdata;

  assign state_we = !init_done_r || i_state_write_en;
  assign state_waddr = !init_done_r ? init_set_r : i_write_set;
  assign state_wdata = !init_done_r ? '0 : i_state_write_word;

  crl_ram_1r1w #(
      .DEPTH(SETS),
      .WIDTH(STATE_W)
  ) u_state_ram (
      .i_clk    (i_clk),
      .i_rd_en  (i_read_en),
      .i_rd_addr(i_read_set),
      .o_rd_data(o_state),
      .i_wr_en  (state_we),
      .i_wr_addr(state_waddr),
      .i_wr_data(state_wdata),
      .i_wr_mask('1)
  );

  // Assertions
`ifndef SYNTHESIS
  a_no_read_during_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_read_en |-> init_done_r);

  a_no_read_during_tag_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_read_en && i_tag_write_en));

  a_writes_after_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_tag_write_en || i_state_write_en) |-> init_done_r);
`endif

endmodule
