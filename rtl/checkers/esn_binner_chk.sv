// Checks on the binner: both streams, its DMA clients, the sweep, bitmap ownership and the sets
module esn_binner_chk
  import esn_pkg::*;
(
    input logic              clk_i,
    input logic              rst_ni,
    input logic              stop_i,
    input logic              clear_i,
    // Streams
    input logic       [63:0] s_axis_aer_tdata_i,
    input logic              s_axis_aer_tvalid_i,
    input logic              s_axis_aer_tready_o,
    input logic       [31:0] m_axis_cls_tdata_o,
    input logic              m_axis_cls_tlast_o,
    input logic              m_axis_cls_tvalid_o,
    input logic              m_axis_cls_tready_i,
    // DMA clients
    input logic              write_req_valid_i,
    input logic              write_req_ready_i,
    input dma_req_t          write_req_i,
    input logic              write_data_valid_i,
    input logic              write_data_ready_i,
    input dma_wdata_t        write_data_i,
    input logic              read_req_valid_i,
    input logic              read_req_ready_i,
    input dma_req_t          read_req_i,
    input logic              read_error_i,
    // Bitmaps
    input logic              sweeping_i,
    input logic              sweep_active_i,
    input logic              scan_reading_i,
    input logic              scan_clear_i,
    input logic              scan_bitmap_i,
    input logic              event_write_i,
    input logic              event_bitmap_i,
    input logic       [ 1:0] bitmap_busy_i,
    // Sets and chain starts
    input logic              set_done_i,
    input logic              set_done_set_i,
    input logic       [ 1:0] set_full_i,
    input logic       [ 1:0] set_pending_i,
    input logic              start_valid_i,
    input logic              start_ready_i
);

  // Simulation starts from random flop contents, which the first clock edge clears
  bit first_edge_seen;

  initial first_edge_seen = 1'b0;

  always @(posedge clk_i) first_edge_seen <= 1'b1;

  // Reset levels
  aer_ready_low_in_reset :
  assert property (@(posedge clk_i) first_edge_seen && !rst_ni |-> !s_axis_aer_tready_o)
  else $error("tready high in reset");

  cls_valid_low_in_reset :
  assert property (@(posedge clk_i) first_edge_seen && !rst_ni |-> !m_axis_cls_tvalid_o)
  else $error("class tvalid high in reset");

  // Event source rules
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

  aer_ready_after_sweep :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sweeping_i |-> !s_axis_aer_tready_o)
  else $error("tready high during a sweep");

  // Class stream, which a flush does not cut short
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

  // The flush waits for a presented class word, so the clear finds the port empty
  cls_empty_at_clear :
  assert property (@(posedge clk_i) disable iff (!rst_ni) clear_i |-> !m_axis_cls_tvalid_o)
  else $error("class word still presented when the flush ended");

  // After an error response no new class word is presented until the flush has cleared the
  // frame, and a word already presented is the last one
  logic read_error_seen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_error_seen_q <= 1'b0;
    end else if (clear_i) begin
      read_error_seen_q <= 1'b0;
    end else if (read_error_i) begin
      read_error_seen_q <= 1'b1;
    end
  end

  cls_no_word_after_error :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (read_error_i || read_error_seen_q) && !clear_i &&
      (!m_axis_cls_tvalid_o || m_axis_cls_tready_i) |=> !m_axis_cls_tvalid_o)
  else $error("class word presented after an error response");

  // Scan writes: request and data held until taken, unless a flush drops them
  write_req_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      write_req_valid_i && !write_req_ready_i && !stop_i |=>
      stop_i || (write_req_valid_i && $stable(
      write_req_i
  )))
  else $error("scan write request changed before it was taken");

  write_data_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      write_data_valid_i && !write_data_ready_i && !stop_i |=>
      stop_i || (write_data_valid_i && $stable(
      write_data_i
  )))
  else $error("scan write data changed before it was taken");

  write_req_nonempty :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      write_req_valid_i |-> (write_req_i.beats != '0) && (write_req_i.addr[3:0] == '0))
  else $error("scan write request empty or unaligned");

  // Count read-back requests
  read_req_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      read_req_valid_i && !read_req_ready_i && !stop_i |=>
      stop_i || (read_req_valid_i && $stable(
      read_req_i
  )))
  else $error("count read request changed before it was taken");

  read_req_nonempty :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      read_req_valid_i |-> (read_req_i.beats != '0) && (read_req_i.addr[3:0] == '0))
  else $error("count read request empty or unaligned");

  // Bitmap ownership: events go only to the open window's free bitmap, and the sweep writes alone
  event_to_free_bitmap :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      event_write_i |-> !bitmap_busy_i[event_bitmap_i])
  else $error("event write into a closed bitmap");

  event_not_under_scan :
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

  // Sets: filled only when empty, a request only for a full set, a start only when asked for
  set_filled_when_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      set_done_i |-> !set_full_i[set_done_set_i])
  else $error("scan filled a set that was already full");

  pending_means_full :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (set_pending_i & ~set_full_i) == '0)
  else $error("start request for a set that is not full");

  start_only_when_requested :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_ready_i |-> start_valid_i)
  else $error("start accepted without a request");

endmodule
