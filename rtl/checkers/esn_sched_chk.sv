// Scheduler invariants: free-slot allocation, per-group commit order, freeing
module esn_sched_chk
  import esn_pkg::*;
(
    input logic                        clk_i,
    input logic                        rst_ni,
    input logic                        core_all_clear_i,
    input logic                        seq_sched_alloc_valid_i,
    input logic                        sched_seq_alloc_ready_o,
    input ctx_job_t                    seq_sched_alloc_job_i,
    input ctx_slot_t                   sched_seq_alloc_slot_o,
    input logic      [NumContexts-1:0] sched_all_ctx_valid_o,
    input logic      [  NumGroups-1:0] sched_group_commit_valid_o,
    input ctx_slot_t [  NumGroups-1:0] sched_group_commit_slot_o,
    input logic      [  NumGroups-1:0] group_sched_commit_done_i
);

  logic alloc_fire;
  logic [31:0] alloc_count_q;
  logic [NumContexts-1:0][31:0] slot_order_q;
  logic [NumContexts-1:0][NumGroups-1:0] committed_q;
  logic [NumGroups-1:0][31:0] last_order_q;
  logic [NumGroups-1:0] any_commit_q;

  assign alloc_fire = seq_sched_alloc_valid_i && sched_seq_alloc_ready_o;

  // Allocation order and commits seen per slot
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alloc_count_q <= '0;
      slot_order_q  <= '0;
      committed_q   <= '0;
      last_order_q  <= '0;
      any_commit_q  <= '0;
    end else if (core_all_clear_i) begin
      alloc_count_q <= '0;
      slot_order_q  <= '0;
      committed_q   <= '0;
      last_order_q  <= '0;
      any_commit_q  <= '0;
    end else begin
      for (int g = 0; g < NumGroups; g++) begin
        if (group_sched_commit_done_i[g]) begin
          committed_q[sched_group_commit_slot_o[g]][g] <= 1'b1;
          last_order_q[g] <= slot_order_q[sched_group_commit_slot_o[g]];
          any_commit_q[g] <= 1'b1;
        end
      end
      if (alloc_fire) begin
        alloc_count_q <= alloc_count_q + 1;
        slot_order_q[sched_seq_alloc_slot_o] <= alloc_count_q;
        committed_q[sched_seq_alloc_slot_o] <= ~seq_sched_alloc_job_i.group_exists;
      end
    end
  end

  alloc_into_free_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    alloc_fire |-> !sched_all_ctx_valid_o[sched_seq_alloc_slot_o])
  else $error("allocation into busy slot %0d", sched_seq_alloc_slot_o);

  for (genvar g = 0; g < NumGroups; g++) begin : gen_group
    commit_done_only_when_offered :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      group_sched_commit_done_i[g] |-> sched_group_commit_valid_o[g])
    else $error("group %0d commit done without an offer", g);

    commit_offer_held :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      sched_group_commit_valid_o[g] && !group_sched_commit_done_i[g] && !core_all_clear_i
      |=> sched_group_commit_valid_o[g] && $stable(
        sched_group_commit_slot_o[g]
    ))
    else $error("group %0d commit offer dropped or changed", g);

    commit_of_valid_slot :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      sched_group_commit_valid_o[g] |-> sched_all_ctx_valid_o[sched_group_commit_slot_o[g]])
    else $error("group %0d offered free slot", g);

    commit_in_allocation_order :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      group_sched_commit_done_i[g] && any_commit_q[g]
      |-> slot_order_q[sched_group_commit_slot_o[g]] > last_order_q[g])
    else $error("group %0d commits out of allocation order", g);
  end

  for (genvar s = 0; s < NumContexts; s++) begin : gen_slot
    logic [NumGroups-1:0] commit_here;
    logic [NumGroups-1:0] committed_now;
    for (genvar g = 0; g < NumGroups; g++) begin : gen_here
      assign commit_here[g] = group_sched_commit_done_i[g]
          && (sched_group_commit_slot_o[g] == ctx_slot_t'(s));
    end
    assign committed_now = committed_q[s] | commit_here;

    slot_freed_after_all_commits :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      sched_all_ctx_valid_o[s] && !core_all_clear_i && (committed_now != '1)
      |=> sched_all_ctx_valid_o[s])
    else $error("slot %0d freed before every group committed it", s);
  end

endmodule
