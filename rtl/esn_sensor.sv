// Sensor top: reset synchronizer, engine core and event binner
module esn_sensor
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
    output logic         m_axi_bready_o,
    // Address-event stream
    input  logic  [63:0] s_axis_aer_tdata_i,
    input  logic         s_axis_aer_tvalid_i,
    output logic         s_axis_aer_tready_o,
    // Class-count stream
    output logic  [31:0] m_axis_cls_tdata_o,
    output logic         m_axis_cls_tlast_o,
    output logic         m_axis_cls_tvalid_o,
    input  logic         m_axis_cls_tready_i
);

  logic rst_sync_n;

  logic regs_bin_write;
  logic [4:0] regs_bin_index;
  logic [4:0] regs_bin_write_index;
  logic [31:0] regs_bin_wdata;
  logic [31:0] bin_regs_rdata;
  logic bin_regs_class;
  logic bin_regs_start_valid;
  addr_t bin_regs_chain_base;
  logic regs_bin_start_ready;
  logic bin_regs_result;
  logic regs_bin_chain_start;
  logic regs_bin_chain_end;
  chain_result_t regs_bin_result;
  logic seq_bin_first_layer_done;
  logic seq_bin_stop;
  logic seq_bin_flushing;
  logic core_bin_clear;
  logic seq_bin_class_start;
  addr_t seq_bin_class_base;
  logic [ChannelWidth-1:0] seq_bin_class_channels;
  logic bin_seq_class_done;
  logic bin_seq_class_held;
  logic bin_dma_write_req_valid;
  logic dma_bin_write_req_ready;
  dma_req_t bin_dma_write_req;
  logic bin_dma_write_data_valid;
  logic dma_bin_write_data_ready;
  dma_wdata_t bin_dma_write_data;
  logic dma_bin_write_done;
  logic bin_dma_read_req_valid;
  logic dma_bin_read_req_ready;
  dma_req_t bin_dma_read_req;
  logic dma_bin_read_valid;
  beat_t dma_bin_read_data;
  logic dma_bin_read_error;

  esn_sync_reset u_sync_reset (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .rst_sync_no(rst_sync_n)
  );

  esn_core #(
      .HasBinner(1'b1)
  ) u_core (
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
      .m_axi_bready_o(m_axi_bready_o),
      .regs_bin_write_o(regs_bin_write),
      .regs_bin_index_o(regs_bin_index),
      .regs_bin_write_index_o(regs_bin_write_index),
      .regs_bin_wdata_o(regs_bin_wdata),
      .bin_regs_rdata_i(bin_regs_rdata),
      .bin_regs_class_i(bin_regs_class),
      .bin_regs_start_valid_i(bin_regs_start_valid),
      .bin_regs_chain_base_i(bin_regs_chain_base),
      .regs_bin_start_ready_o(regs_bin_start_ready),
      .bin_regs_result_i(bin_regs_result),
      .regs_bin_chain_start_o(regs_bin_chain_start),
      .regs_bin_chain_end_o(regs_bin_chain_end),
      .regs_bin_result_o(regs_bin_result),
      .seq_bin_first_layer_done_o(seq_bin_first_layer_done),
      .seq_bin_stop_o(seq_bin_stop),
      .seq_bin_flushing_o(seq_bin_flushing),
      .core_bin_clear_o(core_bin_clear),
      .seq_bin_class_start_o(seq_bin_class_start),
      .seq_bin_class_base_o(seq_bin_class_base),
      .seq_bin_class_channels_o(seq_bin_class_channels),
      .bin_seq_class_done_i(bin_seq_class_done),
      .bin_seq_class_held_i(bin_seq_class_held),
      .bin_dma_write_req_valid_i(bin_dma_write_req_valid),
      .dma_bin_write_req_ready_o(dma_bin_write_req_ready),
      .bin_dma_write_req_i(bin_dma_write_req),
      .bin_dma_write_data_valid_i(bin_dma_write_data_valid),
      .dma_bin_write_data_ready_o(dma_bin_write_data_ready),
      .bin_dma_write_data_i(bin_dma_write_data),
      .dma_bin_write_done_o(dma_bin_write_done),
      .bin_dma_read_req_valid_i(bin_dma_read_req_valid),
      .dma_bin_read_req_ready_o(dma_bin_read_req_ready),
      .bin_dma_read_req_i(bin_dma_read_req),
      .dma_bin_read_valid_o(dma_bin_read_valid),
      .dma_bin_read_data_o(dma_bin_read_data),
      .dma_bin_read_error_o(dma_bin_read_error)
  );

  esn_binner u_binner (
      .clk_i(clk_i),
      .rst_ni(rst_sync_n),
      .s_axis_aer_tdata_i(s_axis_aer_tdata_i),
      .s_axis_aer_tvalid_i(s_axis_aer_tvalid_i),
      .s_axis_aer_tready_o(s_axis_aer_tready_o),
      .m_axis_cls_tdata_o(m_axis_cls_tdata_o),
      .m_axis_cls_tlast_o(m_axis_cls_tlast_o),
      .m_axis_cls_tvalid_o(m_axis_cls_tvalid_o),
      .m_axis_cls_tready_i(m_axis_cls_tready_i),
      .regs_bin_write_i(regs_bin_write),
      .regs_bin_index_i(regs_bin_index),
      .regs_bin_write_index_i(regs_bin_write_index),
      .regs_bin_wdata_i(regs_bin_wdata),
      .bin_regs_rdata_o(bin_regs_rdata),
      .bin_regs_class_o(bin_regs_class),
      .bin_regs_start_valid_o(bin_regs_start_valid),
      .bin_regs_chain_base_o(bin_regs_chain_base),
      .regs_bin_start_ready_i(regs_bin_start_ready),
      .bin_regs_result_o(bin_regs_result),
      .regs_bin_chain_start_i(regs_bin_chain_start),
      .regs_bin_chain_end_i(regs_bin_chain_end),
      .regs_bin_result_i(regs_bin_result),
      .seq_bin_first_layer_done_i(seq_bin_first_layer_done),
      .seq_bin_stop_i(seq_bin_stop),
      .seq_bin_flushing_i(seq_bin_flushing),
      .core_bin_clear_i(core_bin_clear),
      .seq_bin_class_start_i(seq_bin_class_start),
      .seq_bin_class_base_i(seq_bin_class_base),
      .seq_bin_class_channels_i(seq_bin_class_channels),
      .bin_seq_class_done_o(bin_seq_class_done),
      .bin_seq_class_held_o(bin_seq_class_held),
      .bin_dma_write_req_valid_o(bin_dma_write_req_valid),
      .dma_bin_write_req_ready_i(dma_bin_write_req_ready),
      .bin_dma_write_req_o(bin_dma_write_req),
      .bin_dma_write_data_valid_o(bin_dma_write_data_valid),
      .dma_bin_write_data_ready_i(dma_bin_write_data_ready),
      .bin_dma_write_data_o(bin_dma_write_data),
      .dma_bin_write_done_i(dma_bin_write_done),
      .bin_dma_read_req_valid_o(bin_dma_read_req_valid),
      .dma_bin_read_req_ready_i(dma_bin_read_req_ready),
      .bin_dma_read_req_o(bin_dma_read_req),
      .dma_bin_read_valid_i(dma_bin_read_valid),
      .dma_bin_read_data_i(dma_bin_read_data),
      .dma_bin_read_error_i(dma_bin_read_error)
  );

endmodule
