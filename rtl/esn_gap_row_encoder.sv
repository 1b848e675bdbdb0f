// Gap coder for one row bitmap of up to NumChannels channels (channel c at bit c * stride, stride
// 32, 64 or 128). The spike finder hands over up to eight gaps per step, each becoming an EXT run plus a
// residual. Codewords are packed into 128-bit beats, which wait in a FIFO with a per-row record
// of counts and beat total for the writer.
module esn_gap_row_encoder
  import esn_pkg::*;
#(
    parameter  int unsigned NumChannels = 16,
    localparam int unsigned BitmapBits  = NumChannels * MaxMapSize,
    localparam int unsigned ChunkBits   = 64,
    localparam int unsigned NumChunks   = BitmapBits / ChunkBits,
    localparam int unsigned BeatDepth   = 16,
    localparam int unsigned CountWidth  = 8
) (
    input  logic                                            clk_i,
    input  logic                                            rst_ni,
    input  logic                                            core_all_clear_i,
    input  logic  [     CodeWidthWidth-1:0]                 code_width_i,
    input  logic  [                    2:0]                 stride_log2_i,
    // Row bitmap, held until released
    input  logic                                            bitmap_encoder_valid_i,
    input  logic  [         BitmapBits-1:0]                 bitmap_encoder_bits_i,
    input  logic  [          NumChunks-1:0]                 bitmap_encoder_chunks_i,
    output logic                                            encoder_bitmap_release_o,
    // Data beats and row records for the writer
    output logic  [$clog2(BeatDepth+1)-1:0]                 encoder_writer_beat_count_o,
    output beat_t                                           encoder_writer_beat_o,
    input  logic                                            writer_encoder_beat_pop_i,
    output logic                                            encoder_writer_record_valid_o,
    output logic  [        NumChannels-1:0][CountWidth-1:0] encoder_writer_counts_o,
    output logic  [     PacketLenWidth-1:0]                 encoder_writer_data_beats_o,
    input  logic                                            writer_encoder_record_pop_i,
    output logic                                            encoder_idle_o
);

  localparam int unsigned Slots = 8;
  // A step carries at most eight spikes and eighteen EXT codewords (w = 3, gaps summing to 127)
  localparam int unsigned StepCodewords = 26;
  localparam int unsigned StepBits = 80;
  localparam int unsigned CodewordCountWidth = $clog2(StepCodewords + 1);
  localparam int unsigned TokenWidth = 5;
  localparam int unsigned GapWidth = CoordWidth;
  localparam int unsigned ChannelIndexWidth = $clog2(NumChannels);
  localparam int unsigned RecordDepth = 4;
  localparam int unsigned AccumBits = StepBits + BeatWidth;
  localparam int unsigned FillWidth = $clog2(AccumBits);
  localparam int unsigned InflightWidth = 4;

  typedef struct packed {
    logic valid;
    logic [ChannelIndexWidth-1:0] channel;
    logic [TokenWidth-1:0] codewords;
    logic [MaxCodeWidth-1:0] residual;
  } token_slot_t;

  typedef struct packed {
    logic valid;
    logic [CodewordCountWidth-1:0] position;
    logic [MaxCodeWidth-1:0] residual;
  } layout_slot_t;

  typedef logic [NumChannels-1:0][CountWidth-1:0] counts_t;

  typedef struct packed {
    counts_t counts;
    logic [PacketLenWidth-1:0] data_beats;
  } record_t;

  // EXT count of a gap below 128, a multiply by a rounded reciprocal of 2^w - 1
  function automatic logic [TokenWidth-1:0] ext_count(logic [GapWidth-1:0] gap,
                                                      logic [CodeWidthWidth-1:0] width);
    logic [GapWidth+8-1:0] product;
    unique case (width)
      4'd3: begin
        product = 15'(gap) * 15'd147;
        return TokenWidth'(product >> 10);
      end
      4'd4: begin
        product = 15'(gap) * 15'd137;
        return TokenWidth'(product >> 11);
      end
      4'd5: begin
        product = 15'(gap) * 15'd133;
        return TokenWidth'(product >> 12);
      end
      4'd6: begin
        product = 15'(gap) * 15'd131;
        return TokenWidth'(product >> 13);
      end
      4'd7: return TokenWidth'(gap == 7'd127);
      default: return '0;
    endcase
  endfunction

  logic [InflightWidth-1:0] inflight_items;
  logic [InflightWidth-1:0] inflight_row_ends;
  logic [$clog2(BeatDepth+1)-1:0] beat_count;
  logic [$clog2(RecordDepth+1)-1:0] record_count;

  // Spike finder
  logic gap_valid;
  logic gap_row_end;
  logic [Slots-1:0] gap_slot_valid;
  logic [Slots-1:0][ChannelIndexWidth-1:0] gap_channel;
  logic [Slots-1:0][GapWidth-1:0] gap_value;
  logic finder_idle;

  esn_gap_spike_finder #(
      .NumChannels(NumChannels),
      .BeatDepth  (BeatDepth),
      .RecordDepth(RecordDepth)
  ) u_finder (
      .clk_i                           (clk_i),
      .rst_ni                          (rst_ni),
      .core_all_clear_i                (core_all_clear_i),
      .stride_log2_i                   (stride_log2_i),
      .bitmap_encoder_valid_i          (bitmap_encoder_valid_i),
      .bitmap_encoder_bits_i           (bitmap_encoder_bits_i),
      .bitmap_encoder_chunks_i         (bitmap_encoder_chunks_i),
      .encoder_bitmap_release_o        (encoder_bitmap_release_o),
      .coder_finder_beat_count_i       (beat_count),
      .coder_finder_record_count_i     (record_count),
      .coder_finder_inflight_items_i   (inflight_items),
      .coder_finder_inflight_row_ends_i(inflight_row_ends),
      .finder_coder_valid_o            (gap_valid),
      .finder_coder_row_end_o          (gap_row_end),
      .finder_coder_slot_valid_o       (gap_slot_valid),
      .finder_coder_channel_o          (gap_channel),
      .finder_coder_gap_o              (gap_value),
      .finder_idle_o                   (finder_idle)
  );

  // Tokens: EXT run and residual of each gap
  logic token_valid_q;
  logic token_row_end_q;
  token_slot_t [Slots-1:0] token_slot_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      token_valid_q <= 1'b0;
    end else if (core_all_clear_i) begin
      token_valid_q <= 1'b0;
    end else begin
      token_valid_q <= gap_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (gap_valid) begin
      token_row_end_q <= gap_row_end;
      for (int slot = 0; slot < Slots; slot++) begin
        logic [TokenWidth-1:0] ext;
        logic [GapWidth+MaxCodeWidth-1:0] covered;
        ext = ext_count(gap_value[slot], code_width_i);
        covered = ((GapWidth + MaxCodeWidth)'(ext) << code_width_i) - (GapWidth + MaxCodeWidth)'(ext);
        token_slot_q[slot].valid <= gap_slot_valid[slot];
        token_slot_q[slot].channel <= gap_channel[slot];
        token_slot_q[slot].codewords <= ext + 1'b1;
        token_slot_q[slot].residual <= MaxCodeWidth'(
            (GapWidth + MaxCodeWidth)'(gap_value[slot]) - covered);
      end
    end
  end

  // Codeword positions and per-channel codewords of the step
  logic layout_valid_q;
  logic layout_row_end_q;
  layout_slot_t [Slots-1:0] layout_slot_q;
  logic [CodewordCountWidth-1:0] layout_total_q;
  logic [NumChannels-1:0][CodewordCountWidth-1:0] layout_step_counts_q;
  logic [Slots-1:0][CodewordCountWidth-1:0] token_codewords;
  logic [Slots-1:0][CodewordCountWidth-1:0] token_prefix;

  function automatic logic [CodewordCountWidth-1:0] tree_sum(
      logic [Slots-1:0][CodewordCountWidth-1:0] values);
    for (int width = Slots / 2; width >= 1; width = width / 2) begin
      for (int index = 0; index < width; index++) begin
        values[index] = values[2*index] + values[2*index+1];
      end
    end
    return values[0];
  endfunction

  // Log-depth prefix sum over the slots
  always_comb begin
    for (int slot = 0; slot < Slots; slot++) begin
      token_codewords[slot] = token_slot_q[slot].valid ?
          CodewordCountWidth'(token_slot_q[slot].codewords) : '0;
    end
    token_prefix = token_codewords;
    for (int distance = 1; distance < Slots; distance = distance * 2) begin
      logic [Slots-1:0][CodewordCountWidth-1:0] previous;
      previous = token_prefix;
      for (int slot = distance; slot < Slots; slot++) begin
        token_prefix[slot] = previous[slot] + previous[slot-distance];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      layout_valid_q <= 1'b0;
    end else if (core_all_clear_i) begin
      layout_valid_q <= 1'b0;
    end else begin
      layout_valid_q <= token_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (token_valid_q) begin
      layout_row_end_q <= token_row_end_q;
      for (int slot = 0; slot < Slots; slot++) begin
        layout_slot_q[slot].valid <= token_slot_q[slot].valid;
        layout_slot_q[slot].position <= token_prefix[slot] - 1'b1;
        layout_slot_q[slot].residual <= token_slot_q[slot].residual;
      end
      layout_total_q <= token_prefix[Slots-1];
      for (int channel = 0; channel < NumChannels; channel++) begin
        logic [Slots-1:0][CodewordCountWidth-1:0] matched;
        for (int slot = 0; slot < Slots; slot++) begin
          matched[slot] = (token_slot_q[slot].channel == ChannelIndexWidth'(channel)) ?
              token_codewords[slot] : '0;
        end
        layout_step_counts_q[channel] <= tree_sum(matched);
      end
    end
  end

  // Channel counts of the row
  counts_t count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else if (core_all_clear_i) begin
      count_q <= '0;
    end else if (layout_valid_q) begin
      for (int channel = 0; channel < NumChannels; channel++) begin
        count_q[channel] <= layout_row_end_q ? '0 :
            count_q[channel] + CountWidth'(layout_step_counts_q[channel]);
      end
    end
  end

  // Codeword word: EXT everywhere except at each token's residual
  logic word_valid_q;
  logic word_row_end_q;
  logic [StepBits-1:0] word_bits_q;
  logic [$clog2(StepBits+1)-1:0] word_length_q;
  counts_t word_counts_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      word_valid_q <= 1'b0;
    end else if (core_all_clear_i) begin
      word_valid_q <= 1'b0;
    end else begin
      word_valid_q <= layout_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (layout_valid_q) begin
      logic [StepCodewords-1:0][MaxCodeWidth-1:0] codeword;
      logic [StepBits-1:0] packed_bits;
      for (int index = 0; index < StepCodewords; index++) begin
        codeword[index] = (index < 32'(layout_total_q)) ? '1 : '0;
        for (int slot = 0; slot < Slots; slot++) begin
          if (layout_slot_q[slot].valid && 32'(layout_slot_q[slot].position) == index) begin
            codeword[index] = layout_slot_q[slot].residual;
          end
        end
      end
      packed_bits = '0;
      unique case (code_width_i)
        4'd3:
        for (int index = 0; index < StepBits / 3; index++)
        packed_bits[index*3+:3] = codeword[index][2:0];
        4'd4:
        for (int index = 0; index < StepBits / 4; index++)
        packed_bits[index*4+:4] = codeword[index][3:0];
        4'd5:
        for (int index = 0; index < StepBits / 5; index++)
        packed_bits[index*5+:5] = codeword[index][4:0];
        4'd6:
        for (int index = 0; index < StepBits / 6; index++)
        packed_bits[index*6+:6] = codeword[index][5:0];
        4'd7:
        for (int index = 0; index < StepBits / 7; index++)
        packed_bits[index*7+:7] = codeword[index][6:0];
        default:
        for (int index = 0; index < StepBits / 8; index++)
        packed_bits[index*8+:8] = codeword[index];
      endcase
      word_bits_q <= packed_bits;
      word_length_q <= $bits(word_length_q)'(layout_total_q * code_width_i);
      word_row_end_q <= layout_row_end_q;
      word_counts_q <= count_q;
    end
  end

  // Beat packer
  logic [AccumBits-1:0] pack_accum_q;
  logic [FillWidth-1:0] pack_fill_q;
  logic [PacketLenWidth-1:0] pack_beats_q;
  logic [AccumBits-1:0] pack_merged;
  logic [FillWidth-1:0] pack_total;
  logic beat_push;
  beat_t beat_push_data;
  logic record_push;

  always_comb begin
    pack_merged = pack_accum_q | (AccumBits'(word_bits_q) << pack_fill_q);
    pack_total = pack_fill_q + FillWidth'(word_length_q);
    beat_push = 1'b0;
    record_push = 1'b0;
    beat_push_data = pack_merged[BeatWidth-1:0];
    if (word_valid_q) begin
      if (word_row_end_q) begin
        beat_push   = (pack_fill_q != '0);
        record_push = 1'b1;
      end else begin
        beat_push = (32'(pack_total) >= BeatWidth);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pack_accum_q <= '0;
      pack_fill_q  <= '0;
      pack_beats_q <= '0;
    end else if (core_all_clear_i) begin
      pack_accum_q <= '0;
      pack_fill_q  <= '0;
      pack_beats_q <= '0;
    end else if (word_valid_q) begin
      if (word_row_end_q) begin
        pack_accum_q <= '0;
        pack_fill_q  <= '0;
        pack_beats_q <= '0;
      end else if (beat_push) begin
        pack_accum_q <= pack_merged >> BeatWidth;
        pack_fill_q  <= pack_total - FillWidth'(BeatWidth);
        pack_beats_q <= pack_beats_q + 1'b1;
      end else begin
        pack_accum_q <= pack_merged;
        pack_fill_q  <= pack_total;
      end
    end
  end

  // Beat FIFO
  esn_fifo #(
      .entry_t(beat_t),
      .Depth  (BeatDepth)
  ) u_beats (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (core_all_clear_i),
      .push_i     (beat_push),
      .push_data_i(beat_push_data),
      .pop_i      (writer_encoder_beat_pop_i),
      .valid_o    (),
      .head_o     (encoder_writer_beat_o),
      .full_o     (),
      .count_o    (beat_count)
  );

  assign encoder_writer_beat_count_o = beat_count;

  // Row records
  record_t record_push_data;
  record_t record_head;

  assign record_push_data = '{
          counts: word_counts_q,
          data_beats: pack_beats_q + PacketLenWidth'(beat_push)
      };

  esn_fifo #(
      .entry_t(record_t),
      .Depth  (RecordDepth)
  ) u_records (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (core_all_clear_i),
      .push_i     (record_push),
      .push_data_i(record_push_data),
      .pop_i      (writer_encoder_record_pop_i),
      .valid_o    (encoder_writer_record_valid_o),
      .head_o     (record_head),
      .full_o     (),
      .count_o    (record_count)
  );

  assign encoder_writer_counts_o = record_head.counts;
  assign encoder_writer_data_beats_o = record_head.data_beats;

  // Steps in flight in the coder
  always_comb begin
    inflight_items = InflightWidth'(token_valid_q) + InflightWidth'(layout_valid_q) +
        InflightWidth'(word_valid_q);
    inflight_row_ends = InflightWidth'(token_valid_q && token_row_end_q) +
        InflightWidth'(layout_valid_q && layout_row_end_q) +
        InflightWidth'(word_valid_q && word_row_end_q);
  end

  assign encoder_idle_o = finder_idle && (inflight_items == '0) && (beat_count == '0) &&
      (record_count == '0);

endmodule
