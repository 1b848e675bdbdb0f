// Dispatcher and read port of the SPU fetch unit.
// Each row record is queued at the gap decoders of its columns, and its data beats are read once
// and broadcast to every decoder that has room for the whole row. A decoder without room takes
// the row as private and reads it later on its own. One S-Buffer read is issued a cycle, with
// private reads first, then broadcast beats, then the walker's table and header reads.
module esn_fetch_dispatch
  import esn_pkg::*;
  import esn_fetch_pkg::*;
#(
    parameter int unsigned BeatSlots = 4
) (
    input logic clk_i,
    input logic rst_ni,
    input logic core_all_clear_i,
    input logic header_dispatch_valid_i,
    input row_record_t header_dispatch_record_i,
    output logic dispatch_header_pop_o,
    // Gap decoders
    output col_vec_t dispatch_decoder_desc_valid_o,
    output col_vec_t dispatch_decoder_desc_private_o,
    input col_vec_t decoder_dispatch_desc_ready_i,
    input col_vec_t decoder_dispatch_private_pending_i,
    input logic [NumStreams-1:0][$clog2(BeatSlots+1)-1:0] decoder_dispatch_beat_credit_i,
    input col_vec_t decoder_dispatch_starving_i,
    input col_vec_t decoder_dispatch_read_valid_i,
    input sbuf_addr_t [NumStreams-1:0] decoder_dispatch_read_addr_i,
    output col_vec_t dispatch_decoder_read_grant_o,
    output col_vec_t dispatch_decoder_beat_valid_o,
    // Walker reads
    input logic walker_read_valid_i,
    input sbuf_addr_t walker_read_addr_i,
    input read_kind_e walker_read_kind_i,
    output logic read_walker_grant_o,
    output logic read_walker_table_return_o,
    output logic read_walker_header_return_o,
    output logic read_walker_eop_return_o,
    // S-Buffer read port
    output logic fetch_sbuf_read_valid_o,
    input logic sbuf_fetch_read_ready_i,
    output sbuf_addr_t fetch_sbuf_read_addr_o,
    // Item ends: a marker is held while the previous item still has reads to make
    input logic fetch_dispatch_item_hold_i,
    output logic dispatch_fetch_item_end_o,
    output logic dispatch_fetch_port_clear_o
);

  localparam int unsigned EscapeWait = 8;
  localparam int unsigned SlotCountWidth = $clog2(BeatSlots + 1);

  logic clear;
  assign clear = core_all_clear_i;

  row_record_t record;
  logic record_pop;
  col_vec_t desc_ready;
  col_vec_t private_pending;
  col_vec_t starving;
  logic [NumStreams-1:0][SlotCountWidth-1:0] beat_credit;
  col_vec_t desc_valid;
  col_vec_t desc_private;
  col_vec_t private_valid;
  sbuf_addr_t [NumStreams-1:0] private_addr;
  col_vec_t private_grant;
  logic walk_read_valid;
  sbuf_addr_t walk_read_addr;
  read_kind_e walk_read_kind;
  logic walk_grant;

  assign record = header_dispatch_record_i;
  assign dispatch_header_pop_o = record_pop;
  assign desc_ready = decoder_dispatch_desc_ready_i;
  assign private_pending = decoder_dispatch_private_pending_i;
  assign starving = decoder_dispatch_starving_i;
  assign beat_credit = decoder_dispatch_beat_credit_i;
  assign private_valid = decoder_dispatch_read_valid_i;
  assign private_addr = decoder_dispatch_read_addr_i;
  assign dispatch_decoder_desc_valid_o = desc_valid;
  assign dispatch_decoder_desc_private_o = desc_private;
  assign dispatch_decoder_read_grant_o = private_grant;
  assign walk_read_valid = walker_read_valid_i;
  assign walk_read_addr = walker_read_addr_i;
  assign walk_read_kind = walker_read_kind_i;
  assign read_walker_grant_o = walk_grant;


  logic request_valid_q;
  sbuf_addr_t request_addr_q;
  read_kind_e request_kind_q;
  col_vec_t request_mask_q;
  logic request_load;
  logic return1_valid_q;
  read_kind_e return1_kind_q;
  col_vec_t return1_mask_q;
  logic return2_valid_q;
  read_kind_e return2_kind_q;
  col_vec_t return2_mask_q;

  sbuf_addr_t private_pick;
  logic private_any;
  logic broadcast_valid;
  sbuf_addr_t broadcast_addr;
  col_vec_t broadcast_mask;
  logic broadcast_grant;

  // A marker takes a slot of the pipeline but never goes to the S-Buffer
  logic request_taken;

  assign request_taken = request_valid_q && (sbuf_fetch_read_ready_i || request_kind_q == ReadEop);
  assign request_load  = !request_valid_q || request_taken;

  // Private reads come first: they belong to the oldest rows still owed to a stream
  always_comb begin
    private_pick = '0;
    private_any  = 1'b0;
    for (int col = NumStreams - 1; col >= 0; col--) begin
      if (private_valid[col]) begin
        private_pick = private_addr[col];
        private_any  = 1'b1;
      end
    end
    private_grant = '0;
    for (int col = 0; col < NumStreams; col++) begin
      private_grant[col] = request_load && private_valid[col] && private_addr[col] == private_pick;
    end
  end

  assign broadcast_grant = request_load && !private_any && broadcast_valid;
  assign walk_grant = request_load && !private_any && !broadcast_valid && walk_read_valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      request_valid_q <= 1'b0;
      request_addr_q  <= '0;
      request_kind_q  <= ReadTable;
      request_mask_q  <= '0;
      return1_valid_q <= 1'b0;
      return1_kind_q  <= ReadTable;
      return1_mask_q  <= '0;
      return2_valid_q <= 1'b0;
      return2_kind_q  <= ReadTable;
      return2_mask_q  <= '0;
    end else if (clear) begin
      request_valid_q <= 1'b0;
      request_addr_q  <= '0;
      request_kind_q  <= ReadTable;
      request_mask_q  <= '0;
      return1_valid_q <= 1'b0;
      return1_kind_q  <= ReadTable;
      return1_mask_q  <= '0;
      return2_valid_q <= 1'b0;
      return2_kind_q  <= ReadTable;
      return2_mask_q  <= '0;
    end else begin
      if (request_load) begin
        request_valid_q <= private_any || broadcast_valid || walk_read_valid;
        if (private_any) begin
          request_addr_q <= private_pick;
          request_kind_q <= ReadData;
          request_mask_q <= private_grant;
        end else if (broadcast_valid) begin
          request_addr_q <= broadcast_addr;
          request_kind_q <= ReadData;
          request_mask_q <= broadcast_mask;
        end else if (walk_read_valid) begin
          request_addr_q <= walk_read_addr;
          request_kind_q <= walk_read_kind;
          request_mask_q <= '0;
        end
      end
      return1_valid_q <= request_taken;
      return1_kind_q  <= request_kind_q;
      return1_mask_q  <= request_mask_q;
      return2_valid_q <= return1_valid_q;
      return2_kind_q  <= return1_kind_q;
      return2_mask_q  <= return1_mask_q;
    end
  end

  assign fetch_sbuf_read_valid_o = request_valid_q && request_kind_q != ReadEop;
  assign fetch_sbuf_read_addr_o  = request_addr_q;

  logic table_return;
  logic header_return;
  logic eop_return;
  logic data_return;

  assign table_return = return2_valid_q && return2_kind_q == ReadTable;
  assign header_return = return2_valid_q && return2_kind_q == ReadHeader;
  assign eop_return = return2_valid_q && return2_kind_q == ReadEop;
  assign data_return = return2_valid_q && return2_kind_q == ReadData;

  assign read_walker_table_return_o = table_return;
  assign read_walker_header_return_o = header_return;
  assign read_walker_eop_return_o = eop_return;
  assign dispatch_decoder_beat_valid_o = data_return ? return2_mask_q : '0;

  // Dispatch and broadcast
  col_vec_t deliver;
  col_vec_t blocked;
  logic room;
  logic escape;
  logic [$clog2(EscapeWait+1)-1:0] escape_count_q;
  logic record_head;

  logic cast_active_q;
  logic [BeatIndexWidth-1:0] cast_beat_q;
  logic [BeatIndexWidth-1:0] cast_last_q;
  sbuf_addr_t cast_addr_q;
  col_vec_t cast_deliver_q;
  logic [NumStreams-1:0][BeatIndexWidth-1:0] cast_first_q;
  logic [NumStreams-1:0][BeatIndexWidth-1:0] cast_end_q;
  logic [BeatIndexWidth-1:0] start_beat;
  logic [BeatIndexWidth-1:0] end_beat;
  sbuf_addr_t start_addr;

  logic cast_step;
  logic cast_finish;

  assign cast_step = cast_active_q && (!broadcast_valid || broadcast_grant);
  assign cast_finish = cast_step && cast_beat_q == cast_last_q;
  assign record_head = header_dispatch_valid_i && !cast_active_q &&
      !(record.item_end && fetch_dispatch_item_hold_i);

  always_comb begin
    for (int col = 0; col < NumStreams; col++) begin
      deliver[col] = record.need[col] && !private_pending[col] &&
          record.beats[col] <= 4'(BeatSlots) &&
          SlotCountWidth'(record.beats[col]) <= beat_credit[col];
      blocked[col] = record.need[col] && !private_pending[col] &&
          record.beats[col] <= 4'(BeatSlots) && !deliver[col];
    end
    room = &(~(record.end_of_pair ? record.eop_mask : record.need) | desc_ready);
  end

  // A row waits for room in every decoder that takes it by broadcast. When some stream has
  // run dry meanwhile, the full decoders get the row as private so the launch can go on.
  assign escape = escape_count_q == ($clog2(EscapeWait + 1))'(EscapeWait);
  assign record_pop = record_head && room && (record.end_of_pair || blocked == '0 || escape);

  always_comb begin
    desc_valid   = '0;
    desc_private = '0;
    if (record_pop) begin
      desc_valid   = record.end_of_pair ? record.eop_mask : record.need;
      desc_private = record.end_of_pair ? '0 : (record.need & ~deliver);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      escape_count_q <= '0;
    end else if (clear) begin
      escape_count_q <= '0;
    end else if (record_head && room && !record.end_of_pair && blocked != '0 &&
                 starving != '0) begin
      if (!escape) begin
        escape_count_q <= escape_count_q + 1'b1;
      end
    end else begin
      escape_count_q <= '0;
    end
  end

  // Span of the delivered columns. Channels ascend with the column index in a legal block,
  // but we take the true minimum and maximum so a block with idx0 > idx1 cannot hang a stream.
  // Every pair of columns is compared at once and the delivered column that beats all others is
  // selected, so the span is a few gates behind the delivery decision rather than a chain of
  // eight compare-and-select steps. Ties go to the higher column for the start and to either
  // column for the end, where only the value counts.
  col_vec_t start_pick;
  col_vec_t end_pick;

  always_comb begin
    for (int col = 0; col < NumStreams; col++) begin
      start_pick[col] = deliver[col];
      end_pick[col]   = deliver[col];
      for (int other = 0; other < NumStreams; other++) begin
        if (other < col) begin
          if (deliver[other] && record.first[other] < record.first[col]) begin
            start_pick[col] = 1'b0;
          end
          if (deliver[other] && record.last[other] >= record.last[col]) begin
            end_pick[col] = 1'b0;
          end
        end else if (other > col) begin
          if (deliver[other] && record.first[other] <= record.first[col]) begin
            start_pick[col] = 1'b0;
          end
          if (deliver[other] && record.last[other] > record.last[col]) begin
            end_pick[col] = 1'b0;
          end
        end
      end
    end

    start_beat = '0;
    end_beat   = '0;
    start_addr = '0;
    for (int col = 0; col < NumStreams; col++) begin
      if (start_pick[col]) begin
        start_beat |= record.first[col];
        start_addr |= record.addr[col];
      end
      if (end_pick[col]) begin
        end_beat |= record.last[col];
      end
    end
  end

  always_comb begin
    for (int col = 0; col < NumStreams; col++) begin
      broadcast_mask[col] = cast_deliver_q[col] && cast_first_q[col] <= cast_beat_q &&
          cast_beat_q <= cast_end_q[col];
    end
    broadcast_valid = cast_active_q && broadcast_mask != '0;
    broadcast_addr  = cast_addr_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cast_active_q <= 1'b0;
      cast_beat_q <= '0;
      cast_last_q <= '0;
      cast_addr_q <= '0;
      cast_deliver_q <= '0;
    end else if (clear) begin
      cast_active_q <= 1'b0;
      cast_beat_q <= '0;
      cast_last_q <= '0;
      cast_addr_q <= '0;
      cast_deliver_q <= '0;
    end else begin
      if (cast_step) begin
        cast_active_q <= !cast_finish;
        cast_beat_q   <= cast_beat_q + 1'b1;
        cast_addr_q   <= ring_add(cast_addr_q, BeatIndexWidth'(1));
      end
      if (record_pop && !record.end_of_pair && deliver != '0) begin
        cast_active_q <= 1'b1;
        cast_beat_q <= start_beat;
        cast_last_q <= end_beat;
        cast_addr_q <= start_addr;
        cast_deliver_q <= deliver;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (record_pop && !record.end_of_pair) begin
      cast_first_q <= record.first;
      cast_end_q   <= record.last;
    end
  end

  // Every broadcast of the item has been granted once its end marker leaves, because a record
  // waits for the previous one's broadcast to finish
  assign dispatch_fetch_item_end_o   = record_pop && record.item_end;

  // A read granted here has reached the S-Buffer once the request register is empty or taken
  assign dispatch_fetch_port_clear_o = !request_valid_q || request_taken;

endmodule
