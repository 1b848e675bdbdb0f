// Sparse processing unit.
// The fetch unit walks the pairs of each window item and feeds eight decoded
// streams to the launch, which merges them into aligned events. im2col turns
// the events into output columns, the mask filter keeps those with a mask
// entry and the accumulator adds the pair's weights into the psum banks.
module esn_spu
  import esn_pkg::*;
(
    input  logic                                              clk_i,
    input  logic                                              rst_ni,
    input  logic         [GroupIndexWidth-1:0]                group_index_i,
    input  logic         [  SpuIndexWidth-1:0]                spu_index_i,
    input  logic                                              core_all_clear_i,
    input  layer_cfg_t                                        seq_all_cfg_i,
    input  logic                                              seq_all_cfg_load_i,
    input  ctx_job_t     [    NumContexts-1:0]                sched_all_ctx_i,
    // Window items, in ring order
    input  logic                                              sbuf_spu_item_valid_i,
    input  window_item_t                                      sbuf_spu_item_i,
    output logic                                              spu_sbuf_item_take_o,
    output logic                                              spu_sbuf_item_ack_o,
    // S-Buffer reads, data SbufReadLatency cycles after valid & ready
    output logic                                              spu_sbuf_read_valid_o,
    input  logic                                              sbuf_spu_read_ready_i,
    output sbuf_addr_t                                        spu_sbuf_read_addr_o,
    input  beat_t                                             sbuf_spu_read_data_i,
    // W-Buffer writes from the group's weight fetcher
    input  logic                                              wfetch_spu_write_valid_i,
    input  wbuf_write_t                                       wfetch_spu_write_i,
    output logic         [     WbufBlocks-1:0]                spu_wfetch_slot_free_o,
    // Mask index loading
    input  logic                                              mbuf_spu_tile_start_i,
    input  logic                                              mbuf_spu_tile_slot_i,
    input  logic                                              mbuf_spu_entry_valid_i,
    input  mask_entry_t                                       mbuf_spu_entry_i,
    // Commit reads, data PsumReadLatency cycles after valid
    input  logic                                              group_spu_commit_valid_i,
    input  commit_read_t                                      group_spu_commit_i,
    output logic         [       NumLanes-1:0][PsumWidth-1:0] spu_group_commit_psum_o,
    // Scheduler
    output logic                                              spu_sched_done_valid_o,
    output ctx_slot_t                                         spu_sched_done_slot_o,
    output logic                                              spu_sched_sweep_busy_o,
    // Counters and status
    output logic         [                1:0]                spu_regs_events_o,
    output logic         [                6:0]                spu_regs_adds_o,
    output logic                                              spu_regs_busy_o,
    output logic                                              spu_regs_stream_error_o
);

  // Front end
  stream_entry_t [NumStreams-1:0][IssueWidth-1:0] fetch_launch_head;
  logic          [NumStreams-1:0][IssueWidth-1:0] fetch_launch_head_valid;
  logic          [NumStreams-1:0][           1:0] launch_fetch_pop;
  logic                                           fetch_launch_tag_valid;
  pair_tag_t                                      fetch_launch_tag;
  logic                                           launch_fetch_tag_pop;
  logic                                           fetch_accum_weights_valid;
  logic                                           accum_fetch_weights_ready;
  pair_weights_t                                  fetch_accum_weights;

  esn_fetch u_fetch (
      .clk_i                      (clk_i),
      .rst_ni                     (rst_ni),
      .group_index_i              (group_index_i),
      .spu_index_i                (spu_index_i),
      .core_all_clear_i           (core_all_clear_i),
      .seq_all_cfg_i              (seq_all_cfg_i),
      .seq_all_cfg_load_i         (seq_all_cfg_load_i),
      .sched_all_ctx_i            (sched_all_ctx_i),
      .sbuf_fetch_item_valid_i    (sbuf_spu_item_valid_i),
      .sbuf_fetch_item_i          (sbuf_spu_item_i),
      .fetch_sbuf_item_take_o     (spu_sbuf_item_take_o),
      .fetch_sbuf_item_ack_o      (spu_sbuf_item_ack_o),
      .fetch_sbuf_read_valid_o    (spu_sbuf_read_valid_o),
      .sbuf_fetch_read_ready_i    (sbuf_spu_read_ready_i),
      .fetch_sbuf_read_addr_o     (spu_sbuf_read_addr_o),
      .sbuf_fetch_read_data_i     (sbuf_spu_read_data_i),
      .mbuf_fetch_tile_start_i    (mbuf_spu_tile_start_i),
      .mbuf_fetch_tile_slot_i     (mbuf_spu_tile_slot_i),
      .mbuf_fetch_entry_valid_i   (mbuf_spu_entry_valid_i),
      .mbuf_fetch_entry_slot_i    (mbuf_spu_entry_i.tile_slot),
      .wfetch_fetch_write_valid_i (wfetch_spu_write_valid_i),
      .wfetch_fetch_write_i       (wfetch_spu_write_i),
      .fetch_wfetch_slot_free_o   (spu_wfetch_slot_free_o),
      .fetch_launch_head_o        (fetch_launch_head),
      .fetch_launch_head_valid_o  (fetch_launch_head_valid),
      .launch_fetch_pop_i         (launch_fetch_pop),
      .fetch_launch_tag_valid_o   (fetch_launch_tag_valid),
      .fetch_launch_tag_o         (fetch_launch_tag),
      .launch_fetch_tag_pop_i     (launch_fetch_tag_pop),
      .fetch_accum_weights_valid_o(fetch_accum_weights_valid),
      .accum_fetch_weights_ready_i(accum_fetch_weights_ready),
      .fetch_accum_weights_o      (fetch_accum_weights),
      .fetch_regs_busy_o          (spu_regs_busy_o),
      .fetch_regs_stream_error_o  (spu_regs_stream_error_o)
  );

  // Launch
  logic                         launch_im2col_valid;
  logic                         im2col_launch_ready;
  logic        [IssueWidth-1:0] launch_im2col_event_valid;
  stream_pos_t [IssueWidth-1:0] launch_im2col_pos;
  col_vec_t    [IssueWidth-1:0] launch_im2col_cols;
  logic                         launch_im2col_pair_end;
  pair_tag_t                    launch_im2col_tag;

  esn_launch #(
      .Streams(NumStreams)
  ) u_launch (
      .clk_i                      (clk_i),
      .rst_ni                     (rst_ni),
      .core_all_clear_i           (core_all_clear_i),
      .fetch_launch_head_i        (fetch_launch_head),
      .fetch_launch_head_valid_i  (fetch_launch_head_valid),
      .launch_fetch_pop_o         (launch_fetch_pop),
      .fetch_launch_tag_valid_i   (fetch_launch_tag_valid),
      .fetch_launch_tag_i         (fetch_launch_tag),
      .launch_fetch_tag_pop_o     (launch_fetch_tag_pop),
      .launch_im2col_valid_o      (launch_im2col_valid),
      .im2col_launch_ready_i      (im2col_launch_ready),
      .launch_im2col_event_valid_o(launch_im2col_event_valid),
      .launch_im2col_pos_o        (launch_im2col_pos),
      .launch_im2col_cols_o       (launch_im2col_cols),
      .launch_im2col_pair_end_o   (launch_im2col_pair_end),
      .launch_im2col_tag_o        (launch_im2col_tag),
      .launch_regs_events_o       (spu_regs_events_o)
  );

  // Output columns
  logic       [IssueWidth-1:0] im2col_event_valid_s1;
  out_event_t [IssueWidth-1:0] im2col_event_s1;

  for (genvar slot = 0; slot < IssueWidth; slot++) begin : gen_im2col
    esn_im2col u_im2col (
        .cfg_pad_i                  (seq_all_cfg_i.pad),
        .cfg_stride2_i              (seq_all_cfg_i.stride2),
        .cfg_out_width_i            (seq_all_cfg_i.out_width),
        .launch_im2col_kernel_col_i (launch_im2col_tag.kernel_col),
        .launch_im2col_event_valid_i(launch_im2col_event_valid[slot]),
        .launch_im2col_pos_i        (launch_im2col_pos[slot]),
        .launch_im2col_cols_i       (launch_im2col_cols[slot]),
        .im2col_filter_event_valid_o(im2col_event_valid_s1[slot]),
        .im2col_filter_event_o      (im2col_event_s1[slot])
    );
  end

  // Skid stage to the mask filter
  // The ready towards the launch comes from a flop, so the filter's ready
  // never reaches the launch pop logic. Bundles left with neither an event
  // nor a pair end are dropped here.
  typedef struct packed {
    logic [IssueWidth-1:0] event_valid;
    out_event_t [IssueWidth-1:0] events;
    logic pair_end;
    pair_tag_t tag;
  } bundle_t;

  bundle_t bundle_s1;
  bundle_t bundle_q;
  bundle_t spare_q;
  logic    bundle_valid_q;
  logic    spare_valid_q;
  logic    bundle_push;
  logic    filter_im2col_ready;

  assign bundle_s1 = '{
          event_valid: im2col_event_valid_s1,
          events: im2col_event_s1,
          pair_end: launch_im2col_pair_end,
          tag: launch_im2col_tag
      };

  assign im2col_launch_ready = !spare_valid_q;
  assign bundle_push = launch_im2col_valid && im2col_launch_ready
      && (im2col_event_valid_s1 != '0 || launch_im2col_pair_end);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bundle_valid_q <= 1'b0;
      spare_valid_q  <= 1'b0;
    end else if (core_all_clear_i) begin
      bundle_valid_q <= 1'b0;
      spare_valid_q  <= 1'b0;
    end else if (!bundle_valid_q || filter_im2col_ready) begin
      bundle_valid_q <= spare_valid_q || bundle_push;
      spare_valid_q  <= 1'b0;
    end else if (bundle_push) begin
      spare_valid_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!bundle_valid_q || filter_im2col_ready) begin
      bundle_q <= spare_valid_q ? spare_q : bundle_s1;
    end else if (bundle_push) begin
      spare_q <= bundle_s1;
    end
  end

  // Mask filter
  logic                         filter_accum_valid;
  logic                         accum_filter_ready;
  logic        [IssueWidth-1:0] filter_accum_event_valid;
  psum_event_t [IssueWidth-1:0] filter_accum_event;
  logic                         filter_accum_pair_end;
  pair_tag_t                    filter_accum_tag;

  esn_mask_filter u_mask_filter (
      .clk_i                      (clk_i),
      .rst_ni                     (rst_ni),
      .core_all_clear_i           (core_all_clear_i),
      .seq_all_cfg_i              (seq_all_cfg_i),
      .mbuf_filter_tile_start_i   (mbuf_spu_tile_start_i),
      .mbuf_filter_tile_slot_i    (mbuf_spu_tile_slot_i),
      .mbuf_filter_entry_valid_i  (mbuf_spu_entry_valid_i),
      .mbuf_filter_entry_i        (mbuf_spu_entry_i),
      .im2col_filter_valid_i      (bundle_valid_q),
      .filter_im2col_ready_o      (filter_im2col_ready),
      .im2col_filter_event_valid_i(bundle_q.event_valid),
      .im2col_filter_event_i      (bundle_q.events),
      .im2col_filter_pair_end_i   (bundle_q.pair_end),
      .im2col_filter_tag_i        (bundle_q.tag),
      .filter_accum_valid_o       (filter_accum_valid),
      .accum_filter_ready_i       (accum_filter_ready),
      .filter_accum_event_valid_o (filter_accum_event_valid),
      .filter_accum_event_o       (filter_accum_event),
      .filter_accum_pair_end_o    (filter_accum_pair_end),
      .filter_accum_tag_o         (filter_accum_tag)
  );

  // Accumulator
  esn_accum u_accum (
      .clk_i                      (clk_i),
      .rst_ni                     (rst_ni),
      .core_all_clear_i           (core_all_clear_i),
      .mbuf_accum_entry_valid_i   (mbuf_spu_entry_valid_i),
      .mbuf_accum_entry_i         (mbuf_spu_entry_i),
      .filter_accum_valid_i       (filter_accum_valid),
      .accum_filter_ready_o       (accum_filter_ready),
      .filter_accum_event_valid_i (filter_accum_event_valid),
      .filter_accum_event_i       (filter_accum_event),
      .filter_accum_pair_end_i    (filter_accum_pair_end),
      .filter_accum_tag_i         (filter_accum_tag),
      .fetch_accum_weights_valid_i(fetch_accum_weights_valid),
      .accum_fetch_weights_ready_o(accum_fetch_weights_ready),
      .fetch_accum_weights_i      (fetch_accum_weights),
      .group_accum_commit_valid_i (group_spu_commit_valid_i),
      .group_accum_commit_i       (group_spu_commit_i),
      .accum_group_commit_psum_o  (spu_group_commit_psum_o),
      .accum_sched_done_valid_o   (spu_sched_done_valid_o),
      .accum_sched_done_slot_o    (spu_sched_done_slot_o),
      .accum_sched_sweep_busy_o   (spu_sched_sweep_busy_o),
      .accum_regs_adds_o          (spu_regs_adds_o)
  );

endmodule
