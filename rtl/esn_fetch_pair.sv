// Pair sequencer of the SPU fetch unit.
// We take one window item at a time and walk the kernel positions of this SPU's parity. Each
// pair waits for its weight block, reads the nine beats from the W-Buffer, and queues a weight
// set for the accumulator, a tag for the launch and a job for the row walker. The last input
// block of a window position ends with a null pair that closes the context. Once an item's jobs
// are queued we take the next item, and the finished one is acknowledged when the fetch unit
// reports its last ring read granted.
module esn_fetch_pair
  import esn_pkg::*;
  import esn_fetch_pkg::*;
(
    input  logic                                clk_i,
    input  logic                                rst_ni,
    input  logic          [GroupIndexWidth-1:0] group_index_i,
    input  logic          [  SpuIndexWidth-1:0] spu_index_i,
    input  logic                                core_all_clear_i,
    input  layer_cfg_t                          seq_all_cfg_i,
    input  ctx_job_t      [    NumContexts-1:0] sched_all_ctx_i,
    input  logic                                sbuf_fetch_item_valid_i,
    input  window_item_t                        sbuf_fetch_item_i,
    output logic                                fetch_sbuf_item_take_o,
    output logic                                fetch_sbuf_item_ack_o,
    input  logic                                mbuf_fetch_tile_start_i,
    input  logic                                mbuf_fetch_tile_slot_i,
    input  logic                                mbuf_fetch_entry_valid_i,
    input  logic                                mbuf_fetch_entry_slot_i,
    input  logic                                wfetch_fetch_write_valid_i,
    input  wbuf_write_t                         wfetch_fetch_write_i,
    output logic          [     WbufBlocks-1:0] fetch_wfetch_slot_free_o,
    output logic                                fetch_launch_tag_valid_o,
    output pair_tag_t                           fetch_launch_tag_o,
    input  logic                                launch_fetch_tag_pop_i,
    output logic                                fetch_accum_weights_valid_o,
    input  logic                                accum_fetch_weights_ready_i,
    output pair_weights_t                       fetch_accum_weights_o,
    output logic                                pair_walker_job_valid_o,
    output pair_job_t                           pair_walker_job_o,
    input  logic                                walker_pair_job_pop_i,
    // End marker of the oldest item with jobs has left and its reads are granted
    input  logic                                fetch_pair_item_done_i,
    output logic                                pair_fetch_item_retire_o,
    output logic                                pair_fetch_busy_o
);

  localparam int unsigned TagDepth = 4;
  localparam int unsigned WeightDepth = 2;
  localparam int unsigned JobDepth = 2;

  logic clear;
  assign clear = core_all_clear_i;

  logic [KernelPosWidth-1:0] spu_parity;
  assign spu_parity = KernelPosWidth'(spu_index_i[0]);

  layer_cfg_t cfg;
  assign cfg = seq_all_cfg_i;

  pair_state_e pair_state_q;
  window_item_t item_q;
  logic tile_slot_q;
  logic [CoordWidth-1:0] tile_row_first_q;
  logic [TileRowWidth:0] tile_rows_q;
  logic [CoordWidth-1:0] window_row_first_q;
  logic group_exists_q;
  logic group_active_q;
  logic [EntryCountWidth-1:0] group_entries_q;
  logic [NumTileSlots-1:0][EntryCountWidth-1:0] mask_count_q;
  logic mask_wait;
  logic [10:0] ib_base_q;
  logic [KernelPosWidth-1:0] pp_q;
  logic [KernelWidth-1:0] kernel_row_q;
  logic [KernelWidth-1:0] kernel_col_q;
  logic [WbufSlotWidth-1:0] slot_q;
  logic [3:0] read_beat_q;
  logic return_valid_q;
  logic [3:0] return_beat_q;
  col_vec_t block_present_q;
  logic take_q;
  logic ack_q;
  logic first_job_q;
  logic closing_q;
  logic closing_marked_q;
  logic closing_release;

  // Block header decode
  logic [NumStreams-1:0][ChannelWidth-1:0] header_channel;
  col_vec_t header_present;
  beat_t wbuf_data;
  logic [WbufBlocks-1:0] slot_valid;

  esn_widx_decoder u_widx_decoder (
      .header_i     (wbuf_data[6*(NumStreams/2)-1:0]),
      .ib_i         (item_q.ib),
      .in_channels_i(cfg.in_channels),
      .channel_o    (header_channel),
      .present_o    (header_present)
  );

  // FIFO state shared with the sequencer
  logic tag_full;
  logic weight_full;
  logic job_full;
  logic pair_room;
  logic pair_start;
  logic pair_commit;
  logic null_commit;
  logic release_one;
  logic release_all;
  logic release_wait;
  logic wbuf_read;
  logic job_commit;

  logic [KernelWidth:0] next_kernel_col;

  assign next_kernel_col = {1'b0, kernel_col_q} + (KernelWidth + 1)'(2);
  assign pair_room = !tag_full && !weight_full && !job_full;
  assign pair_start = pair_state_q == PairWait && pp_q < cfg.kernel_positions && pair_room &&
      slot_valid[slot_q];
  assign wbuf_read = pair_state_q == PairRead && read_beat_q < 4'(WeightBlockBeats);
  assign pair_commit = return_valid_q && return_beat_q == 4'(WeightBlockBeats - 1);
  assign null_commit = pair_state_q == PairNull && pair_room;
  assign release_one = pair_commit && item_q.release_ib && !cfg.weights_resident;
  // Slots of this SPU in a resident pass: j < n_ib * k^2 of our parity use slots 0 .. count-1.
  // A pass whose tiles give this group no entries never waits for its blocks, so the final
  // release waits until they have all landed, or a late block would stay valid into the next pass.
  logic [11:0] pass_blocks;
  logic [11:0] pass_slot_count;
  logic [WbufBlocks-1:0] pass_slots_q;
  logic pass_written;

  assign pass_blocks = 12'(cfg.in_blocks) * 12'(cfg.kernel_positions);
  assign pass_slot_count = (pass_blocks + 12'(spu_parity == '0)) >> 1;
  assign pass_written = (slot_valid & pass_slots_q) == pass_slots_q;

  always_ff @(posedge clk_i) begin
    for (int slot = 0; slot < WbufBlocks; slot++) begin
      pass_slots_q[slot] <= 12'(slot) < pass_slot_count;
    end
  end

  assign release_wait = item_q.release_all && group_exists_q && cfg.weights_resident;
  assign release_all  = pair_state_q == PairFinish && release_wait && pass_written;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pair_state_q <= PairIdle;
      item_q <= '0;
      tile_slot_q <= 1'b0;
      tile_row_first_q <= '0;
      tile_rows_q <= '0;
      window_row_first_q <= '0;
      group_exists_q <= 1'b0;
      group_active_q <= 1'b0;
      group_entries_q <= '0;
      ib_base_q <= '0;
      pp_q <= '0;
      kernel_row_q <= '0;
      kernel_col_q <= '0;
      slot_q <= '0;
      read_beat_q <= '0;
      take_q <= 1'b0;
      ack_q <= 1'b0;
      first_job_q <= 1'b0;
      closing_q <= 1'b0;
      closing_marked_q <= 1'b0;
    end else if (clear) begin
      pair_state_q <= PairIdle;
      item_q <= '0;
      tile_slot_q <= 1'b0;
      tile_row_first_q <= '0;
      tile_rows_q <= '0;
      window_row_first_q <= '0;
      group_exists_q <= 1'b0;
      group_active_q <= 1'b0;
      group_entries_q <= '0;
      ib_base_q <= '0;
      pp_q <= '0;
      kernel_row_q <= '0;
      kernel_col_q <= '0;
      slot_q <= '0;
      read_beat_q <= '0;
      take_q <= 1'b0;
      ack_q <= 1'b0;
      first_job_q <= 1'b0;
      closing_q <= 1'b0;
      closing_marked_q <= 1'b0;
    end else begin
      take_q <= 1'b0;
      ack_q  <= closing_release;
      if (closing_release) begin
        closing_q <= 1'b0;
      end
      if (job_commit) begin
        first_job_q <= 1'b0;
      end
      unique case (pair_state_q)
        PairIdle: begin
          // The item queue moves on at the take edge, so skip the cycle after it
          if (sbuf_fetch_item_valid_i && !take_q) begin
            take_q <= 1'b1;
            first_job_q <= 1'b1;
            item_q <= sbuf_fetch_item_i;
            tile_slot_q <= sched_all_ctx_i[sbuf_fetch_item_i.ctx_slot].tile_slot;
            tile_row_first_q <= sched_all_ctx_i[sbuf_fetch_item_i.ctx_slot].tile_row_first;
            tile_rows_q <= sched_all_ctx_i[sbuf_fetch_item_i.ctx_slot].tile_rows;
            window_row_first_q <= sched_all_ctx_i[sbuf_fetch_item_i.ctx_slot].window_row_first;
            group_exists_q <= sched_all_ctx_i[sbuf_fetch_item_i.ctx_slot].group_exists[group_index_i];
            group_active_q <=
                sched_all_ctx_i[sbuf_fetch_item_i.ctx_slot].group_exists[group_index_i] &&
                sched_all_ctx_i[sbuf_fetch_item_i.ctx_slot].group_entries[group_index_i] != '0;
            group_entries_q <=
                sched_all_ctx_i[sbuf_fetch_item_i.ctx_slot].group_entries[group_index_i];
            ib_base_q <= 11'(sbuf_fetch_item_i.ib) * 11'(cfg.kernel_positions);
            pair_state_q <= PairSetup;
          end
        end
        PairSetup: begin
          // First pair of our parity: pp is 0 or 1, so kernel row 0
          pp_q <= KernelPosWidth'(ib_base_q[0]) ^ spu_parity;
          kernel_row_q <= '0;
          kernel_col_q <= KernelWidth'(ib_base_q[0] ^ spu_parity[0]);
          slot_q <= WbufSlotWidth'((ib_base_q + 11'(ib_base_q[0] ^ spu_parity[0])) >> 1);
          if (!group_active_q) begin
            pair_state_q <= PairFinish;
          end else if (!mask_wait) begin
            pair_state_q <= PairWait;
          end
        end
        PairWait: begin
          if (pp_q >= cfg.kernel_positions) begin
            pair_state_q <= PairFinish;
          end else if (pair_start) begin
            read_beat_q  <= '0;
            pair_state_q <= PairRead;
          end
        end
        PairRead: begin
          if (wbuf_read) begin
            read_beat_q <= read_beat_q + 4'd1;
          end
          if (pair_commit) begin
            pp_q   <= pp_q + KernelPosWidth'(2);
            slot_q <= slot_q + 1'b1;
            if (next_kernel_col >= {1'b0, cfg.kernel}) begin
              kernel_col_q <= KernelWidth'(next_kernel_col - {1'b0, cfg.kernel});
              kernel_row_q <= kernel_row_q + 1'b1;
            end else begin
              kernel_col_q <= KernelWidth'(next_kernel_col);
            end
            pair_state_q <= PairWait;
          end
        end
        PairFinish: begin
          if (!release_wait || pass_written) begin
            pair_state_q <= item_q.last_ib ? PairNull : PairDrain;
          end
        end
        PairNull: begin
          if (null_commit) begin
            pair_state_q <= PairDrain;
          end
        end
        // One finished item waits for its reads at a time
        PairDrain: begin
          if (!closing_q) begin
            closing_q <= 1'b1;
            closing_marked_q <= !first_job_q;
            pair_state_q <= PairIdle;
          end
        end
        default: pair_state_q <= PairIdle;
      endcase
    end
  end

  // An item without jobs made no reads. One with jobs waits for its end marker.
  assign closing_release = closing_q && (!closing_marked_q || fetch_pair_item_done_i);
  assign pair_fetch_item_retire_o = closing_release && closing_marked_q;
  assign fetch_sbuf_item_take_o = take_q;
  assign fetch_sbuf_item_ack_o = ack_q;

  // Tile masks. Window loads overlap the mask load of their tile, so an item starts its pairs
  // only once every mask entry of its tile has reached this group. The filter and the
  // accumulator have stored an entry two cycles after it arrives, long before the item's first
  // event can reach them.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mask_count_q <= '0;
    end else if (clear) begin
      mask_count_q <= '0;
    end else begin
      for (int slot = 0; slot < NumTileSlots; slot++) begin
        if (mbuf_fetch_tile_start_i && mbuf_fetch_tile_slot_i == slot[0]) begin
          mask_count_q[slot] <= '0;
        end else if (mbuf_fetch_entry_valid_i && mbuf_fetch_entry_slot_i == slot[0]) begin
          mask_count_q[slot] <= mask_count_q[slot] + 1'b1;
        end
      end
    end
  end

  assign mask_wait = mask_count_q[tile_slot_q] != group_entries_q;

  // W-Buffer read returns
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      return_valid_q <= 1'b0;
      return_beat_q  <= '0;
    end else if (clear) begin
      return_valid_q <= 1'b0;
      return_beat_q  <= '0;
    end else begin
      return_valid_q <= wbuf_read;
      return_beat_q  <= read_beat_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (return_valid_q && return_beat_q == '0) begin
      block_present_q <= header_present;
    end
  end

  esn_wbuf u_wbuf (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .clear_i        (clear),
      .write_valid_i  (wfetch_fetch_write_valid_i),
      .write_i        (wfetch_fetch_write_i),
      .slot_valid_o   (slot_valid),
      .read_valid_i   (wbuf_read),
      .read_slot_i    (slot_q),
      .read_beat_i    (read_beat_q),
      .read_data_o    (wbuf_data),
      .release_valid_i(release_one),
      .release_slot_i (slot_q),
      .release_all_i  (release_all)
  );

  assign fetch_wfetch_slot_free_o = ~slot_valid;

  // Weight sets for the accumulator. Beats 1 to 7 wait in a staging register, and the set
  // enters the queue with beat 8 as it returns.
  logic [WeightBlockBeats-3:0][BeatWidth-1:0] weight_stage_q;
  pair_weights_t weight_push;
  logic set_commit;

  assign set_commit = pair_commit || null_commit;

  always_ff @(posedge clk_i) begin
    if (return_valid_q && return_beat_q != '0 && return_beat_q != 4'(WeightBlockBeats - 1)) begin
      weight_stage_q[return_beat_q-1] <= wbuf_data;
    end
  end

  always_comb begin
    weight_push.weights   = {wbuf_data, weight_stage_q};
    weight_push.col_valid = null_commit ? '0 : block_present_q;
  end

  esn_fifo #(
      .entry_t(pair_weights_t),
      .Depth  (WeightDepth)
  ) u_weight_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (clear),
      .push_i     (set_commit),
      .push_data_i(weight_push),
      .pop_i      (fetch_accum_weights_valid_o && accum_fetch_weights_ready_i),
      .valid_o    (fetch_accum_weights_valid_o),
      .head_o     (fetch_accum_weights_o),
      .full_o     (weight_full),
      .count_o    ()
  );

  // Pair tags for the launch
  pair_tag_t tag_push;

  always_comb begin
    tag_push.ctx_slot = item_q.ctx_slot;
    tag_push.tile_slot = tile_slot_q;
    tag_push.kernel_col = null_commit ? '0 : kernel_col_q;
    tag_push.ctx_end = null_commit;
  end

  esn_fifo #(
      .entry_t(pair_tag_t),
      .Depth  (TagDepth)
  ) u_tag_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (clear),
      .push_i     (set_commit),
      .push_data_i(tag_push),
      .pop_i      (launch_fetch_tag_pop_i),
      .valid_o    (fetch_launch_tag_valid_o),
      .head_o     (fetch_launch_tag_o),
      .full_o     (tag_full),
      .count_o    ()
  );

  // Pair jobs for the row walker, pushed as soon as the block header is decoded
  pair_job_t job_push;

  assign job_commit = (return_valid_q && return_beat_q == '0) || null_commit;

  logic [KernelPosWidth:0] next_pp;

  assign next_pp = {1'b0, pp_q} + (KernelPosWidth + 1)'(2);

  always_comb begin
    job_push.is_null = null_commit;
    job_push.item_first = first_job_q;
    job_push.item_end = null_commit || (!item_q.last_ib && next_pp >= {1'b0, cfg.kernel_positions});
    job_push.window.ring_base = item_q.ring_base;
    job_push.window.tile_row_first = tile_row_first_q;
    job_push.window.tile_rows = tile_rows_q;
    job_push.window.window_row_first = window_row_first_q;
    job_push.kernel_row = kernel_row_q;
    job_push.kernel_col = kernel_col_q;
    job_push.present = null_commit ? '0 : header_present;
    for (int col = 0; col < NumStreams; col++) begin
      job_push.channel[col] = header_channel[col][3:0];
    end
  end

  esn_fifo #(
      .entry_t(pair_job_t),
      .Depth  (JobDepth)
  ) u_job_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (clear),
      .push_i     (job_commit),
      .push_data_i(job_push),
      .pop_i      (walker_pair_job_pop_i),
      .valid_o    (pair_walker_job_valid_o),
      .head_o     (pair_walker_job_o),
      .full_o     (job_full),
      .count_o    ()
  );


  assign pair_fetch_busy_o = fetch_launch_tag_valid_o || pair_state_q == PairRead ||
      (pair_state_q == PairWait && pp_q < cfg.kernel_positions);

endmodule
