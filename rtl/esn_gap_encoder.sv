// Output packet encoder of a group. Spike rows arrive in (row, column) order and we collect them
// into one of two row bitmaps, closing a row when a later row or the end of the context shows up,
// so rows without entries still get their empty packet. The row encoder codes closed bitmaps and
// the writer appends the packets of each timestep region behind its directory.
module esn_gap_encoder
  import esn_pkg::*;
(
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic                           core_all_clear_i,
    input  layer_cfg_t                     seq_all_cfg_i,
    // Spike rows
    input  logic                           neuron_encoder_valid_i,
    output logic                           encoder_neuron_ready_o,
    input  logic                           neuron_encoder_row_valid_i,
    input  logic                           neuron_encoder_ctx_first_i,
    input  logic                           neuron_encoder_ctx_last_i,
    input  spike_row_t                     neuron_encoder_spike_i,
    input  logic       [TimestepWidth-1:0] neuron_encoder_timestep_i,
    input  logic       [   BlockWidth-1:0] neuron_encoder_ob_i,
    input  logic       [   CoordWidth-1:0] neuron_encoder_row_first_i,
    input  logic       [   TileRowWidth:0] neuron_encoder_rows_i,
    // DMA write client
    output logic                           encoder_dma_req_valid_o,
    input  logic                           dma_encoder_req_ready_i,
    output dma_req_t                       encoder_dma_req_o,
    output logic                           encoder_dma_data_valid_o,
    input  logic                           dma_encoder_data_ready_i,
    output dma_wdata_t                     encoder_dma_data_o,
    output logic                           encoder_idle_o
);

  localparam int unsigned NumChannels = 16;
  localparam int unsigned BitmapBits = NumChannels * MaxMapSize;
  localparam int unsigned ChunkBits = 64;
  localparam int unsigned NumChunks = BitmapBits / ChunkBits;
  localparam int unsigned BeatDepth = 16;
  localparam int unsigned CountWidth = 8;
  localparam int unsigned NumOffsets = 32;
  localparam int unsigned RowDepth = 8;
  localparam int unsigned RowPtrWidth = $clog2(RowDepth);

  typedef enum logic [2:0] {
    CollectIdle,
    CollectRegion,
    CollectBase,
    CollectRows,
    CollectClose
  } collect_state_e;

  typedef struct packed {
    addr_t region;
    coord_t row;
    logic [$clog2(NumOffsets)-1:0] offset_index;
    logic ctx_first;
    logic ctx_last;
  } row_entry_t;

  collect_state_e state_q;
  logic [TimestepWidth-1:0] timestep_q;
  logic [BlockWidth-1:0] ob_q;
  coord_t row_first_q;
  logic [TileRowWidth:0] rows_q;
  logic [TileRowWidth:0] row_q;
  addr_t timestep_offset_q;
  addr_t block_offset_q;
  addr_t region_q;

  logic [1:0][BitmapBits-1:0] bitmap_q;
  logic [1:0][NumChunks-1:0] chunks_q;
  logic [1:0] full_q;
  logic fill_select_q;
  logic encode_select_q;
  logic release_row;

  logic [2:0] stride_log2;
  logic writable;
  logic row_room;
  logic consume;
  logic close_row;
  logic set_bits;
  logic [BitmapBits-1:0] set_vector;
  logic [NumChunks-1:0] set_chunks;

  always_comb begin
    if (seq_all_cfg_i.out_width <= 8'd32) begin
      stride_log2 = 3'd5;
    end else if (seq_all_cfg_i.out_width <= 8'd64) begin
      stride_log2 = 3'd6;
    end else begin
      stride_log2 = 3'd7;
    end
  end

  // Row collection
  logic [RowPtrWidth:0] row_count;

  assign writable = !full_q[fill_select_q];
  assign row_room = (32'(row_count) < RowDepth);

  always_comb begin
    consume   = 1'b0;
    close_row = 1'b0;
    set_bits  = 1'b0;
    unique case (state_q)
      CollectRows: begin
        if (neuron_encoder_valid_i && writable) begin
          if (!neuron_encoder_row_valid_i) begin
            consume = 1'b1;
          end else if (neuron_encoder_spike_i.row == row_q[TileRowWidth-1:0]) begin
            consume  = 1'b1;
            set_bits = 1'b1;
          end else begin
            close_row = row_room;
          end
        end
      end
      CollectClose: close_row = writable && row_room;
      default: ;
    endcase
  end

  assign encoder_neuron_ready_o = consume;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= CollectIdle;
      row_q <= '0;
      fill_select_q <= 1'b0;
    end else if (core_all_clear_i) begin
      state_q <= CollectIdle;
      row_q <= '0;
      fill_select_q <= 1'b0;
    end else begin
      unique case (state_q)
        CollectIdle: begin
          if (neuron_encoder_valid_i && neuron_encoder_ctx_first_i) begin
            state_q <= CollectRegion;
          end
        end
        CollectRegion: state_q <= CollectBase;
        CollectBase: begin
          state_q <= CollectRows;
          row_q   <= '0;
        end
        CollectRows: begin
          if (consume && (!neuron_encoder_row_valid_i || neuron_encoder_ctx_last_i)) begin
            state_q <= CollectClose;
          end
        end
        CollectClose: begin
          if (close_row && row_q == rows_q - 1'b1) begin
            state_q <= CollectIdle;
          end
        end
        default: state_q <= CollectIdle;
      endcase
      if (close_row) begin
        row_q <= row_q + 1'b1;
        fill_select_q <= !fill_select_q;
      end
    end
  end

  // Region of (t, ob), two stages for the multiplies
  always_ff @(posedge clk_i) begin
    if (state_q == CollectIdle && neuron_encoder_valid_i && neuron_encoder_ctx_first_i) begin
      timestep_q <= neuron_encoder_timestep_i;
      ob_q <= neuron_encoder_ob_i;
      row_first_q <= neuron_encoder_row_first_i;
      rows_q <= neuron_encoder_rows_i;
    end
    if (state_q == CollectRegion) begin
      timestep_offset_q <= addr_t'(timestep_q) * seq_all_cfg_i.out_t_stride;
      block_offset_q <= addr_t'(ob_q) * seq_all_cfg_i.out_ob_stride;
    end
    if (state_q == CollectBase) begin
      region_q <= seq_all_cfg_i.out_base + timestep_offset_q + block_offset_q;
    end
  end

  // Bits of one entry in the bitmap layout of the current stride
  always_comb begin
    logic [MaxMapSize-1:0] column;
    column = MaxMapSize'(1) << neuron_encoder_spike_i.col;
    for (int index = 0; index < BitmapBits; index++) begin
      unique case (stride_log2)
        3'd5:
        set_vector[index] = (index < 16 * 32) && neuron_encoder_spike_i.spikes[4'(index>>5)] &&
            column[index&31];
        3'd6:
        set_vector[index] = (index < 16 * 64) && neuron_encoder_spike_i.spikes[4'(index>>6)] &&
            column[index&63];
        default: set_vector[index] = neuron_encoder_spike_i.spikes[index>>7] && column[index&127];
      endcase
    end
    for (int chunk = 0; chunk < NumChunks; chunk++) begin
      unique case (stride_log2)
        3'd5: set_chunks[chunk] = (chunk < 8) && |neuron_encoder_spike_i.spikes[4'(2*chunk)+:2];
        3'd6: set_chunks[chunk] = (chunk < 16) && neuron_encoder_spike_i.spikes[4'(chunk)];
        default:
        set_chunks[chunk] = neuron_encoder_spike_i.spikes[chunk>>1] &&
            (neuron_encoder_spike_i.col[CoordWidth-1] == chunk[0]);
      endcase
    end
  end

  // Row bitmaps, cleared when the row encoder lets go of them
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bitmap_q <= '0;
      chunks_q <= '0;
      full_q <= '0;
      encode_select_q <= 1'b0;
    end else if (core_all_clear_i) begin
      bitmap_q <= '0;
      chunks_q <= '0;
      full_q <= '0;
      encode_select_q <= 1'b0;
    end else begin
      for (int buffer = 0; buffer < 2; buffer++) begin
        if (release_row && encode_select_q == buffer[0]) begin
          bitmap_q[buffer] <= '0;
          chunks_q[buffer] <= '0;
          full_q[buffer]   <= 1'b0;
        end else if (fill_select_q == buffer[0]) begin
          if (set_bits) begin
            bitmap_q[buffer] <= bitmap_q[buffer] | set_vector;
            chunks_q[buffer] <= chunks_q[buffer] | set_chunks;
          end
          if (close_row) begin
            full_q[buffer] <= 1'b1;
          end
        end
      end
      if (release_row) begin
        encode_select_q <= !encode_select_q;
      end
    end
  end

  // Rows waiting for the writer
  row_entry_t row_push;
  logic row_valid;
  logic row_pop;
  row_entry_t row_head;

  assign row_push = '{
          region: region_q,
          row: row_first_q + coord_t'(row_q),
          offset_index: timestep_q[$clog2(NumOffsets)-1:0],
          ctx_first: (row_q == '0),
          ctx_last: (row_q == rows_q - 1'b1)
      };

  esn_fifo #(
      .entry_t(row_entry_t),
      .Depth  (RowDepth)
  ) u_rows (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (core_all_clear_i),
      .push_i     (close_row),
      .push_data_i(row_push),
      .pop_i      (row_pop),
      .valid_o    (row_valid),
      .head_o     (row_head),
      .full_o     (),
      .count_o    (row_count)
  );

  // Row encoder and writer
  logic [$clog2(BeatDepth+1)-1:0] beat_count;
  beat_t beat;
  logic beat_pop;
  logic record_valid;
  logic [NumChannels-1:0][CountWidth-1:0] counts;
  logic [PacketLenWidth-1:0] data_beats;
  logic record_pop;
  logic row_encoder_idle;
  logic writer_idle;

  esn_gap_row_encoder u_row_encoder (
      .clk_i                        (clk_i),
      .rst_ni                       (rst_ni),
      .core_all_clear_i             (core_all_clear_i),
      .code_width_i                 (seq_all_cfg_i.out_code_width),
      .stride_log2_i                (stride_log2),
      .bitmap_encoder_valid_i       (full_q[encode_select_q]),
      .bitmap_encoder_bits_i        (bitmap_q[encode_select_q]),
      .bitmap_encoder_chunks_i      (chunks_q[encode_select_q]),
      .encoder_bitmap_release_o     (release_row),
      .encoder_writer_beat_count_o  (beat_count),
      .encoder_writer_beat_o        (beat),
      .writer_encoder_beat_pop_i    (beat_pop),
      .encoder_writer_record_valid_o(record_valid),
      .encoder_writer_counts_o      (counts),
      .encoder_writer_data_beats_o  (data_beats),
      .writer_encoder_record_pop_i  (record_pop),
      .encoder_idle_o               (row_encoder_idle)
  );

  esn_gap_writer u_writer (
      .clk_i                        (clk_i),
      .rst_ni                       (rst_ni),
      .core_all_clear_i             (core_all_clear_i),
      .directory_beats_i            (6'((seq_all_cfg_i.out_height + 8'd3) >> 2)),
      .out_height_i                 (seq_all_cfg_i.out_height),
      .row_writer_valid_i           (row_valid),
      .row_writer_region_i          (row_head.region),
      .row_writer_row_i             (row_head.row),
      .row_writer_offset_index_i    (row_head.offset_index),
      .row_writer_ctx_first_i       (row_head.ctx_first),
      .row_writer_ctx_last_i        (row_head.ctx_last),
      .writer_row_pop_o             (row_pop),
      .encoder_writer_beat_count_i  (beat_count),
      .encoder_writer_beat_i        (beat),
      .writer_encoder_beat_pop_o    (beat_pop),
      .encoder_writer_record_valid_i(record_valid),
      .encoder_writer_counts_i      (counts),
      .encoder_writer_data_beats_i  (data_beats),
      .writer_encoder_record_pop_o  (record_pop),
      .writer_dma_req_valid_o       (encoder_dma_req_valid_o),
      .dma_writer_req_ready_i       (dma_encoder_req_ready_i),
      .writer_dma_req_o             (encoder_dma_req_o),
      .writer_dma_data_valid_o      (encoder_dma_data_valid_o),
      .dma_writer_data_ready_i      (dma_encoder_data_ready_i),
      .writer_dma_data_o            (encoder_dma_data_o),
      .writer_idle_o                (writer_idle)
  );

  assign encoder_idle_o = (state_q == CollectIdle) && (full_q == '0) && (row_count == '0) &&
      row_encoder_idle && writer_idle;

endmodule
