// Checks on the mask filter: entry order and handshakes
module esn_mask_filter_chk
  import esn_pkg::*;
(
    input logic                           clk_i,
    input logic                           rst_ni,
    input logic                           core_all_clear_i,
    input logic                           mbuf_filter_tile_start_i,
    input logic                           mbuf_filter_tile_slot_i,
    input logic                           mbuf_filter_entry_valid_i,
    input logic                           entry_tile_slot,
    input ordinal_t                       entry_ordinal,
    input logic        [TileRowWidth-1:0] entry_row,
    input coord_t                         entry_col,
    input logic                           im2col_filter_valid_i,
    input logic                           filter_im2col_ready_o,
    input logic        [  IssueWidth-1:0] im2col_filter_event_valid_i,
    input out_event_t  [  IssueWidth-1:0] im2col_filter_event_i,
    input logic                           im2col_filter_pair_end_i,
    input pair_tag_t                      im2col_filter_tag_i,
    input logic                           filter_accum_valid_o,
    input logic                           accum_filter_ready_i,
    input logic        [  IssueWidth-1:0] filter_accum_event_valid_o,
    input psum_event_t [  IssueWidth-1:0] filter_accum_event_o,
    input logic                           filter_accum_pair_end_o,
    input pair_tag_t                      filter_accum_tag_o
);

  // Entries of a tile slot come with ordinals 0, 1, 2 ... in ascending (row, col) order
  logic     [           NumTileSlots-1:0]                              started_q;
  ordinal_t [           NumTileSlots-1:0]                              next_ordinal_q;
  logic     [           NumTileSlots-1:0][TileRowWidth+CoordWidth-1:0] last_position_q;
  logic     [TileRowWidth+CoordWidth-1:0]                              entry_position;

  assign entry_position = {entry_row, entry_col};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      started_q       <= '0;
      next_ordinal_q  <= '0;
      last_position_q <= '0;
    end else if (core_all_clear_i) begin
      started_q       <= '0;
      next_ordinal_q  <= '0;
      last_position_q <= '0;
    end else begin
      if (mbuf_filter_entry_valid_i) begin
        next_ordinal_q[entry_tile_slot]  <= entry_ordinal + ordinal_t'(1);
        last_position_q[entry_tile_slot] <= entry_position;
      end
      if (mbuf_filter_tile_start_i) begin
        started_q[mbuf_filter_tile_slot_i]      <= 1'b1;
        next_ordinal_q[mbuf_filter_tile_slot_i] <= '0;
      end
    end
  end

  entry_after_start :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !mbuf_filter_entry_valid_i || started_q[entry_tile_slot]);

  entry_ordinal_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !mbuf_filter_entry_valid_i || entry_ordinal == next_ordinal_q[entry_tile_slot])
  else $error("entry ordinal %0d, expected %0d", entry_ordinal, next_ordinal_q[entry_tile_slot]);

  entry_position_ascending :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !mbuf_filter_entry_valid_i || entry_ordinal == '0
      || entry_position > last_position_q[entry_tile_slot]);

  no_start_with_entry :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(mbuf_filter_tile_start_i && mbuf_filter_entry_valid_i
        && mbuf_filter_tile_slot_i == entry_tile_slot));

  // Input handshake, held by the im2col stage
  input_valid_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni || core_all_clear_i)
      im2col_filter_valid_i && !filter_im2col_ready_o |=> im2col_filter_valid_i);

  input_data_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni || core_all_clear_i)
      im2col_filter_valid_i && !filter_im2col_ready_o |=>
      $stable(
      im2col_filter_event_valid_i
  ) && $stable(
      im2col_filter_event_i
  ) && $stable(
      im2col_filter_pair_end_i
  ) && $stable(
      im2col_filter_tag_i
  ));

  // Output handshake
  output_valid_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni || core_all_clear_i)
      filter_accum_valid_o && !accum_filter_ready_i |=> filter_accum_valid_o);

  output_data_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni || core_all_clear_i)
      filter_accum_valid_o && !accum_filter_ready_i |=>
      $stable(
      filter_accum_event_valid_o
  ) && $stable(
      filter_accum_event_o
  ) && $stable(
      filter_accum_pair_end_o
  ) && $stable(
      filter_accum_tag_o
  ));

  output_flags_need_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      filter_accum_valid_o || (filter_accum_event_valid_o == '0 && !filter_accum_pair_end_o));

  // Every output carries a hit or closes a pair
  output_not_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !filter_accum_valid_o || filter_accum_event_valid_o != '0 || filter_accum_pair_end_o);

  // A slot's masks change only while the filter holds none of its events, as the mask filter
  // proof assumes
  logic [NumTileSlots-1:0]      pair_open_q;
  logic [NumTileSlots-1:0][3:0] pair_ends_held_q;
  logic                         in_fire;
  logic                         out_fire;

  assign in_fire  = im2col_filter_valid_i && filter_im2col_ready_o;
  assign out_fire = filter_accum_valid_o && accum_filter_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pair_open_q      <= '0;
      pair_ends_held_q <= '0;
    end else if (core_all_clear_i) begin
      pair_open_q      <= '0;
      pair_ends_held_q <= '0;
    end else begin
      for (int slot = 0; slot < NumTileSlots; slot++) begin
        logic [3:0] held;
        held = pair_ends_held_q[slot];
        if (in_fire && im2col_filter_tag_i.tile_slot == 1'(slot)) begin
          pair_open_q[slot] <= !im2col_filter_pair_end_i;
          if (im2col_filter_pair_end_i) held = held + 4'd1;
        end
        if (out_fire && filter_accum_pair_end_o && filter_accum_tag_o.tile_slot == 1'(slot)) begin
          held = held - 4'd1;
        end
        pair_ends_held_q[slot] <= held;
      end
    end
  end

  for (genvar slot = 0; slot < NumTileSlots; slot++) begin : gen_slot_quiet
    tile_load_while_idle :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        (mbuf_filter_tile_start_i && mbuf_filter_tile_slot_i == 1'(slot))
        || (mbuf_filter_entry_valid_i && entry_tile_slot == 1'(slot))
        |-> !pair_open_q[slot] && pair_ends_held_q[slot] == '0
        && !(im2col_filter_valid_i && im2col_filter_tag_i.tile_slot == 1'(slot)))
    else $error("masks of tile slot %0d change while its events are in the filter", slot);
  end

endmodule
