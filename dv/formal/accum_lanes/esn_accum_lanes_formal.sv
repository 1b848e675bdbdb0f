// Proof harness for the accumulator lanes: one tracked psum word against the weights issued to it
module esn_accum_lanes_formal
  import esn_pkg::*;
#(
    parameter int unsigned Streams = 4,
    parameter int unsigned Contexts = 2,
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
    input lane_mask_t [PsumSubBanks-1:0]                                   lane_mask_i,
    // Weight sets as loaded, and the lanes the proof does not follow
    input logic      [             3:0][                  Streams-1:0][7:0] weight_load_i,
    input logic      [     Streams-1:0][                 NumLanes-1:0][7:0] weight_other_i,
    input lane_mask_t                                                      tracked_mask_load_i,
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
  logic [Streams-1:0][NumLanes-1:0][WeightWidth-1:0] lanes_weights;
  logic [NumLanes-1:0][PsumWidth-1:0] commit_psum;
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
      .Contexts  (Contexts)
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
      for (int lane = 0; lane < NumLanes; lane++) begin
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
  lane_mask_t tracked_mask_q;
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
    if (tracked_commit) assume (commit_i.lanes == tracked_mask_q && !tracked_committed_q);
  end

  // Hits on the tracked lane still to be written, oldest first
  sum_t [QueueDepth-1:0] pending_sum_q;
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

  always_ff @(posedge clk_i) begin
    if (!rst_n_q || clear_i) begin
      pending_count_q <= '0;
      reference_q <= '0;
    end else begin
      for (int entry = 0; entry < QueueDepth; entry++) begin
        if (tracked_write) begin
          if (entry + 1 < QueueDepth) begin
            pending_sum_q[entry] <= pending_sum_q[entry+1];
            pending_age_q[entry] <= pending_age_q[entry+1] + AgeWidth'(1);
          end
        end else begin
          pending_age_q[entry] <= pending_age_q[entry] + AgeWidth'(1);
        end
      end
      if (hit_push) begin
        pending_sum_q[pending_count_q-($bits(pending_count_q))'(tracked_write)] <= hit_sum;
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
    end else begin
      commit_wait_q <= {commit_wait_q[0], commit_valid_i};
    end
    commit_tracked_q <= {commit_tracked_q[0], tracked_commit};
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
            if (!sweep_busy && !commit_tracked_q[0]) assert (stored == reference_q);
            if (sweep_busy && u_lanes.u_psum_bank.sweep_row_q > tracked_row) begin
              assert (stored == '0);
            end
          end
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
