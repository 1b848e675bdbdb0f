// Shared widths, limits and interface structs

package esn_pkg;

  // Array shape
  localparam int unsigned NumGroups = 4;
  localparam int unsigned SpusPerGroup = 2;
  localparam int unsigned NumSpus = NumGroups * SpusPerGroup;
  localparam int unsigned GroupIndexWidth = $clog2(NumGroups);
  localparam int unsigned SpuIndexWidth = $clog2(SpusPerGroup);
  localparam int unsigned NumLanes = 16;
  localparam int unsigned NumStreams = 8;
  localparam int unsigned IssueWidth = 3;
  localparam int unsigned MaxBundleCols = 4;
  localparam int unsigned NumContexts = 4;
  localparam int unsigned NumTileSlots = 2;
  localparam int unsigned BatchContexts = 2;

  // Data widths
  localparam int unsigned AddrWidth = 32;
  localparam int unsigned BeatWidth = 128;
  localparam int unsigned BeatBytes = BeatWidth / 8;
  localparam int unsigned WeightWidth = 8;
  localparam int unsigned PsumWidth = 24;
  localparam int unsigned MembraneWidth = 16;
  localparam int unsigned LaneMaskWidth = NumLanes;

  // Layer limits
  localparam int unsigned MaxMapSize = 128;
  localparam int unsigned CoordWidth = 7;
  localparam int unsigned SizeWidth = 8;
  localparam int unsigned ChannelWidth = 10;
  localparam int unsigned BlockWidth = 5;
  localparam int unsigned TimestepWidth = 6;
  localparam int unsigned KernelWidth = 3;
  localparam int unsigned PadWidth = 2;
  localparam int unsigned CodeWidthWidth = 4;
  localparam int unsigned MinCodeWidth = 3;
  localparam int unsigned MaxCodeWidth = 8;
  localparam int unsigned KernelPosWidth = 6;
  localparam int unsigned PassWidth = 3;

  // Tiles, contexts and buffers
  localparam int unsigned MaxTileRows = 32;
  localparam int unsigned TileRowWidth = 5;
  localparam int unsigned MaxTileEntries = 256;
  localparam int unsigned OrdinalWidth = 8;
  localparam int unsigned EntryCountWidth = 9;
  localparam int unsigned GlobalOrdinalWidth = 15;
  localparam int unsigned PsumSubBanks = 4;
  localparam int unsigned PsumSubBankRows = MaxTileEntries / PsumSubBanks;
  localparam int unsigned MaxWindowPositions = 2048;
  localparam int unsigned MaxWindowRows = 72;
  localparam int unsigned WindowRowWidth = 7;
  localparam int unsigned SbufBanks = 8;
  localparam int unsigned SbufBankRows = 320;
  localparam int unsigned SbufBeats = SbufBanks * SbufBankRows;
  localparam int unsigned SbufAddrWidth = 12;
  localparam int unsigned SbufReadLatency = 2;
  localparam int unsigned SbufItemDepth = 16;
  localparam int unsigned WbufBlocks = 64;
  localparam int unsigned WbufSlotWidth = 6;
  localparam int unsigned WeightBlockBeats = 9;
  localparam int unsigned ResidentMaxPairs = 2 * WbufBlocks;
  localparam int unsigned PsumReadLatency = 2;
  localparam int unsigned MaxPacketBeats = 129;
  localparam int unsigned PacketLenWidth = 8;
  localparam int unsigned RegionOffsetWidth = 24;
  localparam int unsigned DmaLenWidth = 12;
  localparam int unsigned MaxBurstBeats = 16;
  localparam int unsigned BurstBeatsWidth = $clog2(MaxBurstBeats) + 1;
  localparam int unsigned MaxReadsOutstanding = 16;
  localparam int unsigned MaxWeightReadsOutstanding = 12;
  localparam int unsigned DescriptorBeats = 8;
  localparam int unsigned PsumSweepCycles = PsumSubBankRows;

  // Register-visible constants
  localparam logic [31:0] BlockId = 32'h45534E01;

  typedef logic [AddrWidth-1:0] addr_t;
  typedef logic [BeatWidth-1:0] beat_t;
  typedef logic [BeatBytes-1:0] strb_t;
  typedef logic [CoordWidth-1:0] coord_t;
  typedef logic [LaneMaskWidth-1:0] lane_mask_t;
  typedef logic [NumStreams-1:0] col_vec_t;
  typedef logic [OrdinalWidth-1:0] ordinal_t;
  typedef logic [$clog2(NumContexts)-1:0] ctx_slot_t;
  typedef logic [SbufAddrWidth-1:0] sbuf_addr_t;
  typedef logic signed [WeightWidth-1:0] weight_t;
  typedef logic signed [PsumWidth-1:0] psum_t;
  typedef logic signed [MembraneWidth-1:0] membrane_t;

  typedef enum logic [3:0] {
    ErrNone = 4'd0,
    ErrDescRange = 4'd1,
    ErrDescShape = 4'd2,
    ErrDescAlign = 4'd3,
    ErrMaskTable = 4'd4,
    ErrAxiRead = 4'd5,
    ErrAxiWrite = 4'd6,
    ErrAborted = 4'd7
  } err_code_e;

  // Descriptor fields after decoding, stable for a whole layer
  typedef struct packed {
    logic [SizeWidth-1:0] in_height;
    logic [SizeWidth-1:0] in_width;
    logic [SizeWidth-1:0] out_height;
    logic [SizeWidth-1:0] out_width;
    logic [ChannelWidth-1:0] in_channels;
    logic [ChannelWidth-1:0] out_channels;
    logic [BlockWidth:0] in_blocks;
    logic [BlockWidth:0] out_blocks;
    logic [KernelWidth-1:0] kernel;
    logic [KernelPosWidth-1:0] kernel_positions;
    logic stride2;
    logic [PadWidth-1:0] pad;
    logic [TimestepWidth-1:0] timesteps;
    logic [CodeWidthWidth-1:0] in_code_width;
    logic [CodeWidthWidth-1:0] out_code_width;
    logic [PacketLenWidth-1:0] in_packet_max;
    logic [PacketLenWidth-1:0] out_packet_max;
    logic [7:0] leak;
    logic [MembraneWidth-1:0] threshold;
    logic reset_subtract;
    logic write_membranes;
    logic classifier;
    logic last;
    logic weights_resident;
    addr_t in_base;
    addr_t in_t_stride;
    addr_t in_ib_stride;
    addr_t out_base;
    addr_t out_t_stride;
    addr_t out_ob_stride;
    addr_t weight_base;
    addr_t mask_base;
    addr_t mask_ob_stride;
    addr_t rowptr_base;
    addr_t membrane_base;
    addr_t membrane_ob_stride;
    addr_t count_base;
    addr_t next;
  } layer_cfg_t;

  // One timestep of one tile of one pass, held in a scheduler slot
  typedef struct packed {
    logic [PassWidth-1:0] pass;
    logic tile_slot;
    logic [CoordWidth-1:0] tile_row_first;
    logic [TileRowWidth:0] tile_rows;
    logic [CoordWidth-1:0] window_row_first;
    logic [WindowRowWidth-1:0] window_rows;
    logic [TimestepWidth-1:0] timestep;
    logic first_timestep;
    logic last_timestep;
    logic last_tile;
    logic [NumGroups-1:0] group_exists;
    logic [NumGroups-1:0][EntryCountWidth-1:0] group_entries;
    logic [NumGroups-1:0][GlobalOrdinalWidth-1:0] group_ordinal_base;
  } ctx_job_t;

  // One loaded S-Buffer window, one per (context, input block)
  typedef struct packed {
    ctx_slot_t ctx_slot;
    logic [BlockWidth-1:0] ib;
    logic last_ib;
    logic release_ib;
    logic release_all;
    sbuf_addr_t ring_base;
  } window_item_t;

  // Window load request from the sequencer
  typedef struct packed {
    ctx_slot_t ctx_slot;
    logic [BlockWidth-1:0] ib;
    logic last_ib;
    logic release_ib;
    logic release_all;
    addr_t region;
    logic [CoordWidth-1:0] window_row_first;
    logic [WindowRowWidth-1:0] window_rows;
  } sbuf_load_t;

  // Tile mask load request from the sequencer
  typedef struct packed {
    logic tile_slot;
    logic [CoordWidth-1:0] tile_row_first;
    logic [TileRowWidth:0] tile_rows;
    logic [NumGroups-1:0] group_exists;
    logic [NumGroups-1:0][BlockWidth-1:0] group_ob;
    logic [NumGroups-1:0][EntryCountWidth-1:0] group_entries;
    logic [NumGroups-1:0][GlobalOrdinalWidth-1:0] group_ordinal_base;
  } mbuf_load_t;

  // Row table entry in the S-Buffer ring, four per beat at the window base
  typedef struct packed {
    logic valid;
    logic [PacketLenWidth-1:0] length;
    logic [10:0] reserved;
    sbuf_addr_t ring_offset;
  } window_row_t;

  // Weight block load command, one per contiguous run of blocks
  typedef struct packed {
    logic [BlockWidth-1:0] ob;
    logic [BlockWidth-1:0] ib_first;
    logic [BlockWidth:0]   ib_count;
  } weight_cmd_t;

  // W-Buffer write, from a group's weight fetcher into one SPU
  typedef struct packed {
    logic [WbufSlotWidth-1:0] slot;
    logic [3:0] beat;
    beat_t data;
  } wbuf_write_t;

  // Mask entry broadcast to a group's SPUs and commit unit
  typedef struct packed {
    logic tile_slot;
    ordinal_t ordinal;
    logic [TileRowWidth-1:0] row;
    coord_t col;
    lane_mask_t lanes;
  } mask_entry_t;

  // Gap decoder output: output row within the tile and input column
  typedef struct packed {
    logic [TileRowWidth-1:0] row;
    coord_t col;
  } stream_pos_t;

  // Decoder FIFO entry; end_of_pair closes the stream for the current pair
  typedef struct packed {
    logic end_of_pair;
    stream_pos_t pos;
  } stream_entry_t;

  // Pair tag carried beside the events from launch to accumulator
  typedef struct packed {
    ctx_slot_t ctx_slot;
    logic tile_slot;
    logic [KernelWidth-1:0] kernel_col;
    logic ctx_end;
  } pair_tag_t;

  // Retained weights of one pair for the accumulator
  typedef struct packed {
    col_vec_t col_valid;
    logic [NumStreams-1:0][NumLanes-1:0][WeightWidth-1:0] weights;
  } pair_weights_t;

  // Aligned event from the launch unit
  typedef struct packed {
    stream_pos_t pos;
    col_vec_t cols;
  } launch_event_t;

  // Event after im2col: output position within the tile
  typedef struct packed {
    logic [TileRowWidth-1:0] row;
    coord_t col;
    col_vec_t cols;
  } out_event_t;

  // Event after the mask filter
  typedef struct packed {
    ordinal_t ordinal;
    col_vec_t cols;
  } psum_event_t;

  // Pair being run by an SPU
  typedef struct packed {
    ctx_slot_t ctx_slot;
    logic tile_slot;
    logic [BlockWidth-1:0] ib;
    logic [KernelWidth-1:0] kernel_row;
    logic [KernelWidth-1:0] kernel_col;
    logic [WbufSlotWidth-1:0] wbuf_slot;
    sbuf_addr_t ring_base;
  } pair_t;

  // Accumulator bundle fields that travel with every stage
  typedef struct packed {
    logic      valid;
    logic      pair_end;
    logic      ctx_end;
    ctx_slot_t ctx_slot;
    logic      tile_slot;
  } accum_bundle_t;

  // Commit read of one psum row from both SPUs of a group
  typedef struct packed {
    ctx_slot_t  ctx_slot;
    ordinal_t   ordinal;
    lane_mask_t lanes;
  } commit_read_t;

  // One committed row for the neuron unit
  typedef struct packed {
    ordinal_t ordinal;
    logic [TileRowWidth-1:0] row;
    coord_t col;
    lane_mask_t lanes;
    logic [NumLanes-1:0][PsumWidth-1:0] current;
  } commit_row_t;

  // Neuron output for the encoder
  typedef struct packed {
    logic [TileRowWidth-1:0] row;
    coord_t col;
    lane_mask_t spikes;
  } spike_row_t;

  // DMA client ports
  typedef struct packed {
    addr_t addr;
    logic [DmaLenWidth-1:0] beats;
  } dma_req_t;

  typedef struct packed {
    beat_t data;
    strb_t strb;
    logic  last;
  } dma_wdata_t;

  typedef logic [BurstBeatsWidth-1:0] burst_beats_t;

  localparam logic [1:0] AxiRespSlvErr = 2'b10;
  localparam logic [1:0] AxiRespDecErr = 2'b11;

  // Read clients, in arbitration priority order
  typedef enum logic [2:0] {
    RdDescriptor = 3'd0,
    RdRowptr = 3'd1,
    RdMask = 3'd2,
    RdWindow = 3'd3,
    RdWeight0 = 3'd4,
    RdWeight1 = 3'd5,
    RdWeight2 = 3'd6,
    RdWeight3 = 3'd7
  } rd_client_e;
  localparam int unsigned NumReadClients = 8;

  // Write clients: per group packets, membranes, counts, then the binner's scan
  localparam int unsigned WritesPerGroup = 3;
  localparam int unsigned WrBinner = NumGroups * WritesPerGroup;
  localparam int unsigned NumWriteClients = WrBinner + 1;

  // Event binner
  localparam int unsigned BinTimestepWidth = 5;
  localparam int unsigned BinRowBits = 2 * MaxMapSize;
  localparam int unsigned BinRegWords = 16;
  localparam int unsigned SensorRegWords = 2 * BinRegWords;

  // Registers of a chain as they stand at its end, for the sensor top's result copy
  typedef struct packed {
    err_code_e err_code;
    addr_t err_addr;
    logic stream_err;
    logic [31:0] layers_done;
    logic [31:0] malformed_rows;
    logic [63:0] cycles;
    logic [63:0] events;
    logic [63:0] adds;
  } chain_result_t;

  // Binner settings, written only while the binner is disabled
  typedef struct packed {
    logic [31:0] window;
    logic [31:0] idle;
    logic [SizeWidth-1:0] width;
    logic [SizeWidth-1:0] height;
    logic [BinTimestepWidth-1:0] last_timestep;
    logic [CodeWidthWidth-1:0] code_width;
    logic [1:0][AddrWidth-1:0] set_base;
    addr_t t_stride;
    logic [1:0][AddrWidth-1:0] chain_base;
  } bin_cfg_t;

  // Tag of a closed window: where its scan goes
  typedef struct packed {
    logic set;
    logic [BinTimestepWidth-1:0] timestep;
  } bin_window_t;

  // 24-bit saturating add
  function automatic psum_t sat_add24(psum_t a, psum_t b);
    logic signed [PsumWidth:0] sum;
    sum = {a[PsumWidth-1], a} + {b[PsumWidth-1], b};
    if (sum > $signed({2'b00, {(PsumWidth - 1) {1'b1}}})) return {1'b0, {(PsumWidth - 1) {1'b1}}};
    if (sum < $signed({2'b11, {(PsumWidth - 1) {1'b0}}})) return {1'b1, {(PsumWidth - 1) {1'b0}}};
    return sum[PsumWidth-1:0];
  endfunction

  // A burst ends at 16 beats, at the end of the request or at the 4 KB page end
  function automatic burst_beats_t burst_beats(logic [7:0] page_beat,
                                               logic [DmaLenWidth-1:0] beats_left);
    burst_beats_t page_left;
    page_left = (page_beat[7:4] == 4'hF) ?
        burst_beats_t'(MaxBurstBeats) - burst_beats_t'(page_beat[3:0]) :
        burst_beats_t'(MaxBurstBeats);
    if (beats_left < DmaLenWidth'(page_left)) return burst_beats_t'(beats_left);
    return page_left;
  endfunction

  function automatic logic axi_resp_error(logic [1:0] resp);
    return resp == AxiRespSlvErr || resp == AxiRespDecErr;
  endfunction

endpackage
