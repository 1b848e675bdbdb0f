// Checks on the commit unit: scheduler handshake, output order and FIFO bounds
module esn_commit_chk
  import esn_pkg::*;
(
    input logic              clk_i,
    input logic              rst_ni,
    input logic              core_all_clear_i,
    input logic              sched_group_commit_valid_i,
    input ctx_slot_t         sched_group_commit_slot_i,
    input logic              group_sched_commit_done_o,
    input logic              group_spu_commit_valid_o,
    input logic              commit_busy_i,
    input logic              commit_neuron_valid_o,
    input logic              neuron_commit_ready_i,
    input logic              commit_neuron_row_valid_o,
    input logic              commit_neuron_ctx_first_o,
    input logic              commit_neuron_ctx_last_o,
    input commit_row_t       commit_neuron_row_o,
    input logic        [3:0] fifo_count_i,
    input logic        [3:0] inflight_i
);

  localparam int unsigned FifoDepth = 8;

  done_while_offered :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      group_sched_commit_done_o |-> sched_group_commit_valid_i)
  else $error("commit done without an offered slot");

  offer_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni || core_all_clear_i)
      sched_group_commit_valid_i && !group_sched_commit_done_o |=> sched_group_commit_valid_i &&
      $stable(
      sched_group_commit_slot_i
  ))
  else $error("offered slot withdrawn before its commit was done");

  // The scheduler must move on at once, or the slot would be committed twice
  offer_moves_on :
  assert property (@(posedge clk_i) disable iff (!rst_ni || core_all_clear_i)
      group_sched_commit_done_o |=> !(sched_group_commit_valid_i &&
      sched_group_commit_slot_i == $past(
      sched_group_commit_slot_i
  )))
  else $error("slot offered again after its commit was done");

  psum_read_in_commit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) group_spu_commit_valid_o |-> commit_busy_i)
  else $error("psum read outside a commit");

  fifo_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      32'(fifo_count_i) + 32'(inflight_i) <= FifoDepth)
  else $error("commit FIFO can overflow: %0d queued, %0d in flight", fifo_count_i, inflight_i);

  row_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni || core_all_clear_i)
      commit_neuron_valid_o && !neuron_commit_ready_i |=> commit_neuron_valid_o &&
      $stable(
      {commit_neuron_row_valid_o, commit_neuron_ctx_first_o, commit_neuron_ctx_last_o,
               commit_neuron_row_o}
  ))
  else $error("committed row changed under backpressure");

  // Ordinals leave in order, from 0, within one context
  logic open_q;
  ordinal_t next_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || core_all_clear_i) begin
      open_q <= 1'b0;
      next_q <= '0;
    end else if (commit_neuron_valid_o && neuron_commit_ready_i) begin
      context_framing :
      assert (commit_neuron_ctx_first_o == !open_q)
      else $error("context start flag out of place");
      if (commit_neuron_row_valid_o) begin
        ordinal_order :
        assert (commit_neuron_row_o.ordinal == (commit_neuron_ctx_first_o ? '0 : next_q))
        else
          $error(
              "ordinal %0d committed, %0d expected",
              commit_neuron_row_o.ordinal,
              commit_neuron_ctx_first_o ? '0 : next_q
          );
        next_q <= commit_neuron_row_o.ordinal + 1'b1;
      end else begin
        empty_context_framing :
        assert (commit_neuron_ctx_first_o && commit_neuron_ctx_last_o)
        else $error("beat without a row inside a context");
      end
      open_q <= !commit_neuron_ctx_last_o;
    end
  end

endmodule
