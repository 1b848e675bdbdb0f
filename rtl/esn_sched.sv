// Context scheduler. Slots are handed out 0, 1, 2, 3, 0 ... and each slot
// collects a done flag from every SPU. Every group commits the slots in
// allocation order, and a slot is freed once all four groups have committed
// it. Tile busy and idle are read straight from the slot table.
module esn_sched
  import esn_pkg::*;
#(
    parameter int unsigned Contexts = NumContexts
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic                         core_all_clear_i,
    input  logic                         seq_sched_alloc_valid_i,
    output logic                         sched_seq_alloc_ready_o,
    input  ctx_job_t                     seq_sched_alloc_job_i,
    output ctx_slot_t                    sched_seq_alloc_slot_o,
    output logic      [NumTileSlots-1:0] sched_seq_tile_busy_o,
    output logic                         sched_seq_idle_o,
    // Context table, indexed by slot
    output logic      [    Contexts-1:0] sched_all_ctx_valid_o,
    output ctx_job_t  [    Contexts-1:0] sched_all_ctx_o,
    // SPU completion and sweep
    input  logic      [     NumSpus-1:0] spu_sched_done_valid_i,
    input  ctx_slot_t [     NumSpus-1:0] spu_sched_done_slot_i,
    input  logic      [     NumSpus-1:0] spu_sched_sweep_busy_i,
    // Ordered commit per group
    output logic      [   NumGroups-1:0] sched_group_commit_valid_o,
    output ctx_slot_t [   NumGroups-1:0] sched_group_commit_slot_o,
    input  logic      [   NumGroups-1:0] group_sched_commit_done_i
);

  ctx_slot_t alloc_slot_q;
  logic [Contexts-1:0] ctx_valid_q;
  ctx_job_t [Contexts-1:0] ctx_q;
  logic [Contexts-1:0][NumSpus-1:0] spu_done_q;
  logic [Contexts-1:0][NumGroups-1:0] group_committed_q;
  ctx_slot_t [NumGroups-1:0] commit_slot_q;

  logic alloc_fire;
  logic [Contexts-1:0][NumGroups-1:0] group_commit_now;
  logic [Contexts-1:0][NumGroups-1:0] group_committed_d;
  logic [Contexts-1:0] ctx_free_now;
  logic [NumGroups-1:0] group_step;

  // Slots wrap at Contexts, which need not fill the slot field
  function automatic ctx_slot_t next_slot(ctx_slot_t slot);
    return slot == ctx_slot_t'(Contexts - 1) ? '0 : slot + 1'b1;
  endfunction

  // Allocation
  assign sched_seq_alloc_ready_o = !ctx_valid_q[alloc_slot_q] && (spu_sched_sweep_busy_i == '0);
  assign sched_seq_alloc_slot_o = alloc_slot_q;
  assign alloc_fire = seq_sched_alloc_valid_i && sched_seq_alloc_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alloc_slot_q <= '0;
    end else if (core_all_clear_i) begin
      alloc_slot_q <= '0;
    end else if (alloc_fire) begin
      alloc_slot_q <= next_slot(alloc_slot_q);
    end
  end

  // Commit offers, oldest slot each group has not passed. A group without a
  // block in the slot's job steps over it without an offer. The slot is
  // freed only once every group pointer has passed it, so a lagging pointer
  // never meets a reallocated slot out of order.
  for (genvar g = 0; g < NumGroups; g++) begin : gen_group_offer
    ctx_slot_t slot;
    logic pending;
    logic skip;

    assign slot = commit_slot_q[g];
    assign pending = ctx_valid_q[slot] && !group_committed_q[slot][g];
    assign skip = pending && !ctx_q[slot].group_exists[g];
    assign group_step[g] = group_sched_commit_done_i[g] || skip;
    assign sched_group_commit_slot_o[g] = slot;
    assign sched_group_commit_valid_o[g] = pending
        && ctx_q[slot].group_exists[g]
        && spu_done_q[slot][2*g]
        && spu_done_q[slot][2*g+1];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        commit_slot_q[g] <= '0;
      end else if (core_all_clear_i) begin
        commit_slot_q[g] <= '0;
      end else if (group_step[g]) begin
        commit_slot_q[g] <= next_slot(slot);
      end
    end
  end

  always_comb begin
    for (int s = 0; s < Contexts; s++) begin
      for (int g = 0; g < NumGroups; g++) begin
        group_commit_now[s][g] = group_step[g] && (commit_slot_q[g] == ctx_slot_t'(s));
      end
      group_committed_d[s] = group_committed_q[s] | group_commit_now[s];
      ctx_free_now[s] = ctx_valid_q[s] && (group_committed_d[s] == '1);
    end
  end

  // Slot table
  for (genvar s = 0; s < Contexts; s++) begin : gen_slot
    logic alloc_here;
    assign alloc_here = alloc_fire && (alloc_slot_q == ctx_slot_t'(s));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        ctx_valid_q[s] <= 1'b0;
        group_committed_q[s] <= '0;
      end else if (core_all_clear_i) begin
        ctx_valid_q[s] <= 1'b0;
        group_committed_q[s] <= '0;
      end else if (alloc_here) begin
        ctx_valid_q[s] <= 1'b1;
        group_committed_q[s] <= '0;
      end else if (ctx_free_now[s]) begin
        ctx_valid_q[s] <= 1'b0;
        group_committed_q[s] <= '0;
      end else begin
        group_committed_q[s] <= group_committed_d[s];
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        ctx_q[s] <= '0;
      end else if (core_all_clear_i) begin
        ctx_q[s] <= '0;
      end else if (alloc_here) begin
        ctx_q[s] <= seq_sched_alloc_job_i;
      end
    end

    // SPU done flags
    for (genvar spu = 0; spu < NumSpus; spu++) begin : gen_spu_done
      logic done_here;
      assign done_here = spu_sched_done_valid_i[spu] && (spu_sched_done_slot_i[spu] == ctx_slot_t'(s));

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          spu_done_q[s][spu] <= 1'b0;
        end else if (core_all_clear_i || alloc_here) begin
          spu_done_q[s][spu] <= 1'b0;
        end else if (done_here) begin
          spu_done_q[s][spu] <= 1'b1;
        end
      end
    end
  end

  // Status
  always_comb begin
    sched_seq_tile_busy_o = '0;
    for (int s = 0; s < Contexts; s++) begin
      if (ctx_valid_q[s]) begin
        sched_seq_tile_busy_o[ctx_q[s].tile_slot] = 1'b1;
      end
    end
  end

  assign sched_seq_idle_o = (ctx_valid_q == '0);
  assign sched_all_ctx_valid_o = ctx_valid_q;
  assign sched_all_ctx_o = ctx_q;

endmodule
