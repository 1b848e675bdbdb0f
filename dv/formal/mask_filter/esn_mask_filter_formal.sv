// Proof harness for the mask filter: one tracked output position and one tracked event
module esn_mask_filter_formal
  import esn_pkg::*;
#(
    parameter int unsigned Streams = 4,
    parameter int unsigned UsedRows = 4,
    parameter int unsigned UsedCols = 16
) (
    input logic                                         clk_i,
    input logic                                         clear_i,
    // Mask loader
    input logic                                         tile_start_i,
    input logic                                         tile_slot_i,
    input logic                                         entry_valid_i,
    input mask_entry_t                                  entry_i,
    // Events from im2col and the accumulator's ready
    input logic                                         event_bundle_valid_i,
    input logic                     [IssueWidth-1:0]    event_valid_i,
    input out_event_t               [IssueWidth-1:0]    event_i,
    input logic                                         pair_end_i,
    input pair_tag_t                                    tag_i,
    input logic                                         accum_ready_i
);

  // Column vector bits above the streams are free in the design, and the harness uses two of
  // them to mark the tracked event and the events that follow it
  localparam int unsigned TrackedBit = Streams;
  localparam int unsigned AfterBit = Streams + 1;

  // Reset in the first cycle only
  logic rst_n_q = 1'b0;
  always_ff @(posedge clk_i) rst_n_q <= 1'b1;

  // Tracked position, chosen by the solver and held
  logic tracked_slot;
  logic [TileRowWidth-1:0] tracked_row;
  coord_t tracked_col;
  logic [$clog2(UsedRows):0] tracked_addr;

  always_ff @(posedge clk_i) begin
    tracked_slot <= tracked_slot;
    tracked_row  <= tracked_row;
    tracked_col  <= tracked_col;
  end

  assign tracked_addr = {tracked_slot, tracked_row[$clog2(UsedRows)-1:0]};

  always_comb begin
    assume (32'(tracked_row) < UsedRows);
    assume (32'(tracked_col) < UsedCols);
  end

  // Design
  layer_cfg_t cfg;
  logic filter_ready;
  logic out_valid;
  logic [IssueWidth-1:0] out_event_valid;
  psum_event_t [IssueWidth-1:0] out_event;
  logic out_pair_end;
  pair_tag_t out_tag;

  // Not read by the filter
  assign cfg = '0;

  esn_mask_filter #(
      .MapSize (UsedCols),
      .TileRows(UsedRows)
  ) u_filter (
      .clk_i                      (clk_i),
      .rst_ni                     (rst_n_q),
      .core_all_clear_i           (clear_i),
      .seq_all_cfg_i              (cfg),
      .mbuf_filter_tile_start_i   (tile_start_i),
      .mbuf_filter_tile_slot_i    (tile_slot_i),
      .mbuf_filter_entry_valid_i  (entry_valid_i),
      .mbuf_filter_entry_i        (entry_i),
      .im2col_filter_valid_i      (event_bundle_valid_i),
      .filter_im2col_ready_o      (filter_ready),
      .im2col_filter_event_valid_i(event_valid_i),
      .im2col_filter_event_i      (event_i),
      .im2col_filter_pair_end_i   (pair_end_i),
      .im2col_filter_tag_i        (tag_i),
      .filter_accum_valid_o       (out_valid),
      .accum_filter_ready_i       (accum_ready_i),
      .filter_accum_event_valid_o (out_event_valid),
      .filter_accum_event_o       (out_event),
      .filter_accum_pair_end_o    (out_pair_end),
      .filter_accum_tag_o         (out_tag)
  );

  // Mask loader: entries of a started slot numbered from 0 in ascending (row, col) order
  logic [NumTileSlots-1:0] started_q;
  logic loading_slot_q;
  logic [NumTileSlots-1:0][EntryCountWidth-1:0] next_ordinal_q;
  logic [NumTileSlots-1:0][TileRowWidth+CoordWidth-1:0] last_position_q;

  always_ff @(posedge clk_i) begin
    if (!rst_n_q || clear_i) begin
      started_q <= '0;
    end else begin
      if (entry_valid_i) begin
        next_ordinal_q[entry_i.tile_slot] <= next_ordinal_q[entry_i.tile_slot]
            + EntryCountWidth'(1);
        last_position_q[entry_i.tile_slot] <= {entry_i.row, entry_i.col};
      end
      if (tile_start_i) begin
        started_q[tile_slot_i] <= 1'b1;
        next_ordinal_q[tile_slot_i] <= '0;
        loading_slot_q <= tile_slot_i;
      end
    end
  end

  always_comb begin
    if (tile_start_i && entry_valid_i) assume (entry_i.tile_slot != tile_slot_i);
    if (entry_valid_i) begin
      assume (started_q[entry_i.tile_slot] && entry_i.tile_slot == loading_slot_q);
      assume (next_ordinal_q[entry_i.tile_slot] < EntryCountWidth'(MaxTileEntries));
      assume (entry_i.ordinal == ordinal_t'(next_ordinal_q[entry_i.tile_slot]));
      assume (32'(entry_i.row) < UsedRows && 32'(entry_i.col) < UsedCols);
      if (next_ordinal_q[entry_i.tile_slot] != '0) begin
        assume ({entry_i.row, entry_i.col} > last_position_q[entry_i.tile_slot]);
      end
    end
  end

  // Pairs of a tile slot: a slot's masks change only while the filter holds nothing of it
  logic [NumTileSlots-1:0] pair_open_q;
  logic [NumTileSlots-1:0][2:0] pair_ends_inside_q;
  logic in_fire;
  logic out_fire;

  assign in_fire  = event_bundle_valid_i && filter_ready;
  assign out_fire = out_valid && accum_ready_i;

  always_ff @(posedge clk_i) begin
    if (!rst_n_q || clear_i) begin
      pair_open_q <= '0;
      pair_ends_inside_q <= '0;
    end else begin
      for (int slot = 0; slot < NumTileSlots; slot++) begin
        logic [2:0] ends;
        ends = pair_ends_inside_q[slot];
        if (in_fire && 32'(tag_i.tile_slot) == slot) begin
          pair_open_q[slot] <= !pair_end_i;
          if (pair_end_i) ends = ends + 3'd1;
        end
        if (out_fire && out_pair_end && 32'(out_tag.tile_slot) == slot) ends = ends - 3'd1;
        pair_ends_inside_q[slot] <= ends;
      end
    end
  end

  // Bundles are held until taken and carry positions the loader could have sent
  logic held_q;
  logic [IssueWidth-1:0] held_event_valid_q;
  out_event_t [IssueWidth-1:0] held_event_q;
  logic held_pair_end_q;
  pair_tag_t held_tag_q;

  always_ff @(posedge clk_i) begin
    held_q <= rst_n_q && !clear_i && event_bundle_valid_i && !filter_ready;
    held_event_valid_q <= event_valid_i;
    held_event_q <= event_i;
    held_pair_end_q <= pair_end_i;
    held_tag_q <= tag_i;
  end

  always_comb begin
    if (held_q) begin
      assume (event_bundle_valid_i && event_valid_i == held_event_valid_q
              && event_i == held_event_q && pair_end_i == held_pair_end_q && tag_i == held_tag_q);
    end
    if (event_bundle_valid_i) begin
      assume (event_valid_i != '0 || pair_end_i);
      for (int k = 0; k < IssueWidth; k++) begin
        assume (32'(event_i[k].row) < UsedRows && 32'(event_i[k].col) < UsedCols);
      end
    end
    for (int slot = 0; slot < NumTileSlots; slot++) begin
      if ((tile_start_i && 32'(tile_slot_i) == slot)
          || (entry_valid_i && 32'(entry_i.tile_slot) == slot)) begin
        assume (!pair_open_q[slot] && pair_ends_inside_q[slot] == '0);
        assume (!(event_bundle_valid_i && 32'(tag_i.tile_slot) == slot));
      end
    end
  end

  // Mask entry of the tracked position since the tracked slot's last tile start
  logic tracked_present_q;
  ordinal_t tracked_ordinal_q;

  always_ff @(posedge clk_i) begin
    if (!rst_n_q || clear_i) begin
      tracked_present_q <= 1'b0;
    end else begin
      if (tile_start_i && tile_slot_i == tracked_slot) tracked_present_q <= 1'b0;
      if (entry_valid_i && entry_i.tile_slot == tracked_slot && entry_i.row == tracked_row
          && entry_i.col == tracked_col) begin
        tracked_present_q <= 1'b1;
        tracked_ordinal_q <= entry_i.ordinal;
      end
    end
  end

  // Tracked event: the marked one, which must sit at the tracked position. Events before it
  // carry neither mark and events after it carry the after mark.
  logic tracked_in_q;
  logic tracked_hit_q;
  logic tracked_out_q;

  always_comb begin
    logic seen;
    seen = tracked_in_q;
    if (event_bundle_valid_i) begin
      for (int k = 0; k < IssueWidth; k++) begin
        if (event_valid_i[k]) begin
          assume (event_i[k].cols[7:AfterBit+1] == '0);
          assume (event_i[k].cols[AfterBit] == seen);
          if (event_i[k].cols[TrackedBit]) begin
            assume (!seen && tag_i.tile_slot == tracked_slot && event_i[k].row == tracked_row
                    && event_i[k].col == tracked_col);
            seen = 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_n_q || clear_i) begin
      tracked_in_q  <= 1'b0;
      tracked_out_q <= 1'b0;
    end else begin
      if (in_fire) begin
        for (int k = 0; k < IssueWidth; k++) begin
          if (event_valid_i[k] && event_i[k].cols[TrackedBit]) begin
            tracked_in_q  <= 1'b1;
            tracked_hit_q <= tracked_present_q;
          end
        end
      end
      if (out_fire) begin
        for (int k = 0; k < IssueWidth; k++) begin
          if (out_event_valid[k] && out_event[k].cols[TrackedBit]) tracked_out_q <= 1'b1;
        end
      end
    end
  end

  // The tracked event leaves exactly when its position has an entry, with that entry's ordinal,
  // and in order with the events around it
  always_comb begin
    if (rst_n_q && !clear_i && out_valid) begin
      logic gone;
      gone = tracked_out_q;
      for (int k = 0; k < IssueWidth; k++) begin
        if (out_event_valid[k]) begin
          assert (out_event[k].cols[7:AfterBit+1] == '0);
          if (out_event[k].cols[TrackedBit]) begin
            assert (tracked_in_q && tracked_hit_q && !gone);
            assert (out_event[k].ordinal == tracked_ordinal_q);
            assert (!out_event[k].cols[AfterBit]);
            gone = 1'b1;
          end else if (out_event[k].cols[AfterBit]) begin
            assert (tracked_in_q && (gone || !tracked_hit_q));
          end else begin
            assert (!gone);
          end
        end
      end
    end
  end

`ifdef ESN_COVER
  // Reachability: the tracked event leaves as the third entry of its tile, behind a held output
  logic stalled_q;

  always_ff @(posedge clk_i) stalled_q <= out_valid && !accum_ready_i;

  always_comb begin
    for (int k = 0; k < IssueWidth; k++) begin
      cover (rst_n_q && !clear_i && out_fire && stalled_q && out_event_valid[k]
             && out_event[k].cols[TrackedBit] && tracked_ordinal_q == ordinal_t'(2));
    end
  end
`endif

  // Induction helpers. They tie the filter's index and lookup pipeline to the harness's view of
  // the loader and of the tracked event, and are proved with the properties above.
  localparam int unsigned Stages = 4;
  localparam int unsigned Slots = Stages * IssueWidth;

  typedef logic [UsedCols-1:0] row_bits_t;

  function automatic logic [OrdinalWidth-1:0] ones_below(row_bits_t bits, coord_t col);
    logic [OrdinalWidth-1:0] count;
    count = '0;
    for (int bit_index = 0; bit_index < UsedCols; bit_index++) begin
      if (coord_t'(bit_index) < col) count += OrdinalWidth'(bits[bit_index]);
    end
    return count;
  endfunction

  function automatic logic [OrdinalWidth-1:0] ones(row_bits_t bits);
    logic [OrdinalWidth-1:0] count;
    count = '0;
    for (int bit_index = 0; bit_index < UsedCols; bit_index++) begin
      count += OrdinalWidth'(bits[bit_index]);
    end
    return count;
  endfunction

  // Index state of the tracked row as it will be after the pending start and entry
  logic pending_start;
  logic pending_entry;
  logic present_next;
  row_bits_t word;
  row_bits_t word_next;
  ordinal_t base_next;

  assign word = u_filter.u_bitmap_ram.word_q;
  assign pending_start = u_filter.start_q && u_filter.start_slot_q == tracked_slot;
  assign pending_entry = u_filter.entry_valid_q && u_filter.entry_tile_slot_q == tracked_slot
      && u_filter.entry_row_q == tracked_row;
  assign present_next = pending_entry
      || (u_filter.row_present_q[tracked_slot][tracked_row] && !pending_start);
  assign word_next = pending_entry ? u_filter.build_bits_d : word;
  assign base_next = pending_entry && !u_filter.build_same_row ? u_filter.entry_ordinal_q
      : u_filter.row_base_q[tracked_slot][tracked_row];

  // Events of every stage, oldest first: output, stage 3, stage 2, stage 1
  logic [Slots-1:0] slot_valid;
  logic [Slots-1:0] slot_tile;
  col_vec_t [Slots-1:0] slot_cols;
  logic [Stages-1:0] stage_valid;
  logic [Stages-1:0] stage_tile;
  logic [Stages-1:0] stage_pair_end;

  always_comb begin
    stage_valid = {u_filter.s1_valid_q, u_filter.s2_valid_q, u_filter.s3_valid_q, out_valid};
    stage_tile = {
      u_filter.s1_tag_q.tile_slot,
      u_filter.s2_tag_q.tile_slot,
      u_filter.s3_tag_q.tile_slot,
      out_tag.tile_slot
    };
    stage_pair_end = {
      u_filter.s1_pair_end_q, u_filter.s2_pair_end_q, u_filter.s3_pair_end_q, out_pair_end
    };
    for (int k = 0; k < IssueWidth; k++) begin
      slot_valid[k] = out_valid && out_event_valid[k];
      slot_cols[k] = out_event[k].cols;
      slot_valid[IssueWidth+k] = u_filter.s3_valid_q && u_filter.s3_event_valid_q[k];
      slot_cols[IssueWidth+k] = u_filter.s3_cols_q[k];
      slot_valid[2*IssueWidth+k] = u_filter.s2_valid_q && u_filter.s2_event_valid_q[k];
      slot_cols[2*IssueWidth+k] = u_filter.s2_cols_q[k];
      slot_valid[3*IssueWidth+k] = u_filter.s1_valid_q && u_filter.s1_event_valid_q[k];
      slot_cols[3*IssueWidth+k] = u_filter.s1_event_q[k].cols;
    end
    for (int stage = 0; stage < Stages; stage++) begin
      for (int k = 0; k < IssueWidth; k++) slot_tile[stage*IssueWidth+k] = stage_tile[stage];
    end
  end

  // Mark rank of an event: none 0, tracked 1, after 2
  logic [Slots-1:0][1:0] slot_rank;
  logic [Slots-1:0] slot_tracked;
  logic [$clog2(Slots+1)-1:0] tracked_count;

  always_comb begin
    tracked_count = '0;
    for (int index = 0; index < Slots; index++) begin
      slot_tracked[index] = slot_valid[index] && slot_cols[index][TrackedBit];
      slot_rank[index] = slot_cols[index][AfterBit] ? 2'd2 : slot_cols[index][TrackedBit] ? 2'd1
          : 2'd0;
      tracked_count += ($bits(tracked_count))'(slot_tracked[index]);
    end
  end

  always_comb begin
    if (rst_n_q) begin
      // Index build
      assert (tracked_present_q == (present_next && word_next[tracked_col]));
      if (tracked_present_q) begin
        assert (base_next + ones_below(word_next, tracked_col) == tracked_ordinal_q);
      end
      if (u_filter.build_valid_q && u_filter.build_slot_q == tracked_slot
          && u_filter.build_row_q == tracked_row) begin
        assert (u_filter.build_bits_q == word);
      end
      if (u_filter.build_valid_q) assert (32'(u_filter.build_row_q) < UsedRows);
      if (u_filter.last_valid_q) assert (32'(u_filter.last_row_q) < UsedRows);
      if (u_filter.entry_valid_q) begin
        assert (32'(u_filter.entry_row_q) < UsedRows && 32'(u_filter.entry_col_q) < UsedCols);
        assert (started_q[u_filter.entry_tile_slot_q]);
        assert (last_position_q[u_filter.entry_tile_slot_q]
                == {u_filter.entry_row_q, u_filter.entry_col_q});
        assert (next_ordinal_q[u_filter.entry_tile_slot_q]
                == EntryCountWidth'(u_filter.entry_ordinal_q) + EntryCountWidth'(1));
        if (u_filter.build_same_row) begin
          assert ((u_filter.build_bits_q >> u_filter.entry_col_q) == '0);
          assert (u_filter.row_base_q[u_filter.entry_tile_slot_q][u_filter.entry_row_q]
                  + ones(u_filter.build_bits_q) == u_filter.entry_ordinal_q);
        end
      end else if (u_filter.build_valid_q
                   && !(u_filter.start_q && u_filter.start_slot_q == u_filter.build_slot_q)) begin
        assert (started_q[u_filter.build_slot_q]);
        assert (u_filter.row_present_q[u_filter.build_slot_q][u_filter.build_row_q]);
        assert (u_filter.row_base_q[u_filter.build_slot_q][u_filter.build_row_q]
                + ones(u_filter.build_bits_q)
                == ordinal_t'(next_ordinal_q[u_filter.build_slot_q]));
        assert (last_position_q[u_filter.build_slot_q][TileRowWidth+CoordWidth-1:CoordWidth]
                == u_filter.build_row_q);
        assert ((u_filter.build_bits_q >> last_position_q[u_filter.build_slot_q][CoordWidth-1:0])
                == row_bits_t'(1));
      end

      // A started row of the loading slot lies at or before the last entry, and the last entry's
      // row is the one under construction
      for (int slot = 0; slot < NumTileSlots; slot++) begin
        for (int row = 0; row < UsedRows; row++) begin
          if (u_filter.row_present_q[slot][row]
              && !(u_filter.start_q && 32'(u_filter.start_slot_q) == slot)) begin
            assert (started_q[slot] && next_ordinal_q[slot] != '0);
            assert (32'(last_position_q[slot][TileRowWidth+CoordWidth-1:CoordWidth]) >= row);
            if (32'(last_position_q[slot][TileRowWidth+CoordWidth-1:CoordWidth]) == row
                && 32'(loading_slot_q) == slot) begin
              assert (u_filter.entry_valid_q
                      || (u_filter.build_valid_q && 32'(u_filter.build_slot_q) == slot
                          && 32'(u_filter.build_row_q) == row));
            end
          end
        end
      end

      // Pairs held by the filter
      for (int slot = 0; slot < NumTileSlots; slot++) begin
        logic [2:0] ends_held;
        logic holds_events;
        logic open_tail;
        ends_held = '0;
        holds_events = 1'b0;
        open_tail = 1'b0;
        for (int stage = 0; stage < Stages; stage++) begin
          if (stage_valid[stage] && 32'(stage_tile[stage]) == slot) begin
            holds_events = 1'b1;
            open_tail = !stage_pair_end[stage];
            if (stage_pair_end[stage]) ends_held += 3'd1;
          end
        end
        assert (ends_held == pair_ends_inside_q[slot]);
        if (open_tail) assert (pair_open_q[slot]);
        if (holds_events) begin
          assert (!(u_filter.start_q && 32'(u_filter.start_slot_q) == slot));
          assert (!(u_filter.entry_valid_q && 32'(u_filter.entry_tile_slot_q) == slot));
        end
      end

      // Positions in the pipeline lie in the used range
      for (int k = 0; k < IssueWidth; k++) begin
        if (u_filter.s1_valid_q && u_filter.s1_event_valid_q[k]) begin
          assert (32'(u_filter.s1_event_q[k].row) < UsedRows);
          assert (32'(u_filter.s1_event_q[k].col) < UsedCols);
        end
        if (u_filter.s2_valid_q && u_filter.s2_event_valid_q[k]) begin
          assert (32'(u_filter.s2_col_q[k]) < UsedCols);
        end
      end

      // Marks: at most one tracked event, ranks ascend from the oldest event, and no mark
      // before the tracked event has entered
      for (int index = 0; index < Slots; index++) begin
        if (slot_valid[index]) begin
          assert (slot_cols[index][7:AfterBit+1] == '0);
          assert (!(slot_cols[index][TrackedBit] && slot_cols[index][AfterBit]));
          if (!tracked_in_q) assert (slot_rank[index] == 2'd0);
          if (tracked_out_q) assert (slot_rank[index] == 2'd2);
          for (int later = index + 1; later < Slots; later++) begin
            if (slot_valid[later]) assert (slot_rank[later] >= slot_rank[index]);
          end
        end
      end
      if (tracked_out_q) assert (tracked_in_q && tracked_hit_q);
      assert (tracked_count <= 1);
      if (tracked_out_q) assert (tracked_count == '0);
      if (tracked_in_q && !tracked_out_q && tracked_hit_q) assert (tracked_count == 1);
      if (tracked_count != '0) assert (tracked_in_q && !tracked_out_q);

      // The tracked event's lookup
      if (tracked_count != '0) begin
        assert (tracked_hit_q == tracked_present_q);
        for (int k = 0; k < IssueWidth; k++) begin
          if (slot_tracked[k]) begin
            assert (out_tag.tile_slot == tracked_slot);
            assert (out_event[k].ordinal == tracked_ordinal_q);
          end
          if (slot_tracked[IssueWidth+k]) begin
            assert (u_filter.s3_tag_q.tile_slot == tracked_slot);
            assert (tracked_hit_q && u_filter.s3_ordinal[k] == tracked_ordinal_q);
          end
          if (slot_tracked[2*IssueWidth+k]) begin
            assert (u_filter.s2_tag_q.tile_slot == tracked_slot);
            assert (u_filter.s2_col_q[k] == tracked_col);
            assert (u_filter.s2_present_q[k] == u_filter.row_present_q[tracked_slot][tracked_row]);
            assert (u_filter.s2_base_q[k] == u_filter.row_base_q[tracked_slot][tracked_row]);
            assert ((u_filter.s2_use_read_q[k] ? row_bits_t'(u_filter.bitmap_read_data)
                     : row_bits_t'(u_filter.row_cache_q)) == word);
          end
          if (slot_tracked[3*IssueWidth+k]) begin
            assert (u_filter.s1_tag_q.tile_slot == tracked_slot);
            assert (u_filter.s1_event_q[k].row == tracked_row);
            assert (u_filter.s1_event_q[k].col == tracked_col);
          end
        end
        if (!tracked_hit_q) assert ((slot_tracked[2*IssueWidth-1:0]) == '0);
      end

      // Row cache: the most recent read, in the read register until stage 2 moves on
      if (u_filter.last_valid_q && u_filter.last_slot_q == tracked_slot
          && u_filter.last_row_q == tracked_row) begin
        assert ((u_filter.s2_valid_q && u_filter.s2_read_q ? row_bits_t'(u_filter.bitmap_read_data)
                 : row_bits_t'(u_filter.row_cache_q)) == word);
      end
    end
  end

endmodule
