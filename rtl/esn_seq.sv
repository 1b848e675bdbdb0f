// Layer sequencer. It walks the descriptor chain, reads and checks each
// descriptor and hands the decoded layer to the tiler and the issuer. Once a
// layer is fully issued, the next descriptor is read and checked and the
// tiler reads its row pointer tables while the current layer drains; the
// issuer and the compute units move to the next layer only after the current
// one has completed. Errors and aborts end in a flush of the DMA and a
// one-cycle clear of all control state before they are reported.
module esn_seq
  import esn_pkg::*;
#(
    parameter bit ClassStream = 1'b0
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    // Registers
    input  logic                           regs_seq_start_i,
    input  logic                           regs_seq_abort_i,
    input  addr_t                          regs_seq_chain_base_i,
    output logic                           seq_regs_busy_o,
    output logic                           seq_regs_flushing_o,
    output logic                           seq_regs_done_o,
    output logic                           seq_regs_error_o,
    output err_code_e                      seq_regs_error_code_o,
    output addr_t                          seq_regs_error_addr_o,
    output logic                           seq_regs_layer_done_o,
    // Binner: set release and the class-count frame that ends a chain
    output logic                           seq_bin_first_layer_done_o,
    output logic                           seq_bin_class_start_o,
    output addr_t                          seq_bin_class_base_o,
    output logic        [ChannelWidth-1:0] seq_bin_class_channels_o,
    input  logic                           bin_seq_class_done_i,
    // Flush and clear
    output logic                           seq_dma_flush_o,
    input  logic                           dma_seq_idle_i,
    input  logic                           dma_seq_writes_pending_i,
    input  logic                           dma_seq_error_i,
    input  logic                           dma_seq_error_write_i,
    input  addr_t                          dma_seq_error_addr_i,
    output logic        [             1:0] seq_dma_read_held_o,
    input  logic                           dma_seq_held_error_i,
    input  addr_t                          dma_seq_held_error_addr_i,
    output logic                           seq_all_clear_o,
    // Layer configuration
    output layer_cfg_t                     seq_all_cfg_o,
    output logic                           seq_all_cfg_load_o,
    // DMA read clients (RdDescriptor, RdRowptr)
    output logic        [             1:0] seq_dma_read_req_valid_o,
    input  logic        [             1:0] dma_seq_read_req_ready_i,
    output dma_req_t    [             1:0] seq_dma_read_req_o,
    input  logic        [             1:0] dma_seq_read_valid_i,
    input  logic                           dma_seq_read_last_i,
    input  beat_t                          dma_seq_read_data_i,
    // Tile masks
    output logic                           seq_mbuf_load_valid_o,
    input  logic                           mbuf_seq_load_ready_i,
    output mbuf_load_t                     seq_mbuf_load_o,
    input  logic                           mbuf_seq_load_done_i,
    // Window loads
    output logic                           seq_sbuf_load_valid_o,
    input  logic                           sbuf_seq_load_ready_i,
    output sbuf_load_t                     seq_sbuf_load_o,
    input  logic                           sbuf_seq_idle_i,
    // Weight loads, one command stream per group
    output logic        [   NumGroups-1:0] seq_wfetch_cmd_valid_o,
    input  logic        [   NumGroups-1:0] wfetch_seq_cmd_ready_i,
    output weight_cmd_t                    seq_wfetch_cmd_o,
    input  logic        [   NumGroups-1:0] wfetch_seq_idle_i,
    // Context allocation
    output logic                           seq_sched_alloc_valid_o,
    input  logic                           sched_seq_alloc_ready_i,
    output ctx_job_t                       seq_sched_alloc_job_o,
    input  ctx_slot_t                      sched_seq_alloc_slot_i,
    input  logic        [NumTileSlots-1:0] sched_seq_tile_busy_i,
    input  logic                           sched_seq_idle_i,
    input  logic        [   NumGroups-1:0] group_seq_idle_i
);

  localparam int unsigned DescWords = 18;
  localparam int unsigned WordsPerBeat = BeatWidth / 32;
  localparam int unsigned DescKeptBeats = (DescWords + WordsPerBeat - 1) / WordsPerBeat;
  localparam int unsigned FirstAddrWord = 4;
  localparam int unsigned NextWord = 17;
  localparam int unsigned SpanWidth = SizeWidth + 2;
  localparam int unsigned DescClient = int'(RdDescriptor);
  localparam int unsigned RowptrClient = int'(RdRowptr);

  typedef enum logic [3:0] {
    SeqIdle,
    SeqDescReq,
    SeqDescData,
    SeqCheckRange,
    SeqCheckShape,
    SeqCheckDone,
    SeqRun,
    SeqFlush,
    SeqClear,
    SeqSettle,
    SeqReport,
    SeqClass,
    SeqReady
  } seq_state_e;

  seq_state_e state_q, state_d;

  logic busy_q;
  logic flushing_q;
  logic flush_armed_q;
  logic desc_req_held_q;
  addr_t desc_addr_q;
  logic [DescKeptBeats*WordsPerBeat-1:0][31:0] desc_q;
  logic [2:0] desc_beat_q;
  layer_cfg_t cfg_q;
  layer_cfg_t cur_cfg_q;
  logic layer_active_q;
  logic cfg_load_q;
  logic pend_valid_q;
  logic pend_flush_q;
  err_code_e pend_code_q;
  addr_t pend_addr_q;
  logic range_err_q;
  logic align_err_q;
  logic shape_err_q;
  err_code_e err_code_q;
  addr_t err_addr_q;
  logic quiet_q;
  logic first_layer_q;
  logic class_seen_q;
  addr_t class_base_q;
  logic [ChannelWidth-1:0] class_channels_q;

  logic late_error_q;
  logic late_error_write_q;
  addr_t late_error_addr_q;
  logic axi_error;
  logic axi_error_write;
  addr_t axi_error_addr;

  logic desc_req_fire;
  logic desc_beat_fire;
  logic in_layer;
  logic next_tables;
  logic held_now;
  logic held_late;
  logic table_error_next;
  logic table_error_now;
  logic desc_fail_next;
  logic new_pend;
  logic new_pend_flush;
  err_code_e new_pend_code;
  addr_t new_pend_addr;
  logic pend_now;
  logic pend_flush_now;
  err_code_e pend_code_now;
  addr_t pend_addr_now;
  logic pend_act;
  logic stop_now;
  logic cur_load;
  logic tile_hold;
  logic flush_start;
  logic idle_error;
  err_code_e flush_code;
  addr_t flush_addr;
  logic desc_fail;
  err_code_e desc_code;
  logic quiet_now;
  logic layer_end;
  logic chain_end;
  logic class_start;
  logic class_end;

  logic seq_tiler_start;
  logic seq_issuer_start;
  logic tiler_seq_issued;
  logic tiler_seq_table_error;
  logic tiler_issuer_tile_valid;
  logic issuer_tiler_tile_ready;
  logic tile_valid_gated;
  logic tile_ready_gated;
  mbuf_load_t tiler_issuer_tile;
  logic [PassWidth-1:0] tiler_issuer_pass;
  logic tiler_issuer_first_tile;
  logic tiler_issuer_last_tile;
  logic tiler_issuer_last_pass;
  logic [CoordWidth-1:0] tiler_issuer_window_row_first;
  logic [WindowRowWidth-1:0] tiler_issuer_window_rows;
  logic tiler_issuer_tables_sent;

  // Descriptor fields as written
  logic [31:0] word0, word1, word2, word3;
  logic [3:0] raw_kernel;
  logic [1:0] raw_stride;
  logic [2:0] raw_pad;
  logic range_bad;
  logic align_bad;
  logic [SpanWidth-1:0] height_span;
  logic [SpanWidth-1:0] width_span;
  logic [SpanWidth-1:0] out_height_wide;
  logic [SpanWidth-1:0] out_width_wide;
  logic [KernelPosWidth-1:0] kernel_positions;
  logic [11:0] resident_pairs;
  logic [11:0] in_packet_bits;
  logic [11:0] out_packet_bits;

  assign word0 = desc_q[0];
  assign word1 = desc_q[1];
  assign word2 = desc_q[2];
  assign word3 = desc_q[3];
  assign raw_kernel = word1[13:10];
  assign raw_stride = word1[15:14];
  assign raw_pad = word1[18:16];

  // Range checks
  always_comb begin
    range_bad = 1'b0;
    if ((word0[7:0] == '0) || (word0[7:0] > 8'(MaxMapSize))) range_bad = 1'b1;
    if ((word0[15:8] == '0) || (word0[15:8] > 8'(MaxMapSize))) range_bad = 1'b1;
    if ((word0[25:16] == '0) || (word0[25:16] > 10'd512)) range_bad = 1'b1;
    if ((word1[9:0] == '0) || (word1[9:0] > 10'd512)) range_bad = 1'b1;
    if (!raw_kernel[0] || (raw_kernel > 4'd7)) range_bad = 1'b1;
    if ((raw_stride != 2'd1) && (raw_stride != 2'd2)) range_bad = 1'b1;
    if (raw_pad > 3'(raw_kernel[2:1])) range_bad = 1'b1;
    if ((word1[24:19] == '0) || (word1[24:19] > 6'd32)) range_bad = 1'b1;
    if ((word2[3:0] < 4'(MinCodeWidth)) || (word2[3:0] > 4'(MaxCodeWidth))) range_bad = 1'b1;
    if ((word2[7:4] < 4'(MinCodeWidth)) || (word2[7:4] > 4'(MaxCodeWidth))) range_bad = 1'b1;
    if ((word2[31:16] == '0) || word2[31]) range_bad = 1'b1;
  end

  // Alignment of every address and stride, next only when it is followed
  always_comb begin
    align_bad = 1'b0;
    for (int w = FirstAddrWord; w < NextWord; w++) begin
      if (desc_q[w][3:0] != '0) align_bad = 1'b1;
    end
    if (!word3[3] && (desc_q[NextWord][3:0] != '0)) align_bad = 1'b1;
  end

  // Derived sizes
  assign height_span = SpanWidth'(cfg_q.in_height) + SpanWidth'({cfg_q.pad, 1'b0})
      - SpanWidth'(cfg_q.kernel);
  assign width_span = SpanWidth'(cfg_q.in_width) + SpanWidth'({cfg_q.pad, 1'b0})
      - SpanWidth'(cfg_q.kernel);
  assign out_height_wide = (height_span >> cfg_q.stride2) + 1'b1;
  assign out_width_wide = (width_span >> cfg_q.stride2) + 1'b1;
  assign in_packet_bits = 12'(cfg_q.in_width) * 12'(cfg_q.in_code_width) + 12'd7;
  assign out_packet_bits = 12'(cfg_q.out_width) * 12'(cfg_q.out_code_width) + 12'd7;
  assign resident_pairs = 12'(cfg_q.in_blocks) * 12'(cfg_q.kernel_positions);

  always_comb begin
    unique case (cfg_q.kernel)
      3'd1: kernel_positions = KernelPosWidth'(1);
      3'd3: kernel_positions = KernelPosWidth'(9);
      3'd5: kernel_positions = KernelPosWidth'(25);
      default: kernel_positions = KernelPosWidth'(49);
    endcase
  end

  // The DMA reports only its first error response until the clear. One that comes in the
  // report cycle, or after a flush's clear, belongs to no chain, so we keep it and flush for it
  // from idle in the next cycle. Dropping it would leave the DMA's latch set and hide every
  // later error.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      late_error_q <= 1'b0;
      late_error_write_q <= 1'b0;
      late_error_addr_q <= '0;
    end else if (state_q == SeqIdle) begin
      late_error_q <= 1'b0;
    end else if (dma_seq_error_i && ((state_q == SeqSettle) || (state_q == SeqReport))) begin
      late_error_q <= 1'b1;
      late_error_write_q <= dma_seq_error_write_i;
      late_error_addr_q <= dma_seq_error_addr_i;
    end
  end

  assign axi_error = dma_seq_error_i || late_error_q;
  assign axi_error_write = late_error_q ? late_error_write_q : dma_seq_error_write_i;
  assign axi_error_addr = late_error_q ? late_error_addr_q : dma_seq_error_addr_i;

  // Errors of the current layer
  assign in_layer = busy_q && !flushing_q && (state_q != SeqReport);
  // The binner writes while no chain runs, so an error response can also arrive when idle
  assign idle_error = (state_q == SeqIdle) && axi_error;

  // Reads of the next layer while the current one runs: its descriptor, then its tables
  assign next_tables = layer_active_q && (state_q == SeqReady);
  assign seq_dma_read_held_o[DescClient] = layer_active_q && (state_q == SeqDescData);
  assign seq_dma_read_held_o[RowptrClient] = next_tables;

  // A held read error reaches us a cycle after its beat. If the current layer has ended in
  // between, the next layer has started (or its own stop is under way), so the error acts at once.
  assign held_now = dma_seq_held_error_i && layer_active_q && !cfg_load_q;
  assign held_late = dma_seq_held_error_i && !held_now;
  assign table_error_next = next_tables && tiler_seq_table_error;
  assign table_error_now = tiler_seq_table_error && !next_tables;
  assign desc_fail_next = (state_q == SeqCheckDone) && desc_fail && layer_active_q;

  assign stop_now = (in_layer && (axi_error || held_late || table_error_now
      || regs_seq_abort_i)) || idle_error;

  // Errors of the next layer, held until the current layer has completed; the first one wins
  assign new_pend = held_now || table_error_next || desc_fail_next;
  always_comb begin
    new_pend_flush = 1'b1;
    new_pend_code = ErrAxiRead;
    new_pend_addr = dma_seq_held_error_addr_i;
    if (!held_now && table_error_next) begin
      new_pend_code = ErrMaskTable;
      new_pend_addr = desc_addr_q;
    end else if (!held_now) begin
      new_pend_flush = 1'b0;
      new_pend_code = desc_code;
      new_pend_addr = desc_addr_q;
    end
  end

  assign pend_now = pend_valid_q || new_pend;
  assign pend_flush_now = pend_valid_q ? pend_flush_q : new_pend_flush;
  assign pend_code_now = pend_valid_q ? pend_code_q : new_pend_code;
  assign pend_addr_now = pend_valid_q ? pend_addr_q : new_pend_addr;
  assign pend_act = layer_end && pend_now;
  assign flush_start = stop_now || (pend_act && pend_flush_now);

  always_comb begin
    if (axi_error) begin
      flush_code = axi_error_write ? ErrAxiWrite : ErrAxiRead;
      flush_addr = axi_error_addr;
    end else if (held_late) begin
      flush_code = ErrAxiRead;
      flush_addr = dma_seq_held_error_addr_i;
    end else if (table_error_now) begin
      flush_code = ErrMaskTable;
      flush_addr = desc_addr_q;
    end else if (regs_seq_abort_i) begin
      flush_code = ErrAborted;
      flush_addr = '0;
    end else begin
      flush_code = pend_code_now;
      flush_addr = pend_addr_now;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pend_valid_q <= 1'b0;
      pend_flush_q <= 1'b0;
      pend_code_q <= ErrNone;
      pend_addr_q <= '0;
    end else if (seq_all_clear_o || stop_now || layer_end || (state_q == SeqIdle)) begin
      pend_valid_q <= 1'b0;
      pend_flush_q <= 1'b0;
      pend_code_q <= ErrNone;
      pend_addr_q <= '0;
    end else if (new_pend && !pend_valid_q) begin
      pend_valid_q <= 1'b1;
      pend_flush_q <= new_pend_flush;
      pend_code_q <= new_pend_code;
      pend_addr_q <= new_pend_addr;
    end
  end

  assign desc_fail = range_err_q || shape_err_q || align_err_q;
  always_comb begin
    if (range_err_q) begin
      desc_code = ErrDescRange;
    end else if (shape_err_q) begin
      desc_code = ErrDescShape;
    end else begin
      desc_code = ErrDescAlign;
    end
  end

  // Layer end after two quiet cycles in a row
  assign quiet_now = tiler_seq_issued
      && sched_seq_idle_i
      && (group_seq_idle_i == '1)
      && sbuf_seq_idle_i
      && (wfetch_seq_idle_i == '1)
      && !dma_seq_writes_pending_i;
  assign layer_end = layer_active_q && in_layer && !stop_now && quiet_q && quiet_now;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      quiet_q <= 1'b0;
    end else begin
      quiet_q <= layer_active_q && in_layer && quiet_now && !layer_end && !cur_load;
    end
  end

  // Layer boundary: the checked next layer becomes the current one once the current layer has
  // completed, or at once when no layer runs
  assign cur_load = (state_q == SeqReady) && !stop_now && !pend_now
      && (!layer_active_q || layer_end);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      layer_active_q <= 1'b0;
    end else if (seq_all_clear_o || flush_start) begin
      layer_active_q <= 1'b0;
    end else if (cur_load) begin
      layer_active_q <= 1'b1;
    end else if (layer_end) begin
      layer_active_q <= 1'b0;
    end
  end

  // Chain end, held for the class-count frame in esn_sensor
  assign class_start = ClassStream && layer_end && cur_cfg_q.last
      && (class_seen_q || cur_cfg_q.classifier);
  assign class_end = (state_q == SeqClass) && bin_seq_class_done_i && !flush_start;
  assign chain_end = (layer_end && cur_cfg_q.last && !class_start) || class_end;

  // The class frame reports the last classifier layer of the chain
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_layer_q <= 1'b0;
      class_seen_q <= 1'b0;
      class_base_q <= '0;
      class_channels_q <= '0;
    end else if ((state_q == SeqIdle) && regs_seq_start_i) begin
      first_layer_q <= 1'b1;
      class_seen_q  <= 1'b0;
    end else begin
      if (layer_end) begin
        first_layer_q <= 1'b0;
      end
      if (layer_end && cur_cfg_q.classifier) begin
        class_seen_q <= 1'b1;
        class_base_q <= cur_cfg_q.count_base;
        class_channels_q <= cur_cfg_q.out_channels;
      end
    end
  end

  assign seq_bin_first_layer_done_o = layer_end && first_layer_q;
  assign seq_bin_class_start_o = class_start;
  assign seq_bin_class_base_o = cur_cfg_q.classifier ? cur_cfg_q.count_base : class_base_q;
  assign seq_bin_class_channels_o = cur_cfg_q.classifier ? cur_cfg_q.out_channels
      : class_channels_q;

  // Descriptor read
  assign desc_req_fire = seq_dma_read_req_valid_o[DescClient] && dma_seq_read_req_ready_i[DescClient];
  assign desc_beat_fire = (state_q == SeqDescData) && dma_seq_read_valid_i[DescClient];

  // A flush can meet the request while the directory prefetch holds the client. The request then
  // stays up through the flush, as every offer does, and the clear drops it.
  assign seq_dma_read_req_valid_o[DescClient] = (state_q == SeqDescReq) || desc_req_held_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      desc_req_held_q <= 1'b0;
    end else if (seq_all_clear_o || desc_req_fire) begin
      desc_req_held_q <= 1'b0;
    end else if (flush_start && (state_q == SeqDescReq) && !desc_req_fire) begin
      desc_req_held_q <= 1'b1;
    end
  end
  assign seq_dma_read_req_o[DescClient].addr = desc_addr_q;
  assign seq_dma_read_req_o[DescClient].beats = DmaLenWidth'(DescriptorBeats);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      desc_beat_q <= '0;
    end else if (state_q != SeqDescData) begin
      desc_beat_q <= '0;
    end else if (desc_beat_fire) begin
      desc_beat_q <= desc_beat_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (desc_beat_fire) begin
      for (int b = 0; b < DescKeptBeats; b++) begin
        if (desc_beat_q == 3'(b)) begin
          desc_q[b*WordsPerBeat+:WordsPerBeat] <= dma_seq_read_data_i;
        end
      end
    end
  end

  // Control state
  always_comb begin
    state_d = state_q;
    unique case (state_q)
      SeqIdle: begin
        if (regs_seq_start_i) begin
          state_d = SeqDescReq;
        end
      end
      SeqDescReq: begin
        if (desc_req_fire) begin
          state_d = SeqDescData;
        end
      end
      SeqDescData: begin
        if (desc_beat_fire && dma_seq_read_last_i) begin
          state_d = SeqCheckRange;
        end
      end
      SeqCheckRange: state_d = SeqCheckShape;
      SeqCheckShape: state_d = SeqCheckDone;
      SeqCheckDone: state_d = (desc_fail && !layer_active_q) ? SeqReport : SeqReady;
      SeqReady: begin
        if (cur_load) begin
          state_d = SeqRun;
        end
      end
      // The next descriptor is read as soon as the current layer has issued all of its work
      SeqRun: begin
        if (class_start) begin
          state_d = SeqClass;
        end else if (layer_end) begin
          state_d = cur_cfg_q.last ? SeqIdle : SeqDescReq;
        end else if (tiler_seq_issued && !cur_cfg_q.last) begin
          state_d = SeqDescReq;
        end
      end
      SeqClass: begin
        if (bin_seq_class_done_i) begin
          state_d = SeqIdle;
        end
      end
      SeqFlush: begin
        if (flush_armed_q && dma_seq_idle_i) begin
          state_d = SeqClear;
        end
      end
      SeqClear: state_d = SeqSettle;
      SeqSettle: state_d = SeqReport;
      SeqReport: state_d = SeqIdle;
      default: state_d = SeqIdle;
    endcase
    if (flush_start) begin
      state_d = SeqFlush;
    end else if (pend_act) begin
      state_d = SeqReport;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= SeqIdle;
      busy_q <= 1'b0;
      flushing_q <= 1'b0;
      flush_armed_q <= 1'b0;
      desc_addr_q <= '0;
      err_code_q <= ErrNone;
      err_addr_q <= '0;
    end else begin
      state_q <= state_d;
      flush_armed_q <= (state_q == SeqFlush);

      if ((state_q == SeqIdle) && regs_seq_start_i) begin
        busy_q <= 1'b1;
        desc_addr_q <= regs_seq_chain_base_i;
      end

      if ((state_q == SeqRun) && (state_d == SeqDescReq)) begin
        desc_addr_q <= cur_cfg_q.next;
      end

      if ((state_q == SeqCheckDone) && desc_fail && !layer_active_q) begin
        err_code_q <= desc_code;
        err_addr_q <= desc_addr_q;
      end

      if (pend_act && !flush_start) begin
        err_code_q <= pend_code_now;
        err_addr_q <= pend_addr_now;
      end

      if (flush_start) begin
        busy_q <= 1'b1;
        flushing_q <= 1'b1;
        err_code_q <= flush_code;
        err_addr_q <= flush_addr;
      end

      if (chain_end || (state_q == SeqReport)) begin
        busy_q <= 1'b0;
        flushing_q <= 1'b0;
        desc_addr_q <= '0;
        err_code_q <= ErrNone;
        err_addr_q <= '0;
      end
    end
  end

  // Decoded layer, built over the three check cycles
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfg_q <= '0;
      range_err_q <= 1'b0;
      align_err_q <= 1'b0;
      shape_err_q <= 1'b0;
    end else if (seq_all_clear_o) begin
      cfg_q <= '0;
      range_err_q <= 1'b0;
      align_err_q <= 1'b0;
      shape_err_q <= 1'b0;
    end else begin
      unique case (state_q)
        SeqCheckRange: begin
          range_err_q <= range_bad;
          align_err_q <= align_bad;
          shape_err_q <= 1'b0;
          cfg_q <= '0;
          cfg_q.in_height <= word0[7:0];
          cfg_q.in_width <= word0[15:8];
          cfg_q.in_channels <= word0[25:16];
          cfg_q.out_channels <= word1[9:0];
          cfg_q.kernel <= raw_kernel[KernelWidth-1:0];
          cfg_q.stride2 <= (raw_stride == 2'd2);
          cfg_q.pad <= raw_pad[PadWidth-1:0];
          cfg_q.timesteps <= word1[24:19];
          cfg_q.in_code_width <= word2[3:0];
          cfg_q.out_code_width <= word2[7:4];
          cfg_q.leak <= word2[15:8];
          cfg_q.threshold <= word2[31:16];
          cfg_q.reset_subtract <= word3[0];
          cfg_q.write_membranes <= word3[1];
          cfg_q.classifier <= word3[2];
          cfg_q.last <= word3[3];
          cfg_q.in_base <= desc_q[4];
          cfg_q.in_t_stride <= desc_q[5];
          cfg_q.in_ib_stride <= desc_q[6];
          cfg_q.out_base <= desc_q[7];
          cfg_q.out_t_stride <= desc_q[8];
          cfg_q.out_ob_stride <= desc_q[9];
          cfg_q.weight_base <= desc_q[10];
          cfg_q.mask_base <= desc_q[11];
          cfg_q.mask_ob_stride <= desc_q[12];
          cfg_q.rowptr_base <= desc_q[13];
          cfg_q.membrane_base <= desc_q[14];
          cfg_q.membrane_ob_stride <= desc_q[15];
          cfg_q.count_base <= desc_q[16];
          cfg_q.next <= desc_q[17];
        end
        SeqCheckShape: begin
          shape_err_q <= height_span[SpanWidth-1] || width_span[SpanWidth-1]
              || (out_height_wide > SpanWidth'(MaxMapSize))
              || (out_width_wide > SpanWidth'(MaxMapSize));
          cfg_q.out_height <= out_height_wide[SizeWidth-1:0];
          cfg_q.out_width <= out_width_wide[SizeWidth-1:0];
          cfg_q.in_blocks <= (BlockWidth + 1)'((cfg_q.in_channels + 10'd15) >> 4);
          cfg_q.out_blocks <= (BlockWidth + 1)'((cfg_q.out_channels + 10'd15) >> 4);
          cfg_q.kernel_positions <= kernel_positions;
          cfg_q.in_packet_max <= PacketLenWidth'((in_packet_bits >> 3) + 1'b1);
        end
        SeqCheckDone: begin
          cfg_q.out_packet_max   <= PacketLenWidth'((out_packet_bits >> 3) + 1'b1);
          cfg_q.weights_resident <= (resident_pairs <= 12'(ResidentMaxPairs));
        end
        default: ;
      endcase
    end
  end

  // The tiler starts on the next layer at once and the issuer only at the layer boundary
  assign seq_tiler_start = (state_q == SeqCheckDone) && !desc_fail && !pend_now && !stop_now;
  assign seq_issuer_start = cur_load;

  // Current configuration for the compute units, loaded at the layer boundary
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cur_cfg_q <= '0;
    end else if (seq_all_clear_o) begin
      cur_cfg_q <= '0;
    end else if (cur_load) begin
      cur_cfg_q <= cfg_q;
    end
  end

  assign seq_all_cfg_o = cur_cfg_q;

  // Settings strobe, in the first cycle in which the current configuration holds the new layer
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfg_load_q <= 1'b0;
    end else if (seq_all_clear_o) begin
      cfg_load_q <= 1'b0;
    end else begin
      cfg_load_q <= cur_load;
    end
  end

  assign seq_all_cfg_load_o = cfg_load_q;

  // A tile cut early waits at the tiler until the issuer has taken the new configuration. The
  // issuer flags a resident layer's first-pass weights two cycles after its start and must not
  // take a tile before that, so the handshake is held in the start cycle and the one after.
  assign tile_hold = cur_load || cfg_load_q;
  assign tile_valid_gated = tiler_issuer_tile_valid && !tile_hold;
  assign tile_ready_gated = issuer_tiler_tile_ready && !tile_hold;

  // Outputs to the registers and the flush
  assign seq_regs_busy_o = busy_q;
  assign seq_regs_flushing_o = flushing_q;
  assign seq_regs_layer_done_o = layer_end;
  assign seq_regs_done_o = chain_end;
  assign seq_regs_error_o = (state_q == SeqReport);
  assign seq_regs_error_code_o = err_code_q;
  assign seq_regs_error_addr_o = err_addr_q;

  // The flush gates every read return of the DMA, which writes the M-Buffer's beat RAM and
  // steps its ring counters, and the clear reaches every unit of the core and the groups. Both
  // therefore leave flops of their own, loaded from the next state, rather than decodes of the
  // state. They still match the cycles in SeqFlush and SeqClear.
  logic flush_q;
  logic clear_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flush_q <= 1'b0;
      clear_q <= 1'b0;
    end else begin
      flush_q <= (state_d == SeqFlush);
      clear_q <= (state_d == SeqClear);
    end
  end

  assign seq_dma_flush_o = flush_q;
  assign seq_all_clear_o = clear_q;

  esn_tiler u_tiler (
      .clk_i                          (clk_i),
      .rst_ni                         (rst_ni),
      .seq_tiler_clear_i              (seq_all_clear_o),
      .seq_tiler_cfg_i                (cfg_q),
      .seq_tiler_start_i              (seq_tiler_start),
      .tiler_seq_table_error_o        (tiler_seq_table_error),
      .tiler_dma_read_req_valid_o     (seq_dma_read_req_valid_o[RowptrClient]),
      .dma_tiler_read_req_ready_i     (dma_seq_read_req_ready_i[RowptrClient]),
      .tiler_dma_read_req_o           (seq_dma_read_req_o[RowptrClient]),
      .dma_tiler_read_valid_i         (dma_seq_read_valid_i[RowptrClient]),
      .dma_tiler_read_last_i          (dma_seq_read_last_i),
      .dma_tiler_read_data_i          (dma_seq_read_data_i),
      .tiler_issuer_tile_valid_o      (tiler_issuer_tile_valid),
      .issuer_tiler_tile_ready_i      (tile_ready_gated),
      .tiler_issuer_tile_o            (tiler_issuer_tile),
      .tiler_issuer_pass_o            (tiler_issuer_pass),
      .tiler_issuer_first_tile_o      (tiler_issuer_first_tile),
      .tiler_issuer_last_tile_o       (tiler_issuer_last_tile),
      .tiler_issuer_last_pass_o       (tiler_issuer_last_pass),
      .tiler_issuer_window_row_first_o(tiler_issuer_window_row_first),
      .tiler_issuer_window_rows_o     (tiler_issuer_window_rows),
      .tiler_issuer_tables_sent_o     (tiler_issuer_tables_sent)
  );

  esn_tile_issuer u_issuer (
      .clk_i                          (clk_i),
      .rst_ni                         (rst_ni),
      .seq_issuer_clear_i             (seq_all_clear_o),
      .seq_issuer_cfg_i               (cfg_q),
      .seq_issuer_start_i             (seq_issuer_start),
      .issuer_seq_issued_o            (tiler_seq_issued),
      .tiler_issuer_tile_valid_i      (tile_valid_gated),
      .issuer_tiler_tile_ready_o      (issuer_tiler_tile_ready),
      .tiler_issuer_tile_i            (tiler_issuer_tile),
      .tiler_issuer_pass_i            (tiler_issuer_pass),
      .tiler_issuer_first_tile_i      (tiler_issuer_first_tile),
      .tiler_issuer_last_tile_i       (tiler_issuer_last_tile),
      .tiler_issuer_last_pass_i       (tiler_issuer_last_pass),
      .tiler_issuer_window_row_first_i(tiler_issuer_window_row_first),
      .tiler_issuer_window_rows_i     (tiler_issuer_window_rows),
      .tiler_issuer_tables_sent_i     (tiler_issuer_tables_sent),
      .issuer_mbuf_load_valid_o       (seq_mbuf_load_valid_o),
      .mbuf_issuer_load_ready_i       (mbuf_seq_load_ready_i),
      .issuer_mbuf_load_o             (seq_mbuf_load_o),
      .mbuf_issuer_load_done_i        (mbuf_seq_load_done_i),
      .issuer_sbuf_load_valid_o       (seq_sbuf_load_valid_o),
      .sbuf_issuer_load_ready_i       (sbuf_seq_load_ready_i),
      .issuer_sbuf_load_o             (seq_sbuf_load_o),
      .issuer_wfetch_cmd_valid_o      (seq_wfetch_cmd_valid_o),
      .wfetch_issuer_cmd_ready_i      (wfetch_seq_cmd_ready_i),
      .issuer_wfetch_cmd_o            (seq_wfetch_cmd_o),
      .issuer_sched_alloc_valid_o     (seq_sched_alloc_valid_o),
      .sched_issuer_alloc_ready_i     (sched_seq_alloc_ready_i),
      .issuer_sched_alloc_job_o       (seq_sched_alloc_job_o),
      .sched_issuer_alloc_slot_i      (sched_seq_alloc_slot_i),
      .sched_issuer_tile_busy_i       (sched_seq_tile_busy_i)
  );

endmodule
