// Miter of the original and the m115 pair sequencer, each with the row walker that takes its jobs
module m115_miter
  import esn_pkg::*;
  import esn_fetch_pkg::*;
(
    input logic                               clk_i,
    input logic                               rst_ni,
    input logic         [GroupIndexWidth-1:0] group_index_i,
    input logic         [  SpuIndexWidth-1:0] spu_index_i,
    input logic                               core_all_clear_i,
    input layer_cfg_t                         seq_all_cfg_i,
    input ctx_job_t     [    NumContexts-1:0] sched_all_ctx_i,
    input logic                               sbuf_fetch_item_valid_i,
    input window_item_t                       sbuf_fetch_item_i,
    input logic                               mbuf_fetch_tile_start_i,
    input logic                               mbuf_fetch_tile_slot_i,
    input logic                               mbuf_fetch_entry_valid_i,
    input logic                               mbuf_fetch_entry_slot_i,
    input logic                               wfetch_fetch_write_valid_i,
    input wbuf_write_t                        wfetch_fetch_write_i,
    input logic                               launch_fetch_tag_pop_i,
    input logic                               accum_fetch_weights_ready_i,
    input logic                               fetch_pair_item_done_i,
    input logic                               read_walker_grant_i,
    input logic                               read_walker_table_return_i,
    input logic                               read_walker_header_return_i,
    input logic                               read_walker_eop_return_i,
    input beat_t                              sbuf_fetch_read_data_i,
    input logic                               header_walker_token_return_i,
    // W-Buffer read data of both copies, see m115_ram.sv
    input beat_t                              ram_read_data_i
);

  // Outputs of one copy
  typedef struct packed {
    logic item_take;
    logic item_ack;
    logic [WbufBlocks-1:0] slot_free;
    logic tag_valid;
    pair_tag_t tag;
    logic weights_valid;
    pair_weights_t weights;
    logic item_retire;
    logic busy;
    logic job_valid;
    logic job_pop;
    logic read_valid;
    sbuf_addr_t read_addr;
    read_kind_e read_kind;
    header_op_t header_op;
    logic eop_valid;
    col_vec_t eop_mask;
    logic eop_item_end;
  } copy_out_t;

  copy_out_t gold_out;
  copy_out_t gate_out;
  pair_job_t gold_job;
  pair_job_t gate_job;

  // Original
  esn_fetch_pair u_gold_pair (
      .clk_i                      (clk_i),
      .rst_ni                     (rst_ni),
      .group_index_i              (group_index_i),
      .spu_index_i                (spu_index_i),
      .core_all_clear_i           (core_all_clear_i),
      .seq_all_cfg_i              (seq_all_cfg_i),
      .sched_all_ctx_i            (sched_all_ctx_i),
      .sbuf_fetch_item_valid_i    (sbuf_fetch_item_valid_i),
      .sbuf_fetch_item_i          (sbuf_fetch_item_i),
      .fetch_sbuf_item_take_o     (gold_out.item_take),
      .fetch_sbuf_item_ack_o      (gold_out.item_ack),
      .mbuf_fetch_tile_start_i    (mbuf_fetch_tile_start_i),
      .mbuf_fetch_tile_slot_i     (mbuf_fetch_tile_slot_i),
      .mbuf_fetch_entry_valid_i   (mbuf_fetch_entry_valid_i),
      .mbuf_fetch_entry_slot_i    (mbuf_fetch_entry_slot_i),
      .wfetch_fetch_write_valid_i (wfetch_fetch_write_valid_i),
      .wfetch_fetch_write_i       (wfetch_fetch_write_i),
      .fetch_wfetch_slot_free_o   (gold_out.slot_free),
      .fetch_launch_tag_valid_o   (gold_out.tag_valid),
      .fetch_launch_tag_o         (gold_out.tag),
      .launch_fetch_tag_pop_i     (launch_fetch_tag_pop_i),
      .fetch_accum_weights_valid_o(gold_out.weights_valid),
      .accum_fetch_weights_ready_i(accum_fetch_weights_ready_i),
      .fetch_accum_weights_o      (gold_out.weights),
      .pair_walker_job_valid_o    (gold_out.job_valid),
      .pair_walker_job_o          (gold_job),
      .walker_pair_job_pop_i      (gold_out.job_pop),
      .fetch_pair_item_done_i     (fetch_pair_item_done_i),
      .pair_fetch_item_retire_o   (gold_out.item_retire),
      .pair_fetch_busy_o          (gold_out.busy)
  );

  esn_fetch_walker u_gold_walker (
      .clk_i                       (clk_i),
      .rst_ni                      (rst_ni),
      .core_all_clear_i            (core_all_clear_i),
      .seq_all_cfg_i               (seq_all_cfg_i),
      .pair_walker_job_valid_i     (gold_out.job_valid),
      .pair_walker_job_i           (gold_job),
      .walker_pair_job_pop_o       (gold_out.job_pop),
      .walker_read_valid_o         (gold_out.read_valid),
      .walker_read_addr_o          (gold_out.read_addr),
      .walker_read_kind_o          (gold_out.read_kind),
      .read_walker_grant_i         (read_walker_grant_i),
      .read_walker_table_return_i  (read_walker_table_return_i),
      .read_walker_header_return_i (read_walker_header_return_i),
      .read_walker_eop_return_i    (read_walker_eop_return_i),
      .sbuf_fetch_read_data_i      (sbuf_fetch_read_data_i),
      .walker_header_op_o          (gold_out.header_op),
      .walker_header_eop_valid_o   (gold_out.eop_valid),
      .walker_header_eop_mask_o    (gold_out.eop_mask),
      .walker_header_eop_item_end_o(gold_out.eop_item_end),
      .header_walker_token_return_i(header_walker_token_return_i)
  );

  // Mutated
  esn_fetch_pair u_gate_pair (
      .clk_i                      (clk_i),
      .rst_ni                     (rst_ni),
      .group_index_i              (group_index_i),
      .spu_index_i                (spu_index_i),
      .core_all_clear_i           (core_all_clear_i),
      .seq_all_cfg_i              (seq_all_cfg_i),
      .sched_all_ctx_i            (sched_all_ctx_i),
      .sbuf_fetch_item_valid_i    (sbuf_fetch_item_valid_i),
      .sbuf_fetch_item_i          (sbuf_fetch_item_i),
      .fetch_sbuf_item_take_o     (gate_out.item_take),
      .fetch_sbuf_item_ack_o      (gate_out.item_ack),
      .mbuf_fetch_tile_start_i    (mbuf_fetch_tile_start_i),
      .mbuf_fetch_tile_slot_i     (mbuf_fetch_tile_slot_i),
      .mbuf_fetch_entry_valid_i   (mbuf_fetch_entry_valid_i),
      .mbuf_fetch_entry_slot_i    (mbuf_fetch_entry_slot_i),
      .wfetch_fetch_write_valid_i (wfetch_fetch_write_valid_i),
      .wfetch_fetch_write_i       (wfetch_fetch_write_i),
      .fetch_wfetch_slot_free_o   (gate_out.slot_free),
      .fetch_launch_tag_valid_o   (gate_out.tag_valid),
      .fetch_launch_tag_o         (gate_out.tag),
      .launch_fetch_tag_pop_i     (launch_fetch_tag_pop_i),
      .fetch_accum_weights_valid_o(gate_out.weights_valid),
      .accum_fetch_weights_ready_i(accum_fetch_weights_ready_i),
      .fetch_accum_weights_o      (gate_out.weights),
      .pair_walker_job_valid_o    (gate_out.job_valid),
      .pair_walker_job_o          (gate_job),
      .walker_pair_job_pop_i      (gate_out.job_pop),
      .fetch_pair_item_done_i     (fetch_pair_item_done_i),
      .pair_fetch_item_retire_o   (gate_out.item_retire),
      .pair_fetch_busy_o          (gate_out.busy)
  );

  esn_fetch_walker u_gate_walker (
      .clk_i                       (clk_i),
      .rst_ni                      (rst_ni),
      .core_all_clear_i            (core_all_clear_i),
      .seq_all_cfg_i               (seq_all_cfg_i),
      .pair_walker_job_valid_i     (gate_out.job_valid),
      .pair_walker_job_i           (gate_job),
      .walker_pair_job_pop_o       (gate_out.job_pop),
      .walker_read_valid_o         (gate_out.read_valid),
      .walker_read_addr_o          (gate_out.read_addr),
      .walker_read_kind_o          (gate_out.read_kind),
      .read_walker_grant_i         (read_walker_grant_i),
      .read_walker_table_return_i  (read_walker_table_return_i),
      .read_walker_header_return_i (read_walker_header_return_i),
      .read_walker_eop_return_i    (read_walker_eop_return_i),
      .sbuf_fetch_read_data_i      (sbuf_fetch_read_data_i),
      .walker_header_op_o          (gate_out.header_op),
      .walker_header_eop_valid_o   (gate_out.eop_valid),
      .walker_header_eop_mask_o    (gate_out.eop_mask),
      .walker_header_eop_item_end_o(gate_out.eop_item_end),
      .header_walker_token_return_i(header_walker_token_return_i)
  );

  // Jobs that agree once a null job's present bits are set aside
  function automatic logic job_same(pair_job_t gold, pair_job_t gate);
    if (gold.is_null) begin
      gold.present = '0;
      gate.present = '0;
    end
    return gold == gate;
  endfunction

  // Macros do not survive the formatter, so this block keeps its own layout
  // verilog_format: off
`define M115_PAIR(name) (u_gold_pair.name == u_gate_pair.name)
`define M115_WALKER(name) (u_gold_walker.name == u_gate_walker.name)

  // Matched state. A flop missing here can only make the induction fail, never pass.
  logic pair_same;
  logic walker_same;
  logic ram_ports_same;

  always_comb begin
    pair_same = `M115_PAIR(pair_state_q) && `M115_PAIR(item_q) && `M115_PAIR(tile_slot_q) &&
        `M115_PAIR(tile_row_first_q) && `M115_PAIR(tile_rows_q) &&
        `M115_PAIR(window_row_first_q) && `M115_PAIR(group_exists_q) &&
        `M115_PAIR(group_active_q) && `M115_PAIR(group_entries_q) && `M115_PAIR(mask_count_q) &&
        `M115_PAIR(ib_base_q) && `M115_PAIR(pp_q) && `M115_PAIR(kernel_row_q) &&
        `M115_PAIR(kernel_col_q) && `M115_PAIR(slot_q) && `M115_PAIR(read_beat_q) &&
        `M115_PAIR(return_valid_q) && `M115_PAIR(return_beat_q) &&
        `M115_PAIR(block_present_q) && `M115_PAIR(take_q) && `M115_PAIR(ack_q) &&
        `M115_PAIR(first_job_q) && `M115_PAIR(closing_q) && `M115_PAIR(closing_marked_q) &&
        `M115_PAIR(pass_slots_q) && `M115_PAIR(weight_stage_q) && `M115_PAIR(u_wbuf.valid_q) &&
        `M115_PAIR(u_weight_fifo.write_ptr_q) && `M115_PAIR(u_weight_fifo.read_ptr_q) &&
        `M115_PAIR(u_weight_fifo.count_q) && `M115_PAIR(u_tag_fifo.write_ptr_q) &&
        `M115_PAIR(u_tag_fifo.read_ptr_q) && `M115_PAIR(u_tag_fifo.count_q) &&
        `M115_PAIR(u_job_fifo.write_ptr_q) && `M115_PAIR(u_job_fifo.read_ptr_q) &&
        `M115_PAIR(u_job_fifo.count_q);
    for (int entry = 0; entry < 2; entry++) begin
      pair_same = pair_same && `M115_PAIR(u_weight_fifo.entries_q[entry]);
    end
    for (int entry = 0; entry < 4; entry++) begin
      pair_same = pair_same && `M115_PAIR(u_tag_fifo.entries_q[entry]);
    end
    // Stored jobs, whether or not they are still queued
    for (int entry = 0; entry < 2; entry++) begin
      pair_same = pair_same && job_same(u_gold_pair.u_job_fifo.entries_q[entry],
                                        u_gate_pair.u_job_fifo.entries_q[entry]);
    end

    walker_same = `M115_WALKER(walk_state_q) && `M115_WALKER(walk_row_q) &&
        `M115_WALKER(walk_y_q) && `M115_WALKER(walk_window_row_q) &&
        `M115_WALKER(line_valid_q) && `M115_WALKER(line_tag_q) && `M115_WALKER(line_q) &&
        `M115_WALKER(fill_index_q) && `M115_WALKER(tokens_used_q) &&
        `M115_WALKER(op_write_ptr_q) && `M115_WALKER(op_read_ptr_q) &&
        `M115_WALKER(op_count_q) &&
        job_same(u_gold_walker.walk_job_q, u_gate_walker.walk_job_q);
    for (int entry = 0; entry < 6; entry++) begin
      walker_same = walker_same && `M115_WALKER(ops_q[entry]);
    end

    ram_ports_same = `M115_PAIR(u_wbuf.u_ram.re_i) && `M115_PAIR(u_wbuf.u_ram.raddr_i) &&
        `M115_PAIR(u_wbuf.u_ram.we_i) && `M115_PAIR(u_wbuf.u_ram.waddr_i) &&
        `M115_PAIR(u_wbuf.u_ram.wdata_i);
  end

`undef M115_PAIR
`undef M115_WALKER
  // verilog_format: on

  // Both copies start from one state, reset and with the same contents in unreset storage
  logic first_q = 1'b1;
  always_ff @(posedge clk_i) first_q <= 1'b0;

  always_comb begin
    if (first_q) begin
      assume (!rst_ni);
      assume (pair_same && walker_same);
    end
  end

  // The walker leaves a null job at its start, so its present bits are never read. Codes 0 and
  // 1 of walk_state_e are WalkIdle and WalkStart.
  always_comb begin
    if (u_gold_walker.walk_job_q.is_null) begin
      assert (u_gold_walker.walk_state_q inside {3'd0, 3'd1});
    end
    // A row op pointer past the queue would read an undefined op in each copy
    assert (u_gold_walker.op_read_ptr_q < 3'd6 && u_gold_walker.op_write_ptr_q < 3'd6);
    assert (pair_same);
    assert (walker_same);
    assert (ram_ports_same);
    assert (gold_out == gate_out);
  end

  // Reach of the difference, checked in cover mode
  always_comb begin
    cover (gold_out.job_valid && gold_job.is_null && gold_job.present != gate_job.present);
    cover (u_gold_walker.walk_job_q.is_null && u_gold_walker.eop_issued &&
           u_gold_walker.walk_job_q.present != u_gate_walker.walk_job_q.present);
  end

endmodule

// The libraries hold the two source trees, and work holds the RAM stand-in
config m115_config;
  design m115_miter;
  instance m115_miter.u_gold_pair liblist gold work;
  instance m115_miter.u_gold_walker liblist gold work;
  instance m115_miter.u_gate_pair liblist gate work;
  instance m115_miter.u_gate_walker liblist gate work;
endconfig
