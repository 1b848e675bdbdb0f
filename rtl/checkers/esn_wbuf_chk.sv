// Checks on the W-Buffer slots
module esn_wbuf_chk
  import esn_pkg::*;
(
    input logic                     clk_i,
    input logic                     rst_ni,
    input logic                     write_valid_i,
    input logic [WbufSlotWidth-1:0] write_slot,
    input logic                     read_valid_i,
    input logic [WbufSlotWidth-1:0] read_slot_i,
    input logic [   WbufBlocks-1:0] slot_valid_o
);

  // The weight fetcher writes free slots, the pair sequencer reads valid ones
  write_to_free_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !write_valid_i || !slot_valid_o[write_slot])
  else $error("weight write into slot %0d while it is valid", write_slot);

  read_of_valid_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !read_valid_i || slot_valid_o[read_slot_i]);

endmodule
