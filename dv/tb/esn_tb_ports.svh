// Clock, reset and the port signals common to both tops, with the AXI memory and the port
// checker on them

  localparam realtime ClockHalfPeriod = 0.938ns;

  // Clock, reset and cycle count
  logic clk_i = 1'b0;
  logic rst_ni = 1'b1;
  longint unsigned cycle = 0;

  initial forever #(ClockHalfPeriod) clk_i = ~clk_i;

  always @(posedge clk_i) begin
    cycle <= cycle + 1;
    sim_cycle <= cycle + 1;
  end

  // Common ports
  logic         irq_o;
  logic         apb_psel;
  logic         apb_penable;
  logic         apb_pwrite;
  logic [ 11:0] apb_paddr;
  logic [ 31:0] apb_pwdata;
  logic [  3:0] apb_pstrb;
  logic         apb_pready;
  logic [ 31:0] apb_prdata;
  logic         apb_pslverr;
  logic [  3:0] m_axi_arid;
  logic [ 31:0] m_axi_araddr;
  logic [  7:0] m_axi_arlen;
  logic [  2:0] m_axi_arsize;
  logic [  1:0] m_axi_arburst;
  logic         m_axi_arvalid;
  logic         m_axi_arready;
  logic [  3:0] m_axi_rid;
  logic [127:0] m_axi_rdata;
  logic [  1:0] m_axi_rresp;
  logic         m_axi_rlast;
  logic         m_axi_rvalid;
  logic         m_axi_rready;
  logic [  3:0] m_axi_awid;
  logic [ 31:0] m_axi_awaddr;
  logic [  7:0] m_axi_awlen;
  logic [  2:0] m_axi_awsize;
  logic [  1:0] m_axi_awburst;
  logic         m_axi_awvalid;
  logic         m_axi_awready;
  logic [127:0] m_axi_wdata;
  logic [ 15:0] m_axi_wstrb;
  logic         m_axi_wlast;
  logic         m_axi_wvalid;
  logic         m_axi_wready;
  logic [  3:0] m_axi_bid;
  logic [  1:0] m_axi_bresp;
  logic         m_axi_bvalid;
  logic         m_axi_bready;

  esn_axi_mem u_memory (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .s_axi_araddr_i (m_axi_araddr),
      .s_axi_arlen_i  (m_axi_arlen),
      .s_axi_arvalid_i(m_axi_arvalid),
      .s_axi_arready_o(m_axi_arready),
      .s_axi_rid_o    (m_axi_rid),
      .s_axi_rdata_o  (m_axi_rdata),
      .s_axi_rresp_o  (m_axi_rresp),
      .s_axi_rlast_o  (m_axi_rlast),
      .s_axi_rvalid_o (m_axi_rvalid),
      .s_axi_rready_i (m_axi_rready),
      .s_axi_awaddr_i (m_axi_awaddr),
      .s_axi_awlen_i  (m_axi_awlen),
      .s_axi_awvalid_i(m_axi_awvalid),
      .s_axi_awready_o(m_axi_awready),
      .s_axi_wdata_i  (m_axi_wdata),
      .s_axi_wstrb_i  (m_axi_wstrb),
      .s_axi_wlast_i  (m_axi_wlast),
      .s_axi_wvalid_i (m_axi_wvalid),
      .s_axi_wready_o (m_axi_wready),
      .s_axi_bid_o    (m_axi_bid),
      .s_axi_bresp_o  (m_axi_bresp),
      .s_axi_bvalid_o (m_axi_bvalid),
      .s_axi_bready_i (m_axi_bready)
  );

  esn_axi_chk u_axi_chk (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .arid      (m_axi_arid),
      .araddr    (m_axi_araddr),
      .arlen     (m_axi_arlen),
      .arsize    (m_axi_arsize),
      .arburst   (m_axi_arburst),
      .arvalid   (m_axi_arvalid),
      .arready   (m_axi_arready),
      .rdata     (m_axi_rdata),
      .rresp     (m_axi_rresp),
      .rlast     (m_axi_rlast),
      .rvalid    (m_axi_rvalid),
      .rready    (m_axi_rready),
      .awid      (m_axi_awid),
      .awaddr    (m_axi_awaddr),
      .awlen     (m_axi_awlen),
      .awsize    (m_axi_awsize),
      .awburst   (m_axi_awburst),
      .awvalid   (m_axi_awvalid),
      .awready   (m_axi_awready),
      .wdata     (m_axi_wdata),
      .wstrb     (m_axi_wstrb),
      .wlast     (m_axi_wlast),
      .wvalid    (m_axi_wvalid),
      .wready    (m_axi_wready),
      .bresp     (m_axi_bresp),
      .bvalid    (m_axi_bvalid),
      .bready    (m_axi_bready),
      .apb_pready(apb_pready),
      .irq       (irq_o)
  );
