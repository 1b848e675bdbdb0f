// S-Buffer: window ring, loader and per-SPU item queues.
// The loader places each requested window in the ring and publishes one item for it. Every SPU
// takes the items in order with its own pointer and later acknowledges each one, once it no
// longer reads the window. The oldest item and its ring space are freed when all eight SPUs have
// acknowledged it.
module esn_sbuf
  import esn_pkg::*;
(
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       core_all_clear_i,
    input  layer_cfg_t                 seq_all_cfg_i,
    input  logic                       seq_all_cfg_load_i,
    input  logic                       seq_sbuf_load_valid_i,
    output logic                       sbuf_seq_load_ready_o,
    input  sbuf_load_t                 seq_sbuf_load_i,
    output logic                       sbuf_seq_idle_o,
    // DMA read client (RdWindow)
    output logic                       sbuf_dma_read_req_valid_o,
    input  logic                       dma_sbuf_read_req_ready_i,
    output dma_req_t                   sbuf_dma_read_req_o,
    input  logic                       dma_sbuf_read_valid_i,
    input  logic                       dma_sbuf_read_last_i,
    input  beat_t                      dma_sbuf_read_data_i,
    // Per-SPU window items and reads
    output logic         [NumSpus-1:0] sbuf_spu_item_valid_o,
    output window_item_t [NumSpus-1:0] sbuf_spu_item_o,
    input  logic         [NumSpus-1:0] spu_sbuf_item_take_i,
    input  logic         [NumSpus-1:0] spu_sbuf_item_ack_i,
    input  logic         [NumSpus-1:0] spu_sbuf_read_valid_i,
    output logic         [NumSpus-1:0] sbuf_spu_read_ready_o,
    input  sbuf_addr_t   [NumSpus-1:0] spu_sbuf_read_addr_i,
    output beat_t        [NumSpus-1:0] sbuf_spu_read_data_o,
    output logic                       sbuf_regs_malformed_row_o
);

  localparam int unsigned RowIndexWidth = $clog2(MaxWindowRows);
  localparam int unsigned WindowBeatsWidth = SbufAddrWidth;
  localparam int unsigned TableBeatsWidth = $clog2((MaxWindowRows + 3) / 4) + 1;
  localparam int unsigned ItemWidth = $clog2(SbufItemDepth);

  typedef struct packed {
    window_item_t item;
    logic [WindowBeatsWidth-1:0] beats;
  } queued_item_t;

  logic check_idle;
  logic check_req_valid;
  logic check_req_ready;
  dma_req_t check_req;
  logic dir_valid;
  beat_t dir_data;
  logic slot_free;
  logic row_valid;
  logic [RowIndexWidth-1:0] row_index;
  logic row_pass;
  logic [PacketLenWidth-1:0] row_length;
  logic [WindowBeatsWidth-1:0] row_offset;
  logic pass_valid;
  logic [RowIndexWidth-1:0] pass_index;
  logic run_valid;
  logic [RowIndexWidth-1:0] run_index;
  logic [RegionOffsetWidth-1:0] run_offset;
  logic [DmaLenWidth-1:0] run_beats;
  logic window_close;
  sbuf_load_t window_load;
  logic [TableBeatsWidth-1:0] table_beats;
  logic [WindowBeatsWidth-1:0] packet_beats;
  logic [RowIndexWidth:0] window_runs;
  logic check_malformed;

  logic loader_idle;
  logic ring_write_valid;
  sbuf_addr_t ring_write_addr;
  beat_t ring_write_data;
  logic ring_write_slot;
  logic [SbufBanks-1:0] bank_room;
  logic [1:0][3:0] landed;
  logic ring_writes_pending;

  logic item_push;
  window_item_t item_new;
  logic [WindowBeatsWidth-1:0] item_new_beats;
  logic item_room;
  logic item_free;

  queued_item_t items_q[SbufItemDepth];
  logic [ItemWidth:0] item_head_q;
  logic [ItemWidth:0] item_tail_q;
  logic [NumSpus-1:0][ItemWidth:0] spu_item_q;
  logic [NumSpus-1:0][ItemWidth:0] spu_release_q;

  esn_sbuf_check u_check (
      .clk_i                      (clk_i),
      .rst_ni                     (rst_ni),
      .core_all_clear_i           (core_all_clear_i),
      .seq_all_cfg_i              (seq_all_cfg_i),
      .seq_all_cfg_load_i         (seq_all_cfg_load_i),
      .seq_sbuf_load_valid_i      (seq_sbuf_load_valid_i),
      .sbuf_seq_load_ready_o      (sbuf_seq_load_ready_o),
      .seq_sbuf_load_i            (seq_sbuf_load_i),
      .check_idle_o               (check_idle),
      .check_loader_req_valid_o   (check_req_valid),
      .loader_check_req_ready_i   (check_req_ready),
      .check_loader_req_o         (check_req),
      .loader_check_dir_valid_i   (dir_valid),
      .loader_check_dir_data_i    (dir_data),
      .loader_check_slot_free_i   (slot_free),
      .check_loader_row_valid_o   (row_valid),
      .check_loader_row_index_o   (row_index),
      .check_loader_row_pass_o    (row_pass),
      .check_loader_row_length_o  (row_length),
      .check_loader_row_offset_o  (row_offset),
      .check_loader_pass_valid_o  (pass_valid),
      .check_loader_pass_index_o  (pass_index),
      .check_loader_run_valid_o   (run_valid),
      .check_loader_run_index_o   (run_index),
      .check_loader_run_offset_o  (run_offset),
      .check_loader_run_beats_o   (run_beats),
      .check_loader_close_o       (window_close),
      .check_loader_load_o        (window_load),
      .check_loader_table_beats_o (table_beats),
      .check_loader_packet_beats_o(packet_beats),
      .check_loader_runs_o        (window_runs),
      .check_loader_malformed_o   (check_malformed)
  );

  esn_sbuf_loader u_loader (
      .clk_i                      (clk_i),
      .rst_ni                     (rst_ni),
      .core_all_clear_i           (core_all_clear_i),
      .seq_all_cfg_i              (seq_all_cfg_i),
      .loader_idle_o              (loader_idle),
      .check_loader_req_valid_i   (check_req_valid),
      .loader_check_req_ready_o   (check_req_ready),
      .check_loader_req_i         (check_req),
      .loader_check_dir_valid_o   (dir_valid),
      .loader_check_dir_data_o    (dir_data),
      .loader_check_slot_free_o   (slot_free),
      .check_loader_row_valid_i   (row_valid),
      .check_loader_row_index_i   (row_index),
      .check_loader_row_pass_i    (row_pass),
      .check_loader_row_length_i  (row_length),
      .check_loader_row_offset_i  (row_offset),
      .check_loader_pass_valid_i  (pass_valid),
      .check_loader_pass_index_i  (pass_index),
      .check_loader_run_valid_i   (run_valid),
      .check_loader_run_index_i   (run_index),
      .check_loader_run_offset_i  (run_offset),
      .check_loader_run_beats_i   (run_beats),
      .check_loader_close_i       (window_close),
      .check_loader_load_i        (window_load),
      .check_loader_table_beats_i (table_beats),
      .check_loader_packet_beats_i(packet_beats),
      .check_loader_runs_i        (window_runs),
      .check_loader_malformed_i   (check_malformed),
      .sbuf_dma_read_req_valid_o  (sbuf_dma_read_req_valid_o),
      .dma_sbuf_read_req_ready_i  (dma_sbuf_read_req_ready_i),
      .sbuf_dma_read_req_o        (sbuf_dma_read_req_o),
      .dma_sbuf_read_valid_i      (dma_sbuf_read_valid_i),
      .dma_sbuf_read_last_i       (dma_sbuf_read_last_i),
      .dma_sbuf_read_data_i       (dma_sbuf_read_data_i),
      .loader_ring_write_valid_o  (ring_write_valid),
      .loader_ring_write_addr_o   (ring_write_addr),
      .loader_ring_write_data_o   (ring_write_data),
      .loader_ring_write_slot_o   (ring_write_slot),
      .ring_loader_bank_room_i    (bank_room),
      .ring_loader_landed_i       (landed),
      .loader_item_valid_o        (item_push),
      .loader_item_o              (item_new),
      .loader_item_beats_o        (item_new_beats),
      .item_loader_room_i         (item_room),
      .item_loader_free_valid_i   (item_free),
      .item_loader_free_beats_i   (items_q[item_tail_q[ItemWidth-1:0]].beats),
      .sbuf_regs_malformed_row_o  (sbuf_regs_malformed_row_o)
  );

  esn_sbuf_ring u_ring (
      .clk_i                    (clk_i),
      .rst_ni                   (rst_ni),
      .core_all_clear_i         (core_all_clear_i),
      .loader_ring_write_valid_i(ring_write_valid),
      .loader_ring_write_addr_i (ring_write_addr),
      .loader_ring_write_data_i (ring_write_data),
      .loader_ring_write_slot_i (ring_write_slot),
      .ring_loader_bank_room_o  (bank_room),
      .ring_loader_landed_o     (landed),
      .ring_writes_pending_o    (ring_writes_pending),
      .spu_sbuf_read_valid_i    (spu_sbuf_read_valid_i),
      .sbuf_spu_read_ready_o    (sbuf_spu_read_ready_o),
      .spu_sbuf_read_addr_i     (spu_sbuf_read_addr_i),
      .sbuf_spu_read_data_o     (sbuf_spu_read_data_o)
  );

  // Item queue with a take and a release pointer per SPU
  assign item_room = item_head_q - item_tail_q != (ItemWidth + 1)'(SbufItemDepth);

  always_comb begin
    item_free = item_tail_q != item_head_q;
    for (int spu = 0; spu < NumSpus; spu++) begin
      if (spu_release_q[spu] == item_tail_q) item_free = 1'b0;
      sbuf_spu_item_valid_o[spu] = spu_item_q[spu] != item_head_q;
      sbuf_spu_item_o[spu] = items_q[spu_item_q[spu][ItemWidth-1:0]].item;
    end
  end

  always_ff @(posedge clk_i) begin
    if (item_push)
      items_q[item_head_q[ItemWidth-1:0]] <= '{item: item_new, beats: item_new_beats};
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      item_head_q <= '0;
      item_tail_q <= '0;
      spu_item_q <= '0;
      spu_release_q <= '0;
    end else if (core_all_clear_i) begin
      item_head_q <= '0;
      item_tail_q <= '0;
      spu_item_q <= '0;
      spu_release_q <= '0;
    end else begin
      if (item_push) item_head_q <= item_head_q + 1'b1;
      if (item_free) item_tail_q <= item_tail_q + 1'b1;
      for (int spu = 0; spu < NumSpus; spu++) begin
        if (spu_sbuf_item_take_i[spu] && sbuf_spu_item_valid_o[spu]) begin
          spu_item_q[spu] <= spu_item_q[spu] + 1'b1;
        end
        if (spu_sbuf_item_ack_i[spu] &&
            (spu_release_q[spu] != spu_item_q[spu] || spu_sbuf_item_take_i[spu])) begin
          spu_release_q[spu] <= spu_release_q[spu] + 1'b1;
        end
      end
    end
  end

  assign sbuf_seq_idle_o = check_idle && loader_idle && item_head_q == item_tail_q &&
      !ring_writes_pending;

endmodule
