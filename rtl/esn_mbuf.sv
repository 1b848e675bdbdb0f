// Tile mask loader. For each load we read every group's mask entries of the tile through the
// DMA and hand them to the groups in ordinal order, one entry per group per cycle. Each group
// owns a 64-beat slice of a shared beat RAM, and reads are requested in chunks only when the
// slice has room for every beat of the chunk. Beats return in request order, so a small FIFO of
// group numbers steers them to their slices.
module esn_mbuf
  import esn_pkg::*;
(
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        core_all_clear_i,
    input  layer_cfg_t                  seq_all_cfg_i,
    input  logic                        seq_mbuf_load_valid_i,
    output logic                        mbuf_seq_load_ready_o,
    input  mbuf_load_t                  seq_mbuf_load_i,
    output logic                        mbuf_seq_load_done_o,
    // DMA read client (RdMask)
    output logic                        mbuf_dma_read_req_valid_o,
    input  logic                        dma_mbuf_read_req_ready_i,
    output dma_req_t                    mbuf_dma_read_req_o,
    input  logic                        dma_mbuf_read_valid_i,
    input  logic                        dma_mbuf_read_last_i,
    input  beat_t                       dma_mbuf_read_data_i,
    // Per group: tile start, then the tile's entries in ordinal order
    output logic        [NumGroups-1:0] mbuf_group_tile_start_o,
    output logic                        mbuf_group_tile_slot_o,
    output logic        [NumGroups-1:0] mbuf_group_entry_valid_o,
    output mask_entry_t [NumGroups-1:0] mbuf_group_entry_o
);

  localparam int unsigned EntriesPerBeat = BeatWidth / 32;
  localparam int unsigned SlotWidth = $clog2(EntriesPerBeat);
  localparam int unsigned RingBeats = 64;
  localparam int unsigned RingWidth = $clog2(RingBeats);
  localparam int unsigned RingCountWidth = $clog2(RingBeats + 1);
  localparam int unsigned ChunkBeats = 16;
  localparam int unsigned GroupWidth = $clog2(NumGroups);
  localparam int unsigned BeatCountWidth = $clog2(MaxTileEntries / EntriesPerBeat + 2);
  localparam int unsigned ReturnDepth = 16;
  localparam int unsigned ReturnWidth = $clog2(ReturnDepth);
  localparam int unsigned SetupSteps = BlockWidth;
  localparam int unsigned StepWidth = $clog2(SetupSteps);

  typedef logic [GroupWidth-1:0] group_t;
  typedef logic [BeatCountWidth-1:0] beat_count_t;
  typedef logic [RingCountWidth-1:0] ring_count_t;
  typedef logic [RingWidth-1:0] ring_ptr_t;

  typedef enum logic [1:0] {
    StateIdle,
    StateSetup,
    StateRun
  } state_e;

  logic clear;
  assign clear = core_all_clear_i;

  // Load state
  state_e                                      state_q;
  logic   [StepWidth-1:0]                      step_q;
  logic                                        load_tile_slot_q;
  coord_t                                      load_row_first_q;
  logic   [NumGroups-1:0]                      load_exists_q;
  logic   [NumGroups-1:0][     BlockWidth-1:0] load_ob_q;
  logic   [NumGroups-1:0][EntryCountWidth-1:0] load_entries_q;
  logic   [NumGroups-1:0][      SlotWidth-1:0] load_first_slot_q;
  logic   [NumGroups-1:0]                      tile_start_q;
  logic                                        load_accept;
  logic                                        setup_done;
  logic                                        all_done;
  logic                                        done_q;

  assign mbuf_seq_load_ready_o = state_q == StateIdle;
  assign load_accept = seq_mbuf_load_valid_i && mbuf_seq_load_ready_o;
  assign setup_done = state_q == StateSetup && step_q == StepWidth'(SetupSteps - 1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= StateIdle;
      step_q       <= '0;
      tile_start_q <= '0;
      done_q       <= 1'b0;
    end else if (clear) begin
      state_q      <= StateIdle;
      step_q       <= '0;
      tile_start_q <= '0;
      done_q       <= 1'b0;
    end else begin
      tile_start_q <= load_accept ? seq_mbuf_load_i.group_exists : '0;
      done_q       <= 1'b0;
      case (state_q)
        StateIdle: begin
          if (load_accept) begin
            state_q <= StateSetup;
            step_q  <= '0;
          end
        end
        StateSetup: begin
          step_q <= step_q + StepWidth'(1);
          if (setup_done) begin
            state_q <= StateRun;
          end
        end
        StateRun: begin
          if (all_done) begin
            state_q <= StateIdle;
            done_q  <= 1'b1;
          end
        end
        default: state_q <= StateIdle;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (load_accept) begin
      load_tile_slot_q <= seq_mbuf_load_i.tile_slot;
      load_row_first_q <= seq_mbuf_load_i.tile_row_first;
      load_exists_q    <= seq_mbuf_load_i.group_exists;
      load_ob_q        <= seq_mbuf_load_i.group_ob;
      load_entries_q   <= seq_mbuf_load_i.group_entries;
      for (int group = 0; group < NumGroups; group++) begin
        load_first_slot_q[group] <= seq_mbuf_load_i.group_ordinal_base[group][SlotWidth-1:0];
      end
    end
  end

  assign mbuf_group_tile_start_o = tile_start_q;
  assign mbuf_group_tile_slot_o  = load_tile_slot_q;
  assign mbuf_seq_load_done_o    = done_q;

  // Request state
  beat_count_t [NumGroups-1:0] unrequested_q;
  ring_count_t [NumGroups-1:0] credit_q;
  group_t                      round_robin_q;
  logic                        request_valid_q;
  dma_req_t                    request_q;
  group_t                      request_group_q;
  logic                        request_load;
  group_t                      request_group;
  beat_count_t                 request_beats;
  logic        [NumGroups-1:0] eligible;
  logic        [ReturnWidth:0] return_count_q;
  logic                        request_accept;

  // Per-group addresses: mask_base + ob * mask_ob_stride by shift and add over the ob bits,
  // plus the beat holding the first entry
  addr_t       [NumGroups-1:0] group_addr_q;
  beat_count_t [NumGroups-1:0] group_beats;
  lane_mask_t  [NumGroups-1:0] group_lanes_q;

  always_ff @(posedge clk_i) begin
    for (int group = 0; group < NumGroups; group++) begin
      if (load_accept) begin
        group_addr_q[group] <= seq_all_cfg_i.mask_base
            + addr_t'({seq_mbuf_load_i.group_ordinal_base[group][GlobalOrdinalWidth-1:SlotWidth],
                       4'b0000});
      end else if (state_q == StateSetup && load_ob_q[group][step_q]) begin
        group_addr_q[group] <= group_addr_q[group] + (seq_all_cfg_i.mask_ob_stride << step_q);
      end else if (request_load && request_group == group_t'(group)) begin
        group_addr_q[group] <= group_addr_q[group] + addr_t'({request_beats, 4'b0000});
      end
    end
  end

  // Lanes at or above C_out are cleared
  always_ff @(posedge clk_i) begin
    if (state_q == StateSetup && step_q == '0) begin
      for (int group = 0; group < NumGroups; group++) begin
        for (int lane = 0; lane < NumLanes; lane++) begin
          group_lanes_q[group][lane] <= ChannelWidth'({load_ob_q[group], 4'(lane)})
                                      < seq_all_cfg_i.out_channels;
        end
      end
    end
  end

  always_comb begin
    for (int group = 0; group < NumGroups; group++) begin
      // An empty group reads nothing, even when its first entry would sit mid-beat
      group_beats[group] = load_entries_q[group] == '0 ? '0 : beat_count_t'(((EntryCountWidth + 1)'(
          load_first_slot_q[group]) + (EntryCountWidth + 1)'(
          load_entries_q[group]) + (EntryCountWidth + 1)'(EntriesPerBeat - 1)) >> SlotWidth);
    end
  end

  // Read requests

  assign request_accept = request_valid_q && dma_mbuf_read_req_ready_i;

  function automatic beat_count_t chunk_beats(beat_count_t unrequested);
    return unrequested < beat_count_t'(ChunkBeats) ? unrequested : beat_count_t'(ChunkBeats);
  endfunction

  always_comb begin
    group_t candidate;
    candidate = '0;
    for (int group = 0; group < NumGroups; group++) begin
      eligible[group] = unrequested_q[group] != '0 &&
          ring_count_t'(chunk_beats(unrequested_q[group])) <= credit_q[group];
    end

    request_load  = 1'b0;
    request_group = '0;
    if (state_q == StateRun && (!request_valid_q || request_accept)
        && return_count_q < (ReturnWidth + 1)'(ReturnDepth - 1)) begin
      for (int offset = NumGroups - 1; offset >= 0; offset--) begin
        candidate = round_robin_q + group_t'(offset);
        if (eligible[candidate]) begin
          request_load  = 1'b1;
          request_group = candidate;
        end
      end
    end
    request_beats = chunk_beats(unrequested_q[request_group]);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      request_valid_q <= 1'b0;
      round_robin_q   <= '0;
    end else if (clear) begin
      request_valid_q <= 1'b0;
      round_robin_q   <= '0;
    end else begin
      if (request_load) begin
        request_valid_q <= 1'b1;
        round_robin_q   <= request_group + group_t'(1);
      end else if (request_accept) begin
        request_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (request_load) begin
      request_q.addr  <= group_addr_q[request_group];
      request_q.beats <= DmaLenWidth'(request_beats);
      request_group_q <= request_group;
    end
  end

  assign mbuf_dma_read_req_valid_o = request_valid_q;
  assign mbuf_dma_read_req_o       = request_q;

  // Group of every request in flight, in request order
  group_t [ReturnDepth-1:0] return_group_q;
  logic   [ReturnWidth-1:0] return_write_q;
  logic   [ReturnWidth-1:0] return_read_q;
  group_t                   return_group;
  logic                     return_pop;

  assign return_group = return_group_q[return_read_q];
  assign return_pop   = dma_mbuf_read_valid_i && dma_mbuf_read_last_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      return_write_q <= '0;
      return_read_q  <= '0;
      return_count_q <= '0;
    end else if (clear) begin
      return_write_q <= '0;
      return_read_q  <= '0;
      return_count_q <= '0;
    end else begin
      if (request_accept) begin
        return_write_q <= return_write_q + ReturnWidth'(1);
      end
      if (return_pop) begin
        return_read_q <= return_read_q + ReturnWidth'(1);
      end
      return_count_q <= return_count_q + (ReturnWidth + 1)'(request_accept)
                      - (ReturnWidth + 1)'(return_pop);
    end
  end

  always_ff @(posedge clk_i) begin
    if (request_accept) begin
      return_group_q[return_write_q] <= request_group_q;
    end
  end

  // Beat RAM, one slice per group
  ring_ptr_t   [NumGroups-1:0] ring_write_q;
  ring_ptr_t   [NumGroups-1:0] ring_read_q;
  ring_count_t [NumGroups-1:0] ring_count_q;
  logic                        ring_read;
  group_t                      ring_read_group;
  logic                        ring_read_valid_q;
  group_t                      ring_read_group_q;
  beat_t                       ring_read_data;

  esn_ram_1r1w #(
      .Depth (NumGroups * RingBeats),
      .Width (BeatWidth),
      .Slices(1)
  ) u_beat_ram (
      .clk_i  (clk_i),
      .re_i   (ring_read),
      .raddr_i({ring_read_group, ring_read_q[ring_read_group]}),
      .rdata_o(ring_read_data),
      .we_i   (dma_mbuf_read_valid_i),
      .waddr_i({return_group, ring_write_q[return_group]}),
      .wdata_i(dma_mbuf_read_data_i)
  );

  // Unpacking
  logic     [NumGroups-1:0]                      next_valid_q;
  beat_t    [NumGroups-1:0]                      next_beat_q;
  logic     [NumGroups-1:0]                      current_valid_q;
  beat_t    [NumGroups-1:0]                      current_beat_q;
  logic     [NumGroups-1:0][      SlotWidth-1:0] current_slot_q;
  logic     [NumGroups-1:0]                      first_beat_q;
  logic     [NumGroups-1:0][EntryCountWidth-1:0] entries_left_q;
  ordinal_t [NumGroups-1:0]                      ordinal_q;
  logic     [NumGroups-1:0]                      deliver;
  logic     [NumGroups-1:0]                      current_empties;
  logic     [NumGroups-1:0]                      current_load;
  logic     [NumGroups-1:0]                      read_wanted;

  always_comb begin
    for (int group = 0; group < NumGroups; group++) begin
      deliver[group] = state_q == StateRun && current_valid_q[group] && entries_left_q[group] != '0;
      current_empties[group] = deliver[group]
          && (current_slot_q[group] == SlotWidth'(EntriesPerBeat - 1)
              || entries_left_q[group] == EntryCountWidth'(1));
      current_load[group] = next_valid_q[group]
                         && (!current_valid_q[group] || current_empties[group]);
      read_wanted[group] = state_q == StateRun && !next_valid_q[group]
                        && !(ring_read_valid_q && ring_read_group_q == group_t'(group))
                        && ring_count_q[group] != '0;
    end

    // Fixed priority is enough here, because a group needs a beat at most every fourth cycle
    ring_read = 1'b0;
    ring_read_group = '0;
    for (int group = NumGroups - 1; group >= 0; group--) begin
      if (read_wanted[group]) begin
        ring_read = 1'b1;
        ring_read_group = group_t'(group);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      unrequested_q     <= '0;
      credit_q          <= '0;
      ring_write_q      <= '0;
      ring_read_q       <= '0;
      ring_count_q      <= '0;
      ring_read_valid_q <= 1'b0;
      ring_read_group_q <= '0;
      next_valid_q      <= '0;
      current_valid_q   <= '0;
      current_slot_q    <= '0;
      first_beat_q      <= '0;
      entries_left_q    <= '0;
      ordinal_q         <= '0;
    end else if (clear) begin
      unrequested_q     <= '0;
      credit_q          <= '0;
      ring_write_q      <= '0;
      ring_read_q       <= '0;
      ring_count_q      <= '0;
      ring_read_valid_q <= 1'b0;
      ring_read_group_q <= '0;
      next_valid_q      <= '0;
      current_valid_q   <= '0;
      current_slot_q    <= '0;
      first_beat_q      <= '0;
      entries_left_q    <= '0;
      ordinal_q         <= '0;
    end else begin
      ring_read_valid_q <= ring_read;
      ring_read_group_q <= ring_read_group;
      for (int group = 0; group < NumGroups; group++) begin
        // Tile setup
        if (setup_done) begin
          unrequested_q[group]   <= load_exists_q[group] ? group_beats[group] : '0;
          credit_q[group]        <= ring_count_t'(RingBeats);
          ring_write_q[group]    <= '0;
          ring_read_q[group]     <= '0;
          ring_count_q[group]    <= '0;
          next_valid_q[group]    <= 1'b0;
          current_valid_q[group] <= 1'b0;
          first_beat_q[group]    <= 1'b1;
          entries_left_q[group]  <= load_exists_q[group] ? load_entries_q[group] : '0;
          ordinal_q[group]       <= '0;
        end else begin
          // Requests and returned beats
          if (request_load && request_group == group_t'(group)) begin
            unrequested_q[group] <= unrequested_q[group] - request_beats;
          end
          credit_q[group] <= credit_q[group]
              - (request_load && request_group == group_t'(group)
                 ? ring_count_t'(request_beats) : '0)
              + ring_count_t'(ring_read && ring_read_group == group_t'(group));
          if (dma_mbuf_read_valid_i && return_group == group_t'(group)) begin
            ring_write_q[group] <= ring_write_q[group] + ring_ptr_t'(1);
          end
          if (ring_read && ring_read_group == group_t'(group)) begin
            ring_read_q[group] <= ring_read_q[group] + ring_ptr_t'(1);
          end
          ring_count_q[group] <= ring_count_q[group]
              + ring_count_t'(dma_mbuf_read_valid_i && return_group == group_t'(group))
              - ring_count_t'(ring_read && ring_read_group == group_t'(group));

          // Beat buffers
          if (ring_read_valid_q && ring_read_group_q == group_t'(group)) begin
            next_valid_q[group] <= 1'b1;
          end else if (current_load[group]) begin
            next_valid_q[group] <= 1'b0;
          end
          if (current_load[group]) begin
            current_valid_q[group] <= 1'b1;
            current_slot_q[group]  <= first_beat_q[group]
                                    ? load_first_slot_q[group] : '0;
            first_beat_q[group]    <= 1'b0;
          end else if (current_empties[group]) begin
            current_valid_q[group] <= 1'b0;
          end else if (deliver[group]) begin
            current_slot_q[group] <= current_slot_q[group] + SlotWidth'(1);
          end

          // Entry hand-off
          if (deliver[group]) begin
            entries_left_q[group] <= entries_left_q[group] - EntryCountWidth'(1);
            ordinal_q[group]      <= ordinal_q[group] + ordinal_t'(1);
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int group = 0; group < NumGroups; group++) begin
      if (ring_read_valid_q && ring_read_group_q == group_t'(group)) begin
        next_beat_q[group] <= ring_read_data;
      end
      if (current_load[group]) begin
        current_beat_q[group] <= next_beat_q[group];
      end
    end
  end

  assign all_done = entries_left_q == '0 && !request_valid_q && return_count_q == '0;

  // Entry output registers
  logic        [NumGroups-1:0] entry_valid_q;
  mask_entry_t [NumGroups-1:0] entry_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_valid_q <= '0;
    end else if (clear) begin
      entry_valid_q <= '0;
    end else begin
      entry_valid_q <= deliver;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int group = 0; group < NumGroups; group++) begin
      if (deliver[group]) begin
        entry_q[group].tile_slot <= load_tile_slot_q;
        entry_q[group].ordinal <= ordinal_q[group];
        entry_q[group].row       <= TileRowWidth'(
            current_beat_q[group][current_slot_q[group]*32+7+:CoordWidth] - load_row_first_q);
        entry_q[group].col <= current_beat_q[group][current_slot_q[group]*32+:CoordWidth];
        entry_q[group].lanes     <= current_beat_q[group][current_slot_q[group]*32+16+:NumLanes]
                                  & group_lanes_q[group];
      end
    end
  end

  assign mbuf_group_entry_valid_o = entry_valid_q;
  assign mbuf_group_entry_o       = entry_q;

endmodule
