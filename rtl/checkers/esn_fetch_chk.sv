// Checks on the SPU front end: ring reads, packet counts, streams and handshakes
module esn_fetch_chk
  import esn_pkg::*;
  import esn_fetch_pkg::*;
(
    input logic                                           clk_i,
    input logic                                           rst_ni,
    input logic                                           core_all_clear_i,
    input logic          [ SizeWidth-1:0]                 in_width,
    input logic                                           sbuf_fetch_item_valid_i,
    input logic                                           fetch_sbuf_item_ack_o,
    input logic                                           fetch_sbuf_read_valid_o,
    input logic                                           sbuf_fetch_read_ready_i,
    input sbuf_addr_t                                     fetch_sbuf_read_addr_o,
    input logic          [NumStreams-1:0][IssueWidth-1:0] fetch_launch_head_valid_o,
    input logic          [NumStreams-1:0][           1:0] launch_fetch_pop_i,
    input logic                                           fetch_launch_tag_valid_o,
    input logic                                           launch_fetch_tag_pop_i,
    input logic                                           fetch_accum_weights_valid_o,
    input logic                                           accum_fetch_weights_ready_i,
    input pair_weights_t                                  fetch_accum_weights_o,
    input logic                                           header_return,
    input row_op_t                                        header_op,
    input beat_t                                          sbuf_fetch_read_data_i
);

  // Ring read port
  read_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni || core_all_clear_i)
      fetch_sbuf_read_valid_o && !sbuf_fetch_read_ready_i |=> fetch_sbuf_read_valid_o &&
      $stable(
      fetch_sbuf_read_addr_o
  ));

  read_in_ring :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !fetch_sbuf_read_valid_o || fetch_sbuf_read_addr_o < sbuf_addr_t'(SbufBeats));

  // Items
  ack_with_item :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !fetch_sbuf_item_ack_o || sbuf_fetch_item_valid_i);

  ack_is_pulse :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fetch_sbuf_item_ack_o |=> !fetch_sbuf_item_ack_o);

  // A row that passed the loader checks has counts of at most W_in
  logic [15:0][7:0] counts;
  col_vec_t count_high;

  assign counts = sbuf_fetch_read_data_i;

  always_comb begin
    for (int col = 0; col < NumStreams; col++) begin
      count_high[col] = header_op.present[col] &&
          counts[4*(col>>1)+int'(header_op.channel[col][1:0])] > in_width;
    end
  end

  // Sampled through a flop, because the counts come straight from the read data input
  logic count_bad_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_bad_q <= 1'b0;
    end else begin
      count_bad_q <= header_return && !core_all_clear_i && count_high != '0;
    end
  end

  count_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !count_bad_q)
  else $error("a packet count of a present column is above W_in %0d", in_width);

  // Streams and tags
  for (genvar stream = 0; stream < NumStreams; stream++) begin : g_stream
    heads_are_prefix :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        (fetch_launch_head_valid_o[stream] & (fetch_launch_head_valid_o[stream] + 1'b1)) == '0);

    pop_of_visible :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        launch_fetch_pop_i[stream] == '0 ||
        fetch_launch_head_valid_o[stream][launch_fetch_pop_i[stream]-1'b1]);
  end

  tag_pop_when_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !launch_fetch_tag_pop_i || fetch_launch_tag_valid_o);

  // Weights are held until taken
  weights_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni || core_all_clear_i)
      fetch_accum_weights_valid_o && !accum_fetch_weights_ready_i |=>
      fetch_accum_weights_valid_o && $stable(
      fetch_accum_weights_o
  ));

endmodule
