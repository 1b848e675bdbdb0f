// Sequencer handshakes, flush order and chain status
module esn_seq_chk
  import esn_pkg::*;
(
    input logic                        clk_i,
    input logic                        rst_ni,
    input logic                        regs_seq_start_i,
    input logic                        seq_regs_busy_o,
    input logic                        seq_regs_flushing_o,
    input logic                        seq_regs_done_o,
    input logic                        seq_regs_error_o,
    input err_code_e                   seq_regs_error_code_o,
    input logic                        seq_regs_layer_done_o,
    input logic                        seq_dma_flush_o,
    input logic                        dma_seq_idle_i,
    input logic                        dma_seq_error_i,
    input logic                        seq_all_clear_o,
    input layer_cfg_t                  seq_all_cfg_o,
    input logic                        seq_all_cfg_load_o,
    input logic        [          1:0] seq_dma_read_req_valid_o,
    input logic        [          1:0] dma_seq_read_req_ready_i,
    input dma_req_t    [          1:0] seq_dma_read_req_o,
    input logic                        seq_mbuf_load_valid_o,
    input logic                        mbuf_seq_load_ready_i,
    input mbuf_load_t                  seq_mbuf_load_o,
    input logic                        seq_sbuf_load_valid_o,
    input logic                        sbuf_seq_load_ready_i,
    input sbuf_load_t                  seq_sbuf_load_o,
    input logic        [NumGroups-1:0] seq_wfetch_cmd_valid_o,
    input logic        [NumGroups-1:0] wfetch_seq_cmd_ready_i,
    input weight_cmd_t                 seq_wfetch_cmd_o,
    input logic                        seq_sched_alloc_valid_o,
    input logic                        sched_seq_alloc_ready_i,
    input ctx_job_t                    seq_sched_alloc_job_o
);

  // The settings strobe is a single pulse, and the configuration it marks holds after it
  cfg_load_pulse :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    seq_all_cfg_load_o |=> !seq_all_cfg_load_o);
  cfg_load_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    seq_all_cfg_load_o && !seq_all_clear_o |=> $stable(
      seq_all_cfg_o
  ) || seq_all_clear_o);

  // The current configuration changes only at the settings strobe or after a clear, and the
  // strobe comes only once the layer before has completed
  logic layer_running_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      layer_running_q <= 1'b0;
    end else if (seq_all_clear_o || seq_regs_layer_done_o || !seq_regs_busy_o) begin
      layer_running_q <= 1'b0;
    end else if (seq_all_cfg_load_o) begin
      layer_running_q <= 1'b1;
    end
  end

  cfg_changes_at_load :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !$stable(seq_all_cfg_o) |-> seq_all_cfg_load_o || $past(seq_all_clear_o))
  else $error("layer configuration changed outside the settings strobe");
  cfg_load_after_layer_end :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    seq_all_cfg_load_o |-> !layer_running_q)
  else $error("settings strobe before the running layer completed");

  // The im2col proof takes output widths up to the map size only
  cfg_out_width_in_map :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    seq_all_cfg_load_o |-> 32'(seq_all_cfg_o.out_width) <= MaxMapSize)
  else $error("output width %0d loaded past the map size", seq_all_cfg_o.out_width);

  // A request is held with a stable payload until it is taken, except
  // across the clear that ends a flush
  for (genvar c = 0; c < 2; c++) begin : gen_read_req
    read_req_held :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      seq_dma_read_req_valid_o[c] && !dma_seq_read_req_ready_i[c] && !seq_all_clear_o
      |=> seq_dma_read_req_valid_o[c] && $stable(
        seq_dma_read_req_o[c]
    ))
    else $error("read request %0d dropped or changed", c);
  end

  mbuf_load_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    seq_mbuf_load_valid_o && !mbuf_seq_load_ready_i && !seq_all_clear_o
    |=> seq_mbuf_load_valid_o && $stable(
      seq_mbuf_load_o
  ))
  else $error("mask load dropped or changed");

  sbuf_load_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    seq_sbuf_load_valid_o && !sbuf_seq_load_ready_i && !seq_all_clear_o
    |=> seq_sbuf_load_valid_o && $stable(
      seq_sbuf_load_o
  ))
  else $error("window load dropped or changed");

  alloc_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    seq_sched_alloc_valid_o && !sched_seq_alloc_ready_i && !seq_all_clear_o
    |=> seq_sched_alloc_valid_o && $stable(
      seq_sched_alloc_job_o
  ))
  else $error("allocation dropped or changed");

  for (genvar g = 0; g < NumGroups; g++) begin : gen_wcmd
    wcmd_held :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      seq_wfetch_cmd_valid_o[g] && !wfetch_seq_cmd_ready_i[g] && !seq_all_clear_o
      |=> seq_wfetch_cmd_valid_o[g] && $stable(
        seq_wfetch_cmd_o
    ))
    else $error("weight command of group %0d dropped or changed", g);
  end

  wcmd_one_group :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(seq_wfetch_cmd_valid_o))
  else $error("weight command offered to several groups");

  // Window item flags
  release_all_closes_item :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    seq_sbuf_load_valid_o && seq_sbuf_load_o.release_all
    |-> seq_sbuf_load_o.release_ib && seq_sbuf_load_o.last_ib)
  else $error("release_all on an item that is not the last of its batch");

  // Timestep flags of an allocated job
  alloc_timestep_flags :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    seq_sched_alloc_valid_o
    |-> (seq_sched_alloc_job_o.first_timestep == (seq_sched_alloc_job_o.timestep == '0))
    && (seq_sched_alloc_job_o.last_timestep
        == (seq_sched_alloc_job_o.timestep + 1'b1 == seq_all_cfg_o.timesteps)))
  else $error("timestep flags of an allocation");

  // Flush order: the clear follows a flush with the DMA idle
  clear_after_flush :
  assert property (@(posedge clk_i) disable iff (!rst_ni) seq_all_clear_o |-> $past(
      seq_dma_flush_o && dma_seq_idle_i
  ))
  else $error("clear without a finished flush");

  clear_one_cycle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) seq_all_clear_o |=> !seq_all_clear_o)
  else $error("clear longer than one cycle");

  flush_while_flushing :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    seq_dma_flush_o |-> seq_regs_busy_o && seq_regs_flushing_o)
  else $error("flush outside a flushing chain");

  // Every DMA error pulse leads to a flush within three cycles, unless a flush that ends in a
  // clear is already under way. The DMA reports nothing more until that clear.
  logic [2:0] error_owed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      error_owed_q <= '0;
    end else if (seq_dma_flush_o) begin
      error_owed_q <= '0;
    end else if (dma_seq_error_i && !seq_all_clear_o && (error_owed_q == '0)) begin
      error_owed_q <= 3'd1;
    end else if ((error_owed_q != '0) && (error_owed_q != '1)) begin
      error_owed_q <= error_owed_q + 1'b1;
    end
  end

  dma_error_flushed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (error_owed_q >= 3'd3) |-> seq_dma_flush_o)
  else $error("DMA error response with no flush");

  // Chain status
  error_has_code :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    seq_regs_error_o |-> seq_regs_busy_o && (seq_regs_error_code_o != ErrNone))
  else $error("error report without a code or while idle");

  end_clears_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    seq_regs_error_o || seq_regs_done_o |=> !seq_regs_busy_o)
  else $error("busy held after the end of the chain");

  busy_falls_at_end :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    seq_regs_busy_o ##1 !seq_regs_busy_o |-> $past(
      seq_regs_error_o || seq_regs_done_o
  ))
  else $error("busy fell without done or error");

  done_with_layer :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    seq_regs_done_o |-> seq_regs_layer_done_o && !seq_regs_error_o)
  else $error("done without the last layer");

  start_only_when_idle_takes_effect :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    regs_seq_start_i && !seq_regs_busy_o |=> seq_regs_busy_o)
  else $error("START not taken");

  // A tile's contexts are allocated in timestep order, so the per-group commit order, which the
  // commit order proof shows to be the allocation order, is the timestep order of every neuron
  logic [NumTileSlots-1:0][TimestepWidth-1:0] last_timestep_q;

  always_ff @(posedge clk_i) begin
    if (seq_sched_alloc_valid_o && sched_seq_alloc_ready_i) begin
      last_timestep_q[seq_sched_alloc_job_o.tile_slot] <= seq_sched_alloc_job_o.timestep;
    end
  end

  timesteps_allocated_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    seq_sched_alloc_valid_o && sched_seq_alloc_ready_i && !seq_sched_alloc_job_o.first_timestep
    |-> seq_sched_alloc_job_o.timestep
        == last_timestep_q[seq_sched_alloc_job_o.tile_slot] + TimestepWidth'(1))
  else
    $error(
        "timestep %0d allocated after timestep %0d of its tile",
        seq_sched_alloc_job_o.timestep,
        last_timestep_q[seq_sched_alloc_job_o.tile_slot]
    );

endmodule
