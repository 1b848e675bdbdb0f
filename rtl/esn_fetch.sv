// SPU front end.
// We take one window item at a time. Each pair of this SPU reads its block from the W-Buffer,
// then the row walker reads row table entries and packet headers from the ring and the header
// pipeline finds every present channel's codewords. The dispatcher queues each row at the
// eight gap decoders and broadcasts its data beats once to every decoder with room; a
// decoder without room fetches that row on its own, so a full stream never blocks the rest.
// The next item starts as soon as the current one's jobs are queued. An item is acknowledged to
// the S-Buffer only once its last ring read, broadcast or private, has been granted.
module esn_fetch
  import esn_pkg::*;
  import esn_fetch_pkg::*;
(
    input  logic                                                clk_i,
    input  logic                                                rst_ni,
    input  logic          [GroupIndexWidth-1:0]                 group_index_i,
    input  logic          [  SpuIndexWidth-1:0]                 spu_index_i,
    input  logic                                                core_all_clear_i,
    input  layer_cfg_t                                          seq_all_cfg_i,
    input  logic                                                seq_all_cfg_load_i,
    input  ctx_job_t      [    NumContexts-1:0]                 sched_all_ctx_i,
    input  logic                                                sbuf_fetch_item_valid_i,
    input  window_item_t                                        sbuf_fetch_item_i,
    output logic                                                fetch_sbuf_item_take_o,
    output logic                                                fetch_sbuf_item_ack_o,
    output logic                                                fetch_sbuf_read_valid_o,
    input  logic                                                sbuf_fetch_read_ready_i,
    output sbuf_addr_t                                          fetch_sbuf_read_addr_o,
    input  beat_t                                               sbuf_fetch_read_data_i,
    // Mask entries of the tile slots
    input  logic                                                mbuf_fetch_tile_start_i,
    input  logic                                                mbuf_fetch_tile_slot_i,
    input  logic                                                mbuf_fetch_entry_valid_i,
    input  logic                                                mbuf_fetch_entry_slot_i,
    input  logic                                                wfetch_fetch_write_valid_i,
    input  wbuf_write_t                                         wfetch_fetch_write_i,
    output logic          [     WbufBlocks-1:0]                 fetch_wfetch_slot_free_o,
    // Decoded streams, three visible heads each (valid is a prefix)
    output stream_entry_t [     NumStreams-1:0][IssueWidth-1:0] fetch_launch_head_o,
    output logic          [     NumStreams-1:0][IssueWidth-1:0] fetch_launch_head_valid_o,
    input  logic          [     NumStreams-1:0][           1:0] launch_fetch_pop_i,
    // One tag per pair, in pair order
    output logic                                                fetch_launch_tag_valid_o,
    output pair_tag_t                                           fetch_launch_tag_o,
    input  logic                                                launch_fetch_tag_pop_i,
    // One weight set per pair, in pair order
    output logic                                                fetch_accum_weights_valid_o,
    input  logic                                                accum_fetch_weights_ready_i,
    output pair_weights_t                                       fetch_accum_weights_o,
    output logic                                                fetch_regs_busy_o,
    output logic                                                fetch_regs_stream_error_o
);

  localparam int unsigned BeatSlots = 4;
  localparam int unsigned QueueDepth = 34;
  localparam int unsigned OutDepth = 24;
  localparam int unsigned SlotCountWidth = $clog2(BeatSlots + 1);

  // Pair sequencer
  logic pair_walker_job_valid;
  pair_job_t pair_walker_job;
  logic walker_pair_job_pop;
  logic fetch_pair_item_done;
  logic pair_fetch_item_retire;
  logic pair_fetch_busy;

  esn_fetch_pair u_pair (
      .clk_i                      (clk_i),
      .rst_ni                     (rst_ni),
      .group_index_i              (group_index_i),
      .spu_index_i                (spu_index_i),
      .core_all_clear_i           (core_all_clear_i),
      .seq_all_cfg_i              (seq_all_cfg_i),
      .sched_all_ctx_i            (sched_all_ctx_i),
      .sbuf_fetch_item_valid_i    (sbuf_fetch_item_valid_i),
      .sbuf_fetch_item_i          (sbuf_fetch_item_i),
      .fetch_sbuf_item_take_o     (fetch_sbuf_item_take_o),
      .fetch_sbuf_item_ack_o      (fetch_sbuf_item_ack_o),
      .mbuf_fetch_tile_start_i    (mbuf_fetch_tile_start_i),
      .mbuf_fetch_tile_slot_i     (mbuf_fetch_tile_slot_i),
      .mbuf_fetch_entry_valid_i   (mbuf_fetch_entry_valid_i),
      .mbuf_fetch_entry_slot_i    (mbuf_fetch_entry_slot_i),
      .wfetch_fetch_write_valid_i (wfetch_fetch_write_valid_i),
      .wfetch_fetch_write_i       (wfetch_fetch_write_i),
      .fetch_wfetch_slot_free_o   (fetch_wfetch_slot_free_o),
      .fetch_launch_tag_valid_o   (fetch_launch_tag_valid_o),
      .fetch_launch_tag_o         (fetch_launch_tag_o),
      .launch_fetch_tag_pop_i     (launch_fetch_tag_pop_i),
      .fetch_accum_weights_valid_o(fetch_accum_weights_valid_o),
      .accum_fetch_weights_ready_i(accum_fetch_weights_ready_i),
      .fetch_accum_weights_o      (fetch_accum_weights_o),
      .pair_walker_job_valid_o    (pair_walker_job_valid),
      .pair_walker_job_o          (pair_walker_job),
      .walker_pair_job_pop_i      (walker_pair_job_pop),
      .fetch_pair_item_done_i     (fetch_pair_item_done),
      .pair_fetch_item_retire_o   (pair_fetch_item_retire),
      .pair_fetch_busy_o          (pair_fetch_busy)
  );

  // Row walker
  logic walker_read_valid;
  sbuf_addr_t walker_read_addr;
  read_kind_e walker_read_kind;
  logic read_walker_grant;
  logic read_walker_table_return;
  logic read_walker_header_return;
  logic read_walker_eop_return;
  header_op_t walker_header_op;
  logic walker_header_eop_valid;
  col_vec_t walker_header_eop_mask;
  logic walker_header_eop_item_end;
  logic header_walker_token_return;

  esn_fetch_walker u_walker (
      .clk_i                       (clk_i),
      .rst_ni                      (rst_ni),
      .core_all_clear_i            (core_all_clear_i),
      .seq_all_cfg_i               (seq_all_cfg_i),
      .pair_walker_job_valid_i     (pair_walker_job_valid),
      .pair_walker_job_i           (pair_walker_job),
      .walker_pair_job_pop_o       (walker_pair_job_pop),
      .walker_read_valid_o         (walker_read_valid),
      .walker_read_addr_o          (walker_read_addr),
      .walker_read_kind_o          (walker_read_kind),
      .read_walker_grant_i         (read_walker_grant),
      .read_walker_table_return_i  (read_walker_table_return),
      .read_walker_header_return_i (read_walker_header_return),
      .read_walker_eop_return_i    (read_walker_eop_return),
      .sbuf_fetch_read_data_i      (sbuf_fetch_read_data_i),
      .walker_header_op_o          (walker_header_op),
      .walker_header_eop_valid_o   (walker_header_eop_valid),
      .walker_header_eop_mask_o    (walker_header_eop_mask),
      .walker_header_eop_item_end_o(walker_header_eop_item_end),
      .header_walker_token_return_i(header_walker_token_return)
  );

  // Header pipeline
  logic header_dispatch_valid;
  row_record_t header_dispatch_record;

  esn_fetch_header u_header (
      .clk_i                       (clk_i),
      .rst_ni                      (rst_ni),
      .core_all_clear_i            (core_all_clear_i),
      .seq_all_cfg_i               (seq_all_cfg_i),
      .read_header_return_i        (read_walker_header_return),
      .sbuf_fetch_read_data_i      (sbuf_fetch_read_data_i),
      .walker_header_op_i          (walker_header_op),
      .walker_header_eop_valid_i   (walker_header_eop_valid),
      .walker_header_eop_mask_i    (walker_header_eop_mask),
      .walker_header_eop_item_end_i(walker_header_eop_item_end),
      .header_dispatch_valid_o     (header_dispatch_valid),
      .header_dispatch_record_o    (header_dispatch_record),
      .dispatch_header_pop_i       (header_walker_token_return)
  );

  // Dispatch and read port
  col_vec_t desc_valid;
  col_vec_t desc_private;
  col_vec_t desc_ready;
  col_vec_t private_pending;
  logic [NumStreams-1:0][SlotCountWidth-1:0] beat_credit;
  col_vec_t starving;
  col_vec_t private_valid;
  sbuf_addr_t [NumStreams-1:0] private_addr;
  col_vec_t private_last;
  col_vec_t private_grant;
  col_vec_t beat_valid;
  logic marker_pending_q;
  logic dispatch_item_end;
  logic port_clear;

  esn_fetch_dispatch #(
      .BeatSlots(BeatSlots)
  ) u_dispatch (
      .clk_i                             (clk_i),
      .rst_ni                            (rst_ni),
      .core_all_clear_i                  (core_all_clear_i),
      .header_dispatch_valid_i           (header_dispatch_valid),
      .header_dispatch_record_i          (header_dispatch_record),
      .dispatch_header_pop_o             (header_walker_token_return),
      .dispatch_decoder_desc_valid_o     (desc_valid),
      .dispatch_decoder_desc_private_o   (desc_private),
      .decoder_dispatch_desc_ready_i     (desc_ready),
      .decoder_dispatch_private_pending_i(private_pending),
      .decoder_dispatch_beat_credit_i    (beat_credit),
      .decoder_dispatch_starving_i       (starving),
      .decoder_dispatch_read_valid_i     (private_valid),
      .decoder_dispatch_read_addr_i      (private_addr),
      .dispatch_decoder_read_grant_o     (private_grant),
      .dispatch_decoder_beat_valid_o     (beat_valid),
      .walker_read_valid_i               (walker_read_valid),
      .walker_read_addr_i                (walker_read_addr),
      .walker_read_kind_i                (walker_read_kind),
      .read_walker_grant_o               (read_walker_grant),
      .read_walker_table_return_o        (read_walker_table_return),
      .read_walker_header_return_o       (read_walker_header_return),
      .read_walker_eop_return_o          (read_walker_eop_return),
      .fetch_sbuf_read_valid_o           (fetch_sbuf_read_valid_o),
      .sbuf_fetch_read_ready_i           (sbuf_fetch_read_ready_i),
      .fetch_sbuf_read_addr_o            (fetch_sbuf_read_addr_o),
      .fetch_dispatch_item_hold_i        (marker_pending_q),
      .dispatch_fetch_item_end_o         (dispatch_item_end),
      .dispatch_fetch_port_clear_o       (port_clear)
  );

  // Gap decoders
  row_record_t record;
  col_vec_t decoder_error;

  assign record = header_dispatch_record;

  for (genvar col = 0; col < NumStreams; col++) begin : g_decoder
    esn_gap_decoder #(
        .QueueDepth(QueueDepth),
        .BeatSlots (BeatSlots),
        .OutDepth  (OutDepth)
    ) u_gap_decoder (
        .clk_i             (clk_i),
        .rst_ni            (rst_ni),
        .clear_i           (core_all_clear_i),
        .settings_load_i   (seq_all_cfg_load_i),
        .code_width_i      (seq_all_cfg_i.in_code_width),
        .in_width_i        (seq_all_cfg_i.in_width),
        .out_width_i       (seq_all_cfg_i.out_width),
        .pad_i             (seq_all_cfg_i.pad),
        .stride2_i         (seq_all_cfg_i.stride2),
        .desc_valid_i      (desc_valid[col]),
        .desc_end_of_pair_i(record.end_of_pair),
        .desc_private_i    (desc_private[col]),
        .desc_row_i        (record.row),
        .desc_kernel_col_i (record.kernel_col),
        .desc_addr_i       (record.addr[col]),
        .desc_bit_i        (record.bit_offset[col]),
        .desc_count_i      (record.count[col]),
        .desc_beats_i      (record.beats[col]),
        .desc_ready_o      (desc_ready[col]),
        .private_pending_o (private_pending[col]),
        .beat_credit_o     (beat_credit[col]),
        .starving_o        (starving[col]),
        .read_valid_o      (private_valid[col]),
        .read_addr_o       (private_addr[col]),
        .read_last_o       (private_last[col]),
        .read_grant_i      (private_grant[col]),
        .beat_valid_i      (beat_valid[col]),
        .beat_i            (sbuf_fetch_read_data_i),
        .head_o            (fetch_launch_head_o[col]),
        .head_valid_o      (fetch_launch_head_valid_o[col]),
        .pop_i             (launch_fetch_pop_i[col]),
        .error_o           (decoder_error[col])
    );
  end

  // Item acknowledge
  // Private rows are read in order at each decoder. When an item's end marker leaves the
  // dispatcher, the private rows queued before it are the ones the item still owes, and the
  // item is done once that many have had their last beat granted by the S-Buffer.
  localparam int unsigned RowCountWidth = $clog2(QueueDepth + 1);

  logic [NumStreams-1:0][RowCountWidth-1:0] private_rows_q;
  logic [NumStreams-1:0][RowCountWidth-1:0] owed_rows_q;
  logic [NumStreams-1:0][RowCountWidth-1:0] rows_next;
  col_vec_t private_push;
  col_vec_t private_done;
  col_vec_t owed;

  assign private_push = desc_valid & desc_private;
  assign private_done = private_grant & private_last;

  always_comb begin
    for (int col = 0; col < NumStreams; col++) begin
      rows_next[col] = private_rows_q[col] + RowCountWidth'(private_push[col]) -
          RowCountWidth'(private_done[col]);
      owed[col] = owed_rows_q[col] != '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      private_rows_q <= '0;
      owed_rows_q <= '0;
      marker_pending_q <= 1'b0;
    end else if (core_all_clear_i) begin
      private_rows_q <= '0;
      owed_rows_q <= '0;
      marker_pending_q <= 1'b0;
    end else begin
      private_rows_q <= rows_next;
      for (int col = 0; col < NumStreams; col++) begin
        if (dispatch_item_end) begin
          owed_rows_q[col] <= rows_next[col];
        end else if (private_done[col] && owed_rows_q[col] != '0) begin
          owed_rows_q[col] <= owed_rows_q[col] - 1'b1;
        end
      end
      if (dispatch_item_end) begin
        marker_pending_q <= 1'b1;
      end else if (pair_fetch_item_retire) begin
        marker_pending_q <= 1'b0;
      end
    end
  end

  // The last of those reads may still wait in the dispatcher's request register
  assign fetch_pair_item_done = marker_pending_q && owed == '0 && port_clear;

  // Status

  logic stream_error_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stream_error_q <= 1'b0;
    end else if (core_all_clear_i) begin
      stream_error_q <= 1'b0;
    end else begin
      stream_error_q <= decoder_error != '0;
    end
  end

  assign fetch_regs_stream_error_o = stream_error_q;
  assign fetch_regs_busy_o = pair_fetch_busy;

endmodule
