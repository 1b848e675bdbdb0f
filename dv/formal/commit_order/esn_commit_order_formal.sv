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

`ifdef ESN_COVER
  // Reachability: a context of two rows ends while the next one waits behind it
  always_comb begin
    cover (rst_n_q && !clear_i && expect_pop && expect_count_q == 2'd2 && beat_row_valid
           && beat_row.ordinal == ordinal_t'(1));
  end
`endif

  // Induction helpers, written for two contexts. They tie the expected queue to the
  // scheduler's slot table and the commit unit's walk.
  localparam logic [1:0] StateIdle = 2'd0;
  localparam logic [1:0] StateIssue = 2'd1;
  localparam logic [1:0] StateDrain = 2'd2;
  localparam logic [1:0] StateDone = 2'd3;
  localparam int unsigned FifoDepth = 8;
  localparam int unsigned Stages = 3 + PsumReadLatency;

  if (Contexts != 2) begin : gen_contexts_check
    $error("the commit order helpers are written for two contexts");
  end

  typedef struct packed {
    logic row_valid;
    logic ctx_first;
    logic ctx_last;
    ordinal_t ordinal;
  } item_t;

  ctx_slot_t oldest_slot;
  ctx_slot_t newest_slot;
  logic [1:0] valid_count;
  ctx_slot_t [1:0] age_slot;
  logic [1:0] state;
  ctx_slot_t group0_slot;
  logic [EntryCountWidth-1:0] walk_entries;
  logic [EntryCountWidth-1:0] walk_total;
  logic [EntryCountWidth-1:0] walk_popped;
  logic [3:0] walk_inflight;
  logic [Stages-1:0] stage_valid;
  item_t [Stages-1:0] stage_item;

  assign state = u_commit.state_q;
  assign group0_slot = u_sched.commit_slot_q[0];
  assign walk_entries = u_commit.entries_q;
  assign walk_total = walk_entries == '0 ? EntryCountWidth'(1) : walk_entries;
  assign walk_inflight = u_commit.inflight;
  assign walk_popped = u_commit.ordinal_q - EntryCountWidth'(walk_inflight)
      - EntryCountWidth'(u_commit.fifo_count);

  // Stages from the youngest to the oldest
  always_comb begin
    stage_valid[0] = u_commit.lookup_valid_q;
    stage_item[0] = u_commit.lookup_item_q;
    stage_valid[1] = u_commit.spu_valid_q;
    stage_item[1] = u_commit.spu_read_q.item;
    for (int stage = 0; stage < PsumReadLatency; stage++) begin
      stage_valid[2+stage] = u_commit.wait_valid_q[stage];
      stage_item[2+stage] = u_commit.wait_read_q[stage].item;
    end
    stage_valid[Stages-1] = u_commit.reduce_valid_q;
    stage_item[Stages-1] = u_commit.reduce_read_q.item;
  end

  // Valid slots from the oldest: the slot to be allocated next is the oldest when both are valid
  always_comb begin
    oldest_slot = u_sched.alloc_slot_q;
    newest_slot = u_sched.alloc_slot_q ^ ctx_slot_t'(1);
    valid_count = 2'(ctx_valid[oldest_slot]) + 2'(ctx_valid[newest_slot]);
    age_slot[0] = valid_count == 2'd2 ? oldest_slot : newest_slot;
    age_slot[1] = newest_slot;
  end

  function automatic logic item_flags_ok(item_t item, logic [EntryCountWidth-1:0] ordinal,
                                         logic [EntryCountWidth-1:0] entries);
    return item.ordinal == ordinal_t'(ordinal) && item.row_valid == (entries != '0)
        && item.ctx_first == (ordinal == '0)
        && item.ctx_last == (entries == '0 || ordinal == entries - EntryCountWidth'(1));
  endfunction

  always_comb begin
    if (rst_n_q) begin
      // Slot table
      assert (32'(u_sched.alloc_slot_q) < Contexts);
      if (ctx_valid[oldest_slot]) assert (ctx_valid[newest_slot]);
      if (ctx_valid[newest_slot]) begin
        assert (ctx_table[newest_slot].timestep == alloc_count_q - TagWidth'(1));
      end
      if (ctx_valid[oldest_slot]) begin
        assert (ctx_table[oldest_slot].timestep == alloc_count_q - TagWidth'(2));
      end
      for (int slot = 0; slot < Contexts; slot++) begin
        if (ctx_valid[slot]) begin
          assert (ctx_table[slot].group_entries[0] <= EntryCountWidth'(MaxTileEntries));
        end else begin
          assert (u_sched.group_committed_q[slot] == '0);
        end
      end

      // Each group has committed a prefix of the valid slots and points just past it
      for (int g = 0; g < NumGroups; g++) begin
        ctx_slot_t pointer;
        logic [1:0] committed;
        pointer = u_sched.commit_slot_q[g];
        committed = '0;
        for (int age = 0; age < 2; age++) begin
          if (2'(age) < valid_count) committed[age] = u_sched.group_committed_q[age_slot[age]][g];
        end
        assert (32'(pointer) < Contexts);
        if (committed[1]) assert (committed[0]);
        if (valid_count == 2'd0 || committed[valid_count-2'd1]) begin
          assert (pointer == u_sched.alloc_slot_q);
        end else if (committed[0]) begin
          assert (pointer == age_slot[1]);
        end else begin
          assert (pointer == age_slot[0]);
        end
      end

      // The commit walk
      if (state == StateIdle) begin
        assert (walk_inflight == '0 && u_commit.fifo_count == '0 && !frame_open_q);
      end else begin
        assert (u_commit.slot_q == group0_slot && ctx_valid[group0_slot]);
        assert (!u_sched.group_committed_q[group0_slot][0]);
        assert (u_commit.ctx_q == ctx_table[group0_slot]);
        assert (u_commit.ctx_q.group_exists[0]);
        assert (walk_entries == u_commit.ctx_q.group_entries[0]);
        assert (u_sched.spu_done_q[group0_slot][0] && u_sched.spu_done_q[group0_slot][1]);
        if (state == StateDone) begin
          assert (walk_inflight == '0 && u_commit.fifo_count == '0 && !frame_open_q);
          assert (u_commit.ordinal_q == walk_total);
        end else begin
          if (state == StateIssue) assert (u_commit.ordinal_q < walk_total);
          else assert (u_commit.ordinal_q == walk_total);
          assert (32'(walk_inflight) + 32'(u_commit.fifo_count) <= FifoDepth);
          assert (EntryCountWidth'(walk_inflight) + EntryCountWidth'(u_commit.fifo_count)
                  <= u_commit.ordinal_q);
          assert (frame_open_q == (walk_popped != '0));
        end
      end
      begin
        logic [EntryCountWidth-1:0] ordinal;
        ordinal = u_commit.ordinal_q;
        for (int stage = 0; stage < Stages; stage++) begin
          if (stage_valid[stage]) begin
            ordinal = ordinal - EntryCountWidth'(1);
            assert (item_flags_ok(stage_item[stage], ordinal, walk_entries));
          end
        end
      end

      // Output queue
      assert (u_commit.u_rows.count_q <= 4'(FifoDepth));
      assert (u_commit.u_rows.write_ptr_q
              == u_commit.u_rows.read_ptr_q + 3'(u_commit.u_rows.count_q));
      for (int index = 0; index < FifoDepth; index++) begin
        if (4'(index) < u_commit.u_rows.count_q) begin
          item_t item;
          item.row_valid = u_commit.u_rows.entries_q[u_commit.u_rows.read_ptr_q+3'(index)].row_valid;
          item.ctx_first = u_commit.u_rows.entries_q[u_commit.u_rows.read_ptr_q+3'(index)].ctx_first;
          item.ctx_last = u_commit.u_rows.entries_q[u_commit.u_rows.read_ptr_q+3'(index)].ctx_last;
          item.ordinal =
              u_commit.u_rows.entries_q[u_commit.u_rows.read_ptr_q+3'(index)].row.ordinal;
          assert (item_flags_ok(item, walk_popped + EntryCountWidth'(index), walk_entries));
        end
      end

      // Expected queue: the valid slots group 0 has not committed and has a block in, oldest
      // first, apart from the one whose last beat has left
      begin
        logic [$bits(expect_count_q)-1:0] listed;
        listed = '0;
        for (int age = 0; age < 2; age++) begin
          if (2'(age) < valid_count && !u_sched.group_committed_q[age_slot[age]][0]
              && ctx_table[age_slot[age]].group_exists[0]
              && !(state == StateDone && age_slot[age] == group0_slot)) begin
            assert (listed < expect_count_q);
            assert (expect_tag_q[listed[0]] == ctx_table[age_slot[age]].timestep);
            listed = listed + 1'b1;
          end
        end
        assert (listed == expect_count_q);
      end
    end
  end

endmodule
