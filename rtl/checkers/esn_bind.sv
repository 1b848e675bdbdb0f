// Checker bindings for simulation
module esn_bind;

  bind esn_ram_1r1w esn_ram_1r1w_chk #(
      .Depth (Depth),
      .Slices(Slices)
  ) u_ram_1r1w_chk (
      .clk_i  (clk_i),
      .re_i   (re_i),
      .raddr_i(raddr_i),
      .we_i   (we_i),
      .waddr_i(waddr_i)
  );

  bind esn_sched esn_sched_chk u_sched_chk (
      .clk_i                     (clk_i),
      .rst_ni                    (rst_ni),
      .core_all_clear_i          (core_all_clear_i),
      .seq_sched_alloc_valid_i   (seq_sched_alloc_valid_i),
      .sched_seq_alloc_ready_o   (sched_seq_alloc_ready_o),
      .seq_sched_alloc_job_i     (seq_sched_alloc_job_i),
      .sched_seq_alloc_slot_o    (sched_seq_alloc_slot_o),
      .sched_all_ctx_valid_o     (sched_all_ctx_valid_o),
      .sched_group_commit_valid_o(sched_group_commit_valid_o),
      .sched_group_commit_slot_o (sched_group_commit_slot_o),
      .group_sched_commit_done_i (group_sched_commit_done_i)
  );

  bind esn_dma esn_dma_chk u_dma_chk (
      .clk_i                        (clk_i),
      .rst_ni                       (rst_ni),
      .core_all_clear_i             (core_all_clear_i),
      .seq_dma_flush_i              (seq_dma_flush_i),
      .dma_seq_idle_o               (dma_seq_idle_o),
      .dma_seq_error_o              (dma_seq_error_o),
      .dma_client_read_valid_o      (dma_client_read_valid_o),
      .client_dma_write_data_valid_i(client_dma_write_data_valid_i),
      .dma_client_write_data_ready_o(dma_client_write_data_ready_o),
      .m_axi_araddr_o               (m_axi_araddr_o),
      .m_axi_arlen_o                (m_axi_arlen_o),
      .m_axi_arsize_o               (m_axi_arsize_o),
      .m_axi_arburst_o              (m_axi_arburst_o),
      .m_axi_arvalid_o              (m_axi_arvalid_o),
      .m_axi_arready_i              (m_axi_arready_i),
      .m_axi_rlast_i                (m_axi_rlast_i),
      .m_axi_rvalid_i               (m_axi_rvalid_i),
      .m_axi_rready_o               (m_axi_rready_o),
      .m_axi_awaddr_o               (m_axi_awaddr_o),
      .m_axi_awlen_o                (m_axi_awlen_o),
      .m_axi_awsize_o               (m_axi_awsize_o),
      .m_axi_awburst_o              (m_axi_awburst_o),
      .m_axi_awvalid_o              (m_axi_awvalid_o),
      .m_axi_awready_i              (m_axi_awready_i),
      .m_axi_wdata_o                (m_axi_wdata_o),
      .m_axi_wstrb_o                (m_axi_wstrb_o),
      .m_axi_wlast_o                (m_axi_wlast_o),
      .m_axi_wvalid_o               (m_axi_wvalid_o),
      .m_axi_wready_i               (m_axi_wready_i),
      .m_axi_bvalid_i               (m_axi_bvalid_i),
      .m_axi_bready_o               (m_axi_bready_o),
      .read_issue_i                 (u_read.ar_load_s0),
      .read_issue_weight_i          (u_read.grant_client_s0 >= 3'(RdWeight0))
  );

endmodule
