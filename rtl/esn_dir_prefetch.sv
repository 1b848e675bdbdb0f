// First-window directory prefetch. Once a layer's descriptor has passed its checks we read the
// directory beats of its first window (input region t = 0, ib = 0, from row 0) on the
// descriptor client, which is free while the layer runs, and hold them here. The S-Buffer's
// window client passes through, and its first request of the layer is answered from the held
// beats when it asks for a prefix of them. Any other first request drops the held beats.
module esn_dir_prefetch
  import esn_pkg::*;
(
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic                     core_all_clear_i,
    input  logic                     seq_dma_flush_i,
    input  logic                     seq_prefetch_start_i,
    input  addr_t                    seq_prefetch_in_base_i,
    input  logic     [SizeWidth-1:0] seq_prefetch_in_height_i,
    // Directory read on the descriptor client
    output logic                     prefetch_dma_read_req_valid_o,
    input  logic                     dma_prefetch_read_req_ready_i,
    output dma_req_t                 prefetch_dma_read_req_o,
    input  logic                     dma_prefetch_read_valid_i,
    input  logic                     dma_prefetch_read_last_i,
    input  beat_t                    dma_prefetch_read_data_i,
    output logic                     prefetch_dma_read_busy_o,
    // S-Buffer side of the window client
    input  logic                     sbuf_prefetch_req_valid_i,
    output logic                     prefetch_sbuf_req_ready_o,
    input  dma_req_t                 sbuf_prefetch_req_i,
    output logic                     prefetch_sbuf_read_valid_o,
    output logic                     prefetch_sbuf_read_last_o,
    output beat_t                    prefetch_sbuf_read_data_o,
    // DMA side of the window client
    output logic                     prefetch_dma_window_req_valid_o,
    input  logic                     dma_prefetch_window_req_ready_i,
    output dma_req_t                 prefetch_dma_window_req_o,
    input  logic                     dma_prefetch_window_valid_i,
    input  logic                     dma_prefetch_window_last_i,
    input  beat_t                    dma_prefetch_window_data_i
);

  // A first window starts at row 0 and holds at most MaxWindowRows rows
  localparam int unsigned HeldBeats = (MaxWindowRows + 3) / 4;
  localparam int unsigned IndexWidth = $clog2(HeldBeats + 1);
  localparam int unsigned HeldAddrWidth = $clog2(HeldBeats);
  // The S-Buffer loader keeps one entry per outstanding read in a 16-entry queue
  localparam int unsigned OutstandingDepth = 16;
  localparam int unsigned OutstandingWidth = $clog2(OutstandingDepth + 1);

  typedef logic [IndexWidth-1:0] index_t;

  logic armed_q;
  logic request_q;
  logic filling_q;
  addr_t addr_q;
  index_t total_q;
  index_t filled_q;

  logic playing_q;
  index_t play_beats_q;
  index_t play_index_q;
  logic play_valid_q;
  logic play_last_q;

  logic [OutstandingWidth-1:0] outstanding_q;

  logic [SizeWidth-1:0] directory_beats;
  index_t start_beats;
  logic fill_beat;
  logic hit;
  logic take;
  logic miss;
  logic forward;
  logic forward_fire;
  logic play_read;
  beat_t play_data;

  // Held directory beats of the first window
  assign directory_beats = (seq_prefetch_in_height_i + SizeWidth'(3)) >> 2;
  assign start_beats = (directory_beats > SizeWidth'(HeldBeats)) ? index_t'(HeldBeats)
      : index_t'(directory_beats);

  assign prefetch_dma_read_req_valid_o = request_q;
  assign prefetch_dma_read_req_o.addr = addr_q;
  assign prefetch_dma_read_req_o.beats = DmaLenWidth'(total_q);
  assign fill_beat = filling_q && dma_prefetch_read_valid_i;
  assign prefetch_dma_read_busy_o = filling_q;

  // Requests of the S-Buffer. The first one while armed either takes the held beats or drops
  // them, and it is forwarded a cycle later only in the second case. A hit also waits for
  // forwarded reads still returning, so beats reach the S-Buffer in request order.
  assign hit = (sbuf_prefetch_req_i.addr == addr_q) && (sbuf_prefetch_req_i.beats != '0)
      && (sbuf_prefetch_req_i.beats <= DmaLenWidth'(total_q));
  assign take = armed_q && sbuf_prefetch_req_valid_i && hit && !playing_q && !play_valid_q
      && (outstanding_q == '0) && !seq_dma_flush_i;
  assign miss = armed_q && sbuf_prefetch_req_valid_i && !hit;
  assign forward = !armed_q && !playing_q && !play_valid_q;

  assign prefetch_dma_window_req_valid_o = sbuf_prefetch_req_valid_i && forward;
  assign prefetch_dma_window_req_o = sbuf_prefetch_req_i;
  assign prefetch_sbuf_req_ready_o = take || (forward && dma_prefetch_window_req_ready_i);
  assign forward_fire = prefetch_dma_window_req_valid_o && dma_prefetch_window_req_ready_i;

  // Playback reads only beats that have already landed, never the one being written
  assign play_read = playing_q && (play_index_q < filled_q) && !seq_dma_flush_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      armed_q <= 1'b0;
      request_q <= 1'b0;
      filling_q <= 1'b0;
      addr_q <= '0;
      total_q <= '0;
      filled_q <= '0;
      playing_q <= 1'b0;
      play_beats_q <= '0;
      play_index_q <= '0;
      play_valid_q <= 1'b0;
      play_last_q <= 1'b0;
      outstanding_q <= '0;
    end else if (core_all_clear_i) begin
      armed_q <= 1'b0;
      request_q <= 1'b0;
      filling_q <= 1'b0;
      addr_q <= '0;
      total_q <= '0;
      filled_q <= '0;
      playing_q <= 1'b0;
      play_beats_q <= '0;
      play_index_q <= '0;
      play_valid_q <= 1'b0;
      play_last_q <= 1'b0;
      outstanding_q <= '0;
    end else begin
      // Directory read
      if (seq_prefetch_start_i) begin
        armed_q <= 1'b1;
        request_q <= 1'b1;
        filling_q <= 1'b1;
        addr_q <= seq_prefetch_in_base_i;
        total_q <= start_beats;
        filled_q <= '0;
      end else begin
        if (request_q && dma_prefetch_read_req_ready_i) begin
          request_q <= 1'b0;
        end
        if (fill_beat) begin
          filled_q <= filled_q + 1'b1;
          if (dma_prefetch_read_last_i) begin
            filling_q <= 1'b0;
          end
        end
        if (take || miss) begin
          armed_q <= 1'b0;
        end
      end

      // Playback
      if (take) begin
        playing_q <= 1'b1;
        play_beats_q <= index_t'(sbuf_prefetch_req_i.beats);
        play_index_q <= '0;
      end else if (play_read) begin
        play_index_q <= play_index_q + 1'b1;
        if (play_index_q + 1'b1 == play_beats_q) begin
          playing_q <= 1'b0;
        end
      end
      play_valid_q <= play_read;
      play_last_q <= play_read && (play_index_q + 1'b1 == play_beats_q);

      // Forwarded requests whose last beat is still to come
      outstanding_q <= outstanding_q + OutstandingWidth'(forward_fire)
          - OutstandingWidth'(dma_prefetch_window_valid_i && dma_prefetch_window_last_i);
    end
  end

  esn_ram_1r1w #(
      .Depth (HeldBeats),
      .Width (BeatWidth),
      .Slices(1)
  ) u_held (
      .clk_i  (clk_i),
      .re_i   (play_read),
      .raddr_i(HeldAddrWidth'(play_index_q)),
      .rdata_o(play_data),
      .we_i   (fill_beat),
      .waddr_i(HeldAddrWidth'(filled_q)),
      .wdata_i(dma_prefetch_read_data_i)
  );

  // Return to the S-Buffer, from the held beats or from the DMA
  assign prefetch_sbuf_read_valid_o = play_valid_q || dma_prefetch_window_valid_i;
  assign prefetch_sbuf_read_last_o  = play_valid_q ? play_last_q : dma_prefetch_window_last_i;
  assign prefetch_sbuf_read_data_o  = play_valid_q ? play_data : dma_prefetch_window_data_i;

endmodule
