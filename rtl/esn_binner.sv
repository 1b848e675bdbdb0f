// Event binner of esn_sensor. The intake bins address events into one of two bitmaps by time
// window, the scan turns each closed bitmap into one timestep's input region and clears it, and
// after T windows the set of regions is full and its chain is started through the registers. At
// the end of a chain with a classifier layer the class counts go out on the class stream.
module esn_binner
  import esn_pkg::*;
(
    input  logic                             clk_i,
    input  logic                             rst_ni,
    // Address-event stream
    input  logic          [            63:0] s_axis_aer_tdata_i,
    input  logic                             s_axis_aer_tvalid_i,
    output logic                             s_axis_aer_tready_o,
    // Class-count stream
    output logic          [            31:0] m_axis_cls_tdata_o,
    output logic                             m_axis_cls_tlast_o,
    output logic                             m_axis_cls_tvalid_o,
    input  logic                             m_axis_cls_tready_i,
    // Registers and chain starts
    input  logic                             regs_bin_write_i,
    input  logic          [             4:0] regs_bin_index_i,
    input  logic          [             4:0] regs_bin_write_index_i,
    input  logic          [            31:0] regs_bin_wdata_i,
    output logic          [            31:0] bin_regs_rdata_o,
    output logic                             bin_regs_class_o,
    output logic                             bin_regs_start_valid_o,
    output addr_t                            bin_regs_chain_base_o,
    input  logic                             regs_bin_start_ready_i,
    // Chain results
    output logic                             bin_regs_result_o,
    input  logic                             regs_bin_chain_start_i,
    input  logic                             regs_bin_chain_end_i,
    input  chain_result_t                    regs_bin_result_i,
    // Chain events
    input  logic                             seq_bin_first_layer_done_i,
    input  logic                             seq_bin_stop_i,
    input  logic                             seq_bin_flushing_i,
    input  logic                             core_bin_clear_i,
    input  logic                             seq_bin_class_start_i,
    input  addr_t                            seq_bin_class_base_i,
    input  logic          [ChannelWidth-1:0] seq_bin_class_channels_i,
    output logic                             bin_seq_class_done_o,
    output logic                             bin_seq_class_held_o,
    // DMA clients
    output logic                             bin_dma_write_req_valid_o,
    input  logic                             dma_bin_write_req_ready_i,
    output dma_req_t                         bin_dma_write_req_o,
    output logic                             bin_dma_write_data_valid_o,
    input  logic                             dma_bin_write_data_ready_i,
    output dma_wdata_t                       bin_dma_write_data_o,
    input  logic                             dma_bin_write_done_i,
    output logic                             bin_dma_read_req_valid_o,
    input  logic                             dma_bin_read_req_ready_i,
    output dma_req_t                         bin_dma_read_req_o,
    input  logic                             dma_bin_read_valid_i,
    input  beat_t                            dma_bin_read_data_i,
    input  logic                             dma_bin_read_error_i
);

  bin_cfg_t regs_all_cfg;
  logic regs_all_enable;
  logic regs_all_enable_rise;
  logic regs_all_enable_fall;

  logic intake_scan_write_valid;
  logic intake_scan_write_bitmap;
  coord_t intake_scan_write_row;
  logic intake_scan_write_polarity;
  coord_t intake_scan_write_col;
  logic intake_scan_close;
  logic intake_scan_close_bitmap;
  bin_window_t intake_scan_close_window;
  logic scan_intake_sweeping;
  logic [1:0] scan_intake_bitmap_busy;

  logic scan_sets_done;
  logic scan_sets_done_set;
  logic [1:0] sets_scan_full;

  logic intake_regs_event;
  logic intake_regs_backward;
  logic intake_regs_range;
  logic intake_regs_window;
  logic intake_regs_held;
  bin_window_t intake_regs_window_tag;
  logic sets_regs_start;
  logic sets_results_start_set;
  logic [31:0] settings_rdata;
  logic [31:0] results_rdata;

  esn_binner_regs u_regs (
      .clk_i                   (clk_i),
      .rst_ni                  (rst_ni),
      .regs_bin_write_i        (regs_bin_write_i && !regs_bin_write_index_i[4]),
      .regs_bin_index_i        (regs_bin_index_i[3:0]),
      .regs_bin_write_index_i  (regs_bin_write_index_i[3:0]),
      .regs_bin_wdata_i        (regs_bin_wdata_i),
      .bin_regs_rdata_o        (settings_rdata),
      .regs_all_cfg_o          (regs_all_cfg),
      .regs_all_enable_o       (regs_all_enable),
      .regs_all_enable_rise_o  (regs_all_enable_rise),
      .regs_all_enable_fall_o  (regs_all_enable_fall),
      .intake_regs_event_i     (intake_regs_event),
      .intake_regs_backward_i  (intake_regs_backward),
      .intake_regs_range_i     (intake_regs_range),
      .intake_regs_window_i    (intake_regs_window),
      .sets_regs_start_i       (sets_regs_start),
      .scan_regs_sweeping_i    (scan_intake_sweeping),
      .sets_regs_full_i        (sets_scan_full),
      .intake_regs_held_i      (intake_regs_held),
      .intake_regs_window_tag_i(intake_regs_window_tag)
  );

  esn_binner_intake u_intake (
      .clk_i                       (clk_i),
      .rst_ni                      (rst_ni),
      .s_axis_aer_tdata_i          (s_axis_aer_tdata_i),
      .s_axis_aer_tvalid_i         (s_axis_aer_tvalid_i),
      .s_axis_aer_tready_o         (s_axis_aer_tready_o),
      .regs_all_cfg_i              (regs_all_cfg),
      .regs_all_enable_i           (regs_all_enable),
      .regs_all_enable_rise_i      (regs_all_enable_rise),
      .regs_all_enable_fall_i      (regs_all_enable_fall),
      .seq_bin_flushing_i          (seq_bin_flushing_i),
      .core_bin_clear_i            (core_bin_clear_i),
      .scan_intake_sweeping_i      (scan_intake_sweeping),
      .scan_intake_bitmap_busy_i   (scan_intake_bitmap_busy),
      .intake_scan_write_valid_o   (intake_scan_write_valid),
      .intake_scan_write_bitmap_o  (intake_scan_write_bitmap),
      .intake_scan_write_row_o     (intake_scan_write_row),
      .intake_scan_write_polarity_o(intake_scan_write_polarity),
      .intake_scan_write_col_o     (intake_scan_write_col),
      .intake_scan_close_o         (intake_scan_close),
      .intake_scan_close_bitmap_o  (intake_scan_close_bitmap),
      .intake_scan_close_window_o  (intake_scan_close_window),
      .intake_regs_event_o         (intake_regs_event),
      .intake_regs_backward_o      (intake_regs_backward),
      .intake_regs_range_o         (intake_regs_range),
      .intake_regs_window_o        (intake_regs_window),
      .intake_regs_held_o          (intake_regs_held),
      .intake_regs_window_tag_o    (intake_regs_window_tag)
  );

  esn_binner_scan u_scan (
      .clk_i                       (clk_i),
      .rst_ni                      (rst_ni),
      .regs_all_cfg_i              (regs_all_cfg),
      .regs_all_enable_rise_i      (regs_all_enable_rise),
      .regs_all_enable_fall_i      (regs_all_enable_fall),
      .seq_bin_flushing_i          (seq_bin_flushing_i),
      .core_bin_clear_i            (core_bin_clear_i),
      .intake_scan_write_valid_i   (intake_scan_write_valid),
      .intake_scan_write_bitmap_i  (intake_scan_write_bitmap),
      .intake_scan_write_row_i     (intake_scan_write_row),
      .intake_scan_write_polarity_i(intake_scan_write_polarity),
      .intake_scan_write_col_i     (intake_scan_write_col),
      .intake_scan_close_i         (intake_scan_close),
      .intake_scan_close_bitmap_i  (intake_scan_close_bitmap),
      .intake_scan_close_window_i  (intake_scan_close_window),
      .scan_intake_sweeping_o      (scan_intake_sweeping),
      .scan_intake_bitmap_busy_o   (scan_intake_bitmap_busy),
      .sets_scan_full_i            (sets_scan_full),
      .scan_sets_done_o            (scan_sets_done),
      .scan_sets_done_set_o        (scan_sets_done_set),
      .scan_dma_req_valid_o        (bin_dma_write_req_valid_o),
      .dma_scan_req_ready_i        (dma_bin_write_req_ready_i),
      .scan_dma_req_o              (bin_dma_write_req_o),
      .scan_dma_data_valid_o       (bin_dma_write_data_valid_o),
      .dma_scan_data_ready_i       (dma_bin_write_data_ready_i),
      .scan_dma_data_o             (bin_dma_write_data_o),
      .dma_scan_write_done_i       (dma_bin_write_done_i)
  );

  esn_binner_sets u_sets (
      .clk_i                     (clk_i),
      .rst_ni                    (rst_ni),
      .regs_all_cfg_i            (regs_all_cfg),
      .regs_all_enable_rise_i    (regs_all_enable_rise),
      .regs_all_enable_fall_i    (regs_all_enable_fall),
      .core_bin_clear_i          (core_bin_clear_i),
      .scan_sets_done_i          (scan_sets_done),
      .scan_sets_done_set_i      (scan_sets_done_set),
      .sets_scan_full_o          (sets_scan_full),
      .bin_regs_start_valid_o    (bin_regs_start_valid_o),
      .bin_regs_chain_base_o     (bin_regs_chain_base_o),
      .regs_bin_start_ready_i    (regs_bin_start_ready_i),
      .seq_bin_first_layer_done_i(seq_bin_first_layer_done_i),
      .seq_bin_stop_i            (seq_bin_stop_i),
      .sets_regs_start_o         (sets_regs_start),
      .sets_results_start_set_o  (sets_results_start_set)
  );

  esn_binner_class u_class (
      .clk_i                     (clk_i),
      .rst_ni                    (rst_ni),
      .seq_bin_flushing_i        (seq_bin_flushing_i),
      .core_bin_clear_i          (core_bin_clear_i),
      .seq_bin_class_start_i     (seq_bin_class_start_i),
      .seq_bin_class_base_i      (seq_bin_class_base_i),
      .seq_bin_class_channels_i  (seq_bin_class_channels_i),
      .bin_seq_class_done_o      (bin_seq_class_done_o),
      .class_dma_read_req_valid_o(bin_dma_read_req_valid_o),
      .dma_class_read_req_ready_i(dma_bin_read_req_ready_i),
      .class_dma_read_req_o      (bin_dma_read_req_o),
      .dma_class_read_valid_i    (dma_bin_read_valid_i),
      .dma_class_read_data_i     (dma_bin_read_data_i),
      .dma_class_error_i         (dma_bin_read_error_i),
      .m_axis_cls_tdata_o        (m_axis_cls_tdata_o),
      .m_axis_cls_tlast_o        (m_axis_cls_tlast_o),
      .m_axis_cls_tvalid_o       (m_axis_cls_tvalid_o),
      .m_axis_cls_tready_i       (m_axis_cls_tready_i)
  );

  esn_binner_results u_results (
      .clk_i                     (clk_i),
      .rst_ni                    (rst_ni),
      .regs_results_write_i      (regs_bin_write_i && regs_bin_write_index_i[4]),
      .regs_results_index_i      (regs_bin_index_i[3:0]),
      .regs_results_write_index_i(regs_bin_write_index_i[3:0]),
      .results_regs_rdata_o      (results_rdata),
      .regs_bin_chain_start_i    (regs_bin_chain_start_i),
      .regs_bin_start_ready_i    (regs_bin_start_ready_i),
      .sets_results_start_set_i  (sets_results_start_set),
      .regs_bin_chain_end_i      (regs_bin_chain_end_i),
      .regs_bin_result_i         (regs_bin_result_i),
      .class_results_done_i      (bin_seq_class_done_o),
      .bin_regs_result_o         (bin_regs_result_o)
  );

  assign bin_regs_rdata_o = regs_bin_index_i[4] ? results_rdata : settings_rdata;
  assign bin_regs_class_o = bin_seq_class_done_o;
  assign bin_seq_class_held_o = m_axis_cls_tvalid_o;

endmodule
