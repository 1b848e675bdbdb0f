// SPU front end.
// We take one window item at a time. Each pair of this SPU reads its block from the W-Buffer,
// then the row walker reads row table entries and packet headers from the ring and the header
// pipeline finds every present channel's codewords. The dispatcher queues each row at the
// eight gap decoders and broadcasts its data beats once to every decoder with room; a
// decoder without room fetches that row on its own, so a full stream never blocks the rest.
module esn_fetch
  import esn_pkg::*;
#(
    parameter int unsigned GroupIndex = 0,
    parameter int unsigned SpuIndex   = 0
) (
    input  logic                                            clk_i,
    input  logic                                            rst_ni,
    input  logic                                            core_all_clear_i,
    input  layer_cfg_t                                      seq_all_cfg_i,
    input  ctx_job_t      [NumContexts-1:0]                 sched_all_ctx_i,
    input  logic                                            sbuf_fetch_item_valid_i,
    input  window_item_t                                    sbuf_fetch_item_i,
    output logic                                            fetch_sbuf_item_ack_o,
    output logic                                            fetch_sbuf_read_valid_o,
    input  logic                                            sbuf_fetch_read_ready_i,
    output sbuf_addr_t                                      fetch_sbuf_read_addr_o,
    input  beat_t                                           sbuf_fetch_read_data_i,
    input  logic                                            wfetch_fetch_write_valid_i,
    input  wbuf_write_t                                     wfetch_fetch_write_i,
    output logic          [ WbufBlocks-1:0]                 fetch_wfetch_slot_free_o,
    // Decoded streams, three visible heads each (valid is a prefix)
    output stream_entry_t [ NumStreams-1:0][IssueWidth-1:0] fetch_launch_head_o,
    output logic          [ NumStreams-1:0][IssueWidth-1:0] fetch_launch_head_valid_o,
    input  logic          [ NumStreams-1:0][           1:0] launch_fetch_pop_i,
    // One tag per pair, in pair order
    output logic                                            fetch_launch_tag_valid_o,
    output pair_tag_t                                       fetch_launch_tag_o,
    input  logic                                            launch_fetch_tag_pop_i,
    // One weight set per pair, in pair order
    output logic                                            fetch_accum_weights_valid_o,
    input  logic                                            accum_fetch_weights_ready_i,
    output pair_weights_t                                   fetch_accum_weights_o,
    output logic                                            fetch_regs_busy_o,
    output logic                                            fetch_regs_stream_error_o
);

  localparam int unsigned TagDepth = 4;
  localparam int unsigned WeightDepth = 2;
  localparam int unsigned JobDepth = 2;
  localparam int unsigned RowTokens = 6;
  localparam int unsigned BeatSlots = 4;
  localparam int unsigned QueueDepth = 34;
  localparam int unsigned OutDepth = 24;
  localparam int unsigned EscapeWait = 8;
  localparam int unsigned SlotCountWidth = $clog2(BeatSlots + 1);
  localparam int unsigned TokenWidth = $clog2(RowTokens + 1);
  localparam int unsigned BeatIndexWidth = 8;
  localparam int unsigned BitWidth = 15;
  localparam logic [KernelPosWidth-1:0] SpuParity = KernelPosWidth'(SpuIndex & 1);

  typedef enum logic [2:0] {
    PairIdle,
    PairSetup,
    PairWait,
    PairRead,
    PairFinish,
    PairNull,
    PairDrain
  } pair_state_e;

  typedef enum logic [2:0] {
    WalkIdle,
    WalkStart,
    WalkRow,
    WalkTable,
    WalkEnd
  } walk_state_e;

  typedef enum logic [1:0] {
    ReadTable,
    ReadHeader,
    ReadData
  } read_kind_e;

  // Pair job from the pair sequencer to the row walker
  typedef struct packed {
    logic is_null;
    logic [KernelWidth-1:0] kernel_row;
    logic [KernelWidth-1:0] kernel_col;
    col_vec_t present;
    logic [NumStreams-1:0][3:0] channel;
  } pair_job_t;

  // Row waiting for its packet header
  typedef struct packed {
    logic [TileRowWidth-1:0] row;
    logic [KernelWidth-1:0] kernel_col;
    sbuf_addr_t data_addr;
    col_vec_t present;
    logic [NumStreams-1:0][3:0] channel;
  } row_op_t;

  // Row or end of pair, ready for dispatch
  typedef struct packed {
    logic end_of_pair;
    col_vec_t eop_mask;
    logic [TileRowWidth-1:0] row;
    logic [KernelWidth-1:0] kernel_col;
    col_vec_t need;
    logic [NumStreams-1:0][SbufAddrWidth-1:0] addr;
    logic [NumStreams-1:0][6:0] bit_offset;
    logic [NumStreams-1:0][7:0] count;
    logic [NumStreams-1:0][3:0] beats;
    logic [NumStreams-1:0][BeatIndexWidth-1:0] first;
    logic [NumStreams-1:0][BeatIndexWidth-1:0] last;
  } row_record_t;

  function automatic sbuf_addr_t ring_add(sbuf_addr_t addr, logic [BeatIndexWidth-1:0] delta);
    logic [SbufAddrWidth:0] sum;
    sum = (SbufAddrWidth + 1)'(addr) + (SbufAddrWidth + 1)'(delta);
    if (sum >= (SbufAddrWidth + 1)'(SbufBeats)) begin
      sum = sum - (SbufAddrWidth + 1)'(SbufBeats);
    end
    return sum[SbufAddrWidth-1:0];
  endfunction

  logic clear;
  assign clear = core_all_clear_i;

  layer_cfg_t cfg;
  assign cfg = seq_all_cfg_i;

  //--------------------------------------------------------------------------
  // Pair sequencer
  //--------------------------------------------------------------------------

  pair_state_e pair_state_q;
  window_item_t item_q;
  logic tile_slot_q;
  logic [CoordWidth-1:0] tile_row_first_q;
  logic [TileRowWidth:0] tile_rows_q;
  logic [CoordWidth-1:0] window_row_first_q;
  logic group_exists_q;
  logic group_active_q;
  logic [10:0] ib_base_q;
  logic [KernelPosWidth-1:0] pp_q;
  logic [KernelWidth-1:0] kernel_row_q;
  logic [KernelWidth-1:0] kernel_col_q;
  logic [WbufSlotWidth-1:0] slot_q;
  logic [3:0] read_beat_q;
  logic return_valid_q;
  logic [3:0] return_beat_q;
  col_vec_t block_present_q;
  logic ack_q;
  logic ack_ready;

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
  logic [$clog2(TagDepth+1)-1:0] tag_count_q;
  logic [$clog2(WeightDepth+1)-1:0] weight_count_q;
  logic [$clog2(JobDepth+1)-1:0] job_count_q;
  logic pair_room;
  logic pair_start;
  logic pair_commit;
  logic null_commit;
  logic release_one;
  logic release_all;
  logic release_wait;
  logic wbuf_read;

  logic [KernelWidth:0] next_kernel_col;

  assign next_kernel_col = {1'b0, kernel_col_q} + (KernelWidth + 1)'(2);
  assign pair_room = int'(tag_count_q) < TagDepth && int'(weight_count_q) < WeightDepth &&
      int'(job_count_q) < JobDepth;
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
  assign pass_slot_count = (pass_blocks + 12'(SpuParity == '0)) >> 1;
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
      ib_base_q <= '0;
      pp_q <= '0;
      kernel_row_q <= '0;
      kernel_col_q <= '0;
      slot_q <= '0;
      read_beat_q <= '0;
      ack_q <= 1'b0;
    end else if (clear) begin
      pair_state_q <= PairIdle;
      item_q <= '0;
      tile_slot_q <= 1'b0;
      tile_row_first_q <= '0;
      tile_rows_q <= '0;
      window_row_first_q <= '0;
      group_exists_q <= 1'b0;
      group_active_q <= 1'b0;
      ib_base_q <= '0;
      pp_q <= '0;
      kernel_row_q <= '0;
      kernel_col_q <= '0;
      slot_q <= '0;
      read_beat_q <= '0;
      ack_q <= 1'b0;
    end else begin
      ack_q <= 1'b0;
      unique case (pair_state_q)
        PairIdle: begin
          // The item queue pops on the acknowledge edge, so skip the cycle after it
          if (sbuf_fetch_item_valid_i && !ack_q) begin
            item_q <= sbuf_fetch_item_i;
            tile_slot_q <= sched_all_ctx_i[sbuf_fetch_item_i.ctx_slot].tile_slot;
            tile_row_first_q <= sched_all_ctx_i[sbuf_fetch_item_i.ctx_slot].tile_row_first;
            tile_rows_q <= sched_all_ctx_i[sbuf_fetch_item_i.ctx_slot].tile_rows;
            window_row_first_q <= sched_all_ctx_i[sbuf_fetch_item_i.ctx_slot].window_row_first;
            group_exists_q <= sched_all_ctx_i[sbuf_fetch_item_i.ctx_slot].group_exists[GroupIndex];
            group_active_q <=
                sched_all_ctx_i[sbuf_fetch_item_i.ctx_slot].group_exists[GroupIndex] &&
                sched_all_ctx_i[sbuf_fetch_item_i.ctx_slot].group_entries[GroupIndex] != '0;
            ib_base_q <= 11'(sbuf_fetch_item_i.ib) * 11'(cfg.kernel_positions);
            pair_state_q <= PairSetup;
          end
        end
        PairSetup: begin
          // First pair of our parity: pp is 0 or 1, so kernel row 0
          pp_q <= KernelPosWidth'(ib_base_q[0]) ^ SpuParity;
          kernel_row_q <= '0;
          kernel_col_q <= KernelWidth'(ib_base_q[0] ^ SpuParity[0]);
          slot_q <= WbufSlotWidth'((ib_base_q + 11'(ib_base_q[0] ^ SpuParity[0])) >> 1);
          pair_state_q <= group_active_q ? PairWait : PairFinish;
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
        PairDrain: begin
          if (ack_ready) begin
            ack_q <= 1'b1;
            pair_state_q <= PairIdle;
          end
        end
        default: pair_state_q <= PairIdle;
      endcase
    end
  end

  assign fetch_sbuf_item_ack_o = ack_q;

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

  // Weight sets for the accumulator
  pair_weights_t weights_q[WeightDepth];
  logic [$clog2(WeightDepth)-1:0] weight_write_ptr_q;
  logic [$clog2(WeightDepth)-1:0] weight_read_ptr_q;
  logic weight_pop;

  assign weight_pop = fetch_accum_weights_valid_o && accum_fetch_weights_ready_i;

  always_ff @(posedge clk_i) begin
    if (return_valid_q && return_beat_q != '0) begin
      weights_q[weight_write_ptr_q].weights[return_beat_q-1] <= wbuf_data;
    end
    if (pair_commit) begin
      weights_q[weight_write_ptr_q].col_valid <= block_present_q;
    end
    if (null_commit) begin
      weights_q[weight_write_ptr_q].col_valid <= '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      weight_write_ptr_q <= '0;
      weight_read_ptr_q <= '0;
      weight_count_q <= '0;
    end else if (clear) begin
      weight_write_ptr_q <= '0;
      weight_read_ptr_q <= '0;
      weight_count_q <= '0;
    end else begin
      if (pair_commit || null_commit) begin
        weight_write_ptr_q <= weight_write_ptr_q + 1'b1;
      end
      if (weight_pop) begin
        weight_read_ptr_q <= weight_read_ptr_q + 1'b1;
      end
      weight_count_q <= weight_count_q + 2'(pair_commit || null_commit) - 2'(weight_pop);
    end
  end

  assign fetch_accum_weights_valid_o = weight_count_q != '0;
  assign fetch_accum_weights_o = weights_q[weight_read_ptr_q];

  // Pair tags for the launch
  pair_tag_t tags_q[TagDepth];
  logic [$clog2(TagDepth)-1:0] tag_write_ptr_q;
  logic [$clog2(TagDepth)-1:0] tag_read_ptr_q;
  pair_tag_t tag_push;

  always_comb begin
    tag_push.ctx_slot = item_q.ctx_slot;
    tag_push.tile_slot = tile_slot_q;
    tag_push.kernel_col = null_commit ? '0 : kernel_col_q;
    tag_push.ctx_end = null_commit;
  end

  always_ff @(posedge clk_i) begin
    if (pair_commit || null_commit) begin
      tags_q[tag_write_ptr_q] <= tag_push;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_write_ptr_q <= '0;
      tag_read_ptr_q <= '0;
      tag_count_q <= '0;
    end else if (clear) begin
      tag_write_ptr_q <= '0;
      tag_read_ptr_q <= '0;
      tag_count_q <= '0;
    end else begin
      if (pair_commit || null_commit) begin
        tag_write_ptr_q <= tag_write_ptr_q + 1'b1;
      end
      if (launch_fetch_tag_pop_i) begin
        tag_read_ptr_q <= tag_read_ptr_q + 1'b1;
      end
      tag_count_q <= tag_count_q + 3'(pair_commit || null_commit) - 3'(launch_fetch_tag_pop_i);
    end
  end

  assign fetch_launch_tag_valid_o = tag_count_q != '0;
  assign fetch_launch_tag_o = tags_q[tag_read_ptr_q];

  // Pair jobs for the row walker
  pair_job_t jobs_q[JobDepth];
  logic [$clog2(JobDepth)-1:0] job_write_ptr_q;
  logic [$clog2(JobDepth)-1:0] job_read_ptr_q;
  // The walker starts on a pair as soon as its header is decoded
  pair_job_t job_push;
  logic job_commit;

  assign job_commit = (return_valid_q && return_beat_q == '0) || null_commit;

  pair_job_t job;
  logic job_pop;

  always_comb begin
    job_push.is_null = null_commit;
    job_push.kernel_row = kernel_row_q;
    job_push.kernel_col = kernel_col_q;
    job_push.present = null_commit ? '0 : header_present;
    for (int col = 0; col < NumStreams; col++) begin
      job_push.channel[col] = header_channel[col][3:0];
    end
  end

  always_ff @(posedge clk_i) begin
    if (job_commit) begin
      jobs_q[job_write_ptr_q] <= job_push;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_write_ptr_q <= '0;
      job_read_ptr_q <= '0;
      job_count_q <= '0;
    end else if (clear) begin
      job_write_ptr_q <= '0;
      job_read_ptr_q <= '0;
      job_count_q <= '0;
    end else begin
      if (job_commit) begin
        job_write_ptr_q <= job_write_ptr_q + 1'b1;
      end
      if (job_pop) begin
        job_read_ptr_q <= job_read_ptr_q + 1'b1;
      end
      job_count_q <= job_count_q + 2'(job_commit) - 2'(job_pop);
    end
  end

  assign job = jobs_q[job_read_ptr_q];

  //--------------------------------------------------------------------------
  // Read port and returns
  //--------------------------------------------------------------------------

  logic request_valid_q;
  sbuf_addr_t request_addr_q;
  read_kind_e request_kind_q;
  col_vec_t request_mask_q;
  logic request_load;
  logic return1_valid_q;
  read_kind_e return1_kind_q;
  col_vec_t return1_mask_q;
  logic return2_valid_q;
  read_kind_e return2_kind_q;
  col_vec_t return2_mask_q;

  col_vec_t private_valid;
  sbuf_addr_t private_addr[NumStreams];
  col_vec_t private_grant;
  sbuf_addr_t private_pick;
  logic private_any;
  logic broadcast_valid;
  sbuf_addr_t broadcast_addr;
  col_vec_t broadcast_mask;
  logic broadcast_grant;
  logic walk_read_valid;
  sbuf_addr_t walk_read_addr;
  read_kind_e walk_read_kind;
  logic walk_grant;

  assign request_load = !request_valid_q || sbuf_fetch_read_ready_i;

  // Private reads come first: they belong to the oldest rows still owed to a stream
  always_comb begin
    private_pick = '0;
    private_any  = 1'b0;
    for (int col = NumStreams - 1; col >= 0; col--) begin
      if (private_valid[col]) begin
        private_pick = private_addr[col];
        private_any  = 1'b1;
      end
    end
    private_grant = '0;
    for (int col = 0; col < NumStreams; col++) begin
      private_grant[col] = request_load && private_valid[col] && private_addr[col] == private_pick;
    end
  end

  assign broadcast_grant = request_load && !private_any && broadcast_valid;
  assign walk_grant = request_load && !private_any && !broadcast_valid && walk_read_valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      request_valid_q <= 1'b0;
      request_addr_q  <= '0;
      request_kind_q  <= ReadTable;
      request_mask_q  <= '0;
      return1_valid_q <= 1'b0;
      return1_kind_q  <= ReadTable;
      return1_mask_q  <= '0;
      return2_valid_q <= 1'b0;
      return2_kind_q  <= ReadTable;
      return2_mask_q  <= '0;
    end else if (clear) begin
      request_valid_q <= 1'b0;
      request_addr_q  <= '0;
      request_kind_q  <= ReadTable;
      request_mask_q  <= '0;
      return1_valid_q <= 1'b0;
      return1_kind_q  <= ReadTable;
      return1_mask_q  <= '0;
      return2_valid_q <= 1'b0;
      return2_kind_q  <= ReadTable;
      return2_mask_q  <= '0;
    end else begin
      if (request_load) begin
        request_valid_q <= private_any || broadcast_valid || walk_read_valid;
        if (private_any) begin
          request_addr_q <= private_pick;
          request_kind_q <= ReadData;
          request_mask_q <= private_grant;
        end else if (broadcast_valid) begin
          request_addr_q <= broadcast_addr;
          request_kind_q <= ReadData;
          request_mask_q <= broadcast_mask;
        end else if (walk_read_valid) begin
          request_addr_q <= walk_read_addr;
          request_kind_q <= walk_read_kind;
          request_mask_q <= '0;
        end
      end
      return1_valid_q <= request_valid_q && sbuf_fetch_read_ready_i;
      return1_kind_q  <= request_kind_q;
      return1_mask_q  <= request_mask_q;
      return2_valid_q <= return1_valid_q;
      return2_kind_q  <= return1_kind_q;
      return2_mask_q  <= return1_mask_q;
    end
  end

  assign fetch_sbuf_read_valid_o = request_valid_q;
  assign fetch_sbuf_read_addr_o  = request_addr_q;

  logic table_return;
  logic header_return;
  logic data_return;

  assign table_return  = return2_valid_q && return2_kind_q == ReadTable;
  assign header_return = return2_valid_q && return2_kind_q == ReadHeader;
  assign data_return   = return2_valid_q && return2_kind_q == ReadData;

  //--------------------------------------------------------------------------
  // Row walker
  //--------------------------------------------------------------------------

  walk_state_e walk_state_q;
  pair_job_t walk_job_q;
  logic [TileRowWidth:0] walk_row_q;
  logic signed [9:0] walk_y_q;
  logic signed [9:0] walk_window_row_q;
  logic cache_valid_q;
  logic [4:0] cache_index_q;
  beat_t cache_beat_q;
  logic [TokenWidth-1:0] tokens_used_q;
  logic token_free;
  logic token_return;

  row_op_t ops_q[RowTokens];
  logic [$clog2(RowTokens)-1:0] op_write_ptr_q;
  logic [$clog2(RowTokens)-1:0] op_read_ptr_q;
  logic [TokenWidth-1:0] op_count_q;
  row_op_t op_push;
  logic op_push_valid;

  logic signed [9:0] first_y;
  logic signed [9:0] row_step;
  logic row_in_map;
  logic [4:0] table_index;
  logic cache_hit;
  logic table_valid;
  sbuf_addr_t table_offset;
  logic row_advance;
  logic eop_push_valid;
  col_vec_t eop_push_mask;
  logic eop_slot;

  assign row_step = cfg.stride2 ? 10'sd2 : 10'sd1;
  assign first_y = cfg.stride2 ? $signed(
      {2'b00, tile_row_first_q, 1'b0}
  ) : $signed(
      {3'b000, tile_row_first_q}
  );
  assign row_in_map = walk_y_q >= 0 && walk_y_q < $signed({2'b00, cfg.in_height});
  assign table_index = walk_window_row_q[6:2];
  assign cache_hit = cache_valid_q && cache_index_q == table_index;
  assign table_valid = cache_beat_q[32*walk_window_row_q[1:0]+31];
  assign table_offset = cache_beat_q[32*walk_window_row_q[1:0]+:SbufAddrWidth];
  assign token_free = tokens_used_q < TokenWidth'(RowTokens);
  // An end of pair waits for every header in flight, so it cannot pass one in the pipeline
  assign eop_slot = token_free && op_count_q == '0;

  always_comb begin
    walk_read_valid = 1'b0;
    walk_read_addr = '0;
    walk_read_kind = ReadTable;
    row_advance = 1'b0;
    op_push_valid = 1'b0;
    if (walk_state_q == WalkRow && walk_row_q != tile_rows_q) begin
      if (!row_in_map) begin
        row_advance = 1'b1;
      end else if (!cache_hit) begin
        walk_read_valid = 1'b1;
        walk_read_addr  = ring_add(item_q.ring_base, BeatIndexWidth'(table_index));
      end else if (!table_valid) begin
        row_advance = 1'b1;
      end else if (token_free) begin
        walk_read_valid = 1'b1;
        walk_read_addr = table_offset;
        walk_read_kind = ReadHeader;
        row_advance = walk_grant;
        op_push_valid = walk_grant;
      end
    end
  end

  always_comb begin
    op_push.row = walk_row_q[TileRowWidth-1:0];
    op_push.kernel_col = walk_job_q.kernel_col;
    op_push.data_addr = ring_add(table_offset, BeatIndexWidth'(1));
    op_push.present = walk_job_q.present;
    op_push.channel = walk_job_q.channel;
  end

  always_comb begin
    eop_push_valid = 1'b0;
    eop_push_mask = '0;
    job_pop = 1'b0;
    if (walk_state_q == WalkStart) begin
      eop_push_mask = walk_job_q.is_null ? '1 : ~walk_job_q.present;
      eop_push_valid = eop_slot && eop_push_mask != '0;
      job_pop = (eop_slot || eop_push_mask == '0) &&
          (walk_job_q.is_null || walk_job_q.present == '0);
    end else if (walk_state_q == WalkEnd) begin
      eop_push_mask = walk_job_q.present;
      eop_push_valid = eop_slot;
      job_pop = eop_slot;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_state_q <= WalkIdle;
      walk_job_q <= '0;
      walk_row_q <= '0;
      walk_y_q <= '0;
      walk_window_row_q <= '0;
      cache_valid_q <= 1'b0;
      cache_index_q <= '0;
    end else if (clear) begin
      walk_state_q <= WalkIdle;
      walk_job_q <= '0;
      walk_row_q <= '0;
      walk_y_q <= '0;
      walk_window_row_q <= '0;
      cache_valid_q <= 1'b0;
      cache_index_q <= '0;
    end else begin
      if (pair_state_q == PairSetup) begin
        cache_valid_q <= 1'b0;
      end
      unique case (walk_state_q)
        WalkIdle: begin
          if (job_count_q != '0) begin
            walk_job_q   <= job;
            walk_state_q <= WalkStart;
          end
        end
        WalkStart: begin
          walk_row_q <= '0;
          walk_y_q <= first_y - $signed({8'b0, cfg.pad}) + $signed({7'b0, walk_job_q.kernel_row});
          walk_window_row_q <= first_y - $signed(
              {8'b0, cfg.pad}
          ) + $signed(
              {7'b0, walk_job_q.kernel_row}
          ) - $signed(
              {3'b0, window_row_first_q}
          );
          if (job_pop) begin
            walk_state_q <= WalkIdle;
          end else if (eop_slot || eop_push_mask == '0) begin
            walk_state_q <= WalkRow;
          end
        end
        WalkRow: begin
          if (walk_row_q == tile_rows_q) begin
            walk_state_q <= WalkEnd;
          end else if (walk_read_valid && walk_read_kind == ReadTable && walk_grant) begin
            cache_index_q <= table_index;
            walk_state_q  <= WalkTable;
          end else if (row_advance) begin
            walk_row_q <= walk_row_q + 1'b1;
            walk_y_q <= walk_y_q + row_step;
            walk_window_row_q <= walk_window_row_q + row_step;
          end
        end
        WalkTable: begin
          if (table_return) begin
            cache_valid_q <= 1'b1;
            walk_state_q  <= WalkRow;
          end
        end
        WalkEnd: begin
          if (job_pop) begin
            walk_state_q <= WalkIdle;
          end
        end
        default: walk_state_q <= WalkIdle;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (table_return) begin
      cache_beat_q <= sbuf_fetch_read_data_i;
    end
  end

  // Row ops wait here for their headers, which return in order
  always_ff @(posedge clk_i) begin
    if (op_push_valid) begin
      ops_q[op_write_ptr_q] <= op_push;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      op_write_ptr_q <= '0;
      op_read_ptr_q <= '0;
      op_count_q <= '0;
      tokens_used_q <= '0;
    end else if (clear) begin
      op_write_ptr_q <= '0;
      op_read_ptr_q <= '0;
      op_count_q <= '0;
      tokens_used_q <= '0;
    end else begin
      if (op_push_valid) begin
        op_write_ptr_q <= (op_write_ptr_q == ($clog2(RowTokens))'(RowTokens - 1)) ? '0 :
            op_write_ptr_q + 1'b1;
      end
      if (header_return) begin
        op_read_ptr_q <= (op_read_ptr_q == ($clog2(RowTokens))'(RowTokens - 1)) ? '0 :
            op_read_ptr_q + 1'b1;
      end
      op_count_q <= op_count_q + TokenWidth'(op_push_valid) - TokenWidth'(header_return);
      tokens_used_q <= tokens_used_q + TokenWidth'(op_push_valid || eop_push_valid) -
          TokenWidth'(token_return);
    end
  end

  //--------------------------------------------------------------------------
  // Header pipeline
  //--------------------------------------------------------------------------

  row_op_t header_op;
  logic [15:0][7:0] counts;

  assign header_op = ops_q[op_read_ptr_q];
  assign counts = sbuf_fetch_read_data_i;

  // Codewords of the channels ahead of each column within its group of four
  logic [NumStreams-1:0][9:0] inner;
  logic [NumStreams-1:0][7:0] own_count;

  always_comb begin
    for (int col = 0; col < NumStreams; col++) begin
      inner[col] = '0;
      for (int lane = 0; lane < 3; lane++) begin
        if (2'(lane) < header_op.channel[col][1:0]) begin
          inner[col] = inner[col] + 10'(counts[4*(col>>1)+lane]);
        end
      end
      own_count[col] = header_op.present[col] ?
          counts[4*(col>>1)+int'(header_op.channel[col][1:0])] : 8'd0;
    end
  end

  // Stage 1: group sums, offsets within the group, own counts
  logic h1_valid_q;
  logic h1_eop_q;
  col_vec_t h1_eop_mask_q;
  logic [TileRowWidth-1:0] h1_row_q;
  logic [KernelWidth-1:0] h1_kernel_col_q;
  sbuf_addr_t h1_data_addr_q;
  logic [2:0][9:0] h1_group_sum_q;
  logic [NumStreams-1:0][9:0] h1_inner_q;
  logic [NumStreams-1:0][7:0] h1_count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      h1_valid_q <= 1'b0;
    end else if (clear) begin
      h1_valid_q <= 1'b0;
    end else begin
      h1_valid_q <= header_return || eop_push_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (header_return || eop_push_valid) begin
      h1_eop_q <= !header_return;
      h1_eop_mask_q <= eop_push_mask;
      h1_row_q <= header_op.row;
      h1_kernel_col_q <= header_op.kernel_col;
      h1_data_addr_q <= header_op.data_addr;
      for (int group = 0; group < 3; group++) begin
        h1_group_sum_q[group] <= 10'(counts[4*group]) + 10'(counts[4*group+1]) +
            10'(counts[4*group+2]) + 10'(counts[4*group+3]);
      end
      h1_inner_q <= inner;
      h1_count_q <= own_count;
    end
  end

  // Stage 2: group bases
  logic h2_valid_q;
  logic h2_eop_q;
  col_vec_t h2_eop_mask_q;
  logic [TileRowWidth-1:0] h2_row_q;
  logic [KernelWidth-1:0] h2_kernel_col_q;
  sbuf_addr_t h2_data_addr_q;
  logic [3:0][11:0] h2_group_base_q;
  logic [NumStreams-1:0][9:0] h2_inner_q;
  logic [NumStreams-1:0][7:0] h2_count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      h2_valid_q <= 1'b0;
    end else if (clear) begin
      h2_valid_q <= 1'b0;
    end else begin
      h2_valid_q <= h1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (h1_valid_q) begin
      h2_eop_q <= h1_eop_q;
      h2_eop_mask_q <= h1_eop_mask_q;
      h2_row_q <= h1_row_q;
      h2_kernel_col_q <= h1_kernel_col_q;
      h2_data_addr_q <= h1_data_addr_q;
      h2_group_base_q[0] <= '0;
      h2_group_base_q[1] <= 12'(h1_group_sum_q[0]);
      h2_group_base_q[2] <= 12'(h1_group_sum_q[0]) + 12'(h1_group_sum_q[1]);
      h2_group_base_q[3] <= 12'(h1_group_sum_q[0]) + 12'(h1_group_sum_q[1]) +
          12'(h1_group_sum_q[2]);
      h2_inner_q <= h1_inner_q;
      h2_count_q <= h1_count_q;
    end
  end

  // Stage 3: codewords ahead of each column's channel
  logic h3_valid_q;
  logic h3_eop_q;
  col_vec_t h3_eop_mask_q;
  logic [TileRowWidth-1:0] h3_row_q;
  logic [KernelWidth-1:0] h3_kernel_col_q;
  sbuf_addr_t h3_data_addr_q;
  logic [NumStreams-1:0][11:0] h3_ahead_q;
  logic [NumStreams-1:0][7:0] h3_count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      h3_valid_q <= 1'b0;
    end else if (clear) begin
      h3_valid_q <= 1'b0;
    end else begin
      h3_valid_q <= h2_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (h2_valid_q) begin
      h3_eop_q <= h2_eop_q;
      h3_eop_mask_q <= h2_eop_mask_q;
      h3_row_q <= h2_row_q;
      h3_kernel_col_q <= h2_kernel_col_q;
      h3_data_addr_q <= h2_data_addr_q;
      for (int col = 0; col < NumStreams; col++) begin
        h3_ahead_q[col] <= h2_group_base_q[col>>1] + 12'(h2_inner_q[col]);
      end
      h3_count_q <= h2_count_q;
    end
  end

  // Stage 4: bit positions
  logic h4_valid_q;
  logic h4_eop_q;
  col_vec_t h4_eop_mask_q;
  logic [TileRowWidth-1:0] h4_row_q;
  logic [KernelWidth-1:0] h4_kernel_col_q;
  sbuf_addr_t h4_data_addr_q;
  logic [NumStreams-1:0][BitWidth-1:0] h4_start_q;
  logic [NumStreams-1:0][10:0] h4_length_q;
  logic [NumStreams-1:0][7:0] h4_count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      h4_valid_q <= 1'b0;
    end else if (clear) begin
      h4_valid_q <= 1'b0;
    end else begin
      h4_valid_q <= h3_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (h3_valid_q) begin
      h4_eop_q <= h3_eop_q;
      h4_eop_mask_q <= h3_eop_mask_q;
      h4_row_q <= h3_row_q;
      h4_kernel_col_q <= h3_kernel_col_q;
      h4_data_addr_q <= h3_data_addr_q;
      for (int col = 0; col < NumStreams; col++) begin
        h4_start_q[col]  <= BitWidth'(h3_ahead_q[col]) * BitWidth'(cfg.in_code_width);
        h4_length_q[col] <= 11'(h3_count_q[col]) * 11'(cfg.in_code_width);
      end
      h4_count_q <= h3_count_q;
    end
  end

  // Stage 5: beats of each column
  logic h5_valid_q;
  logic h5_eop_q;
  col_vec_t h5_eop_mask_q;
  logic [TileRowWidth-1:0] h5_row_q;
  logic [KernelWidth-1:0] h5_kernel_col_q;
  col_vec_t h5_need_q;
  logic [NumStreams-1:0][SbufAddrWidth:0] h5_addr_q;
  logic [NumStreams-1:0][6:0] h5_bit_q;
  logic [NumStreams-1:0][7:0] h5_count_q;
  logic [NumStreams-1:0][3:0] h5_beats_q;
  logic [NumStreams-1:0][BeatIndexWidth-1:0] h5_first_q;
  logic [NumStreams-1:0][BeatIndexWidth-1:0] h5_last_q;
  logic [NumStreams-1:0][11:0] span_end;

  always_comb begin
    for (int col = 0; col < NumStreams; col++) begin
      span_end[col] = 12'(h4_start_q[col][6:0]) + 12'(h4_length_q[col]) + 12'd127;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      h5_valid_q <= 1'b0;
    end else if (clear) begin
      h5_valid_q <= 1'b0;
    end else begin
      h5_valid_q <= h4_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (h4_valid_q) begin
      h5_eop_q <= h4_eop_q;
      h5_eop_mask_q <= h4_eop_mask_q;
      h5_row_q <= h4_row_q;
      h5_kernel_col_q <= h4_kernel_col_q;
      for (int col = 0; col < NumStreams; col++) begin
        h5_need_q[col] <= !h4_eop_q && h4_count_q[col] != '0;
        h5_addr_q[col] <= (SbufAddrWidth + 1)'(h4_data_addr_q) +
            (SbufAddrWidth + 1)'(h4_start_q[col][BitWidth-1:7]);
        h5_bit_q[col] <= h4_start_q[col][6:0];
        h5_beats_q[col] <= span_end[col][10:7];
        h5_first_q[col] <= BeatIndexWidth'(h4_start_q[col][BitWidth-1:7]);
        h5_last_q[col] <= BeatIndexWidth'(h4_start_q[col][BitWidth-1:7]) +
            BeatIndexWidth'(span_end[col][10:7]) - 1'b1;
      end
      h5_count_q <= h4_count_q;
    end
  end

  // Stage 6: ring wrap, then into the row queue
  row_record_t records_q[RowTokens];
  logic [$clog2(RowTokens)-1:0] record_write_ptr_q;
  logic [$clog2(RowTokens)-1:0] record_read_ptr_q;
  logic [TokenWidth-1:0] record_count_q;
  row_record_t record_push;
  row_record_t record;
  logic record_pop;

  always_comb begin
    record_push.end_of_pair = h5_eop_q;
    record_push.eop_mask = h5_eop_mask_q;
    record_push.row = h5_row_q;
    record_push.kernel_col = h5_kernel_col_q;
    record_push.need = h5_need_q;
    record_push.bit_offset = h5_bit_q;
    record_push.count = h5_count_q;
    record_push.beats = h5_beats_q;
    record_push.first = h5_first_q;
    record_push.last = h5_last_q;
    for (int col = 0; col < NumStreams; col++) begin
      record_push.addr[col] = (h5_addr_q[col] >= (SbufAddrWidth + 1)'(SbufBeats)) ?
          SbufAddrWidth'(h5_addr_q[col] - (SbufAddrWidth + 1)'(SbufBeats)) :
          h5_addr_q[col][SbufAddrWidth-1:0];
    end
  end

  always_ff @(posedge clk_i) begin
    if (h5_valid_q) begin
      records_q[record_write_ptr_q] <= record_push;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      record_write_ptr_q <= '0;
      record_read_ptr_q <= '0;
      record_count_q <= '0;
    end else if (clear) begin
      record_write_ptr_q <= '0;
      record_read_ptr_q <= '0;
      record_count_q <= '0;
    end else begin
      if (h5_valid_q) begin
        record_write_ptr_q <= (record_write_ptr_q == ($clog2(RowTokens))'(RowTokens - 1)) ? '0 :
            record_write_ptr_q + 1'b1;
      end
      if (record_pop) begin
        record_read_ptr_q <= (record_read_ptr_q == ($clog2(RowTokens))'(RowTokens - 1)) ? '0 :
            record_read_ptr_q + 1'b1;
      end
      record_count_q <= record_count_q + TokenWidth'(h5_valid_q) - TokenWidth'(record_pop);
    end
  end

  assign record = records_q[record_read_ptr_q];
  assign token_return = record_pop;

  //--------------------------------------------------------------------------
  // Dispatch and broadcast
  //--------------------------------------------------------------------------

  col_vec_t desc_ready;
  col_vec_t private_pending;
  col_vec_t starving;
  logic [NumStreams-1:0][SlotCountWidth-1:0] beat_credit;
  col_vec_t desc_valid;
  col_vec_t desc_private;
  col_vec_t deliver;
  col_vec_t blocked;
  logic room;
  logic escape;
  logic [$clog2(EscapeWait+1)-1:0] escape_count_q;
  logic record_head;

  logic cast_active_q;
  logic [BeatIndexWidth-1:0] cast_beat_q;
  logic [BeatIndexWidth-1:0] cast_last_q;
  sbuf_addr_t cast_addr_q;
  col_vec_t cast_deliver_q;
  logic [NumStreams-1:0][BeatIndexWidth-1:0] cast_first_q;
  logic [NumStreams-1:0][BeatIndexWidth-1:0] cast_end_q;
  logic [BeatIndexWidth-1:0] start_beat;
  logic [BeatIndexWidth-1:0] end_beat;
  sbuf_addr_t start_addr;

  logic cast_step;
  logic cast_finish;

  assign cast_step   = cast_active_q && (!broadcast_valid || broadcast_grant);
  assign cast_finish = cast_step && cast_beat_q == cast_last_q;
  assign record_head = record_count_q != '0 && !cast_active_q;

  always_comb begin
    for (int col = 0; col < NumStreams; col++) begin
      deliver[col] = record.need[col] && !private_pending[col] &&
          record.beats[col] <= 4'(BeatSlots) &&
          SlotCountWidth'(record.beats[col]) <= beat_credit[col];
      blocked[col] = record.need[col] && !private_pending[col] &&
          record.beats[col] <= 4'(BeatSlots) && !deliver[col];
    end
    room = &(~(record.end_of_pair ? record.eop_mask : record.need) | desc_ready);
  end

  // A row waits for room in every decoder that takes it by broadcast. When some stream has
  // run dry meanwhile, the full decoders get the row as private so the launch can go on.
  assign escape = escape_count_q == ($clog2(EscapeWait + 1))'(EscapeWait);
  assign record_pop = record_head && room && (record.end_of_pair || blocked == '0 || escape);

  always_comb begin
    desc_valid   = '0;
    desc_private = '0;
    if (record_pop) begin
      desc_valid   = record.end_of_pair ? record.eop_mask : record.need;
      desc_private = record.end_of_pair ? '0 : (record.need & ~deliver);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      escape_count_q <= '0;
    end else if (clear) begin
      escape_count_q <= '0;
    end else if (record_head && room && !record.end_of_pair && blocked != '0 &&
                 starving != '0) begin
      if (!escape) begin
        escape_count_q <= escape_count_q + 1'b1;
      end
    end else begin
      escape_count_q <= '0;
    end
  end

  // Span of the delivered columns. Channels ascend with the column index in a legal block,
  // but we take the true minimum and maximum so a block with idx0 > idx1 cannot hang a stream.
  always_comb begin
    start_beat = '1;
    end_beat   = '0;
    start_addr = '0;
    for (int col = 0; col < NumStreams; col++) begin
      if (deliver[col] && record.first[col] <= start_beat) begin
        start_beat = record.first[col];
        start_addr = record.addr[col];
      end
      if (deliver[col] && record.last[col] > end_beat) begin
        end_beat = record.last[col];
      end
    end
  end

  always_comb begin
    for (int col = 0; col < NumStreams; col++) begin
      broadcast_mask[col] = cast_deliver_q[col] && cast_first_q[col] <= cast_beat_q &&
          cast_beat_q <= cast_end_q[col];
    end
    broadcast_valid = cast_active_q && broadcast_mask != '0;
    broadcast_addr  = cast_addr_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cast_active_q <= 1'b0;
      cast_beat_q <= '0;
      cast_last_q <= '0;
      cast_addr_q <= '0;
      cast_deliver_q <= '0;
    end else if (clear) begin
      cast_active_q <= 1'b0;
      cast_beat_q <= '0;
      cast_last_q <= '0;
      cast_addr_q <= '0;
      cast_deliver_q <= '0;
    end else begin
      if (cast_step) begin
        cast_active_q <= !cast_finish;
        cast_beat_q   <= cast_beat_q + 1'b1;
        cast_addr_q   <= ring_add(cast_addr_q, BeatIndexWidth'(1));
      end
      if (record_pop && !record.end_of_pair && deliver != '0) begin
        cast_active_q <= 1'b1;
        cast_beat_q <= start_beat;
        cast_last_q <= end_beat;
        cast_addr_q <= start_addr;
        cast_deliver_q <= deliver;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (record_pop && !record.end_of_pair) begin
      cast_first_q <= record.first;
      cast_end_q   <= record.last;
    end
  end

  //--------------------------------------------------------------------------
  // Gap decoders
  //--------------------------------------------------------------------------

  col_vec_t decoder_error;

  for (genvar col = 0; col < NumStreams; col++) begin : g_decoder
    esn_gap_decoder #(
        .QueueDepth(QueueDepth),
        .BeatSlots (BeatSlots),
        .OutDepth  (OutDepth)
    ) u_gap_decoder (
        .clk_i             (clk_i),
        .rst_ni            (rst_ni),
        .clear_i           (clear),
        .code_width_i      (cfg.in_code_width),
        .in_width_i        (cfg.in_width),
        .out_width_i       (cfg.out_width),
        .pad_i             (cfg.pad),
        .stride2_i         (cfg.stride2),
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
        .read_grant_i      (private_grant[col]),
        .beat_valid_i      (data_return && return2_mask_q[col]),
        .beat_i            (sbuf_fetch_read_data_i),
        .head_o            (fetch_launch_head_o[col]),
        .head_valid_o      (fetch_launch_head_valid_o[col]),
        .pop_i             (launch_fetch_pop_i[col]),
        .error_o           (decoder_error[col])
    );
  end

  //--------------------------------------------------------------------------
  // Item acknowledge and status
  //--------------------------------------------------------------------------

  // Every read of the window has returned and no decoder still owes a private row
  assign ack_ready = job_count_q == '0 && walk_state_q == WalkIdle && op_count_q == '0 &&
      !h1_valid_q && !h2_valid_q && !h3_valid_q && !h4_valid_q && !h5_valid_q &&
      record_count_q == '0 && !cast_active_q && private_pending == '0 && !request_valid_q &&
      !return1_valid_q && !return2_valid_q;

  logic stream_error_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stream_error_q <= 1'b0;
    end else if (clear) begin
      stream_error_q <= 1'b0;
    end else begin
      stream_error_q <= decoder_error != '0;
    end
  end

  assign fetch_regs_stream_error_o = stream_error_q;
  assign fetch_regs_busy_o = tag_count_q != '0 || pair_state_q == PairRead ||
      (pair_state_q == PairWait && pp_q < cfg.kernel_positions);

endmodule
