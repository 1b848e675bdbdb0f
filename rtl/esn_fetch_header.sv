// Header pipeline of the SPU fetch unit.
// A packet header holds the codeword count of each of the 16 channels of the block. Over five
// stages we sum the counts ahead of each column's channel, turn them into bit positions and
// beat spans, and queue one record per row for dispatch. End-of-pair markers take the same
// path, so they stay in order with the rows.
module esn_fetch_header
  import esn_pkg::*;
  import esn_fetch_pkg::*;
(
    input  logic        clk_i,
    input  logic        rst_ni,
    input  logic        core_all_clear_i,
    input  layer_cfg_t  seq_all_cfg_i,
    input  logic        read_header_return_i,
    input  beat_t       sbuf_fetch_read_data_i,
    input  header_op_t  walker_header_op_i,
    input  logic        walker_header_eop_valid_i,
    input  col_vec_t    walker_header_eop_mask_i,
    input  logic        walker_header_eop_item_end_i,
    // Row records, in order
    output logic        header_dispatch_valid_o,
    output row_record_t header_dispatch_record_o,
    input  logic        dispatch_header_pop_i
);

  localparam int unsigned RowTokens = 6;
  localparam int unsigned TokenWidth = $clog2(RowTokens + 1);
  localparam int unsigned BitWidth = 15;

  logic clear;
  assign clear = core_all_clear_i;

  layer_cfg_t cfg;
  assign cfg = seq_all_cfg_i;

  logic header_return;
  logic eop_push_valid;
  col_vec_t eop_push_mask;
  logic eop_push_item_end;
  logic record_pop;
  assign header_return = read_header_return_i;
  assign eop_push_valid = walker_header_eop_valid_i;
  assign eop_push_mask = walker_header_eop_mask_i;
  assign eop_push_item_end = walker_header_eop_item_end_i;
  assign record_pop = dispatch_header_pop_i;

  header_op_t header_op;
  logic [15:0][7:0] counts;

  assign header_op = walker_header_op_i;
  assign counts = sbuf_fetch_read_data_i;

  // Codewords of the channels ahead of each column within its group of four
  logic [NumStreams-1:0][9:0] inner;
  logic [NumStreams-1:0][7:0] own_count;

  always_comb begin
    for (int col = 0; col < NumStreams; col++) begin
      inner[col] = '0;
      for (int lane = 0; lane < 3; lane++) begin
        if (2'(lane) < header_op.channel[col][1:0]) begin
          inner[col] = inner[col] + 10'(counts[4*(col>>1)+lane]);
        end
      end
      own_count[col] = header_op.present[col] ?
          counts[4*(col>>1)+int'(header_op.channel[col][1:0])] : 8'd0;
    end
  end

  // Stage 1: group sums, offsets within the group, own counts
  logic h1_valid_q;
  logic h1_eop_q;
  logic h1_item_end_q;
  col_vec_t h1_eop_mask_q;
  logic [TileRowWidth-1:0] h1_row_q;
  logic [KernelWidth-1:0] h1_kernel_col_q;
  sbuf_addr_t h1_data_addr_q;
  logic [2:0][9:0] h1_group_sum_q;
  logic [NumStreams-1:0][9:0] h1_inner_q;
  logic [NumStreams-1:0][7:0] h1_count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      h1_valid_q <= 1'b0;
    end else if (clear) begin
      h1_valid_q <= 1'b0;
    end else begin
      h1_valid_q <= header_return || eop_push_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (header_return || eop_push_valid) begin
      h1_eop_q <= !header_return;
      h1_item_end_q <= !header_return && eop_push_item_end;
      h1_eop_mask_q <= eop_push_mask;
      h1_row_q <= header_op.row;
      h1_kernel_col_q <= header_op.kernel_col;
      h1_data_addr_q <= header_op.data_addr;
      for (int group = 0; group < 3; group++) begin
        h1_group_sum_q[group] <= 10'(counts[4*group]) + 10'(counts[4*group+1]) +
            10'(counts[4*group+2]) + 10'(counts[4*group+3]);
      end
      h1_inner_q <= inner;
      h1_count_q <= own_count;
    end
  end

  // Stage 2: group bases
  logic h2_valid_q;
  logic h2_eop_q;
  logic h2_item_end_q;
  col_vec_t h2_eop_mask_q;
  logic [TileRowWidth-1:0] h2_row_q;
  logic [KernelWidth-1:0] h2_kernel_col_q;
  sbuf_addr_t h2_data_addr_q;
  logic [3:0][11:0] h2_group_base_q;
  logic [NumStreams-1:0][9:0] h2_inner_q;
  logic [NumStreams-1:0][7:0] h2_count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      h2_valid_q <= 1'b0;
    end else if (clear) begin
      h2_valid_q <= 1'b0;
    end else begin
      h2_valid_q <= h1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (h1_valid_q) begin
      h2_eop_q <= h1_eop_q;
      h2_item_end_q <= h1_item_end_q;
      h2_eop_mask_q <= h1_eop_mask_q;
      h2_row_q <= h1_row_q;
      h2_kernel_col_q <= h1_kernel_col_q;
      h2_data_addr_q <= h1_data_addr_q;
      h2_group_base_q[0] <= '0;
      h2_group_base_q[1] <= 12'(h1_group_sum_q[0]);
      h2_group_base_q[2] <= 12'(h1_group_sum_q[0]) + 12'(h1_group_sum_q[1]);
      h2_group_base_q[3] <= 12'(h1_group_sum_q[0]) + 12'(h1_group_sum_q[1]) +
          12'(h1_group_sum_q[2]);
      h2_inner_q <= h1_inner_q;
      h2_count_q <= h1_count_q;
    end
  end

  // Stage 3: codewords ahead of each column's channel
  logic h3_valid_q;
  logic h3_eop_q;
  logic h3_item_end_q;
  col_vec_t h3_eop_mask_q;
  logic [TileRowWidth-1:0] h3_row_q;
  logic [KernelWidth-1:0] h3_kernel_col_q;
  sbuf_addr_t h3_data_addr_q;
  logic [NumStreams-1:0][11:0] h3_ahead_q;
  logic [NumStreams-1:0][7:0] h3_count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      h3_valid_q <= 1'b0;
    end else if (clear) begin
      h3_valid_q <= 1'b0;
    end else begin
      h3_valid_q <= h2_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (h2_valid_q) begin
      h3_eop_q <= h2_eop_q;
      h3_item_end_q <= h2_item_end_q;
      h3_eop_mask_q <= h2_eop_mask_q;
      h3_row_q <= h2_row_q;
      h3_kernel_col_q <= h2_kernel_col_q;
      h3_data_addr_q <= h2_data_addr_q;
      for (int col = 0; col < NumStreams; col++) begin
        h3_ahead_q[col] <= h2_group_base_q[col>>1] + 12'(h2_inner_q[col]);
      end
      h3_count_q <= h2_count_q;
    end
  end

  // Stage 4: bit positions
  logic h4_valid_q;
  logic h4_eop_q;
  logic h4_item_end_q;
  col_vec_t h4_eop_mask_q;
  logic [TileRowWidth-1:0] h4_row_q;
  logic [KernelWidth-1:0] h4_kernel_col_q;
  sbuf_addr_t h4_data_addr_q;
  logic [NumStreams-1:0][BitWidth-1:0] h4_start_q;
  logic [NumStreams-1:0][10:0] h4_length_q;
  logic [NumStreams-1:0][7:0] h4_count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      h4_valid_q <= 1'b0;
    end else if (clear) begin
      h4_valid_q <= 1'b0;
    end else begin
      h4_valid_q <= h3_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (h3_valid_q) begin
      h4_eop_q <= h3_eop_q;
      h4_item_end_q <= h3_item_end_q;
      h4_eop_mask_q <= h3_eop_mask_q;
      h4_row_q <= h3_row_q;
      h4_kernel_col_q <= h3_kernel_col_q;
      h4_data_addr_q <= h3_data_addr_q;
      for (int col = 0; col < NumStreams; col++) begin
        h4_start_q[col]  <= BitWidth'(h3_ahead_q[col]) * BitWidth'(cfg.in_code_width);
        h4_length_q[col] <= 11'(h3_count_q[col]) * 11'(cfg.in_code_width);
      end
      h4_count_q <= h3_count_q;
    end
  end

  // Stage 5: beats of each column
  logic h5_valid_q;
  logic h5_eop_q;
  logic h5_item_end_q;
  col_vec_t h5_eop_mask_q;
  logic [TileRowWidth-1:0] h5_row_q;
  logic [KernelWidth-1:0] h5_kernel_col_q;
  col_vec_t h5_need_q;
  logic [NumStreams-1:0][SbufAddrWidth:0] h5_addr_q;
  logic [NumStreams-1:0][6:0] h5_bit_q;
  logic [NumStreams-1:0][7:0] h5_count_q;
  logic [NumStreams-1:0][3:0] h5_beats_q;
  logic [NumStreams-1:0][BeatIndexWidth-1:0] h5_first_q;
  logic [NumStreams-1:0][BeatIndexWidth-1:0] h5_last_q;
  logic [NumStreams-1:0][11:0] span_end;

  always_comb begin
    for (int col = 0; col < NumStreams; col++) begin
      span_end[col] = 12'(h4_start_q[col][6:0]) + 12'(h4_length_q[col]) + 12'd127;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      h5_valid_q <= 1'b0;
    end else if (clear) begin
      h5_valid_q <= 1'b0;
    end else begin
      h5_valid_q <= h4_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (h4_valid_q) begin
      h5_eop_q <= h4_eop_q;
      h5_item_end_q <= h4_item_end_q;
      h5_eop_mask_q <= h4_eop_mask_q;
      h5_row_q <= h4_row_q;
      h5_kernel_col_q <= h4_kernel_col_q;
      for (int col = 0; col < NumStreams; col++) begin
        h5_need_q[col] <= !h4_eop_q && h4_count_q[col] != '0;
        h5_addr_q[col] <= (SbufAddrWidth + 1)'(h4_data_addr_q) +
            (SbufAddrWidth + 1)'(h4_start_q[col][BitWidth-1:7]);
        h5_bit_q[col] <= h4_start_q[col][6:0];
        h5_beats_q[col] <= span_end[col][10:7];
        h5_first_q[col] <= BeatIndexWidth'(h4_start_q[col][BitWidth-1:7]);
        h5_last_q[col] <= BeatIndexWidth'(h4_start_q[col][BitWidth-1:7]) +
            BeatIndexWidth'(span_end[col][10:7]) - 1'b1;
      end
      h5_count_q <= h4_count_q;
    end
  end

  // Stage 6: ring wrap, then into the row queue
  // The queue's head is a register of its own, loaded from the ring or straight from the push, so
  // the dispatcher's row decisions start at a flop rather than behind the read-pointer mux.
  localparam int unsigned RingEntries = RowTokens - 1;
  localparam int unsigned RingPtrWidth = $clog2(RingEntries);

  row_record_t records_q[RingEntries];
  row_record_t record_head_q;
  logic [RingPtrWidth-1:0] record_write_ptr_q;
  logic [RingPtrWidth-1:0] record_read_ptr_q;
  logic [TokenWidth-1:0] record_count_q;
  row_record_t record_push;
  logic record_ring_push;
  logic record_head_push;
  logic record_ring_pop;

  always_comb begin
    record_push.end_of_pair = h5_eop_q;
    record_push.item_end = h5_item_end_q;
    record_push.eop_mask = h5_eop_mask_q;
    record_push.row = h5_row_q;
    record_push.kernel_col = h5_kernel_col_q;
    record_push.need = h5_need_q;
    record_push.bit_offset = h5_bit_q;
    record_push.count = h5_count_q;
    record_push.beats = h5_beats_q;
    record_push.first = h5_first_q;
    record_push.last = h5_last_q;
    for (int col = 0; col < NumStreams; col++) begin
      record_push.addr[col] = (h5_addr_q[col] >= (SbufAddrWidth + 1)'(SbufBeats)) ?
          SbufAddrWidth'(h5_addr_q[col] - (SbufAddrWidth + 1)'(SbufBeats)) :
          h5_addr_q[col][SbufAddrWidth-1:0];
    end
  end

  // Head and ring steering
  assign record_ring_pop = record_pop && record_count_q > TokenWidth'(1);
  assign record_head_push = h5_valid_q && (record_count_q == '0
      || (record_count_q == TokenWidth'(1) && record_pop));
  assign record_ring_push = h5_valid_q && !record_head_push;

  always_ff @(posedge clk_i) begin
    if (record_ring_push) begin
      records_q[record_write_ptr_q] <= record_push;
    end
    if (record_head_push) begin
      record_head_q <= record_push;
    end else if (record_ring_pop) begin
      record_head_q <= records_q[record_read_ptr_q];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      record_write_ptr_q <= '0;
      record_read_ptr_q <= '0;
      record_count_q <= '0;
    end else if (clear) begin
      record_write_ptr_q <= '0;
      record_read_ptr_q <= '0;
      record_count_q <= '0;
    end else begin
      if (record_ring_push) begin
        record_write_ptr_q <= (record_write_ptr_q == RingPtrWidth'(RingEntries - 1)) ? '0 :
            record_write_ptr_q + 1'b1;
      end
      if (record_ring_pop) begin
        record_read_ptr_q <= (record_read_ptr_q == RingPtrWidth'(RingEntries - 1)) ? '0 :
            record_read_ptr_q + 1'b1;
      end
      record_count_q <= record_count_q + TokenWidth'(h5_valid_q) - TokenWidth'(record_pop);
    end
  end

  assign header_dispatch_record_o = record_head_q;
  assign header_dispatch_valid_o  = record_count_q != '0;

endmodule
