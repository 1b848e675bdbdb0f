// Proof harness for the accumulator lanes: one tracked psum word against the weights issued to it
module esn_accum_lanes_formal
  import esn_pkg::*;
#(
    parameter int unsigned Streams = 4,
    parameter int unsigned Contexts = 2,
    parameter int unsigned Lanes = NumLanes,
    parameter int unsigned TrackedLane = 5,
    parameter bit CheckLaneGating = 1'b0,
    parameter int unsigned MaxWriteAge = 5
) (
    input logic                                                            clk_i,
    input logic                                                            clear_i,
    // Bundles
    input logic                                                            bundle_valid_i,
    input logic                                                            bundle_pair_end_i,
    input logic                                                            bundle_ctx_end_i,
    input ctx_slot_t                                                       bundle_ctx_i,
    input logic                                                            bundle_tile_i,
    input logic      [PsumSubBanks-1:0]                                    way_valid_i,
    input logic      [PsumSubBanks-1:0][$clog2(PsumSubBankRows)-1:0]       way_row_i,
    input logic      [PsumSubBanks-1:0][                  Streams-1:0]     way_cols_i,
    input logic      [             1:0]                                    weight_index_i,
    input logic      [PsumSubBanks-1:0][                    Lanes-1:0]     lane_mask_i,
    // Weight sets as loaded, and the lanes the proof does not follow
    input logic      [             3:0][                  Streams-1:0][7:0] weight_load_i,
    input logic      [     Streams-1:0][                    Lanes-1:0][7:0] weight_other_i,
    input logic      [       Lanes-1:0]                                    tracked_mask_load_i,
    input logic      [    Contexts-1:0]                                    realloc_i,
    // Commit reads
    input logic                                                            commit_valid_i,
    input commit_read_t                                                    commit_i
);

  localparam int unsigned RowWidth = $clog2(PsumSubBankRows);
  localparam int unsigned SubBankWidth = $clog2(PsumSubBanks);
  localparam int unsigned WeightSets = 3;
  localparam int unsigned SumWidth = WeightWidth + $clog2(MaxBundleCols);
  localparam int unsigned QueueDepth = 8;
  localparam int unsigned AgeWidth = 4;

  typedef logic signed [SumWidth-1:0] sum_t;
  typedef logic [RowWidth-1:0] row_t;
  typedef logic [SubBankWidth-1:0] sub_bank_t;

  // Saturating add written out here, apart from the package function the design uses
  function automatic psum_t clamp_add(psum_t value, sum_t add);
    logic signed [PsumWidth+1:0] wide;
    wide = $signed({{2{value[PsumWidth-1]}}, value})
        + $signed({{(PsumWidth + 2 - SumWidth) {add[SumWidth-1]}}, add});
    if (wide > $signed((PsumWidth + 2)'((1 << (PsumWidth - 1)) - 1))) begin
      return psum_t'((1 << (PsumWidth - 1)) - 1);
    end
    if (wide < -$signed((PsumWidth + 2)'(1 << (PsumWidth - 1)))) begin
      return psum_t'(1 << (PsumWidth - 1));
    end
    return wide[PsumWidth-1:0];
  endfunction

  // Reset in the first cycle only
  logic rst_n_q = 1'b0;
  always_ff @(posedge clk_i) rst_n_q <= 1'b1;

  // Tracked word, chosen by the solver and held
  ctx_slot_t tracked_ctx;
  sub_bank_t tracked_way;
  row_t      tracked_row;

  always_ff @(posedge clk_i) begin
    tracked_ctx <= tracked_ctx;
    tracked_way <= tracked_way;
    tracked_row <= tracked_row;
  end

  always_comb assume (32'(tracked_ctx) < Contexts);

  // Design
  accum_bundle_t bundle;
  logic [WeightSets-1:0] unused_sets;
  logic [$clog2(WeightSets)-1:0] lanes_weight_index;
  logic lanes_weight_free;
  logic [Streams-1:0][Lanes-1:0][WeightWidth-1:0] lanes_weights;
  logic [Lanes-1:0][PsumWidth-1:0] commit_psum;
  logic done_valid;
  ctx_slot_t done_slot;
  logic sweep_busy;
  logic [6:0] adds;

  assign bundle = '{
          valid: bundle_valid_i,
          pair_end: bundle_pair_end_i,
          ctx_end: bundle_ctx_end_i,
          ctx_slot: bundle_ctx_i,
          tile_slot: bundle_tile_i
      };

  esn_accum_lanes #(
      .WeightSets(WeightSets),
      .Streams   (Streams),
      .Contexts  (Contexts),
      .Lanes     (Lanes)
  ) u_lanes (
      .clk_i                     (clk_i),
      .rst_ni                    (rst_n_q),
      .clear_i                   (clear_i),
      .issue_lanes_bundle_i      (bundle),
      .issue_lanes_way_valid_i   (way_valid_i),
      .issue_lanes_way_row_i     (way_row_i),
      .issue_lanes_way_cols_i    (way_cols_i),
      .issue_lanes_weight_index_i(weight_index_i),
      .lane_read_data_i          (lane_mask_i),
      .lanes_issue_weight_index_o(lanes_weight_index),
      .issue_lanes_weights_i     (lanes_weights),
      .lanes_issue_weight_free_o (lanes_weight_free),
      .group_accum_commit_valid_i(commit_valid_i),
      .group_accum_commit_i      (commit_i),
      .accum_group_commit_psum_o (commit_psum),
      .accum_sched_done_valid_o  (done_valid),
      .accum_sched_done_slot_o   (done_slot),
      .accum_sched_sweep_busy_o  (sweep_busy),
      .accum_regs_adds_o         (adds)
  );

  // Issue stage: bundle shape
  logic [$clog2(PsumSubBanks*Streams+1)-1:0] bundle_cols;

  always_comb begin
    bundle_cols = '0;
    for (int way = 0; way < PsumSubBanks; way++) begin
      if (way_valid_i[way]) bundle_cols += ($bits(bundle_cols))'($countones(way_cols_i[way]));
    end
    assume (bundle_cols <= ($bits(bundle_cols))'(MaxBundleCols));
    if (way_valid_i != '0) assume (bundle_valid_i);
    if (bundle_valid_i) assume (32'(bundle_ctx_i) < Contexts);
    assume (32'(weight_index_i) < WeightSets);
    if (bundle_valid_i || commit_valid_i) assume (!sweep_busy);
    if (commit_valid_i) assume (32'(commit_i.ctx_slot) < Contexts);
  end

  // Issue stage: weight sets held from a pair's first bundle until the lanes free them. The lane
  // the proof follows comes from these registers, every other lane is free in every cycle.
  logic [3:0][Streams-1:0][WeightWidth-1:0] weight_set_q;
  logic [3:0] set_held_q;
  logic [3:0] set_closing_q;

  always_ff @(posedge clk_i) begin
    for (int set = 0; set < 4; set++) begin
      if (!rst_n_q || clear_i) begin
        set_held_q[set] <= 1'b0;
        set_closing_q[set] <= 1'b0;
      end else begin
        if (lanes_weight_free && 32'(lanes_weight_index) == set) begin
          set_held_q[set] <= 1'b0;
          set_closing_q[set] <= 1'b0;
        end
        if (bundle_valid_i && 32'(weight_index_i) == set) begin
          set_held_q[set] <= 1'b1;
          if (bundle_pair_end_i) set_closing_q[set] <= 1'b1;
        end
      end
      if (!set_held_q[set] && !(bundle_valid_i && 32'(weight_index_i) == set)) begin
        weight_set_q[set] <= weight_load_i[set];
      end
    end
  end

  // A set is issued again only after the lanes have freed it
  always_comb begin
    if (bundle_valid_i) assume (!set_closing_q[weight_index_i]);
  end

  always_comb begin
    for (int col = 0; col < Streams; col++) begin
      for (int lane = 0; lane < Lanes; lane++) begin
        lanes_weights[col][lane] = lane == TrackedLane ?
            weight_set_q[lanes_weight_index][col] : weight_other_i[col][lane];
      end
    end
  end

  // Scheduler: a context accumulates, waits for done, is committed, and is then allocated
  // again at least three cycles after its last commit read and eight after its last bundle
  typedef enum logic [1:0] {
    CtxAccumulate,
    CtxWaitDone,
    CtxCommit
  } ctx_phase_e;

  ctx_phase_e [Contexts-1:0] phase_q;
  logic [Contexts-1:0][2:0] commit_recent_q;
  logic [Contexts-1:0][7:0] bundle_recent_q;

  always_ff @(posedge clk_i) begin
    for (int ctx = 0; ctx < Contexts; ctx++) begin
      if (!rst_n_q || clear_i) begin
        phase_q[ctx] <= CtxAccumulate;
        commit_recent_q[ctx] <= '0;
        bundle_recent_q[ctx] <= '0;
      end else begin
        bundle_recent_q[ctx] <= {
          bundle_recent_q[ctx][6:0], bundle_valid_i && 32'(bundle_ctx_i) == ctx
        };
        commit_recent_q[ctx] <= {
          commit_recent_q[ctx][1:0], commit_valid_i && 32'(commit_i.ctx_slot) == ctx
        };
        unique case (phase_q[ctx])
          CtxAccumulate: begin
            if (bundle_valid_i && 32'(bundle_ctx_i) == ctx && bundle_pair_end_i
                && bundle_ctx_end_i) begin
              phase_q[ctx] <= CtxWaitDone;
            end
          end
          CtxWaitDone: begin
            if (done_valid && 32'(done_slot) == ctx) phase_q[ctx] <= CtxCommit;
          end
          default: begin
            if (realloc_i[ctx]) phase_q[ctx] <= CtxAccumulate;
          end
        endcase
      end
    end
  end

  always_comb begin
    for (int ctx = 0; ctx < Contexts; ctx++) begin
      if (bundle_valid_i && 32'(bundle_ctx_i) == ctx) assume (phase_q[ctx] == CtxAccumulate);
      if (commit_valid_i && 32'(commit_i.ctx_slot) == ctx) assume (phase_q[ctx] == CtxCommit);
      if (realloc_i[ctx]) begin
        assume (phase_q[ctx] == CtxCommit && commit_recent_q[ctx] == '0
                && bundle_recent_q[ctx] == '0 && !(commit_valid_i && 32'(commit_i.ctx_slot) == ctx));
      end
    end
  end

  // Lane masks of the tracked word: one mask per allocation of the tracked context, given with
  // every bundle that reaches the word and with its commit read
  logic [Lanes-1:0] tracked_mask_q;
  logic tracked_hit;
  logic tracked_hit_q;
  logic tracked_commit;

  assign tracked_hit = bundle_valid_i && bundle_ctx_i == tracked_ctx && way_valid_i[tracked_way]
      && way_row_i[tracked_way] == tracked_row;
  assign tracked_commit = commit_valid_i && commit_i.ctx_slot == tracked_ctx
      && commit_i.ordinal == {tracked_row, tracked_way};

  // The commit unit reads every ordinal of a context once
  logic tracked_committed_q;

  always_ff @(posedge clk_i) begin
    if (!rst_n_q || clear_i || realloc_i[tracked_ctx]) tracked_mask_q <= tracked_mask_load_i;
    tracked_hit_q <= rst_n_q && !clear_i && tracked_hit;
    if (!rst_n_q || clear_i || realloc_i[tracked_ctx]) tracked_committed_q <= 1'b0;
    else if (tracked_commit) tracked_committed_q <= 1'b1;
  end

  always_comb begin
    if (tracked_hit_q) assume (lane_mask_i[tracked_way] == tracked_mask_q);
    if (tracked_commit) assume (commit_i.lanes[Lanes-1:0] == tracked_mask_q && !tracked_committed_q);
  end

  // Hits on the tracked lane still to be written, oldest first
  sum_t [QueueDepth-1:0] pending_sum_q;
  psum_t [QueueDepth-1:0] pending_value_q;
  psum_t newest_value;
  logic [QueueDepth-1:0][AgeWidth-1:0] pending_age_q;
  logic [$clog2(QueueDepth+1)-1:0] pending_count_q;
  sum_t hit_sum;
  logic hit_push;
  psum_t reference_q;

  always_comb begin
    hit_sum = '0;
    for (int col = 0; col < Streams; col++) begin
      if (way_cols_i[tracked_way][col]) begin
        hit_sum += sum_t'($signed(weight_set_q[weight_index_i][col]));
      end
    end
  end

  assign hit_push = tracked_hit && tracked_mask_q[TrackedLane];

  // Accumulate writes seen at the psum bank's write port
  logic tracked_write;
  psum_t write_value;

  assign tracked_write = u_lanes.u_psum_bank.accum_write_enable_i[tracked_way][TrackedLane]
      && u_lanes.u_psum_bank.accum_write_ctx_i == tracked_ctx
      && u_lanes.u_psum_bank.accum_write_row_i[tracked_way] == tracked_row;
  assign write_value =
      u_lanes.u_psum_bank.accum_write_data_i[tracked_way][TrackedLane*PsumWidth+:PsumWidth];

  // Value the tracked word will hold once every pending hit is written
  always_comb begin
    newest_value = reference_q;
    for (int entry = 0; entry < QueueDepth; entry++) begin
      if (entry + 1 == int'(pending_count_q)) newest_value = pending_value_q[entry];
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_n_q || clear_i) begin
      pending_count_q <= '0;
      reference_q <= '0;
    end else begin
      for (int entry = 0; entry < QueueDepth; entry++) begin
        if (tracked_write) begin
          if (entry + 1 < QueueDepth) begin
            pending_sum_q[entry] <= pending_sum_q[entry+1];
            pending_value_q[entry] <= pending_value_q[entry+1];
            pending_age_q[entry] <= pending_age_q[entry+1] + AgeWidth'(1);
          end
        end else begin
          pending_age_q[entry] <= pending_age_q[entry] + AgeWidth'(1);
        end
      end
      if (hit_push) begin
        pending_sum_q[pending_count_q-($bits(pending_count_q))'(tracked_write)] <= hit_sum;
        pending_value_q[pending_count_q-($bits(pending_count_q))'(tracked_write)] <=
            clamp_add(newest_value, hit_sum);
        pending_age_q[pending_count_q-($bits(pending_count_q))'(tracked_write)] <= '0;
      end
      pending_count_q <= pending_count_q - ($bits(pending_count_q))'(tracked_write)
          + ($bits(pending_count_q))'(hit_push);
      if (tracked_write) reference_q <= write_value;
      if (tracked_commit && tracked_mask_q[TrackedLane]) reference_q <= '0;
    end
  end

  // Commit data two cycles after the read
  logic [1:0] commit_wait_q;
  logic [1:0] commit_tracked_q;
  psum_t [1:0] commit_expect_q;

  always_ff @(posedge clk_i) begin
    if (!rst_n_q || clear_i) begin
      commit_wait_q <= '0;
      commit_tracked_q <= '0;
    end else begin
      commit_wait_q <= {commit_wait_q[0], commit_valid_i};
      commit_tracked_q <= {commit_tracked_q[0], tracked_commit};
    end
    commit_expect_q <= {commit_expect_q[0], tracked_mask_q[TrackedLane] ? reference_q : '0};
  end

  if (!CheckLaneGating) begin : gen_sums
    // Every write of the tracked lane adds the oldest pending hit to the value written before
    always_comb begin
      if (rst_n_q && !clear_i) begin
        if (tracked_write) begin
          assert (pending_count_q != '0);
          assert (write_value == clamp_add(reference_q, pending_sum_q[0]));
        end
        // Every hit is written within MaxWriteAge cycles, one hit per cycle at most
        for (int entry = 0; entry < QueueDepth; entry++) begin
          if (entry < int'(pending_count_q)) begin
            assert (pending_age_q[entry] <= AgeWidth'(MaxWriteAge));
            if (entry > 0) assert (pending_age_q[entry] < pending_age_q[entry-1]);
          end
        end
        if (tracked_commit) assert (pending_count_q == '0);
        if (commit_wait_q[1] && commit_tracked_q[1]) begin
          assert (commit_psum[TrackedLane] == commit_expect_q[1]);
        end
      end
    end

    // Helpers for the induction, on the RAM stand-in and the sweep counter: the stored word
    // follows the reference, except while the sweep runs and in the cycle between a commit read
    // and its zero write, and a swept word is zero
    for (genvar ctx = 0; ctx < Contexts; ctx++) begin : gen_ctx
      for (genvar way = 0; way < PsumSubBanks; way++) begin : gen_way
        psum_t stored;

        assign stored = u_lanes.u_psum_bank.gen_bank[ctx].gen_sub_bank[way].u_ram.word_q[
            TrackedLane*PsumWidth+:PsumWidth];

        always_comb begin
          if (rst_n_q && !clear_i && ctx_slot_t'(ctx) == tracked_ctx
              && sub_bank_t'(way) == tracked_way) begin
            if (!sweep_busy && !(commit_tracked_q[0] && tracked_mask_q[TrackedLane])) begin
              assert (stored == reference_q);
            end
            if (sweep_busy && u_lanes.u_psum_bank.sweep_row_q > tracked_row) begin
              assert (stored == '0);
            end
          end
        end
      end
    end

    // Helpers for the induction on the commit: the zero write follows the tracked commit read
    always_comb begin
      if (rst_n_q && !clear_i && commit_tracked_q[0]) begin
        assert (tracked_committed_q && !sweep_busy);
        assert (u_lanes.u_psum_bank.zero_valid_q && u_lanes.u_psum_bank.zero_ctx_q == tracked_ctx
                && u_lanes.u_psum_bank.zero_sub_bank_q == tracked_way
                && u_lanes.u_psum_bank.zero_row_q == tracked_row
                && u_lanes.u_psum_bank.zero_lanes_q == tracked_mask_q);
        assert (phase_q[tracked_ctx] == CtxCommit);
      end
    end

    // Helpers for the induction on the pipeline: a pending hit of age a sits in stage a + 1, and
    // every stage that holds a tracked hit has it pending. A stage's ways come with its bundle,
    // and a stage's bundle has been seen by the scheduler model.
    logic [4:1] stage_hit;
    logic [4:1] stage_pending;

    always_comb begin
      stage_hit[1] = tracked_hit_q && tracked_mask_q[TrackedLane];
      stage_hit[2] = u_lanes.s2_way_valid_q[tracked_way]
          && u_lanes.s2_bundle_q.ctx_slot == tracked_ctx
          && u_lanes.s2_way_row_q[tracked_way] == tracked_row
          && u_lanes.s2_lanes_q[tracked_way][TrackedLane];
      stage_hit[3] = u_lanes.s3_way_valid_q[tracked_way]
          && u_lanes.s3_bundle_q.ctx_slot == tracked_ctx
          && u_lanes.s3_way_row_q[tracked_way] == tracked_row
          && u_lanes.s3_lanes_q[tracked_way][TrackedLane];
      stage_hit[4] = tracked_write;
      stage_pending = '0;
      for (int entry = 0; entry < QueueDepth; entry++) begin
        if (entry < int'(pending_count_q)) begin
          for (int stage = 1; stage <= 4; stage++) begin
            if (pending_age_q[entry] == AgeWidth'(stage - 1)) stage_pending[stage] = 1'b1;
          end
        end
      end
    end

    always_comb begin
      if (rst_n_q && !clear_i) begin
        assert (pending_count_q <= ($bits(pending_count_q))'(4));
        if (pending_count_q != '0) assert (pending_age_q[0] <= AgeWidth'(3));
        assert (stage_pending == stage_hit);
        assert (tracked_hit_q == (u_lanes.s1_way_valid_q[tracked_way]
                                  && u_lanes.s1_bundle_q.ctx_slot == tracked_ctx
                                  && u_lanes.s1_way_row_q[tracked_way] == tracked_row));
        if (u_lanes.s1_way_valid_q != '0) assert (u_lanes.s1_bundle_q.valid);
        if (u_lanes.s2_way_valid_q != '0) assert (u_lanes.s2_bundle_q.valid);
        if (u_lanes.s3_way_valid_q != '0) assert (u_lanes.s3_bundle_q.valid);
        if (u_lanes.s4_way_valid_q != '0) assert (u_lanes.s4_bundle_q.valid);
        if (u_lanes.s1_bundle_q.valid) assert (32'(u_lanes.s1_bundle_q.ctx_slot) < Contexts);
        if (u_lanes.s2_bundle_q.valid) assert (32'(u_lanes.s2_bundle_q.ctx_slot) < Contexts);
        if (u_lanes.s3_bundle_q.valid) assert (32'(u_lanes.s3_bundle_q.ctx_slot) < Contexts);
        if (u_lanes.s4_bundle_q.valid) assert (32'(u_lanes.s4_bundle_q.ctx_slot) < Contexts);
        if (u_lanes.done_q) assert (32'(u_lanes.done_slot_q) < Contexts);
        if (u_lanes.s1_bundle_q.valid) assert (bundle_recent_q[u_lanes.s1_bundle_q.ctx_slot][0]);
        if (u_lanes.s2_bundle_q.valid) assert (bundle_recent_q[u_lanes.s2_bundle_q.ctx_slot][1]);
        if (u_lanes.s3_bundle_q.valid) assert (bundle_recent_q[u_lanes.s3_bundle_q.ctx_slot][2]);
        if (u_lanes.s4_bundle_q.valid) assert (bundle_recent_q[u_lanes.s4_bundle_q.ctx_slot][3]);
        if (u_lanes.s2_way_valid_q[tracked_way] && u_lanes.s2_bundle_q.ctx_slot == tracked_ctx
            && u_lanes.s2_way_row_q[tracked_way] == tracked_row) begin
          assert (u_lanes.s2_lanes_q[tracked_way] == tracked_mask_q);
        end
        if (u_lanes.s3_way_valid_q[tracked_way] && u_lanes.s3_bundle_q.ctx_slot == tracked_ctx
            && u_lanes.s3_way_row_q[tracked_way] == tracked_row) begin
          assert (u_lanes.s3_lanes_q[tracked_way] == tracked_mask_q);
        end
      end
    end

    // Helpers for the induction on the values in flight: each pending hit knows the value it
    // will write, stage 3 computes it, stage 2 holds the sum and selects the value written
    // before it, and stage 1 holds the columns and a weight set that stays put until stage 2
    logic [4:1][2:0] stage_entry;
    psum_t stage2_old;
    sum_t stage1_sum;

    always_comb begin
      stage_entry = '0;
      for (int entry = 0; entry < QueueDepth; entry++) begin
        for (int stage = 1; stage <= 4; stage++) begin
          if (entry < int'(pending_count_q) && pending_age_q[entry] == AgeWidth'(stage - 1)) begin
            stage_entry[stage] = 3'(entry);
          end
        end
      end
      unique case (u_lanes.s2_forward[tracked_way][TrackedLane])
        2'd1: stage2_old = u_lanes.s3_result[tracked_way][TrackedLane];
        2'd2: stage2_old = u_lanes.s4_psum_q[tracked_way][TrackedLane];
        2'd3: stage2_old = u_lanes.s5_psum_q[tracked_way][TrackedLane];
        default: stage2_old = u_lanes.psum_read_data[tracked_way][TrackedLane];
      endcase
      stage1_sum = '0;
      for (int col = 0; col < Streams; col++) begin
        if (u_lanes.s1_way_cols_q[tracked_way][col]) begin
          stage1_sum += sum_t'($signed(weight_set_q[u_lanes.s1_weight_index_q][col]));
        end
      end
    end

    always_comb begin
      if (rst_n_q && !clear_i) begin
        for (int entry = 0; entry < QueueDepth; entry++) begin
          if (entry < int'(pending_count_q)) begin
            assert (pending_value_q[entry] == clamp_add(
                entry == 0 ? reference_q : pending_value_q[entry-1], pending_sum_q[entry]));
          end
        end
        if (stage_hit[3]) begin
          assert (u_lanes.s3_sum_q[tracked_way][TrackedLane] == pending_sum_q[stage_entry[3]]);
          assert (u_lanes.s3_result[tracked_way][TrackedLane] == pending_value_q[stage_entry[3]]);
        end
        if (stage_hit[2]) begin
          assert (u_lanes.s2_sum[tracked_way][TrackedLane] == pending_sum_q[stage_entry[2]]);
          assert (stage2_old == (stage_entry[2] == '0 ? reference_q
                                 : pending_value_q[stage_entry[2]-3'd1]));
        end
        if (stage_hit[1]) assert (stage1_sum == pending_sum_q[stage_entry[1]]);
        if (u_lanes.s1_bundle_q.valid) begin
          assert (32'(u_lanes.s1_weight_index_q) < WeightSets);
          assert (set_held_q[u_lanes.s1_weight_index_q]);
          if (set_closing_q[u_lanes.s1_weight_index_q]) assert (u_lanes.s1_bundle_q.pair_end);
        end
        if (u_lanes.s2_bundle_q.valid) begin
          assert (32'(u_lanes.s2_weight_index_q) < WeightSets);
          assert (set_held_q[u_lanes.s2_weight_index_q]);
          if (set_closing_q[u_lanes.s2_weight_index_q]) begin
            assert (u_lanes.s2_bundle_q.pair_end
                    || (u_lanes.s1_bundle_q.valid && u_lanes.s1_bundle_q.pair_end
                        && u_lanes.s1_weight_index_q == u_lanes.s2_weight_index_q));
          end
          if (u_lanes.s1_bundle_q.valid && u_lanes.s2_bundle_q.pair_end) begin
            assert (u_lanes.s1_weight_index_q != u_lanes.s2_weight_index_q);
          end
        end
      end
    end

    // Helpers for the induction on the context phases: a context's end bundle is in the pipeline
    // or its done is pending exactly while the scheduler model waits for it, no bundle of the
    // context is younger than that end bundle, and a committed context has nothing in flight
    accum_bundle_t [4:1] stage_bundle;

    always_comb begin
      stage_bundle[1] = u_lanes.s1_bundle_q;
      stage_bundle[2] = u_lanes.s2_bundle_q;
      stage_bundle[3] = u_lanes.s3_bundle_q;
      stage_bundle[4] = u_lanes.s4_bundle_q;
    end

    always_comb begin
      if (rst_n_q && !clear_i) begin
        for (int ctx = 0; ctx < Contexts; ctx++) begin
          logic [2:0] ends;
          logic end_seen;
          ends = 3'(u_lanes.done_q && 32'(u_lanes.done_slot_q) == ctx);
          end_seen = ends != '0;
          for (int stage = 4; stage >= 1; stage--) begin
            if (stage_bundle[stage].valid && 32'(stage_bundle[stage].ctx_slot) == ctx) begin
              assert (phase_q[ctx] != CtxCommit);
              if (phase_q[ctx] == CtxWaitDone) assert (!end_seen);
              if (stage_bundle[stage].pair_end && stage_bundle[stage].ctx_end) begin
                ends += 3'd1;
                end_seen = 1'b1;
              end
            end
          end
          assert (ends == (phase_q[ctx] == CtxWaitDone ? 3'd1 : 3'd0));
          assert (phase_q[ctx] != 2'd3);
        end
      end
    end

    always_comb begin
      if (rst_n_q && !clear_i && sweep_busy) assert (reference_q == '0 && pending_count_q == '0);
    end
  end else begin : gen_gating
    // The tracked word's RAM is touched only in its retained lanes, or by the zero sweep
    for (genvar ctx = 0; ctx < Contexts; ctx++) begin : gen_ctx
      for (genvar way = 0; way < PsumSubBanks; way++) begin : gen_way
        always_comb begin
          if (rst_n_q && ctx_slot_t'(ctx) == tracked_ctx && sub_bank_t'(way) == tracked_way) begin
            if (u_lanes.u_psum_bank.gen_bank[ctx].gen_sub_bank[way].u_ram.raddr_i == tracked_row) begin
              assert ((u_lanes.u_psum_bank.gen_bank[ctx].gen_sub_bank[way].u_ram.re_i
                       & ~tracked_mask_q) == '0);
            end
            if (!sweep_busy
                && u_lanes.u_psum_bank.gen_bank[ctx].gen_sub_bank[way].u_ram.waddr_i == tracked_row)
            begin
              assert ((u_lanes.u_psum_bank.gen_bank[ctx].gen_sub_bank[way].u_ram.we_i
                       & ~tracked_mask_q) == '0);
            end
          end
        end
      end
    end
  end

endmodule
