// Mask loader test: random tile loads against entries read straight from the memory image
module tb_mbuf;
  import esn_pkg::*;

  localparam int unsigned Loads = 60;
  localparam int unsigned WatchdogCycles = 300_000;
  localparam int unsigned MemoryBeats = 1 << 16;

  logic                        clk = 1'b0;
  logic                        rst_n = 1'b0;
  logic                        core_all_clear = 1'b0;
  layer_cfg_t                  cfg = '0;
  logic                        load_valid = 1'b0;
  logic                        load_ready;
  mbuf_load_t                  load = '0;
  logic                        load_done;
  logic                        request_valid;
  logic                        request_ready = 1'b0;
  dma_req_t                    request;
  logic                        read_valid = 1'b0;
  logic                        read_last = 1'b0;
  beat_t                       read_data = '0;
  logic        [NumGroups-1:0] tile_start;
  logic                        tile_slot;
  logic        [NumGroups-1:0] entry_valid;
  mask_entry_t [NumGroups-1:0] entries;

  always #1 clk = ~clk;

  esn_mbuf u_dut (
      .clk_i                    (clk),
      .rst_ni                   (rst_n),
      .core_all_clear_i         (core_all_clear),
      .seq_all_cfg_i            (cfg),
      .seq_mbuf_load_valid_i    (load_valid),
      .mbuf_seq_load_ready_o    (load_ready),
      .seq_mbuf_load_i          (load),
      .mbuf_seq_load_done_o     (load_done),
      .mbuf_dma_read_req_valid_o(request_valid),
      .dma_mbuf_read_req_ready_i(request_ready),
      .mbuf_dma_read_req_o      (request),
      .dma_mbuf_read_valid_i    (read_valid),
      .dma_mbuf_read_last_i     (read_last),
      .dma_mbuf_read_data_i     (read_data),
      .mbuf_group_tile_start_o  (tile_start),
      .mbuf_group_tile_slot_o   (tile_slot),
      .mbuf_group_entry_valid_o (entry_valid),
      .mbuf_group_entry_o       (entries)
  );

  esn_bind u_bind ();

  // Memory image, 32-bit words
  logic        [         31:0] memory                [MemoryBeats * 4];
  mask_entry_t                 expected              [      NumGroups] [$];
  logic        [NumGroups-1:0] started = '0;
  logic        [NumGroups-1:0] start_wanted = '0;
  int                          errors = 0;
  longint                      cycle = 0;
  int unsigned                 entries_seen = 0;
  int unsigned                 loads_done = 0;
  int unsigned                 loads_cut = 0;
  int unsigned                 beats_outstanding = 0;
  int unsigned                 max_outstanding = 0;
  bit                          load_open = 0;
  int unsigned                 ready_percent = 70;
  int unsigned                 latency = 20;

  function automatic int unsigned pick(int unsigned bound);
    return $urandom_range(bound - 1, 0);
  endfunction

  // DMA model: requests queue up, beats come back in order after a latency, no backpressure
  typedef struct {
    longint      due;
    logic [31:0] addr;
    int unsigned beats;
  } read_t;
  read_t reads[$];

  always @(negedge clk) begin
    request_ready = pick(100) < ready_percent;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (request_valid && request_ready && !core_all_clear) begin
      if (request.addr[3:0] != 0 || request.beats == 0) begin
        errors++;
        $display("ERROR cycle %0d: bad request %h x %0d", cycle, request.addr, request.beats);
      end
      reads.push_back('{cycle + latency + pick(latency), request.addr, request.beats});
      beats_outstanding += request.beats;
      if (beats_outstanding > max_outstanding) max_outstanding = beats_outstanding;
    end
    if (cycle > WatchdogCycles) begin
      $display("FAIL tb_mbuf: watchdog at cycle %0d", cycle);
      $fatal(1);
    end
  end

  initial begin : dma_return
    forever begin
      @(negedge clk);
      read_valid = 1'b0;
      read_last  = 1'b0;
      if (core_all_clear) begin
        reads.delete();
        beats_outstanding = 0;
      end else if (reads.size() != 0 && reads[0].due <= cycle && pick(4) != 0) begin
        int unsigned word;
        word = reads[0].addr >> 2;
        read_valid = 1'b1;
        read_data = {memory[word+3], memory[word+2], memory[word+1], memory[word]};
        reads[0].addr += 16;
        reads[0].beats--;
        beats_outstanding--;
        if (reads[0].beats == 0) begin
          read_last = 1'b1;
          void'(reads.pop_front());
        end
      end
    end
  end

  // Entry checks
  always @(posedge clk) begin
    if (rst_n && !core_all_clear) begin
      for (int group = 0; group < NumGroups; group++) begin
        if (tile_start[group]) begin
          if (!start_wanted[group] || started[group]) begin
            errors++;
            $display("ERROR cycle %0d: unexpected tile start for group %0d", cycle, group);
          end
          if (tile_slot != load.tile_slot) begin
            errors++;
            $display("ERROR cycle %0d: tile start with slot %0d", cycle, tile_slot);
          end
          started[group] = 1'b1;
        end
        if (entry_valid[group]) begin
          entries_seen++;
          if (!started[group] || expected[group].size() == 0
              || entries[group] != expected[group][0]) begin
            errors++;
            if (errors < 10) begin
              $display("ERROR cycle %0d: group %0d entry %p, expected %p", cycle, group,
                       entries[group], expected[group].size() != 0 ? expected[group][0] : '0);
            end
          end
          if (expected[group].size() != 0) void'(expected[group].pop_front());
        end
      end
      if (load_done) begin
        loads_done++;
        for (int group = 0; group < NumGroups; group++) begin
          if (expected[group].size() != 0 || started[group] != start_wanted[group]) begin
            errors++;
            $display("ERROR cycle %0d: done with group %0d incomplete", cycle, group);
          end
        end
        if (!load_open) begin
          errors++;
          $display("ERROR cycle %0d: done without a load", cycle);
        end
        load_open = 0;
      end
    end
  end

  // Layer: masks of up to 8 blocks, each a sorted stream over a 128 x 128 map
  task automatic make_layer();
    cfg = '0;
    cfg.mask_base = 32'h0001_0000 + 32'(pick(64)) * 16;
    cfg.mask_ob_stride = 32'h0000_4000 + 32'(pick(16)) * 16;
    cfg.out_channels = ChannelWidth'(1 + pick(8 * 16));
    for (int word = 0; word < MemoryBeats * 4; word++) memory[word] = $urandom;
    for (int ob = 0; ob < 8; ob++) begin
      int unsigned base;
      int unsigned position;
      base = (cfg.mask_base + ob * cfg.mask_ob_stride) >> 2;
      position = 0;
      for (int index = 0; index < 4096; index++) begin
        logic [31:0] word;
        position += 1 + pick(6);
        word = '0;
        word[6:0] = 7'(position % 128);
        word[13:7] = 7'(position / 128);
        word[31:16] = 16'(1 + pick(65535));
        memory[base+index] = word;
      end
    end
  endtask

  task automatic run_load(bit clear_midway);
    logic       [NumGroups-1:0] exists;
    mbuf_load_t                 request_load;

    request_load = '0;
    request_load.tile_slot = pick(2);
    request_load.tile_row_first = coord_t'(pick(96));
    request_load.tile_rows = 1 + pick(MaxTileRows);
    exists = NumGroups'(pick(16));
    if (pick(4) == 0) exists = '1;
    for (int group = 0; group < NumGroups; group++) begin
      int unsigned ob;
      int unsigned count;
      int unsigned first;
      ob = pick(8);
      count = pick(5) == 0 ? 0 : pick(5) == 0 ? MaxTileEntries : pick(MaxTileEntries + 1);
      first = pick(3000);
      request_load.group_exists[group] = exists[group];
      request_load.group_ob[group] = BlockWidth'(ob);
      request_load.group_entries[group] = EntryCountWidth'(count);
      request_load.group_ordinal_base[group] = GlobalOrdinalWidth'(first);
      expected[group].delete();
      if (!exists[group]) continue;
      for (int index = 0; index < count; index++) begin
        logic [31:0] word;
        mask_entry_t entry;
        word = memory[((cfg.mask_base+ob*cfg.mask_ob_stride)>>2)+first+index];
        entry.tile_slot = request_load.tile_slot;
        entry.ordinal = ordinal_t'(index);
        entry.row = TileRowWidth'(word[13:7] - request_load.tile_row_first);
        entry.col = word[6:0];
        for (int lane = 0; lane < NumLanes; lane++) begin
          entry.lanes[lane] = word[16+lane] && ob * 16 + lane < cfg.out_channels;
        end
        expected[group].push_back(entry);
      end
    end

    while (!load_ready) @(negedge clk);
    started = '0;
    start_wanted = exists;
    load_open = 1;
    load_valid = 1'b1;
    load = request_load;
    @(negedge clk);
    load_valid = 1'b0;

    if (clear_midway) begin
      repeat (20 + pick(200)) @(negedge clk);
      if (load_open) loads_cut++;
      core_all_clear = 1'b1;
      @(negedge clk);
      core_all_clear = 1'b0;
      load_open = 0;
      for (int group = 0; group < NumGroups; group++) expected[group].delete();
      repeat (2) @(negedge clk);
    end else begin
      while (load_open) @(negedge clk);
    end
  endtask

  initial begin
    int unsigned seed;
    longint      start;
    longint      slowest = 0;
    if (!$value$plusargs("verilator+seed+%d", seed)) seed = 1;
    void'($urandom(seed));
    make_layer();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    for (int index = 0; index < Loads; index++) begin
      if (index % 20 == 10) make_layer();
      ready_percent = index < 10 ? 100 : 20 + pick(81);
      latency = index < 10 ? 40 : 1 + pick(60);
      start = cycle;
      run_load(index % 15 == 14);
      if (index < 10 && cycle - start > slowest) slowest = cycle - start;
    end
    repeat (10) @(negedge clk);

    if (errors == 0 && loads_cut != 0 && loads_done == Loads - loads_cut
        && entries_seen > 10_000) begin
      $display(
          "PASS tb_mbuf: seed %0d, %0d loads, %0d entries, peak %0d beats in flight, %0d cycles",
          seed, loads_done, entries_seen, max_outstanding, cycle);
      $finish;
    end else begin
      $display("FAIL tb_mbuf: %0d errors, %0d loads done, %0d entries", errors, loads_done,
               entries_seen);
      $fatal(1);
    end
  end

endmodule
