// Spike finder of the row encoder. We walk the row bitmap in 64-bit chunks, skip empty ones and
// take up to eight spikes per step, in rank order, turning each into its channel, column and the
// gap to the previous spike of the same channel. A step starts only when the coder behind has room
// for every step in flight.
module esn_gap_spike_finder
  import esn_pkg::*;
#(
    parameter  int unsigned NumChannels       = 16,
    parameter  int unsigned BeatDepth         = 16,
    parameter  int unsigned RecordDepth       = 4,
    localparam int unsigned BitmapBits        = NumChannels * MaxMapSize,
    localparam int unsigned ChunkBits         = 64,
    localparam int unsigned NumChunks         = BitmapBits / ChunkBits,
    localparam int unsigned Slots             = 8,
    localparam int unsigned ChannelIndexWidth = $clog2(NumChannels),
    localparam int unsigned InflightWidth     = 4
) (
    input logic clk_i,
    input logic rst_ni,
    input logic core_all_clear_i,
    input logic [2:0] stride_log2_i,
    // Row bitmap, held until released
    input logic bitmap_encoder_valid_i,
    input logic [BitmapBits-1:0] bitmap_encoder_bits_i,
    input logic [NumChunks-1:0] bitmap_encoder_chunks_i,
    output logic encoder_bitmap_release_o,
    // Room in the coder
    input logic [$clog2(BeatDepth+1)-1:0] coder_finder_beat_count_i,
    input logic [$clog2(RecordDepth+1)-1:0] coder_finder_record_count_i,
    input logic [InflightWidth-1:0] coder_finder_inflight_items_i,
    input logic [InflightWidth-1:0] coder_finder_inflight_row_ends_i,
    // Gaps of one step
    output logic finder_coder_valid_o,
    output logic finder_coder_row_end_o,
    output logic [Slots-1:0] finder_coder_slot_valid_o,
    output logic [Slots-1:0][ChannelIndexWidth-1:0] finder_coder_channel_o,
    output logic [Slots-1:0][CoordWidth-1:0] finder_coder_gap_o,
    output logic finder_idle_o
);

  localparam int unsigned ChunkIndexWidth = $clog2(NumChunks);
  localparam int unsigned ChunkPosWidth = $clog2(ChunkBits);
  localparam int unsigned PositionWidth = ChunkIndexWidth + ChunkPosWidth;
  localparam int unsigned BytesPerChunk = ChunkBits / 8;
  localparam int unsigned StepWidth = $clog2(ChunkBits / Slots);
  localparam int unsigned GapWidth = CoordWidth;

  typedef struct packed {
    logic valid;
    logic [2:0] byte_index;
    logic [2:0] rank_in_byte;
  } rank_slot_t;

  typedef struct packed {
    logic valid;
    logic [ChannelIndexWidth-1:0] channel;
    coord_t col;
  } place_slot_t;

  typedef struct packed {
    logic valid;
    logic [ChannelIndexWidth-1:0] channel;
    logic [GapWidth-1:0] gap;
  } gap_slot_t;

  // Position of the rank-th set bit of a byte
  function automatic logic [2:0] select_bit(logic [7:0] bits, logic [2:0] rank);
    logic [3:0] seen;
    select_bit = '0;
    seen = '0;
    for (int bit_index = 0; bit_index < 8; bit_index++) begin
      if (bits[bit_index]) begin
        if (seen == {1'b0, rank}) begin
          select_bit = 3'(bit_index);
        end
        seen = seen + 1'b1;
      end
    end
  endfunction

  logic idle_walk;
  logic [InflightWidth-1:0] inflight_items;
  logic [InflightWidth-1:0] inflight_row_ends;

  // Chunk walk
  logic [ChunkIndexWidth:0] walk_cursor_q;
  logic [NumChunks-1:0] walk_remaining;
  logic walk_found;
  logic [ChunkIndexWidth-1:0] walk_next;
  logic walk_fire;
  logic fetch_free;

  always_comb begin
    walk_remaining = bitmap_encoder_chunks_i & ~((NumChunks'(1) << walk_cursor_q) - 1'b1);
    if (walk_cursor_q[ChunkIndexWidth]) begin
      walk_remaining = '0;
    end
    walk_found = 1'b0;
    walk_next  = '0;
    for (int chunk = NumChunks - 1; chunk >= 0; chunk--) begin
      if (walk_remaining[chunk]) begin
        walk_found = 1'b1;
        walk_next  = ChunkIndexWidth'(chunk);
      end
    end
  end

  assign walk_fire = bitmap_encoder_valid_i && fetch_free;
  assign encoder_bitmap_release_o = walk_fire && !walk_found;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_cursor_q <= '0;
    end else if (core_all_clear_i) begin
      walk_cursor_q <= '0;
    end else if (walk_fire) begin
      walk_cursor_q <= walk_found ? {1'b0, walk_next} + 1'b1 : '0;
    end
  end

  // Chunk fetch
  logic fetch_valid_q;
  logic fetch_row_end_q;
  logic [ChunkBits-1:0] fetch_chunk_q;
  logic [ChunkIndexWidth-1:0] fetch_index_q;
  logic fetch_advance;
  logic walk_row_end;

  assign walk_row_end = !walk_found;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetch_valid_q <= 1'b0;
    end else if (core_all_clear_i) begin
      fetch_valid_q <= 1'b0;
    end else if (walk_fire) begin
      fetch_valid_q <= 1'b1;
    end else if (fetch_advance) begin
      fetch_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (walk_fire) begin
      fetch_row_end_q <= walk_row_end;
      fetch_index_q   <= walk_next;
      fetch_chunk_q   <= walk_row_end ? '0 : bitmap_encoder_bits_i[walk_next*ChunkBits+:ChunkBits];
    end
  end

  // Byte counts of the fetched chunk
  logic [BytesPerChunk:1][ChunkPosWidth:0] fetch_prefix;
  always_comb begin
    logic [ChunkPosWidth:0] running;
    running = '0;
    for (int byte_index = 0; byte_index < BytesPerChunk; byte_index++) begin
      running += (ChunkPosWidth + 1)'($countones(fetch_chunk_q[byte_index*8+:8]));
      fetch_prefix[byte_index+1] = running;
    end
  end

  // Step sequencer
  logic step_valid_q;
  logic step_row_end_q;
  logic [ChunkBits-1:0] step_chunk_q;
  logic [ChunkIndexWidth-1:0] step_index_q;
  logic [BytesPerChunk:1][ChunkPosWidth:0] step_prefix_q;
  logic [StepWidth-1:0] step_count_q;
  logic step_issue;
  logic step_last;
  logic step_credit;

  assign step_last = step_row_end_q ||
      ({1'b0, step_count_q, 3'b111} >= step_prefix_q[BytesPerChunk] - 1'b1);
  assign step_credit = (32'(coder_finder_beat_count_i) + 32'(inflight_items) < BeatDepth) &&
      (!step_row_end_q ||
       32'(coder_finder_record_count_i) + 32'(inflight_row_ends) < RecordDepth);
  assign step_issue = step_valid_q && step_credit;
  assign fetch_advance = fetch_valid_q && (!step_valid_q || (step_issue && step_last));
  assign fetch_free = !fetch_valid_q || fetch_advance;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_valid_q <= 1'b0;
      step_count_q <= '0;
    end else if (core_all_clear_i) begin
      step_valid_q <= 1'b0;
      step_count_q <= '0;
    end else begin
      if (fetch_advance) begin
        step_valid_q <= 1'b1;
        step_count_q <= '0;
      end else if (step_issue) begin
        step_valid_q <= !step_last;
        step_count_q <= step_count_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (fetch_advance) begin
      step_row_end_q <= fetch_row_end_q;
      step_chunk_q   <= fetch_chunk_q;
      step_index_q   <= fetch_index_q;
      step_prefix_q  <= fetch_prefix;
    end
  end

  // Slot ranks: slot k of step s takes the spike of rank 8s + k
  logic rank_valid_q;
  logic rank_row_end_q;
  logic [ChunkBits-1:0] rank_chunk_q;
  logic [ChunkIndexWidth-1:0] rank_index_q;
  rank_slot_t [Slots-1:0] rank_slot_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rank_valid_q <= 1'b0;
    end else if (core_all_clear_i) begin
      rank_valid_q <= 1'b0;
    end else begin
      rank_valid_q <= step_issue;
    end
  end

  always_ff @(posedge clk_i) begin
    if (step_issue) begin
      rank_row_end_q <= step_row_end_q;
      rank_chunk_q   <= step_chunk_q;
      rank_index_q   <= step_index_q;
      for (int slot = 0; slot < Slots; slot++) begin
        logic [ChunkPosWidth-1:0] rank;
        logic [2:0] byte_index;
        logic [ChunkPosWidth-1:0] below;
        rank = {step_count_q, 3'(slot)};
        byte_index = '0;
        for (int prefix = 1; prefix < BytesPerChunk; prefix++) begin
          if (step_prefix_q[prefix] <= {1'b0, rank}) begin
            byte_index = 3'(prefix);
          end
        end
        below = (byte_index == '0) ? '0 : step_prefix_q[byte_index][ChunkPosWidth-1:0];
        rank_slot_q[slot].valid <= !step_row_end_q && ({1'b0, rank} < step_prefix_q[BytesPerChunk]);
        rank_slot_q[slot].byte_index <= byte_index;
        rank_slot_q[slot].rank_in_byte <= 3'(rank - below);
      end
    end
  end

  // Spike positions
  logic place_valid_q;
  logic place_row_end_q;
  place_slot_t [Slots-1:0] place_slot_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      place_valid_q <= 1'b0;
    end else if (core_all_clear_i) begin
      place_valid_q <= 1'b0;
    end else begin
      place_valid_q <= rank_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rank_valid_q) begin
      place_row_end_q <= rank_row_end_q;
      for (int slot = 0; slot < Slots; slot++) begin
        logic [PositionWidth-1:0] position;
        position = {
          rank_index_q,
          rank_slot_q[slot].byte_index,
          select_bit(
            rank_chunk_q[rank_slot_q[slot].byte_index*8+:8], rank_slot_q[slot].rank_in_byte
          )
        };
        place_slot_q[slot].valid <= rank_slot_q[slot].valid;
        place_slot_q[slot].channel <= ChannelIndexWidth'(position >> stride_log2_i);
        place_slot_q[slot].col <= coord_t'(position & ((PositionWidth'(1) << stride_log2_i) - 1'b1));
      end
    end
  end

  // Gaps, with the last spike carried across steps of a row
  logic gap_valid_q;
  logic gap_row_end_q;
  gap_slot_t [Slots-1:0] gap_slot_q;
  logic carry_valid_q;
  logic [ChannelIndexWidth-1:0] carry_channel_q;
  logic [CoordWidth:0] carry_next_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gap_valid_q <= 1'b0;
      carry_valid_q <= 1'b0;
      carry_channel_q <= '0;
      carry_next_q <= '0;
    end else if (core_all_clear_i) begin
      gap_valid_q <= 1'b0;
      carry_valid_q <= 1'b0;
      carry_channel_q <= '0;
      carry_next_q <= '0;
    end else begin
      gap_valid_q <= place_valid_q;
      if (place_valid_q) begin
        if (place_row_end_q) begin
          carry_valid_q <= 1'b0;
        end
        for (int slot = 0; slot < Slots; slot++) begin
          if (place_slot_q[slot].valid) begin
            carry_valid_q <= 1'b1;
            carry_channel_q <= place_slot_q[slot].channel;
            carry_next_q <= {1'b0, place_slot_q[slot].col} + 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (place_valid_q) begin
      gap_row_end_q <= place_row_end_q;
      for (int slot = 0; slot < Slots; slot++) begin
        logic previous_valid;
        logic [ChannelIndexWidth-1:0] previous_channel;
        logic [CoordWidth:0] previous_next;
        if (slot == 0) begin
          previous_valid = carry_valid_q;
          previous_channel = carry_channel_q;
          previous_next = carry_next_q;
        end else begin
          previous_valid = place_slot_q[slot-1].valid;
          previous_channel = place_slot_q[slot-1].channel;
          previous_next = {1'b0, place_slot_q[slot-1].col} + 1'b1;
        end
        gap_slot_q[slot].valid   <= place_slot_q[slot].valid;
        gap_slot_q[slot].channel <= place_slot_q[slot].channel;
        if (previous_valid && previous_channel == place_slot_q[slot].channel) begin
          gap_slot_q[slot].gap <= GapWidth'({1'b0, place_slot_q[slot].col} - previous_next);
        end else begin
          gap_slot_q[slot].gap <= place_slot_q[slot].col;
        end
      end
    end
  end

  // Steps in flight up to the end of the coder
  always_comb begin
    inflight_items = InflightWidth'(rank_valid_q) + InflightWidth'(place_valid_q) +
        InflightWidth'(gap_valid_q) + coder_finder_inflight_items_i;
    inflight_row_ends = InflightWidth'(rank_valid_q && rank_row_end_q) +
        InflightWidth'(place_valid_q && place_row_end_q) +
        InflightWidth'(gap_valid_q && gap_row_end_q) + coder_finder_inflight_row_ends_i;
  end

  assign idle_walk = !fetch_valid_q && !step_valid_q;
  assign finder_idle_o = idle_walk && !rank_valid_q && !place_valid_q && !gap_valid_q;

  // Outputs
  assign finder_coder_valid_o = gap_valid_q;
  assign finder_coder_row_end_o = gap_row_end_q;

  for (genvar slot = 0; slot < Slots; slot++) begin : gen_slot
    assign finder_coder_slot_valid_o[slot] = gap_slot_q[slot].valid;
    assign finder_coder_channel_o[slot] = gap_slot_q[slot].channel;
    assign finder_coder_gap_o[slot] = gap_slot_q[slot].gap;
  end

endmodule
