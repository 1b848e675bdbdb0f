// Checks on the S-Buffer ring, its loader and the item queues
module esn_sbuf_chk
  import esn_pkg::*;
(
    input logic                                  clk_i,
    input logic                                  rst_ni,
    input logic                                  core_all_clear_i,
    input logic                                  sbuf_dma_read_req_valid_o,
    input logic                                  dma_sbuf_read_req_ready_i,
    input dma_req_t                              sbuf_dma_read_req_o,
    input logic         [      NumSpus-1:0]      sbuf_spu_item_valid_o,
    input window_item_t [      NumSpus-1:0]      sbuf_spu_item_o,
    input logic         [      NumSpus-1:0]      spu_sbuf_item_ack_i,
    input logic         [      NumSpus-1:0]      spu_sbuf_read_valid_i,
    input logic         [      NumSpus-1:0]      sbuf_spu_read_ready_o,
    input sbuf_addr_t   [      NumSpus-1:0]      spu_sbuf_read_addr_i,
    // Inside the S-Buffer
    input logic                                  allocate_i,
    input logic         [SbufAddrWidth-1:0]      allocate_beats_i,
    input logic         [SbufAddrWidth-1:0]      occupancy_i,
    input logic                                  publish_i,
    input window_item_t                          publish_item_i,
    input logic                                  free_i,
    input logic         [SbufAddrWidth-1:0]      free_beats_i,
    input logic         [    SbufBanks-1:0][2:0] queue_count_i,
    input logic         [    SbufBanks-1:0]      bank_write_i
);

  localparam int unsigned QueueDepth = 4;

  int unsigned occupancy_q;
  window_item_t published_q[SbufItemDepth];
  int unsigned published_count_q;
  int unsigned freed_count_q;
  int unsigned acked_q[NumSpus];

  // Shadow ring occupancy and published items
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      occupancy_q <= 0;
      published_count_q <= 0;
      freed_count_q <= 0;
      for (int spu = 0; spu < NumSpus; spu++) acked_q[spu] <= 0;
    end else if (core_all_clear_i) begin
      occupancy_q <= 0;
      published_count_q <= 0;
      freed_count_q <= 0;
      for (int spu = 0; spu < NumSpus; spu++) acked_q[spu] <= 0;
    end else begin
      occupancy_q <= occupancy_q + (allocate_i ? int'(allocate_beats_i) : 0) -
          (free_i ? int'(free_beats_i) : 0);
      if (publish_i) begin
        published_q[published_count_q%SbufItemDepth] <= publish_item_i;
        published_count_q <= published_count_q + 1;
      end
      if (free_i) freed_count_q <= freed_count_q + 1;
      for (int spu = 0; spu < NumSpus; spu++) begin
        if (spu_sbuf_item_ack_i[spu] && sbuf_spu_item_valid_o[spu])
          acked_q[spu] <= acked_q[spu] + 1;
      end
    end
  end

  ring_never_overfull :
  assert property (@(posedge clk_i) disable iff (!rst_ni) occupancy_q <= SbufBeats)
  else $error("ring holds %0d beats", occupancy_q);

  occupancy_matches :
  assert property (@(posedge clk_i) disable iff (!rst_ni) occupancy_q == int'(occupancy_i))
  else $error("ring occupancy %0d, shadow %0d", occupancy_i, occupancy_q);

  item_queue_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   published_count_q - freed_count_q <= SbufItemDepth)
  else $error("item queue holds more than %0d items", SbufItemDepth);

  // Every SPU sees the published items in order
  for (genvar spu = 0; spu < NumSpus; spu++) begin : gen_spu
    items_in_order :
    assert property (@(posedge clk_i) disable iff (!rst_ni || core_all_clear_i)
                     sbuf_spu_item_valid_o[spu] |->
                     acked_q[spu] < published_count_q &&
                     sbuf_spu_item_o[spu] == published_q[acked_q[spu]%SbufItemDepth])
    else $error("SPU %0d sees an item out of order", spu);

    item_valid_when_published :
    assert property (@(posedge clk_i) disable iff (!rst_ni || core_all_clear_i)
                     acked_q[spu] < published_count_q |-> sbuf_spu_item_valid_o[spu])
    else $error("SPU %0d misses a published item", spu);

    ack_only_when_valid :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     spu_sbuf_item_ack_i[spu] |-> sbuf_spu_item_valid_o[spu])
    else $error("SPU %0d acknowledges without an item", spu);

    ready_only_when_valid :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     sbuf_spu_read_ready_o[spu] |-> spu_sbuf_read_valid_i[spu])
    else $error("SPU %0d read ready without a request", spu);

    read_inside_ring :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     spu_sbuf_read_valid_i[spu] |-> spu_sbuf_read_addr_i[spu] < SbufAddrWidth'(SbufBeats))
    else $error("SPU %0d reads ring address %0d", spu, spu_sbuf_read_addr_i[spu]);
  end

  // Items are freed in order, never before every SPU has acknowledged them
  free_after_all_acks :
  assert property (@(posedge clk_i) disable iff (!rst_ni || core_all_clear_i)
                   free_i |-> freed_count_q < published_count_q)
  else $error("item freed before it was published");

  for (genvar spu = 0; spu < NumSpus; spu++) begin : gen_free
    free_after_ack :
    assert property (@(posedge clk_i) disable iff (!rst_ni || core_all_clear_i)
                     free_i |-> acked_q[spu] > freed_count_q)
    else $error("item freed before SPU %0d acknowledged it", spu);
  end

  // DMA request held until accepted
  dma_request_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni || core_all_clear_i)
                   sbuf_dma_read_req_valid_o && !dma_sbuf_read_req_ready_i |=>
                   sbuf_dma_read_req_valid_o && $stable(
      sbuf_dma_read_req_o
  ))
  else $error("window read request changed before it was accepted");

  // Bank write queues
  for (genvar bank = 0; bank < SbufBanks; bank++) begin : gen_bank
    queue_bounded :
    assert property (@(posedge clk_i) disable iff (!rst_ni) queue_count_i[bank] <= 3'(QueueDepth))
    else $error("bank %0d write queue overflows", bank);

    queue_full_drains :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     queue_count_i[bank] == 3'(QueueDepth) |-> bank_write_i[bank])
    else $error("bank %0d write queue full and not draining", bank);
  end

endmodule
