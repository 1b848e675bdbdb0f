// Engine core: sequencer, scheduler, DMA, buffers and the four output-channel groups
module esn_core
  import esn_pkg::*;
#(
    parameter bit HasBinner = 1'b0
) (
    input  logic                             clk_i,
    input  logic                             rst_ni,
    // APB slave
    input  logic                             apb_psel_i,
    input  logic                             apb_penable_i,
    input  logic                             apb_pwrite_i,
    input  logic          [            11:0] apb_paddr_i,
    input  logic          [            31:0] apb_pwdata_i,
    input  logic          [             3:0] apb_pstrb_i,
    output logic                             apb_pready_o,
    output logic          [            31:0] apb_prdata_o,
    output logic                             apb_pslverr_o,
    output logic                             irq_o,
    // AXI4 master
    output logic          [             3:0] m_axi_arid_o,
    output addr_t                            m_axi_araddr_o,
    output logic          [             7:0] m_axi_arlen_o,
    output logic          [             2:0] m_axi_arsize_o,
    output logic          [             1:0] m_axi_arburst_o,
    output logic                             m_axi_arvalid_o,
    input  logic                             m_axi_arready_i,
    input  logic          [             3:0] m_axi_rid_i,
    input  beat_t                            m_axi_rdata_i,
    input  logic          [             1:0] m_axi_rresp_i,
    input  logic                             m_axi_rlast_i,
    input  logic                             m_axi_rvalid_i,
    output logic                             m_axi_rready_o,
    output logic          [             3:0] m_axi_awid_o,
    output addr_t                            m_axi_awaddr_o,
    output logic          [             7:0] m_axi_awlen_o,
    output logic          [             2:0] m_axi_awsize_o,
    output logic          [             1:0] m_axi_awburst_o,
    output logic                             m_axi_awvalid_o,
    input  logic                             m_axi_awready_i,
    output beat_t                            m_axi_wdata_o,
    output strb_t                            m_axi_wstrb_o,
    output logic                             m_axi_wlast_o,
    output logic                             m_axi_wvalid_o,
    input  logic                             m_axi_wready_i,
    input  logic          [             3:0] m_axi_bid_i,
    input  logic          [             1:0] m_axi_bresp_i,
    input  logic                             m_axi_bvalid_i,
    output logic                             m_axi_bready_o,
    // Binner registers and chain starts
    output logic                             regs_bin_write_o,
    output logic          [             4:0] regs_bin_index_o,
    output logic          [             4:0] regs_bin_write_index_o,
    output logic          [            31:0] regs_bin_wdata_o,
    input  logic          [            31:0] bin_regs_rdata_i,
    input  logic                             bin_regs_class_i,
    input  logic                             bin_regs_start_valid_i,
    input  addr_t                            bin_regs_chain_base_i,
    output logic                             regs_bin_start_ready_o,
    input  logic                             bin_regs_result_i,
    output logic                             regs_bin_chain_start_o,
    output logic                             regs_bin_chain_end_o,
    output chain_result_t                    regs_bin_result_o,
    // Chain events for the binner
    output logic                             seq_bin_first_layer_done_o,
    output logic                             seq_bin_stop_o,
    output logic                             seq_bin_flushing_o,
    output logic                             core_bin_clear_o,
    output logic                             seq_bin_class_start_o,
    output addr_t                            seq_bin_class_base_o,
    output logic          [ChannelWidth-1:0] seq_bin_class_channels_o,
    input  logic                             bin_seq_class_done_i,
    input  logic                             bin_seq_class_held_i,
    // Binner DMA clients
    input  logic                             bin_dma_write_req_valid_i,
    output logic                             dma_bin_write_req_ready_o,
    input  dma_req_t                         bin_dma_write_req_i,
    input  logic                             bin_dma_write_data_valid_i,
    output logic                             dma_bin_write_data_ready_o,
    input  dma_wdata_t                       bin_dma_write_data_i,
    output logic                             dma_bin_write_done_o,
    input  logic                             bin_dma_read_req_valid_i,
    output logic                             dma_bin_read_req_ready_o,
    input  dma_req_t                         bin_dma_read_req_i,
    output logic                             dma_bin_read_valid_o,
    output beat_t                            dma_bin_read_data_o,
    output logic                             dma_bin_read_error_o
);

  // Global control
  logic core_all_clear;
  layer_cfg_t seq_all_cfg;
  logic seq_all_cfg_load;
  logic [NumContexts-1:0] sched_all_ctx_valid;
  ctx_job_t [NumContexts-1:0] sched_all_ctx;

  // Registers and sequencer
  logic regs_seq_start;
  logic regs_seq_abort;
  addr_t regs_seq_chain_base;
  logic seq_regs_busy;
  logic seq_regs_flushing;
  logic seq_regs_done;
  logic seq_regs_error;
  err_code_e seq_regs_error_code;
  addr_t seq_regs_error_addr;
  logic seq_regs_layer_done;

  // DMA control
  logic seq_dma_flush;
  logic dma_seq_idle;
  logic seq_flush_quiet;
  logic dma_seq_writes_pending;
  logic dma_seq_error;
  logic dma_seq_error_write;
  addr_t dma_seq_error_addr;
  logic [1:0] seq_dma_read_held;
  logic [NumReadClients-1:0] client_read_held;
  logic dma_seq_held_error;
  addr_t dma_seq_held_error_addr;

  // DMA read clients
  logic [NumReadClients-1:0] client_dma_read_req_valid;
  logic [NumReadClients-1:0] dma_client_read_req_ready;
  dma_req_t [NumReadClients-1:0] client_dma_read_req;
  logic [NumReadClients-1:0] dma_client_read_valid;
  logic dma_client_read_last;
  beat_t dma_client_read_data;

  // DMA write clients
  logic [NumWriteClients-1:0] client_dma_write_req_valid;
  logic [NumWriteClients-1:0] dma_client_write_req_ready;
  dma_req_t [NumWriteClients-1:0] client_dma_write_req;
  logic [NumWriteClients-1:0] client_dma_write_data_valid;
  logic [NumWriteClients-1:0] dma_client_write_data_ready;
  dma_wdata_t [NumWriteClients-1:0] client_dma_write_data;

  // Sequencer's own descriptor and row pointer reads
  logic [1:0] seq_dma_read_req_valid;
  dma_req_t [1:0] seq_dma_read_req;
  logic [1:0] dma_seq_read_req_ready;

  // First-window directory prefetch, on the descriptor client
  logic prefetch_dma_read_req_valid;
  logic dma_prefetch_read_req_ready;
  logic prefetch_dma_read_busy;
  dma_req_t prefetch_dma_read_req;
  logic sbuf_prefetch_req_valid;
  logic prefetch_sbuf_req_ready;
  dma_req_t sbuf_prefetch_req;
  logic prefetch_sbuf_read_valid;
  logic prefetch_sbuf_read_last;
  beat_t prefetch_sbuf_read_data;

  // Sequencer to buffers and scheduler
  logic seq_mbuf_load_valid;
  logic mbuf_seq_load_ready;
  mbuf_load_t seq_mbuf_load;
  logic mbuf_seq_load_done;
  logic seq_sbuf_load_valid;
  logic sbuf_seq_load_ready;
  sbuf_load_t seq_sbuf_load;
  logic sbuf_seq_idle;
  logic [NumGroups-1:0] seq_wfetch_cmd_valid;
  logic [NumGroups-1:0] wfetch_seq_cmd_ready;
  weight_cmd_t seq_wfetch_cmd;
  logic [NumGroups-1:0] wfetch_seq_idle;
  logic seq_sched_alloc_valid;
  logic sched_seq_alloc_ready;
  ctx_job_t seq_sched_alloc_job;
  ctx_slot_t sched_seq_alloc_slot;
  logic [NumTileSlots-1:0] sched_seq_tile_busy;
  logic sched_seq_idle;
  logic [NumGroups-1:0] group_seq_idle;

  // S-Buffer to SPUs
  logic [NumSpus-1:0] sbuf_spu_item_valid;
  window_item_t [NumSpus-1:0] sbuf_spu_item;
  logic [NumSpus-1:0] spu_sbuf_item_take;
  logic [NumSpus-1:0] spu_sbuf_item_ack;
  logic [NumSpus-1:0] spu_sbuf_read_valid;
  logic [NumSpus-1:0] sbuf_spu_read_ready;
  sbuf_addr_t [NumSpus-1:0] spu_sbuf_read_addr;
  beat_t [NumSpus-1:0] sbuf_spu_read_data;
  logic sbuf_regs_malformed_row;

  // Mask loader to groups
  logic [NumGroups-1:0] mbuf_group_tile_start;
  logic mbuf_group_tile_slot;
  logic [NumGroups-1:0] mbuf_group_entry_valid;
  mask_entry_t [NumGroups-1:0] mbuf_group_entry;

  // Weight fetchers to SPUs
  logic [NumGroups-1:0][SpusPerGroup-1:0] wfetch_spu_write_valid;
  wbuf_write_t [NumGroups-1:0] wfetch_spu_write;
  logic [NumGroups-1:0][SpusPerGroup-1:0][WbufBlocks-1:0] spu_wfetch_slot_free;

  // Scheduler and groups
  logic [NumSpus-1:0] spu_sched_done_valid;
  ctx_slot_t [NumSpus-1:0] spu_sched_done_slot;
  logic [NumSpus-1:0] spu_sched_sweep_busy;
  logic [NumGroups-1:0] sched_group_commit_valid;
  ctx_slot_t [NumGroups-1:0] sched_group_commit_slot;
  logic [NumGroups-1:0] group_sched_commit_done;

  // Counters and status
  logic [NumSpus-1:0][1:0] spu_regs_events;
  logic [NumSpus-1:0][6:0] spu_regs_adds;
  logic [NumSpus-1:0] spu_regs_busy;
  logic [NumSpus-1:0] spu_regs_stream_error;

  esn_regs #(
      .HasBinner(HasBinner)
  ) u_regs (
      .clk_i                    (clk_i),
      .rst_ni                   (rst_ni),
      .apb_psel_i               (apb_psel_i),
      .apb_penable_i            (apb_penable_i),
      .apb_pwrite_i             (apb_pwrite_i),
      .apb_paddr_i              (apb_paddr_i),
      .apb_pwdata_i             (apb_pwdata_i),
      .apb_pstrb_i              (apb_pstrb_i),
      .apb_pready_o             (apb_pready_o),
      .apb_prdata_o             (apb_prdata_o),
      .apb_pslverr_o            (apb_pslverr_o),
      .irq_o                    (irq_o),
      .regs_seq_start_o         (regs_seq_start),
      .regs_seq_abort_o         (regs_seq_abort),
      .regs_seq_chain_base_o    (regs_seq_chain_base),
      .seq_regs_busy_i          (seq_regs_busy),
      .seq_regs_flushing_i      (seq_regs_flushing),
      .seq_regs_done_i          (seq_regs_done),
      .seq_regs_error_i         (seq_regs_error),
      .seq_regs_error_code_i    (seq_regs_error_code),
      .seq_regs_error_addr_i    (seq_regs_error_addr),
      .seq_regs_layer_done_i    (seq_regs_layer_done),
      .sbuf_regs_malformed_row_i(sbuf_regs_malformed_row),
      .spu_regs_stream_error_i  (spu_regs_stream_error),
      .spu_regs_events_i        (spu_regs_events),
      .spu_regs_adds_i          (spu_regs_adds),
      .spu_regs_busy_i          (spu_regs_busy),
      .regs_bin_write_o         (regs_bin_write_o),
      .regs_bin_index_o         (regs_bin_index_o),
      .regs_bin_write_index_o   (regs_bin_write_index_o),
      .regs_bin_wdata_o         (regs_bin_wdata_o),
      .bin_regs_rdata_i         (bin_regs_rdata_i),
      .bin_regs_class_i         (bin_regs_class_i),
      .bin_regs_start_valid_i   (bin_regs_start_valid_i),
      .bin_regs_chain_base_i    (bin_regs_chain_base_i),
      .regs_bin_start_ready_o   (regs_bin_start_ready_o),
      .bin_regs_result_i        (bin_regs_result_i),
      .regs_bin_chain_start_o   (regs_bin_chain_start_o),
      .regs_bin_chain_end_o     (regs_bin_chain_end_o),
      .regs_bin_result_o        (regs_bin_result_o)
  );

  esn_seq #(
      .ClassStream(HasBinner)
  ) u_seq (
      .clk_i                     (clk_i),
      .rst_ni                    (rst_ni),
      .regs_seq_start_i          (regs_seq_start),
      .regs_seq_abort_i          (regs_seq_abort),
      .regs_seq_chain_base_i     (regs_seq_chain_base),
      .seq_regs_busy_o           (seq_regs_busy),
      .seq_regs_flushing_o       (seq_regs_flushing),
      .seq_regs_done_o           (seq_regs_done),
      .seq_regs_error_o          (seq_regs_error),
      .seq_regs_error_code_o     (seq_regs_error_code),
      .seq_regs_error_addr_o     (seq_regs_error_addr),
      .seq_regs_layer_done_o     (seq_regs_layer_done),
      .seq_bin_first_layer_done_o(seq_bin_first_layer_done_o),
      .seq_bin_class_start_o     (seq_bin_class_start_o),
      .seq_bin_class_base_o      (seq_bin_class_base_o),
      .seq_bin_class_channels_o  (seq_bin_class_channels_o),
      .bin_seq_class_done_i      (bin_seq_class_done_i),
      .seq_dma_flush_o           (seq_dma_flush),
      .dma_seq_idle_i            (seq_flush_quiet),
      .dma_seq_writes_pending_i  (dma_seq_writes_pending),
      .dma_seq_error_i           (dma_seq_error),
      .dma_seq_error_write_i     (dma_seq_error_write),
      .dma_seq_error_addr_i      (dma_seq_error_addr),
      .seq_dma_read_held_o       (seq_dma_read_held),
      .dma_seq_held_error_i      (dma_seq_held_error),
      .dma_seq_held_error_addr_i (dma_seq_held_error_addr),
      .seq_all_clear_o           (core_all_clear),
      .seq_all_cfg_o             (seq_all_cfg),
      .seq_all_cfg_load_o        (seq_all_cfg_load),
      .seq_dma_read_req_valid_o  (seq_dma_read_req_valid),
      .dma_seq_read_req_ready_i  (dma_seq_read_req_ready),
      .seq_dma_read_req_o        (seq_dma_read_req),
      .dma_seq_read_valid_i      (dma_client_read_valid[RdRowptr:RdDescriptor]),
      .dma_seq_read_last_i       (dma_client_read_last),
      .dma_seq_read_data_i       (dma_client_read_data),
      .seq_mbuf_load_valid_o     (seq_mbuf_load_valid),
      .mbuf_seq_load_ready_i     (mbuf_seq_load_ready),
      .seq_mbuf_load_o           (seq_mbuf_load),
      .mbuf_seq_load_done_i      (mbuf_seq_load_done),
      .seq_sbuf_load_valid_o     (seq_sbuf_load_valid),
      .sbuf_seq_load_ready_i     (sbuf_seq_load_ready),
      .seq_sbuf_load_o           (seq_sbuf_load),
      .sbuf_seq_idle_i           (sbuf_seq_idle),
      .seq_wfetch_cmd_valid_o    (seq_wfetch_cmd_valid),
      .wfetch_seq_cmd_ready_i    (wfetch_seq_cmd_ready),
      .seq_wfetch_cmd_o          (seq_wfetch_cmd),
      .wfetch_seq_idle_i         (wfetch_seq_idle),
      .seq_sched_alloc_valid_o   (seq_sched_alloc_valid),
      .sched_seq_alloc_ready_i   (sched_seq_alloc_ready),
      .seq_sched_alloc_job_o     (seq_sched_alloc_job),
      .sched_seq_alloc_slot_i    (sched_seq_alloc_slot),
      .sched_seq_tile_busy_i     (sched_seq_tile_busy),
      .sched_seq_idle_i          (sched_seq_idle),
      .group_seq_idle_i          (group_seq_idle)
  );

  // The class-count read-back, the directory prefetch and the sequencer share the descriptor read
  // client, in that order. The prefetch owns the client from its request to its last beat, and
  // while another user owns it the sequencer's request is neither passed on nor answered. The
  // class frame runs only while the sequencer holds the end of the chain, and the prefetch only
  // after a descriptor has been read and checked, so their beats never interleave.
  always_comb begin
    client_dma_read_req_valid[RdRowptr:RdDescriptor] = seq_dma_read_req_valid;
    client_dma_read_req[RdRowptr:RdDescriptor] = seq_dma_read_req;
    dma_seq_read_req_ready = dma_client_read_req_ready[RdRowptr:RdDescriptor];
    if (bin_dma_read_req_valid_i) begin
      client_dma_read_req_valid[RdDescriptor] = 1'b1;
      client_dma_read_req[RdDescriptor] = bin_dma_read_req_i;
      dma_seq_read_req_ready[1'(RdDescriptor)] = 1'b0;
    end else if (prefetch_dma_read_req_valid || prefetch_dma_read_busy) begin
      client_dma_read_req_valid[RdDescriptor] = prefetch_dma_read_req_valid;
      client_dma_read_req[RdDescriptor] = prefetch_dma_read_req;
      dma_seq_read_req_ready[1'(RdDescriptor)] = 1'b0;
    end
  end

  assign dma_bin_read_req_ready_o = dma_client_read_req_ready[RdDescriptor];
  assign dma_prefetch_read_req_ready = dma_client_read_req_ready[RdDescriptor]
      && !bin_dma_read_req_valid_i;
  assign dma_bin_read_valid_o = dma_client_read_valid[RdDescriptor];
  assign dma_bin_read_data_o = dma_client_read_data;
  assign dma_bin_read_error_o = dma_seq_error;

  // Binner scan writes
  assign client_dma_write_req_valid[WrBinner] = bin_dma_write_req_valid_i;
  assign client_dma_write_req[WrBinner] = bin_dma_write_req_i;
  assign client_dma_write_data_valid[WrBinner] = bin_dma_write_data_valid_i;
  assign client_dma_write_data[WrBinner] = bin_dma_write_data_i;
  assign dma_bin_write_req_ready_o = dma_client_write_req_ready[WrBinner];
  assign dma_bin_write_data_ready_o = dma_client_write_data_ready[WrBinner];

  // Chain events
  // A flush ends only after a class word already on the port has been taken, so no word of a
  // stopped frame follows ERROR or ABORTED
  assign seq_flush_quiet = dma_seq_idle && !bin_seq_class_held_i;

  assign seq_bin_stop_o = seq_regs_error;
  assign seq_bin_flushing_o = seq_regs_flushing;
  assign core_bin_clear_o = core_all_clear;

  esn_sched u_sched (
      .clk_i                     (clk_i),
      .rst_ni                    (rst_ni),
      .core_all_clear_i          (core_all_clear),
      .seq_sched_alloc_valid_i   (seq_sched_alloc_valid),
      .sched_seq_alloc_ready_o   (sched_seq_alloc_ready),
      .seq_sched_alloc_job_i     (seq_sched_alloc_job),
      .sched_seq_alloc_slot_o    (sched_seq_alloc_slot),
      .sched_seq_tile_busy_o     (sched_seq_tile_busy),
      .sched_seq_idle_o          (sched_seq_idle),
      .sched_all_ctx_valid_o     (sched_all_ctx_valid),
      .sched_all_ctx_o           (sched_all_ctx),
      .spu_sched_done_valid_i    (spu_sched_done_valid),
      .spu_sched_done_slot_i     (spu_sched_done_slot),
      .spu_sched_sweep_busy_i    (spu_sched_sweep_busy),
      .sched_group_commit_valid_o(sched_group_commit_valid),
      .sched_group_commit_slot_o (sched_group_commit_slot),
      .group_sched_commit_done_i (group_sched_commit_done)
  );

  // Reads of the next layer whose errors the sequencer holds
  always_comb begin
    client_read_held = '0;
    client_read_held[RdRowptr:RdDescriptor] = seq_dma_read_held;
  end

  esn_dma u_dma (
      .clk_i                        (clk_i),
      .rst_ni                       (rst_ni),
      .core_all_clear_i             (core_all_clear),
      .seq_dma_flush_i              (seq_dma_flush),
      .dma_seq_idle_o               (dma_seq_idle),
      .dma_seq_writes_pending_o     (dma_seq_writes_pending),
      .dma_seq_error_o              (dma_seq_error),
      .dma_seq_error_write_o        (dma_seq_error_write),
      .dma_seq_error_addr_o         (dma_seq_error_addr),
      .seq_dma_read_held_i          (client_read_held),
      .dma_seq_held_error_o         (dma_seq_held_error),
      .dma_seq_held_error_addr_o    (dma_seq_held_error_addr),
      .dma_bin_write_done_o         (dma_bin_write_done_o),
      .client_dma_read_req_valid_i  (client_dma_read_req_valid),
      .dma_client_read_req_ready_o  (dma_client_read_req_ready),
      .client_dma_read_req_i        (client_dma_read_req),
      .dma_client_read_valid_o      (dma_client_read_valid),
      .dma_client_read_last_o       (dma_client_read_last),
      .dma_client_read_data_o       (dma_client_read_data),
      .client_dma_write_req_valid_i (client_dma_write_req_valid),
      .dma_client_write_req_ready_o (dma_client_write_req_ready),
      .client_dma_write_req_i       (client_dma_write_req),
      .client_dma_write_data_valid_i(client_dma_write_data_valid),
      .dma_client_write_data_ready_o(dma_client_write_data_ready),
      .client_dma_write_data_i      (client_dma_write_data),
      .m_axi_arid_o                 (m_axi_arid_o),
      .m_axi_araddr_o               (m_axi_araddr_o),
      .m_axi_arlen_o                (m_axi_arlen_o),
      .m_axi_arsize_o               (m_axi_arsize_o),
      .m_axi_arburst_o              (m_axi_arburst_o),
      .m_axi_arvalid_o              (m_axi_arvalid_o),
      .m_axi_arready_i              (m_axi_arready_i),
      .m_axi_rid_i                  (m_axi_rid_i),
      .m_axi_rdata_i                (m_axi_rdata_i),
      .m_axi_rresp_i                (m_axi_rresp_i),
      .m_axi_rlast_i                (m_axi_rlast_i),
      .m_axi_rvalid_i               (m_axi_rvalid_i),
      .m_axi_rready_o               (m_axi_rready_o),
      .m_axi_awid_o                 (m_axi_awid_o),
      .m_axi_awaddr_o               (m_axi_awaddr_o),
      .m_axi_awlen_o                (m_axi_awlen_o),
      .m_axi_awsize_o               (m_axi_awsize_o),
      .m_axi_awburst_o              (m_axi_awburst_o),
      .m_axi_awvalid_o              (m_axi_awvalid_o),
      .m_axi_awready_i              (m_axi_awready_i),
      .m_axi_wdata_o                (m_axi_wdata_o),
      .m_axi_wstrb_o                (m_axi_wstrb_o),
      .m_axi_wlast_o                (m_axi_wlast_o),
      .m_axi_wvalid_o               (m_axi_wvalid_o),
      .m_axi_wready_i               (m_axi_wready_i),
      .m_axi_bid_i                  (m_axi_bid_i),
      .m_axi_bresp_i                (m_axi_bresp_i),
      .m_axi_bvalid_i               (m_axi_bvalid_i),
      .m_axi_bready_o               (m_axi_bready_o)
  );

  esn_sbuf u_sbuf (
      .clk_i                    (clk_i),
      .rst_ni                   (rst_ni),
      .core_all_clear_i         (core_all_clear),
      .seq_all_cfg_i            (seq_all_cfg),
      .seq_all_cfg_load_i       (seq_all_cfg_load),
      .seq_sbuf_load_valid_i    (seq_sbuf_load_valid),
      .sbuf_seq_load_ready_o    (sbuf_seq_load_ready),
      .seq_sbuf_load_i          (seq_sbuf_load),
      .sbuf_seq_idle_o          (sbuf_seq_idle),
      .sbuf_dma_read_req_valid_o(sbuf_prefetch_req_valid),
      .dma_sbuf_read_req_ready_i(prefetch_sbuf_req_ready),
      .sbuf_dma_read_req_o      (sbuf_prefetch_req),
      .dma_sbuf_read_valid_i    (prefetch_sbuf_read_valid),
      .dma_sbuf_read_last_i     (prefetch_sbuf_read_last),
      .dma_sbuf_read_data_i     (prefetch_sbuf_read_data),
      .sbuf_spu_item_valid_o    (sbuf_spu_item_valid),
      .sbuf_spu_item_o          (sbuf_spu_item),
      .spu_sbuf_item_take_i     (spu_sbuf_item_take),
      .spu_sbuf_item_ack_i      (spu_sbuf_item_ack),
      .spu_sbuf_read_valid_i    (spu_sbuf_read_valid),
      .sbuf_spu_read_ready_o    (sbuf_spu_read_ready),
      .spu_sbuf_read_addr_i     (spu_sbuf_read_addr),
      .sbuf_spu_read_data_o     (sbuf_spu_read_data),
      .sbuf_regs_malformed_row_o(sbuf_regs_malformed_row)
  );

  esn_dir_prefetch u_prefetch (
      .clk_i                          (clk_i),
      .rst_ni                         (rst_ni),
      .core_all_clear_i               (core_all_clear),
      .seq_dma_flush_i                (seq_dma_flush),
      .seq_prefetch_start_i           (seq_all_cfg_load),
      .seq_prefetch_in_base_i         (seq_all_cfg.in_base),
      .seq_prefetch_in_height_i       (seq_all_cfg.in_height),
      .prefetch_dma_read_req_valid_o  (prefetch_dma_read_req_valid),
      .dma_prefetch_read_req_ready_i  (dma_prefetch_read_req_ready),
      .prefetch_dma_read_req_o        (prefetch_dma_read_req),
      .dma_prefetch_read_valid_i      (dma_client_read_valid[RdDescriptor]),
      .dma_prefetch_read_last_i       (dma_client_read_last),
      .dma_prefetch_read_data_i       (dma_client_read_data),
      .prefetch_dma_read_busy_o       (prefetch_dma_read_busy),
      .sbuf_prefetch_req_valid_i      (sbuf_prefetch_req_valid),
      .prefetch_sbuf_req_ready_o      (prefetch_sbuf_req_ready),
      .sbuf_prefetch_req_i            (sbuf_prefetch_req),
      .prefetch_sbuf_read_valid_o     (prefetch_sbuf_read_valid),
      .prefetch_sbuf_read_last_o      (prefetch_sbuf_read_last),
      .prefetch_sbuf_read_data_o      (prefetch_sbuf_read_data),
      .prefetch_dma_window_req_valid_o(client_dma_read_req_valid[RdWindow]),
      .dma_prefetch_window_req_ready_i(dma_client_read_req_ready[RdWindow]),
      .prefetch_dma_window_req_o      (client_dma_read_req[RdWindow]),
      .dma_prefetch_window_valid_i    (dma_client_read_valid[RdWindow]),
      .dma_prefetch_window_last_i     (dma_client_read_last),
      .dma_prefetch_window_data_i     (dma_client_read_data)
  );

  esn_mbuf u_mbuf (
      .clk_i                    (clk_i),
      .rst_ni                   (rst_ni),
      .core_all_clear_i         (core_all_clear),
      .seq_all_cfg_i            (seq_all_cfg),
      .seq_mbuf_load_valid_i    (seq_mbuf_load_valid),
      .mbuf_seq_load_ready_o    (mbuf_seq_load_ready),
      .seq_mbuf_load_i          (seq_mbuf_load),
      .mbuf_seq_load_done_o     (mbuf_seq_load_done),
      .mbuf_dma_read_req_valid_o(client_dma_read_req_valid[RdMask]),
      .dma_mbuf_read_req_ready_i(dma_client_read_req_ready[RdMask]),
      .mbuf_dma_read_req_o      (client_dma_read_req[RdMask]),
      .dma_mbuf_read_valid_i    (dma_client_read_valid[RdMask]),
      .dma_mbuf_read_last_i     (dma_client_read_last),
      .dma_mbuf_read_data_i     (dma_client_read_data),
      .mbuf_group_tile_start_o  (mbuf_group_tile_start),
      .mbuf_group_tile_slot_o   (mbuf_group_tile_slot),
      .mbuf_group_entry_valid_o (mbuf_group_entry_valid),
      .mbuf_group_entry_o       (mbuf_group_entry)
  );

  for (genvar group = 0; group < NumGroups; group++) begin : gen_group
    localparam int unsigned FirstSpu = group * SpusPerGroup;
    localparam int unsigned LastSpu = FirstSpu + SpusPerGroup - 1;
    localparam int unsigned WeightClient = int'(RdWeight0) + group;
    localparam int unsigned FirstWriter = group * WritesPerGroup;
    localparam int unsigned LastWriter = FirstWriter + WritesPerGroup - 1;

    esn_wfetch #(
        .GroupIndex(group)
    ) u_wfetch (
        .clk_i                      (clk_i),
        .rst_ni                     (rst_ni),
        .core_all_clear_i           (core_all_clear),
        .seq_all_cfg_i              (seq_all_cfg),
        .seq_wfetch_cmd_valid_i     (seq_wfetch_cmd_valid[group]),
        .wfetch_seq_cmd_ready_o     (wfetch_seq_cmd_ready[group]),
        .seq_wfetch_cmd_i           (seq_wfetch_cmd),
        .wfetch_seq_idle_o          (wfetch_seq_idle[group]),
        .wfetch_dma_read_req_valid_o(client_dma_read_req_valid[WeightClient]),
        .dma_wfetch_read_req_ready_i(dma_client_read_req_ready[WeightClient]),
        .wfetch_dma_read_req_o      (client_dma_read_req[WeightClient]),
        .dma_wfetch_read_valid_i    (dma_client_read_valid[WeightClient]),
        .dma_wfetch_read_last_i     (dma_client_read_last),
        .dma_wfetch_read_data_i     (dma_client_read_data),
        .wfetch_spu_write_valid_o   (wfetch_spu_write_valid[group]),
        .wfetch_spu_write_o         (wfetch_spu_write[group]),
        .spu_wfetch_slot_free_i     (spu_wfetch_slot_free[group])
    );

    esn_group u_group (
        .clk_i                       (clk_i),
        .rst_ni                      (rst_ni),
        .group_index_i               (GroupIndexWidth'(group)),
        .core_all_clear_i            (core_all_clear),
        .seq_all_cfg_i               (seq_all_cfg),
        .seq_all_cfg_load_i          (seq_all_cfg_load),
        .sched_all_ctx_i             (sched_all_ctx),
        .sbuf_spu_item_valid_i       (sbuf_spu_item_valid[LastSpu:FirstSpu]),
        .sbuf_spu_item_i             (sbuf_spu_item[LastSpu:FirstSpu]),
        .spu_sbuf_item_take_o        (spu_sbuf_item_take[LastSpu:FirstSpu]),
        .spu_sbuf_item_ack_o         (spu_sbuf_item_ack[LastSpu:FirstSpu]),
        .spu_sbuf_read_valid_o       (spu_sbuf_read_valid[LastSpu:FirstSpu]),
        .sbuf_spu_read_ready_i       (sbuf_spu_read_ready[LastSpu:FirstSpu]),
        .spu_sbuf_read_addr_o        (spu_sbuf_read_addr[LastSpu:FirstSpu]),
        .sbuf_spu_read_data_i        (sbuf_spu_read_data[LastSpu:FirstSpu]),
        .wfetch_spu_write_valid_i    (wfetch_spu_write_valid[group]),
        .wfetch_spu_write_i          (wfetch_spu_write[group]),
        .spu_wfetch_slot_free_o      (spu_wfetch_slot_free[group]),
        .mbuf_group_tile_start_i     (mbuf_group_tile_start[group]),
        .mbuf_group_tile_slot_i      (mbuf_group_tile_slot),
        .mbuf_group_entry_valid_i    (mbuf_group_entry_valid[group]),
        .mbuf_group_entry_i          (mbuf_group_entry[group]),
        .spu_sched_done_valid_o      (spu_sched_done_valid[LastSpu:FirstSpu]),
        .spu_sched_done_slot_o       (spu_sched_done_slot[LastSpu:FirstSpu]),
        .spu_sched_sweep_busy_o      (spu_sched_sweep_busy[LastSpu:FirstSpu]),
        .sched_group_commit_valid_i  (sched_group_commit_valid[group]),
        .sched_group_commit_slot_i   (sched_group_commit_slot[group]),
        .group_sched_commit_done_o   (group_sched_commit_done[group]),
        .group_seq_idle_o            (group_seq_idle[group]),
        .group_dma_write_req_valid_o (client_dma_write_req_valid[LastWriter:FirstWriter]),
        .dma_group_write_req_ready_i (dma_client_write_req_ready[LastWriter:FirstWriter]),
        .group_dma_write_req_o       (client_dma_write_req[LastWriter:FirstWriter]),
        .group_dma_write_data_valid_o(client_dma_write_data_valid[LastWriter:FirstWriter]),
        .dma_group_write_data_ready_i(dma_client_write_data_ready[LastWriter:FirstWriter]),
        .group_dma_write_data_o      (client_dma_write_data[LastWriter:FirstWriter]),
        .spu_regs_events_o           (spu_regs_events[LastSpu:FirstSpu]),
        .spu_regs_adds_o             (spu_regs_adds[LastSpu:FirstSpu]),
        .spu_regs_busy_o             (spu_regs_busy[LastSpu:FirstSpu]),
        .spu_regs_stream_error_o     (spu_regs_stream_error[LastSpu:FirstSpu])
    );
  end

endmodule
