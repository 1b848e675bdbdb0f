// Neuron unit testbench: random contexts against a reference LIF, membranes and class counts
`timescale 1ns / 1ps

module tb_neuron;
  import esn_pkg::*;
  import esn_write_sink_pkg::*;

  localparam int unsigned GroupIndex = 2;
  localparam int unsigned Seed = 32'h5EED_0001;
  localparam int unsigned WatchdogCycles = 2_000_000;
  localparam int unsigned NumRuns = 40;
  // A membrane run covers at most the writer's 32 queued entries of two beats
  localparam int unsigned MaxMembraneBeats = 64;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic clear = 1'b0;
  always #1 clk = !clk;

  layer_cfg_t cfg;

  logic commit_valid;
  logic commit_ready;
  logic commit_row_valid;
  logic commit_ctx_first;
  logic commit_ctx_last;
  commit_row_t commit_row;
  ctx_job_t commit_ctx;

  logic encoder_valid;
  logic encoder_ready;
  logic encoder_row_valid;
  logic encoder_ctx_first;
  logic encoder_ctx_last;
  spike_row_t encoder_spike;
  logic [TimestepWidth-1:0] encoder_timestep;
  logic [BlockWidth-1:0] encoder_ob;
  logic [CoordWidth-1:0] encoder_row_first;
  logic [TileRowWidth:0] encoder_rows;

  logic [1:0] req_valid;
  logic [1:0] req_ready;
  dma_req_t [1:0] req;
  logic [1:0] data_valid;
  logic [1:0] data_ready;
  dma_wdata_t [1:0] data;
  logic idle;

  esn_neuron dut (
      .clk_i                           (clk),
      .rst_ni                          (rst_n),
      .group_index_i                   (GroupIndexWidth'(GroupIndex)),
      .core_all_clear_i                (clear),
      .seq_all_cfg_i                   (cfg),
      .commit_neuron_valid_i           (commit_valid),
      .neuron_commit_ready_o           (commit_ready),
      .commit_neuron_row_valid_i       (commit_row_valid),
      .commit_neuron_ctx_first_i       (commit_ctx_first),
      .commit_neuron_ctx_last_i        (commit_ctx_last),
      .commit_neuron_row_i             (commit_row),
      .commit_neuron_ctx_i             (commit_ctx),
      .neuron_encoder_valid_o          (encoder_valid),
      .encoder_neuron_ready_i          (encoder_ready),
      .neuron_encoder_row_valid_o      (encoder_row_valid),
      .neuron_encoder_ctx_first_o      (encoder_ctx_first),
      .neuron_encoder_ctx_last_o       (encoder_ctx_last),
      .neuron_encoder_spike_o          (encoder_spike),
      .neuron_encoder_timestep_o       (encoder_timestep),
      .neuron_encoder_ob_o             (encoder_ob),
      .neuron_encoder_row_first_o      (encoder_row_first),
      .neuron_encoder_rows_o           (encoder_rows),
      .neuron_dma_membrane_req_valid_o (req_valid[0]),
      .dma_neuron_membrane_req_ready_i (req_ready[0]),
      .neuron_dma_membrane_req_o       (req[0]),
      .neuron_dma_membrane_data_valid_o(data_valid[0]),
      .dma_neuron_membrane_data_ready_i(data_ready[0]),
      .neuron_dma_membrane_data_o      (data[0]),
      .neuron_dma_count_req_valid_o    (req_valid[1]),
      .dma_neuron_count_req_ready_i    (req_ready[1]),
      .neuron_dma_count_req_o          (req[1]),
      .neuron_dma_count_data_valid_o   (data_valid[1]),
      .dma_neuron_count_data_ready_i   (data_ready[1]),
      .neuron_dma_count_data_o         (data[1]),
      .neuron_idle_o                   (idle)
  );

  esn_bind u_bind ();

  int errors = 0;
  longint cycle = 0;
  int unsigned ready_percent;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) begin
      $display("FAIL tb_neuron: watchdog after %0d cycles", cycle);
      $fatal(1);
    end
  end

  task automatic fail(string message);
    errors++;
    if (errors < 20) $display("ERROR %0t: %s", $time, message);
  endtask

  // Reference LIF, from the neuron update rule
  function automatic int clamp16(longint value);
    if (value > 32767) return 32767;
    if (value < -32768) return -32768;
    return int'(value);
  endfunction

  int membrane[MaxTileEntries][NumLanes];

  typedef struct {
    logic row_valid;
    logic ctx_first;
    logic ctx_last;
    spike_row_t spike;
    logic [TimestepWidth-1:0] timestep;
    logic [BlockWidth-1:0] ob;
    logic [CoordWidth-1:0] row_first;
    logic [TileRowWidth:0] rows;
  } expect_spike_t;

  expect_spike_t expected_spikes[$];
  logic [7:0] expected_bytes[int unsigned];
  logic [7:0] memory[int unsigned];
  longint unsigned pass_counts[NumLanes];

  // Random commit beats: tiles of random size, every timestep of each tile
  typedef struct {
    commit_row_t row;
    logic row_valid;
    logic first;
    logic last;
    ctx_job_t ctx;
  } beat_entry_t;

  beat_entry_t beats[$];
  int unsigned gap_percent;

  task automatic build_run(int run, output int passes);
    int unsigned timesteps;
    int unsigned ordinal_base;
    int unsigned tiles;
    passes = $urandom_range(2, 1);
    timesteps = (run % 3 == 0) ? $urandom_range(32, 20) : $urandom_range(6, 1);
    ordinal_base = $urandom_range(1000, 0);
    for (int pass = 0; pass < passes; pass++) begin
      foreach (pass_counts[lane]) pass_counts[lane] = 0;
      tiles = $urandom_range(4, 1);
      for (int tile = 0; tile < tiles; tile++) begin
        int unsigned entries;
        lane_mask_t lanes[MaxTileEntries];
        int unsigned kind;
        kind = $urandom_range(9, 0);
        if (kind < 3) entries = 1;
        else if (kind == 3) entries = 0;
        else if (kind == 4) entries = $urandom_range(256, 200);
        else entries = $urandom_range(40, 2);
        for (int entry = 0; entry < int'(entries); entry++) begin
          lanes[entry] = 16'($urandom());
          if ($urandom_range(3, 0) == 0) lanes[entry] = '1;
          if ($urandom_range(7, 0) == 0) lanes[entry] = 16'(1) << $urandom_range(15, 0);
        end
        for (int t = 0; t < int'(timesteps); t++) begin
          ctx_job_t ctx;
          ctx = '0;
          ctx.pass = 3'(pass);
          ctx.tile_row_first = 7'(tile * 3);
          ctx.tile_rows = 6'($urandom_range(32, 1));
          ctx.timestep = 6'(t);
          ctx.first_timestep = (t == 0);
          ctx.last_timestep = (t == int'(timesteps) - 1);
          ctx.last_tile = (tile == int'(tiles) - 1);
          ctx.group_exists = '1;
          ctx.group_entries[GroupIndex] = 9'(entries);
          ctx.group_ordinal_base[GroupIndex] = 15'(ordinal_base);
          ctx.tile_slot = 1'(tile);
          ctx.window_rows = 7'($urandom());
          if (entries == 0) begin
            beat_entry_t beat;
            beat.row = '0;
            beat.row.ordinal = 8'($urandom());
            beat.row_valid = 1'b0;
            beat.first = 1'b1;
            beat.last = 1'b1;
            beat.ctx = ctx;
            beats.push_back(beat);
            expected_spikes.push_back('{1'b0, 1'b1, 1'b1, '0, ctx.timestep,
                                      {ctx.pass, 2'(GroupIndex)}, ctx.tile_row_first, ctx.tile_rows
                                      });
          end
          for (int entry = 0; entry < int'(entries); entry++) begin
            beat_entry_t beat;
            spike_row_t  spike;
            beat.row.ordinal = 8'(entry);
            beat.row.row = 5'(entry / 16);
            beat.row.col = 7'(entry % 16);
            beat.row.lanes = lanes[entry];
            spike = '{row: beat.row.row, col: beat.row.col, spikes: '0};
            for (int lane = 0; lane < NumLanes; lane++) begin
              int current;
              unique case ($urandom_range(
                  5, 0
              ))
                0: current = $urandom_range(40000, 0) - 20000;
                1: current = int'($urandom_range(8388607, 0)) - int'($urandom_range(8388608, 0));
                2: current = ($urandom_range(1, 0) == 1) ? 8388607 : -8388608;
                default: current = $urandom_range(int'(cfg.threshold) * 2 + 100, 0) - 100;
              endcase
              beat.row.current[lane] = lanes[entry][lane] ? 24'(current) : 24'($urandom());
              if (lanes[entry][lane]) begin
                int   v0;
                int   scaled;
                int   v;
                logic fire;
                v0 = (t == 0) ? 0 : membrane[entry][lane];
                scaled = (v0 * int'(cfg.leak)) >>> 8;
                v = clamp16(longint'(scaled) + longint'(clamp16(longint'(current))));
                fire = (v >= int'(cfg.threshold));
                if (fire) v = cfg.reset_subtract ? v - int'(cfg.threshold) : 0;
                membrane[entry][lane] = v;
                spike.spikes[lane] = fire;
                if (fire) pass_counts[lane]++;
              end
            end
            beat.row_valid = 1'b1;
            beat.first = (entry == 0);
            beat.last = (entry == int'(entries) - 1);
            beat.ctx = ctx;
            beats.push_back(beat);
            expected_spikes.push_back('{1'b1, beat.first, beat.last, spike, ctx.timestep,
                                      {ctx.pass, 2'(GroupIndex)}, ctx.tile_row_first, ctx.tile_rows
                                      });
            if (ctx.last_timestep && cfg.write_membranes) begin
              int unsigned address;
              address = cfg.membrane_base + (4 * pass + GroupIndex) * cfg.membrane_ob_stride +
                  32 * (ordinal_base + entry);
              for (int lane = 0; lane < NumLanes; lane++) begin
                logic [15:0] value;
                value = lanes[entry][lane] ? 16'(membrane[entry][lane]) : 16'h0;
                expected_bytes[address+2*lane] = value[7:0];
                expected_bytes[address+2*lane+1] = value[15:8];
              end
            end
          end
        end
        ordinal_base += entries;
      end
      if (cfg.classifier) begin
        int unsigned address;
        address = cfg.count_base + 64 * (4 * pass + GroupIndex);
        for (int lane = 0; lane < NumLanes; lane++) begin
          for (int byte_index = 0; byte_index < 4; byte_index++) begin
            expected_bytes[address+4*lane+byte_index] = 8'(pass_counts[lane] >> (8 * byte_index));
          end
        end
      end
    end
  endtask

  // Commit side driver
  initial begin
    commit_valid = 1'b0;
    commit_row_valid = 1'b0;
    commit_ctx_first = 1'b0;
    commit_ctx_last = 1'b0;
    commit_row = '0;
    commit_ctx = '0;
  end

  task automatic drive_beats();
    while (beats.size() != 0) begin
      beat_entry_t beat;
      beat = beats.pop_front();
      if ($urandom_range(99, 0) < gap_percent) begin
        commit_valid <= 1'b0;
        repeat ($urandom_range(3, 1)) @(posedge clk);
      end
      commit_valid <= 1'b1;
      commit_row_valid <= beat.row_valid;
      commit_ctx_first <= beat.first;
      commit_ctx_last <= beat.last;
      commit_row <= beat.row;
      commit_ctx <= beat.ctx;
      do @(posedge clk); while (!commit_ready);
    end
    commit_valid <= 1'b0;
  endtask

  // Spike row monitor
  always @(posedge clk) begin
    if (rst_n) encoder_ready <= ($urandom_range(99, 0) < ready_percent);
    if (rst_n && encoder_valid && encoder_ready) begin
      if (expected_spikes.size() == 0) begin
        fail("spike row without an expected row");
      end else begin
        expect_spike_t expected;
        expected = expected_spikes.pop_front();
        if (encoder_row_valid !== expected.row_valid || encoder_ctx_first !== expected.ctx_first ||
            encoder_ctx_last !== expected.ctx_last || encoder_timestep !== expected.timestep ||
            encoder_ob !== expected.ob || encoder_row_first !== expected.row_first ||
            encoder_rows !== expected.rows ||
            (expected.row_valid && encoder_spike !== expected.spike)) begin
          fail($sformatf(
               "spike row: got valid %0b first %0b last %0b t %0d ob %0d row %0d col %0d spikes %h, expected valid %0b first %0b last %0b t %0d ob %0d row %0d col %0d spikes %h",
               encoder_row_valid,
               encoder_ctx_first,
               encoder_ctx_last,
               encoder_timestep,
               encoder_ob,
               encoder_spike.row,
               encoder_spike.col,
               encoder_spike.spikes,
               expected.row_valid,
               expected.ctx_first,
               expected.ctx_last,
               expected.timestep,
               expected.ob,
               expected.spike.row,
               expected.spike.col,
               expected.spike.spikes
               ));
        end
      end
    end
  end

  // Write client models with random backpressure
  for (genvar client = 0; client < 2; client++) begin : g_client
    esn_write_sink sink = new();

    always @(posedge clk) begin
      if (rst_n) begin
        req_ready[client]  <= ($urandom_range(99, 0) < ready_percent);
        data_ready[client] <= ($urandom_range(99, 0) < ready_percent);
      end
      if (rst_n && req_valid[client] && req_ready[client]) begin
        if (req[client].beats == 0 ||
            req[client].beats > (client == 0 ? MaxMembraneBeats : MaxBurstBeats)) begin
          fail($sformatf("client %0d request of %0d beats", client, req[client].beats));
        end
        if (client == 0 && req[client].beats[0]) fail("odd membrane request");
        if (client == 1 && req[client].beats != 4) fail("count request is not four beats");
        sink.take_request(req[client]);
      end
      if (rst_n && data_valid[client] && data_ready[client]) begin
        string problem;
        problem = sink.take_beat(data[client], memory);
        if (problem != "") fail($sformatf("client %0d %s", client, problem));
      end
      if (clear) sink.clear();
    end
  end

  task automatic check_memory(int run);
    int mismatches;
    mismatches = 0;
    foreach (expected_bytes[address]) begin
      if (!memory.exists(address)) begin
        mismatches++;
        if (mismatches < 5) fail($sformatf("run %0d: byte %h not written", run, address));
      end else if (memory[address] !== expected_bytes[address]) begin
        mismatches++;
        if (mismatches < 5) begin
          fail($sformatf(
               "run %0d: byte %h is %h, expected %h",
               run,
               address,
               memory[address],
               expected_bytes[address]
               ));
        end
      end
    end
    foreach (memory[address]) begin
      if (!expected_bytes.exists(address)) begin
        mismatches++;
        if (mismatches < 5) fail($sformatf("run %0d: unexpected write at %h", run, address));
      end
    end
    if (mismatches != 0) errors++;
    memory.delete();
    expected_bytes.delete();
  endtask

  int unsigned seed;

  initial begin
    int passes;
    int membrane_rows;
    // SEED moves the stimulus as well as the initial state, and seed 1 keeps the original stimulus
    if (!$value$plusargs("verilator+seed+%d", seed)) seed = 1;
    void'($urandom(Seed + seed - 1));
    ready_percent = 100;
    cfg = '0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);
    for (int run = 0; run < NumRuns; run++) begin
      cfg = '0;
      cfg.leak = (run == 0) ? 8'd0 : (run == 1) ? 8'd255 : 8'($urandom());
      cfg.threshold = (run == 2) ? 16'd1 : (run == 3) ? 16'd32767 : 16'($urandom_range(3000, 1));
      cfg.reset_subtract = run[0];
      cfg.write_membranes = (run % 4 != 3);
      cfg.classifier = (run % 3 != 2);
      cfg.membrane_base = 32'h1000_0000 + 32'(run) * 32'h0100_0000;
      cfg.membrane_ob_stride = 32'h0010_0000;
      cfg.count_base = 32'h0800_0000 + 32'(run) * 32'h1000;
      ready_percent = (run % 4 == 0) ? 100 : $urandom_range(90, 20);
      gap_percent = (run % 2 == 0) ? 0 : $urandom_range(50, 0);
      build_run(run, passes);
      membrane_rows = beats.size();
      // One run is cut short by a clear, and the next run must not notice
      if (run == 5) begin
        while (beats.size() > membrane_rows / 2) void'(beats.pop_back());
        drive_beats();
        repeat (6) @(posedge clk);
        clear <= 1'b1;
        @(posedge clk);
        clear <= 1'b0;
        @(posedge clk);
        if (!idle) fail("neuron unit not idle after a clear");
        expected_spikes.delete();
        expected_bytes.delete();
        memory.delete();
        $display("run %0d: cleared after %0d beats", run, membrane_rows / 2);
        continue;
      end
      drive_beats();
      while (!(idle && expected_spikes.size() == 0)) @(posedge clk);
      repeat (5) @(posedge clk);
      check_memory(run);
      $display(
          "run %0d: %0d beats, leak %0d, threshold %0d, subtract %0b, membranes %0b, counts %0b",
          run, membrane_rows, cfg.leak, cfg.threshold, cfg.reset_subtract, cfg.write_membranes,
          cfg.classifier);
    end
    if (errors == 0) begin
      $display("PASS tb_neuron: %0d runs, seed %0d, %0d cycles", NumRuns, seed, cycle);
      $finish;
    end else begin
      $display("FAIL tb_neuron: %0d errors", errors);
      $fatal(1);
    end
  end

endmodule
