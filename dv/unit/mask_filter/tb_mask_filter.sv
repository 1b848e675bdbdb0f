// Mask filter test: hits, misses and ordinals against the entry lists of both tile slots
module tb_mask_filter;
  import esn_pkg::*;

  localparam int unsigned WatchdogCycles = 200_000;
  localparam int unsigned RandomTiles = 24;

  typedef struct packed {
    logic      pair_end;
    ordinal_t  ordinal;
    col_vec_t  cols;
    pair_tag_t tag;
  } item_t;

  logic                         clk = 1'b0;
  logic                         rst_n = 1'b0;
  logic                         tile_start = 1'b0;
  logic                         tile_slot = 1'b0;
  logic                         entry_valid = 1'b0;
  mask_entry_t                  entry = '0;
  logic                         in_valid = 1'b0;
  logic                         in_ready;
  logic        [IssueWidth-1:0] in_event_valid = '0;
  out_event_t  [IssueWidth-1:0] in_event = '0;
  logic                         in_pair_end = 1'b0;
  pair_tag_t                    in_tag = '0;
  logic                         out_valid;
  logic                         out_ready = 1'b0;
  logic        [IssueWidth-1:0] out_event_valid;
  psum_event_t [IssueWidth-1:0] out_event;
  logic                         out_pair_end;
  pair_tag_t                    out_tag;

  always #1 clk = ~clk;

  esn_mask_filter u_dut (
      .clk_i                      (clk),
      .rst_ni                     (rst_n),
      .core_all_clear_i           (1'b0),
      .seq_all_cfg_i              ('0),
      .mbuf_filter_tile_start_i   (tile_start),
      .mbuf_filter_tile_slot_i    (tile_slot),
      .mbuf_filter_entry_valid_i  (entry_valid),
      .mbuf_filter_entry_i        (entry),
      .im2col_filter_valid_i      (in_valid),
      .filter_im2col_ready_o      (in_ready),
      .im2col_filter_event_valid_i(in_event_valid),
      .im2col_filter_event_i      (in_event),
      .im2col_filter_pair_end_i   (in_pair_end),
      .im2col_filter_tag_i        (in_tag),
      .filter_accum_valid_o       (out_valid),
      .accum_filter_ready_i       (out_ready),
      .filter_accum_event_valid_o (out_event_valid),
      .filter_accum_event_o       (out_event),
      .filter_accum_pair_end_o    (out_pair_end),
      .filter_accum_tag_o         (out_tag)
  );

  esn_bind u_bind ();

  // Reference: the retained positions of each slot, in entry order
  int          ordinal_of          [NumTileSlots] [MaxTileRows][MaxMapSize];
  item_t       expected            [           $];
  int          errors = 0;
  longint      cycle = 0;
  int unsigned hits = 0;
  int unsigned misses = 0;
  int unsigned outputs = 0;
  int unsigned ready_percent = 100;

  function automatic int unsigned pick(int unsigned bound);
    return $urandom_range(bound - 1, 0);
  endfunction

  // Positions are given as row * 128 + col, ascending
  task automatic load_tile(logic slot, int unsigned positions[$]);
    for (int row = 0; row < MaxTileRows; row++) begin
      for (int col = 0; col < MaxMapSize; col++) ordinal_of[slot][row][col] = -1;
    end
    tile_start = 1'b1;
    tile_slot  = slot;
    @(negedge clk);
    tile_start = 1'b0;
    foreach (positions[index]) begin
      if (pick(3) == 0) begin
        entry_valid = 1'b0;
        @(negedge clk);
      end
      entry_valid = 1'b1;
      entry.tile_slot = slot;
      entry.ordinal = ordinal_t'(index);
      entry.row = TileRowWidth'(positions[index] / MaxMapSize);
      entry.col = coord_t'(positions[index] % MaxMapSize);
      entry.lanes = lane_mask_t'(pick(1 << 16));
      ordinal_of[slot][positions[index]/MaxMapSize][positions[index]%MaxMapSize] = index;
      @(negedge clk);
    end
    entry_valid = 1'b0;
    @(negedge clk);
  endtask

  // Random mask over rows x width positions, at most 256 entries
  function automatic void random_positions(int unsigned rows, int unsigned width,
                                           int unsigned percent, ref int unsigned positions[$]);
    positions.delete();
    for (int row = 0; row < rows; row++) begin
      for (int col = 0; col < width; col++) begin
        if (pick(100) < percent && positions.size() < MaxTileEntries) begin
          positions.push_back(row * MaxMapSize + col);
        end
      end
    end
  endfunction

  task automatic send_bundle(logic [IssueWidth-1:0] valid, out_event_t [IssueWidth-1:0] events,
                             logic end_of_pair, pair_tag_t tag);
    repeat (pick(
        4
    ) == 0 ? pick(
        4
    ) : 0) begin
      in_valid = 1'b0;
      @(negedge clk);
    end
    in_valid = 1'b1;
    in_event_valid = valid;
    in_event = events;
    in_pair_end = end_of_pair;
    in_tag = tag;
    @(posedge clk);
    while (!in_ready) @(posedge clk);
    @(negedge clk);
    in_valid = 1'b0;
    in_event_valid = IssueWidth'(pick(8));
  endtask

  // One pair: ascending positions over rows x width, packed into bundles of up to three
  task automatic send_pair(logic slot, int unsigned rows, int unsigned width, int unsigned percent);
    pair_tag_t   tag;
    int unsigned positions  [$];
    int unsigned next = 0;
    bit          closed = 0;

    tag = pair_tag_t'(pick(1 << $bits(pair_tag_t)));
    tag.tile_slot = slot;
    for (int row = 0; row < rows; row++) begin
      for (int col = 0; col < width; col++) begin
        if (pick(100) < percent) positions.push_back(row * MaxMapSize + col);
      end
    end

    while (next < positions.size()) begin
      logic       [IssueWidth-1:0] valid;
      out_event_t [IssueWidth-1:0] events;
      valid  = '0;
      events = out_event_t'({$urandom, $urandom});
      for (int position = 0; position < IssueWidth; position++) begin
        if (next < positions.size() && pick(5) != 0) begin
          int unsigned row;
          int unsigned col;
          int          ordinal;
          row = positions[next] / MaxMapSize;
          col = positions[next] % MaxMapSize;
          valid[position] = 1'b1;
          events[position].row = TileRowWidth'(row);
          events[position].col = coord_t'(col);
          events[position].cols = col_vec_t'(1 + pick(255));
          ordinal = ordinal_of[slot][row][col];
          if (ordinal >= 0) begin
            expected.push_back('{1'b0, ordinal_t'(ordinal), events[position].cols, tag});
            hits++;
          end else begin
            misses++;
          end
          next++;
        end
      end
      closed = next >= positions.size() && pick(2) == 0;
      send_bundle(valid, events, closed, tag);
    end
    if (!closed) send_bundle('0, out_event_t'({$urandom, $urandom}), 1'b1, tag);
    expected.push_back('{1'b1, '0, '0, tag});
  endtask

  // Output side: random ready, every event and pair end compared in order
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (out_valid && out_ready) begin
      outputs++;
      for (int position = 0; position < IssueWidth; position++) begin
        if (out_event_valid[position]) begin
          if (expected.size() == 0 || expected[0].pair_end
              || expected[0].ordinal != out_event[position].ordinal
              || expected[0].cols != out_event[position].cols || expected[0].tag != out_tag) begin
            errors++;
            if (errors < 10) begin
              $display("ERROR cycle %0d: event ordinal %0d cols %h, expected %p", cycle,
                       out_event[position].ordinal, out_event[position].cols,
                       expected.size() != 0 ? expected[0] : '0);
            end
          end
          if (expected.size() != 0) void'(expected.pop_front());
        end
      end
      if (out_pair_end) begin
        if (expected.size() == 0 || !expected[0].pair_end || expected[0].tag != out_tag) begin
          errors++;
          if (errors < 10) $display("ERROR cycle %0d: unexpected pair end", cycle);
        end
        if (expected.size() != 0) void'(expected.pop_front());
      end
    end
    if (cycle > WatchdogCycles) begin
      $display("FAIL tb_mask_filter: watchdog at cycle %0d", cycle);
      $fatal(1);
    end
  end

  always @(negedge clk) begin
    out_ready = pick(100) < ready_percent;
  end

  task automatic drain();
    while (expected.size() != 0) @(negedge clk);
    repeat (8) @(negedge clk);
  endtask

  initial begin
    int unsigned seed;
    int unsigned positions[$];
    if (!$value$plusargs("verilator+seed+%d", seed)) seed = 1;
    void'($urandom(seed));

    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // Directed slot 0: edge columns, a full row, empty rows between
    positions = '{0, 1, 127, 2 * 128 + 5, 2 * 128 + 64, 2 * 128 + 127};
    for (int col = 0; col < MaxMapSize; col++) positions.push_back(3 * 128 + col);
    positions.push_back(31 * 128 + 0);
    positions.push_back(31 * 128 + 126);
    load_tile(1'b0, positions);

    // Directed slot 1: one entry per row, on the diagonal
    positions.delete();
    for (int row = 0; row < MaxTileRows; row++) positions.push_back(row * 128 + row * 4);
    load_tile(1'b1, positions);

    ready_percent = 100;
    for (int pass = 0; pass < 4; pass++) begin
      send_pair(1'b0, 32, 128, 50);
      send_pair(1'b1, 32, 128, 10);
    end
    send_pair(1'b0, 4, 128, 100);
    drain();

    // Reload slot 0 with fewer rows while slot 1 runs, then old rows must miss
    fork
      begin
        random_positions(6, 40, 30, positions);
        load_tile(1'b0, positions);
      end
      for (int pass = 0; pass < 3; pass++) send_pair(1'b1, 32, 128, 20);
    join
    for (int pass = 0; pass < 3; pass++) send_pair(1'b0, 32, 128, 30);
    drain();

    // Random tiles, tiny and wide maps, with output backpressure
    for (int tile = 0; tile < RandomTiles; tile++) begin
      logic        slot;
      int unsigned rows;
      int unsigned width;
      slot = tile[0];
      rows = 1 + pick(MaxTileRows);
      width = pick(3) == 0 ? 1 + pick(4) : 1 + pick(MaxMapSize);
      ready_percent = 30 + pick(71);
      random_positions(rows, width, 5 + pick(90), positions);
      drain();
      load_tile(slot, positions);
      for (int pass = 0; pass < 1 + pick(5); pass++) begin
        send_pair(slot, rows, width, 10 + pick(90));
      end
    end
    drain();

    if (errors == 0 && hits > 1000 && misses > 1000) begin
      $display(
          "PASS tb_mask_filter: seed %0d, %0d hits, %0d misses, %0d output bundles, %0d cycles",
          seed, hits, misses, outputs, cycle);
      $finish;
    end else begin
      $display("FAIL tb_mask_filter: %0d errors, %0d hits, %0d misses", errors, hits, misses);
      $fatal(1);
    end
  end

endmodule
