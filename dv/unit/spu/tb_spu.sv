// SPU pair testbench: a group's weight fetcher and both SPUs against a reference convolution
module tb_spu;
  import esn_pkg::*;

  localparam int unsigned MaxT = NumContexts;
  localparam int unsigned MaxChannels = 48;
  localparam int unsigned MaxHeight = 20;
  localparam int unsigned MaxWidth = 40;
  localparam int unsigned WatchdogCycles = 400_000;

  logic clk;
  logic rst_n;
  logic clear;

  esn_bind u_bind ();

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Stimulus driven into the design, assigned only at clock edges
  layer_cfg_t cfg;
  logic cfg_load;
  ctx_job_t [NumContexts-1:0] ctx;
  logic cmd_valid;
  weight_cmd_t cmd;
  logic dma_req_ready;
  logic dma_read_valid;
  logic dma_read_last;
  beat_t dma_read_data;
  logic [SpusPerGroup-1:0] item_valid;
  window_item_t [SpusPerGroup-1:0] item;
  logic [SpusPerGroup-1:0] sbuf_ready;
  beat_t [SpusPerGroup-1:0] sbuf_data;
  logic tile_start;
  logic tile_slot;
  logic entry_valid;
  mask_entry_t entry;
  logic commit_valid;
  commit_read_t commit;

  // Design outputs
  logic cmd_ready;
  logic wfetch_idle;
  logic dma_req_valid;
  dma_req_t dma_req;
  logic [SpusPerGroup-1:0] write_valid;
  wbuf_write_t write;
  logic [SpusPerGroup-1:0][WbufBlocks-1:0] slot_free;
  logic [SpusPerGroup-1:0] item_take;
  logic [SpusPerGroup-1:0] item_ack;
  logic [SpusPerGroup-1:0] sbuf_read_valid;
  sbuf_addr_t [SpusPerGroup-1:0] sbuf_read_addr;
  logic [SpusPerGroup-1:0][NumLanes-1:0][PsumWidth-1:0] psum;
  logic [SpusPerGroup-1:0] done_valid;
  ctx_slot_t [SpusPerGroup-1:0] done_slot;
  logic [SpusPerGroup-1:0] sweep_busy;
  logic [SpusPerGroup-1:0][1:0] spu_events;
  logic [SpusPerGroup-1:0][6:0] spu_adds;
  logic [SpusPerGroup-1:0] spu_busy;
  logic [SpusPerGroup-1:0] stream_error;

  esn_wfetch #(
      .GroupIndex(0)
  ) u_wfetch (
      .clk_i                      (clk),
      .rst_ni                     (rst_n),
      .core_all_clear_i           (clear),
      .seq_all_cfg_i              (cfg),
      .seq_wfetch_cmd_valid_i     (cmd_valid),
      .wfetch_seq_cmd_ready_o     (cmd_ready),
      .seq_wfetch_cmd_i           (cmd),
      .wfetch_seq_idle_o          (wfetch_idle),
      .wfetch_dma_read_req_valid_o(dma_req_valid),
      .dma_wfetch_read_req_ready_i(dma_req_ready),
      .wfetch_dma_read_req_o      (dma_req),
      .dma_wfetch_read_valid_i    (dma_read_valid),
      .dma_wfetch_read_last_i     (dma_read_last),
      .dma_wfetch_read_data_i     (dma_read_data),
      .wfetch_spu_write_valid_o   (write_valid),
      .wfetch_spu_write_o         (write),
      .spu_wfetch_slot_free_i     (slot_free)
  );

  for (genvar spu = 0; spu < SpusPerGroup; spu++) begin : gen_spu
    esn_spu u_spu (
        .clk_i                   (clk),
        .rst_ni                  (rst_n),
        .group_index_i           ('0),
        .spu_index_i             (SpuIndexWidth'(spu)),
        .core_all_clear_i        (clear),
        .seq_all_cfg_i           (cfg),
        .seq_all_cfg_load_i      (cfg_load),
        .sched_all_ctx_i         (ctx),
        .sbuf_spu_item_valid_i   (item_valid[spu]),
        .sbuf_spu_item_i         (item[spu]),
        .spu_sbuf_item_take_o    (item_take[spu]),
        .spu_sbuf_item_ack_o     (item_ack[spu]),
        .spu_sbuf_read_valid_o   (sbuf_read_valid[spu]),
        .sbuf_spu_read_ready_i   (sbuf_ready[spu]),
        .spu_sbuf_read_addr_o    (sbuf_read_addr[spu]),
        .sbuf_spu_read_data_i    (sbuf_data[spu]),
        .wfetch_spu_write_valid_i(write_valid[spu]),
        .wfetch_spu_write_i      (write),
        .spu_wfetch_slot_free_o  (slot_free[spu]),
        .mbuf_spu_tile_start_i   (tile_start),
        .mbuf_spu_tile_slot_i    (tile_slot),
        .mbuf_spu_entry_valid_i  (entry_valid),
        .mbuf_spu_entry_i        (entry),
        .group_spu_commit_valid_i(commit_valid),
        .group_spu_commit_i      (commit),
        .spu_group_commit_psum_o (psum[spu]),
        .spu_sched_done_valid_o  (done_valid[spu]),
        .spu_sched_done_slot_o   (done_slot[spu]),
        .spu_sched_sweep_busy_o  (sweep_busy[spu]),
        .spu_regs_events_o       (spu_events[spu]),
        .spu_regs_adds_o         (spu_adds[spu]),
        .spu_regs_busy_o         (spu_busy[spu]),
        .spu_regs_stream_error_o (stream_error[spu])
    );
  end

  int unsigned errors;
  int unsigned cycle;

  // Loop bounds held in variables so that the simulator does not unroll the reference
  int unsigned columns;
  int unsigned lanes;
  int unsigned block_channels;
  int unsigned max_timesteps;
  int unsigned max_channels;
  int unsigned max_height;
  int unsigned max_width;
  int unsigned max_kernel;
  int unsigned max_map;
  int unsigned max_entries;

  function automatic void fail(string message);
    $display("ERROR: cycle %0d: %s", cycle, message);
    errors++;
  endfunction

  // Layer under test
  int unsigned in_height, in_width, in_channels, out_channels, kernel, stride, pad, code_width;
  int unsigned out_height, out_width, in_blocks, timesteps, out_block;
  int unsigned tile_row_first, tile_rows, window_row_first, window_rows;
  bit resident;

  bit spikes[MaxT][MaxChannels][MaxHeight][MaxWidth];
  beat_t weight_mem[addr_t];
  int weights[16][MaxChannels][7][7];  // [lane][channel][ky][kx], zero when absent
  bit present[3][49][NumStreams];
  int unsigned column_channel[3][49][NumStreams];

  typedef struct {
    int unsigned row;
    int unsigned col;
    lane_mask_t  lanes;
  } mask_t;
  mask_t masks[$];

  int reference[SpusPerGroup][MaxT][MaxTileEntries][NumLanes];
  longint unsigned expect_events[SpusPerGroup];
  longint unsigned expect_adds[SpusPerGroup];
  longint unsigned seen_events[SpusPerGroup];
  longint unsigned seen_adds[SpusPerGroup];

  // Layer generation
  task automatic make_layer(int unsigned spike_percent, int unsigned mask_percent,
                            int unsigned column_percent);
    int unsigned kk;
    kk = kernel * kernel;
    in_blocks = (in_channels + 15) / 16;
    out_height = ((in_height + 2 * pad - kernel) >> (stride - 1)) + 1;
    out_width = ((in_width + 2 * pad - kernel) >> (stride - 1)) + 1;
    resident = (in_blocks * kk <= ResidentMaxPairs);
    tile_row_first = 0;
    tile_rows = out_height;
    window_row_first = 0;
    window_rows = (out_height - 1) * stride - pad + kernel;
    if (window_rows > in_height) window_rows = in_height;

    cfg = '0;
    cfg.in_height = SizeWidth'(in_height);
    cfg.in_width = SizeWidth'(in_width);
    cfg.out_height = SizeWidth'(out_height);
    cfg.out_width = SizeWidth'(out_width);
    cfg.in_channels = ChannelWidth'(in_channels);
    cfg.out_channels = ChannelWidth'(out_channels);
    cfg.in_blocks = (BlockWidth + 1)'(in_blocks);
    cfg.out_blocks = (BlockWidth + 1)'(out_block + 1);
    cfg.kernel = KernelWidth'(kernel);
    cfg.kernel_positions = KernelPosWidth'(kk);
    cfg.stride2 = (stride == 2);
    cfg.pad = PadWidth'(pad);
    cfg.timesteps = TimestepWidth'(timesteps);
    cfg.in_code_width = CodeWidthWidth'(code_width);
    cfg.out_code_width = CodeWidthWidth'(code_width);
    cfg.in_packet_max = PacketLenWidth'(1 + (16 * in_width * code_width + 127) / 128);
    cfg.threshold = 16'd1;
    cfg.weights_resident = resident;
    cfg.weight_base = {8'h10, 20'($urandom), 4'h0};

    // Spikes
    for (int t = 0; t < max_timesteps; t++)
      for (int c = 0; c < max_channels; c++)
        for (int y = 0; y < max_height; y++)
          for (int x = 0; x < max_width; x++) spikes[t][c][y][x] = 1'b0;
    for (int t = 0; t < timesteps; t++)
      for (int c = 0; c < in_channels; c++)
        for (int y = 0; y < in_height; y++)
          for (int x = 0; x < in_width; x++)
            spikes[t][c][y][x] = $urandom_range(99) < spike_percent;

    // Weight blocks of our output block
    weight_mem.delete();
    for (int l = 0; l < lanes; l++)
      for (int c = 0; c < max_channels; c++)
        for (int ky = 0; ky < max_kernel; ky++)
          for (int kx = 0; kx < max_kernel; kx++) weights[l][c][ky][kx] = 0;
    for (int ib = 0; ib < in_blocks; ib++) begin
      for (int pp = 0; pp < kk; pp++) begin
        beat_t header;
        addr_t addr;
        header = beat_t'({$urandom, $urandom, $urandom, $urandom});
        for (int q = 0; q < 4; q++) begin
          int unsigned idx0, idx1;
          bit valid0, valid1;
          idx0 = $urandom_range(2);
          idx1 = $urandom_range(3, idx0 + 1);
          valid0 = $urandom_range(99) < column_percent;
          valid1 = $urandom_range(99) < column_percent;
          header[6*q+:6] = {valid1, 2'(idx1), valid0, 2'(idx0)};
          for (int m = 0; m < 2; m++) begin
            int unsigned col, channel;
            col = 2 * q + m;
            channel = ib * 16 + 4 * q + ((m == 0) ? idx0 : idx1);
            column_channel[ib][pp][col] = channel;
            present[ib][pp][col] = ((m == 0) ? valid0 : valid1) && channel < in_channels;
          end
        end
        addr = cfg.weight_base + ((out_block * in_blocks + ib) * kk + pp) * 144;
        weight_mem[addr] = header;
        for (int col = 0; col < columns; col++) begin
          beat_t data;
          data = beat_t'({$urandom, $urandom, $urandom, $urandom});
          weight_mem[addr+16*(1+col)] = data;
          if (present[ib][pp][col]) begin
            for (int l = 0; l < lanes; l++) begin
              weights[l][column_channel[ib][pp][col]][pp/kernel][pp%kernel] = $signed(data[8*l+:8]);
            end
          end
        end
      end
    end

    // Mask entries, sorted by row then column
    masks.delete();
    for (int r = 0; r < out_height; r++) begin
      for (int c = 0; c < out_width; c++) begin
        if (masks.size() < MaxTileEntries && $urandom_range(99) < mask_percent) begin
          mask_t m;
          m.row   = r;
          m.col   = c;
          m.lanes = lane_mask_t'($urandom);
          for (int l = out_channels; l < 16; l++) m.lanes[l] = 1'b0;
          if (m.lanes != '0) masks.push_back(m);
        end
      end
    end
  endtask

  // Reference convolution, split by SPU parity, with the event and add counts
  task automatic make_reference();
    int unsigned kk;
    int ordinal_of[32][128];
    kk = kernel * kernel;
    for (int r = 0; r < 32; r++) for (int c = 0; c < max_map; c++) ordinal_of[r][c] = -1;
    foreach (masks[n]) ordinal_of[masks[n].row][masks[n].col] = n;
    expect_events = '{default: 0};
    expect_adds   = '{default: 0};
    for (int spu = 0; spu < SpusPerGroup; spu++)
      for (int t = 0; t < max_timesteps; t++)
        for (int o = 0; o < max_entries; o++)
          for (int l = 0; l < lanes; l++) reference[spu][t][o][l] = 0;
    for (int t = 0; t < timesteps && masks.size() > 0; t++) begin
      for (int ib = 0; ib < in_blocks; ib++) begin
        for (int pp = 0; pp < kk; pp++) begin
          int unsigned j, spu, ky, kx;
          j   = ib * kk + pp;
          spu = j % 2;
          ky  = pp / kernel;
          kx  = pp % kernel;
          for (int r = 0; r < tile_rows; r++) begin
            int y;
            y = (tile_row_first + r) * stride - pad + ky;
            if (y < 0 || y >= in_height) continue;
            for (int x = 0; x < in_width; x++) begin
              int u, hits, ordinal;
              hits = 0;
              for (int col = 0; col < columns; col++) begin
                if (present[ib][pp][col] && spikes[t][column_channel[ib][pp][col]][y][x]) hits++;
              end
              u = x + pad - kx;
              if (hits == 0 || u < 0 || (stride == 2 && u % 2 != 0) || u / stride >= out_width)
                continue;
              expect_events[spu]++;
              ordinal = ordinal_of[r][u/stride];
              if (ordinal < 0) continue;
              for (int l = 0; l < lanes; l++) begin
                if (!masks[ordinal].lanes[l]) continue;
                expect_adds[spu] += hits;
                for (int col = 0; col < columns; col++) begin
                  if (present[ib][pp][col] && spikes[t][column_channel[ib][pp][col]][y][x]) begin
                    reference[spu][t][ordinal][l] += weights[l][column_channel[ib][pp][col]][ky][kx];
                  end
                end
              end
            end
          end
        end
      end
    end
  endtask

  // S-Buffer ring model
  beat_t ring[SbufBeats];
  int unsigned ring_tail;
  int unsigned ring_used;

  typedef struct {
    window_item_t item;
    int unsigned  timestep;
    int unsigned  beats;
  } window_t;
  window_t windows[$];
  int unsigned placed;
  int unsigned freed;
  int unsigned acked[SpusPerGroup];
  int unsigned taken[SpusPerGroup];

  function automatic int unsigned ring_at(int unsigned offset);
    return (ring_tail + offset) % SbufBeats;
  endfunction

  // Packet of one row of one input block: header of counts, then the codewords
  function automatic int unsigned write_packet(int unsigned t, int unsigned ib, int unsigned y,
                                               int unsigned at);
    int unsigned counts[16];
    int unsigned total_bits;
    int unsigned beats;
    int unsigned ext;
    beat_t header;
    logic [128*64-1:0] bits;

    ext = (1 << code_width) - 1;
    bits = '0;
    total_bits = 0;
    header = '0;
    for (int c = 0; c < block_channels; c++) begin
      int unsigned channel, last;
      channel = ib * 16 + c;
      counts[c] = 0;
      last = 0;
      if (channel >= in_channels) continue;
      for (int x = 0; x < in_width; x++) begin
        if (spikes[t][channel][y][x]) begin
          int unsigned gap;
          gap = x - last;
          while (gap >= ext) begin
            for (int b = 0; b < code_width; b++) bits[total_bits+b] = 1'b1;
            total_bits += code_width;
            counts[c]++;
            gap -= ext;
          end
          for (int b = 0; b < code_width; b++) bits[total_bits+b] = gap[b];
          total_bits += code_width;
          counts[c]++;
          last = x + 1;
        end
      end
      header[8*c+:8] = 8'(counts[c]);
    end
    beats = 1 + (total_bits + 127) / 128;
    ring[(at)%SbufBeats] = header;
    for (int n = 1; n < beats; n++) ring[(at+n)%SbufBeats] = bits[128*(n-1)+:128];
    return beats;
  endfunction

  // Place the next window in the ring when it fits
  function automatic bit place_window();
    window_t w;
    int unsigned table_beats, size, at;
    window_row_t [3:0] row_entries;
    if (placed == windows.size()) return 0;
    w = windows[placed];
    table_beats = (window_rows + 3) / 4;
    if (ring_used + table_beats + window_rows * (1 + (16 * in_width * code_width + 127) / 128) >
        SbufBeats)
      return 0;
    size = table_beats;
    for (int row = 0; row < window_rows; row++) begin
      window_row_t row_entry;
      int unsigned packet_beats;
      at = ring_at(size);
      packet_beats = write_packet(w.timestep, w.item.ib, window_row_first + row, at);
      row_entry = '0;
      row_entry.valid = 1'b1;
      row_entry.length = PacketLenWidth'(packet_beats);
      row_entry.ring_offset = sbuf_addr_t'(at);
      ring[ring_at(row/4)][32*(row%4)+:32] = row_entry;
      size += packet_beats;
    end
    windows[placed].item.ring_base = sbuf_addr_t'(ring_tail);
    windows[placed].beats = size;
    ring_tail = ring_at(size);
    ring_used += size;
    placed++;
    return 1;
  endfunction

  // Work order: batches of two timesteps, input block first, then timestep
  task automatic make_items();
    windows.delete();
    for (int batch = 0; batch < timesteps; batch += BatchContexts) begin
      int unsigned batch_end;
      batch_end = (batch + BatchContexts < timesteps) ? batch + BatchContexts : timesteps;
      for (int ib = 0; ib < in_blocks; ib++) begin
        for (int t = batch; t < batch_end; t++) begin
          window_t w;
          w.item = '0;
          w.item.ctx_slot = ctx_slot_t'(t);
          w.item.ib = BlockWidth'(ib);
          w.item.last_ib = (ib == in_blocks - 1);
          w.item.release_ib = (t == batch_end - 1);
          w.item.release_all = (t == batch_end - 1) && (ib == in_blocks - 1) &&
              (batch_end == timesteps);
          w.timestep = t;
          w.beats = 0;
          windows.push_back(w);
        end
      end
    end
  endtask

  // Weight commands as the sequencer sends them
  weight_cmd_t commands[$];

  task automatic make_commands();
    commands.delete();
    if (resident) begin
      commands.push_back('{ob: BlockWidth'(out_block), ib_first: '0,
                         ib_count: (BlockWidth + 1)'(in_blocks)});
    end else begin
      for (int batch = 0; batch < timesteps; batch += BatchContexts) begin
        for (int ib = 0; ib < in_blocks; ib++) begin
          commands.push_back('{ob: BlockWidth'(out_block), ib_first: BlockWidth'(ib), ib_count: 1
                             });
        end
      end
    end
  endtask

  // Bus models
  typedef struct {
    addr_t addr;
    int unsigned beats;
    int unsigned due;
  } burst_t;
  burst_t bursts[$];
  int unsigned burst_beat;
  int unsigned dma_ready_percent;
  int unsigned sbuf_ready_percent;
  beat_t [SpusPerGroup-1:0] sbuf_stage;
  int unsigned done_count[SpusPerGroup][NumContexts];
  bit items_enabled;

  typedef struct {
    int unsigned due;
    int unsigned timestep;
    int unsigned ordinal;
  } commit_t;
  commit_t commits[$];

  always @(posedge clk) begin
    if (!rst_n) begin
      cycle <= 0;
    end else begin
      cycle <= cycle + 1;

      // Weight commands
      if (cmd_valid && cmd_ready) void'(commands.pop_front());
      cmd_valid <= items_enabled && commands.size() > 0;
      cmd <= (commands.size() > 0) ? commands[0] : '0;

      // DMA requests and returns
      if (dma_req_valid && dma_req_ready) begin
        burst_t b;
        b.addr  = dma_req.addr;
        b.beats = dma_req.beats;
        b.due   = cycle + $urandom_range(60, 8);
        bursts.push_back(b);
      end
      dma_read_valid <= 1'b0;
      dma_read_last  <= 1'b0;
      if (bursts.size() > 0 && bursts[0].due <= cycle && $urandom_range(9) != 0) begin
        addr_t addr;
        addr = bursts[0].addr + 16 * burst_beat;
        if (!weight_mem.exists(addr)) fail($sformatf("weight read of unknown address %h", addr));
        dma_read_valid <= 1'b1;
        dma_read_data  <= weight_mem.exists(addr) ? weight_mem[addr] : '0;
        dma_read_last  <= (burst_beat == bursts[0].beats - 1);
        if (burst_beat == bursts[0].beats - 1) begin
          burst_beat = 0;
          void'(bursts.pop_front());
        end else begin
          burst_beat++;
        end
      end

      // Ring reads, data two cycles after the request
      for (int spu = 0; spu < SpusPerGroup; spu++) begin
        sbuf_data[spu] <= sbuf_stage[spu];
        sbuf_stage[spu] = beat_t'({$urandom, $urandom, $urandom, $urandom});
        if (sbuf_read_valid[spu] && sbuf_ready[spu]) begin
          if (sbuf_read_addr[spu] >= SbufBeats)
            fail($sformatf("ring read at %0d", sbuf_read_addr[spu]));
          else sbuf_stage[spu] = ring[sbuf_read_addr[spu]];
          // Only windows taken and not yet acknowledged may be read
          begin
            bit live;
            live = 1'b0;
            for (int unsigned index = acked[spu]; index < taken[spu]; index++) begin
              if ((int'(sbuf_read_addr[spu]) + SbufBeats - int'(windows[index].item.ring_base)) %
                  SbufBeats < windows[index].beats)
                live = 1'b1;
            end
            if (!live)
              fail($sformatf("SPU %0d reads %0d outside its live windows", spu, sbuf_read_addr[spu]
                   ));
          end
        end
      end

      // Items and window release
      for (int spu = 0; spu < SpusPerGroup; spu++) begin
        if (item_take[spu]) begin
          if (!item_valid[spu]) fail($sformatf("SPU %0d took no item", spu));
          taken[spu]++;
        end
        if (item_ack[spu]) begin
          if (acked[spu] >= taken[spu]) fail($sformatf("SPU %0d acknowledged no item", spu));
          acked[spu]++;
        end
      end
      while (freed < acked[0] && freed < acked[1]) begin
        ring_used -= windows[freed].beats;
        freed++;
      end
      if (items_enabled) void'(place_window());
      for (int spu = 0; spu < SpusPerGroup; spu++) begin
        item_valid[spu] <= items_enabled && taken[spu] < placed;
        item[spu] <= (taken[spu] < windows.size()) ? windows[taken[spu]].item : '0;
        sbuf_ready[spu] <= $urandom_range(99) < sbuf_ready_percent;
      end

      // Completion and counters
      for (int spu = 0; spu < SpusPerGroup; spu++) begin
        if (done_valid[spu]) done_count[spu][done_slot[spu]]++;
        seen_events[spu] += spu_events[spu];
        seen_adds[spu] += spu_adds[spu];
        if (stream_error[spu]) fail($sformatf("SPU %0d reports a stream error", spu));
      end

      // Commit data
      if (commit_valid) begin
        commit_t c;
        c.due = cycle + PsumReadLatency;
        c.timestep = commit.ctx_slot;
        c.ordinal = commit.ordinal;
        commits.push_back(c);
      end
      while (commits.size() > 0 && commits[0].due == cycle) begin
        commit_t c;
        c = commits.pop_front();
        for (int spu = 0; spu < SpusPerGroup; spu++) begin
          for (int l = 0; l < lanes; l++) begin
            int value;
            value = int'(psum_t'(psum[spu][l]));
            if (masks[c.ordinal].lanes[l] && value != reference[spu][c.timestep][c.ordinal][l]) begin
              fail($sformatf(
                   "t %0d ordinal %0d (row %0d col %0d) spu %0d lane %0d: psum %0d, expected %0d",
                   c.timestep,
                   c.ordinal,
                   masks[c.ordinal].row,
                   masks[c.ordinal].col,
                   spu,
                   l,
                   value,
                   reference[spu][c.timestep][c.ordinal][l]
                   ));
            end
          end
        end
      end

      dma_req_ready <= $urandom_range(99) < dma_ready_percent;
    end
  end

  // One layer on tile slot `slot`
  task automatic run_layer(string name, int unsigned slot);
    int unsigned start;
    bit all_done;

    make_reference();
    make_items();
    make_commands();
    cfg_load <= 1'b1;
    @(posedge clk);
    cfg_load <= 1'b0;
    placed = 0;
    freed = 0;
    acked = '{default: 0};
    taken = '{default: 0};
    ring_used = 0;
    ring_tail = $urandom_range(SbufBeats - 1);
    seen_events = '{default: 0};
    seen_adds = '{default: 0};
    for (int spu = 0; spu < SpusPerGroup; spu++)
      for (int s = 0; s < NumContexts; s++) done_count[spu][s] = 0;

    for (int t = 0; t < NumContexts; t++) begin
      ctx[t] <= '0;
      ctx[t].tile_slot <= slot[0];
      ctx[t].tile_row_first <= CoordWidth'(tile_row_first);
      ctx[t].tile_rows <= (TileRowWidth + 1)'(tile_rows);
      ctx[t].window_row_first <= CoordWidth'(window_row_first);
      ctx[t].window_rows <= WindowRowWidth'(window_rows);
      ctx[t].timestep <= TimestepWidth'(t);
      ctx[t].first_timestep <= (t == 0);
      ctx[t].last_timestep <= (t == timesteps - 1);
      ctx[t].last_tile <= 1'b1;
      ctx[t].group_exists <= NumGroups'(1);
      ctx[t].group_entries[0] <= EntryCountWidth'(masks.size());
    end

    // Mask entries of the tile
    @(posedge clk);
    tile_start <= 1'b1;
    tile_slot  <= slot[0];
    @(posedge clk);
    tile_start <= 1'b0;
    repeat (2) @(posedge clk);
    foreach (masks[n]) begin
      while ($urandom_range(
          3
      ) == 0) begin
        entry_valid <= 1'b0;
        @(posedge clk);
      end
      entry_valid <= 1'b1;
      entry.tile_slot <= slot[0];
      entry.ordinal <= ordinal_t'(n);
      entry.row <= TileRowWidth'(masks[n].row);
      entry.col <= CoordWidth'(masks[n].col);
      entry.lanes <= masks[n].lanes;
      @(posedge clk);
    end
    entry_valid <= 1'b0;
    repeat (2) @(posedge clk);

    // Run every context
    start = cycle;
    items_enabled = 1'b1;
    all_done = 1'b0;
    while (!all_done) begin
      @(posedge clk);
      all_done = (acked[0] == windows.size()) && (acked[1] == windows.size());
      for (int spu = 0; spu < SpusPerGroup; spu++)
      for (int t = 0; t < timesteps; t++) if (done_count[spu][t] == 0) all_done = 1'b0;
      if (cycle - start > WatchdogCycles) begin
        fail($sformatf(
             "%s: watchdog, items acknowledged %0d and %0d of %0d",
             name,
             acked[0],
             acked[1],
             windows.size()
             ));
        finish_test();
      end
    end
    items_enabled = 1'b0;
    repeat (20) @(posedge clk);
    if (!wfetch_idle || commands.size() != 0) fail($sformatf("%s: weight fetcher not idle", name));
    for (int spu = 0; spu < SpusPerGroup; spu++) begin
      for (int t = 0; t < NumContexts; t++) begin
        if (done_count[spu][t] != ((t < timesteps) ? 1 : 0))
          fail($sformatf(
               "%s: SPU %0d reported slot %0d done %0d times", name, spu, t, done_count[spu][t]));
      end
    end

    // Commit every context, one psum row per cycle
    for (int t = 0; t < timesteps; t++) begin
      foreach (masks[n]) begin
        commit_valid <= 1'b1;
        commit.ctx_slot <= ctx_slot_t'(t);
        commit.ordinal <= ordinal_t'(n);
        commit.lanes <= masks[n].lanes;
        @(posedge clk);
        if ($urandom_range(3) == 0) begin
          commit_valid <= 1'b0;
          @(posedge clk);
        end
      end
    end
    commit_valid <= 1'b0;
    repeat (PsumReadLatency + 4) @(posedge clk);

    for (int spu = 0; spu < SpusPerGroup; spu++) begin
      if (seen_events[spu] != expect_events[spu] || seen_adds[spu] != expect_adds[spu]) begin
        fail($sformatf(
             "%s: SPU %0d counted %0d events and %0d adds, expected %0d and %0d",
             name,
             spu,
             seen_events[spu],
             seen_adds[spu],
             expect_events[spu],
             expect_adds[spu]
             ));
      end
    end
    $display(
        "%s: %0dx%0dx%0d k%0d s%0d p%0d w%0d T%0d, %0s, %0d entries, %0d+%0d events, %0d cycles",
        name, in_height, in_width, in_channels, kernel, stride, pad, code_width, timesteps,
        resident ? "resident" : "streamed", masks.size(), seen_events[0], seen_events[1],
        cycle - start);
  endtask

  // Packing coverage at each accumulator's issue stage
  int unsigned cover_split[SpusPerGroup];
  int unsigned cover_split_behind[SpusPerGroup];
  int unsigned cover_passed_over[SpusPerGroup];
  int unsigned cover_split_repeat[SpusPerGroup];

  for (genvar spu = 0; spu < SpusPerGroup; spu++) begin : gen_cover
    logic split_q = 1'b0;
    ordinal_t split_ordinal_q;

    initial begin
      cover_split[spu] = 0;
      cover_split_behind[spu] = 0;
      cover_passed_over[spu] = 0;
      cover_split_repeat[spu] = 0;
    end

    always @(posedge clk) begin
      if (rst_n && !clear && gen_spu[spu].u_spu.u_accum.u_issue.issue) begin
        automatic logic [4:0] take = gen_spu[spu].u_spu.u_accum.u_issue.take;
        automatic logic [4:0] part = gen_spu[spu].u_spu.u_accum.u_issue.take_part;
        automatic logic left = 1'b0;
        for (int position = 0; position < 5; position++) begin
          if ((take[position] || part[position]) && left) cover_passed_over[spu]++;
          if (!take[position] && !part[position]
              && gen_spu[spu].u_spu.u_accum.u_issue.head_in_pair[position]) begin
            left = 1'b1;
          end
          if (part[position]) begin
            cover_split[spu]++;
            if (position != 0) cover_split_behind[spu]++;
            split_ordinal_q <= gen_spu[spu].u_spu.u_accum.u_issue.queue_q[position].ordinal;
          end
        end
        if (split_q && gen_spu[spu].u_spu.u_accum.u_issue.s0_way_valid[split_ordinal_q[1:0]]
            && gen_spu[spu].u_spu.u_accum.u_issue.s0_way_row[split_ordinal_q[1:0]]
            == split_ordinal_q[7:2]) begin
          cover_split_repeat[spu]++;
        end
        split_q <= part != '0;
      end else begin
        split_q <= 1'b0;
      end
    end
  end

  task automatic finish_test();
    for (int spu = 0; spu < SpusPerGroup; spu++) begin
      $display(
          "tb_spu: SPU %0d split %0d events (%0d behind the head, %0d followed by the same row) and passed over %0d",
          spu, cover_split[spu], cover_split_behind[spu], cover_split_repeat[spu],
          cover_passed_over[spu]);
      if (cover_split[spu] == 0 || cover_split_behind[spu] == 0 || cover_split_repeat[spu] == 0
          || cover_passed_over[spu] == 0)
        fail($sformatf("SPU %0d: bundle packing not covered", spu));
    end
    if (errors == 0) $display("PASS tb_spu");
    else $display("FAIL tb_spu: %0d errors", errors);
    if (errors != 0) $fatal(1);
    $finish;
  endtask

  task automatic pick_layer(bit streamed);
    kernel = streamed ? 7 : 2 * $urandom_range(3) + 1;
    stride = $urandom_range(2, 1);
    pad = $urandom_range((kernel - 1) / 2);
    in_height = $urandom_range(MaxHeight, kernel);
    in_width = $urandom_range(MaxWidth, kernel);
    in_channels = streamed ? $urandom_range(MaxChannels, 33) : $urandom_range(MaxChannels, 1);
    out_channels = $urandom_range(16, 1);
    code_width = $urandom_range(MaxCodeWidth, MinCodeWidth);
    timesteps = $urandom_range(MaxT, 1);
    out_block = $urandom_range(3);
  endtask

  initial begin
    int unsigned seed;
    if (!$value$plusargs("verilator+seed+%d", seed)) seed = 0;
    $display("tb_spu: seed %0d", seed);
    errors = 0;
    columns = NumStreams;
    lanes = NumLanes;
    block_channels = 16;
    max_timesteps = MaxT;
    max_channels = MaxChannels;
    max_height = MaxHeight;
    max_width = MaxWidth;
    max_kernel = 7;
    max_map = MaxMapSize;
    max_entries = MaxTileEntries;
    cmd_valid = 1'b0;
    cmd = '0;
    cfg = '0;
    ctx = '0;
    dma_req_ready = 1'b0;
    dma_read_valid = 1'b0;
    dma_read_last = 1'b0;
    dma_read_data = '0;
    item_valid = '0;
    item = '0;
    sbuf_ready = '0;
    sbuf_data = '0;
    tile_start = 1'b0;
    tile_slot = 1'b0;
    entry_valid = 1'b0;
    entry = '0;
    commit_valid = 1'b0;
    commit = '0;
    items_enabled = 1'b0;
    burst_beat = 0;
    dma_ready_percent = 80;
    sbuf_ready_percent = 80;
    clear = 1'b0;
    cfg_load = 1'b0;
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    while (sweep_busy != '0) @(posedge clk);

    // Directed: 3x3 stride 1 and stride 2, one input block
    in_height = 8;
    in_width = 12;
    in_channels = 16;
    out_channels = 16;
    kernel = 3;
    stride = 1;
    pad = 1;
    code_width = 4;
    timesteps = 2;
    out_block = 0;
    make_layer(30, 60, 80);
    run_layer("k3 s1", 0);
    in_height = 9;
    in_width = 11;
    in_channels = 20;
    stride = 2;
    timesteps = 3;
    out_block = 1;
    make_layer(40, 70, 80);
    run_layer("k3 s2", 1);

    // Streamed weights: 7x7 over three input blocks
    in_height = 10;
    in_width = 10;
    in_channels = 40;
    out_channels = 12;
    kernel = 7;
    stride = 1;
    pad = 3;
    code_width = 3;
    timesteps = 4;
    out_block = 2;
    make_layer(20, 50, 70);
    run_layer("k7 streamed", 0);

    // Clear between layers, then random layers
    @(posedge clk);
    clear <= 1'b1;
    @(posedge clk);
    clear <= 1'b0;
    @(posedge clk);
    while (sweep_busy != '0) @(posedge clk);

    for (int round = 0; round < 12; round++) begin
      pick_layer(round % 3 == 2);
      dma_ready_percent  = $urandom_range(100, 30);
      sbuf_ready_percent = $urandom_range(100, 30);
      make_layer($urandom_range(60, 2), $urandom_range(100, 10), $urandom_range(100, 40));
      run_layer($sformatf("random %0d", round), round % 2);
    end

    finish_test();
  end

endmodule
