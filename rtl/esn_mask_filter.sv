// Mask index of one SPU. For each of the two tile slots we keep a 128-bit column bitmap per tile
// row in a RAM, plus the ordinal of the row's first entry in flops. An event hits when its bitmap
// bit is set, and its ordinal is the row base plus the bits set below its column. Lookups read
// one bitmap row per cycle into a row cache, so a bundle that reaches into a second new row is
// split and takes an extra cycle.
module esn_mask_filter
  import esn_pkg::*;
#(
    parameter int unsigned MapSize  = MaxMapSize,
    parameter int unsigned TileRows = MaxTileRows
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic                         core_all_clear_i,
    input  layer_cfg_t                   seq_all_cfg_i,
    input  logic                         mbuf_filter_tile_start_i,
    input  logic                         mbuf_filter_tile_slot_i,
    input  logic                         mbuf_filter_entry_valid_i,
    input  mask_entry_t                  mbuf_filter_entry_i,
    input  logic                         im2col_filter_valid_i,
    output logic                         filter_im2col_ready_o,
    input  logic        [IssueWidth-1:0] im2col_filter_event_valid_i,
    input  out_event_t  [IssueWidth-1:0] im2col_filter_event_i,
    input  logic                         im2col_filter_pair_end_i,
    input  pair_tag_t                    im2col_filter_tag_i,
    output logic                         filter_accum_valid_o,
    input  logic                         accum_filter_ready_i,
    output logic        [IssueWidth-1:0] filter_accum_event_valid_o,
    output psum_event_t [IssueWidth-1:0] filter_accum_event_o,
    output logic                         filter_accum_pair_end_o,
    output pair_tag_t                    filter_accum_tag_o
);

  localparam int unsigned BitmapRows = NumTileSlots * TileRows;
  localparam int unsigned BitmapAddrWidth = $clog2(BitmapRows);
  localparam int unsigned RowAddrWidth = $clog2(TileRows);
  localparam int unsigned ChunkWidth = 16;
  localparam int unsigned NumChunks = MapSize / ChunkWidth;
  localparam int unsigned ChunkCountWidth = $clog2(ChunkWidth + 1);

  typedef logic [MapSize-1:0] bitmap_t;
  typedef logic [TileRowWidth-1:0] tile_row_t;
  typedef logic [NumChunks-1:0][ChunkCountWidth-1:0] chunk_counts_t;

  function automatic logic [BitmapAddrWidth-1:0] bitmap_addr(logic slot, tile_row_t row);
    return {slot, row[RowAddrWidth-1:0]};
  endfunction

  function automatic logic [ChunkCountWidth-1:0] count_ones(logic [ChunkWidth-1:0] bits);
    logic [ChunkCountWidth-1:0] count;
    count = '0;
    for (int bit_index = 0; bit_index < ChunkWidth; bit_index++) begin
      count = count + ChunkCountWidth'(bits[bit_index]);
    end
    return count;
  endfunction

  // Control clear
  logic clear;
  assign clear = core_all_clear_i;

  // Index build inputs
  logic      start_q;
  logic      start_slot_q;
  logic      entry_valid_q;
  logic      entry_tile_slot_q;
  ordinal_t  entry_ordinal_q;
  tile_row_t entry_row_q;
  coord_t    entry_col_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      start_q       <= 1'b0;
      start_slot_q  <= 1'b0;
      entry_valid_q <= 1'b0;
    end else if (clear) begin
      start_q       <= 1'b0;
      start_slot_q  <= 1'b0;
      entry_valid_q <= 1'b0;
    end else begin
      start_q       <= mbuf_filter_tile_start_i;
      entry_valid_q <= mbuf_filter_entry_valid_i;
      if (mbuf_filter_tile_start_i) begin
        start_slot_q <= mbuf_filter_tile_slot_i;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (mbuf_filter_entry_valid_i) begin
      entry_tile_slot_q <= mbuf_filter_entry_i.tile_slot;
      entry_ordinal_q   <= mbuf_filter_entry_i.ordinal;
      entry_row_q       <= mbuf_filter_entry_i.row;
      entry_col_q       <= mbuf_filter_entry_i.col;
    end
  end

  // Row under construction
  logic      build_valid_q;
  logic      build_slot_q;
  tile_row_t build_row_q;
  bitmap_t   build_bits_q;
  logic      build_same_row;
  bitmap_t   build_bits_d;

  assign build_same_row = build_valid_q && build_slot_q == entry_tile_slot_q
                       && build_row_q == entry_row_q;
  assign build_bits_d = (build_same_row ? build_bits_q : '0) | (bitmap_t'(1) << entry_col_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      build_valid_q <= 1'b0;
      build_slot_q  <= 1'b0;
      build_row_q   <= '0;
    end else if (clear) begin
      build_valid_q <= 1'b0;
      build_slot_q  <= 1'b0;
      build_row_q   <= '0;
    end else if (entry_valid_q) begin
      build_valid_q <= 1'b1;
      build_slot_q  <= entry_tile_slot_q;
      build_row_q   <= entry_row_q;
    end else if (start_q && start_slot_q == build_slot_q) begin
      build_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (entry_valid_q) begin
      build_bits_q <= build_bits_d;
    end
  end

  // Row presence and base ordinals
  logic     [NumTileSlots-1:0][TileRows-1:0] row_present_q;
  ordinal_t [NumTileSlots-1:0][TileRows-1:0] row_base_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      row_present_q <= '0;
    end else if (clear) begin
      row_present_q <= '0;
    end else begin
      if (start_q) begin
        row_present_q[start_slot_q] <= '0;
      end
      if (entry_valid_q) begin
        row_present_q[entry_tile_slot_q][entry_row_q] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (entry_valid_q && !build_same_row) begin
      row_base_q[entry_tile_slot_q][entry_row_q] <= entry_ordinal_q;
    end
  end

  // Bitmap RAM
  logic                          bitmap_read;
  logic    [BitmapAddrWidth-1:0] bitmap_read_addr;
  bitmap_t                       bitmap_read_data;
  logic    [BitmapAddrWidth-1:0] bitmap_write_addr;

  assign bitmap_write_addr = bitmap_addr(entry_tile_slot_q, entry_row_q);

  esn_ram_1r1w #(
      .Depth (BitmapRows),
      .Width (MapSize),
      .Slices(1)
  ) u_bitmap_ram (
      .clk_i  (clk_i),
      .re_i   (bitmap_read),
      .raddr_i(bitmap_read_addr),
      .rdata_o(bitmap_read_data),
      .we_i   (entry_valid_q),
      .waddr_i(bitmap_write_addr),
      .wdata_i(build_bits_d)
  );

  // Stage 1: input bundle and row split
  logic                        s1_valid_q;
  logic       [IssueWidth-1:0] s1_event_valid_q;
  out_event_t [IssueWidth-1:0] s1_event_q;
  logic                        s1_pair_end_q;
  pair_tag_t                   s1_tag_q;

  // Most recently requested bitmap row
  logic                        last_valid_q;
  logic                        last_slot_q;
  tile_row_t                   last_row_q;

  logic       [IssueWidth-1:0] s1_new_row;
  logic       [IssueWidth-1:0] s1_issue;
  logic       [IssueWidth-1:0] s1_use_read;
  logic                        s1_read;
  tile_row_t                   s1_read_row;
  logic                        s1_all_issued;
  logic                        s1_collision;
  logic                        s1_advance;
  logic                        s2_ready;

  always_comb begin
    logic        prior_valid;
    tile_row_t   prior_row;
    int unsigned new_rows;

    prior_valid = last_valid_q && last_slot_q == s1_tag_q.tile_slot;
    prior_row = last_row_q;
    new_rows = 0;
    s1_new_row = '0;
    s1_issue = '0;
    s1_use_read = '0;
    s1_read = 1'b0;
    s1_read_row = '0;

    for (int position = 0; position < IssueWidth; position++) begin
      if (s1_event_valid_q[position]) begin
        if (!(prior_valid && prior_row == s1_event_q[position].row)) begin
          s1_new_row[position] = 1'b1;
          new_rows++;
        end
        prior_valid = 1'b1;
        prior_row   = s1_event_q[position].row;

        // Only one bitmap read per cycle, so stop at the second new row
        if (new_rows <= 1) begin
          s1_issue[position] = 1'b1;
          s1_use_read[position] = new_rows == 1;
          if (s1_new_row[position]) begin
            s1_read = 1'b1;
            s1_read_row = s1_event_q[position].row;
          end
        end
      end
    end
  end

  assign s1_all_issued = (s1_event_valid_q & ~s1_issue) == '0;

  // Hold the read for a cycle when the index build writes the same row, because the RAM
  // does not define read data then.
  assign bitmap_read_addr = bitmap_addr(s1_tag_q.tile_slot, s1_read_row);
  assign s1_collision = s1_read && entry_valid_q && bitmap_write_addr == bitmap_read_addr;

  assign s1_advance = s1_valid_q && s2_ready && !s1_collision;
  assign filter_im2col_ready_o = !s1_valid_q || (s1_advance && s1_all_issued);

  assign bitmap_read = s1_advance && s1_read;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q       <= 1'b0;
      s1_event_valid_q <= '0;
    end else if (clear) begin
      s1_valid_q       <= 1'b0;
      s1_event_valid_q <= '0;
    end else if (filter_im2col_ready_o) begin
      s1_valid_q       <= im2col_filter_valid_i;
      s1_event_valid_q <= im2col_filter_event_valid_i;
    end else if (s1_advance) begin
      s1_event_valid_q <= s1_event_valid_q & ~s1_issue;
    end
  end

  always_ff @(posedge clk_i) begin
    if (filter_im2col_ready_o && im2col_filter_valid_i) begin
      s1_event_q    <= im2col_filter_event_i;
      s1_pair_end_q <= im2col_filter_pair_end_i;
      s1_tag_q      <= im2col_filter_tag_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_valid_q <= 1'b0;
      last_slot_q  <= 1'b0;
      last_row_q   <= '0;
    end else if (clear) begin
      last_valid_q <= 1'b0;
      last_slot_q  <= 1'b0;
      last_row_q   <= '0;
    end else if (bitmap_read) begin
      last_valid_q <= 1'b1;
      last_slot_q  <= s1_tag_q.tile_slot;
      last_row_q   <= s1_read_row;
    end else if ((start_q && start_slot_q == last_slot_q)
                 || (entry_valid_q && entry_tile_slot_q == last_slot_q)) begin
      last_valid_q <= 1'b0;
    end
  end

  // Stage 2: bitmap select and chunk popcounts
  logic                           s2_valid_q;
  logic          [IssueWidth-1:0] s2_event_valid_q;
  coord_t        [IssueWidth-1:0] s2_col_q;
  col_vec_t      [IssueWidth-1:0] s2_cols_q;
  logic          [IssueWidth-1:0] s2_use_read_q;
  logic          [IssueWidth-1:0] s2_present_q;
  ordinal_t      [IssueWidth-1:0] s2_base_q;
  logic                           s2_read_q;
  logic                           s2_pair_end_q;
  pair_tag_t                      s2_tag_q;
  bitmap_t                        row_cache_q;

  logic          [IssueWidth-1:0] s2_hit;
  chunk_counts_t [IssueWidth-1:0] s2_counts;
  logic                           s2_keep;
  logic                           s3_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
    end else if (clear) begin
      s2_valid_q <= 1'b0;
    end else if (s2_ready) begin
      s2_valid_q <= s1_advance;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s1_advance) begin
      s2_event_valid_q <= s1_issue;
      s2_use_read_q    <= s1_use_read;
      s2_read_q        <= s1_read;
      s2_pair_end_q    <= s1_pair_end_q && s1_all_issued;
      s2_tag_q         <= s1_tag_q;
      for (int position = 0; position < IssueWidth; position++) begin
        s2_col_q[position]     <= s1_event_q[position].col;
        s2_cols_q[position]    <= s1_event_q[position].cols;
        s2_present_q[position] <= row_present_q[s1_tag_q.tile_slot][s1_event_q[position].row];
        s2_base_q[position]    <= row_base_q[s1_tag_q.tile_slot][s1_event_q[position].row];
      end
    end
  end

  always_comb begin
    bitmap_t row_bits;
    bitmap_t below;

    for (int position = 0; position < IssueWidth; position++) begin
      row_bits = s2_use_read_q[position] ? bitmap_read_data : row_cache_q;
      if (!s2_present_q[position]) begin
        row_bits = '0;
      end
      below = row_bits & ((bitmap_t'(1) << s2_col_q[position]) - bitmap_t'(1));
      s2_hit[position] = s2_event_valid_q[position] && row_bits[s2_col_q[position]];
      for (int chunk = 0; chunk < NumChunks; chunk++) begin
        s2_counts[position][chunk] = count_ones(below[chunk*ChunkWidth+:ChunkWidth]);
      end
    end
  end

  // Bundles that lost every event and carry no pair end are dropped here
  assign s2_keep  = s2_valid_q && (s2_hit != '0 || s2_pair_end_q);
  assign s2_ready = !s2_valid_q || s3_ready;

  always_ff @(posedge clk_i) begin
    if (s2_valid_q && s3_ready && s2_read_q) begin
      row_cache_q <= bitmap_read_data;
    end
  end

  // Stage 3: ordinal sum
  logic                           s3_valid_q;
  logic          [IssueWidth-1:0] s3_event_valid_q;
  col_vec_t      [IssueWidth-1:0] s3_cols_q;
  ordinal_t      [IssueWidth-1:0] s3_base_q;
  chunk_counts_t [IssueWidth-1:0] s3_counts_q;
  logic                           s3_pair_end_q;
  pair_tag_t                      s3_tag_q;
  ordinal_t      [IssueWidth-1:0] s3_ordinal;
  logic                           out_ready;

  assign s3_ready = !s3_valid_q || out_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s3_valid_q <= 1'b0;
    end else if (clear) begin
      s3_valid_q <= 1'b0;
    end else if (s3_ready) begin
      s3_valid_q <= s2_keep;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s3_ready && s2_keep) begin
      s3_event_valid_q <= s2_hit;
      s3_cols_q        <= s2_cols_q;
      s3_base_q        <= s2_base_q;
      s3_counts_q      <= s2_counts;
      s3_pair_end_q    <= s2_pair_end_q;
      s3_tag_q         <= s2_tag_q;
    end
  end

  always_comb begin
    for (int position = 0; position < IssueWidth; position++) begin
      s3_ordinal[position] = s3_base_q[position];
      for (int chunk = 0; chunk < NumChunks; chunk++) begin
        s3_ordinal[position] = s3_ordinal[position] + OrdinalWidth'(s3_counts_q[position][chunk]);
      end
    end
  end

  // Output register
  logic                         out_valid_q;
  logic        [IssueWidth-1:0] out_event_valid_q;
  psum_event_t [IssueWidth-1:0] out_event_q;
  logic                         out_pair_end_q;
  pair_tag_t                    out_tag_q;

  assign out_ready = !out_valid_q || accum_filter_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
    end else if (clear) begin
      out_valid_q <= 1'b0;
    end else if (out_ready) begin
      out_valid_q <= s3_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (out_ready && s3_valid_q) begin
      out_event_valid_q <= s3_event_valid_q;
      out_pair_end_q    <= s3_pair_end_q;
      out_tag_q         <= s3_tag_q;
      for (int position = 0; position < IssueWidth; position++) begin
        out_event_q[position].ordinal <= s3_ordinal[position];
        out_event_q[position].cols    <= s3_cols_q[position];
      end
    end
  end

  assign filter_accum_valid_o       = out_valid_q;
  assign filter_accum_event_valid_o = out_valid_q ? out_event_valid_q : '0;
  assign filter_accum_event_o       = out_event_q;
  assign filter_accum_pair_end_o    = out_valid_q && out_pair_end_q;
  assign filter_accum_tag_o         = out_tag_q;

endmodule
