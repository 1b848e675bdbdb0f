// Unit testbench of esn_fetch

module tb_fetch_env
  import esn_pkg::*;
#(
    parameter int unsigned GroupIndex = 0,
    parameter int unsigned SpuIndex = 0,
    parameter int unsigned Seed = 1
) (
    input  logic clk,
    input  logic rst_n,
    output logic done,
    output int   failures
);

  localparam int unsigned StallLimit = 40000;

  // Random numbers: two xorshift generators, one for stimulus, one for handshakes
  int unsigned gen_state;
  int unsigned bus_state;

  function automatic int unsigned next_rand(inout int unsigned state);
    state ^= state << 13;
    state ^= state >> 17;
    state ^= state << 5;
    return state;
  endfunction

  function automatic int gen_range(int lo, int hi);
    return lo + int'(next_rand(gen_state) % unsigned'(hi - lo + 1));
  endfunction

  function automatic bit gen_chance(int percent);
    return int'(next_rand(gen_state) % 100) < percent;
  endfunction

  function automatic int bus_range(int lo, int hi);
    return lo + int'(next_rand(bus_state) % unsigned'(hi - lo + 1));
  endfunction

  function automatic bit bus_chance(int percent);
    return int'(next_rand(bus_state) % 100) < percent;
  endfunction

  // DUT
  logic clear;
  layer_cfg_t cfg;
  logic cfg_load;
  bit cfg_load_request;
  ctx_job_t [NumContexts-1:0] ctx_table;
  logic item_valid;
  window_item_t item;
  logic item_take;
  logic item_ack;
  logic read_valid;
  logic read_ready;
  sbuf_addr_t read_addr;
  beat_t read_data;
  logic write_valid;
  wbuf_write_t write;
  logic [WbufBlocks-1:0] slot_free;
  stream_entry_t [NumStreams-1:0][IssueWidth-1:0] head;
  logic [NumStreams-1:0][IssueWidth-1:0] head_valid;
  logic [NumStreams-1:0][1:0] pop;
  logic tag_valid;
  pair_tag_t tag;
  logic tag_pop;
  logic weights_valid;
  logic weights_ready;
  pair_weights_t weights;
  logic busy;
  logic stream_error;
  logic mask_start;
  logic mask_start_slot;
  logic mask_entry_valid;
  logic mask_entry_slot;

  esn_fetch u_dut (
      .clk_i                      (clk),
      .rst_ni                     (rst_n),
      .group_index_i              (GroupIndexWidth'(GroupIndex)),
      .spu_index_i                (SpuIndexWidth'(SpuIndex)),
      .core_all_clear_i           (clear),
      .seq_all_cfg_i              (cfg),
      .seq_all_cfg_load_i         (cfg_load),
      .sched_all_ctx_i            (ctx_table),
      .sbuf_fetch_item_valid_i    (item_valid),
      .sbuf_fetch_item_i          (item),
      .fetch_sbuf_item_take_o     (item_take),
      .fetch_sbuf_item_ack_o      (item_ack),
      .fetch_sbuf_read_valid_o    (read_valid),
      .sbuf_fetch_read_ready_i    (read_ready),
      .fetch_sbuf_read_addr_o     (read_addr),
      .sbuf_fetch_read_data_i     (read_data),
      .mbuf_fetch_tile_start_i    (mask_start),
      .mbuf_fetch_tile_slot_i     (mask_start_slot),
      .mbuf_fetch_entry_valid_i   (mask_entry_valid),
      .mbuf_fetch_entry_slot_i    (mask_entry_slot),
      .wfetch_fetch_write_valid_i (write_valid),
      .wfetch_fetch_write_i       (write),
      .fetch_wfetch_slot_free_o   (slot_free),
      .fetch_launch_head_o        (head),
      .fetch_launch_head_valid_o  (head_valid),
      .launch_fetch_pop_i         (pop),
      .fetch_launch_tag_valid_o   (tag_valid),
      .fetch_launch_tag_o         (tag),
      .launch_fetch_tag_pop_i     (tag_pop),
      .fetch_accum_weights_valid_o(weights_valid),
      .accum_fetch_weights_ready_i(weights_ready),
      .fetch_accum_weights_o      (weights),
      .fetch_regs_busy_o          (busy),
      .fetch_regs_stream_error_o  (stream_error)
  );

  // Testbench state
  typedef logic [WeightBlockBeats-1:0][BeatWidth-1:0] block_t;

  typedef struct packed {
    logic [WbufSlotWidth-1:0] slot;
    block_t data;
  } block_write_t;

  typedef struct {
    int base;
    int size;
  } span_t;

  beat_t ring[SbufBeats];
  layer_cfg_t cfg_shadow;
  ctx_job_t [NumContexts-1:0] ctx_shadow;
  logic [NumContexts-1:0] ctx_busy;

  // Mask traffic of the tiles: a tile start, then the group's entries
  typedef struct packed {
    logic start;
    logic slot;
  } mask_event_t;
  mask_event_t mask_events[$];
  window_item_t items[$];
  span_t item_spans[$];
  span_t ring_spans[$];
  int ring_alloc;
  int ring_used;
  block_write_t writes[$];
  stream_entry_t expect_stream[NumStreams][$];
  pair_tag_t expect_tag[$];
  pair_weights_t expect_weights[$];
  bit expect_null[$];
  int expect_errors;
  int seen_errors;
  int errors_in_layer;
  int pulses_in_layer;
  longint cycle;
  longint last_progress;
  int positions_seen;
  int pairs_seen;
  int items_acked;
  int items_taken;
  int late_reads;
  int late_reads_ring_full;
  bit ring_waiting;
  int read_count;
  int ready_percent;
  int launch_percent;
  int accum_percent;
  int write_percent;
  bit clear_request;
  int events_emitted;
  int starved_cycles;
  longint layer_start;
  int layer_events;
  int layer_starved;
  int layer_reads;

  task automatic fail(input string message);
    failures++;
    if (failures <= 20) begin
      $display("[%0t] spu%0d FAIL: %s", $time, SpuIndex, message);
    end
  endtask

  // Reference decode, straight from the packet format
  typedef logic [BeatWidth-1:0] packet_t[$];

  function automatic int packet_bits(ref packet_t packet, input int bit_index, input int width);
    int value;
    value = 0;
    for (int b = 0; b < width; b++) begin
      int position;
      position = BeatWidth + bit_index + b;
      if (position / BeatWidth < packet.size() && packet[position/BeatWidth][position%BeatWidth]) begin
        value |= 1 << b;
      end
    end
    return value;
  endfunction

  function automatic void reference_decode(ref packet_t packet, input int width, input int channel,
                                           input int map_width, ref int cols[$], output bit error);
    int start;
    int count;
    int x;
    int ext;
    start = 0;
    for (int c = 0; c < channel; c++) begin
      start += width * int'(packet[0][8*c+:8]);
    end
    count = int'(packet[0][8*channel+:8]);
    ext = (1 << width) - 1;
    x = 0;
    error = 0;
    cols.delete();
    for (int i = 0; i < count; i++) begin
      int codeword;
      codeword = packet_bits(packet, start + i * width, width);
      if (codeword == ext) begin
        x += ext;
      end else begin
        if (x + codeword >= map_width) begin
          error = 1;
          break;
        end
        cols.push_back(x + codeword);
        x = x + codeword + 1;
      end
    end
  endfunction

  // Codewords of one channel row
  function automatic void make_codewords(input int map_width, input int width, input int permil,
                                         input int special, input int error_percent,
                                         ref int words[$]);
    int ext;
    int x;
    int spikes[$];
    ext = (1 << width) - 1;
    words.delete();
    if (gen_chance(special)) begin
      case (gen_range(
          0, 2
      ))
        0: spikes.push_back(map_width - 1);
        1: begin
          spikes.push_back(gen_range(0, map_width - 1));
          if (spikes[0] < map_width - 1) spikes.push_back(map_width - 1);
        end
        default: ;
      endcase
    end else begin
      for (int col = 0; col < map_width; col++) begin
        if (gen_range(0, 999) < permil) spikes.push_back(col);
      end
    end
    x = 0;
    foreach (spikes[i]) begin
      int gap;
      gap = spikes[i] - x;
      while (gap >= ext) begin
        words.push_back(ext);
        gap -= ext;
      end
      words.push_back(gap);
      x = spikes[i] + 1;
    end
    if (gen_chance(special)) begin
      repeat (gen_range(1, 3)) words.push_back(ext);
    end
    if (gen_chance(error_percent)) begin
      int gap;
      gap = map_width - x + gen_range(0, 4);
      while (gap >= ext) begin
        words.push_back(ext);
        gap -= ext;
      end
      words.push_back(gap);
      repeat (gen_range(0, 3)) words.push_back(gen_range(0, ext));
    end
    while (words.size() > map_width) begin
      void'(words.pop_back());
    end
  endfunction

  // With skew set, even channels are dense in the upper half of the window and odd channels
  // only have spikes in its last row, so the merge stalls until the odd streams catch up
  function automatic void make_packet(input int map_width, input int width, input int permil,
                                      input int special, input int error_percent,
                                      input bit force_empty, input bit skew, input int row,
                                      input int row_count, ref packet_t packet);
    int words[16][$];
    int total_bits;
    int position;
    int beats;
    total_bits = 0;
    for (int c = 0; c < 16; c++) begin
      if (skew) begin
        int density;
        if (c % 2 == 0) density = (2 * row < row_count) ? 600 : 0;
        else density = (row == row_count - 1) ? 300 : 0;
        make_codewords(map_width, width, density, 0, 0, words[c]);
      end else if (!force_empty) begin
        make_codewords(map_width, width, permil, special, error_percent, words[c]);
      end
      total_bits += width * words[c].size();
    end
    beats = 1 + (total_bits + BeatWidth - 1) / BeatWidth;
    if (gen_chance(5)) beats += gen_range(1, 2);
    packet.delete();
    for (int b = 0; b < beats; b++) begin
      packet.push_back({4{next_rand(gen_state)}});
    end
    packet[0] = '0;
    for (int b = 1; b < beats; b++) packet[b] = '0;
    position = BeatWidth;
    for (int c = 0; c < 16; c++) begin
      packet[0][8*c+:8] = 8'(words[c].size());
      foreach (words[c][i]) begin
        for (int b = 0; b < width; b++) begin
          packet[position/BeatWidth][position%BeatWidth] = (words[c][i] >> b) & 1;
          position++;
        end
      end
    end
  endfunction

  // Layer parameters
  int layer_height;
  int layer_width;
  int layer_channels;
  int layer_kernel;
  int layer_stride;
  int layer_pad;
  int layer_code_width;
  bit layer_skew;
  bit layer_idle;
  int layer_min_rate;
  bit layer_busy;
  int out_height;
  int out_width;
  int in_blocks;
  int kernel_positions;
  bit resident;
  block_t blocks[];

  function automatic block_t make_block();
    block_t block;
    for (int b = 0; b < WeightBlockBeats; b++) begin
      for (int word = 0; word < 4; word++) block[b][32*word+:32] = next_rand(gen_state);
    end
    block[0] = '0;
    for (int q = 0; q < 4; q++) begin
      int idx0;
      int idx1;
      bit valid0;
      bit valid1;
      valid0 = gen_chance(85);
      valid1 = gen_chance(85);
      idx0   = gen_range(0, 3);
      idx1   = gen_range(0, 3);
      if (valid0 && valid1) begin
        if (idx0 == idx1) begin
          if (idx1 < 3) idx1++;
          else idx0--;
        end
        // A few blocks break the idx0 < idx1 rule, which the front end must survive
        if (idx0 > idx1 && !gen_chance(5)) begin
          int swap;
          swap = idx0;
          idx0 = idx1;
          idx1 = swap;
        end
      end
      block[0][6*q+:6] = {valid1, 2'(idx1), valid0, 2'(idx0)};
    end
    if (gen_chance(10)) block[0][127:24] = {next_rand(gen_state), 72'(0)};
    return block;
  endfunction

  // Expected outputs of one window item
  task automatic expect_item(input window_item_t it, input int tile_first, input int tile_rows,
                             input int window_first, input bit has_pairs, ref packet_t rows[$],
                             ref bit row_valid[$], input logic tile_slot);
    if (has_pairs) begin
      for (int pp = 0; pp < kernel_positions; pp++) begin
        int j;
        int ky;
        int kx;
        block_t block;
        pair_weights_t pw;
        pair_tag_t pt;
        bit present[NumStreams];
        int chan[NumStreams];
        j = int'(it.ib) * kernel_positions + pp;
        if (j % 2 != int'(SpuIndex)) continue;
        ky = pp / layer_kernel;
        kx = pp % layer_kernel;
        block = blocks[j];
        for (int col = 0; col < NumStreams; col++) begin
          logic [5:0] field;
          int idx;
          field = block[0][6*(col/2)+:6];
          idx = int'(field[3*(col%2)+:2]);
          chan[col] = 4 * (col / 2) + idx;
          present[col] = field[3*(col%2)+2] && (int'(it.ib) * 16 + chan[col] < layer_channels);
          pw.col_valid[col] = present[col];
          pw.weights[col] = block[1+col];
        end
        pt.ctx_slot = it.ctx_slot;
        pt.tile_slot = tile_slot;
        pt.kernel_col = KernelWidth'(kx);
        pt.ctx_end = 1'b0;
        expect_tag.push_back(pt);
        expect_weights.push_back(pw);
        expect_null.push_back(1'b0);
        for (int col = 0; col < NumStreams; col++) begin
          stream_entry_t entry;
          if (present[col]) begin
            for (int r = 0; r < tile_rows; r++) begin
              int y;
              int cols  [$];
              bit error;
              y = (tile_first + r) * layer_stride - layer_pad + ky;
              if (y < 0 || y >= layer_height) continue;
              if (!row_valid[y-window_first]) continue;
              reference_decode(rows[y-window_first], layer_code_width, chan[col], layer_width, cols,
                               error);
              if (error) expect_errors++;
              foreach (cols[i]) begin
                int u;
                u = cols[i] + layer_pad - kx;
                if (u < 0) continue;
                if (layer_stride == 2 && (u % 2) != 0) continue;
                if ((u >> (layer_stride - 1)) >= out_width) continue;
                entry = '0;
                entry.pos.row = TileRowWidth'(r);
                entry.pos.col = CoordWidth'(cols[i]);
                expect_stream[col].push_back(entry);
              end
            end
          end
          entry = '0;
          entry.end_of_pair = 1'b1;
          expect_stream[col].push_back(entry);
        end
      end
    end
    if (it.last_ib) begin
      pair_weights_t pw;
      pair_tag_t pt;
      stream_entry_t entry;
      pw = '0;
      pt.ctx_slot = it.ctx_slot;
      pt.tile_slot = tile_slot;
      pt.kernel_col = '0;
      pt.ctx_end = 1'b1;
      expect_tag.push_back(pt);
      expect_weights.push_back(pw);
      expect_null.push_back(1'b1);
      entry = '0;
      entry.end_of_pair = 1'b1;
      for (int col = 0; col < NumStreams; col++) expect_stream[col].push_back(entry);
    end
  endtask

  // Build one window in the ring and queue its item
  task automatic add_window(input int ctx_slot, input int ib, input bit last_ib,
                            input bit release_ib, input bit release_all, input int tile_first,
                            input int tile_rows, input int window_first, input int window_last,
                            input bit has_pairs, input logic tile_slot, input int permil,
                            input int invalid_percent, input int special, input int error_percent);
    packet_t rows[$];
    bit row_valid[$];
    int row_count;
    int table_beats;
    int size;
    int offset;
    window_item_t it;
    span_t span;
    row_count = window_last - window_first + 1;
    table_beats = (row_count + 3) / 4;
    size = table_beats;
    for (int i = 0; i < row_count; i++) begin
      packet_t packet;
      bit valid;
      valid = !gen_chance(invalid_percent);
      make_packet(layer_width, layer_code_width, permil, special, error_percent, gen_chance(4),
                  layer_skew, i, row_count, packet);
      rows.push_back(packet);
      row_valid.push_back(valid);
      if (valid) size += packet.size();
    end
    ring_waiting = 1'b1;
    while (ring_used + size > SbufBeats) @(posedge clk);
    ring_waiting = 1'b0;
    span.base  = ring_alloc;
    span.size  = size;
    ring_alloc = (ring_alloc + size) % SbufBeats;
    ring_used += size;
    ring_spans.push_back(span);
    for (int b = 0; b < table_beats; b++) ring[(span.base+b)%SbufBeats] = '0;
    offset = table_beats;
    for (int i = 0; i < row_count; i++) begin
      window_row_t entry;
      entry = '0;
      if (row_valid[i]) begin
        entry.valid = 1'b1;
        entry.length = PacketLenWidth'(rows[i].size());
        entry.ring_offset = sbuf_addr_t'((span.base + offset) % SbufBeats);
        foreach (rows[i][b]) ring[(span.base+offset+b)%SbufBeats] = rows[i][b];
        offset += rows[i].size();
      end else if (gen_chance(50)) begin
        entry.length = PacketLenWidth'(gen_range(0, 255));
        entry.ring_offset = sbuf_addr_t'(gen_range(0, SbufBeats - 1));
      end
      ring[(span.base+i/4)%SbufBeats][32*(i%4)+:32] = entry;
    end
    it.ctx_slot = ctx_slot_t'(ctx_slot);
    it.ib = BlockWidth'(ib);
    it.last_ib = last_ib;
    it.release_ib = release_ib;
    it.release_all = release_all;
    it.ring_base = sbuf_addr_t'(span.base);
    expect_item(it, tile_first, tile_rows, window_first, has_pairs, rows, row_valid, tile_slot);
    items.push_back(it);
    item_spans.push_back(span);
  endtask

  function automatic bit quiet();
    bit streams_empty;
    streams_empty = 1'b1;
    for (int col = 0; col < NumStreams; col++) begin
      if (expect_stream[col].size() != 0) streams_empty = 1'b0;
    end
    return streams_empty && items.size() == 0 && expect_tag.size() == 0 &&
        expect_weights.size() == 0 && writes.size() == 0;
  endfunction

  task automatic wait_quiet();
    while (!quiet()) @(posedge clk);
    repeat (8) @(posedge clk);
  endtask

  task automatic run_layer(input int height, input int width, input int channels, input int kernel,
                           input int stride, input int pad, input int code_width, input int permil,
                           input int timesteps, input int passes, input int invalid_percent,
                           input int special, input int error_percent, input int abort_after,
                           input int fixed_rows);
    int context_next;
    int tile_slot;
    int items_made;
    wait_quiet();
    layer_height = height;
    layer_width = width;
    layer_channels = channels;
    layer_kernel = kernel;
    layer_stride = stride;
    layer_pad = pad;
    layer_code_width = code_width;
    out_height = ((height + 2 * pad - kernel) >> (stride - 1)) + 1;
    out_width = ((width + 2 * pad - kernel) >> (stride - 1)) + 1;
    in_blocks = (channels + 15) / 16;
    kernel_positions = kernel * kernel;
    resident = in_blocks * kernel_positions <= ResidentMaxPairs;
    cfg_shadow = '0;
    cfg_shadow.in_height = SizeWidth'(height);
    cfg_shadow.in_width = SizeWidth'(width);
    cfg_shadow.out_height = SizeWidth'(out_height);
    cfg_shadow.out_width = SizeWidth'(out_width);
    cfg_shadow.in_channels = ChannelWidth'(channels);
    cfg_shadow.out_channels = ChannelWidth'(64);
    cfg_shadow.in_blocks = (BlockWidth + 1)'(in_blocks);
    cfg_shadow.out_blocks = (BlockWidth + 1)'(4);
    cfg_shadow.kernel = KernelWidth'(kernel);
    cfg_shadow.kernel_positions = KernelPosWidth'(kernel_positions);
    cfg_shadow.stride2 = stride == 2;
    cfg_shadow.pad = PadWidth'(pad);
    cfg_shadow.timesteps = TimestepWidth'(timesteps);
    cfg_shadow.in_code_width = CodeWidthWidth'(code_width);
    cfg_shadow.out_code_width = CodeWidthWidth'(4);
    cfg_shadow.in_packet_max = PacketLenWidth'(1 + (16 * width * code_width + 127) / 128);
    cfg_shadow.weights_resident = resident;
    cfg_load_request = 1'b1;
    errors_in_layer = expect_errors;
    pulses_in_layer = seen_errors;
    $display("[%0t] spu%0d layer %0dx%0d cin %0d k %0d s %0d p %0d w %0d density %0d/1000 %s",
             $time, SpuIndex, height, width, channels, kernel, stride, pad, code_width, permil,
             resident ? "resident" : "streamed");
    repeat (4) @(posedge clk);
    layer_start = cycle;
    layer_events = events_emitted;
    layer_starved = starved_cycles;
    layer_reads = read_count;
    context_next = 0;
    tile_slot = 0;
    items_made = 0;
    for (int pass = 0; pass < passes; pass++) begin
      bit group_exists;
      bit keep_active;
      int first_row;
      // A layer with a rate floor, a skew meant to force escapes or a full ring to reach must keep
      // this group busy in every tile, or the floor and the coverage would depend on the seed
      keep_active = layer_min_rate != 0 || layer_skew || layer_busy;
      group_exists = gen_chance(90) || keep_active;
      blocks = new[in_blocks * kernel_positions];
      foreach (blocks[j]) blocks[j] = make_block();
      if (resident && group_exists) begin
        foreach (blocks[j]) begin
          if (j % 2 == int'(SpuIndex)) writes.push_back({WbufSlotWidth'((j >> 1) % 64), blocks[j]});
        end
      end
      first_row = 0;
      while (first_row < out_height) begin
        int rows;
        int window_first;
        int window_last;
        int entries;
        bit has_pairs;
        bit last_tile;
        rows = gen_range(
            1, (out_height - first_row < MaxTileRows) ? out_height - first_row : MaxTileRows);
        if (fixed_rows != 0) begin
          rows = (out_height - first_row < fixed_rows) ? out_height - first_row : fixed_rows;
        end
        forever begin
          window_first = (first_row * stride - pad < 0) ? 0 : first_row * stride - pad;
          window_last  = (first_row + rows - 1) * stride - pad + kernel - 1;
          if (window_last > height - 1) window_last = height - 1;
          if (rows == 1 || (window_last - window_first + 1) * width <= MaxWindowPositions) break;
          rows--;
        end
        entries = ((group_exists && !layer_idle && gen_chance(85)) || keep_active) ?
            gen_range(1, 256) : 0;
        has_pairs = group_exists && entries != 0;
        last_tile = first_row + rows == out_height;
        // Masks of a tile slot are loaded only once no context uses the slot, and the items of
        // the tile may arrive before all of them
        while (tile_slot_in_use(1'(tile_slot))) @(posedge clk);
        mask_events.push_back('{start: 1'b1, slot: 1'(tile_slot)});
        for (int e = 0; e < entries; e++) mask_events.push_back('{start: 1'b0, slot: 1'(tile_slot)});
        while (mask_events.size() > entries) @(posedge clk);
        for (int t0 = 0; t0 < timesteps; t0 += BatchContexts) begin
          int batch;
          int slots [BatchContexts];
          batch = (timesteps - t0 < BatchContexts) ? timesteps - t0 : BatchContexts;
          for (int b = 0; b < batch; b++) begin
            while (ctx_busy[context_next]) @(posedge clk);
            slots[b] = context_next;
            ctx_busy[context_next] = 1'b1;
            ctx_shadow[context_next] = '0;
            ctx_shadow[context_next].pass = PassWidth'(pass);
            ctx_shadow[context_next].tile_slot = 1'(tile_slot);
            ctx_shadow[context_next].tile_row_first = CoordWidth'(first_row);
            ctx_shadow[context_next].tile_rows = (TileRowWidth + 1)'(rows);
            ctx_shadow[context_next].window_row_first = CoordWidth'(window_first);
            ctx_shadow[context_next].window_rows = WindowRowWidth'(window_last - window_first + 1);
            ctx_shadow[context_next].timestep = TimestepWidth'(t0 + b);
            ctx_shadow[context_next].group_exists = 4'(gen_range(0, 15));
            ctx_shadow[context_next].group_exists[GroupIndex] = group_exists;
            for (int g = 0; g < NumGroups; g++) begin
              ctx_shadow[context_next].group_entries[g] = EntryCountWidth'(gen_range(0, 256));
            end
            ctx_shadow[context_next].group_entries[GroupIndex] = EntryCountWidth'(entries);
            context_next = (context_next + 1) % NumContexts;
          end
          if (!resident && has_pairs) begin
            for (int ib = 0; ib < in_blocks; ib++) begin
              for (int pp = 0; pp < kernel_positions; pp++) begin
                int j;
                j = ib * kernel_positions + pp;
                if (j % 2 == int'(SpuIndex))
                  writes.push_back({WbufSlotWidth'((j >> 1) % 64), blocks[j]});
              end
            end
          end
          for (int ib = 0; ib < in_blocks; ib++) begin
            for (int b = 0; b < batch; b++) begin
              bit release_all;
              release_all = last_tile && t0 + batch >= timesteps &&
                  ib == in_blocks - 1 && b == batch - 1;
              add_window(slots[b], ib, ib == in_blocks - 1, b == batch - 1, release_all, first_row,
                         rows, window_first, window_last, has_pairs, 1'(tile_slot), permil,
                         invalid_percent, special, error_percent);
              items_made++;
              if (abort_after != 0 && items_made == abort_after) begin
                repeat (gen_range(20, 400)) @(posedge clk);
                abort_layer();
                return;
              end
            end
          end
        end
        tile_slot ^= 1;
        first_row += rows;
      end
    end
    wait_quiet();
    $display(
        "[%0t] spu%0d   %0d cycles, %0d events (%0.2f per cycle), %0d cycles with a stream dry, %0.2f reads per cycle",
        $time, SpuIndex, cycle - layer_start, events_emitted - layer_events,
        real'(events_emitted - layer_events) / real'(cycle - layer_start),
        starved_cycles - layer_starved,
        real'(read_count - layer_reads) / real'(cycle - layer_start));
    if (slot_free != '1) fail($sformatf("slots still held after the layer: %h", ~slot_free));
    // Launch rate floor for the target layer, in events per 100 cycles
    if (layer_min_rate != 0 &&
        100 * (events_emitted - layer_events) < layer_min_rate * (cycle - layer_start)) begin
      fail("events per cycle below the floor of this layer");
    end
    if (expect_errors != errors_in_layer && seen_errors == pulses_in_layer) begin
      fail("stream errors expected but no error pulse seen");
    end
    if (expect_errors == errors_in_layer && seen_errors != pulses_in_layer) begin
      fail("error pulse without a stream error");
    end
    if (seen_errors - pulses_in_layer > expect_errors - errors_in_layer) begin
      fail("more error pulses than stream errors");
    end
  endtask

  // Clear in the middle of a layer, then check the unit came back empty
  function automatic bit tile_slot_in_use(logic slot);
    for (int c = 0; c < NumContexts; c++) begin
      if (ctx_busy[c] && ctx_shadow[c].tile_slot == slot) return 1'b1;
    end
    return 1'b0;
  endfunction

  task automatic abort_layer();
    clear_request = 1'b1;
    while (clear_request) @(posedge clk);
    repeat (3) @(posedge clk);
    if (head_valid != '0 || tag_valid || weights_valid || read_valid || busy || slot_free != '1) begin
      fail("state left over after core_all_clear");
    end
    $display("[%0t] spu%0d clear checked", $time, SpuIndex);
  endtask

  function automatic void flush_testbench();
    items.delete();
    items_taken = 0;
    item_spans.delete();
    ring_spans.delete();
    ring_used = 0;
    writes.delete();
    mask_events.delete();
    for (int col = 0; col < NumStreams; col++) expect_stream[col].delete();
    expect_tag.delete();
    expect_weights.delete();
    expect_null.delete();
    ctx_busy = '0;
    seen_errors = 0;
    expect_errors = 0;
  endfunction

  // Handshakes: everything is decided at the falling edge and taken at the next rising edge
  // Read data is taken from the ring when the read is accepted, as the banks do
  typedef struct {
    longint cycle;
    beat_t data;
  } read_t;
  read_t reads_in_flight[$];
  logic writer_active;
  int writer_beat;
  int launch_pops[NumStreams];

  always @(negedge clk) begin
    if (!rst_n) begin
      item_valid <= 1'b0;
      cfg_load <= 1'b0;
      read_ready <= 1'b0;
      write_valid <= 1'b0;
      mask_start <= 1'b0;
      mask_entry_valid <= 1'b0;
      pop <= '0;
      tag_pop <= 1'b0;
      weights_ready <= 1'b0;
      clear <= 1'b0;
      writer_active = 1'b0;
    end else begin
      cycle++;
      cfg <= cfg_shadow;
      cfg_load <= cfg_load_request;
      cfg_load_request = 1'b0;
      ctx_table <= ctx_shadow;
      clear <= 1'b0;

      if (clear_request) begin
        clear <= 1'b1;
        clear_request = 1'b0;
        flush_testbench();
        reads_in_flight.delete();
        writer_active = 1'b0;
        write_valid <= 1'b0;
        mask_start <= 1'b0;
        mask_entry_valid <= 1'b0;
        item_valid <= 1'b0;
        read_ready <= 1'b0;
        pop <= '0;
        tag_pop <= 1'b0;
        weights_ready <= 1'b0;
      end else begin
        // Items are taken in order and acknowledged in order. The item pointer moves at the edge
        // that takes the take pulse, so the item shown here is the one before the pulse. The
        // loader may overwrite an acknowledged window at once, which the random fill stands for.
        item_valid <= items.size() > items_taken;
        if (items.size() > items_taken) item <= items[items_taken];
        if (item_take) begin
          if (items_taken >= items.size()) fail("take without an item");
          else items_taken++;
        end
        if (item_ack) begin
          if (items_taken == 0) begin
            fail("acknowledge of an item not taken");
          end else begin
            span_t span;
            items_taken--;
            void'(items.pop_front());
            span = item_spans.pop_front();
            for (int b = 0; b < span.size; b++) begin
              ring[(span.base+b)%SbufBeats] = {4{next_rand(bus_state)}};
            end
            span = ring_spans.pop_front();
            ring_used -= span.size;
            items_acked++;
            last_progress = cycle;
          end
        end

        // Ring reads
        if (reads_in_flight.size() != 0 && reads_in_flight[0].cycle == cycle - 2) begin
          read_t done_read;
          done_read = reads_in_flight.pop_front();
          read_data <= done_read.data;
        end else begin
          read_data <= {4{next_rand(bus_state)}};
        end
        begin
          bit ready;
          ready = bus_chance(ready_percent);
          read_ready <= ready;
          if (read_valid && ready) begin
            read_t accepted;
            if (items_taken == 0) begin
              fail($sformatf("read of %0d with no item taken", read_addr));
            end else begin
              int live;
              live = -1;
              for (int index = items_taken - 1; index >= 0; index--) begin
                int distance;
                distance = (int'(read_addr) - item_spans[index].base + SbufBeats) % SbufBeats;
                if (distance < item_spans[index].size) live = index;
              end
              if (live < 0) begin
                fail($sformatf(
                     "read of %0d outside the taken windows at %0d (+%0d)",
                     read_addr,
                     item_spans[0].base,
                     item_spans[0].size
                     ));
              end else if (live == 0 && items_taken > 1) begin
                late_reads++;
                if (ring_waiting) late_reads_ring_full++;
              end
            end
            if (int'(read_addr) >= SbufBeats) fail("read address beyond the ring");
            accepted.cycle = cycle;
            accepted.data  = ring[int'(read_addr)%SbufBeats];
            reads_in_flight.push_back(accepted);
            read_count++;
          end
        end

        // Mask entries, at most one a cycle
        mask_start <= 1'b0;
        mask_entry_valid <= 1'b0;
        if (mask_events.size() != 0 && (mask_events[0].start || bus_chance(write_percent))) begin
          mask_start <= mask_events[0].start;
          mask_start_slot <= mask_events[0].slot;
          mask_entry_valid <= !mask_events[0].start;
          mask_entry_slot <= mask_events[0].slot;
          void'(mask_events.pop_front());
        end

        // Weight writer
        write_valid <= 1'b0;
        if (!writer_active && writes.size() != 0 && slot_free[writes[0].slot]) begin
          writer_active = 1'b1;
          writer_beat   = 0;
        end
        if (writer_active && bus_chance(write_percent)) begin
          write_valid <= 1'b1;
          write.slot  <= writes[0].slot;
          write.beat  <= 4'(writer_beat);
          write.data  <= writes[0].data[writer_beat];
          writer_beat++;
          if (writer_beat == WeightBlockBeats) begin
            void'(writes.pop_front());
            writer_active = 1'b0;
          end
        end

        // Accumulator
        begin
          bit ready;
          ready = bus_chance(accum_percent);
          weights_ready <= ready;
          if (weights_valid && ready) begin
            if (expect_weights.size() == 0) begin
              fail("unexpected pair weights");
            end else begin
              pair_weights_t expected;
              bit is_null;
              expected = expect_weights.pop_front();
              is_null  = expect_null.pop_front();
              if (weights.col_valid != expected.col_valid ||
                  (!is_null && weights.weights != expected.weights)) begin
                fail($sformatf(
                     "pair weights: valid %b expected %b", weights.col_valid, expected.col_valid));
              end
            end
          end
        end

        // Stream error pulses
        if (stream_error) seen_errors++;

        // Launch: emit only positions that every stream has reached, as the merge does
        for (int col = 0; col < NumStreams; col++) begin
          launch_pops[col] = 0;
          for (int h = 1; h < IssueWidth; h++) begin
            if (head_valid[col][h] && !head_valid[col][h-1]) fail("head valid is not a prefix");
          end
        end
        tag_pop <= 1'b0;
        if (bus_chance(launch_percent)) begin
          bit all_end;
          all_end = 1'b1;
          for (int col = 0; col < NumStreams; col++) begin
            if (!(head_valid[col][0] && head[col][0].end_of_pair)) all_end = 1'b0;
          end
          if (all_end) begin
            if (!tag_valid) begin
              fail("streams at end of pair without a tag");
            end else if (expect_tag.size() == 0) begin
              fail("unexpected pair tag");
            end else begin
              pair_tag_t expected;
              expected = expect_tag.pop_front();
              if (tag.ctx_slot != expected.ctx_slot || tag.tile_slot != expected.tile_slot ||
                  tag.ctx_end != expected.ctx_end ||
                  (!expected.ctx_end && tag.kernel_col != expected.kernel_col)) begin
                fail($sformatf("pair tag %p expected %p", tag, expected));
              end
              if (tag.ctx_end) ctx_busy[tag.ctx_slot] = 1'b0;
              tag_pop <= 1'b1;
              pairs_seen++;
              for (int col = 0; col < NumStreams; col++) begin
                launch_pops[col] = 1;
                if (expect_stream[col].size() == 0 || !expect_stream[col][0].end_of_pair) begin
                  fail($sformatf("stream %0d: early end of pair", col));
                end else begin
                  void'(expect_stream[col].pop_front());
                end
              end
              last_progress = cycle;
            end
          end else begin
            int events;
            events = (launch_percent == 100) ? IssueWidth : bus_range(1, IssueWidth);
            for (int e = 0; e < events; e++) begin
              bit blocked;
              int least;
              blocked = 1'b0;
              least   = 1 << 20;
              for (int col = 0; col < NumStreams; col++) begin
                if (launch_pops[col] >= IssueWidth || !head_valid[col][launch_pops[col]]) begin
                  blocked = 1'b1;
                end else if (!head[col][launch_pops[col]].end_of_pair) begin
                  if (int'(head[col][launch_pops[col]].pos) < least) begin
                    least = int'(head[col][launch_pops[col]].pos);
                  end
                end
              end
              if (blocked && e == 0) starved_cycles++;
              if (blocked || least == (1 << 20)) break;
              events_emitted++;
              for (int col = 0; col < NumStreams; col++) begin
                stream_entry_t entry;
                entry = head[col][launch_pops[col]];
                if (!entry.end_of_pair && int'(entry.pos) == least) begin
                  if (expect_stream[col].size() == 0) begin
                    fail(
                        $sformatf(
                        "stream %0d: unexpected position %0d,%0d", col, entry.pos.row, entry.pos.col
                        ));
                  end else begin
                    stream_entry_t expected;
                    expected = expect_stream[col].pop_front();
                    if (expected != entry) begin
                      fail($sformatf(
                           "stream %0d: got eop %0d row %0d col %0d, expected eop %0d row %0d col %0d",
                           col,
                           entry.end_of_pair,
                           entry.pos.row,
                           entry.pos.col,
                           expected.end_of_pair,
                           expected.pos.row,
                           expected.pos.col
                           ));
                    end
                  end
                  launch_pops[col]++;
                  positions_seen++;
                  last_progress = cycle;
                end
              end
            end
          end
        end
        for (int col = 0; col < NumStreams; col++) pop[col] <= 2'(launch_pops[col]);

        if (cycle - last_progress > StallLimit && !quiet()) begin
          $display("FAIL tb_fetch: spu%0d made no progress for %0d cycles", SpuIndex, StallLimit);
          $fatal(1);
        end
      end
    end
  end

  // Layers under test
  typedef struct {
    int height;
    int width;
    int channels;
    int kernel;
    int stride;
    int pad;
    int code_width;
    int permil;
    int timesteps;
    int passes;
    int invalid;
    int special;
    int error;
    int abort_after;
    int ready;
    int launch;
    int accum;
    int write;
    int tile_rows;
    bit skew;
    bit idle;
    int min_rate;
    bit busy;
  } layer_t;

  // height width cin k s p w density steps passes invalid special error abort, handshake odds,
  // tile rows, skew, idle, rate floor, busy
  layer_t layers[] = '{
      '{32, 32, 32, 3, 1, 1, 4, 100, 2, 1, 3, 3, 0, 0, 70, 80, 60, 80, 0, 0, 0, 0, 0},
      '{12, 16, 16, 1, 1, 0, 8, 500, 3, 2, 5, 5, 2, 0, 70, 80, 60, 80, 0, 0, 0, 0, 0},
      '{20, 24, 48, 7, 2, 3, 5, 200, 2, 1, 5, 5, 2, 0, 70, 80, 60, 80, 0, 0, 0, 0, 0},
      '{24, 20, 36, 3, 2, 0, 6, 300, 1, 1, 5, 10, 3, 0, 70, 80, 60, 80, 0, 0, 0, 0, 0},
      '{12, 60, 16, 5, 1, 1, 7, 50, 2, 1, 5, 20, 10, 0, 70, 80, 60, 80, 0, 0, 0, 0, 0},
      '{16, 128, 20, 5, 2, 2, 3, 10, 2, 1, 5, 20, 3, 0, 70, 80, 60, 80, 0, 0, 0, 0, 0},
      '{8, 10, 160, 5, 1, 2, 4, 150, 3, 1, 5, 5, 2, 0, 70, 80, 60, 80, 0, 0, 0, 0, 0},
      '{6, 128, 16, 3, 1, 1, 8, 900, 2, 1, 5, 5, 2, 0, 70, 80, 60, 80, 0, 0, 0, 0, 0},
      '{10, 9, 256, 3, 1, 1, 4, 200, 2, 1, 5, 5, 2, 0, 70, 80, 60, 80, 0, 0, 0, 0, 0},
      '{3, 5, 7, 3, 2, 1, 3, 300, 4, 2, 10, 10, 5, 0, 70, 80, 60, 80, 0, 0, 0, 0, 0},
      '{16, 16, 64, 3, 1, 1, 4, 200, 3, 1, 5, 5, 2, 7, 70, 80, 60, 80, 0, 0, 0, 0, 0},
      '{9, 32, 40, 7, 1, 3, 6, 150, 2, 1, 5, 10, 5, 0, 70, 80, 60, 80, 0, 0, 0, 0, 0},
      '{14, 40, 32, 5, 2, 1, 5, 120, 2, 1, 5, 10, 5, 0, 30, 30, 20, 40, 0, 0, 0, 0, 0},
      '{32, 32, 64, 3, 1, 1, 4, 100, 2, 1, 0, 0, 0, 0, 95, 100, 100, 100, 16, 0, 0, 270, 0},
      '{32, 128, 16, 3, 1, 1, 3, 10, 2, 1, 0, 10, 0, 0, 95, 100, 100, 100, 16, 0, 0, 0, 0},
      '{16, 32, 16, 3, 1, 1, 8, 0, 2, 1, 0, 0, 0, 0, 90, 90, 90, 90, 12, 1, 0, 0, 0},
      '{20, 64, 32, 5, 2, 2, 5, 0, 2, 1, 0, 0, 0, 0, 50, 60, 70, 90, 8, 1, 0, 0, 0},
      '{8, 8, 64, 3, 1, 1, 4, 100, 2, 2, 0, 0, 0, 0, 90, 90, 90, 5, 0, 0, 1, 0, 0},
      '{8, 8, 64, 3, 1, 1, 4, 100, 2, 2, 0, 0, 0, 0, 90, 90, 90, 5, 0, 0, 0, 0, 0},
      '{8, 128, 4, 1, 1, 0, 8, 900, 2, 1, 0, 0, 0, 0, 95, 100, 100, 100, 8, 0, 0, 0, 0},
      '{8, 128, 4, 1, 1, 0, 3, 50, 2, 1, 0, 0, 0, 0, 95, 100, 100, 100, 8, 0, 0, 0, 0},
      // Every pair is its item's last, every channel row is longer than the beat FIFO and so
      // private, and four windows fill the ring, so items end with private rows still to read.
      // The group has entries in every tile, because an idle tile reads no rows.
      '{12, 128, 32, 1, 1, 0, 8, 700, 4, 1, 0, 0, 0, 0, 90, 15, 90, 90, 6, 0, 0, 0, 1}
  };
  int only_layer;
  int first_layer;
  int extra_seed;
  int private_rows;
  int escapes;
  int shared_beats;
  int table_reads;

  // Test sequence
  initial begin
    // SEED moves the stimulus as well as the initial state, and seed 1 keeps the original stimulus
    if (!$value$plusargs("tbseed=%d", extra_seed)) begin
      if (!$value$plusargs("verilator+seed+%d", extra_seed)) extra_seed = 1;
      extra_seed -= 1;
    end
    gen_state = 32'h9e3779b9 ^ ((Seed + extra_seed * 101) * 32'h85ebca6b);
    bus_state = 32'h7f4a7c15 ^ ((Seed + extra_seed * 101) * 32'hc2b2ae35);
    failures = 0;
    done = 1'b0;
    cycle = 0;
    last_progress = 0;
    ctx_busy = '0;
    ctx_shadow = '0;
    cfg_shadow = '0;
    ring_alloc = 0;
    ring_used = 0;
    ring_waiting = 1'b0;
    items_taken = 0;
    late_reads = 0;
    late_reads_ring_full = 0;
    expect_errors = 0;
    seen_errors = 0;
    clear_request = 1'b0;
    cfg_load_request = 1'b0;
    ready_percent = 70;
    launch_percent = 80;
    accum_percent = 60;
    write_percent = 80;
    for (int b = 0; b < SbufBeats; b++) ring[b] = '0;
    @(posedge rst_n);
    repeat (4) @(posedge clk);

    if (!$value$plusargs("layer=%d", only_layer)) only_layer = -1;
    if (!$value$plusargs("first=%d", first_layer)) first_layer = 0;
    foreach (layers[n]) begin
      if (only_layer >= 0 && n != only_layer) continue;
      if (n < first_layer) continue;
      ready_percent = layers[n].ready;
      launch_percent = layers[n].launch;
      accum_percent = layers[n].accum;
      write_percent = layers[n].write;
      layer_skew = layers[n].skew;
      layer_idle = layers[n].idle;
      layer_min_rate = layers[n].min_rate;
      layer_busy = layers[n].busy;
      run_layer(layers[n].height, layers[n].width, layers[n].channels, layers[n].kernel,
                layers[n].stride, layers[n].pad, layers[n].code_width, layers[n].permil,
                layers[n].timesteps, layers[n].passes, layers[n].invalid, layers[n].special,
                layers[n].error, layers[n].abort_after, layers[n].tile_rows);
    end
    wait_quiet();
    $display("[%0t] spu%0d: %0d items, %0d pairs, %0d positions, %0d reads, %0d stream errors",
             $time, SpuIndex, items_acked, pairs_seen, positions_seen, read_count, seen_errors);
    // The dispatch counts come from the fetch unit's bound checker
    private_rows = int'(u_dut.u_fetch_chk.private_rows);
    escapes = int'(u_dut.u_fetch_chk.escapes);
    shared_beats = int'(u_dut.u_fetch_chk.shared_beats);
    table_reads = int'(u_dut.u_fetch_chk.table_reads);
    $display("[%0t] spu%0d: %0d private rows, %0d escapes, %0d shared beats, %0d table reads",
             $time, SpuIndex, private_rows, escapes, shared_beats, table_reads);
    $display("[%0t] spu%0d: %0d reads of an item after the next was taken, %0d with the ring full, %0d private reads owed by a finished item",
             $time, SpuIndex, late_reads, late_reads_ring_full, u_dut.u_fetch_chk.owed_private_reads);
    if (private_rows == 0 || escapes == 0 || shared_beats == 0) begin
      fail("a dispatch path was never exercised");
    end
    if (only_layer < 0 && first_layer == 0 &&
        (late_reads_ring_full == 0 || u_dut.u_fetch_chk.owed_private_reads == 0)) begin
      fail("no item ended with private reads owed while the ring was full");
    end
    done = 1'b1;
  end

endmodule

module tb_fetch;

  esn_bind u_bind ();

  logic clk;
  logic rst_n;
  logic [1:0] done;
  int failures[2];
  longint cycles;

  localparam longint CycleLimit = 1_000_000;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  initial begin
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n = 1'b1;
  end

  tb_fetch_env #(
      .GroupIndex(1),
      .SpuIndex  (0),
      .Seed      (11)
  ) u_env0 (
      .clk     (clk),
      .rst_n   (rst_n),
      .done    (done[0]),
      .failures(failures[0])
  );

  tb_fetch_env #(
      .GroupIndex(2),
      .SpuIndex  (1),
      .Seed      (23)
  ) u_env1 (
      .clk     (clk),
      .rst_n   (rst_n),
      .done    (done[1]),
      .failures(failures[1])
  );

  initial begin
    cycles = 0;
    while (done != 2'b11 && cycles < CycleLimit) begin
      @(posedge clk);
      cycles++;
    end
    if (done != 2'b11) begin
      $display("FAIL tb_fetch: watchdog after %0d cycles", cycles);
      $fatal(1);
    end
    if (failures[0] + failures[1] != 0) begin
      $display("FAIL tb_fetch: %0d failures in %0d cycles", failures[0] + failures[1], cycles);
      $fatal(1);
    end
    $display("PASS tb_fetch: both SPUs, %0d cycles", cycles);
    $finish;
  end

endmodule
