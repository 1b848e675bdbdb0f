// Gap encoder testbench: random spike rows, packets and directories decoded back and compared
`timescale 1ns / 1ps

module tb_encoder;
  import esn_pkg::*;
  import esn_write_sink_pkg::*;

  localparam int unsigned GroupIndex = 2;
  localparam int unsigned Seed = 32'h5EED_0002;
  localparam int unsigned WatchdogCycles = 4_000_000;
  localparam int unsigned NumLayers = 72;
  localparam int unsigned NumChannels = 16;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic clear = 1'b0;
  always #1 clk = !clk;

  layer_cfg_t cfg;

  logic beat_valid;
  logic beat_ready;
  logic beat_row_valid;
  logic beat_ctx_first;
  logic beat_ctx_last;
  spike_row_t beat_spike;
  logic [TimestepWidth-1:0] beat_timestep;
  logic [BlockWidth-1:0] beat_ob;
  logic [CoordWidth-1:0] beat_row_first;
  logic [TileRowWidth:0] beat_rows;

  logic req_valid;
  logic req_ready;
  dma_req_t req;
  logic data_valid;
  logic data_ready;
  dma_wdata_t data;
  logic idle;

  esn_gap_encoder dut (
      .clk_i                     (clk),
      .rst_ni                    (rst_n),
      .core_all_clear_i          (clear),
      .seq_all_cfg_i             (cfg),
      .neuron_encoder_valid_i    (beat_valid),
      .encoder_neuron_ready_o    (beat_ready),
      .neuron_encoder_row_valid_i(beat_row_valid),
      .neuron_encoder_ctx_first_i(beat_ctx_first),
      .neuron_encoder_ctx_last_i (beat_ctx_last),
      .neuron_encoder_spike_i    (beat_spike),
      .neuron_encoder_timestep_i (beat_timestep),
      .neuron_encoder_ob_i       (beat_ob),
      .neuron_encoder_row_first_i(beat_row_first),
      .neuron_encoder_rows_i     (beat_rows),
      .encoder_dma_req_valid_o   (req_valid),
      .dma_encoder_req_ready_i   (req_ready),
      .encoder_dma_req_o         (req),
      .encoder_dma_data_valid_o  (data_valid),
      .dma_encoder_data_ready_i  (data_ready),
      .encoder_dma_data_o        (data),
      .encoder_idle_o            (idle)
  );

  esn_bind u_bind ();

  int errors = 0;
  longint cycle = 0;
  int unsigned ready_percent;
  int unsigned gap_percent;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) begin
      $display("FAIL tb_encoder: watchdog after %0d cycles", cycle);
      $fatal(1);
    end
  end

  task automatic fail(string message);
    errors++;
    if (errors < 20) $display("ERROR %0t: %s", $time, message);
  endtask

  typedef logic [NumChannels-1:0][MaxMapSize-1:0] row_bits_t;

  // Reference encoder, from the row packet format
  function automatic void encode_row(input row_bits_t bits, input int width, input int code_width,
                                     output logic [7:0] packet[$]);
    int counts[NumChannels];
    bit stream[$];
    int ext_code;
    ext_code = (1 << code_width) - 1;
    for (int channel = 0; channel < NumChannels; channel++) begin
      int position;
      position = 0;
      counts[channel] = 0;
      for (int col = 0; col < width; col++) begin
        if (bits[channel][col]) begin
          int gap;
          gap = col - position;
          while (gap >= ext_code) begin
            for (int b = 0; b < code_width; b++) stream.push_back(1'b1);
            counts[channel]++;
            gap -= ext_code;
          end
          for (int b = 0; b < code_width; b++) stream.push_back(bit'((gap >> b) & 1));
          counts[channel]++;
          position = col + 1;
        end
      end
    end
    packet.delete();
    for (int channel = 0; channel < NumChannels; channel++) packet.push_back(8'(counts[channel]));
    while (stream.size() % BeatWidth != 0) stream.push_back(1'b0);
    for (int index = 0; index < stream.size(); index += 8) begin
      logic [7:0] value;
      for (int b = 0; b < 8; b++) value[b] = stream[index+b];
      packet.push_back(value);
    end
  endfunction

  // Layer under test
  int width;
  int height;
  int code_width;
  int timesteps;
  int passes;
  row_bits_t expected_rows[int];
  logic [7:0] memory[int unsigned];

  typedef struct {
    logic row_valid;
    logic first;
    logic last;
    spike_row_t spike;
    logic [TimestepWidth-1:0] timestep;
    logic [BlockWidth-1:0] ob;
    logic [CoordWidth-1:0] row_first;
    logic [TileRowWidth:0] rows;
  } beat_entry_t;

  beat_entry_t beats[$];

  function automatic int row_key(int t, int pass, int row);
    return (t * 8 + pass) * 256 + row;
  endfunction

  function automatic int unsigned region_base(int t, int pass);
    return cfg.out_base + t * cfg.out_t_stride + (4 * pass + GroupIndex) * cfg.out_ob_stride;
  endfunction

  task automatic build_layer(int layer);
    int unsigned density;
    int unsigned retain;
    logic last_column_only;
    int widths[14] = '{1, 2, 5, 8, 16, 31, 32, 33, 48, 64, 65, 100, 127, 128};
    int densities[7] = '{0, 1, 5, 10, 30, 60, 100};
    width = (layer < 14) ? widths[layer] : widths[$urandom_range(13, 0)];
    code_width = 3 + layer % 6;
    height = (layer % 5 == 0) ? $urandom_range(70, 33) : $urandom_range(24, 1);
    if (width == 128 && height > 20) height = 20;
    timesteps = $urandom_range(3, 1);
    passes = $urandom_range(2, 1);
    density = (layer < 7) ? densities[layer] : densities[$urandom_range(6, 0)];
    retain = (layer % 7 == 3) ? 0 : (layer % 4 == 1) ? 100 : $urandom_range(100, 10);
    // Directed corners: full 129-beat packets, long EXT runs, one-column rows
    if (layer >= 60 && layer < 66) begin
      int corner_width[6] = '{128, 128, 128, 128, 1, 128};
      int corner_code[6] = '{8, 3, 3, 4, 3, 5};
      int corner_density[6] = '{100, 100, 1, 50, 100, 2};
      width = corner_width[layer-60];
      code_width = corner_code[layer-60];
      density = corner_density[layer-60];
      height = (width == 1) ? 128 : $urandom_range(9, 3);
      retain = 100;
    end
    // Target layer for the throughput check
    if (layer == 66) begin
      timesteps = 4;
      width = 32;
      height = 32;
      code_width = 4;
      density = 10;
      retain = 50;
    end
    // Every other row keeps only its last column, so that a lone spike there is a gap of 127,
    // which takes EXT codewords at every width from 3 to 7 (the only gap that does at 7)
    last_column_only = (layer >= 67);
    if (last_column_only) begin
      width = 128;
      code_width = layer - 64;
      height = $urandom_range(8, 4);
      density = 60;
      retain = 50;
    end
    cfg = '0;
    cfg.out_width = 8'(width);
    cfg.out_height = 8'(height);
    cfg.out_code_width = 4'(code_width);
    cfg.out_base = 32'h1000_0000 + 32'(layer) * 32'h0080_0000;
    cfg.out_t_stride = 32'h0002_0000;
    cfg.out_ob_stride = 32'h0008_0000;
    expected_rows.delete();
    for (int pass = 0; pass < passes; pass++) begin
      int row_first;
      row_first = 0;
      while (row_first < height) begin
        int rows;
        logic [MaxMapSize-1:0] retained[MaxTileRows];
        int entries;
        rows = ($urandom_range(3, 0) == 0) ? 32 : $urandom_range(12, 1);
        if (row_first + rows > height) rows = height - row_first;
        entries = 0;
        for (int row = 0; row < rows; row++) begin
          retained[row] = '0;
          for (int col = 0; col < width; col++) begin
            retained[row][col] = ($urandom_range(99, 0) < retain);
            if (last_column_only && row % 2 == 0) retained[row][col] = (col == width - 1);
            entries += int'(retained[row][col]);
          end
        end
        for (int t = 0; t < timesteps; t++) begin
          int emitted;
          emitted = 0;
          for (int row = 0; row < rows; row++) begin
            row_bits_t bits;
            bits = '0;
            for (int col = 0; col < width; col++) begin
              if (retained[row][col]) begin
                beat_entry_t beat;
                lane_mask_t  spikes;
                for (int lane = 0; lane < NumLanes; lane++) begin
                  spikes[lane] = ($urandom_range(99, 0) < density);
                  bits[lane][col] = spikes[lane];
                end
                beat.row_valid = 1'b1;
                beat.first = (emitted == 0);
                beat.last = (emitted == entries - 1);
                beat.spike = '{row: 5'(row), col: 7'(col), spikes: spikes};
                beat.timestep = 6'(t);
                beat.ob = 5'(4 * pass + GroupIndex);
                beat.row_first = 7'(row_first);
                beat.rows = 6'(rows);
                beats.push_back(beat);
                emitted++;
              end
            end
            expected_rows[row_key(t, pass, row_first+row)] = bits;
          end
          if (entries == 0) begin
            beat_entry_t beat;
            beat.row_valid = 1'b0;
            beat.first = 1'b1;
            beat.last = 1'b1;
            beat.spike = '{row: 5'($urandom()), col: 7'($urandom()), spikes: 16'($urandom())};
            beat.timestep = 6'(t);
            beat.ob = 5'(4 * pass + GroupIndex);
            beat.row_first = 7'(row_first);
            beat.rows = 6'(rows);
            beats.push_back(beat);
          end
        end
        row_first += rows;
      end
    end
    $display("layer %0d: W %0d H %0d w %0d T %0d passes %0d density %0d%% retain %0d%%, %0d beats",
             layer, width, height, code_width, timesteps, passes, density, retain, beats.size());
  endtask

  // Spike row driver
  initial begin
    beat_valid = 1'b0;
    beat_row_valid = 1'b0;
    beat_ctx_first = 1'b0;
    beat_ctx_last = 1'b0;
    beat_spike = '0;
    beat_timestep = '0;
    beat_ob = '0;
    beat_row_first = '0;
    beat_rows = '0;
  end

  task automatic drive_beats();
    while (beats.size() != 0) begin
      beat_entry_t beat;
      beat = beats.pop_front();
      if ($urandom_range(99, 0) < gap_percent) begin
        beat_valid <= 1'b0;
        repeat ($urandom_range(4, 1)) @(posedge clk);
      end
      beat_valid <= 1'b1;
      beat_row_valid <= beat.row_valid;
      beat_ctx_first <= beat.first;
      beat_ctx_last <= beat.last;
      beat_spike <= beat.spike;
      beat_timestep <= beat.timestep;
      beat_ob <= beat.ob;
      beat_row_first <= beat.row_first;
      beat_rows <= beat.rows;
      do @(posedge clk); while (!beat_ready);
    end
    beat_valid <= 1'b0;
  endtask

  // Write client model with random backpressure
  esn_write_sink sink = new();

  always @(posedge clk) begin
    if (rst_n) begin
      req_ready  <= ($urandom_range(99, 0) < ready_percent);
      data_ready <= ($urandom_range(99, 0) < ready_percent);
    end
    if (rst_n && req_valid && req_ready) begin
      if (req.beats == 0) fail("request of zero beats");
      if (req.addr[3:0] != 0) fail("unaligned request");
      sink.take_request(req);
    end
    if (rst_n && data_valid && data_ready) begin
      string problem;
      problem = sink.take_beat(data, memory);
      if (problem != "") fail(problem);
    end
    if (clear) sink.clear();
  end

  function automatic logic [7:0] read_byte(int unsigned address);
    if (!memory.exists(address)) return 8'hxx;
    return memory[address];
  endfunction

  // Decode every region back and compare with the reference rows and packets
  task automatic check_layer(int layer);
    int directory_beats;
    int checked;
    int packet_beats;
    int unsigned covered[int unsigned];
    directory_beats = (height + 3) / 4;
    checked = 0;
    packet_beats = 0;
    for (int pass = 0; pass < passes; pass++) begin
      for (int t = 0; t < timesteps; t++) begin
        int unsigned region;
        int offset;
        region = region_base(t, pass);
        offset = directory_beats;
        // Entries past the last row in the last directory beat must be written as zero
        for (int index = 4 * directory_beats - 1; index >= height; index--) begin
          for (int b = 0; b < 4; b++) begin
            if (!memory.exists(region + 4 * index + b) || read_byte(region + 4 * index + b) != 8'h00)
              fail($sformatf("layer %0d t %0d pass %0d: directory padding entry %0d not zero",
                             layer, t, pass, index));
            covered[region+4*index+b] = 1;
          end
        end
        for (int row = 0; row < height; row++) begin
          logic [31:0] entry;
          int length;
          logic [7:0] expected_packet[$];
          row_bits_t decoded;
          int bit_position;
          for (int b = 0; b < 4; b++) begin
            entry[8*b+:8] = read_byte(region + 4 * row + b);
            covered[region+4*row+b] = 1;
          end
          encode_row(expected_rows[row_key(t, pass, row)], width, code_width, expected_packet);
          length = expected_packet.size() / 16;
          packet_beats += length;
          if ($isunknown(entry) || entry[23:0] != 24'(offset) || entry[31:24] != 8'(length)) begin
            fail($sformatf(
                 "layer %0d t %0d pass %0d row %0d: directory %h, expected offset %0d length %0d",
                 layer,
                 t,
                 pass,
                 row,
                 entry,
                 offset,
                 length
                 ));
            continue;
          end
          for (int index = 0; index < expected_packet.size(); index++) begin
            int unsigned address;
            address = region + 16 * offset + index;
            covered[address] = 1;
            if (read_byte(address) !== expected_packet[index]) begin
              fail($sformatf(
                   "layer %0d t %0d pass %0d row %0d: packet byte %0d is %h, expected %h",
                   layer,
                   t,
                   pass,
                   row,
                   index,
                   read_byte(
                       address
                   ),
                   expected_packet[index]
                   ));
              break;
            end
          end
          // Decode the written packet on its own
          decoded = '0;
          bit_position = 0;
          for (int channel = 0; channel < NumChannels; channel++) begin
            int count;
            int position;
            count = read_byte(region + 16 * offset + channel);
            position = 0;
            for (int codeword = 0; codeword < count; codeword++) begin
              int value;
              value = 0;
              for (int b = 0; b < code_width; b++) begin
                int unsigned address;
                address = region + 16 * (offset + 1) + (bit_position + b) / 8;
                value |= int'(read_byte(address) [(bit_position+b)%8]) << b;
              end
              bit_position += code_width;
              if (value == (1 << code_width) - 1) begin
                position += value;
                ext_codewords[code_width]++;
              end else begin
                if (position + value < width) decoded[channel][position+value] = 1'b1;
                else fail($sformatf("layer %0d row %0d: decoded spike beyond the row", layer, row));
                position += value + 1;
              end
            end
          end
          if (decoded !== expected_rows[row_key(t, pass, row)]) begin
            fail($sformatf(
                 "layer %0d t %0d pass %0d row %0d: decoded spikes differ", layer, t, pass, row));
          end
          offset += length;
          checked++;
        end
      end
    end
    foreach (memory[address]) begin
      if (!covered.exists(address)) begin
        fail($sformatf("layer %0d: write outside the directory and packets at %h", layer, address));
        break;
      end
    end
    $display("layer %0d: %0d rows, %0d packet beats checked", layer, checked, packet_beats);
    memory.delete();
  endtask

  int unsigned seed;
  int unsigned ext_codewords[MaxCodeWidth+1];

  initial begin
    longint start;
    // SEED moves the stimulus as well as the initial state, and seed 1 keeps the original stimulus
    if (!$value$plusargs("verilator+seed+%d", seed)) seed = 1;
    void'($urandom(Seed + seed - 1));
    ready_percent = 100;
    gap_percent = 0;
    cfg = '0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);
    for (int layer = 0; layer < NumLayers; layer++) begin
      int unsigned input_beats;
      build_layer(layer);
      input_beats = beats.size();
      ready_percent = (layer % 3 == 0) ? 100 : $urandom_range(95, 15);
      gap_percent = (layer % 2 == 0) ? 0 : $urandom_range(60, 0);
      start = cycle;
      // One layer is cut short by a clear, and the next layer must not notice
      if (layer == 9) begin
        while (beats.size() > input_beats / 2) void'(beats.pop_back());
        drive_beats();
        repeat (12) @(posedge clk);
        clear <= 1'b1;
        @(posedge clk);
        clear <= 1'b0;
        @(posedge clk);
        if (!idle) fail("encoder not idle after a clear");
        memory.delete();
        $display("layer %0d: cleared after %0d entries", layer, input_beats / 2);
        continue;
      end
      drive_beats();
      if (layer == 66) begin
        $display("target layer: %0d entries taken in %0d cycles", input_beats, cycle - start);
        if (10 * (cycle - start) > 12 * input_beats)
          fail("encoder does not keep up with the commit");
      end
      while (!(idle && sink.pending.size() == 0)) @(posedge clk);
      repeat (5) @(posedge clk);
      check_layer(layer);
    end
    // Every codeword width below 8 must have written EXT codewords, since each has its own EXT
    // count, and a 128-column row has no gap of 255 for width 8
    for (int code = 3; code < MaxCodeWidth; code++) begin
      $display("tb_encoder: %0d EXT codewords of width %0d", ext_codewords[code], code);
      if (ext_codewords[code] == 0)
        fail($sformatf("no EXT codeword of width %0d was written", code));
    end
    if (errors == 0) begin
      $display("PASS tb_encoder: %0d layers, seed %0d, %0d cycles", NumLayers, seed, cycle);
      $finish;
    end else begin
      $display("FAIL tb_encoder: %0d errors", errors);
      $fatal(1);
    end
  end

endmodule
