// Miter of the original weight fetcher against the mutated one, on the same free inputs
module m30_miter
  import esn_pkg::*;
(
    input logic                                           clk_i,
    input logic                                           rst_ni,
    input logic                                           core_all_clear_i,
    input layer_cfg_t                                     seq_all_cfg_i,
    input logic                                           seq_wfetch_cmd_valid_i,
    input weight_cmd_t                                    seq_wfetch_cmd_i,
    input logic                                           dma_wfetch_read_req_ready_i,
    input logic                                           dma_wfetch_read_valid_i,
    input logic                                           dma_wfetch_read_last_i,
    input beat_t                                          dma_wfetch_read_data_i,
    input logic        [SpusPerGroup-1:0][WbufBlocks-1:0] spu_wfetch_slot_free_i
);

  // No contract of the callers is assumed. Every input of both copies is free in every cycle,
  // so the result covers whatever esn_core drives. Reset is only forced in the first cycle.
  logic first_q = 1'b1;
  always_ff @(posedge clk_i) first_q <= 1'b0;

  logic rst_n;
  assign rst_n = rst_ni && !first_q;

  // Outputs of both copies
  typedef struct packed {
    logic cmd_ready;
    logic idle;
    logic req_valid;
    dma_req_t req;
    logic [SpusPerGroup-1:0] write_valid;
    wbuf_write_t write;
  } wfetch_out_t;

  wfetch_out_t gold_out;
  wfetch_out_t gate_out;

  esn_wfetch u_gold (
      .clk_i                      (clk_i),
      .rst_ni                     (rst_n),
      .core_all_clear_i           (core_all_clear_i),
      .seq_all_cfg_i              (seq_all_cfg_i),
      .seq_wfetch_cmd_valid_i     (seq_wfetch_cmd_valid_i),
      .wfetch_seq_cmd_ready_o     (gold_out.cmd_ready),
      .seq_wfetch_cmd_i           (seq_wfetch_cmd_i),
      .wfetch_seq_idle_o          (gold_out.idle),
      .wfetch_dma_read_req_valid_o(gold_out.req_valid),
      .dma_wfetch_read_req_ready_i(dma_wfetch_read_req_ready_i),
      .wfetch_dma_read_req_o      (gold_out.req),
      .dma_wfetch_read_valid_i    (dma_wfetch_read_valid_i),
      .dma_wfetch_read_last_i     (dma_wfetch_read_last_i),
      .dma_wfetch_read_data_i     (dma_wfetch_read_data_i),
      .wfetch_spu_write_valid_o   (gold_out.write_valid),
      .wfetch_spu_write_o         (gold_out.write),
      .spu_wfetch_slot_free_i     (spu_wfetch_slot_free_i)
  );

  esn_wfetch u_gate (
      .clk_i                      (clk_i),
      .rst_ni                     (rst_n),
      .core_all_clear_i           (core_all_clear_i),
      .seq_all_cfg_i              (seq_all_cfg_i),
      .seq_wfetch_cmd_valid_i     (seq_wfetch_cmd_valid_i),
      .wfetch_seq_cmd_ready_o     (gate_out.cmd_ready),
      .seq_wfetch_cmd_i           (seq_wfetch_cmd_i),
      .wfetch_seq_idle_o          (gate_out.idle),
      .wfetch_dma_read_req_valid_o(gate_out.req_valid),
      .dma_wfetch_read_req_ready_i(dma_wfetch_read_req_ready_i),
      .wfetch_dma_read_req_o      (gate_out.req),
      .dma_wfetch_read_valid_i    (dma_wfetch_read_valid_i),
      .dma_wfetch_read_last_i     (dma_wfetch_read_last_i),
      .dma_wfetch_read_data_i     (dma_wfetch_read_data_i),
      .wfetch_spu_write_valid_o   (gate_out.write_valid),
      .wfetch_spu_write_o         (gate_out.write),
      .spu_wfetch_slot_free_i     (spu_wfetch_slot_free_i)
  );

  // Every flop of one copy, the unreset ones included
  `define M30_STATE(copy) { \
    copy.cmd_state_q, copy.cmd_q, copy.block_row_q, copy.run_first_q, copy.run_count_q, \
    copy.block_index_q, copy.run_beats_q, copy.req_valid_q, copy.req_addr_q, copy.req_left_q, \
    copy.req_block_q, copy.req_beat_q, copy.req_len_q, copy.outstanding_q, copy.filling_q, \
    copy.filling_clear_q, copy.ret_active_q, copy.ret_block_q, copy.ret_beat_q, \
    copy.ret_left_q, copy.write_busy_q, copy.wfetch_spu_write_valid_o, copy.wfetch_spu_write_o, \
    copy.u_runs.write_ptr_q, copy.u_runs.read_ptr_q, copy.u_runs.count_q, \
    copy.u_runs.entries_q[0], copy.u_runs.entries_q[1] \
  }

  // Request bookkeeping of the original
  // A run holds nine beats per block and its bursts start at beat 0, so the start beat plus
  // the beats still to request (those of a burst not yet accepted included) stays a multiple
  // of nine. With the start beat below nine, a burst shorter than 16 beats then ends on beat 8
  // or 17 and a full one on beats 15 to 23. The two comparisons differ only on beat 9.
  localparam logic [2:0] StateAddress = 3'd3;
  localparam logic [2:0] StateRun = 3'd4;

  logic [15:0] gold_beats_due;
  assign gold_beats_due = 16'(u_gold.req_beat_q) + 16'(u_gold.req_left_q) +
      (u_gold.req_valid_q ? 16'(u_gold.req_len_q) : 16'd0);

  // Equivalence
  // The mutated line only feeds the slot check and the filling bits, both taken only by an
  // issue, so equal flops in every cycle give equal outputs.
  always_comb begin
    if (first_q) begin
      assume (`M30_STATE(u_gold) == `M30_STATE(u_gate));
    end
    assert (`M30_STATE(u_gold) == `M30_STATE(u_gate));
    assert (gold_out == gate_out);

    if (u_gold.req_valid_q) begin
      assert (u_gold.cmd_state_q == StateRun);
      assert (u_gold.req_len_q != '0 && u_gold.req_len_q <= 5'(MaxBurstBeats));
    end
    if (u_gold.cmd_state_q == StateAddress) begin
      assert (u_gold.run_beats_q % 15'(WeightBlockBeats) == '0);
    end
    if (u_gold.cmd_state_q == StateRun) begin
      assert (u_gold.req_beat_q < 4'(WeightBlockBeats));
      assert (gold_beats_due % 16'(WeightBlockBeats) == '0);
    end
  end

  `undef M30_STATE

endmodule

// The copy under test comes from the gate library of the sby script
// verilog_format: off
config m30_config;
  design work.m30_miter;
  default liblist work;
  instance m30_miter.u_gate liblist gate;
endconfig
// verilog_format: on
