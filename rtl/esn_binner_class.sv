// Class-count stream. At the end of a chain with a classifier layer we read the counts back from
// count_base in requests of four beats, as long as the beat queue has room for them, and send one
// 32-bit word per class with tlast on the last. A flush stops the frame, but a word already on the
// port stays valid until it is taken. An error response halts the frame before the flush begins:
// no new request or word follows it, and a request already offered stays up until it is taken or
// the flush drops it.
module esn_binner_class
  import esn_pkg::*;
(
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        seq_bin_flushing_i,
    input  logic                        core_bin_clear_i,
    // Frame request from the sequencer
    input  logic                        seq_bin_class_start_i,
    input  addr_t                       seq_bin_class_base_i,
    input  logic     [ChannelWidth-1:0] seq_bin_class_channels_i,
    output logic                        bin_seq_class_done_o,
    // DMA read client
    output logic                        class_dma_read_req_valid_o,
    input  logic                        dma_class_read_req_ready_i,
    output dma_req_t                    class_dma_read_req_o,
    input  logic                        dma_class_read_valid_i,
    input  beat_t                       dma_class_read_data_i,
    input  logic                        dma_class_error_i,
    // Class-count stream
    output logic     [            31:0] m_axis_cls_tdata_o,
    output logic                        m_axis_cls_tlast_o,
    output logic                        m_axis_cls_tvalid_o,
    input  logic                        m_axis_cls_tready_i
);

  localparam int unsigned QueueDepth = 8;
  localparam int unsigned QueueWidth = $clog2(QueueDepth);
  localparam int unsigned RequestBeats = 4;
  localparam int unsigned WordsPerBeat = BeatWidth / 32;
  localparam int unsigned BeatCountWidth = ChannelWidth - 1;

  logic active_q;
  addr_t read_addr_q;
  logic [BeatCountWidth-1:0] beats_left_q;
  logic [ChannelWidth-1:0] words_left_q;
  logic [1:0] word_index_q;
  logic queue_valid;
  beat_t queue_head;
  logic [QueueWidth:0] reserved_q;

  logic [2:0] request_beats;
  logic request_fire;
  logic beat_push;
  logic beat_pop;
  logic word_load;
  logic frame_last;
  logic port_free;
  logic frame_stop;
  logic frame_end_q;
  logic halted_q;
  logic halted;
  logic request_wait_q;

  assign frame_stop = seq_bin_flushing_i || core_bin_clear_i;

  // The DMA reports an error response in the cycle after its beat, and a beat reaches the head of
  // the queue no earlier than that cycle, so holding the loads from then on keeps every word of
  // the errored beat and of later beats off the port. The flush that follows clears the halt.
  assign halted = halted_q || (active_q && dma_class_error_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      halted_q <= 1'b0;
    end else if (frame_stop || seq_bin_class_start_i) begin
      halted_q <= 1'b0;
    end else if (halted) begin
      halted_q <= 1'b1;
    end
  end

  // A request offered and not yet taken
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      request_wait_q <= 1'b0;
    end else if (frame_stop) begin
      request_wait_q <= 1'b0;
    end else begin
      request_wait_q <= class_dma_read_req_valid_o && !dma_class_read_req_ready_i;
    end
  end

  // Read-back requests, each with room reserved for all its beats. The address and the beats left
  // hold while a request waits and the room can only grow, so an offer made before a halt stays
  // up unchanged.
  assign request_beats = (beats_left_q < BeatCountWidth'(RequestBeats)) ? 3'(beats_left_q) :
      3'(RequestBeats);
  assign class_dma_read_req_valid_o = active_q && !frame_stop && (!halted || request_wait_q) &&
      (beats_left_q != '0) &&
      (32'(reserved_q) + RequestBeats <= QueueDepth);
  assign class_dma_read_req_o = '{addr: read_addr_q, beats: DmaLenWidth'(request_beats)};
  assign request_fire = class_dma_read_req_valid_o && dma_class_read_req_ready_i;
  assign beat_push = active_q && dma_class_read_valid_i;

  // Words onto the port
  assign port_free = !m_axis_cls_tvalid_o || m_axis_cls_tready_i;
  assign word_load = active_q && !frame_stop && !halted && queue_valid && port_free;
  assign frame_last = (words_left_q == ChannelWidth'(1));
  assign beat_pop = word_load && ((word_index_q == 2'(WordsPerBeat - 1)) || frame_last);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      read_addr_q <= '0;
      beats_left_q <= '0;
      words_left_q <= '0;
      word_index_q <= '0;
      reserved_q <= '0;
    end else if (frame_stop) begin
      active_q <= 1'b0;
      beats_left_q <= '0;
      words_left_q <= '0;
      word_index_q <= '0;
      reserved_q <= '0;
    end else begin
      if (seq_bin_class_start_i) begin
        active_q <= 1'b1;
        read_addr_q <= seq_bin_class_base_i;
        beats_left_q <= BeatCountWidth'((seq_bin_class_channels_i + ChannelWidth'(3)) >> 2);
        words_left_q <= seq_bin_class_channels_i;
        word_index_q <= '0;
      end
      if (request_fire) begin
        read_addr_q  <= read_addr_q + addr_t'({request_beats, 4'h0});
        beats_left_q <= beats_left_q - BeatCountWidth'(request_beats);
      end
      reserved_q <= reserved_q + (request_fire ? (QueueWidth + 1)'(request_beats) : '0) -
          (QueueWidth + 1)'(beat_pop);
      if (word_load) begin
        words_left_q <= words_left_q - 1'b1;
        word_index_q <= word_index_q + 1'b1;
        if (frame_last) begin
          active_q <= 1'b0;
        end
      end
    end
  end

  // Count beats, with room reserved by the requests
  esn_fifo #(
      .entry_t(beat_t),
      .Depth  (QueueDepth)
  ) u_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (frame_stop),
      .push_i     (beat_push),
      .push_data_i(dma_class_read_data_i),
      .pop_i      (beat_pop),
      .valid_o    (queue_valid),
      .head_o     (queue_head),
      .full_o     (),
      .count_o    ()
  );

  // Output register, kept through a flush until the word is taken
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      m_axis_cls_tvalid_o <= 1'b0;
      m_axis_cls_tlast_o  <= 1'b0;
      m_axis_cls_tdata_o  <= '0;
    end else if (word_load) begin
      m_axis_cls_tvalid_o <= 1'b1;
      m_axis_cls_tlast_o  <= frame_last;
      m_axis_cls_tdata_o  <= queue_head[32*word_index_q+:32];
    end else if (m_axis_cls_tready_i) begin
      m_axis_cls_tvalid_o <= 1'b0;
      m_axis_cls_tlast_o  <= 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      frame_end_q <= 1'b0;
    end else if (frame_stop) begin
      frame_end_q <= 1'b0;
    end else if (word_load) begin
      frame_end_q <= frame_last;
    end else if (m_axis_cls_tready_i) begin
      frame_end_q <= 1'b0;
    end
  end

  // The frame ends when its last word is taken, unless a flush has begun
  assign bin_seq_class_done_o = m_axis_cls_tvalid_o && m_axis_cls_tready_i && frame_end_q &&
      !frame_stop;

endmodule
