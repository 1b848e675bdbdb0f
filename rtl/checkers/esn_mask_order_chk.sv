// Checks the mask loader's order at a mask index: a tile's entries come after its tile start and
// before the next tile start
module esn_mask_order_chk (
    input logic clk_i,
    input logic rst_ni,
    input logic core_all_clear_i,
    input logic tile_start_i,
    input logic tile_slot_i,
    input logic entry_valid_i,
    input logic entry_tile_slot_i
);

  // Slot of the latest tile start
  logic loading_valid_q;
  logic loading_slot_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      loading_valid_q <= 1'b0;
      loading_slot_q  <= 1'b0;
    end else if (core_all_clear_i) begin
      loading_valid_q <= 1'b0;
      loading_slot_q  <= 1'b0;
    end else if (tile_start_i) begin
      loading_valid_q <= 1'b1;
      loading_slot_q  <= tile_slot_i;
    end
  end

  // The mask filter builds a bitmap row from consecutive entries, so an entry of the other slot
  // in between would restart the row and lose the bits already set
  entry_of_latest_tile :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !entry_valid_i || (loading_valid_q && entry_tile_slot_i == loading_slot_q))
  else
    $error("mask entry of tile slot %0d while slot %0d loads", entry_tile_slot_i, loading_slot_q);

endmodule
