// Unit testbench of esn_sbuf with a DMA model, a sequencer and eight SPU readers
module tb_sbuf;
  import esn_pkg::*;

  localparam int unsigned MaxCycles = 4_000_000;
  localparam int unsigned PhaseCycles = 1_500_000;
  localparam logic [31:0] RegionSpacing = 32'h0010_0000;
  // Round robin lets seven other SPUs and a few forced loader writes go first
  localparam int unsigned ReadWaitBound = 24;

  esn_bind u_bind ();

  // A row region in memory with its directory as written
  class region_c;
    logic [31:0] addr;
    int unsigned entry_offset[];
    int unsigned entry_length[];
  endclass

  // One load request and everything we expect from it
  class window_c;
    sbuf_load_t load;
    int unsigned table_beats;
    int unsigned packet_beats;
    int unsigned failing_rows;
    logic row_valid[];
    int unsigned row_length[];
    int unsigned row_dram[];
    int unsigned row_place[];
    logic row_loaded[];
    dma_req_t packet_requests[$];
    dma_req_t dir_request;
    // Filled in when the item appears
    logic published;
    sbuf_addr_t base;
    sbuf_addr_t read_addr[$];
    logic [127:0] read_data[$];
    int unsigned acks;
  endclass

  typedef struct {
    longint unsigned due;
    sbuf_addr_t addr;
    logic [127:0] data;
  } pending_read_t;

  typedef struct {
    dma_req_t request;
    longint unsigned ready_cycle;
  } dma_job_t;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  logic core_all_clear = 1'b0;
  longint unsigned cycle = 0;
  int unsigned errors = 0;

  layer_cfg_t cfg;
  logic cfg_load;
  logic load_valid;
  logic load_ready;
  sbuf_load_t load;
  logic sbuf_idle;
  logic dma_req_valid;
  logic dma_req_ready;
  dma_req_t dma_req;
  logic dma_valid;
  logic dma_last;
  beat_t dma_data;
  logic [NumSpus-1:0] item_valid;
  window_item_t [NumSpus-1:0] item;
  logic [NumSpus-1:0] item_take;
  logic [NumSpus-1:0] item_ack;
  logic [NumSpus-1:0] read_valid;
  logic [NumSpus-1:0] read_ready;
  sbuf_addr_t [NumSpus-1:0] read_addr;
  beat_t [NumSpus-1:0] read_data;
  logic malformed_row;

  esn_sbuf u_dut (
      .clk_i                    (clk),
      .rst_ni                   (rst_n),
      .core_all_clear_i         (core_all_clear),
      .seq_all_cfg_i            (cfg),
      .seq_all_cfg_load_i       (cfg_load),
      .seq_sbuf_load_valid_i    (load_valid),
      .sbuf_seq_load_ready_o    (load_ready),
      .seq_sbuf_load_i          (load),
      .sbuf_seq_idle_o          (sbuf_idle),
      .sbuf_dma_read_req_valid_o(dma_req_valid),
      .dma_sbuf_read_req_ready_i(dma_req_ready),
      .sbuf_dma_read_req_o      (dma_req),
      .dma_sbuf_read_valid_i    (dma_valid),
      .dma_sbuf_read_last_i     (dma_last),
      .dma_sbuf_read_data_i     (dma_data),
      .sbuf_spu_item_valid_o    (item_valid),
      .sbuf_spu_item_o          (item),
      .spu_sbuf_item_take_i     (item_take),
      .spu_sbuf_item_ack_i      (item_ack),
      .spu_sbuf_read_valid_i    (read_valid),
      .sbuf_spu_read_ready_o    (read_ready),
      .spu_sbuf_read_addr_i     (read_addr),
      .sbuf_spu_read_data_o     (read_data),
      .sbuf_regs_malformed_row_o(malformed_row)
  );

  always #1 clk = ~clk;

  function automatic int unsigned urange(int unsigned low, int unsigned high);
    return low + ($urandom % (high - low + 1));
  endfunction

  task automatic fail(string message);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, message);
  endtask

  // Layer shape
  int unsigned height;
  int unsigned width;
  int unsigned code_width;
  int unsigned packet_max;
  int unsigned dir_beats;
  int unsigned region_limit;

  // Memory, regions and windows
  logic [127:0] memory[logic [31:0]];
  region_c regions[$];
  window_c windows[$];
  window_c loads_to_issue[$];
  int unsigned published_count;
  int unsigned expected_malformed;
  int unsigned malformed_seen;
  int unsigned predicted_base;
  int unsigned malformed_percent;
  int unsigned header_bad_percent;
  int unsigned gap_percent;
  int unsigned shuffle_percent;
  logic dense_rows;
  int unsigned empty_percent;

  // DMA model
  dma_req_t expected_dir[$];
  dma_req_t expected_packets[$];
  dma_job_t dma_jobs[$];
  int unsigned dma_beat;
  logic dma_stopped;
  int unsigned dma_ready_percent;
  int unsigned dma_gap_percent;
  int unsigned dma_max_latency;

  // SPU models
  typedef enum int {
    SpuWait,
    SpuDelay,
    SpuRead,
    SpuHold,
    SpuAck,
    SpuAckDone
  } spu_state_e;

  spu_state_e spu_state[NumSpus];
  int unsigned spu_window[NumSpus];
  int unsigned spu_delay[NumSpus];
  int unsigned spu_position[NumSpus];
  pending_read_t spu_pending[NumSpus][$];
  int unsigned spu_slowness[NumSpus];
  int unsigned read_percent;
  logic bank_sorted_reads;
  int unsigned spu_order[NumSpus][$];
  int unsigned spu_wait[NumSpus];
  int unsigned cover_ring_full;
  int unsigned cover_items_full;
  int unsigned cover_forced_write;
  int unsigned cover_dir_overlap;
  logic spus_enabled;

  // Layer configuration, left static while a phase runs
  task automatic set_layer(int unsigned layer_height, int unsigned layer_width,
                           int unsigned layer_code_width);
    height = layer_height;
    width = layer_width;
    code_width = layer_code_width;
    packet_max = 1 + (16 * width * code_width + 127) / 128;
    dir_beats = (height + 3) / 4;
    region_limit = dir_beats + height * packet_max;
    cfg = '0;
    cfg.in_height = SizeWidth'(height);
    cfg.in_width = SizeWidth'(width);
    cfg.in_code_width = CodeWidthWidth'(code_width);
    cfg.in_packet_max = PacketLenWidth'(packet_max);
    cfg_load <= 1'b1;
    @(posedge clk);
    cfg_load <= 1'b0;
    repeat (2) @(posedge clk);
  endtask

  function automatic logic [127:0] random_beat();
    return {$urandom, $urandom, $urandom, $urandom};
  endfunction

  // Packet: header of counts, then w-bit gap codewords packed little-endian
  function automatic int unsigned write_packet(logic [31:0] addr, int unsigned counts[16],
                                               int unsigned length);
    logic [127:0] header;
    int unsigned sum;
    int unsigned bit_position;
    logic [127:0] data_beats[];
    sum = 0;
    for (int channel = 0; channel < 16; channel++) begin
      header[channel*8+:8] = 8'(counts[channel]);
      sum += counts[channel];
    end
    memory[addr] = header;
    data_beats   = new[length > 1 ? length - 1 : 1];
    foreach (data_beats[beat])
    data_beats[beat] = (beat >= (code_width * sum + 127) / 128) ? random_beat() : '0;
    bit_position = 0;
    for (int codeword = 0; codeword < int'(sum); codeword++) begin
      logic [7:0] value;
      value = 8'($urandom % (1 << code_width));
      for (int bit_index = 0; bit_index < int'(code_width); bit_index++) begin
        data_beats[bit_position/128][bit_position%128] = value[bit_index];
        bit_position++;
      end
    end
    for (int beat = 1; beat < int'(length); beat++) memory[addr+32'(beat*16)] = data_beats[beat-1];
    return sum;
  endfunction

  // Region with some malformed rows and headers among the good ones
  function automatic region_c build_region(logic [31:0] addr);
    region_c region;
    int unsigned lengths[];
    int unsigned need[];
    int unsigned order[];
    int unsigned counts[];
    int unsigned slack;
    int unsigned cursor;
    region = new();
    region.addr = addr;
    region.entry_offset = new[height];
    region.entry_length = new[height];
    lengths = new[height];
    need = new[height];
    order = new[height];
    counts = new[height * 16];
    slack = 0;

    // Every beat of the region holds something, so a corrupt offset still reads defined data
    for (int beat = 0; beat < int'(region_limit); beat++) memory[addr+32'(beat*16)] = random_beat();

    // Counts and lengths
    foreach (lengths[row]) begin
      int unsigned sum;
      int unsigned density;
      density = urange(0, 99) < empty_percent ? 0 : urange(0, 3);
      sum = 0;
      for (int channel = 0; channel < 16; channel++) begin
        if (dense_rows) counts[row*16+channel] = urange(width / 2, width);
        else counts[row*16+channel] = urange(0, 99) < 25 * density ? urange(0, width) : 0;
        sum += counts[row*16+channel];
      end
      need[row] = 1 + (code_width * sum + 127) / 128;
      lengths[row] = need[row];
      if (urange(0, 99) < 10) lengths[row] = urange(need[row], packet_max);
      slack += packet_max - lengths[row];
      order[row] = row;
    end

    // Now and then two rows trade places in DRAM, so the later one overlaps
    for (int position = 0; position + 1 < int'(height); position++) begin
      if (urange(0, 99) < shuffle_percent) begin
        int unsigned swap;
        swap = order[position];
        order[position] = order[position+1];
        order[position+1] = swap;
      end
    end

    // Packets in DRAM order with a few gaps
    cursor = dir_beats;
    foreach (order[position]) begin
      int unsigned row;
      int unsigned gap;
      int unsigned row_counts[16];
      row = order[position];
      gap = (slack != 0 && urange(0, 99) < gap_percent) ? urange(1, slack < 4 ? slack : 4) : 0;
      slack -= gap;
      cursor += gap;
      for (int channel = 0; channel < 16; channel++) row_counts[channel] = counts[row*16+channel];
      region.entry_offset[row] = cursor;
      region.entry_length[row] = lengths[row];
      void'(write_packet(addr + 32'(cursor * 16), row_counts, lengths[row]));
      cursor += lengths[row];
    end

    // In half of the regions the last row ends exactly at the region end, which is allowed
    if (urange(0, 1) == 0) begin
      int unsigned row_counts[16];
      for (int channel = 0; channel < 16; channel++)
      row_counts[channel] = counts[(height-1)*16+channel];
      region.entry_offset[height-1] = region_limit - lengths[height-1];
      void'(write_packet(
          addr + 32'(region.entry_offset[height-1] * 16), row_counts, lengths[height-1]
      ));
    end

    // Corruptions
    foreach (lengths[row]) begin
      if (urange(0, 99) < malformed_percent) begin
        int unsigned corruption;
        corruption = urange(0, 8);
        case (corruption)
          0, 1: region.entry_length[row] = 0;
          2, 3: region.entry_length[row] = urange(packet_max + 1, 255);
          4, 5: region.entry_offset[row] = urange(0, dir_beats - 1);
          6, 7: region.entry_offset[row] = region_limit - region.entry_length[row] + urange(1, 3);
          default: region.entry_offset[row] = urange(0, (1 << 24) - 1);
        endcase
      end else if (urange(0, 99) < header_bad_percent) begin
        logic [ 31:0] header_addr;
        logic [127:0] header;
        header_addr = addr + 32'(region.entry_offset[row] * 16);
        header = memory[header_addr];
        if (need[row] == 1 || urange(0, 1) == 0) begin
          header[urange(0, 15)*8+:8] = 8'(urange(width + 1, 255));
          memory[header_addr] = header;
        end else if (need[row] >= 2) begin
          region.entry_length[row] = need[row] - 1;
        end
      end
    end

    // Directory beats, with junk in the entries past the last row
    for (int beat = 0; beat < int'(dir_beats); beat++) begin
      logic [127:0] entries;
      entries = random_beat();
      for (int lane = 0; lane < 4; lane++) begin
        int unsigned row;
        row = beat * 4 + lane;
        if (row < height) begin
          entries[lane*32+:32] = {8'(region.entry_length[row]), 24'(region.entry_offset[row])};
        end
      end
      memory[addr+32'(beat*16)] = entries;
    end
    return region;
  endfunction

  // Reference results of one window: directory checks, header checks and the ring layout
  function automatic window_c model_window(region_c region, sbuf_load_t request);
    window_c window;
    int unsigned previous_end;
    int unsigned place;
    logic run_open;
    dma_req_t run;
    window = new();
    window.load = request;
    window.table_beats = (request.window_rows + 3) / 4;
    window.row_valid = new[request.window_rows];
    window.row_length = new[request.window_rows];
    window.row_dram = new[request.window_rows];
    window.row_place = new[request.window_rows];
    window.row_loaded = new[request.window_rows];
    window.failing_rows = 0;
    window.published = 1'b0;
    window.acks = 0;
    window.dir_request = '{
        addr: request.region + 32'((request.window_row_first / 4) * 16),
        beats:
        DmaLenWidth
        '(
        (request.window_row_first + request.window_rows - 1) / 4 - request.window_row_first / 4 + 1
        )
    };
    previous_end = 0;
    place = 0;
    run_open = 1'b0;
    run = '0;
    for (int index = 0; index < int'(request.window_rows); index++) begin
      int unsigned row;
      int unsigned offset;
      int unsigned length;
      logic pass;
      row = request.window_row_first + index;
      offset = region.entry_offset[row];
      length = region.entry_length[row];
      pass = length >= 1 && length <= packet_max && offset >= dir_beats &&
          offset + length <= region_limit && offset >= previous_end;
      window.row_loaded[index] = pass;
      window.row_valid[index] = 1'b0;
      window.row_length[index] = length;
      window.row_dram[index] = offset;
      window.row_place[index] = place;
      if (pass) begin
        logic [127:0] header;
        int unsigned sum;
        logic counts_ok;
        if (run_open && offset == previous_end) begin
          run.beats += DmaLenWidth'(length);
        end else begin
          if (run_open) window.packet_requests.push_back(run);
          run = '{addr: request.region + 32'(offset * 16), beats: DmaLenWidth'(length)};
          run_open = 1'b1;
        end
        previous_end = offset + length;
        place += length;
        header = memory[region.addr+32'(offset*16)];
        sum = 0;
        counts_ok = 1'b1;
        for (int channel = 0; channel < 16; channel++) begin
          sum += header[channel*8+:8];
          if (header[channel*8+:8] > width) counts_ok = 1'b0;
        end
        window.row_valid[index] = counts_ok && 1 + (code_width * sum + 127) / 128 <= length;
      end
      if (!window.row_valid[index]) window.failing_rows++;
    end
    if (run_open) window.packet_requests.push_back(run);
    window.packet_beats = place;
    return window;
  endfunction

  function automatic sbuf_addr_t ring_add(int unsigned a, int unsigned b);
    return sbuf_addr_t'((a + b) % SbufBeats);
  endfunction

  // Expected ring reads of a window once its base is known
  task automatic publish_window(window_c window, sbuf_addr_t base);
    window.published = 1'b1;
    window.base = base;
    for (int beat = 0; beat < int'(window.table_beats); beat++) begin
      logic [127:0] entries;
      entries = '0;
      for (int lane = 0; lane < 4; lane++) begin
        int unsigned index;
        index = beat * 4 + lane;
        if (index < window.load.window_rows && window.row_valid[index]) begin
          window_row_t entry;
          entry = '{
              valid: 1'b1,
              length: PacketLenWidth'(window.row_length[index]),
              reserved: '0,
              ring_offset: ring_add(base, window.table_beats + window.row_place[index])
          };
          entries[lane*32+:32] = entry;
        end
      end
      window.read_addr.push_back(ring_add(base, beat));
      window.read_data.push_back(entries);
    end
    for (int index = 0; index < int'(window.load.window_rows); index++) begin
      if (window.row_valid[index]) begin
        for (int beat = 0; beat < int'(window.row_length[index]); beat++) begin
          window.read_addr.push_back(ring_add(
                                     base, window.table_beats + window.row_place[index] + beat));
          window.read_data.push_back(
              memory[window.load.region+32'((window.row_dram[index]+beat)*16)]);
        end
      end
    end
  endtask

  function automatic logic ring_overlap(int unsigned base_a, int unsigned size_a,
                                        int unsigned base_b, int unsigned size_b);
    for (int beat = 0; beat < int'(size_a); beat++) begin
      int unsigned addr;
      addr = (base_a + beat) % SbufBeats;
      if (((addr + SbufBeats - base_b) % SbufBeats) < size_b) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Sequencer: one load at a time, held until accepted
  always @(posedge clk) begin
    if (rst_n && !core_all_clear) begin
      if (load_valid && load_ready) begin
        window_c window;
        window = loads_to_issue.pop_front();
        windows.push_back(window);
        expected_dir.push_back(window.dir_request);
        foreach (window.packet_requests[run])
        expected_packets.push_back(window.packet_requests[run]);
        expected_malformed += window.failing_rows;
        load_valid <= 1'b0;
      end else if (!load_valid && loads_to_issue.size() != 0 && urange(0, 99) < 40) begin
        load_valid <= 1'b1;
        load <= loads_to_issue[0].load;
      end
    end
  end

  // DMA model: random acceptance, latency and gaps, never held back once data flows
  always @(posedge clk) begin
    if (rst_n) begin
      if (dma_req_valid && dma_req_ready && !dma_stopped) begin
        dma_job_t job;
        logic is_dir;
        if (dma_req.beats == 0 || dma_req.addr[3:0] != 0) fail("malformed DMA request");
        is_dir = 1'b0;
        foreach (regions[index]) begin
          if (dma_req.addr >= regions[index].addr &&
              dma_req.addr < regions[index].addr + 32'(dir_beats * 16))
            is_dir = 1'b1;
        end
        if (is_dir) begin
          if (expected_dir.size() == 0 || dma_req != expected_dir[0])
            fail($sformatf("directory request %h/%0d unexpected", dma_req.addr, dma_req.beats));
          else void'(expected_dir.pop_front());
        end else begin
          if (expected_packets.size() == 0 || dma_req != expected_packets[0])
            fail($sformatf(
                 "packet request %h/%0d, expected %h/%0d",
                 dma_req.addr,
                 dma_req.beats,
                 expected_packets.size() ? expected_packets[0].addr : 0,
                 expected_packets.size() ? expected_packets[0].beats : 0
                 ));
          else void'(expected_packets.pop_front());
        end
        job.request = dma_req;
        job.ready_cycle = cycle + urange(1, dma_max_latency);
        if (dma_jobs.size() != 0 && dma_jobs[$].ready_cycle > job.ready_cycle)
          job.ready_cycle = dma_jobs[$].ready_cycle;
        dma_jobs.push_back(job);
      end
      dma_req_ready <= !dma_stopped && urange(0, 99) < dma_ready_percent;
      if (!dma_stopped && dma_jobs.size() != 0 && dma_jobs[0].ready_cycle <= cycle && urange(
              0, 99
          ) >= dma_gap_percent) begin
        logic [31:0] beat_addr;
        beat_addr = dma_jobs[0].request.addr + 32'(dma_beat * 16);
        if (!memory.exists(beat_addr)) fail($sformatf("read of unwritten memory %h", beat_addr));
        dma_valid <= 1'b1;
        dma_data  <= memory.exists(beat_addr) ? memory[beat_addr] : '0;
        dma_last  <= dma_beat == dma_jobs[0].request.beats - 1;
        if (dma_beat == dma_jobs[0].request.beats - 1) begin
          void'(dma_jobs.pop_front());
          dma_beat = 0;
        end else begin
          dma_beat++;
        end
      end else begin
        dma_valid <= 1'b0;
        dma_last  <= 1'b0;
      end
    end else begin
      dma_req_ready <= 1'b0;
      dma_valid <= 1'b0;
      dma_last <= 1'b0;
    end
  end

  // SPU readers
  always @(posedge clk) begin
    if (rst_n && !core_all_clear) begin
      for (int spu = 0; spu < NumSpus; spu++) begin
        window_c window;
        window = (spu_window[spu] < windows.size()) ? windows[spu_window[spu]] : null;

        // Returned data, exactly two cycles after acceptance
        while (spu_pending[spu].size() != 0 && spu_pending[spu][0].due <= cycle) begin
          pending_read_t pending;
          pending = spu_pending[spu].pop_front();
          if (pending.due != cycle) fail("read data check missed");
          else if (read_data[spu] !== pending.data)
            fail($sformatf(
                 "SPU %0d ring %0d data mismatch in window %0d", spu, pending.addr, spu_window[spu]
                 ));
        end
        if (read_valid[spu] && !read_ready[spu]) begin
          spu_wait[spu]++;
          if (spu_wait[spu] == ReadWaitBound) fail($sformatf("SPU %0d read starved", spu));
        end else begin
          spu_wait[spu] = 0;
        end
        if (read_valid[spu] && read_ready[spu]) begin
          spu_pending[spu].push_back('{due: cycle + SbufReadLatency, addr: read_addr[spu],
                                     data: window.read_data[spu_order[spu][spu_position[spu]]]});
          spu_position[spu]++;
        end

        case (spu_state[spu])
          SpuWait: begin
            if (item_valid[spu]) begin
              if (window == null) begin
                fail($sformatf("SPU %0d sees an item that was never loaded", spu));
              end else begin
                if (item[spu].ctx_slot != window.load.ctx_slot || item[spu].ib != window.load.ib ||
                    item[spu].last_ib != window.load.last_ib ||
                    item[spu].release_ib != window.load.release_ib ||
                    item[spu].release_all != window.load.release_all)
                  fail($sformatf("SPU %0d item %0d fields differ", spu, spu_window[spu]));
                if (!window.published) begin
                  if (item[spu].ring_base != predicted_base)
                    fail($sformatf(
                         "window %0d at ring %0d, expected %0d",
                         spu_window[spu],
                         item[spu].ring_base,
                         predicted_base
                         ));
                  for (int older = 0; older < int'(spu_window[spu]); older++) begin
                    if (windows[older].acks < NumSpus && ring_overlap(
                            item[spu].ring_base,
                            window.table_beats + window.packet_beats,
                            windows[older].base,
                            windows[older].table_beats + windows[older].packet_beats
                        ))
                      fail($sformatf("window %0d overlaps live window %0d", spu_window[spu], older
                           ));
                  end
                  publish_window(window, item[spu].ring_base);
                  published_count++;
                  // The checker asserts that the window's beats landed before its item showed
                  predicted_base = (predicted_base + window.table_beats + window.packet_beats) %
                      SbufBeats;
                end else if (item[spu].ring_base != window.base) begin
                  fail($sformatf("SPU %0d sees window %0d at another base", spu, spu_window[spu]));
                end
                // The item is taken as its reads begin and acknowledged after the last one
                item_take[spu] <= 1'b1;
                spu_state[spu] = SpuDelay;
                spu_delay[spu] = urange(0, spu_slowness[spu]);
                spu_position[spu] = 0;
                // Reads go in window order, or bank by bank so that every SPU meets on one bank
                spu_order[spu].delete();
                for (int bank = 0; bank < (bank_sorted_reads ? SbufBanks : 1); bank++) begin
                  foreach (window.read_addr[index]) begin
                    if (!bank_sorted_reads || window.read_addr[index] % SbufBanks == bank)
                      spu_order[spu].push_back(index);
                  end
                end
              end
            end
          end
          SpuDelay: begin
            item_take[spu] <= 1'b0;
            if (spu_delay[spu] == 0) spu_state[spu] = SpuRead;
            else spu_delay[spu]--;
          end
          SpuRead: begin
            if (spu_position[spu] == window.read_addr.size() && !read_valid[spu]) begin
              spu_state[spu] = SpuHold;
              spu_delay[spu] = urange(0, spu_slowness[spu]);
            end
          end
          SpuHold: begin
            if (spu_pending[spu].size() == 0) begin
              if (spu_delay[spu] == 0) spu_state[spu] = SpuAck;
              else spu_delay[spu]--;
            end
          end
          SpuAck: begin
            item_ack[spu] <= 1'b1;
            spu_state[spu] = SpuAckDone;
          end
          default: begin
            item_ack[spu] <= 1'b0;
            window.acks++;
            spu_window[spu]++;
            spu_state[spu] = SpuWait;
          end
        endcase

        // Read requests with random gaps, held until accepted
        if (!read_valid[spu] || read_ready[spu]) begin
          if (spus_enabled && spu_state[spu] == SpuRead &&
              spu_position[spu] < window.read_addr.size() && urange(
                  0, 99
              ) < read_percent) begin
            read_valid[spu] <= 1'b1;
            read_addr[spu]  <= window.read_addr[spu_order[spu][spu_position[spu]]];
          end else begin
            read_valid[spu] <= 1'b0;
          end
        end
      end
    end
  end

  always @(negedge clk) begin
    if (rst_n && malformed_row) malformed_seen++;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > MaxCycles) begin
      $display("FAIL tb_sbuf: watchdog at cycle %0d", cycle);
      $fatal(1);
    end
  end

  // Idle must stay low from a load's acceptance until every SPU has acknowledged it
  always @(negedge clk) begin
    if (rst_n && !core_all_clear && sbuf_idle) begin
      foreach (windows[index]) begin
        if (windows[index].acks < NumSpus)
          fail($sformatf("idle while window %0d is loading or live", index));
      end
      if (load_valid && !load_ready) fail("idle with a load refused");
    end
  end

  task automatic reset_models();
    windows.delete();
    loads_to_issue.delete();
    expected_dir.delete();
    expected_packets.delete();
    dma_jobs.delete();
    dma_beat = 0;
    published_count = 0;
    expected_malformed = 0;
    malformed_seen = 0;
    load_valid = 1'b0;
    for (int spu = 0; spu < NumSpus; spu++) begin
      spu_state[spu] = SpuWait;
      spu_window[spu] = 0;
      spu_position[spu] = 0;
      spu_pending[spu].delete();
      spu_wait[spu]   = 0;
      item_take[spu]  = 1'b0;
      item_ack[spu]   = 1'b0;
      read_valid[spu] = 1'b0;
    end
  endtask

  // Regions for a layer, then the windows to load from them
  task automatic plan_phase(logic [31:0] region_base, int unsigned region_count,
                            int unsigned window_count, int unsigned max_rows,
                            logic long_windows = 1'b0);
    regions.delete();
    for (int index = 0; index < int'(region_count); index++) begin
      regions.push_back(build_region(region_base + 32'(index) * RegionSpacing));
    end
    for (int index = 0; index < int'(window_count); index++) begin
      sbuf_load_t request;
      int unsigned rows_limit;
      region_c region;
      region = regions[urange(0, region_count-1)];
      rows_limit = MaxWindowPositions / width;
      if (rows_limit > MaxWindowRows) rows_limit = MaxWindowRows;
      if (rows_limit > max_rows) rows_limit = max_rows;
      if (rows_limit > height) rows_limit = height;
      if (rows_limit == 0) rows_limit = 1;
      request = '0;
      request.ctx_slot = ctx_slot_t'($urandom);
      request.ib = BlockWidth'($urandom);
      request.last_ib = 1'($urandom);
      request.release_ib = 1'($urandom);
      request.release_all = 1'($urandom);
      request.region = region.addr;
      request.window_rows =
          WindowRowWidth'(urange(long_windows ? (rows_limit * 3 + 3) / 4 : 1, rows_limit));
      request.window_row_first = CoordWidth'(urange(0, height - request.window_rows));
      loads_to_issue.push_back(model_window(region, request));
    end
  endtask

  task automatic wait_phase(string phase);
    longint unsigned start;
    start = cycle;
    while (!(loads_to_issue.size() == 0 && !load_valid && windows.size() == published_count &&
             spus_done())) begin
      @(posedge clk);
      if (cycle - start > PhaseCycles) begin
        $display("FAIL tb_sbuf: phase %s stuck (%0d of %0d windows published)", phase,
                 published_count, windows.size());
        $fatal(1);
      end
    end
    repeat (20) @(posedge clk);
    if (!sbuf_idle) fail($sformatf("%s: not idle after every window was acknowledged", phase));
    if (expected_dir.size() != 0 || expected_packets.size() != 0)
      fail($sformatf(
           "%s: %0d directory and %0d packet requests never came",
           phase,
           expected_dir.size(),
           expected_packets.size()
           ));
    if (malformed_seen != expected_malformed)
      fail($sformatf(
           "%s: %0d malformed pulses, expected %0d", phase, malformed_seen, expected_malformed));
    $display("tb_sbuf: %s loaded %0d windows, %0d malformed rows", phase, windows.size(),
             expected_malformed);
  endtask

  function automatic logic spus_done();
    for (int spu = 0; spu < NumSpus; spu++) begin
      if (spu_window[spu] != windows.size() || spu_state[spu] != SpuWait) return 1'b0;
    end
    return 1'b1;
  endfunction

  task automatic clear_block();
    @(negedge clk);
    dma_stopped  = 1'b1;
    spus_enabled = 1'b0;
    repeat (5) @(negedge clk);
    reset_models();
    core_all_clear = 1'b1;
    @(negedge clk);
    core_all_clear = 1'b0;
    malformed_seen = 0;
    predicted_base = 0;
    dma_stopped = 1'b0;
    spus_enabled = 1'b1;
  endtask

  initial begin
    int unsigned seed;
    if (!$value$plusargs("verilator+seed+%d", seed)) seed = 1;
    void'($urandom(seed));
    rst_n = 1'b0;
    dma_stopped = 1'b0;
    spus_enabled = 1'b1;
    dma_ready_percent = 60;
    dma_gap_percent = 20;
    dma_max_latency = 120;
    malformed_percent = 8;
    header_bad_percent = 6;
    gap_percent = 15;
    shuffle_percent = 3;
    dense_rows = 1'b0;
    empty_percent = 0;
    read_percent = 70;
    bank_sorted_reads = 1'b0;
    for (int spu = 0; spu < NumSpus; spu++) spu_slowness[spu] = 2 + spu * 12;
    load = '0;
    predicted_base = 0;
    reset_models();
    set_layer(32, 32, 4);
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);

    // Narrow rows, windows of many rows
    set_layer(urange(40, 128), urange(8, 40), urange(3, 8));
    plan_phase(32'h1000_0000, 4, 60, MaxWindowRows);
    wait_phase("narrow");

    // Wide rows and dense packets, so windows fill most of the ring
    @(negedge clk);
    reset_models();
    malformed_percent  = 3;
    header_bad_percent = 3;
    for (int spu = 0; spu < NumSpus; spu++) spu_slowness[spu] = 10 + spu * 20;
    dense_rows = 1'b1;
    set_layer(urange(32, 128), urange(100, 128), 8);
    plan_phase(32'h2000_0000, 3, 14, MaxWindowRows, 1'b1);
    wait_phase("wide");
    dense_rows = 1'b0;
    empty_percent = 0;

    // Many small windows, slow readers, so the item queue fills up
    @(negedge clk);
    reset_models();
    malformed_percent = 15;
    header_bad_percent = 30;
    // Empty one-beat rows with bad counts often end a window, so the last header result
    // arrives just as the row table is due
    empty_percent = 60;
    for (int spu = 0; spu < NumSpus; spu++) spu_slowness[spu] = 20 + spu * 30;
    set_layer(urange(8, 60), urange(4, 64), urange(3, 8));
    plan_phase(32'h3000_0000, 5, 70, 3);
    wait_phase("small");
    empty_percent = 0;

    // Readers that never pause, so loader writes queue up behind SPU reads
    @(negedge clk);
    reset_models();
    read_percent = 100;
    bank_sorted_reads = 1'b1;
    dma_ready_percent = 100;
    dma_gap_percent = 0;
    dma_max_latency = 3;
    for (int spu = 0; spu < NumSpus; spu++) spu_slowness[spu] = 0;
    set_layer(urange(8, 60), urange(4, 32), urange(3, 8));
    plan_phase(32'h3800_0000, 4, 120, 8);
    wait_phase("busy readers");
    read_percent = 70;
    bank_sorted_reads = 1'b0;
    dma_ready_percent = 60;
    dma_gap_percent = 20;
    dma_max_latency = 120;

    // Clear in the middle of traffic, then load again from a clean state
    @(negedge clk);
    reset_models();
    malformed_percent  = 8;
    header_bad_percent = 6;
    for (int spu = 0; spu < NumSpus; spu++) spu_slowness[spu] = 2 + spu * 12;
    set_layer(urange(40, 128), urange(8, 64), urange(3, 8));
    plan_phase(32'h4000_0000, 4, 40, MaxWindowRows);
    repeat (urange(500, 3000)) @(posedge clk);
    clear_block();
    dma_ready_percent = 100;
    dma_gap_percent   = 0;
    dma_max_latency   = 4;
    plan_phase(32'h5000_0000, 4, 40, MaxWindowRows);
    wait_phase("after clear");

    // The corner-case counts come from the S-Buffer's bound checker
    cover_ring_full = u_dut.u_sbuf_chk.cover_ring_full;
    cover_items_full = u_dut.u_sbuf_chk.cover_items_full;
    cover_forced_write = u_dut.u_sbuf_chk.cover_forced_write;
    cover_dir_overlap = u_dut.u_sbuf_chk.cover_dir_overlap;
    $display("tb_sbuf: cycles waiting for ring space %0d, with the item queue full %0d",
             cover_ring_full, cover_items_full);
    $display("tb_sbuf: forced bank writes %0d, directory fetches beside two loading windows %0d",
             cover_forced_write, cover_dir_overlap);
    if (cover_ring_full == 0 || cover_items_full == 0 || cover_forced_write == 0 ||
        cover_dir_overlap == 0)
      fail("a coverage point was never reached");

    if (errors == 0) begin
      $display("PASS tb_sbuf: seed %0d, %0d cycles", seed, cycle);
      $finish;
    end else begin
      $display("FAIL tb_sbuf: %0d errors", errors);
      $fatal(1);
    end
  end

endmodule
