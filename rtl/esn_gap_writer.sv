// Packet and directory writer of the gap encoder. A packet whose data fits the beat FIFO goes out
// as one request, header first. A longer one leaves in 16-beat data requests as the FIFO fills,
// and its header follows once the counts are known. Directory entries of a context are kept and
// written together, with strobes, after its last row.
module esn_gap_writer
  import esn_pkg::*;
#(
    localparam int unsigned NumChannels = 16,
    localparam int unsigned BeatDepth   = 16,
    localparam int unsigned CountWidth  = 8,
    localparam int unsigned NumOffsets  = 32
) (
    input  logic                                                 clk_i,
    input  logic                                                 rst_ni,
    input  logic                                                 core_all_clear_i,
    input  logic       [                    5:0]                 directory_beats_i,
    input  logic       [          SizeWidth-1:0]                 out_height_i,
    // Rows in output order
    input  logic                                                 row_writer_valid_i,
    input  addr_t                                                row_writer_region_i,
    input  coord_t                                               row_writer_row_i,
    input  logic       [ $clog2(NumOffsets)-1:0]                 row_writer_offset_index_i,
    input  logic                                                 row_writer_ctx_first_i,
    input  logic                                                 row_writer_ctx_last_i,
    output logic                                                 writer_row_pop_o,
    // Encoded data
    input  logic       [$clog2(BeatDepth+1)-1:0]                 encoder_writer_beat_count_i,
    input  beat_t                                                encoder_writer_beat_i,
    output logic                                                 writer_encoder_beat_pop_o,
    input  logic                                                 encoder_writer_record_valid_i,
    input  logic       [        NumChannels-1:0][CountWidth-1:0] encoder_writer_counts_i,
    input  logic       [     PacketLenWidth-1:0]                 encoder_writer_data_beats_i,
    output logic                                                 writer_encoder_record_pop_o,
    // DMA write client
    output logic                                                 writer_dma_req_valid_o,
    input  logic                                                 dma_writer_req_ready_i,
    output dma_req_t                                             writer_dma_req_o,
    output logic                                                 writer_dma_data_valid_o,
    input  logic                                                 dma_writer_data_ready_i,
    output dma_wdata_t                                           writer_dma_data_o,
    output logic                                                 writer_idle_o
);

  localparam int unsigned EntriesPerBeat = BeatWidth / 32;
  // A context of 32 rows starting at row 4n + 3 touches nine directory beats
  localparam int unsigned DirectoryBeats = MaxTileRows / EntriesPerBeat + 1;
  localparam int unsigned DirectoryEntries = DirectoryBeats * EntriesPerBeat;
  localparam int unsigned DirectoryIndexWidth = $clog2(DirectoryEntries);

  typedef enum logic [3:0] {
    WriterRowStart,
    WriterRowWait,
    WriterRequest,
    WriterData,
    WriterRowDone,
    WriterDirectoryRequest,
    WriterDirectoryData
  } writer_state_e;

  // What the current request carries
  typedef enum logic [1:0] {
    SendChunk,
    SendPacket,
    SendTail,
    SendHeader
  } send_kind_e;

  writer_state_e state_q;
  send_kind_e kind_q;
  logic [RegionOffsetWidth-1:0] offset_q[NumOffsets];
  logic [RegionOffsetWidth-1:0] row_offset_q;
  addr_t packet_addr_q;
  logic [PacketLenWidth-1:0] sent_q;
  dma_req_t row_request;
  logic [PacketLenWidth:0] beats_left_q;
  logic header_pending_q;

  logic [31:0] directory_q[DirectoryEntries];
  logic [DirectoryEntries-1:0] directory_valid_q;
  addr_t directory_region_q;
  logic [CoordWidth-3:0] directory_first_q;
  logic [CoordWidth-3:0] directory_last_q;
  logic [3:0] directory_beat_q;
  logic [3:0] directory_beats;

  logic [RegionOffsetWidth-1:0] start_offset;
  logic [PacketLenWidth:0] remaining;
  logic [PacketLenWidth-1:0] packet_length;
  logic data_fire;
  logic send_header;
  logic [DirectoryIndexWidth-1:0] directory_index;

  assign start_offset = (row_writer_row_i == '0) ? RegionOffsetWidth'(directory_beats_i) :
      offset_q[row_writer_offset_index_i];
  assign remaining = {1'b0, encoder_writer_data_beats_i} - {1'b0, sent_q};
  assign packet_length = encoder_writer_data_beats_i + 1'b1;
  assign data_fire = writer_dma_data_valid_o && dma_writer_data_ready_i;
  assign send_header = header_pending_q;
  assign directory_index = DirectoryIndexWidth'(row_writer_row_i - {directory_first_q, 2'b00});

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= WriterRowStart;
      kind_q <= SendChunk;
      sent_q <= '0;
      beats_left_q <= '0;
      header_pending_q <= 1'b0;
      directory_valid_q <= '0;
      directory_beat_q <= '0;
    end else if (core_all_clear_i) begin
      state_q <= WriterRowStart;
      kind_q <= SendChunk;
      sent_q <= '0;
      beats_left_q <= '0;
      header_pending_q <= 1'b0;
      directory_valid_q <= '0;
      directory_beat_q <= '0;
    end else begin
      unique case (state_q)
        WriterRowStart: begin
          if (row_writer_valid_i) begin
            state_q <= WriterRowWait;
            sent_q  <= '0;
            if (row_writer_ctx_first_i) begin
              directory_valid_q <= '0;
            end
          end
        end

        WriterRowWait: begin
          if (encoder_writer_record_valid_i) begin
            state_q <= WriterRequest;
            if (sent_q == '0) begin
              kind_q <= SendPacket;
              beats_left_q <= {1'b0, packet_length};
              header_pending_q <= 1'b1;
            end else if (remaining != '0) begin
              kind_q <= SendTail;
              beats_left_q <= remaining;
            end else begin
              kind_q <= SendHeader;
              beats_left_q <= 1;
              header_pending_q <= 1'b1;
            end
          end else if (32'(encoder_writer_beat_count_i) >= MaxBurstBeats) begin
            state_q <= WriterRequest;
            kind_q <= SendChunk;
            beats_left_q <= (PacketLenWidth + 1)'(MaxBurstBeats);
          end
        end

        WriterRequest: begin
          if (dma_writer_req_ready_i) begin
            state_q <= WriterData;
          end
        end

        WriterData: begin
          if (data_fire) begin
            header_pending_q <= 1'b0;
            beats_left_q <= beats_left_q - 1'b1;
            if (!send_header) begin
              sent_q <= sent_q + 1'b1;
            end
            if (beats_left_q == 1) begin
              unique case (kind_q)
                SendChunk: state_q <= WriterRowWait;
                SendTail: begin
                  state_q <= WriterRequest;
                  kind_q <= SendHeader;
                  beats_left_q <= 1;
                  header_pending_q <= 1'b1;
                end
                default:   state_q <= WriterRowDone;
              endcase
            end
          end
        end

        WriterRowDone: begin
          directory_valid_q[directory_index] <= 1'b1;
          if (row_writer_ctx_last_i) begin
            state_q <= WriterDirectoryRequest;
          end else begin
            state_q <= WriterRowStart;
          end
        end

        WriterDirectoryRequest: begin
          if (dma_writer_req_ready_i) begin
            state_q <= WriterDirectoryData;
            directory_beat_q <= '0;
          end
        end

        WriterDirectoryData: begin
          if (data_fire) begin
            directory_beat_q <= directory_beat_q + 1'b1;
            if (directory_beat_q == directory_beats - 1'b1) begin
              state_q <= WriterRowStart;
            end
          end
        end

        default: state_q <= WriterRowStart;
      endcase
    end
  end

  // Row start: packet place and directory context
  always_ff @(posedge clk_i) begin
    if (state_q == WriterRowStart && row_writer_valid_i) begin
      row_offset_q  <= start_offset;
      packet_addr_q <= row_writer_region_i + addr_t'({start_offset, 4'b0});
      if (row_writer_ctx_first_i) begin
        directory_region_q <= row_writer_region_i;
        directory_first_q  <= row_writer_row_i[CoordWidth-1:2];
      end
    end
    if (state_q == WriterRowDone) begin
      directory_q[directory_index] <= {packet_length, row_offset_q};
      offset_q[row_writer_offset_index_i] <= row_offset_q + RegionOffsetWidth'(packet_length);
      directory_last_q <= row_writer_row_i[CoordWidth-1:2];
    end
  end

  // Request of the current row
  always_comb begin
    unique case (kind_q)
      SendPacket: row_request = '{addr: packet_addr_q, beats: DmaLenWidth'(packet_length)};
      SendHeader: row_request = '{addr: packet_addr_q, beats: DmaLenWidth'(1)};
      default:
      row_request = '{
          addr: packet_addr_q + addr_t'({sent_q, 4'b0}) + addr_t'(BeatBytes),
          beats: DmaLenWidth'(beats_left_q)
      };
    endcase
  end

  always_comb begin
    directory_beats = 4'(directory_last_q - directory_first_q) + 1'b1;
  end

  assign writer_dma_req_valid_o = (state_q == WriterRequest) || (state_q == WriterDirectoryRequest);
  assign writer_dma_req_o = (state_q == WriterDirectoryRequest) ?
      '{
          addr: directory_region_q + addr_t'({directory_first_q, 4'b0}),
          beats: DmaLenWidth'(directory_beats)
      }
      : row_request;

  // Data beats
  beat_t directory_data;
  strb_t directory_strb;

  // Entries past the map's last row are written as zero, once, with the beat that holds that row
  always_comb begin
    logic [SizeWidth-1:0] beat_row;
    logic holds_last_row;
    beat_row = (SizeWidth'(directory_first_q) + SizeWidth'(directory_beat_q)) << 2;
    holds_last_row = 1'b0;
    for (int entry = 0; entry < EntriesPerBeat; entry++) begin
      if ((beat_row | SizeWidth'(entry)) == out_height_i - 8'd1 &&
          directory_valid_q[DirectoryIndexWidth'(directory_beat_q * EntriesPerBeat + entry)]) begin
        holds_last_row = 1'b1;
      end
    end
    for (int entry = 0; entry < EntriesPerBeat; entry++) begin
      logic [DirectoryIndexWidth-1:0] index;
      logic past_end;
      index = DirectoryIndexWidth'(directory_beat_q * EntriesPerBeat + entry);
      past_end = holds_last_row && (beat_row | SizeWidth'(entry)) >= out_height_i;
      directory_data[entry*32+:32] = past_end ? '0 : directory_q[index];
      directory_strb[entry*4+:4] = {4{directory_valid_q[index] || past_end}};
    end
  end

  assign writer_dma_data_valid_o = (state_q == WriterData) || (state_q == WriterDirectoryData);

  always_comb begin
    if (state_q == WriterDirectoryData) begin
      writer_dma_data_o = '{
          data: directory_data,
          strb: directory_strb,
          last: (directory_beat_q == directory_beats - 1'b1)
      };
    end else begin
      writer_dma_data_o = '{
          data: send_header ? beat_t'(encoder_writer_counts_i) : encoder_writer_beat_i,
          strb: '1,
          last: (beats_left_q == 1)
      };
    end
  end

  assign writer_encoder_beat_pop_o = (state_q == WriterData) && data_fire && !send_header;
  assign writer_encoder_record_pop_o = (state_q == WriterRowDone);
  assign writer_row_pop_o = (state_q == WriterRowDone);

  assign writer_idle_o = (state_q == WriterRowStart) && !row_writer_valid_i;

endmodule
