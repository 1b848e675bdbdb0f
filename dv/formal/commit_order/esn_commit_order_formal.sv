// Proof harness for commit order: the scheduler with group 0's commit unit
module esn_commit_order_formal
  import esn_pkg::*;
#(
    parameter int unsigned Contexts = 2
) (
    input logic                                                         clk_i,
    input logic                                                         clear_i,
    // Sequencer
    input logic                                                         alloc_valid_i,
    input ctx_job_t                                                     alloc_job_i,
    // SPUs and the other groups
    input logic        [     NumSpus-1:0]                               spu_done_valid_i,
    input ctx_slot_t   [     NumSpus-1:0]                               spu_done_slot_i,
    input logic        [     NumSpus-1:0]                               spu_sweep_busy_i,
    input logic        [   NumGroups-1:0]                               other_commit_done_i,
    // Mask entries, psums and the neuron unit
    input logic                                                         entry_valid_i,
    input mask_entry_t                                                  entry_i,
    input logic        [SpusPerGroup-1:0][NumLanes-1:0][PsumWidth-1:0] spu_psum_i,
    input logic                                                         neuron_ready_i
);

  localparam int unsigned TagWidth = TimestepWidth;

  // Reset in the first cycle only
  logic rst_n_q = 1'b0;
  always_ff @(posedge clk_i) rst_n_q <= 1'b1;

  // Allocation tags: every job carries its allocation count in its timestep field, so the
  // timestep order of one tile is the allocation order
  logic [TagWidth-1:0] alloc_count_q;
  ctx_job_t alloc_job;
  logic alloc_ready;
  ctx_slot_t alloc_slot;
  logic alloc_fire;

  always_comb begin
    alloc_job = alloc_job_i;
    alloc_job.timestep = alloc_count_q;
    alloc_job.group_entries[0] = alloc_job_i.group_entries[0] > EntryCountWidth'(MaxTileEntries)
        ? EntryCountWidth'(MaxTileEntries) : alloc_job_i.group_entries[0];
  end

  assign alloc_fire = alloc_valid_i && alloc_ready;

  // Design
  logic [Contexts-1:0] ctx_valid;
  ctx_job_t [Contexts-1:0] ctx_table;
  logic [NumTileSlots-1:0] tile_busy;
  logic sched_idle;
  logic [NumGroups-1:0] offer_valid;
  ctx_slot_t [NumGroups-1:0] offer_slot;
  logic [NumGroups-1:0] commit_done;
  logic commit_done_0;

  logic spu_read_valid;
  commit_read_t spu_read;
  logic beat_valid;
  logic beat_row_valid;
  logic beat_first;
  logic beat_last;
  commit_row_t beat_row;
  ctx_job_t beat_ctx;
  logic commit_idle;

  always_comb begin
    commit_done = other_commit_done_i;
    commit_done[0] = commit_done_0;
  end

  esn_sched #(
      .Contexts(Contexts)
  ) u_sched (
      .clk_i                     (clk_i),
      .rst_ni                    (rst_n_q),
      .core_all_clear_i          (clear_i),
      .seq_sched_alloc_valid_i   (alloc_valid_i),
      .sched_seq_alloc_ready_o   (alloc_ready),
      .seq_sched_alloc_job_i     (alloc_job),
      .sched_seq_alloc_slot_o    (alloc_slot),
      .sched_seq_tile_busy_o     (tile_busy),
      .sched_seq_idle_o          (sched_idle),
      .sched_all_ctx_valid_o     (ctx_valid),
      .sched_all_ctx_o           (ctx_table),
      .spu_sched_done_valid_i    (spu_done_valid_i),
      .spu_sched_done_slot_i     (spu_done_slot_i),
      .spu_sched_sweep_busy_i    (spu_sweep_busy_i),
      .sched_group_commit_valid_o(offer_valid),
      .sched_group_commit_slot_o (offer_slot),
      .group_sched_commit_done_i (commit_done)
  );

  esn_commit #(
      .Contexts(Contexts)
  ) u_commit (
      .clk_i                     (clk_i),
      .rst_ni                    (rst_n_q),
      .group_index_i             ('0),
      .core_all_clear_i          (clear_i),
      .sched_all_ctx_i           (ctx_table),
      .mbuf_group_entry_valid_i  (entry_valid_i),
      .mbuf_group_entry_i        (entry_i),
      .sched_group_commit_valid_i(offer_valid[0]),
      .sched_group_commit_slot_i (offer_slot[0]),
      .group_sched_commit_done_o (commit_done_0),
      .group_spu_commit_valid_o  (spu_read_valid),
      .group_spu_commit_o        (spu_read),
      .spu_group_commit_psum_i   (spu_psum_i),
      .commit_neuron_valid_o     (beat_valid),
      .neuron_commit_ready_i     (neuron_ready_i),
      .commit_neuron_row_valid_o (beat_row_valid),
      .commit_neuron_ctx_first_o (beat_first),
      .commit_neuron_ctx_last_o  (beat_last),
      .commit_neuron_row_o       (beat_row),
      .commit_neuron_ctx_o       (beat_ctx),
      .commit_idle_o             (commit_idle)
  );

  // The other groups' commit units finish only an offered slot
  always_comb begin
    for (int g = 1; g < NumGroups; g++) begin
      if (other_commit_done_i[g]) assume (offer_valid[g]);
    end
  end

  // Contexts that group 0 must commit, oldest first
  logic [Contexts-1:0][TagWidth-1:0] expect_tag_q;
  logic [$clog2(Contexts+1)-1:0] expect_count_q;
  logic expect_push;
  logic expect_pop;
  logic frame_open_q;

  assign expect_push = alloc_fire && alloc_job.group_exists[0];
  assign expect_pop  = beat_valid && neuron_ready_i && beat_last;

  always_ff @(posedge clk_i) begin
    if (!rst_n_q || clear_i) begin
      alloc_count_q <= '0;
      expect_count_q <= '0;
      frame_open_q <= 1'b0;
    end else begin
      if (alloc_fire) alloc_count_q <= alloc_count_q + TagWidth'(1);
      for (int entry = 0; entry < Contexts; entry++) begin
        if (expect_pop && entry + 1 < Contexts) expect_tag_q[entry] <= expect_tag_q[entry+1];
      end
      if (expect_push) begin
        expect_tag_q[expect_count_q-($bits(expect_count_q))'(expect_pop)] <= alloc_count_q;
      end
      expect_count_q <= expect_count_q - ($bits(expect_count_q))'(expect_pop)
          + ($bits(expect_count_q))'(expect_push);
      if (beat_valid && neuron_ready_i) frame_open_q <= !beat_last;
    end
  end

  // Every beat belongs to the oldest context not yet committed, and contexts leave whole
  always_comb begin
    if (rst_n_q && !clear_i) begin
      if (expect_push) assert (expect_count_q < ($bits(expect_count_q))'(Contexts));
      if (beat_valid) begin
        assert (expect_count_q != '0);
        assert (beat_ctx.timestep == expect_tag_q[0]);
        assert (beat_first == !frame_open_q);
      end
      if (commit_done_0) assert (offer_valid[0] && !frame_open_q);
    end
  end

endmodule
