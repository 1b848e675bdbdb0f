// Output-channel group: two SPUs, ordered commit, neuron unit and packet encoder
module esn_group
  import esn_pkg::*;
(
    input  logic                                               clk_i,
    input  logic                                               rst_ni,
    input  logic         [GroupIndexWidth-1:0]                 group_index_i,
    input  logic                                               core_all_clear_i,
    input  layer_cfg_t                                         seq_all_cfg_i,
    input  logic                                               seq_all_cfg_load_i,
    input  ctx_job_t     [    NumContexts-1:0]                 sched_all_ctx_i,
    // Per SPU: window items, S-Buffer reads, W-Buffer writes
    input  logic         [   SpusPerGroup-1:0]                 sbuf_spu_item_valid_i,
    input  window_item_t [   SpusPerGroup-1:0]                 sbuf_spu_item_i,
    output logic         [   SpusPerGroup-1:0]                 spu_sbuf_item_take_o,
    output logic         [   SpusPerGroup-1:0]                 spu_sbuf_item_ack_o,
    output logic         [   SpusPerGroup-1:0]                 spu_sbuf_read_valid_o,
    input  logic         [   SpusPerGroup-1:0]                 sbuf_spu_read_ready_i,
    output sbuf_addr_t   [   SpusPerGroup-1:0]                 spu_sbuf_read_addr_o,
    input  beat_t        [   SpusPerGroup-1:0]                 sbuf_spu_read_data_i,
    input  logic         [   SpusPerGroup-1:0]                 wfetch_spu_write_valid_i,
    input  wbuf_write_t                                        wfetch_spu_write_i,
    output logic         [   SpusPerGroup-1:0][WbufBlocks-1:0] spu_wfetch_slot_free_o,
    // Tile masks
    input  logic                                               mbuf_group_tile_start_i,
    input  logic                                               mbuf_group_tile_slot_i,
    input  logic                                               mbuf_group_entry_valid_i,
    input  mask_entry_t                                        mbuf_group_entry_i,
    // Scheduler
    output logic         [   SpusPerGroup-1:0]                 spu_sched_done_valid_o,
    output ctx_slot_t    [   SpusPerGroup-1:0]                 spu_sched_done_slot_o,
    output logic         [   SpusPerGroup-1:0]                 spu_sched_sweep_busy_o,
    input  logic                                               sched_group_commit_valid_i,
    input  ctx_slot_t                                          sched_group_commit_slot_i,
    output logic                                               group_sched_commit_done_o,
    output logic                                               group_seq_idle_o,
    // DMA write clients: packets and directory, membranes, class counts
    output logic         [ WritesPerGroup-1:0]                 group_dma_write_req_valid_o,
    input  logic         [ WritesPerGroup-1:0]                 dma_group_write_req_ready_i,
    output dma_req_t     [ WritesPerGroup-1:0]                 group_dma_write_req_o,
    output logic         [ WritesPerGroup-1:0]                 group_dma_write_data_valid_o,
    input  logic         [ WritesPerGroup-1:0]                 dma_group_write_data_ready_i,
    output dma_wdata_t   [ WritesPerGroup-1:0]                 group_dma_write_data_o,
    // Counters and status
    output logic         [   SpusPerGroup-1:0][           1:0] spu_regs_events_o,
    output logic         [   SpusPerGroup-1:0][           6:0] spu_regs_adds_o,
    output logic         [   SpusPerGroup-1:0]                 spu_regs_busy_o,
    output logic         [   SpusPerGroup-1:0]                 spu_regs_stream_error_o
);

  localparam int unsigned PacketClient = 0;
  localparam int unsigned MembraneClient = 1;
  localparam int unsigned CountClient = 2;

  logic group_spu_commit_valid;
  commit_read_t group_spu_commit;
  logic [SpusPerGroup-1:0][NumLanes-1:0][PsumWidth-1:0] spu_group_commit_psum;

  // SPUs
  for (genvar spu = 0; spu < SpusPerGroup; spu++) begin : g_spu
    esn_spu u_spu (
        .clk_i                   (clk_i),
        .rst_ni                  (rst_ni),
        .group_index_i           (group_index_i),
        .spu_index_i             (SpuIndexWidth'(spu)),
        .core_all_clear_i        (core_all_clear_i),
        .seq_all_cfg_i           (seq_all_cfg_i),
        .seq_all_cfg_load_i      (seq_all_cfg_load_i),
        .sched_all_ctx_i         (sched_all_ctx_i),
        .sbuf_spu_item_valid_i   (sbuf_spu_item_valid_i[spu]),
        .sbuf_spu_item_i         (sbuf_spu_item_i[spu]),
        .spu_sbuf_item_take_o    (spu_sbuf_item_take_o[spu]),
        .spu_sbuf_item_ack_o     (spu_sbuf_item_ack_o[spu]),
        .spu_sbuf_read_valid_o   (spu_sbuf_read_valid_o[spu]),
        .sbuf_spu_read_ready_i   (sbuf_spu_read_ready_i[spu]),
        .spu_sbuf_read_addr_o    (spu_sbuf_read_addr_o[spu]),
        .sbuf_spu_read_data_i    (sbuf_spu_read_data_i[spu]),
        .wfetch_spu_write_valid_i(wfetch_spu_write_valid_i[spu]),
        .wfetch_spu_write_i      (wfetch_spu_write_i),
        .spu_wfetch_slot_free_o  (spu_wfetch_slot_free_o[spu]),
        .mbuf_spu_tile_start_i   (mbuf_group_tile_start_i),
        .mbuf_spu_tile_slot_i    (mbuf_group_tile_slot_i),
        .mbuf_spu_entry_valid_i  (mbuf_group_entry_valid_i),
        .mbuf_spu_entry_i        (mbuf_group_entry_i),
        .group_spu_commit_valid_i(group_spu_commit_valid),
        .group_spu_commit_i      (group_spu_commit),
        .spu_group_commit_psum_o (spu_group_commit_psum[spu]),
        .spu_sched_done_valid_o  (spu_sched_done_valid_o[spu]),
        .spu_sched_done_slot_o   (spu_sched_done_slot_o[spu]),
        .spu_sched_sweep_busy_o  (spu_sched_sweep_busy_o[spu]),
        .spu_regs_events_o       (spu_regs_events_o[spu]),
        .spu_regs_adds_o         (spu_regs_adds_o[spu]),
        .spu_regs_busy_o         (spu_regs_busy_o[spu]),
        .spu_regs_stream_error_o (spu_regs_stream_error_o[spu])
    );
  end

  // Commit and reduction
  logic commit_neuron_valid;
  logic neuron_commit_ready;
  logic commit_neuron_row_valid;
  logic commit_neuron_ctx_first;
  logic commit_neuron_ctx_last;
  commit_row_t commit_neuron_row;
  ctx_job_t commit_neuron_ctx;
  logic commit_idle;

  esn_commit u_commit (
      .clk_i                     (clk_i),
      .rst_ni                    (rst_ni),
      .group_index_i             (group_index_i),
      .core_all_clear_i          (core_all_clear_i),
      .sched_all_ctx_i           (sched_all_ctx_i),
      .mbuf_group_entry_valid_i  (mbuf_group_entry_valid_i),
      .mbuf_group_entry_i        (mbuf_group_entry_i),
      .sched_group_commit_valid_i(sched_group_commit_valid_i),
      .sched_group_commit_slot_i (sched_group_commit_slot_i),
      .group_sched_commit_done_o (group_sched_commit_done_o),
      .group_spu_commit_valid_o  (group_spu_commit_valid),
      .group_spu_commit_o        (group_spu_commit),
      .spu_group_commit_psum_i   (spu_group_commit_psum),
      .commit_neuron_valid_o     (commit_neuron_valid),
      .neuron_commit_ready_i     (neuron_commit_ready),
      .commit_neuron_row_valid_o (commit_neuron_row_valid),
      .commit_neuron_ctx_first_o (commit_neuron_ctx_first),
      .commit_neuron_ctx_last_o  (commit_neuron_ctx_last),
      .commit_neuron_row_o       (commit_neuron_row),
      .commit_neuron_ctx_o       (commit_neuron_ctx),
      .commit_idle_o             (commit_idle)
  );

  // Neuron unit
  logic neuron_encoder_valid;
  logic encoder_neuron_ready;
  logic neuron_encoder_row_valid;
  logic neuron_encoder_ctx_first;
  logic neuron_encoder_ctx_last;
  spike_row_t neuron_encoder_spike;
  logic [TimestepWidth-1:0] neuron_encoder_timestep;
  logic [BlockWidth-1:0] neuron_encoder_ob;
  logic [CoordWidth-1:0] neuron_encoder_row_first;
  logic [TileRowWidth:0] neuron_encoder_rows;
  logic neuron_idle;

  esn_neuron u_neuron (
      .clk_i                           (clk_i),
      .rst_ni                          (rst_ni),
      .group_index_i                   (group_index_i),
      .core_all_clear_i                (core_all_clear_i),
      .seq_all_cfg_i                   (seq_all_cfg_i),
      .commit_neuron_valid_i           (commit_neuron_valid),
      .neuron_commit_ready_o           (neuron_commit_ready),
      .commit_neuron_row_valid_i       (commit_neuron_row_valid),
      .commit_neuron_ctx_first_i       (commit_neuron_ctx_first),
      .commit_neuron_ctx_last_i        (commit_neuron_ctx_last),
      .commit_neuron_row_i             (commit_neuron_row),
      .commit_neuron_ctx_i             (commit_neuron_ctx),
      .neuron_encoder_valid_o          (neuron_encoder_valid),
      .encoder_neuron_ready_i          (encoder_neuron_ready),
      .neuron_encoder_row_valid_o      (neuron_encoder_row_valid),
      .neuron_encoder_ctx_first_o      (neuron_encoder_ctx_first),
      .neuron_encoder_ctx_last_o       (neuron_encoder_ctx_last),
      .neuron_encoder_spike_o          (neuron_encoder_spike),
      .neuron_encoder_timestep_o       (neuron_encoder_timestep),
      .neuron_encoder_ob_o             (neuron_encoder_ob),
      .neuron_encoder_row_first_o      (neuron_encoder_row_first),
      .neuron_encoder_rows_o           (neuron_encoder_rows),
      .neuron_dma_membrane_req_valid_o (group_dma_write_req_valid_o[MembraneClient]),
      .dma_neuron_membrane_req_ready_i (dma_group_write_req_ready_i[MembraneClient]),
      .neuron_dma_membrane_req_o       (group_dma_write_req_o[MembraneClient]),
      .neuron_dma_membrane_data_valid_o(group_dma_write_data_valid_o[MembraneClient]),
      .dma_neuron_membrane_data_ready_i(dma_group_write_data_ready_i[MembraneClient]),
      .neuron_dma_membrane_data_o      (group_dma_write_data_o[MembraneClient]),
      .neuron_dma_count_req_valid_o    (group_dma_write_req_valid_o[CountClient]),
      .dma_neuron_count_req_ready_i    (dma_group_write_req_ready_i[CountClient]),
      .neuron_dma_count_req_o          (group_dma_write_req_o[CountClient]),
      .neuron_dma_count_data_valid_o   (group_dma_write_data_valid_o[CountClient]),
      .dma_neuron_count_data_ready_i   (dma_group_write_data_ready_i[CountClient]),
      .neuron_dma_count_data_o         (group_dma_write_data_o[CountClient]),
      .neuron_idle_o                   (neuron_idle)
  );

  // Packet encoder
  logic encoder_idle;

  esn_gap_encoder u_encoder (
      .clk_i                     (clk_i),
      .rst_ni                    (rst_ni),
      .core_all_clear_i          (core_all_clear_i),
      .seq_all_cfg_i             (seq_all_cfg_i),
      .neuron_encoder_valid_i    (neuron_encoder_valid),
      .encoder_neuron_ready_o    (encoder_neuron_ready),
      .neuron_encoder_row_valid_i(neuron_encoder_row_valid),
      .neuron_encoder_ctx_first_i(neuron_encoder_ctx_first),
      .neuron_encoder_ctx_last_i (neuron_encoder_ctx_last),
      .neuron_encoder_spike_i    (neuron_encoder_spike),
      .neuron_encoder_timestep_i (neuron_encoder_timestep),
      .neuron_encoder_ob_i       (neuron_encoder_ob),
      .neuron_encoder_row_first_i(neuron_encoder_row_first),
      .neuron_encoder_rows_i     (neuron_encoder_rows),
      .encoder_dma_req_valid_o   (group_dma_write_req_valid_o[PacketClient]),
      .dma_encoder_req_ready_i   (dma_group_write_req_ready_i[PacketClient]),
      .encoder_dma_req_o         (group_dma_write_req_o[PacketClient]),
      .encoder_dma_data_valid_o  (group_dma_write_data_valid_o[PacketClient]),
      .dma_encoder_data_ready_i  (dma_group_write_data_ready_i[PacketClient]),
      .encoder_dma_data_o        (group_dma_write_data_o[PacketClient]),
      .encoder_idle_o            (encoder_idle)
  );

  assign group_seq_idle_o = commit_idle && neuron_idle && encoder_idle;

endmodule
