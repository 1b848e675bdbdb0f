// LIF update of committed rows, with the membrane store and the final membrane and class count
// writes. A row takes four stages (read, leak multiply, charge, fire), and we hold it at the input
// while its ordinal is still being updated by the previous timestep, because forwarding does not
// close at speed. Rows enter only when every output FIFO has room, so the pipeline never stalls.
module esn_neuron
  import esn_pkg::*;
(
    input  logic                              clk_i,
    input  logic                              rst_ni,
    input  logic        [GroupIndexWidth-1:0] group_index_i,
    input  logic                              core_all_clear_i,
    input  layer_cfg_t                        seq_all_cfg_i,
    // Committed rows
    input  logic                              commit_neuron_valid_i,
    output logic                              neuron_commit_ready_o,
    input  logic                              commit_neuron_row_valid_i,
    input  logic                              commit_neuron_ctx_first_i,
    input  logic                              commit_neuron_ctx_last_i,
    input  commit_row_t                       commit_neuron_row_i,
    input  ctx_job_t                          commit_neuron_ctx_i,
    // Spike rows for the encoder
    output logic                              neuron_encoder_valid_o,
    input  logic                              encoder_neuron_ready_i,
    output logic                              neuron_encoder_row_valid_o,
    output logic                              neuron_encoder_ctx_first_o,
    output logic                              neuron_encoder_ctx_last_o,
    output spike_row_t                        neuron_encoder_spike_o,
    output logic        [  TimestepWidth-1:0] neuron_encoder_timestep_o,
    output logic        [     BlockWidth-1:0] neuron_encoder_ob_o,
    output logic        [     CoordWidth-1:0] neuron_encoder_row_first_o,
    output logic        [     TileRowWidth:0] neuron_encoder_rows_o,
    // Final membranes
    output logic                              neuron_dma_membrane_req_valid_o,
    input  logic                              dma_neuron_membrane_req_ready_i,
    output dma_req_t                          neuron_dma_membrane_req_o,
    output logic                              neuron_dma_membrane_data_valid_o,
    input  logic                              dma_neuron_membrane_data_ready_i,
    output dma_wdata_t                        neuron_dma_membrane_data_o,
    // Class counts
    output logic                              neuron_dma_count_req_valid_o,
    input  logic                              dma_neuron_count_req_ready_i,
    output dma_req_t                          neuron_dma_count_req_o,
    output logic                              neuron_dma_count_data_valid_o,
    input  logic                              dma_neuron_count_data_ready_i,
    output dma_wdata_t                        neuron_dma_count_data_o,
    output logic                              neuron_idle_o
);

  localparam int unsigned MembraneBits = NumLanes * MembraneWidth;
  localparam int unsigned MembraneBeats = MembraneBits / BeatWidth;
  localparam int unsigned CountWidth = 32;
  localparam int unsigned CountBeats = NumLanes * CountWidth / BeatWidth;
  localparam int unsigned Stages = 4;
  localparam int unsigned SpikeDepth = 8;
  localparam int unsigned MembraneDepth = 32;
  localparam int unsigned MembraneMinRun = MaxBurstBeats / MembraneBeats;
  localparam int unsigned SpikePtrWidth = $clog2(SpikeDepth);
  localparam int unsigned MembranePtrWidth = $clog2(MembraneDepth);
  localparam int unsigned CountFieldWidth = 4;
  localparam int unsigned MembraneSlices = 8;

  typedef logic signed [MembraneWidth:0] wide_membrane_t;

  // Control that travels with a row
  typedef struct packed {
    logic row_valid;
    logic ctx_first;
    logic ctx_last;
    logic first_timestep;
    logic write_membrane;
    logic pass_end;
    commit_row_t row;
    logic [TimestepWidth-1:0] timestep;
    logic [BlockWidth-1:0] ob;
    logic [CoordWidth-1:0] row_first;
    logic [TileRowWidth:0] rows;
    logic [GlobalOrdinalWidth-1:0] ordinal_base;
  } tag_t;

  typedef struct packed {
    logic row_valid;
    logic ctx_first;
    logic ctx_last;
    spike_row_t spike;
    logic [TimestepWidth-1:0] timestep;
    logic [BlockWidth-1:0] ob;
    logic [CoordWidth-1:0] row_first;
    logic [TileRowWidth:0] rows;
  } spike_entry_t;

  typedef enum logic [1:0] {
    WriteIdle,
    WriteRequest,
    WriteData
  } write_state_e;

  localparam membrane_t MembraneMax = {1'b0, {(MembraneWidth - 1) {1'b1}}};
  localparam membrane_t MembraneMin = {1'b1, {(MembraneWidth - 1) {1'b0}}};

  function automatic membrane_t sat16(logic signed [PsumWidth-1:0] value);
    membrane_t result;
    if (value > PsumWidth'(MembraneMax)) begin
      result = MembraneMax;
    end else if (value < PsumWidth'(MembraneMin)) begin
      result = MembraneMin;
    end else begin
      result = value[MembraneWidth-1:0];
    end
    return result;
  endfunction

  function automatic membrane_t sat_add16(membrane_t a, membrane_t b);
    wide_membrane_t sum;
    membrane_t result;
    sum = {a[MembraneWidth-1], a} + {b[MembraneWidth-1], b};
    if (sum[MembraneWidth] != sum[MembraneWidth-1]) begin
      result = sum[MembraneWidth] ? MembraneMin : MembraneMax;
    end else begin
      result = sum[MembraneWidth-1:0];
    end
    return result;
  endfunction

  // Stage registers, index 0 is the read stage and Stages-1 the fire stage
  logic [Stages-1:0] stage_valid_q;
  tag_t [Stages-1:0] stage_tag_q;

  logic accept;
  logic hazard;
  logic read_membrane;
  tag_t accept_tag;
  logic [NumLanes-1:0][MembraneWidth-1:0] membrane_rdata;

  membrane_t [NumLanes-1:0] read_current_q;
  membrane_t [NumLanes-1:0] scale_current_q;
  membrane_t [NumLanes-1:0] scale_leaked_q;
  membrane_t [NumLanes-1:0] charge_value_q;
  membrane_t [NumLanes-1:0] fire_value_q;
  lane_mask_t fire_spikes_q;

  addr_t scale_block_addr_q;
  addr_t scale_ordinal_offset_q;
  addr_t charge_addr_q;
  addr_t fire_addr_q;

  logic [SpikePtrWidth:0] spike_count;
  logic [MembranePtrWidth:0] membrane_count_q;
  logic [3:0] inflight_rows;
  logic [3:0] inflight_membranes;
  logic inflight_pass_end;

  tag_t fire_tag;
  logic fire_valid;

  assign fire_valid = stage_valid_q[Stages-1];
  assign fire_tag   = stage_tag_q[Stages-1];

  // Admission
  always_comb begin
    accept_tag.row_valid = commit_neuron_row_valid_i;
    accept_tag.ctx_first = commit_neuron_ctx_first_i;
    accept_tag.ctx_last = commit_neuron_ctx_last_i;
    accept_tag.first_timestep = commit_neuron_ctx_i.first_timestep;
    accept_tag.write_membrane = commit_neuron_row_valid_i && seq_all_cfg_i.write_membranes &&
        commit_neuron_ctx_i.last_timestep;
    accept_tag.pass_end = commit_neuron_ctx_last_i && commit_neuron_ctx_i.last_tile &&
        commit_neuron_ctx_i.last_timestep;
    accept_tag.row = commit_neuron_row_i;
    accept_tag.timestep = commit_neuron_ctx_i.timestep;
    accept_tag.ob = {commit_neuron_ctx_i.pass, group_index_i};
    accept_tag.row_first = commit_neuron_ctx_i.tile_row_first;
    accept_tag.rows = commit_neuron_ctx_i.tile_rows;
    accept_tag.ordinal_base = commit_neuron_ctx_i.group_ordinal_base[group_index_i];
  end

  always_comb begin
    inflight_rows = '0;
    inflight_membranes = '0;
    inflight_pass_end = 1'b0;
    hazard = 1'b0;
    for (int stage = 0; stage < Stages; stage++) begin
      inflight_rows += 4'(stage_valid_q[stage]);
      inflight_membranes += 4'(stage_valid_q[stage] && stage_tag_q[stage].write_membrane);
      inflight_pass_end |= stage_valid_q[stage] && stage_tag_q[stage].pass_end;
      if (stage_valid_q[stage] && stage_tag_q[stage].row_valid &&
          stage_tag_q[stage].row.ordinal == commit_neuron_row_i.ordinal) begin
        hazard = 1'b1;
      end
    end
  end

  logic count_busy;
  assign read_membrane = commit_neuron_row_valid_i && !commit_neuron_ctx_i.first_timestep;

  always_comb begin
    accept = commit_neuron_valid_i;
    if (read_membrane && hazard) begin
      accept = 1'b0;
    end
    if (32'(spike_count) + 32'(inflight_rows) >= SpikeDepth) begin
      accept = 1'b0;
    end
    if (accept_tag.write_membrane &&
        32'(membrane_count_q) + 32'(inflight_membranes) >= MembraneDepth) begin
      accept = 1'b0;
    end
    if (accept_tag.pass_end && (count_busy || inflight_pass_end)) begin
      accept = 1'b0;
    end
  end

  assign neuron_commit_ready_o = accept;

  // Write enables of the fire stage
  // The membrane store and the final membrane queue take their write enables from flops of
  // their own, loaded from stage 2. The fire stage's valid would otherwise fan out to every
  // write mask bit of both RAMs and the queue's pointers. The queue's push is further copied,
  // one flop per RAM slice, for the queue pointers and for the count here, because nothing
  // buffers a net before placement. The copies are marked keep so that synthesis does not merge
  // them again.
  lane_mask_t                      fire_write_lanes_q;
  logic       [MembraneSlices+1:0] fire_membrane_push_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fire_write_lanes_q <= '0;
    end else if (core_all_clear_i) begin
      fire_write_lanes_q <= '0;
    end else begin
      fire_write_lanes_q <= (stage_valid_q[2] && stage_tag_q[2].row_valid) ?
          stage_tag_q[2].row.lanes : '0;
    end
  end

  for (genvar copy = 0; copy < MembraneSlices + 2; copy++) begin : gen_push_copy
    (* keep *) logic push_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        push_q <= 1'b0;
      end else if (core_all_clear_i) begin
        push_q <= 1'b0;
      end else begin
        push_q <= stage_valid_q[2] && stage_tag_q[2].write_membrane;
      end
    end

    assign fire_membrane_push_q[copy] = push_q;
  end

  // Membrane store
  esn_ram_1r1w #(
      .Depth (MaxTileEntries),
      .Width (MembraneBits),
      .Slices(NumLanes)
  ) u_membranes (
      .clk_i  (clk_i),
      .re_i   ((accept && read_membrane) ? commit_neuron_row_i.lanes : '0),
      .raddr_i(commit_neuron_row_i.ordinal),
      .rdata_o(membrane_rdata),
      .we_i   (fire_write_lanes_q),
      .waddr_i(fire_tag.row.ordinal),
      .wdata_i(fire_value_q)
  );

  // Stage control
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_valid_q <= '0;
    end else if (core_all_clear_i) begin
      stage_valid_q <= '0;
    end else begin
      stage_valid_q <= {stage_valid_q[Stages-2:0], accept};
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept) begin
      stage_tag_q[0] <= accept_tag;
    end
    for (int stage = 1; stage < Stages; stage++) begin
      if (stage_valid_q[stage-1]) begin
        stage_tag_q[stage] <= stage_tag_q[stage-1];
      end
    end
  end

  // Read stage: saturate the current while the membrane is read
  always_ff @(posedge clk_i) begin
    if (accept) begin
      for (int lane = 0; lane < NumLanes; lane++) begin
        read_current_q[lane] <= sat16(commit_neuron_row_i.current[lane]);
      end
    end
  end

  // Output block address, stepped by four blocks at the start of every pass after the first.
  // The layer configuration changes only between layers while the unit is idle, and the first
  // row of a layer comes many cycles later, so the group's first block is taken while idle. The
  // group's offset and the membrane base are taken into flops and added in the next idle cycle,
  // because the group index is a port and the layer settings arrive late from the sequencer.
  addr_t group_offset_q;
  addr_t membrane_base_q;
  addr_t group_base_q;
  addr_t block_addr_q;
  addr_t block_addr;
  logic  pass_start_q;

  always_ff @(posedge clk_i) begin
    if (neuron_idle_o) begin
      group_offset_q <=
          (group_index_i[0] ? seq_all_cfg_i.membrane_ob_stride : '0) +
          (group_index_i[1] ? {seq_all_cfg_i.membrane_ob_stride[AddrWidth-2:0], 1'b0} : '0);
      membrane_base_q <= seq_all_cfg_i.membrane_base;
      group_base_q <= membrane_base_q + group_offset_q;
    end
  end

  always_comb begin
    block_addr = block_addr_q;
    if (pass_start_q) begin
      block_addr = (stage_tag_q[0].ob[BlockWidth-1:2] == '0) ? group_base_q :
          block_addr_q + {seq_all_cfg_i.membrane_ob_stride[AddrWidth-3:0], 2'b0};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pass_start_q <= 1'b1;
      block_addr_q <= '0;
    end else if (core_all_clear_i) begin
      pass_start_q <= 1'b1;
      block_addr_q <= '0;
    end else if (stage_valid_q[0]) begin
      pass_start_q <= stage_tag_q[0].pass_end;
      block_addr_q <= block_addr;
    end
  end

  // Leak multiply
  // The leak is taken while idle, like the group's first block, so the multiply starts at a flop.
  logic [7:0] leak_q;

  always_ff @(posedge clk_i) begin
    if (neuron_idle_o) begin
      leak_q <= seq_all_cfg_i.leak;
    end
  end

  always_ff @(posedge clk_i) begin
    if (stage_valid_q[0]) begin
      for (int lane = 0; lane < NumLanes; lane++) begin
        logic signed [MembraneWidth+7:0] product;
        membrane_t old_value;
        old_value = stage_tag_q[0].first_timestep ? '0 : membrane_rdata[lane];
        product   = old_value * $signed({1'b0, leak_q});
        scale_leaked_q[lane] <= product[MembraneWidth+7:8];
      end
      scale_current_q <= read_current_q;
      scale_block_addr_q <= block_addr;
      scale_ordinal_offset_q <= addr_t'({
        (GlobalOrdinalWidth + 1)'(stage_tag_q[0].ordinal_base) +
            (GlobalOrdinalWidth + 1)'(stage_tag_q[0].row.ordinal),
        5'b0
      });
    end
  end

  // Charge
  always_ff @(posedge clk_i) begin
    if (stage_valid_q[1]) begin
      for (int lane = 0; lane < NumLanes; lane++) begin
        charge_value_q[lane] <= sat_add16(scale_leaked_q[lane], scale_current_q[lane]);
      end
      charge_addr_q <= scale_block_addr_q + scale_ordinal_offset_q;
    end
  end

  // Fire and reset
  always_ff @(posedge clk_i) begin
    if (stage_valid_q[2]) begin
      for (int lane = 0; lane < NumLanes; lane++) begin
        wide_membrane_t above;
        logic spike;
        above = wide_membrane_t'(charge_value_q[lane]) -
            wide_membrane_t'($signed(seq_all_cfg_i.threshold));
        spike = stage_tag_q[2].row_valid && stage_tag_q[2].row.lanes[lane] && !above[MembraneWidth];
        fire_spikes_q[lane] <= spike;
        if (!stage_tag_q[2].row.lanes[lane]) begin
          fire_value_q[lane] <= '0;
        end else if (spike) begin
          fire_value_q[lane] <= seq_all_cfg_i.reset_subtract ? above[MembraneWidth-1:0] : '0;
        end else begin
          fire_value_q[lane] <= charge_value_q[lane];
        end
      end
      fire_addr_q <= charge_addr_q;
    end
  end

  // Spike rows to the encoder
  spike_entry_t spike_head;
  spike_entry_t spike_push_entry;
  logic spike_pop;

  always_comb begin
    spike_push_entry.row_valid = fire_tag.row_valid;
    spike_push_entry.ctx_first = fire_tag.ctx_first;
    spike_push_entry.ctx_last = fire_tag.ctx_last;
    spike_push_entry.spike.row = fire_tag.row.row;
    spike_push_entry.spike.col = fire_tag.row.col;
    spike_push_entry.spike.spikes = fire_spikes_q;
    spike_push_entry.timestep = fire_tag.timestep;
    spike_push_entry.ob = fire_tag.ob;
    spike_push_entry.row_first = fire_tag.row_first;
    spike_push_entry.rows = fire_tag.rows;
  end

  assign spike_pop = neuron_encoder_valid_o && encoder_neuron_ready_i;

  esn_fifo #(
      .entry_t(spike_entry_t),
      .Depth  (SpikeDepth)
  ) u_spikes (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (core_all_clear_i),
      .push_i     (fire_valid),
      .push_data_i(spike_push_entry),
      .pop_i      (spike_pop),
      .valid_o    (neuron_encoder_valid_o),
      .head_o     (spike_head),
      .full_o     (),
      .count_o    (spike_count)
  );

  assign neuron_encoder_row_valid_o = spike_head.row_valid;
  assign neuron_encoder_ctx_first_o = spike_head.ctx_first;
  assign neuron_encoder_ctx_last_o = spike_head.ctx_last;
  assign neuron_encoder_spike_o = spike_head.spike;
  assign neuron_encoder_timestep_o = spike_head.timestep;
  assign neuron_encoder_ob_o = spike_head.ob;
  assign neuron_encoder_row_first_o = spike_head.row_first;
  assign neuron_encoder_rows_o = spike_head.rows;

  // Final membranes, consecutive ordinals coalesced
  logic membrane_push;
  logic membrane_pop;
  logic membrane_writer_idle;

  assign membrane_push = fire_membrane_push_q[MembraneSlices+1];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      membrane_count_q <= '0;
    end else if (core_all_clear_i) begin
      membrane_count_q <= '0;
    end else begin
      membrane_count_q <= membrane_count_q + (MembranePtrWidth + 1)'(membrane_push) -
          (MembranePtrWidth + 1)'(membrane_pop);
    end
  end

  esn_membrane_writer #(
      .Depth (MembraneDepth),
      .MinRun(MembraneMinRun),
      .Slices(MembraneSlices)
  ) u_membrane_writer (
      .clk_i                  (clk_i),
      .rst_ni                 (rst_ni),
      .core_all_clear_i       (core_all_clear_i),
      .neuron_writer_push_i   (fire_membrane_push_q[MembraneSlices:0]),
      .neuron_writer_addr_i   (fire_addr_q),
      .neuron_writer_run_end_i(fire_tag.ctx_last),
      .neuron_writer_data_i   (fire_value_q),
      .neuron_writer_count_i  (membrane_count_q),
      .writer_neuron_pop_o    (membrane_pop),
      .writer_neuron_idle_o   (membrane_writer_idle),
      .writer_dma_req_valid_o (neuron_dma_membrane_req_valid_o),
      .dma_writer_req_ready_i (dma_neuron_membrane_req_ready_i),
      .writer_dma_req_o       (neuron_dma_membrane_req_o),
      .writer_dma_data_valid_o(neuron_dma_membrane_data_valid_o),
      .dma_writer_data_ready_i(dma_neuron_membrane_data_ready_i),
      .writer_dma_data_o      (neuron_dma_membrane_data_o)
  );

  // Class counts per lane over the pass
  logic [NumLanes-1:0][CountWidth-1:0] count_q;
  logic [NumLanes-1:0][CountWidth-1:0] count_next;
  logic [NumLanes-1:0][CountWidth-1:0] count_snapshot_q;
  addr_t count_addr_q;
  write_state_e count_state_q;
  logic [CountFieldWidth-1:0] count_beat_q;
  logic pass_end;

  assign pass_end   = fire_valid && fire_tag.pass_end;
  assign count_busy = (count_state_q != WriteIdle);

  always_comb begin
    for (int lane = 0; lane < NumLanes; lane++) begin
      count_next[lane] = count_q[lane];
      if (fire_valid && fire_spikes_q[lane] && count_q[lane] != '1) begin
        count_next[lane] = count_q[lane] + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
      count_state_q <= WriteIdle;
      count_beat_q <= '0;
    end else if (core_all_clear_i) begin
      count_q <= '0;
      count_state_q <= WriteIdle;
      count_beat_q <= '0;
    end else begin
      count_q <= pass_end ? '0 : count_next;
      unique case (count_state_q)
        WriteIdle: begin
          if (pass_end && seq_all_cfg_i.classifier) begin
            count_state_q <= WriteRequest;
          end
        end
        WriteRequest: begin
          if (dma_neuron_count_req_ready_i) begin
            count_state_q <= WriteData;
            count_beat_q  <= '0;
          end
        end
        WriteData: begin
          if (dma_neuron_count_data_ready_i) begin
            count_beat_q <= count_beat_q + 1'b1;
            if (32'(count_beat_q) == CountBeats - 1) begin
              count_state_q <= WriteIdle;
            end
          end
        end
        default: count_state_q <= WriteIdle;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (pass_end) begin
      count_snapshot_q <= count_next;
      count_addr_q <= seq_all_cfg_i.count_base + addr_t'({fire_tag.ob, 6'b0});
    end
  end

  assign neuron_dma_count_req_valid_o = (count_state_q == WriteRequest);
  assign neuron_dma_count_req_o = '{addr: count_addr_q, beats: DmaLenWidth'(CountBeats)};
  assign neuron_dma_count_data_valid_o = (count_state_q == WriteData);
  assign neuron_dma_count_data_o = '{
          data: count_snapshot_q[count_beat_q[1:0]*4+:4],
          strb: '1,
          last: (32'(count_beat_q) == CountBeats - 1)
      };

  assign neuron_idle_o = (stage_valid_q == '0) && (spike_count == '0) &&
      (membrane_count_q == '0) && membrane_writer_idle && !count_busy;

endmodule
