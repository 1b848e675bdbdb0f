// Checker bindings for simulation
module esn_bind;

  bind esn_fifo esn_fifo_chk #(
      .Depth(Depth),
      .Width($bits(entry_t))
  ) u_fifo_chk (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (clear_i),
      .push_i     (push_i),
      .push_data_i(push_data_i),
      .pop_i      (pop_i),
      .valid_o    (valid_o),
      .head_o     (head_o),
      .full_o     (full_o),
      .count_o    (count_o)
  );

  bind esn_fifo_ram esn_fifo_chk #(
      .Depth    (Depth),
      .Width    ($bits(entry_t)),
      .FullEarly(1'b1)
  ) u_fifo_chk (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (clear_i),
      .push_i     (push_i),
      .push_data_i(push_data_i),
      .pop_i      (pop_i),
      .valid_o    (valid_o),
      .head_o     (head_o),
      .full_o     (full_o),
      .count_o    (count_o)
  );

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

  bind esn_mask_filter esn_mask_filter_chk u_mask_filter_chk (
      .clk_i                      (clk_i),
      .rst_ni                     (rst_ni),
      .core_all_clear_i           (core_all_clear_i),
      .mbuf_filter_tile_start_i   (mbuf_filter_tile_start_i),
      .mbuf_filter_tile_slot_i    (mbuf_filter_tile_slot_i),
      .mbuf_filter_entry_valid_i  (mbuf_filter_entry_valid_i),
      .entry_tile_slot            (mbuf_filter_entry_i.tile_slot),
      .entry_ordinal              (mbuf_filter_entry_i.ordinal),
      .entry_row                  (mbuf_filter_entry_i.row),
      .entry_col                  (mbuf_filter_entry_i.col),
      .im2col_filter_valid_i      (im2col_filter_valid_i),
      .filter_im2col_ready_o      (filter_im2col_ready_o),
      .im2col_filter_event_valid_i(im2col_filter_event_valid_i),
      .im2col_filter_event_i      (im2col_filter_event_i),
      .im2col_filter_pair_end_i   (im2col_filter_pair_end_i),
      .im2col_filter_tag_i        (im2col_filter_tag_i),
      .filter_accum_valid_o       (filter_accum_valid_o),
      .accum_filter_ready_i       (accum_filter_ready_i),
      .filter_accum_event_valid_o (filter_accum_event_valid_o),
      .filter_accum_event_o       (filter_accum_event_o),
      .filter_accum_pair_end_o    (filter_accum_pair_end_o),
      .filter_accum_tag_o         (filter_accum_tag_o)
  );

  bind esn_mask_filter esn_mask_order_chk u_mask_order_chk (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .core_all_clear_i (core_all_clear_i),
      .tile_start_i     (mbuf_filter_tile_start_i),
      .tile_slot_i      (mbuf_filter_tile_slot_i),
      .entry_valid_i    (mbuf_filter_entry_valid_i),
      .entry_tile_slot_i(mbuf_filter_entry_i.tile_slot)
  );

  bind esn_accum esn_accum_chk u_accum_chk (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .core_all_clear_i(core_all_clear_i),
      .mbuf_accum_entry_valid_i(mbuf_accum_entry_valid_i),
      .entry_tile_slot(mbuf_accum_entry_i.tile_slot),
      .entry_ordinal(mbuf_accum_entry_i.ordinal),
      .entry_lanes(mbuf_accum_entry_i.lanes),
      .filter_accum_valid_i(filter_accum_valid_i),
      .accum_filter_ready_o(accum_filter_ready_o),
      .filter_accum_event_valid_i(filter_accum_event_valid_i),
      .filter_accum_event_i(filter_accum_event_i),
      .filter_accum_pair_end_i(filter_accum_pair_end_i),
      .filter_accum_tag_i(filter_accum_tag_i),
      .fetch_accum_weights_valid_i(fetch_accum_weights_valid_i),
      .accum_fetch_weights_ready_o(accum_fetch_weights_ready_o),
      .fetch_accum_weights_i(fetch_accum_weights_i),
      .group_accum_commit_valid_i(group_accum_commit_valid_i),
      .commit_ctx_slot(group_accum_commit_i.ctx_slot),
      .sweep_busy(sweep_busy),
      .issue(u_issue.issue),
      .issue_take(u_issue.take),
      .issue_take_part(u_issue.take_part),
      .queue_has_event({
        u_issue.queue_q[4].has_event,
        u_issue.queue_q[3].has_event,
        u_issue.queue_q[2].has_event,
        u_issue.queue_q[1].has_event,
        u_issue.queue_q[0].has_event
      }),
      .queue_pair_end({
        u_issue.queue_q[4].pair_end,
        u_issue.queue_q[3].pair_end,
        u_issue.queue_q[2].pair_end,
        u_issue.queue_q[1].pair_end,
        u_issue.queue_q[0].pair_end
      }),
      .queue_ordinal({
        u_issue.queue_q[4].ordinal,
        u_issue.queue_q[3].ordinal,
        u_issue.queue_q[2].ordinal,
        u_issue.queue_q[1].ordinal,
        u_issue.queue_q[0].ordinal
      }),
      .issue_pair_end(u_issue.s0_bundle.pair_end),
      .issue_way_valid(u_issue.s0_way_valid),
      .issue_way_row(u_issue.s0_way_row),
      .issue_way_cols(u_issue.s0_way_cols),
      .weight_free(u_issue.weight_free),
      .s2_valid(u_lanes.s2_bundle_q.valid),
      .s2_pair_end(u_lanes.s2_bundle_q.pair_end),
      .queue_count_q(u_issue.queue_count_q),
      .push_count(u_issue.push_count),
      .s1_tile_slot(u_lanes.s1_bundle_q.tile_slot),
      .s1_way_valid(u_lanes.s1_way_valid_q),
      .s1_way_row(u_lanes.s1_way_row_q),
      .psum_read_enable(u_lanes.psum_read_enable),
      .s4_tile_slot(u_lanes.s4_bundle_q.tile_slot),
      .s4_way_valid(u_lanes.s4_way_valid_q),
      .s4_way_row(u_lanes.s4_way_row_q),
      .psum_write_enable(u_lanes.psum_write_enable),
      .stage_valid({
        u_lanes.s4_bundle_q.valid,
        u_lanes.s3_bundle_q.valid,
        u_lanes.s2_bundle_q.valid,
        u_lanes.s1_bundle_q.valid,
        u_issue.issue
      }),
      .stage_ctx_slot({
        u_lanes.s4_bundle_q.ctx_slot,
        u_lanes.s3_bundle_q.ctx_slot,
        u_lanes.s2_bundle_q.ctx_slot,
        u_lanes.s1_bundle_q.ctx_slot,
        u_issue.queue_q[0].tag.ctx_slot
      }),
      .issue_bundle(issue_bundle),
      .issue_weight_index(issue_weight_index),
      .lanes_weight_index(lanes_weight_index),
      .lanes_weight_free(lanes_weight_free),
      .weight_pending(u_issue.weight_pending_q != '0),
      .head_col_valid(u_issue.head_col_valid),
      .issue_col_valid(u_issue.weight_set_q[u_issue.weight_issue_q].col_valid),
      .lane_read_data(lane_read_data),
      .commit_ordinal(group_accum_commit_i.ordinal),
      .commit_lanes(group_accum_commit_i.lanes),
      .done_valid(accum_sched_done_valid_o),
      .done_slot(accum_sched_done_slot_o)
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

  bind esn_core esn_core_chk u_core_chk (
      .clk_i                      (clk_i),
      .rst_ni                     (rst_ni),
      .client_dma_read_req_valid  (client_dma_read_req_valid),
      .dma_client_read_req_ready  (dma_client_read_req_ready),
      .client_dma_read_req        (client_dma_read_req),
      .seq_dma_read_req_valid     (seq_dma_read_req_valid),
      .dma_seq_read_req_ready     (dma_seq_read_req_ready),
      .seq_dma_read_req           (seq_dma_read_req),
      .prefetch_dma_read_req_valid(prefetch_dma_read_req_valid),
      .dma_prefetch_read_req_ready(dma_prefetch_read_req_ready),
      .prefetch_dma_read_req      (prefetch_dma_read_req),
      .bin_dma_read_req_valid_i   (bin_dma_read_req_valid_i),
      .dma_bin_read_req_ready_o   (dma_bin_read_req_ready_o),
      .bin_dma_read_req_i         (bin_dma_read_req_i),
      .sbuf_prefetch_req_valid    (sbuf_prefetch_req_valid),
      .prefetch_sbuf_req_ready    (prefetch_sbuf_req_ready),
      .sbuf_prefetch_req          (sbuf_prefetch_req)
  );

  bind esn_dir_prefetch esn_dir_prefetch_chk u_dir_prefetch_chk (
      .clk_i                          (clk_i),
      .rst_ni                         (rst_ni),
      .core_all_clear_i               (core_all_clear_i),
      .prefetch_dma_read_req_valid_o  (prefetch_dma_read_req_valid_o),
      .dma_prefetch_read_req_ready_i  (dma_prefetch_read_req_ready_i),
      .prefetch_dma_read_req_o        (prefetch_dma_read_req_o),
      .prefetch_dma_window_req_valid_o(prefetch_dma_window_req_valid_o),
      .dma_prefetch_window_valid_i    (dma_prefetch_window_valid_i),
      .play_valid_q                   (play_valid_q),
      .take                           (take),
      .outstanding_q                  (outstanding_q)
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
      .read_issue_weight_i          (u_read.grant_client_s0 >= 3'(RdWeight0)),
      .read_control_pending_i       (u_read.pending_q[int'(RdWeight0)-1:0] != '0)
  );

  bind esn_commit esn_commit_chk u_commit_chk (
      .clk_i                     (clk_i),
      .rst_ni                    (rst_ni),
      .core_all_clear_i          (core_all_clear_i),
      .sched_group_commit_valid_i(sched_group_commit_valid_i),
      .sched_group_commit_slot_i (sched_group_commit_slot_i),
      .group_sched_commit_done_o (group_sched_commit_done_o),
      .group_spu_commit_valid_o  (group_spu_commit_valid_o),
      .commit_busy_i             (state_q != CommitIdle),
      .commit_neuron_valid_o     (commit_neuron_valid_o),
      .neuron_commit_ready_i     (neuron_commit_ready_i),
      .commit_neuron_row_valid_o (commit_neuron_row_valid_o),
      .commit_neuron_ctx_first_o (commit_neuron_ctx_first_o),
      .commit_neuron_ctx_last_o  (commit_neuron_ctx_last_o),
      .commit_neuron_row_o       (commit_neuron_row_o),
      .fifo_count_i              (fifo_count),
      .inflight_i                (inflight)
  );

  bind esn_neuron esn_neuron_chk #(
      .MembraneDepth(MembraneDepth)
  ) u_neuron_chk (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .core_all_clear_i(core_all_clear_i),
      .update_valid_i(accept && commit_neuron_row_valid_i),
      .read_valid_i(accept && read_membrane),
      .update_ordinal_i(commit_neuron_row_i.ordinal),
      .write_valid_i(fire_valid && fire_tag.row_valid),
      .write_ordinal_i(fire_tag.row.ordinal),
      .write_timestep_i(fire_tag.timestep),
      .write_first_timestep_i(fire_tag.first_timestep),
      .encoder_valid_i(neuron_encoder_valid_o),
      .encoder_ready_i(encoder_neuron_ready_i),
      .encoder_payload_i({
        1'b0,
        neuron_encoder_row_valid_o,
        neuron_encoder_ctx_first_o,
        neuron_encoder_ctx_last_o,
        neuron_encoder_spike_o
      }),
      .req_valid_i({neuron_dma_count_req_valid_o, neuron_dma_membrane_req_valid_o}),
      .req_ready_i({dma_neuron_count_req_ready_i, dma_neuron_membrane_req_ready_i}),
      .req_i({neuron_dma_count_req_o, neuron_dma_membrane_req_o}),
      .data_valid_i({neuron_dma_count_data_valid_o, neuron_dma_membrane_data_valid_o}),
      .data_ready_i({dma_neuron_count_data_ready_i, dma_neuron_membrane_data_ready_i}),
      .data_i({neuron_dma_count_data_o, neuron_dma_membrane_data_o}),
      .membrane_count_i(8'(membrane_count_q)),
      .write_lanes_i(fire_write_lanes_q),
      .fire_lanes_i((fire_valid && fire_tag.row_valid) ? fire_tag.row.lanes : '0),
      .membrane_push_i(fire_membrane_push_q[0]),
      .fire_membrane_push_i(fire_valid && fire_tag.write_membrane),
      .push_copies_agree_i(fire_membrane_push_q == '0 || fire_membrane_push_q == '1)
  );

  bind esn_gap_encoder esn_gap_encoder_chk u_gap_encoder_chk (
      .clk_i                     (clk_i),
      .rst_ni                    (rst_ni),
      .core_all_clear_i          (core_all_clear_i),
      .neuron_encoder_valid_i    (neuron_encoder_valid_i),
      .encoder_neuron_ready_o    (encoder_neuron_ready_o),
      .neuron_encoder_ctx_first_i(neuron_encoder_ctx_first_i),
      .collect_idle_i            (state_q == CollectIdle),
      .encoder_dma_req_valid_o   (encoder_dma_req_valid_o),
      .dma_encoder_req_ready_i   (dma_encoder_req_ready_i),
      .encoder_dma_req_o         (encoder_dma_req_o),
      .encoder_dma_data_valid_o  (encoder_dma_data_valid_o),
      .dma_encoder_data_ready_i  (dma_encoder_data_ready_i),
      .encoder_dma_data_o        (encoder_dma_data_o),
      .full_i                    (full_q),
      .release_i                 (release_row),
      .beat_count_i              (beat_count),
      .beat_pop_i                (beat_pop),
      .record_valid_i            (record_valid),
      .record_pop_i              (record_pop)
  );

  bind esn_fetch esn_fetch_chk #(
      .BeatSlots(BeatSlots)
  ) u_fetch_chk (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .core_all_clear_i(core_all_clear_i),
      .in_width(seq_all_cfg_i.in_width),
      .sbuf_fetch_item_valid_i(sbuf_fetch_item_valid_i),
      .fetch_sbuf_item_take_o(fetch_sbuf_item_take_o),
      .fetch_sbuf_item_ack_o(fetch_sbuf_item_ack_o),
      .fetch_sbuf_read_valid_o(fetch_sbuf_read_valid_o),
      .sbuf_fetch_read_ready_i(sbuf_fetch_read_ready_i),
      .fetch_sbuf_read_addr_o(fetch_sbuf_read_addr_o),
      .fetch_launch_head_valid_o(fetch_launch_head_valid_o),
      .launch_fetch_pop_i(launch_fetch_pop_i),
      .fetch_launch_tag_valid_o(fetch_launch_tag_valid_o),
      .launch_fetch_tag_pop_i(launch_fetch_tag_pop_i),
      .fetch_accum_weights_valid_o(fetch_accum_weights_valid_o),
      .accum_fetch_weights_ready_i(accum_fetch_weights_ready_i),
      .fetch_accum_weights_o(fetch_accum_weights_o),
      .header_return(read_walker_header_return),
      .header_op(walker_header_op),
      .sbuf_fetch_read_data_i(sbuf_fetch_read_data_i),
      .owed_read_i((owed & private_grant) != '0),
      .desc_valid_i(desc_valid),
      .desc_private_i(desc_private),
      .record_i(header_dispatch_record),
      .private_pending_i(private_pending),
      .beat_credit_i(beat_credit),
      .escape_pop_i(u_dispatch.record_pop && u_dispatch.escape && u_dispatch.blocked != '0),
      .request_mask_i(u_dispatch.request_mask_q),
      .request_kind_i(u_dispatch.request_kind_q),
      .desc_counts_i({
        6'(g_decoder[7].u_gap_decoder.desc_count),
        6'(g_decoder[6].u_gap_decoder.desc_count),
        6'(g_decoder[5].u_gap_decoder.desc_count),
        6'(g_decoder[4].u_gap_decoder.desc_count),
        6'(g_decoder[3].u_gap_decoder.desc_count),
        6'(g_decoder[2].u_gap_decoder.desc_count),
        6'(g_decoder[1].u_gap_decoder.desc_count),
        6'(g_decoder[0].u_gap_decoder.desc_count)
      }),
      .private_counts_i({
        6'(g_decoder[7].u_gap_decoder.u_private_queue.count_o),
        6'(g_decoder[6].u_gap_decoder.u_private_queue.count_o),
        6'(g_decoder[5].u_gap_decoder.u_private_queue.count_o),
        6'(g_decoder[4].u_gap_decoder.u_private_queue.count_o),
        6'(g_decoder[3].u_gap_decoder.u_private_queue.count_o),
        6'(g_decoder[2].u_gap_decoder.u_private_queue.count_o),
        6'(g_decoder[1].u_gap_decoder.u_private_queue.count_o),
        6'(g_decoder[0].u_gap_decoder.u_private_queue.count_o)
      }),
      .beat_counts_i({
        3'(g_decoder[7].u_gap_decoder.slot_count_q),
        3'(g_decoder[6].u_gap_decoder.slot_count_q),
        3'(g_decoder[5].u_gap_decoder.slot_count_q),
        3'(g_decoder[4].u_gap_decoder.slot_count_q),
        3'(g_decoder[3].u_gap_decoder.slot_count_q),
        3'(g_decoder[2].u_gap_decoder.slot_count_q),
        3'(g_decoder[1].u_gap_decoder.slot_count_q),
        3'(g_decoder[0].u_gap_decoder.slot_count_q)
      }),
      .stream_counts_i({
        6'(g_decoder[7].u_gap_decoder.out_count_q + g_decoder[7].u_gap_decoder.reserved_q),
        6'(g_decoder[6].u_gap_decoder.out_count_q + g_decoder[6].u_gap_decoder.reserved_q),
        6'(g_decoder[5].u_gap_decoder.out_count_q + g_decoder[5].u_gap_decoder.reserved_q),
        6'(g_decoder[4].u_gap_decoder.out_count_q + g_decoder[4].u_gap_decoder.reserved_q),
        6'(g_decoder[3].u_gap_decoder.out_count_q + g_decoder[3].u_gap_decoder.reserved_q),
        6'(g_decoder[2].u_gap_decoder.out_count_q + g_decoder[2].u_gap_decoder.reserved_q),
        6'(g_decoder[1].u_gap_decoder.out_count_q + g_decoder[1].u_gap_decoder.reserved_q),
        6'(g_decoder[0].u_gap_decoder.out_count_q + g_decoder[0].u_gap_decoder.reserved_q)
      }),
      .tag_count_i(u_pair.u_tag_fifo.count_o),
      .weight_count_i(u_pair.u_weight_fifo.count_o),
      .job_count_i(u_pair.u_job_fifo.count_o),
      .op_count_i(u_walker.op_count_q),
      .record_count_i(u_header.record_count_q)
  );

  bind esn_wbuf esn_wbuf_chk u_wbuf_chk (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .write_valid_i(write_valid_i),
      .write_slot   (write_i.slot),
      .read_valid_i (read_valid_i),
      .read_slot_i  (read_slot_i),
      .slot_valid_o (slot_valid_o)
  );

  bind esn_gap_decoder esn_gap_decoder_chk #(
      .QueueDepth(QueueDepth),
      .BeatSlots (BeatSlots),
      .OutDepth  (OutDepth)
  ) u_gap_decoder_chk (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .settings_load_i(settings_load_i),
      .code_width_i   (code_width_i),
      .in_width_i     (in_width_i),
      .out_width_i    (out_width_i),
      .pad_i          (pad_i),
      .stride2_i      (stride2_i),
      .desc_valid_i   (desc_valid_i),
      .desc_ready_o   (desc_ready_o),
      .read_valid_o   (read_valid_o),
      .read_grant_i   (read_grant_i),
      .beat_valid_i   (beat_valid_i),
      .desc_count     (desc_count),
      .started_q      (started_q),
      .slot_count_q   (slot_count_q),
      .beats_used_q   (beats_used_q),
      .out_count_q    (out_count_q),
      .reserved_q     (reserved_q),
      .head_valid_o   (head_valid_o),
      .pop_i          (pop_i),
      .beat_pops      (beat_pops),
      .row_done       (row_done),
      .cur_beats_q    (cur_beats_q)
  );

  bind esn_launch esn_launch_chk #(
      .Streams(Streams)
  ) u_launch_chk (
      .clk_i                      (clk_i),
      .rst_ni                     (rst_ni),
      .core_all_clear_i           (core_all_clear_i),
      .fetch_launch_head_i        (fetch_launch_head_i),
      .fetch_launch_head_valid_i  (fetch_launch_head_valid_i),
      .launch_fetch_pop_o         (launch_fetch_pop_o),
      .fetch_launch_tag_valid_i   (fetch_launch_tag_valid_i),
      .launch_fetch_tag_pop_o     (launch_fetch_tag_pop_o),
      .launch_im2col_valid_o      (launch_im2col_valid_o),
      .im2col_launch_ready_i      (im2col_launch_ready_i),
      .launch_im2col_event_valid_o(launch_im2col_event_valid_o),
      .launch_im2col_pos_o        (launch_im2col_pos_o),
      .launch_im2col_cols_o       (launch_im2col_cols_o),
      .launch_im2col_pair_end_o   (launch_im2col_pair_end_o),
      .launch_im2col_tag_o        (launch_im2col_tag_o),
      .launch_regs_events_o       (launch_regs_events_o)
  );

  bind esn_spu esn_spu_chk u_spu_chk (
      .clk_i                    (clk_i),
      .rst_ni                   (rst_ni),
      .core_all_clear_i         (core_all_clear_i),
      .launch_im2col_valid      (launch_im2col_valid),
      .im2col_launch_ready      (im2col_launch_ready),
      .launch_im2col_pair_end   (launch_im2col_pair_end),
      .launch_im2col_event_valid(launch_im2col_event_valid),
      .im2col_event_valid_s1    (im2col_event_valid_s1),
      .launch_fetch_tag_pop     (launch_fetch_tag_pop),
      .bundle_push              (bundle_push),
      .bundle_valid_q           (bundle_valid_q),
      .spare_valid_q            (spare_valid_q),
      .bundle_event_valid       (bundle_q.event_valid),
      .bundle_pair_end          (bundle_q.pair_end),
      .spare_event_valid        (spare_q.event_valid),
      .spare_pair_end           (spare_q.pair_end),
      .filter_im2col_ready      (filter_im2col_ready),
      .bundle_events            (bundle_q.events),
      .bundle_tag               (bundle_q.tag),
      .im2col_events_s1         (im2col_event_s1),
      .launch_im2col_tag        (launch_im2col_tag),
      .filter_accum_valid       (filter_accum_valid),
      .accum_filter_ready       (accum_filter_ready),
      .filter_accum_pair_end    (filter_accum_pair_end)
  );

  // A chain held for its class frame ends in the frame's last cycle, after its last layer end
  bind esn_seq esn_seq_chk u_seq_chk (
      .clk_i                   (clk_i),
      .rst_ni                  (rst_ni),
      .regs_seq_start_i        (regs_seq_start_i),
      .seq_regs_busy_o         (seq_regs_busy_o),
      .seq_regs_flushing_o     (seq_regs_flushing_o),
      .seq_regs_done_o         (seq_regs_done_o),
      .seq_regs_error_o        (seq_regs_error_o),
      .seq_regs_error_code_o   (seq_regs_error_code_o),
      .seq_regs_layer_done_o   (seq_regs_layer_done_o || class_end),
      .seq_dma_flush_o         (seq_dma_flush_o),
      .dma_seq_idle_i          (dma_seq_idle_i),
      .dma_seq_error_i         (dma_seq_error_i),
      .seq_all_clear_o         (seq_all_clear_o),
      .seq_all_cfg_o           (seq_all_cfg_o),
      .seq_all_cfg_load_o      (seq_all_cfg_load_o),
      .seq_dma_read_req_valid_o(seq_dma_read_req_valid_o),
      .dma_seq_read_req_ready_i(dma_seq_read_req_ready_i),
      .seq_dma_read_req_o      (seq_dma_read_req_o),
      .seq_mbuf_load_valid_o   (seq_mbuf_load_valid_o),
      .mbuf_seq_load_ready_i   (mbuf_seq_load_ready_i),
      .seq_mbuf_load_o         (seq_mbuf_load_o),
      .seq_sbuf_load_valid_o   (seq_sbuf_load_valid_o),
      .sbuf_seq_load_ready_i   (sbuf_seq_load_ready_i),
      .seq_sbuf_load_o         (seq_sbuf_load_o),
      .seq_wfetch_cmd_valid_o  (seq_wfetch_cmd_valid_o),
      .wfetch_seq_cmd_ready_i  (wfetch_seq_cmd_ready_i),
      .seq_wfetch_cmd_o        (seq_wfetch_cmd_o),
      .seq_sched_alloc_valid_o (seq_sched_alloc_valid_o),
      .sched_seq_alloc_ready_i (sched_seq_alloc_ready_i),
      .seq_sched_alloc_job_o   (seq_sched_alloc_job_o)
  );

  bind esn_sbuf esn_sbuf_chk u_sbuf_chk (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .core_all_clear_i(core_all_clear_i),
      .seq_all_cfg_load_i(seq_all_cfg_load_i),
      .cfg_in_height_i(seq_all_cfg_i.in_height),
      .cfg_in_packet_max_i(seq_all_cfg_i.in_packet_max),
      .seq_sbuf_load_valid_i(seq_sbuf_load_valid_i),
      .sbuf_dma_read_req_valid_o(sbuf_dma_read_req_valid_o),
      .dma_sbuf_read_req_ready_i(dma_sbuf_read_req_ready_i),
      .sbuf_dma_read_req_o(sbuf_dma_read_req_o),
      .sbuf_spu_item_valid_o(sbuf_spu_item_valid_o),
      .sbuf_spu_item_o(sbuf_spu_item_o),
      .spu_sbuf_item_take_i(spu_sbuf_item_take_i),
      .spu_sbuf_item_ack_i(spu_sbuf_item_ack_i),
      .spu_sbuf_read_valid_i(spu_sbuf_read_valid_i),
      .sbuf_spu_read_ready_o(sbuf_spu_read_ready_o),
      .spu_sbuf_read_addr_i(spu_sbuf_read_addr_i),
      .allocate_i(u_loader.allocate),
      .allocate_beats_i(u_loader.window_beats[u_loader.issue_slot_q]),
      .occupancy_i(u_loader.occupancy_q),
      .publish_i(item_push),
      .publish_item_i(item_new),
      .publish_beats_i(item_new_beats),
      .free_i(item_free),
      .free_beats_i(items_q[item_tail_q[3:0]].beats),
      .queue_count_i(u_ring.queue_count_q),
      .bank_write_i(u_ring.bank_write),
      .bank_write_row_i({
        u_ring.queue_head[7].row,
        u_ring.queue_head[6].row,
        u_ring.queue_head[5].row,
        u_ring.queue_head[4].row,
        u_ring.queue_head[3].row,
        u_ring.queue_head[2].row,
        u_ring.queue_head[1].row,
        u_ring.queue_head[0].row
      }),
      .free_base_i(items_q[item_tail_q[3:0]].item.ring_base),
      .ring_full_wait_i         (u_loader.slot_state_q[u_loader.issue_slot_q] == 3'd1 &&
                                 !u_loader.issue_active_q && !u_loader.allocate),
      .items_full_i(!item_room),
      .forced_write_i           ((u_ring.bank_write & {u_ring.bank_request[7] != '0, u_ring.bank_request[6] != '0, u_ring.bank_request[5] != '0, u_ring.bank_request[4] != '0, u_ring.bank_request[3] != '0, u_ring.bank_request[2] != '0, u_ring.bank_request[1] != '0, u_ring.bank_request[0] != '0}) != '0),
      .dir_overlap_i            (u_check.state_q != 2'd0 && u_loader.slot_state_q[0] >= 3'd2 &&
                                 u_loader.slot_state_q[1] >= 3'd2)
  );

  bind esn_binner esn_binner_chk u_binner_chk (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .stop_i             (seq_bin_flushing_i || core_bin_clear_i),
      .clear_i            (core_bin_clear_i),
      .s_axis_aer_tdata_i (s_axis_aer_tdata_i),
      .s_axis_aer_tvalid_i(s_axis_aer_tvalid_i),
      .s_axis_aer_tready_o(s_axis_aer_tready_o),
      .m_axis_cls_tdata_o (m_axis_cls_tdata_o),
      .m_axis_cls_tlast_o (m_axis_cls_tlast_o),
      .m_axis_cls_tvalid_o(m_axis_cls_tvalid_o),
      .m_axis_cls_tready_i(m_axis_cls_tready_i),
      .write_req_valid_i  (bin_dma_write_req_valid_o),
      .write_req_ready_i  (dma_bin_write_req_ready_i),
      .write_req_i        (bin_dma_write_req_o),
      .write_data_valid_i (bin_dma_write_data_valid_o),
      .write_data_ready_i (dma_bin_write_data_ready_i),
      .write_data_i       (bin_dma_write_data_o),
      .read_req_valid_i   (bin_dma_read_req_valid_o),
      .read_req_ready_i   (dma_bin_read_req_ready_i),
      .read_req_i         (bin_dma_read_req_o),
      .read_error_i       (dma_bin_read_error_i),
      .sweeping_i         (scan_intake_sweeping),
      .sweep_active_i     (u_scan.sweep_q),
      .scan_reading_i     (u_scan.read_issue),
      .scan_clear_i       (u_scan.read_s1_q),
      .scan_bitmap_i      (u_scan.bitmap_q),
      .event_write_i      (intake_scan_write_valid),
      .event_bitmap_i     (intake_scan_write_bitmap),
      .bitmap_busy_i      (scan_intake_bitmap_busy),
      .set_done_i         (scan_sets_done),
      .set_done_set_i     (scan_sets_done_set),
      .set_full_i         (sets_scan_full),
      .set_pending_i      (u_sets.pending_q),
      .start_valid_i      (bin_regs_start_valid_o),
      .start_ready_i      (regs_bin_start_ready_i)
  );

  bind esn_sensor esn_sensor_chk u_sensor_chk (
      .clk_i             (clk_i),
      .rst_ni            (rst_sync_n),
      .class_read_valid_i(bin_dma_read_req_valid),
      .seq_read_valid_i  (u_core.seq_dma_read_req_valid[0])
  );

endmodule
