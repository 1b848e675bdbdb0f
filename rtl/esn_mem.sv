// Memory-to-memory top: reset synchronizer and engine core
module esn_mem
  import esn_pkg::*;
(
    input  logic         clk_i,
    input  logic         rst_ni,
    // APB slave
    input  logic         apb_psel_i,
    input  logic         apb_penable_i,
    input  logic         apb_pwrite_i,
    input  logic  [11:0] apb_paddr_i,
    input  logic  [31:0] apb_pwdata_i,
    input  logic  [ 3:0] apb_pstrb_i,
    output logic         apb_pready_o,
    output logic  [31:0] apb_prdata_o,
    output logic         apb_pslverr_o,
    output logic         irq_o,
    // AXI4 master
    output logic  [ 3:0] m_axi_arid_o,
    output addr_t        m_axi_araddr_o,
    output logic  [ 7:0] m_axi_arlen_o,
    output logic  [ 2:0] m_axi_arsize_o,
    output logic  [ 1:0] m_axi_arburst_o,
    output logic         m_axi_arvalid_o,
    input  logic         m_axi_arready_i,
    input  logic  [ 3:0] m_axi_rid_i,
    input  beat_t        m_axi_rdata_i,
    input  logic  [ 1:0] m_axi_rresp_i,
    input  logic         m_axi_rlast_i,
    input  logic         m_axi_rvalid_i,
    output logic         m_axi_rready_o,
    output logic  [ 3:0] m_axi_awid_o,
    output addr_t        m_axi_awaddr_o,
    output logic  [ 7:0] m_axi_awlen_o,
    output logic  [ 2:0] m_axi_awsize_o,
    output logic  [ 1:0] m_axi_awburst_o,
    output logic         m_axi_awvalid_o,
    input  logic         m_axi_awready_i,
    output beat_t        m_axi_wdata_o,
    output strb_t        m_axi_wstrb_o,
    output logic         m_axi_wlast_o,
    output logic         m_axi_wvalid_o,
    input  logic         m_axi_wready_i,
    input  logic  [ 3:0] m_axi_bid_i,
    input  logic  [ 1:0] m_axi_bresp_i,
    input  logic         m_axi_bvalid_i,
    output logic         m_axi_bready_o
);

  logic rst_sync_n;

  esn_sync_reset u_sync_reset (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .rst_sync_no(rst_sync_n)
  );

  esn_core u_core (
      .clk_i(clk_i),
      .rst_ni(rst_sync_n),
      .apb_psel_i(apb_psel_i),
      .apb_penable_i(apb_penable_i),
      .apb_pwrite_i(apb_pwrite_i),
      .apb_paddr_i(apb_paddr_i),
      .apb_pwdata_i(apb_pwdata_i),
      .apb_pstrb_i(apb_pstrb_i),
      .apb_pready_o(apb_pready_o),
      .apb_prdata_o(apb_prdata_o),
      .apb_pslverr_o(apb_pslverr_o),
      .irq_o(irq_o),
      .m_axi_arid_o(m_axi_arid_o),
      .m_axi_araddr_o(m_axi_araddr_o),
      .m_axi_arlen_o(m_axi_arlen_o),
      .m_axi_arsize_o(m_axi_arsize_o),
      .m_axi_arburst_o(m_axi_arburst_o),
      .m_axi_arvalid_o(m_axi_arvalid_o),
      .m_axi_arready_i(m_axi_arready_i),
      .m_axi_rid_i(m_axi_rid_i),
      .m_axi_rdata_i(m_axi_rdata_i),
      .m_axi_rresp_i(m_axi_rresp_i),
      .m_axi_rlast_i(m_axi_rlast_i),
      .m_axi_rvalid_i(m_axi_rvalid_i),
      .m_axi_rready_o(m_axi_rready_o),
      .m_axi_awid_o(m_axi_awid_o),
      .m_axi_awaddr_o(m_axi_awaddr_o),
      .m_axi_awlen_o(m_axi_awlen_o),
      .m_axi_awsize_o(m_axi_awsize_o),
      .m_axi_awburst_o(m_axi_awburst_o),
      .m_axi_awvalid_o(m_axi_awvalid_o),
      .m_axi_awready_i(m_axi_awready_i),
      .m_axi_wdata_o(m_axi_wdata_o),
      .m_axi_wstrb_o(m_axi_wstrb_o),
      .m_axi_wlast_o(m_axi_wlast_o),
      .m_axi_wvalid_o(m_axi_wvalid_o),
      .m_axi_wready_i(m_axi_wready_i),
      .m_axi_bid_i(m_axi_bid_i),
      .m_axi_bresp_i(m_axi_bresp_i),
      .m_axi_bvalid_i(m_axi_bvalid_i),
      .m_axi_bready_o(m_axi_bready_o)
  );

endmodule
