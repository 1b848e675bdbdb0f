// Read-modify-write lanes of the accumulator, one per psum sub-bank. Lane masks arrive one
// cycle after issue and psums one cycle later, and the weight adder tree and the saturating
// accumulate take one stage each before the write. Writes still in flight are forwarded, so
// repeated hits on one row accumulate exactly.
module esn_accum_lanes
  import esn_pkg::*;
#(
    parameter  int unsigned WeightSets       = 3,
    parameter  int unsigned Streams          = NumStreams,
    parameter  int unsigned Contexts         = NumContexts,
    parameter  int unsigned Lanes            = NumLanes,
    localparam int unsigned RowWidth         = $clog2(PsumSubBankRows),
    localparam int unsigned WeightIndexWidth = $clog2(WeightSets)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,
    // Bundle from the issue stage, and its lane masks one cycle later
    input accum_bundle_t issue_lanes_bundle_i,
    input logic [PsumSubBanks-1:0] issue_lanes_way_valid_i,
    input logic [PsumSubBanks-1:0][RowWidth-1:0] issue_lanes_way_row_i,
    input logic [PsumSubBanks-1:0][Streams-1:0] issue_lanes_way_cols_i,
    input logic [WeightIndexWidth-1:0] issue_lanes_weight_index_i,
    input logic [PsumSubBanks-1:0][Lanes-1:0] lane_read_data_i,
    // Weight set read by the adder trees, and its release
    output logic [WeightIndexWidth-1:0] lanes_issue_weight_index_o,
    input logic [Streams-1:0][Lanes-1:0][WeightWidth-1:0] issue_lanes_weights_i,
    output logic lanes_issue_weight_free_o,
    // Commit reads
    input logic group_accum_commit_valid_i,
    input commit_read_t group_accum_commit_i,
    output logic [Lanes-1:0][PsumWidth-1:0] accum_group_commit_psum_o,
    // Status
    output logic accum_sched_done_valid_o,
    output ctx_slot_t accum_sched_done_slot_o,
    output logic accum_sched_sweep_busy_o,
    output logic [6:0] accum_regs_adds_o
);

  localparam int unsigned SubBankWidth = $clog2(PsumSubBanks);
  localparam int unsigned ColIndexWidth = $clog2(Streams);
  localparam int unsigned ColCountWidth = $clog2(Streams + 1);
  localparam int unsigned WeightSumWidth = WeightWidth + $clog2(MaxBundleCols);

  typedef logic [RowWidth-1:0] row_t;
  typedef logic [SubBankWidth-1:0] sub_bank_t;
  typedef logic [ColIndexWidth-1:0] col_index_t;
  typedef logic [ColCountWidth-1:0] col_count_t;
  typedef logic [WeightIndexWidth-1:0] weight_index_t;
  typedef logic signed [WeightSumWidth-1:0] weight_sum_t;
  typedef logic [Lanes-1:0] lane_bits_t;
  typedef logic [Lanes-1:0][PsumWidth-1:0] psum_row_t;

  // Position of the n-th set column, n below MaxBundleCols
  function automatic col_index_t nth_col(logic [Streams-1:0] cols, col_count_t n);
    col_index_t result;
    col_count_t count;
    result = '0;
    count  = '0;
    for (int col = 0; col < Streams; col++) begin
      if (cols[col]) begin
        if (count == n) begin
          result = col_index_t'(col);
        end
        count = count + col_count_t'(1);
      end
    end
    return result;
  endfunction

  // Stage 1: lane masks arrive, psum reads, column slots
  accum_bundle_t                                  s1_bundle_q;
  weight_index_t                                  s1_weight_index_q;
  logic          [ PsumSubBanks-1:0]              s1_way_valid_q;
  row_t          [ PsumSubBanks-1:0]              s1_way_row_q;
  logic          [ PsumSubBanks-1:0][Streams-1:0] s1_way_cols_q;
  lane_bits_t    [ PsumSubBanks-1:0]              s1_lanes;
  lane_bits_t    [ PsumSubBanks-1:0]              psum_read_enable;
  logic          [MaxBundleCols-1:0]              s1_slot_valid;
  col_index_t    [MaxBundleCols-1:0]              s1_slot_col;
  sub_bank_t     [MaxBundleCols-1:0]              s1_slot_way;
  logic          [              6:0]              s1_adds;

  // Stage 2 to 6 registers, declared here for the forwarding compares
  accum_bundle_t                                  s2_bundle_q;
  weight_index_t                                  s2_weight_index_q;
  logic          [ PsumSubBanks-1:0]              s2_way_valid_q;
  row_t          [ PsumSubBanks-1:0]              s2_way_row_q;
  lane_bits_t    [ PsumSubBanks-1:0]              s2_lanes_q;
  logic          [MaxBundleCols-1:0]              s2_slot_valid_q;
  col_index_t    [MaxBundleCols-1:0]              s2_slot_col_q;
  sub_bank_t     [MaxBundleCols-1:0]              s2_slot_way_q;
  logic          [              6:0]              s2_adds_q;

  accum_bundle_t                                  s3_bundle_q;
  logic          [ PsumSubBanks-1:0]              s3_way_valid_q;
  row_t          [ PsumSubBanks-1:0]              s3_way_row_q;
  lane_bits_t    [ PsumSubBanks-1:0]              s3_lanes_q;
  psum_row_t     [ PsumSubBanks-1:0]              s3_psum_q;
  weight_sum_t   [ PsumSubBanks-1:0][  Lanes-1:0] s3_sum_q;

  accum_bundle_t                                  s4_bundle_q;
  logic          [ PsumSubBanks-1:0]              s4_way_valid_q;
  row_t          [ PsumSubBanks-1:0]              s4_way_row_q;
  lane_bits_t    [ PsumSubBanks-1:0]              s4_lanes_q;
  psum_row_t     [ PsumSubBanks-1:0]              s4_psum_q;

  ctx_slot_t                                      s5_ctx_q;
  logic          [ PsumSubBanks-1:0]              s5_way_valid_q;
  row_t          [ PsumSubBanks-1:0]              s5_way_row_q;
  lane_bits_t    [ PsumSubBanks-1:0]              s5_lanes_q;
  psum_row_t     [ PsumSubBanks-1:0]              s5_psum_q;

  psum_row_t     [ PsumSubBanks-1:0]              s6_psum_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_bundle_q    <= '0;
      s1_way_valid_q <= '0;
    end else if (clear_i) begin
      s1_bundle_q    <= '0;
      s1_way_valid_q <= '0;
    end else begin
      s1_way_valid_q <= issue_lanes_way_valid_i;
      if (issue_lanes_bundle_i.valid) begin
        s1_bundle_q <= issue_lanes_bundle_i;
      end else begin
        s1_bundle_q.valid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue_lanes_bundle_i.valid) begin
      s1_weight_index_q <= issue_lanes_weight_index_i;
      s1_way_row_q <= issue_lanes_way_row_i;
      s1_way_cols_q <= issue_lanes_way_cols_i;
    end
  end

  assign s1_lanes = lane_read_data_i;

  // A row that stage 4 writes in this cycle is not read. The value comes from stage 6 later.
  for (genvar sub_bank = 0; sub_bank < PsumSubBanks; sub_bank++) begin : gen_psum_read
    assign psum_read_enable[sub_bank] = !s1_way_valid_q[sub_bank] ? '0
        : s1_lanes[sub_bank] & ~(s4_way_valid_q[sub_bank]
                                 && s4_bundle_q.ctx_slot == s1_bundle_q.ctx_slot
                                 && s4_way_row_q[sub_bank] == s1_way_row_q[sub_bank]
                                 ? s4_lanes_q[sub_bank] : '0);
  end

  // Column slots are handed out in sub-bank order
  always_comb begin
    col_count_t [PsumSubBanks-1:0] way_count;
    col_count_t                    slot_start;
    logic       [             9:0] adds;

    s1_slot_valid = '0;
    s1_slot_col   = '0;
    s1_slot_way   = '0;
    slot_start    = '0;
    adds          = '0;
    for (int way = 0; way < PsumSubBanks; way++) begin
      way_count[way] = s1_way_valid_q[way] ? col_count_t'($countones(s1_way_cols_q[way])) : '0;
      for (int slot = 0; slot < MaxBundleCols; slot++) begin
        for (int rank = 0; rank < MaxBundleCols; rank++) begin
          if (col_count_t'(rank) < way_count[way]
              && slot_start + col_count_t'(rank) == col_count_t'(slot)) begin
            s1_slot_valid[slot] = 1'b1;
            s1_slot_col[slot]   = nth_col(s1_way_cols_q[way], col_count_t'(rank));
            s1_slot_way[slot]   = sub_bank_t'(way);
          end
        end
      end
      slot_start = slot_start + way_count[way];
      adds = adds + 10'(way_count[way]) * 10'($countones(s1_lanes[way]));
    end
    s1_adds = adds[6:0];
  end

  // Stage 2: psums arrive, weight select and adder tree
  psum_row_t   [PsumSubBanks-1:0]            psum_read_data;
  weight_sum_t [PsumSubBanks-1:0][Lanes-1:0] s2_sum;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_bundle_q    <= '0;
      s2_way_valid_q <= '0;
      s2_adds_q      <= '0;
    end else if (clear_i) begin
      s2_bundle_q    <= '0;
      s2_way_valid_q <= '0;
      s2_adds_q      <= '0;
    end else begin
      s2_way_valid_q <= s1_way_valid_q;
      s2_adds_q      <= s1_adds;
      if (s1_bundle_q.valid) begin
        s2_bundle_q <= s1_bundle_q;
      end else begin
        s2_bundle_q.valid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (s1_bundle_q.valid) begin
      s2_weight_index_q <= s1_weight_index_q;
      s2_way_row_q      <= s1_way_row_q;
      s2_lanes_q        <= s1_lanes;
      s2_slot_valid_q   <= s1_slot_valid;
      s2_slot_col_q     <= s1_slot_col;
      s2_slot_way_q     <= s1_slot_way;
    end
  end

  assign lanes_issue_weight_free_o  = s2_bundle_q.valid && s2_bundle_q.pair_end;
  assign lanes_issue_weight_index_o = s2_weight_index_q;

  always_comb begin
    logic [MaxBundleCols-1:0][Lanes-1:0][WeightWidth-1:0] slot_weights;

    for (int slot = 0; slot < MaxBundleCols; slot++) begin
      slot_weights[slot] = issue_lanes_weights_i[s2_slot_col_q[slot]];
    end
    for (int way = 0; way < PsumSubBanks; way++) begin
      for (int lane = 0; lane < Lanes; lane++) begin
        s2_sum[way][lane] = '0;
        for (int slot = 0; slot < MaxBundleCols; slot++) begin
          if (s2_slot_valid_q[slot] && s2_slot_way_q[slot] == sub_bank_t'(way)) begin
            s2_sum[way][lane] = s2_sum[way][lane] +
                weight_sum_t'($signed(slot_weights[slot][lane]));
          end
        end
      end
    end
  end

  // A stage 1 read misses the writes of the next three cycles, so we choose the youngest of them
  // per lane one stage early and register the choice. The pipeline never stalls, so stages 3 to
  // 5 now are stages 4 to 6 when the choice is used.
  logic [PsumSubBanks-1:0][Lanes-1:0][1:0] s2_forward;

  always_comb begin
    for (int way = 0; way < PsumSubBanks; way++) begin
      for (int lane = 0; lane < Lanes; lane++) begin
        s2_forward[way][lane] = 2'd0;
        if (s5_way_valid_q[way] && s5_ctx_q == s2_bundle_q.ctx_slot
            && s5_way_row_q[way] == s2_way_row_q[way] && s5_lanes_q[way][lane]) begin
          s2_forward[way][lane] = 2'd3;
        end
        if (s4_way_valid_q[way] && s4_bundle_q.ctx_slot == s2_bundle_q.ctx_slot
            && s4_way_row_q[way] == s2_way_row_q[way] && s4_lanes_q[way][lane]) begin
          s2_forward[way][lane] = 2'd2;
        end
        if (s3_way_valid_q[way] && s3_bundle_q.ctx_slot == s2_bundle_q.ctx_slot
            && s3_way_row_q[way] == s2_way_row_q[way] && s3_lanes_q[way][lane]) begin
          s2_forward[way][lane] = 2'd1;
        end
      end
    end
  end

  // Stage 3: saturating accumulate
  logic      [PsumSubBanks-1:0][Lanes-1:0][1:0] s3_forward_q;
  psum_row_t [PsumSubBanks-1:0]                 s3_result;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s3_bundle_q    <= '0;
      s3_way_valid_q <= '0;
    end else if (clear_i) begin
      s3_bundle_q    <= '0;
      s3_way_valid_q <= '0;
    end else begin
      s3_way_valid_q <= s2_way_valid_q;
      if (s2_bundle_q.valid) begin
        s3_bundle_q <= s2_bundle_q;
      end else begin
        s3_bundle_q.valid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (s2_bundle_q.valid) begin
      s3_way_row_q <= s2_way_row_q;
      s3_lanes_q   <= s2_lanes_q;
      s3_psum_q    <= psum_read_data;
      s3_sum_q     <= s2_sum;
      s3_forward_q <= s2_forward;
    end
  end

  always_comb begin
    psum_t old_psum;
    for (int way = 0; way < PsumSubBanks; way++) begin
      for (int lane = 0; lane < Lanes; lane++) begin
        case (s3_forward_q[way][lane])
          2'd1:    old_psum = s4_psum_q[way][lane];
          2'd2:    old_psum = s5_psum_q[way][lane];
          2'd3:    old_psum = s6_psum_q[way][lane];
          default: old_psum = s3_psum_q[way][lane];
        endcase
        s3_result[way][lane] = sat_add24(old_psum, psum_t'(s3_sum_q[way][lane]));
      end
    end
  end

  // Stage 4: psum write
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s4_bundle_q    <= '0;
      s4_way_valid_q <= '0;
    end else if (clear_i) begin
      s4_bundle_q    <= '0;
      s4_way_valid_q <= '0;
    end else begin
      s4_way_valid_q <= s3_way_valid_q;
      if (s3_bundle_q.valid) begin
        s4_bundle_q <= s3_bundle_q;
      end else begin
        s4_bundle_q.valid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (s3_bundle_q.valid) begin
      s4_way_row_q <= s3_way_row_q;
      s4_lanes_q   <= s3_lanes_q;
      s4_psum_q    <= s3_result;
    end
  end

  lane_bits_t [PsumSubBanks-1:0] psum_write_enable;

  for (genvar sub_bank = 0; sub_bank < PsumSubBanks; sub_bank++) begin : gen_psum_write
    assign psum_write_enable[sub_bank] = s4_way_valid_q[sub_bank] ? s4_lanes_q[sub_bank] : '0;
  end

  // Stages 5 and 6: written rows kept for forwarding
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s5_way_valid_q <= '0;
    end else if (clear_i) begin
      s5_way_valid_q <= '0;
    end else begin
      s5_way_valid_q <= s4_way_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s4_bundle_q.valid) begin
      s5_ctx_q     <= s4_bundle_q.ctx_slot;
      s5_way_row_q <= s4_way_row_q;
      s5_lanes_q   <= s4_lanes_q;
      s5_psum_q    <= s4_psum_q;
    end
    if (s5_way_valid_q != '0) begin
      s6_psum_q <= s5_psum_q;
    end
  end

  // Psum banks
  esn_psum_bank #(
      .Contexts(Contexts),
      .Lanes   (Lanes)
  ) u_psum_bank (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .clear_i             (clear_i),
      .accum_read_enable_i (psum_read_enable),
      .accum_read_ctx_i    (s1_bundle_q.ctx_slot),
      .accum_read_row_i    (s1_way_row_q),
      .accum_read_data_o   (psum_read_data),
      .accum_write_enable_i(psum_write_enable),
      .accum_write_ctx_i   (s4_bundle_q.ctx_slot),
      .accum_write_row_i   (s4_way_row_q),
      .accum_write_data_i  (s4_psum_q),
      .commit_valid_i      (group_accum_commit_valid_i),
      .commit_i            (group_accum_commit_i),
      .commit_psum_o       (accum_group_commit_psum_o),
      .sweep_busy_o        (accum_sched_sweep_busy_o)
  );

  // Context done, one cycle after the last write of the context
  logic      done_q;
  ctx_slot_t done_slot_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_q      <= 1'b0;
      done_slot_q <= '0;
    end else if (clear_i) begin
      done_q      <= 1'b0;
      done_slot_q <= '0;
    end else begin
      done_q <= s4_bundle_q.valid && s4_bundle_q.pair_end && s4_bundle_q.ctx_end;
      if (s4_bundle_q.valid && s4_bundle_q.pair_end && s4_bundle_q.ctx_end) begin
        done_slot_q <= s4_bundle_q.ctx_slot;
      end
    end
  end

  assign accum_sched_done_valid_o = done_q;
  assign accum_sched_done_slot_o  = done_slot_q;
  assign accum_regs_adds_o        = s2_adds_q;

endmodule
