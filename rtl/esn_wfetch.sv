// Weight fetcher of one group.
// A command names a run of consecutive weight blocks of one output block.
// We read the run in bursts of up to 16 beats, each requested only when the
// W-Buffer slots it lands in are free, and steer the returning beats to the
// SPU and slot of their block. Return bookkeeping runs from a small queue of
// runs, so the next command can be requested while the last one returns.
module esn_wfetch
  import esn_pkg::*;
#(
    parameter int unsigned GroupIndex = 0
) (
    input  logic                                           clk_i,
    input  logic                                           rst_ni,
    input  logic                                           core_all_clear_i,
    input  layer_cfg_t                                     seq_all_cfg_i,
    input  logic                                           seq_wfetch_cmd_valid_i,
    output logic                                           wfetch_seq_cmd_ready_o,
    input  weight_cmd_t                                    seq_wfetch_cmd_i,
    output logic                                           wfetch_seq_idle_o,
    // DMA read client (RdWeight0 + GroupIndex)
    output logic                                           wfetch_dma_read_req_valid_o,
    input  logic                                           dma_wfetch_read_req_ready_i,
    output dma_req_t                                       wfetch_dma_read_req_o,
    input  logic                                           dma_wfetch_read_valid_i,
    input  logic                                           dma_wfetch_read_last_i,
    input  beat_t                                          dma_wfetch_read_data_i,
    // W-Buffer writes, SPU 0 and SPU 1 of the group
    output logic        [SpusPerGroup-1:0]                 wfetch_spu_write_valid_o,
    output wbuf_write_t                                    wfetch_spu_write_o,
    input  logic        [SpusPerGroup-1:0][WbufBlocks-1:0] spu_wfetch_slot_free_i
);

  // Block numbers reach (ib_first + ib_count) * k^2 <= 32 * 49
  localparam int unsigned BlockNumWidth = 11;
  localparam int unsigned BlockRowWidth = 2 * BlockWidth;
  localparam int unsigned BlockIndexWidth = BlockRowWidth + KernelPosWidth;
  localparam int unsigned RunBeatsWidth = BlockNumWidth + 4;
  localparam int unsigned BeatIndexWidth = 4;
  localparam int unsigned BurstWidth = $clog2(MaxBurstBeats + 1);
  localparam int unsigned OutstandingWidth = $clog2(MaxWeightReadsOutstanding + 1);
  localparam int unsigned RunQueueDepth = 2;
  localparam int unsigned LastBeat = WeightBlockBeats - 1;

  typedef logic [BlockNumWidth-1:0] block_num_t;
  typedef logic [BeatIndexWidth-1:0] beat_index_t;

  typedef struct packed {
    block_num_t first;
    block_num_t count;
  } run_t;

  typedef enum logic [2:0] {
    CmdIdle,
    CmdScale,
    CmdOffset,
    CmdAddress,
    CmdRun
  } cmd_state_e;

  // Command setup
  cmd_state_e                        cmd_state_q;
  weight_cmd_t                       cmd_q;
  logic        [  BlockRowWidth-1:0] block_row_q;
  block_num_t                        run_first_q;
  block_num_t                        run_count_q;
  logic        [BlockIndexWidth-1:0] block_index_q;
  logic        [  RunBeatsWidth-1:0] run_beats_q;

  logic                              queue_full;
  logic                              queue_push;
  logic                              cmd_accept;
  logic                              run_done;

  assign wfetch_seq_cmd_ready_o = (cmd_state_q == CmdIdle) && !queue_full;
  assign cmd_accept = seq_wfetch_cmd_valid_i && wfetch_seq_cmd_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmd_state_q <= CmdIdle;
    end else if (core_all_clear_i) begin
      cmd_state_q <= CmdIdle;
    end else begin
      unique case (cmd_state_q)
        CmdIdle: if (cmd_accept) cmd_state_q <= CmdScale;
        CmdScale: cmd_state_q <= CmdOffset;
        CmdOffset: cmd_state_q <= (run_count_q == '0) ? CmdIdle : CmdAddress;
        CmdAddress: cmd_state_q <= CmdRun;
        CmdRun: if (run_done) cmd_state_q <= CmdIdle;
        default: cmd_state_q <= CmdIdle;
      endcase
    end
  end

  // Run geometry, one multiply per stage
  always_ff @(posedge clk_i) begin
    if (cmd_accept) cmd_q <= seq_wfetch_cmd_i;
    if (cmd_state_q == CmdScale) begin
      block_row_q <= BlockRowWidth'(cmd_q.ob * seq_all_cfg_i.in_blocks) +
          BlockRowWidth'(cmd_q.ib_first);
      run_first_q <= block_num_t'(cmd_q.ib_first * seq_all_cfg_i.kernel_positions);
      run_count_q <= block_num_t'(cmd_q.ib_count * seq_all_cfg_i.kernel_positions);
    end
    if (cmd_state_q == CmdOffset) begin
      block_index_q <= BlockIndexWidth'(block_row_q * seq_all_cfg_i.kernel_positions);
      run_beats_q   <= {run_count_q, 3'b000} + RunBeatsWidth'(run_count_q);
    end
  end

  // Requests
  logic                               req_valid_q;
  addr_t                              req_addr_q;
  logic        [   RunBeatsWidth-1:0] req_left_q;
  block_num_t                         req_block_q;
  beat_index_t                        req_beat_q;
  logic        [      BurstWidth-1:0] req_len_q;
  logic        [OutstandingWidth-1:0] outstanding_q;

  logic        [      BurstWidth-1:0] next_len;
  logic        [                 4:0] next_end;
  logic        [                 1:0] next_extra_blocks;
  logic                               next_slots_free;
  logic                               next_issue;
  logic                               req_accept;
  logic                               read_done;
  logic        [                 4:0] after_beat;

  assign next_len = (req_left_q >= RunBeatsWidth'(MaxBurstBeats)) ? BurstWidth'(MaxBurstBeats)
                                                                   : BurstWidth'(req_left_q);

  // A burst of up to 16 beats starting at beat b of block j touches blocks
  // j .. j + (b + len - 1) / 9, which is at most j + 2.
  assign next_end = 5'(req_beat_q) + 5'(next_len) - 5'd1;
  assign next_extra_blocks = (next_end >= 5'(2 * WeightBlockBeats)) ? 2'd2 :
                             (next_end >= 5'(WeightBlockBeats)) ? 2'd1 : 2'd0;

  // Slot check
  // A slot still counts as free in its SPU while our beats are on the way,
  // because it only turns valid with beat 8. We keep our own filling bits so
  // that a block of a later run never lands on a slot whose block is still
  // in flight. The block a burst continues was checked with its first burst.
  logic [SpusPerGroup-1:0][WbufBlocks-1:0] filling_q;
  logic [SpusPerGroup-1:0][WbufBlocks-1:0] filling_set;
  logic [SpusPerGroup-1:0][WbufBlocks-1:0] filling_clear_q;

  always_comb begin
    next_slots_free = 1'b1;
    filling_set = '0;
    for (int d = 0; d < 3; d++) begin
      logic [WbufSlotWidth:0] block;
      block = req_block_q[WbufSlotWidth:0] + (WbufSlotWidth + 1)'(d);
      if (d <= int'(next_extra_blocks)) begin
        filling_set[block[0]][block[WbufSlotWidth:1]] = 1'b1;
        if (!(d == 0 && req_beat_q != '0) &&
            (!spu_wfetch_slot_free_i[block[0]][block[WbufSlotWidth:1]] ||
             filling_q[block[0]][block[WbufSlotWidth:1]])) begin
          next_slots_free = 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      filling_q <= '0;
    end else if (core_all_clear_i) begin
      filling_q <= '0;
    end else begin
      filling_q <= (filling_q & ~filling_clear_q) | (next_issue ? filling_set : '0);
    end
  end

  assign next_issue = (cmd_state_q == CmdRun) && !req_valid_q && (req_left_q != '0)
      && next_slots_free && (outstanding_q < OutstandingWidth'(MaxWeightReadsOutstanding));
  assign req_accept = req_valid_q && dma_wfetch_read_req_ready_i;
  assign run_done = (req_left_q == '0) && !req_valid_q;
  assign after_beat = 5'(req_beat_q) + 5'(req_len_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_valid_q <= 1'b0;
      req_left_q <= '0;
      outstanding_q <= '0;
    end else if (core_all_clear_i) begin
      req_valid_q <= 1'b0;
      req_left_q <= '0;
      outstanding_q <= '0;
    end else begin
      if (cmd_state_q == CmdAddress) req_left_q <= run_beats_q;
      else if (next_issue) req_left_q <= req_left_q - RunBeatsWidth'(next_len);

      if (next_issue) req_valid_q <= 1'b1;
      else if (req_accept) req_valid_q <= 1'b0;

      outstanding_q <= outstanding_q + OutstandingWidth'(req_accept) - OutstandingWidth'(read_done);
    end
  end

  // Request address and start block, advanced once a burst is accepted
  always_ff @(posedge clk_i) begin
    if (cmd_state_q == CmdAddress) begin
      req_addr_q  <= seq_all_cfg_i.weight_base + AddrWidth'({block_index_q, 7'b0})
          + AddrWidth'({block_index_q, 4'b0});
      req_block_q <= run_first_q;
      req_beat_q <= '0;
    end else if (req_accept) begin
      req_addr_q <= req_addr_q + AddrWidth'({req_len_q, 4'b0});
      if (after_beat >= 5'(2 * WeightBlockBeats)) begin
        req_block_q <= req_block_q + block_num_t'(2);
        req_beat_q  <= beat_index_t'(after_beat - 5'(2 * WeightBlockBeats));
      end else if (after_beat >= 5'(WeightBlockBeats)) begin
        req_block_q <= req_block_q + block_num_t'(1);
        req_beat_q  <= beat_index_t'(after_beat - 5'(WeightBlockBeats));
      end else begin
        req_beat_q <= beat_index_t'(after_beat);
      end
    end
    if (next_issue) req_len_q <= next_len;
  end

  assign wfetch_dma_read_req_valid_o = req_valid_q;
  assign wfetch_dma_read_req_o.addr  = req_addr_q;
  assign wfetch_dma_read_req_o.beats = DmaLenWidth'(req_len_q);

  // Run queue
  logic queue_pop;
  logic queue_valid;
  run_t queue_head;

  assign queue_push = (cmd_state_q == CmdAddress);

  esn_fifo #(
      .entry_t(run_t),
      .Depth  (RunQueueDepth)
  ) u_runs (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (core_all_clear_i),
      .push_i     (queue_push),
      .push_data_i('{first: run_first_q, count: run_count_q}),
      .pop_i      (queue_pop),
      .valid_o    (queue_valid),
      .head_o     (queue_head),
      .full_o     (queue_full),
      .count_o    ()
  );

  // Returning beats
  logic        ret_active_q;
  block_num_t  ret_block_q;
  beat_index_t ret_beat_q;
  block_num_t  ret_left_q;

  block_num_t  ret_block;
  beat_index_t ret_beat;
  block_num_t  ret_left;

  assign ret_block = ret_active_q ? ret_block_q : queue_head.first;
  assign ret_beat  = ret_active_q ? ret_beat_q : '0;
  assign ret_left  = ret_active_q ? ret_left_q : queue_head.count;
  assign queue_pop = dma_wfetch_read_valid_i && !ret_active_q;
  assign read_done = dma_wfetch_read_valid_i && dma_wfetch_read_last_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ret_active_q <= 1'b0;
    end else if (core_all_clear_i) begin
      ret_active_q <= 1'b0;
    end else if (dma_wfetch_read_valid_i) begin
      ret_active_q <= !(ret_beat == beat_index_t'(LastBeat) && ret_left == block_num_t'(1));
    end
  end

  always_ff @(posedge clk_i) begin
    if (dma_wfetch_read_valid_i) begin
      if (ret_beat == beat_index_t'(LastBeat)) begin
        ret_block_q <= ret_block + block_num_t'(1);
        ret_beat_q  <= '0;
        ret_left_q  <= ret_left - block_num_t'(1);
      end else begin
        ret_block_q <= ret_block;
        ret_beat_q  <= ret_beat + beat_index_t'(1);
        ret_left_q  <= ret_left;
      end
    end
  end

  // W-Buffer write stage
  // The write valid drives the write masks of every W-Buffer RAM tile in the group, several pF
  // that nothing buffers before placement. Our own bookkeeping therefore reads separate flops,
  // the filling clears already decoded by slot and the write stage's busy bit.
  logic write_busy_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wfetch_spu_write_valid_o <= '0;
      write_busy_q <= 1'b0;
      filling_clear_q <= '0;
    end else if (core_all_clear_i) begin
      wfetch_spu_write_valid_o <= '0;
      write_busy_q <= 1'b0;
      filling_clear_q <= '0;
    end else begin
      wfetch_spu_write_valid_o <= '0;
      write_busy_q <= dma_wfetch_read_valid_i;
      filling_clear_q <= '0;
      if (dma_wfetch_read_valid_i) begin
        wfetch_spu_write_valid_o[ret_block[0]] <= 1'b1;
        // Cleared one cycle after the write of beat 8, when the SPU shows the slot valid
        if (ret_beat == beat_index_t'(LastBeat)) begin
          filling_clear_q[ret_block[0]][ret_block[WbufSlotWidth:1]] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (dma_wfetch_read_valid_i) begin
      wfetch_spu_write_o.slot <= ret_block[WbufSlotWidth:1];
      wfetch_spu_write_o.beat <= ret_beat;
      wfetch_spu_write_o.data <= dma_wfetch_read_data_i;
    end
  end

  assign wfetch_seq_idle_o = (cmd_state_q == CmdIdle) && !queue_valid && !ret_active_q
      && (outstanding_q == '0) && !write_busy_q;

endmodule
