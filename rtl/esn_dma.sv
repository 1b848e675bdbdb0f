// AXI4 master shared by every read and write client
module esn_dma
  import esn_pkg::*;
(
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  logic                             core_all_clear_i,
    // Flush: stop issuing, finish issued bursts, report idle
    input  logic                             seq_dma_flush_i,
    output logic                             dma_seq_idle_o,
    output logic                             dma_seq_writes_pending_o,
    output logic                             dma_seq_error_o,
    output logic                             dma_seq_error_write_o,
    output addr_t                            dma_seq_error_addr_o,
    // Read clients whose error responses belong to the next layer and are held by the sequencer
    input  logic       [ NumReadClients-1:0] seq_dma_read_held_i,
    output logic                             dma_seq_held_error_o,
    output addr_t                            dma_seq_held_error_addr_o,
    // Response to the last burst of a binner write request
    output logic                             dma_bin_write_done_o,
    // Read clients in rd_client_e order, each asking only with room for every beat
    input  logic       [ NumReadClients-1:0] client_dma_read_req_valid_i,
    output logic       [ NumReadClients-1:0] dma_client_read_req_ready_o,
    input  dma_req_t   [ NumReadClients-1:0] client_dma_read_req_i,
    output logic       [ NumReadClients-1:0] dma_client_read_valid_o,
    output logic                             dma_client_read_last_o,
    output beat_t                            dma_client_read_data_o,
    // Write clients: a request, then exactly its beats of data
    input  logic       [NumWriteClients-1:0] client_dma_write_req_valid_i,
    output logic       [NumWriteClients-1:0] dma_client_write_req_ready_o,
    input  dma_req_t   [NumWriteClients-1:0] client_dma_write_req_i,
    input  logic       [NumWriteClients-1:0] client_dma_write_data_valid_i,
    output logic       [NumWriteClients-1:0] dma_client_write_data_ready_o,
    input  dma_wdata_t [NumWriteClients-1:0] client_dma_write_data_i,
    // AXI4 master
    output logic       [                3:0] m_axi_arid_o,
    output addr_t                            m_axi_araddr_o,
    output logic       [                7:0] m_axi_arlen_o,
    output logic       [                2:0] m_axi_arsize_o,
    output logic       [                1:0] m_axi_arburst_o,
    output logic                             m_axi_arvalid_o,
    input  logic                             m_axi_arready_i,
    input  logic       [                3:0] m_axi_rid_i,
    input  beat_t                            m_axi_rdata_i,
    input  logic       [                1:0] m_axi_rresp_i,
    input  logic                             m_axi_rlast_i,
    input  logic                             m_axi_rvalid_i,
    output logic                             m_axi_rready_o,
    output logic       [                3:0] m_axi_awid_o,
    output addr_t                            m_axi_awaddr_o,
    output logic       [                7:0] m_axi_awlen_o,
    output logic       [                2:0] m_axi_awsize_o,
    output logic       [                1:0] m_axi_awburst_o,
    output logic                             m_axi_awvalid_o,
    input  logic                             m_axi_awready_i,
    output beat_t                            m_axi_wdata_o,
    output strb_t                            m_axi_wstrb_o,
    output logic                             m_axi_wlast_o,
    output logic                             m_axi_wvalid_o,
    input  logic                             m_axi_wready_i,
    input  logic       [                3:0] m_axi_bid_i,
    input  logic       [                1:0] m_axi_bresp_i,
    input  logic                             m_axi_bvalid_i,
    output logic                             m_axi_bready_o
);

  localparam logic [2:0] AxiSize16 = 3'd4;
  localparam logic [1:0] AxiBurstIncr = 2'b01;

  logic  read_idle;
  logic  read_error_any;
  logic  read_error;
  addr_t read_error_addr;
  logic  write_idle;
  logic  write_pending;
  logic  write_error;
  addr_t write_error_addr;

  logic  read_error_held;
  logic  held_error_q;
  addr_t held_error_addr_q;

  logic  error_seen_q;
  logic  error_q;
  logic  error_write_q;
  addr_t error_addr_q;

  esn_dma_read u_read (
      .clk_i                      (clk_i),
      .rst_ni                     (rst_ni),
      .core_all_clear_i           (core_all_clear_i),
      .seq_dma_flush_i            (seq_dma_flush_i),
      .read_idle_o                (read_idle),
      .read_error_o               (read_error_any),
      .read_error_addr_o          (read_error_addr),
      .client_dma_read_req_valid_i(client_dma_read_req_valid_i),
      .dma_client_read_req_ready_o(dma_client_read_req_ready_o),
      .client_dma_read_req_i      (client_dma_read_req_i),
      .dma_client_read_valid_o    (dma_client_read_valid_o),
      .dma_client_read_last_o     (dma_client_read_last_o),
      .dma_client_read_data_o     (dma_client_read_data_o),
      .m_axi_araddr_o             (m_axi_araddr_o),
      .m_axi_arlen_o              (m_axi_arlen_o),
      .m_axi_arvalid_o            (m_axi_arvalid_o),
      .m_axi_arready_i            (m_axi_arready_i),
      .m_axi_rdata_i              (m_axi_rdata_i),
      .m_axi_rresp_i              (m_axi_rresp_i),
      .m_axi_rvalid_i             (m_axi_rvalid_i),
      .m_axi_rready_o             (m_axi_rready_o)
  );

  esn_dma_write u_write (
      .clk_i                        (clk_i),
      .rst_ni                       (rst_ni),
      .core_all_clear_i             (core_all_clear_i),
      .seq_dma_flush_i              (seq_dma_flush_i),
      .write_idle_o                 (write_idle),
      .write_pending_o              (write_pending),
      .write_error_o                (write_error),
      .write_error_addr_o           (write_error_addr),
      .write_binner_done_o          (dma_bin_write_done_o),
      .client_dma_write_req_valid_i (client_dma_write_req_valid_i),
      .dma_client_write_req_ready_o (dma_client_write_req_ready_o),
      .client_dma_write_req_i       (client_dma_write_req_i),
      .client_dma_write_data_valid_i(client_dma_write_data_valid_i),
      .dma_client_write_data_ready_o(dma_client_write_data_ready_o),
      .client_dma_write_data_i      (client_dma_write_data_i),
      .m_axi_awaddr_o               (m_axi_awaddr_o),
      .m_axi_awlen_o                (m_axi_awlen_o),
      .m_axi_awvalid_o              (m_axi_awvalid_o),
      .m_axi_awready_i              (m_axi_awready_i),
      .m_axi_wdata_o                (m_axi_wdata_o),
      .m_axi_wstrb_o                (m_axi_wstrb_o),
      .m_axi_wlast_o                (m_axi_wlast_o),
      .m_axi_wvalid_o               (m_axi_wvalid_o),
      .m_axi_wready_i               (m_axi_wready_i),
      .m_axi_bresp_i                (m_axi_bresp_i),
      .m_axi_bvalid_i               (m_axi_bvalid_i),
      .m_axi_bready_o               (m_axi_bready_o)
  );

  // Fixed AXI attributes
  assign m_axi_arid_o = '0;
  assign m_axi_arsize_o = AxiSize16;
  assign m_axi_arburst_o = AxiBurstIncr;
  assign m_axi_awid_o = '0;
  assign m_axi_awsize_o = AxiSize16;
  assign m_axi_awburst_o = AxiBurstIncr;

  // An error on a read of the next layer goes to the sequencer, which holds it until the
  // current layer has completed, and never takes the first-error latch
  assign read_error_held = read_error_any
      && ((dma_client_read_valid_o & seq_dma_read_held_i) != '0);
  assign read_error = read_error_any && !read_error_held;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_error_q <= 1'b0;
      held_error_addr_q <= '0;
    end else if (core_all_clear_i) begin
      held_error_q <= 1'b0;
      held_error_addr_q <= '0;
    end else begin
      held_error_q <= read_error_held;
      if (read_error_held) begin
        held_error_addr_q <= read_error_addr;
      end
    end
  end

  assign dma_seq_held_error_o = held_error_q;
  assign dma_seq_held_error_addr_o = held_error_addr_q;

  // Only the first error is reported, and a read error wins a tie
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      error_seen_q <= 1'b0;
      error_q <= 1'b0;
      error_write_q <= 1'b0;
      error_addr_q <= '0;
    end else if (core_all_clear_i) begin
      error_seen_q <= 1'b0;
      error_q <= 1'b0;
      error_write_q <= 1'b0;
      error_addr_q <= '0;
    end else begin
      error_q <= 1'b0;
      error_write_q <= 1'b0;
      if ((read_error || write_error) && !error_seen_q) begin
        error_seen_q <= 1'b1;
        error_q <= 1'b1;
        error_write_q <= !read_error;
        error_addr_q <= read_error ? read_error_addr : write_error_addr;
      end
    end
  end

  assign dma_seq_error_o = error_q;
  assign dma_seq_error_write_o = error_write_q;
  assign dma_seq_error_addr_o = error_addr_q;
  assign dma_seq_idle_o = read_idle && write_idle;
  assign dma_seq_writes_pending_o = write_pending;

endmodule
