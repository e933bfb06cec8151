// Testbench top: the slice with its ports named for the AXI and APB drivers
module crl_tb_top
  import crl_pkg::*;
#(
    parameter int unsigned SETS = 2048,
    parameter int unsigned MSHRS = 48,
    parameter bit PREDICTOR_EN = 1'b1,
    parameter bit JOIN_EN = 1'b1,
    parameter bit FEEDBACK_EN = 1'b1
) (
    input logic clk,
    input logic rst_n,

    // Upstream slave
    input  logic                s_axi_awvalid,
    output logic                s_axi_awready,
    input  logic [AXI_ID_W-1:0] s_axi_awid,
    input  logic [  ADDR_W-1:0] s_axi_awaddr,
    input  logic [   LEN_W-1:0] s_axi_awlen,
    input  logic [         2:0] s_axi_awsize,
    input  logic [         1:0] s_axi_awburst,
    input  logic                s_axi_awlock,
    input  logic [         3:0] s_axi_awcache,
    input  logic [         2:0] s_axi_awprot,
    input  logic [         3:0] s_axi_awqos,
    input  logic [  USER_W-1:0] s_axi_awuser,

    input  logic              s_axi_wvalid,
    output logic              s_axi_wready,
    input  logic [DATA_W-1:0] s_axi_wdata,
    input  logic [STRB_W-1:0] s_axi_wstrb,
    input  logic              s_axi_wlast,

    output logic                s_axi_bvalid,
    input  logic                s_axi_bready,
    output logic [AXI_ID_W-1:0] s_axi_bid,
    output logic [         1:0] s_axi_bresp,

    input  logic                s_axi_arvalid,
    output logic                s_axi_arready,
    input  logic [AXI_ID_W-1:0] s_axi_arid,
    input  logic [  ADDR_W-1:0] s_axi_araddr,
    input  logic [   LEN_W-1:0] s_axi_arlen,
    input  logic [         2:0] s_axi_arsize,
    input  logic [         1:0] s_axi_arburst,
    input  logic                s_axi_arlock,
    input  logic [         3:0] s_axi_arcache,
    input  logic [         2:0] s_axi_arprot,
    input  logic [         3:0] s_axi_arqos,
    input  logic [  USER_W-1:0] s_axi_aruser,

    output logic                s_axi_rvalid,
    input  logic                s_axi_rready,
    output logic [AXI_ID_W-1:0] s_axi_rid,
    output logic [  DATA_W-1:0] s_axi_rdata,
    output logic [         1:0] s_axi_rresp,
    output logic                s_axi_rlast,

    // Downstream master
    output logic                m_axi_awvalid,
    input  logic                m_axi_awready,
    output logic [MEM_ID_W-1:0] m_axi_awid,
    output logic [  ADDR_W-1:0] m_axi_awaddr,
    output logic [   LEN_W-1:0] m_axi_awlen,
    output logic [         2:0] m_axi_awsize,
    output logic [         1:0] m_axi_awburst,
    output logic                m_axi_awlock,
    output logic [         3:0] m_axi_awcache,
    output logic [         2:0] m_axi_awprot,
    output logic [         3:0] m_axi_awqos,
    output logic [  PART_W-1:0] m_axi_awuser,

    output logic              m_axi_wvalid,
    input  logic              m_axi_wready,
    output logic [DATA_W-1:0] m_axi_wdata,
    output logic [STRB_W-1:0] m_axi_wstrb,
    output logic              m_axi_wlast,

    input  logic                m_axi_bvalid,
    output logic                m_axi_bready,
    input  logic [MEM_ID_W-1:0] m_axi_bid,
    input  logic [         1:0] m_axi_bresp,

    output logic                m_axi_arvalid,
    input  logic                m_axi_arready,
    output logic [MEM_ID_W-1:0] m_axi_arid,
    output logic [  ADDR_W-1:0] m_axi_araddr,
    output logic [   LEN_W-1:0] m_axi_arlen,
    output logic [         2:0] m_axi_arsize,
    output logic [         1:0] m_axi_arburst,
    output logic                m_axi_arlock,
    output logic [         3:0] m_axi_arcache,
    output logic [         2:0] m_axi_arprot,
    output logic [         3:0] m_axi_arqos,
    output logic [  PART_W-1:0] m_axi_aruser,

    input  logic                m_axi_rvalid,
    output logic                m_axi_rready,
    input  logic [MEM_ID_W-1:0] m_axi_rid,
    input  logic [  DATA_W-1:0] m_axi_rdata,
    input  logic [         1:0] m_axi_rresp,
    input  logic                m_axi_rlast,

    // Registers
    input  logic                  apb_psel,
    input  logic                  apb_penable,
    input  logic                  apb_pwrite,
    input  logic [APB_ADDR_W-1:0] apb_paddr,
    input  logic [APB_DATA_W-1:0] apb_pwdata,
    input  logic [           3:0] apb_pstrb,
    input  logic [           2:0] apb_pprot,
    output logic                  apb_pready,
    output logic [APB_DATA_W-1:0] apb_prdata,
    output logic                  apb_pslverr,

    output logic                     throttle_valid,
    output logic [CORES*LEVEL_W-1:0] throttle_level,
    output logic                     irq
);

  // A synthesized or routed netlist has its parameters built in
  crl_llc_slice
`ifndef CRL_NETLIST
  #(
      .SETS(SETS),
      .MSHRS(MSHRS),
      .PREDICTOR_EN(PREDICTOR_EN),
      .JOIN_EN(JOIN_EN),
      .FEEDBACK_EN(FEEDBACK_EN)
  )
`endif
  u_slice (
      .i_clk  (clk),
      .i_rst_n(rst_n),

      .i_s_awvalid(s_axi_awvalid),
      .o_s_awready(s_axi_awready),
      .i_s_awid(s_axi_awid),
      .i_s_awaddr(s_axi_awaddr),
      .i_s_awlen(s_axi_awlen),
      .i_s_awsize(s_axi_awsize),
      .i_s_awburst(s_axi_awburst),
      .i_s_awlock(s_axi_awlock),
      .i_s_awcache(s_axi_awcache),
      .i_s_awprot(s_axi_awprot),
      .i_s_awqos(s_axi_awqos),
      .i_s_awuser(s_axi_awuser),

      .i_s_wvalid(s_axi_wvalid),
      .o_s_wready(s_axi_wready),
      .i_s_wdata (s_axi_wdata),
      .i_s_wstrb (s_axi_wstrb),
      .i_s_wlast (s_axi_wlast),

      .o_s_bvalid(s_axi_bvalid),
      .i_s_bready(s_axi_bready),
      .o_s_bid(s_axi_bid),
      .o_s_bresp(s_axi_bresp),

      .i_s_arvalid(s_axi_arvalid),
      .o_s_arready(s_axi_arready),
      .i_s_arid(s_axi_arid),
      .i_s_araddr(s_axi_araddr),
      .i_s_arlen(s_axi_arlen),
      .i_s_arsize(s_axi_arsize),
      .i_s_arburst(s_axi_arburst),
      .i_s_arlock(s_axi_arlock),
      .i_s_arcache(s_axi_arcache),
      .i_s_arprot(s_axi_arprot),
      .i_s_arqos(s_axi_arqos),
      .i_s_aruser(s_axi_aruser),

      .o_s_rvalid(s_axi_rvalid),
      .i_s_rready(s_axi_rready),
      .o_s_rid(s_axi_rid),
      .o_s_rdata(s_axi_rdata),
      .o_s_rresp(s_axi_rresp),
      .o_s_rlast(s_axi_rlast),

      .o_m_awvalid(m_axi_awvalid),
      .i_m_awready(m_axi_awready),
      .o_m_awid(m_axi_awid),
      .o_m_awaddr(m_axi_awaddr),
      .o_m_awlen(m_axi_awlen),
      .o_m_awsize(m_axi_awsize),
      .o_m_awburst(m_axi_awburst),
      .o_m_awlock(m_axi_awlock),
      .o_m_awcache(m_axi_awcache),
      .o_m_awprot(m_axi_awprot),
      .o_m_awqos(m_axi_awqos),
      .o_m_awuser(m_axi_awuser),

      .o_m_wvalid(m_axi_wvalid),
      .i_m_wready(m_axi_wready),
      .o_m_wdata (m_axi_wdata),
      .o_m_wstrb (m_axi_wstrb),
      .o_m_wlast (m_axi_wlast),

      .i_m_bvalid(m_axi_bvalid),
      .o_m_bready(m_axi_bready),
      .i_m_bid(m_axi_bid),
      .i_m_bresp(m_axi_bresp),

      .o_m_arvalid(m_axi_arvalid),
      .i_m_arready(m_axi_arready),
      .o_m_arid(m_axi_arid),
      .o_m_araddr(m_axi_araddr),
      .o_m_arlen(m_axi_arlen),
      .o_m_arsize(m_axi_arsize),
      .o_m_arburst(m_axi_arburst),
      .o_m_arlock(m_axi_arlock),
      .o_m_arcache(m_axi_arcache),
      .o_m_arprot(m_axi_arprot),
      .o_m_arqos(m_axi_arqos),
      .o_m_aruser(m_axi_aruser),

      .i_m_rvalid(m_axi_rvalid),
      .o_m_rready(m_axi_rready),
      .i_m_rid(m_axi_rid),
      .i_m_rdata(m_axi_rdata),
      .i_m_rresp(m_axi_rresp),
      .i_m_rlast(m_axi_rlast),

      .i_apb_psel(apb_psel),
      .i_apb_penable(apb_penable),
      .i_apb_pwrite(apb_pwrite),
      .i_apb_paddr(apb_paddr),
      .i_apb_pwdata(apb_pwdata),
      .i_apb_pstrb(apb_pstrb),
      .i_apb_pprot(apb_pprot),
      .o_apb_pready(apb_pready),
      .o_apb_prdata(apb_prdata),
      .o_apb_pslverr(apb_pslverr),

      .o_throttle_valid(throttle_valid),
      .o_throttle_level(throttle_level),

      .o_irq(irq)
  );

endmodule
