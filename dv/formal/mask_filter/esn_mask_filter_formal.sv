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
  logic [TileRowWidth:0] tracked_addr;

  always_ff @(posedge clk_i) begin
    tracked_slot <= tracked_slot;
    tracked_row  <= tracked_row;
    tracked_col  <= tracked_col;
  end

  assign tracked_addr = {tracked_slot, tracked_row};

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

  esn_mask_filter u_filter (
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
      end
    end
  end

  always_comb begin
    if (tile_start_i && entry_valid_i) assume (entry_i.tile_slot != tile_slot_i);
    if (entry_valid_i) begin
      assume (started_q[entry_i.tile_slot]);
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

endmodule
