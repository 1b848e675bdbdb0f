// Functional cover points of a layer chain, printed as COVER lines at the end of a simulation
module esn_core_cover
  import esn_pkg::*;
(
    input logic                                  clk_i,
    input logic                                  rst_ni,
    // Sequencer
    input logic                  [          3:0] seq_state_i,
    input layer_cfg_t                            cfg_i,
    input logic                                  layer_start_i,
    input logic                                  layer_end_i,
    input logic                                  flush_start_i,
    input err_code_e                             flush_code_i,
    input logic                                  desc_fail_i,
    input err_code_e                             desc_code_i,
    input logic                                  abort_i,
    // DMA error pulses of the current layer and of a held next-layer read, the layer end
    // condition without its stop term, and the last class word
    input logic                                  dma_error_i,
    input logic                                  held_error_i,
    input logic                                  layer_end_due_i,
    input logic                                  class_done_i,
    // Tile mask loads
    input logic                                  mbuf_load_fire_i,
    input mbuf_load_t                            mbuf_load_i,
    // Row headers taken by the S-Buffer loader
    input logic                                  header_valid_i,
    input logic                                  header_fail_i,
    input logic                  [         11:0] header_sum_i,
    // Launched events and the context they belong to, per SPU
    input logic [NumSpus-1:0][1:0] spu_events_i,
    input ctx_slot_t [NumSpus-1:0] spu_ctx_i,
    // Scheduler slots
    input logic                  [NumContexts-1:0] ctx_valid_i,
    input logic [NumContexts-1:0][NumSpus-1:0] spu_done_i,
    input ctx_slot_t                             alloc_slot_i,
    input logic                                  alloc_fire_i,
    // AXI channels
    input logic                                  arvalid_i,
    input logic                                  arready_i,
    input logic                                  rvalid_i,
    input logic                                  rready_i,
    input logic                                  awvalid_i,
    input logic                                  awready_i,
    input logic                                  wvalid_i,
    input logic                                  wready_i,
    input logic                                  bvalid_i,
    input logic                                  bready_i
);

  localparam int unsigned NumStates = 13;
  localparam int unsigned NumCodes = 8;
  localparam int unsigned NumTimestepBins = 7;
  localparam int unsigned NumSparsityBins = 8;
  localparam int unsigned NumChannelBins = 5;

  localparam int unsigned StateCheckDone = 5;
  localparam int unsigned StateReport = 10;
  localparam int unsigned StateClass = 11;

  string state_name[NumStates] = '{
      "Idle",
      "DescReq",
      "DescData",
      "CheckRange",
      "CheckShape",
      "CheckDone",
      "Run",
      "Flush",
      "Clear",
      "Settle",
      "Report",
      "Class",
      "Ready"
  };
  string code_name[NumCodes] = '{
      "None",
      "DescRange",
      "DescShape",
      "DescAlign",
      "MaskTable",
      "AxiRead",
      "AxiWrite",
      "Aborted"
  };
  string timestep_bin_name[NumTimestepBins] = '{"1", "2", "3_4", "5_8", "9_16", "17_31", "32"};
  real sparsity_bin_low[NumSparsityBins] = '{0.0, 0.45, 0.6, 0.8, 0.85, 0.93, 0.95, 0.985};
  string sparsity_bin_name[NumSparsityBins] = '{
      "below_45", "45_60", "60_80", "80_85", "85_93", "93_95", "95_98.5", "98.5_up"
  };
  string channel_bin_name[NumChannelBins] = '{"1", "16", "17", "512", "other"};

  // Counters, never reset, so that a reset in mid-test keeps what was seen before it
  longint unsigned shape_in_count[4][2][2][6];
  longint unsigned shape_out_count[4][2][2][6];
  longint unsigned timestep_count[NumTimestepBins];
  longint unsigned cin_count[NumChannelBins];
  longint unsigned cout_count[NumChannelBins];
  longint unsigned error_count[NumCodes][NumStates];
  longint unsigned abort_count[NumStates];
  longint unsigned reset_count[NumStates];
  longint unsigned sparsity_count[NumSparsityBins];
  longint unsigned axi_stall_count[5];
  longint unsigned empty_stream_count;
  longint unsigned pruned_block_count;
  longint unsigned stride2_right_count;
  longint unsigned stride2_bottom_count;
  longint unsigned empty_ctx_ahead_count;
  longint unsigned ctx_ahead_count;
  longint unsigned dma_error_at_end_count;
  longint unsigned held_error_at_end_count;

  initial begin
    shape_in_count = '{default: 0};
    shape_out_count = '{default: 0};
    timestep_count = '{default: 0};
    cin_count = '{default: 0};
    cout_count = '{default: 0};
    error_count = '{default: 0};
    abort_count = '{default: 0};
    reset_count = '{default: 0};
    sparsity_count = '{default: 0};
    axi_stall_count = '{default: 0};
    empty_stream_count = 0;
    pruned_block_count = 0;
    stride2_right_count = 0;
    stride2_bottom_count = 0;
    empty_ctx_ahead_count = 0;
    ctx_ahead_count = 0;
    dma_error_at_end_count = 0;
    held_error_at_end_count = 0;
  end

  function automatic int kernel_index(logic [KernelWidth-1:0] kernel);
    return int'(kernel) >> 1;
  endfunction

  function automatic int code_index(logic [CodeWidthWidth-1:0] width);
    return (width < 3) ? 0 : (width > 8) ? 5 : int'(width) - 3;
  endfunction

  function automatic int channel_bin(logic [ChannelWidth-1:0] channels);
    case (int'(channels))
      1: return 0;
      16: return 1;
      17: return 2;
      512: return 3;
      default: return 4;
    endcase
  endfunction

  function automatic int timestep_bin(logic [TimestepWidth-1:0] timesteps);
    int t = int'(timesteps);
    if (t <= 1) return 0;
    if (t == 2) return 1;
    if (t <= 4) return 2;
    if (t <= 8) return 3;
    if (t <= 16) return 4;
    if (t <= 31) return 5;
    return 6;
  endfunction

  // Layer shape at its start
  always @(posedge clk_i) begin
    if (rst_ni && layer_start_i) begin
      int k;
      int s;
      int p;
      int right;
      int bottom;
      k = kernel_index(cfg_i.kernel);
      s = int'(cfg_i.stride2);
      p = int'(cfg_i.pad != '0);
      shape_in_count[k][s][p][code_index(cfg_i.in_code_width)]++;
      shape_out_count[k][s][p][code_index(cfg_i.out_code_width)]++;
      timestep_count[timestep_bin(cfg_i.timesteps)]++;
      cin_count[channel_bin(cfg_i.in_channels)]++;
      cout_count[channel_bin(cfg_i.out_channels)]++;
      // The last output column and row read input past the map, which is padding
      right = 2 * (int'(cfg_i.out_width) - 1) - int'(cfg_i.pad) + int'(cfg_i.kernel) - 1;
      bottom = 2 * (int'(cfg_i.out_height) - 1) - int'(cfg_i.pad) + int'(cfg_i.kernel) - 1;
      if (cfg_i.stride2 && cfg_i.pad != '0 && right >= int'(cfg_i.in_width)) begin
        stride2_right_count++;
      end
      if (cfg_i.stride2 && cfg_i.pad != '0 && bottom >= int'(cfg_i.in_height)) begin
        stride2_bottom_count++;
      end
    end
  end

  // Errors by the state they land in, ABORT writes by state
  always @(posedge clk_i) begin
    if (rst_ni) begin
      if (flush_start_i) begin
        error_count[int'(flush_code_i)][int'(seq_state_i)]++;
      end else if (int'(seq_state_i) == StateCheckDone && desc_fail_i) begin
        error_count[int'(desc_code_i)][StateCheckDone]++;
      end
      if (abort_i) begin
        abort_count[int'(seq_state_i)]++;
      end
    end
  end

  // A DMA error response taken in a cycle in which the sequencer reports the end of a layer or
  // of a chain, or would report it but for that error, and a held next-layer read error taken
  // as the current layer ends
  always @(posedge clk_i) begin
    if (rst_ni && dma_error_i && (layer_end_due_i
        || (int'(seq_state_i) == StateClass && class_done_i) || int'(seq_state_i) == StateReport)) begin
      dma_error_at_end_count++;
    end
    if (rst_ni && held_error_i && layer_end_due_i) begin
      held_error_at_end_count++;
    end
  end

  // The state is read before the reset takes it back to idle. Only a reset of a block that has
  // run counts, so the reset at time zero, over random state, does not.
  logic has_run;

  initial has_run = 1'b0;

  always @(posedge clk_i) begin
    if (rst_ni) has_run = 1'b1;
  end

  always @(negedge rst_ni) begin
    if (has_run && int'(seq_state_i) < NumStates) begin
      reset_count[int'(seq_state_i)]++;
    end
  end

  // Input density of a layer from the codeword counts of the row headers it loads. A count
  // includes EXT codewords, so the density is an upper bound and the sparsity a lower one.
  longint unsigned layer_codewords;
  longint unsigned layer_headers;
  logic layer_open;

  initial begin
    layer_codewords = 0;
    layer_headers = 0;
    layer_open = 1'b0;
  end

  // The loader checks a header's length one stage after its sum
  logic [11:0] header_sum_q;

  always @(posedge clk_i) begin
    header_sum_q <= header_sum_i;
  end

  always @(posedge clk_i) begin
    if (!rst_ni || layer_start_i) begin
      layer_codewords = 0;
      layer_headers = 0;
      layer_open = rst_ni;
    end else begin
      if (header_valid_i && !header_fail_i) begin
        layer_codewords += longint'(header_sum_q);
        layer_headers++;
      end
      if (flush_start_i) begin
        layer_open = 1'b0;
      end
      if (layer_end_i && layer_open) begin
        real positions;
        real sparsity;
        positions = real'(layer_headers) * real'(cfg_i.in_width) * real'(cfg_i.in_channels)
            / real'(cfg_i.in_blocks);
        if (layer_codewords == 0) begin
          empty_stream_count++;
        end
        if (positions > 0.0) begin
          int bin;
          sparsity = 1.0 - real'(layer_codewords) / positions;
          bin = 0;
          for (int b = 1; b < NumSparsityBins; b++) begin
            if (sparsity >= sparsity_bin_low[b]) bin = b;
          end
          sparsity_count[bin]++;
        end
        layer_open = 1'b0;
      end
    end
  end

  // An output block of a tile without a single mask entry
  always @(posedge clk_i) begin
    if (rst_ni && mbuf_load_fire_i) begin
      for (int g = 0; g < NumGroups; g++) begin
        if (mbuf_load_i.group_exists[g] && mbuf_load_i.group_entries[g] == '0) begin
          pruned_block_count++;
        end
      end
    end
  end

  // An SPU that finishes a context while another SPU still runs an older one, and the same for a
  // context without a single launched event. Age counts from the next slot to be handed out,
  // because slots go out in order.
  logic [NumContexts-1:0] ctx_events;
  logic [NumContexts-1:0][NumSpus-1:0] done_seen;

  initial begin
    ctx_events = '0;
    done_seen = '0;
  end

  function automatic int slot_age(int slot, ctx_slot_t next_slot);
    return (slot - int'(next_slot) + NumContexts) % NumContexts;
  endfunction

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      ctx_events = '0;
    end else begin
      for (int spu = 0; spu < NumSpus; spu++) begin
        if (spu_events_i[spu] != '0) begin
          ctx_events[spu_ctx_i[spu]] = 1'b1;
        end
      end
      for (int s = 0; s < NumContexts; s++) begin
        for (int spu = 0; spu < NumSpus; spu++) begin
          if (ctx_valid_i[s] && spu_done_i[s][spu] && !done_seen[s][spu]) begin
            logic older_running;
            older_running = 1'b0;
            for (int other = 0; other < NumContexts; other++) begin
              if (other != s && ctx_valid_i[other] && spu_done_i[other] != '1
                  && slot_age(other, alloc_slot_i) < slot_age(s, alloc_slot_i)) begin
                older_running = 1'b1;
              end
            end
            if (older_running) begin
              ctx_ahead_count++;
              if (!ctx_events[s]) empty_ctx_ahead_count++;
            end
          end
        end
      end
      if (alloc_fire_i) begin
        ctx_events[alloc_slot_i] = 1'b0;
      end
    end
    done_seen = spu_done_i;
  end

  // Stalls on each AXI channel
  always @(posedge clk_i) begin
    if (rst_ni) begin
      if (arvalid_i && !arready_i) axi_stall_count[0]++;
      if (rvalid_i && !rready_i) axi_stall_count[1]++;
      if (awvalid_i && !awready_i) axi_stall_count[2]++;
      if (wvalid_i && !wready_i) axi_stall_count[3]++;
      if (bvalid_i && !bready_i) axi_stall_count[4]++;
    end
  end

  final begin
    string channel_name[5] = '{"ar", "r", "aw", "w", "b"};
    for (int k = 0; k < 4; k++) begin
      for (int s = 0; s < 2; s++) begin
        for (int p = 0; p < 2; p++) begin
          for (int w = 0; w < 6; w++) begin
            $display("COVER shape_in.k%0d.s%0d.p%0d.wi%0d %0d", 2 * k + 1, s + 1, p, w + 3,
                     shape_in_count[k][s][p][w]);
            $display("COVER shape_out.k%0d.s%0d.p%0d.wo%0d %0d", 2 * k + 1, s + 1, p, w + 3,
                     shape_out_count[k][s][p][w]);
          end
        end
      end
    end
    for (int b = 0; b < NumTimestepBins; b++) begin
      $display("COVER timesteps.%s %0d", timestep_bin_name[b], timestep_count[b]);
    end
    for (int b = 0; b < NumChannelBins; b++) begin
      $display("COVER cin.%s %0d", channel_bin_name[b], cin_count[b]);
      $display("COVER cout.%s %0d", channel_bin_name[b], cout_count[b]);
    end
    for (int c = 1; c < NumCodes; c++) begin
      for (int s = 0; s < NumStates; s++) begin
        $display("COVER error.%s.%s %0d", code_name[c], state_name[s], error_count[c][s]);
      end
    end
    for (int s = 0; s < NumStates; s++) begin
      $display("COVER abort.%s %0d", state_name[s], abort_count[s]);
      $display("COVER reset.%s %0d", state_name[s], reset_count[s]);
    end
    for (int b = 0; b < NumSparsityBins; b++) begin
      $display("COVER sparsity.%s %0d", sparsity_bin_name[b], sparsity_count[b]);
    end
    for (int c = 0; c < 5; c++) begin
      $display("COVER axi_stall.%s %0d", channel_name[c], axi_stall_count[c]);
    end
    $display("COVER corner.empty_stream %0d", empty_stream_count);
    $display("COVER corner.pruned_block %0d", pruned_block_count);
    $display("COVER corner.stride2_pad_right %0d", stride2_right_count);
    $display("COVER corner.stride2_pad_bottom %0d", stride2_bottom_count);
    $display("COVER corner.ctx_ahead %0d", ctx_ahead_count);
    $display("COVER corner.empty_ctx_ahead %0d", empty_ctx_ahead_count);
    $display("COVER corner.dma_error_at_end %0d", dma_error_at_end_count);
    $display("COVER corner.held_error_at_end %0d", held_error_at_end_count);
  end

endmodule
