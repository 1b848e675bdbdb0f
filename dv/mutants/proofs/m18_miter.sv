// Miter of esn_accum_lanes against its m18 copy, both starting from one state
module m18_miter
  import esn_pkg::*;
#(
    // As esn_accum instantiates the lanes, with the other parameters at their defaults
    parameter  int unsigned WeightSets       = 3,
    localparam int unsigned RowWidth         = $clog2(PsumSubBankRows),
    localparam int unsigned WeightIndexWidth = $clog2(WeightSets)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,
    input accum_bundle_t bundle_i,
    input logic [PsumSubBanks-1:0] way_valid_i,
    input logic [PsumSubBanks-1:0][RowWidth-1:0] way_row_i,
    input logic [PsumSubBanks-1:0][NumStreams-1:0] way_cols_i,
    input logic [WeightIndexWidth-1:0] weight_index_i,
    input logic [PsumSubBanks-1:0][NumLanes-1:0] lane_read_data_i,
    input logic [NumStreams-1:0][NumLanes-1:0][WeightWidth-1:0] weights_i,
    input logic commit_valid_i,
    input commit_read_t commit_i,
    // Bank outputs, shared by both copies
    input logic [PsumSubBanks-1:0][NumLanes*PsumWidth-1:0] bank_read_data_i,
    input logic [NumLanes-1:0][PsumWidth-1:0] bank_commit_psum_i,
    input logic bank_sweep_busy_i
);

  typedef struct packed {
    logic [WeightIndexWidth-1:0]        weight_index;
    logic                               weight_free;
    logic [NumLanes-1:0][PsumWidth-1:0] commit_psum;
    logic                               done_valid;
    ctx_slot_t                          done_slot;
    logic                               sweep_busy;
    logic [6:0]                         adds;
  } lanes_out_t;

  lanes_out_t gold_out;
  lanes_out_t gate_out;

  esn_accum_lanes #(
      .WeightSets(WeightSets)
  ) u_gold (
      .clk_i                     (clk_i),
      .rst_ni                    (rst_ni),
      .clear_i                   (clear_i),
      .issue_lanes_bundle_i      (bundle_i),
      .issue_lanes_way_valid_i   (way_valid_i),
      .issue_lanes_way_row_i     (way_row_i),
      .issue_lanes_way_cols_i    (way_cols_i),
      .issue_lanes_weight_index_i(weight_index_i),
      .lane_read_data_i          (lane_read_data_i),
      .lanes_issue_weight_index_o(gold_out.weight_index),
      .issue_lanes_weights_i     (weights_i),
      .lanes_issue_weight_free_o (gold_out.weight_free),
      .group_accum_commit_valid_i(commit_valid_i),
      .group_accum_commit_i      (commit_i),
      .accum_group_commit_psum_o (gold_out.commit_psum),
      .accum_sched_done_valid_o  (gold_out.done_valid),
      .accum_sched_done_slot_o   (gold_out.done_slot),
      .accum_sched_sweep_busy_o  (gold_out.sweep_busy),
      .accum_regs_adds_o         (gold_out.adds)
  );

  esn_accum_lanes #(
      .WeightSets(WeightSets)
  ) u_gate (
      .clk_i                     (clk_i),
      .rst_ni                    (rst_ni),
      .clear_i                   (clear_i),
      .issue_lanes_bundle_i      (bundle_i),
      .issue_lanes_way_valid_i   (way_valid_i),
      .issue_lanes_way_row_i     (way_row_i),
      .issue_lanes_way_cols_i    (way_cols_i),
      .issue_lanes_weight_index_i(weight_index_i),
      .lane_read_data_i          (lane_read_data_i),
      .lanes_issue_weight_index_o(gate_out.weight_index),
      .issue_lanes_weights_i     (weights_i),
      .lanes_issue_weight_free_o (gate_out.weight_free),
      .group_accum_commit_valid_i(commit_valid_i),
      .group_accum_commit_i      (commit_i),
      .accum_group_commit_psum_o (gate_out.commit_psum),
      .accum_sched_done_valid_o  (gate_out.done_valid),
      .accum_sched_done_slot_o   (gate_out.done_slot),
      .accum_sched_sweep_busy_o  (gate_out.sweep_busy),
      .accum_regs_adds_o         (gate_out.adds)
  );

  // Common start state
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) first_q <= 1'b0;

  `define M18_SAME(name) \
    if (first_q) assume (u_gold.name == u_gate.name); \
    assert (u_gold.name == u_gate.name);

  // Invariant that the induction closes on. Every flop but the slot ways agrees, and the way of
  // a slot agrees while the slot is valid, because the copies may differ in the way of an
  // invalid slot.
  always_comb begin
    `M18_SAME(s1_bundle_q)
    `M18_SAME(s1_weight_index_q)
    `M18_SAME(s1_way_valid_q)
    `M18_SAME(s1_way_row_q)
    `M18_SAME(s1_way_cols_q)
    `M18_SAME(s2_bundle_q)
    `M18_SAME(s2_weight_index_q)
    `M18_SAME(s2_way_valid_q)
    `M18_SAME(s2_way_row_q)
    `M18_SAME(s2_lanes_q)
    `M18_SAME(s2_slot_valid_q)
    `M18_SAME(s2_slot_col_q)
    `M18_SAME(s2_adds_q)
    `M18_SAME(s3_bundle_q)
    `M18_SAME(s3_way_valid_q)
    `M18_SAME(s3_way_row_q)
    `M18_SAME(s3_lanes_q)
    `M18_SAME(s3_psum_q)
    `M18_SAME(s3_sum_q)
    `M18_SAME(s3_forward_q)
    `M18_SAME(s4_bundle_q)
    `M18_SAME(s4_way_valid_q)
    `M18_SAME(s4_way_row_q)
    `M18_SAME(s4_lanes_q)
    `M18_SAME(s4_psum_q)
    `M18_SAME(s5_ctx_q)
    `M18_SAME(s5_way_valid_q)
    `M18_SAME(s5_way_row_q)
    `M18_SAME(s5_lanes_q)
    `M18_SAME(s5_psum_q)
    `M18_SAME(s6_psum_q)
    `M18_SAME(done_q)
    `M18_SAME(done_slot_q)
    if (first_q) assume (u_gold.s2_slot_way_q == u_gate.s2_slot_way_q);
    for (int slot = 0; slot < MaxBundleCols; slot++) begin
      if (u_gold.s2_slot_valid_q[slot]) begin
        assert (u_gold.s2_slot_way_q[slot] == u_gate.s2_slot_way_q[slot]);
      end
    end
  end

  // Outputs and bank inputs
  always_comb begin
    assert (gold_out.weight_index == gate_out.weight_index);
    assert (gold_out.weight_free == gate_out.weight_free);
    assert (gold_out.commit_psum == gate_out.commit_psum);
    assert (gold_out.done_valid == gate_out.done_valid);
    assert (gold_out.done_slot == gate_out.done_slot);
    assert (gold_out.sweep_busy == gate_out.sweep_busy);
    assert (gold_out.adds == gate_out.adds);
    assert (u_gold.u_psum_bank.rst_ni == u_gate.u_psum_bank.rst_ni);
    assert (u_gold.u_psum_bank.clear_i == u_gate.u_psum_bank.clear_i);
    assert (u_gold.u_psum_bank.accum_read_enable_i == u_gate.u_psum_bank.accum_read_enable_i);
    assert (u_gold.u_psum_bank.accum_read_ctx_i == u_gate.u_psum_bank.accum_read_ctx_i);
    assert (u_gold.u_psum_bank.accum_read_row_i == u_gate.u_psum_bank.accum_read_row_i);
    assert (u_gold.u_psum_bank.accum_write_enable_i == u_gate.u_psum_bank.accum_write_enable_i);
    assert (u_gold.u_psum_bank.accum_write_ctx_i == u_gate.u_psum_bank.accum_write_ctx_i);
    assert (u_gold.u_psum_bank.accum_write_row_i == u_gate.u_psum_bank.accum_write_row_i);
    assert (u_gold.u_psum_bank.accum_write_data_i == u_gate.u_psum_bank.accum_write_data_i);
    assert (u_gold.u_psum_bank.commit_valid_i == u_gate.u_psum_bank.commit_valid_i);
    assert (u_gold.u_psum_bank.commit_i == u_gate.u_psum_bank.commit_i);
  end

  `undef M18_SAME

endmodule

// Each copy takes its lanes from its own library and the bank stand-in from the stub library
config m18_config;
  design m18_miter;
  instance m18_miter.u_gold liblist gold stub;
  instance m18_miter.u_gate liblist gate stub;
endconfig
