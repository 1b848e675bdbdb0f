// Checks on the S-Buffer ring, its loader and the item queues
module esn_sbuf_chk
  import esn_pkg::*;
(
    input logic                                                        clk_i,
    input logic                                                        rst_ni,
    input logic                                                        core_all_clear_i,
    input logic                                                        seq_all_cfg_load_i,
    input logic         [     SizeWidth-1:0]                           cfg_in_height_i,
    input logic         [PacketLenWidth-1:0]                           cfg_in_packet_max_i,
    input logic                                                        seq_sbuf_load_valid_i,
    input logic                                                        sbuf_dma_read_req_valid_o,
    input logic                                                        dma_sbuf_read_req_ready_i,
    input dma_req_t                                                    sbuf_dma_read_req_o,
    input logic         [       NumSpus-1:0]                           sbuf_spu_item_valid_o,
    input window_item_t [       NumSpus-1:0]                           sbuf_spu_item_o,
    input logic         [       NumSpus-1:0]                           spu_sbuf_item_take_i,
    input logic         [       NumSpus-1:0]                           spu_sbuf_item_ack_i,
    input logic         [       NumSpus-1:0]                           spu_sbuf_read_valid_i,
    input logic         [       NumSpus-1:0]                           sbuf_spu_read_ready_o,
    input sbuf_addr_t   [       NumSpus-1:0]                           spu_sbuf_read_addr_i,
    // Inside the S-Buffer
    input logic                                                        allocate_i,
    input logic         [ SbufAddrWidth-1:0]                           allocate_beats_i,
    input logic         [ SbufAddrWidth-1:0]                           occupancy_i,
    input logic                                                        publish_i,
    input window_item_t                                                publish_item_i,
    input logic         [ SbufAddrWidth-1:0]                           publish_beats_i,
    input logic                                                        free_i,
    input logic         [ SbufAddrWidth-1:0]                           free_beats_i,
    input logic         [     SbufBanks-1:0][                     2:0] queue_count_i,
    input logic         [     SbufBanks-1:0]                           bank_write_i,
    input logic         [     SbufBanks-1:0][$clog2(SbufBankRows)-1:0] bank_write_row_i,
    input sbuf_addr_t                                                  free_base_i,
    // Corner cases, counted for the unit testbench
    input logic                                                        ring_full_wait_i,
    input logic                                                        items_full_i,
    input logic                                                        forced_write_i,
    input logic                                                        dir_overlap_i
);

  localparam int unsigned QueueDepth = 4;

  int unsigned occupancy_q;
  window_item_t published_q[SbufItemDepth];
  int unsigned published_beats_q[SbufItemDepth];
  int unsigned published_count_q;
  int unsigned freed_count_q;
  int unsigned taken_q[NumSpus];
  int unsigned acked_q[NumSpus];

  // Shadow ring occupancy and published items
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      occupancy_q <= 0;
      published_count_q <= 0;
      freed_count_q <= 0;
      for (int spu = 0; spu < NumSpus; spu++) begin
        taken_q[spu] <= 0;
        acked_q[spu] <= 0;
      end
    end else if (core_all_clear_i) begin
      occupancy_q <= 0;
      published_count_q <= 0;
      freed_count_q <= 0;
      for (int spu = 0; spu < NumSpus; spu++) begin
        taken_q[spu] <= 0;
        acked_q[spu] <= 0;
      end
    end else begin
      occupancy_q <= occupancy_q + (allocate_i ? int'(allocate_beats_i) : 0) -
          (free_i ? int'(free_beats_i) : 0);
      if (publish_i) begin
        published_q[published_count_q%SbufItemDepth] <= publish_item_i;
        published_beats_q[published_count_q%SbufItemDepth] <= int'(publish_beats_i);
        published_count_q <= published_count_q + 1;
      end
      if (free_i) freed_count_q <= freed_count_q + 1;
      for (int spu = 0; spu < NumSpus; spu++) begin
        if (spu_sbuf_item_take_i[spu] && sbuf_spu_item_valid_o[spu])
          taken_q[spu] <= taken_q[spu] + 1;
        if (spu_sbuf_item_ack_i[spu] && acked_q[spu] < taken_q[spu])
          acked_q[spu] <= acked_q[spu] + 1;
      end
    end
  end

  function automatic bit read_is_live(int spu, sbuf_addr_t addr);
    for (int unsigned index = acked_q[spu]; index < taken_q[spu]; index++) begin
      int unsigned base;
      base = int'(published_q[index%SbufItemDepth].ring_base);
      if ((int'(addr) + SbufBeats - base) % SbufBeats < published_beats_q[index%SbufItemDepth])
        return 1'b1;
    end
    return 1'b0;
  endfunction

  // The window checks take their limits from the layer settings strobe, and the region limit
  // settles a cycle after it, so a window request must come two cycles after the strobe or later
  logic [1:0] settings_age_q;
  logic [SizeWidth-1:0] loaded_height_q;
  logic [PacketLenWidth-1:0] loaded_packet_max_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      settings_age_q <= '0;
    end else if (seq_all_cfg_load_i) begin
      settings_age_q <= 2'd1;
    end else if (settings_age_q != '0 && settings_age_q != 2'd3) begin
      settings_age_q <= settings_age_q + 2'd1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (seq_all_cfg_load_i) begin
      loaded_height_q <= cfg_in_height_i;
      loaded_packet_max_q <= cfg_in_packet_max_i;
    end
  end

  settings_loaded_before_use :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   seq_sbuf_load_valid_i |-> settings_age_q >= 2'd2 &&
                   loaded_height_q == cfg_in_height_i &&
                   loaded_packet_max_q == cfg_in_packet_max_i)
  else $error("a window request reaches the S-Buffer before its layer settings were loaded");

  // Every beat of a window has landed in its bank by the time its item is published
  bit landed_q[SbufBeats];

  initial begin
    for (int beat = 0; beat < SbufBeats; beat++) landed_q[beat] = 1'b0;
  end

  function automatic bit window_landed(sbuf_addr_t base, logic [SbufAddrWidth-1:0] beats);
    for (int beat = 0; beat < int'(beats); beat++) begin
      if (!landed_q[(int'(base)+beat)%SbufBeats]) return 1'b0;
    end
    return 1'b1;
  endfunction

  always @(posedge clk_i) begin
    if (!rst_ni || core_all_clear_i) begin
      for (int beat = 0; beat < SbufBeats; beat++) landed_q[beat] = 1'b0;
    end else begin
      if (free_i) begin
        for (int beat = 0; beat < int'(free_beats_i); beat++)
        landed_q[(int'(free_base_i)+beat)%SbufBeats] = 1'b0;
      end
      for (int bank = 0; bank < SbufBanks; bank++) begin
        if (bank_write_i[bank]) landed_q[int'(bank_write_row_i[bank])*SbufBanks+bank] = 1'b1;
      end
    end
  end

  window_written_before_publish :
  assert property (@(posedge clk_i) disable iff (!rst_ni || core_all_clear_i)
                   publish_i |-> window_landed(
      publish_item_i.ring_base, publish_beats_i
  ))
  else $error("window at ring %0d published before all its beats landed", publish_item_i.ring_base);

  int unsigned cover_ring_full;
  int unsigned cover_items_full;
  int unsigned cover_forced_write;
  int unsigned cover_dir_overlap;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cover_ring_full <= 0;
      cover_items_full <= 0;
      cover_forced_write <= 0;
      cover_dir_overlap <= 0;
    end else if (!core_all_clear_i) begin
      if (ring_full_wait_i) cover_ring_full <= cover_ring_full + 1;
      if (items_full_i) cover_items_full <= cover_items_full + 1;
      if (forced_write_i) cover_forced_write <= cover_forced_write + 1;
      if (dir_overlap_i) cover_dir_overlap <= cover_dir_overlap + 1;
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
                     taken_q[spu] < published_count_q &&
                     sbuf_spu_item_o[spu] == published_q[taken_q[spu]%SbufItemDepth])
    else $error("SPU %0d sees an item out of order", spu);

    item_valid_when_published :
    assert property (@(posedge clk_i) disable iff (!rst_ni || core_all_clear_i)
                     taken_q[spu] < published_count_q |-> sbuf_spu_item_valid_o[spu])
    else $error("SPU %0d misses a published item", spu);

    take_only_when_valid :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     spu_sbuf_item_take_i[spu] |-> sbuf_spu_item_valid_o[spu])
    else $error("SPU %0d takes an item that is not there", spu);

    ack_only_when_taken :
    assert property (@(posedge clk_i) disable iff (!rst_ni || core_all_clear_i)
                     spu_sbuf_item_ack_i[spu] |-> acked_q[spu] < taken_q[spu])
    else $error("SPU %0d acknowledges an item it has not taken", spu);

    // A read must fall in a window the SPU has taken and not yet acknowledged, because the
    // loader may overwrite an acknowledged window at once
    read_in_live_window :
    assert property (@(posedge clk_i) disable iff (!rst_ni || core_all_clear_i)
                     spu_sbuf_read_valid_i[spu] && sbuf_spu_read_ready_o[spu] |->
                     read_is_live(
        spu, spu_sbuf_read_addr_i[spu]
    ))
    else
      $error(
          "SPU %0d reads ring address %0d outside its live windows", spu, spu_sbuf_read_addr_i[spu]
      );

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
