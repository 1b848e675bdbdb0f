// Bindings of the functional cover points. Only the top-level testbenches compile this file.
module esn_cover_bind;

  bind esn_core esn_core_cover u_core_cover (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .seq_state_i     (u_seq.state_q),
      .cfg_i           (seq_all_cfg),
      .layer_start_i   (seq_all_cfg_load),
      .layer_end_i     (seq_regs_layer_done),
      .flush_start_i   (u_seq.flush_start),
      .flush_code_i    (u_seq.flush_code),
      .desc_fail_i     (u_seq.desc_fail),
      .desc_code_i     (u_seq.desc_code),
      // Every ABORT write counts, including one while idle, which the registers drop
      .abort_i         (u_regs.write_ctrl && u_regs.apb_pwdata_i[1]),
      .dma_error_i     (dma_seq_error),
      .held_error_i    (dma_seq_held_error),
      .layer_end_due_i (u_seq.layer_active_q && u_seq.in_layer && u_seq.quiet_q && u_seq.quiet_now),
      .class_done_i    (u_seq.bin_seq_class_done_i),
      .mbuf_load_fire_i(seq_mbuf_load_valid && mbuf_seq_load_ready),
      .mbuf_load_i     (seq_mbuf_load),
      .header_valid_i  (u_sbuf.u_loader.header_valid_s3),
      .header_fail_i   (u_sbuf.u_loader.header_fail_s3),
      .header_sum_i    (u_sbuf.u_loader.header_sum_s2),
      .spu_events_i    (spu_regs_events),
      .spu_ctx_i       ({
          gen_group[3].u_group.g_spu[1].u_spu.u_launch.launch_im2col_tag_o.ctx_slot,
          gen_group[3].u_group.g_spu[0].u_spu.u_launch.launch_im2col_tag_o.ctx_slot,
          gen_group[2].u_group.g_spu[1].u_spu.u_launch.launch_im2col_tag_o.ctx_slot,
          gen_group[2].u_group.g_spu[0].u_spu.u_launch.launch_im2col_tag_o.ctx_slot,
          gen_group[1].u_group.g_spu[1].u_spu.u_launch.launch_im2col_tag_o.ctx_slot,
          gen_group[1].u_group.g_spu[0].u_spu.u_launch.launch_im2col_tag_o.ctx_slot,
          gen_group[0].u_group.g_spu[1].u_spu.u_launch.launch_im2col_tag_o.ctx_slot,
          gen_group[0].u_group.g_spu[0].u_spu.u_launch.launch_im2col_tag_o.ctx_slot
      }),
      .ctx_valid_i     (u_sched.ctx_valid_q),
      .spu_done_i      (u_sched.spu_done_q),
      .alloc_slot_i    (u_sched.alloc_slot_q),
      .alloc_fire_i    (u_sched.alloc_fire),
      .arvalid_i       (m_axi_arvalid_o),
      .arready_i       (m_axi_arready_i),
      .rvalid_i        (m_axi_rvalid_i),
      .rready_i        (m_axi_rready_o),
      .awvalid_i       (m_axi_awvalid_o),
      .awready_i       (m_axi_awready_i),
      .wvalid_i        (m_axi_wvalid_o),
      .wready_i        (m_axi_wready_i),
      .bvalid_i        (m_axi_bvalid_i),
      .bready_i        (m_axi_bready_o)
  );

  bind esn_gap_decoder esn_gap_decoder_cover u_gap_decoder_cover (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .clear_i      (clear_i),
      .in_width_i   (settings_q.in_width),
      .s1_valid_i   (s1_valid_q),
      .s1_eop_i     (s1_eop_q),
      .s1_first_i   (s1_first_q),
      .s1_size_i    (s1_size_q),
      .s1_codeword_i(s1_codeword_q),
      .s1_spike_i   (spike),
      .s4_valid_i   (s4_valid_q),
      .s4_eop_i     (s4_eop_q),
      .s4_spike_i   (s4_spike_q),
      .s4_col_i     (s4_col_q)
  );

  bind esn_accum_lanes esn_accum_lanes_cover u_accum_lanes_cover (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .s2_valid_i  (s2_bundle_q.valid),
      .s2_forward_i(s2_forward)
  );

  bind esn_sensor esn_sensor_cover u_sensor_cover (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .aer_valid_i(s_axis_aer_tvalid_i),
      .aer_ready_i(s_axis_aer_tready_o),
      .cls_valid_i(m_axis_cls_tvalid_o),
      .cls_ready_i(m_axis_cls_tready_i)
  );

endmodule
