// Checks on the binner: both streams, the sweep, bitmap ownership and the set flags
module esn_binner_chk
  import esn_pkg::*;
(
    input logic        clk_i,
    input logic        rst_ni,
    input logic [63:0] s_axis_aer_tdata_i,
    input logic        s_axis_aer_tvalid_i,
    input logic        s_axis_aer_tready_o,
    input logic [31:0] m_axis_cls_tdata_o,
    input logic        m_axis_cls_tlast_o,
    input logic        m_axis_cls_tvalid_o,
    input logic        m_axis_cls_tready_i,
    input logic        sweeping_i,
    input logic        sweep_active_i,
    input logic        scan_reading_i,
    input logic        scan_clear_i,
    input logic        scan_bitmap_i,
    input logic        event_write_i,
    input logic        event_bitmap_i,
    input logic [ 1:0] bitmap_busy_i,
    input logic [ 1:0] set_full_i,
    input logic [ 1:0] set_pending_i,
    input logic        start_valid_i,
    input logic        start_ready_i,
    input logic        class_read_valid_i,
    input logic        seq_read_valid_i
);

  // Simulation starts from random flop contents, which the first clock edge clears
  bit first_edge_seen;

  initial first_edge_seen = 1'b0;

  always @(posedge clk_i) first_edge_seen <= 1'b1;

  // Reset level of the stream handshakes
  aer_ready_low_in_reset :
  assert property (@(posedge clk_i) first_edge_seen && !rst_ni |-> !s_axis_aer_tready_o)
  else $error("tready high in reset");

  cls_valid_low_in_reset :
  assert property (@(posedge clk_i) first_edge_seen && !rst_ni |-> !m_axis_cls_tvalid_o)
  else $error("class tvalid high in reset");

  // The event source keeps a presented word until it is taken
  aer_valid_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s_axis_aer_tvalid_i && !s_axis_aer_tready_o |=> s_axis_aer_tvalid_i)
  else $error("event tvalid dropped before tready");

  aer_data_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s_axis_aer_tvalid_i && !s_axis_aer_tready_o |=> $stable(
      s_axis_aer_tdata_i
  ))
  else $error("event tdata changed before tready");

  // No word is taken before both bitmaps are clear
  aer_ready_after_sweep :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sweeping_i |-> !s_axis_aer_tready_o)
  else $error("tready high during a sweep");

  // A presented class word holds until it is taken
  cls_valid_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      m_axis_cls_tvalid_o && !m_axis_cls_tready_i |=> m_axis_cls_tvalid_o)
  else $error("class tvalid dropped before tready");

  cls_data_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      m_axis_cls_tvalid_o && !m_axis_cls_tready_i |=>
      $stable(
      m_axis_cls_tdata_o
  ) && $stable(
      m_axis_cls_tlast_o
  ))
  else $error("class tdata or tlast changed before tready");

  // Bitmap ownership: events go only to a bitmap that no scan owns, and the sweep writes alone
  event_to_free_bitmap :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      event_write_i && scan_clear_i |-> event_bitmap_i != scan_bitmap_i)
  else $error("event write into the bitmap under scan");

  sweep_writes_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      sweep_active_i |-> !event_write_i && !scan_reading_i && !scan_clear_i)
  else $error("bitmap write during the sweep");

  scan_owns_busy_bitmap :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      scan_reading_i |-> bitmap_busy_i[scan_bitmap_i])
  else $error("scan of a bitmap that holds no closed window");

  // A request belongs to a full set, and a start is taken only when asked for
  pending_means_full :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (set_pending_i & ~set_full_i) == '0)
  else $error("start request for a set that is not full");

  start_only_when_requested :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_ready_i |-> start_valid_i)
  else $error("start accepted without a request");

  // The count read-back and the descriptor reads share one DMA client
  shared_read_client :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(class_read_valid_i && seq_read_valid_i))
  else $error("class and descriptor reads requested together");

endmodule
