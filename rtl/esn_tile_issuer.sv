// Issue side of the sequencer. It takes one tile at a time from the tiler,
// waits for the tile slot, requests the tile's masks and walks its batches
// while they load.
// Each batch allocates its contexts first and then sends one window load per
// input block and context, preceded by the weight commands of a streamed
// layer. A streamed batch holds two timesteps, so that each weight block is
// read once for both, and a resident batch holds one.
module esn_tile_issuer
  import esn_pkg::*;
(
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  logic                             seq_issuer_clear_i,
    input  layer_cfg_t                       seq_issuer_cfg_i,
    input  logic                             seq_issuer_start_i,
    output logic                             issuer_seq_issued_o,
    // Cut tiles
    input  logic                             tiler_issuer_tile_valid_i,
    output logic                             issuer_tiler_tile_ready_o,
    input  mbuf_load_t                       tiler_issuer_tile_i,
    input  logic        [     PassWidth-1:0] tiler_issuer_pass_i,
    input  logic                             tiler_issuer_first_tile_i,
    input  logic                             tiler_issuer_last_tile_i,
    input  logic                             tiler_issuer_last_pass_i,
    input  logic        [    CoordWidth-1:0] tiler_issuer_window_row_first_i,
    input  logic        [WindowRowWidth-1:0] tiler_issuer_window_rows_i,
    input  logic                             tiler_issuer_tables_sent_i,
    // Tile masks
    output logic                             issuer_mbuf_load_valid_o,
    input  logic                             mbuf_issuer_load_ready_i,
    output mbuf_load_t                       issuer_mbuf_load_o,
    input  logic                             mbuf_issuer_load_done_i,
    // Window loads
    output logic                             issuer_sbuf_load_valid_o,
    input  logic                             sbuf_issuer_load_ready_i,
    output sbuf_load_t                       issuer_sbuf_load_o,
    // Weight commands
    output logic        [     NumGroups-1:0] issuer_wfetch_cmd_valid_o,
    input  logic        [     NumGroups-1:0] wfetch_issuer_cmd_ready_i,
    output weight_cmd_t                      issuer_wfetch_cmd_o,
    // Context allocation
    output logic                             issuer_sched_alloc_valid_o,
    input  logic                             sched_issuer_alloc_ready_i,
    output ctx_job_t                         issuer_sched_alloc_job_o,
    input  ctx_slot_t                        sched_issuer_alloc_slot_i,
    input  logic        [  NumTileSlots-1:0] sched_issuer_tile_busy_i
);

  localparam int unsigned GroupWidth = $clog2(NumGroups);

  typedef enum logic [3:0] {
    IssIdle,
    IssWeightFirst,
    IssWeightPass,
    IssMaskWait,
    IssMaskReq,
    IssMaskDone,
    IssAlloc,
    IssWeightIb,
    IssLoad,
    IssDone
  } iss_state_e;

  layer_cfg_t cfg;
  assign cfg = seq_issuer_cfg_i;

  iss_state_e iss_state_q, iss_state_d;

  mbuf_load_t cur_tile_q;
  logic [PassWidth-1:0] cur_pass_q;
  logic cur_last_tile_q;
  logic cur_last_pass_q;
  logic [CoordWidth-1:0] cur_window_row_first_q;
  logic [WindowRowWidth-1:0] cur_window_rows_q;
  logic tile_pop;
  logic tile_slot_q;
  logic [TimestepWidth-1:0] t0_q;
  logic batch_pair;
  logic batch_last;
  logic [TimestepWidth-1:0] batch_step;
  addr_t batch_t_stride;
  logic alloc_ctx_q;
  ctx_slot_t [BatchContexts-1:0] ctx_slot_q;
  logic [BlockWidth-1:0] ib_q;
  logic last_ib;
  logic item_ctx_q;
  logic item_release_ib;
  addr_t t_base_q;
  addr_t [BatchContexts-1:0] region_q;
  logic [NumGroups-1:0] wcmd_pending_q;
  logic [NumGroups-1:0] wcmd_onehot;
  logic [GroupWidth-1:0] wcmd_group;
  logic wcmd_fire;
  logic mask_pending_q;
  logic started_q;
  logic weights_first_q;
  logic [NumGroups-1:0] first_pass_exists;
  logic mask_fire;
  logic alloc_fire;
  logic load_fire;
  logic batch_start;
  logic [NumGroups-1:0] ib_cmd_groups;
  ctx_job_t job;

  assign issuer_tiler_tile_ready_o = (iss_state_q == IssIdle) && !weights_first_q;
  assign tile_pop = tiler_issuer_tile_valid_i && issuer_tiler_tile_ready_o;
  // One timestep per resident batch, so that each context closes and commits while the next
  // one computes, where two interleaved timesteps would both close at the batch end
  assign batch_step = cfg.weights_resident ? TimestepWidth'(1) : TimestepWidth'(BatchContexts);
  assign batch_t_stride = cfg.weights_resident ? cfg.in_t_stride : (cfg.in_t_stride << 1);
  assign batch_pair = !cfg.weights_resident && ((t0_q + 1'b1) < cfg.timesteps);
  assign batch_last = ((t0_q + batch_step) >= cfg.timesteps);
  assign last_ib = (({1'b0, ib_q} + 1'b1) == cfg.in_blocks);
  assign item_release_ib = !batch_pair || item_ctx_q;

  always_comb begin
    for (int g = 0; g < NumGroups; g++) begin
      ib_cmd_groups[g] = cur_tile_q.group_exists[g] && (cur_tile_q.group_entries[g] != '0);
    end
  end

  // Weight commands go out one group at a time, lowest group first
  always_comb begin
    wcmd_onehot = '0;
    wcmd_group  = '0;
    for (int g = NumGroups - 1; g >= 0; g--) begin
      if (wcmd_pending_q[g]) begin
        wcmd_group = GroupWidth'(g);
      end
    end
    if (wcmd_pending_q != '0) begin
      wcmd_onehot[wcmd_group] = 1'b1;
    end
  end

  // The first pass of a resident layer has blocks 0 to 3, one per group
  always_comb begin
    for (int g = 0; g < NumGroups; g++) begin
      first_pass_exists[g] = ((BlockWidth + 1)'(g) < cfg.out_blocks);
    end
  end

  assign issuer_wfetch_cmd_valid_o = ((iss_state_q == IssWeightFirst)
      || (iss_state_q == IssWeightPass) || (iss_state_q == IssWeightIb)) ? wcmd_onehot : '0;
  assign issuer_wfetch_cmd_o.ob = (iss_state_q == IssWeightFirst) ? BlockWidth'(wcmd_group)
      : cur_tile_q.group_ob[wcmd_group];
  assign issuer_wfetch_cmd_o.ib_first = (iss_state_q == IssWeightIb) ? ib_q : '0;
  assign issuer_wfetch_cmd_o.ib_count = (iss_state_q == IssWeightIb) ? (BlockWidth + 1)'(1)
      : cfg.in_blocks;
  assign wcmd_fire = (issuer_wfetch_cmd_valid_o & wfetch_issuer_cmd_ready_i) != '0;

  // Mask load
  assign issuer_mbuf_load_valid_o = (iss_state_q == IssMaskReq);
  assign issuer_mbuf_load_o.tile_slot = tile_slot_q;
  assign issuer_mbuf_load_o.tile_row_first = cur_tile_q.tile_row_first;
  assign issuer_mbuf_load_o.tile_rows = cur_tile_q.tile_rows;
  assign issuer_mbuf_load_o.group_exists = cur_tile_q.group_exists;
  assign issuer_mbuf_load_o.group_ob = cur_tile_q.group_ob;
  assign issuer_mbuf_load_o.group_entries = cur_tile_q.group_entries;
  assign issuer_mbuf_load_o.group_ordinal_base = cur_tile_q.group_ordinal_base;
  assign mask_fire = issuer_mbuf_load_valid_o && mbuf_issuer_load_ready_i;

  // Context allocation
  always_comb begin
    job = '0;
    job.pass = cur_pass_q;
    job.tile_slot = tile_slot_q;
    job.tile_row_first = cur_tile_q.tile_row_first;
    job.tile_rows = cur_tile_q.tile_rows;
    job.window_row_first = cur_window_row_first_q;
    job.window_rows = cur_window_rows_q;
    job.timestep = t0_q + TimestepWidth'(alloc_ctx_q);
    job.first_timestep = (job.timestep == '0);
    job.last_timestep = ((job.timestep + 1'b1) == cfg.timesteps);
    job.last_tile = cur_last_tile_q;
    job.group_exists = cur_tile_q.group_exists;
    job.group_entries = cur_tile_q.group_entries;
    job.group_ordinal_base = cur_tile_q.group_ordinal_base;
  end

  assign issuer_sched_alloc_valid_o = (iss_state_q == IssAlloc);
  assign issuer_sched_alloc_job_o = job;
  assign alloc_fire = issuer_sched_alloc_valid_o && sched_issuer_alloc_ready_i;

  // Window loads
  assign issuer_sbuf_load_valid_o = (iss_state_q == IssLoad);
  assign issuer_sbuf_load_o.ctx_slot = ctx_slot_q[item_ctx_q];
  assign issuer_sbuf_load_o.ib = ib_q;
  assign issuer_sbuf_load_o.last_ib = last_ib;
  assign issuer_sbuf_load_o.release_ib = item_release_ib;
  assign issuer_sbuf_load_o.release_all = cur_last_tile_q && batch_last && last_ib && item_release_ib;
  assign issuer_sbuf_load_o.region = region_q[item_ctx_q];
  assign issuer_sbuf_load_o.window_row_first = cur_window_row_first_q;
  assign issuer_sbuf_load_o.window_rows = cur_window_rows_q;
  assign load_fire = issuer_sbuf_load_valid_o && sbuf_issuer_load_ready_i;

  // Window loads go out while the tile's masks still load. The SPUs hold each item until its
  // tile's mask entries are in.
  assign batch_start = (iss_state_q == IssMaskDone)
      || (load_fire && item_release_ib && last_ib && !batch_last);

  always_comb begin
    iss_state_d = iss_state_q;
    unique case (iss_state_q)
      // The first pass's resident weights need only the descriptor, so they are requested
      // while the tiler still waits for the row pointer tables. They follow the table requests,
      // because the DMA returns beats in request order.
      IssIdle: begin
        if (weights_first_q && tiler_issuer_tables_sent_i) begin
          iss_state_d = IssWeightFirst;
        end else if (tile_pop) begin
          iss_state_d = IssMaskWait;
        end
      end
      IssWeightFirst: begin
        if (wcmd_fire && ((wcmd_pending_q & ~wcmd_onehot) == '0)) begin
          iss_state_d = IssIdle;
        end
      end
      IssWeightPass: begin
        if (wcmd_fire && ((wcmd_pending_q & ~wcmd_onehot) == '0)) begin
          iss_state_d = IssMaskDone;
        end
      end
      IssMaskWait: begin
        if (!sched_issuer_tile_busy_i[tile_slot_q]) begin
          iss_state_d = IssMaskReq;
        end
      end
      // The weights of a resident pass are requested after the first tile's masks, so the
      // masks and the first windows are not queued behind a whole pass of weight reads
      IssMaskReq: begin
        if (mask_fire) begin
          iss_state_d = (wcmd_pending_q != '0) ? IssWeightPass : IssMaskDone;
        end
      end
      IssMaskDone: begin
        if (batch_start) begin
          iss_state_d = IssAlloc;
        end
      end
      IssAlloc: begin
        if (alloc_fire && (!batch_pair || alloc_ctx_q)) begin
          if (!cfg.weights_resident && (ib_cmd_groups != '0)) begin
            iss_state_d = IssWeightIb;
          end else begin
            iss_state_d = IssLoad;
          end
        end
      end
      IssWeightIb: begin
        if (wcmd_fire && ((wcmd_pending_q & ~wcmd_onehot) == '0)) begin
          iss_state_d = IssLoad;
        end
      end
      IssLoad: begin
        if (load_fire && item_release_ib) begin
          if (!last_ib) begin
            if (!cfg.weights_resident && (ib_cmd_groups != '0)) begin
              iss_state_d = IssWeightIb;
            end
          end else if (!batch_last) begin
            iss_state_d = IssAlloc;
          end else if (cur_last_tile_q && cur_last_pass_q) begin
            iss_state_d = IssDone;
          end else begin
            iss_state_d = IssIdle;
          end
        end
      end
      IssDone: iss_state_d = IssDone;
      default: iss_state_d = IssIdle;
    endcase
    if (seq_issuer_start_i) begin
      iss_state_d = IssIdle;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      iss_state_q <= IssIdle;
    end else if (seq_issuer_clear_i) begin
      iss_state_q <= IssIdle;
    end else begin
      iss_state_q <= iss_state_d;
    end
  end

  assign issuer_seq_issued_o = (iss_state_q == IssDone) && !mask_pending_q;

  // Issuer counters and addresses
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tile_slot_q <= 1'b0;
      t0_q <= '0;
      alloc_ctx_q <= 1'b0;
      ctx_slot_q <= '0;
      ib_q <= '0;
      item_ctx_q <= 1'b0;
      t_base_q <= '0;
      region_q <= '0;
      wcmd_pending_q <= '0;
      mask_pending_q <= 1'b0;
      started_q <= 1'b0;
      weights_first_q <= 1'b0;
    end else if (seq_issuer_clear_i || seq_issuer_start_i) begin
      tile_slot_q <= 1'b0;
      t0_q <= '0;
      alloc_ctx_q <= 1'b0;
      ctx_slot_q <= '0;
      ib_q <= '0;
      item_ctx_q <= 1'b0;
      t_base_q <= '0;
      region_q <= '0;
      wcmd_pending_q <= '0;
      mask_pending_q <= 1'b0;
      started_q <= seq_issuer_start_i && !seq_issuer_clear_i;
      weights_first_q <= 1'b0;
    end else begin
      // The configuration is complete one cycle after the start
      started_q <= 1'b0;
      if (started_q && cfg.weights_resident) begin
        weights_first_q <= 1'b1;
        wcmd_pending_q  <= first_pass_exists;
      end
      if (iss_state_q == IssWeightFirst) begin
        weights_first_q <= 1'b0;
      end

      // Tile start
      if (tile_pop) begin
        t0_q <= '0;
        t_base_q <= cfg.in_base;
        if (cfg.weights_resident && tiler_issuer_first_tile_i && (tiler_issuer_pass_i != '0)) begin
          wcmd_pending_q <= tiler_issuer_tile_i.group_exists;
        end
      end

      // Masks
      if (mask_fire) begin
        mask_pending_q <= 1'b1;
      end else if (mbuf_issuer_load_done_i) begin
        mask_pending_q <= 1'b0;
      end

      if (alloc_fire) begin
        ctx_slot_q[alloc_ctx_q] <= sched_issuer_alloc_slot_i;
        alloc_ctx_q <= 1'b1;
        if (!batch_pair || alloc_ctx_q) begin
          wcmd_pending_q <= cfg.weights_resident ? '0 : ib_cmd_groups;
        end
      end

      if (wcmd_fire) begin
        wcmd_pending_q <= wcmd_pending_q & ~wcmd_onehot;
      end

      if (load_fire) begin
        region_q[item_ctx_q] <= region_q[item_ctx_q] + cfg.in_ib_stride;
        item_ctx_q <= !item_release_ib;
        if (item_release_ib) begin
          if (!last_ib) begin
            ib_q <= ib_q + 1'b1;
            wcmd_pending_q <= cfg.weights_resident ? '0 : ib_cmd_groups;
          end else if (batch_last) begin
            tile_slot_q <= !tile_slot_q;
          end else begin
            t0_q <= t0_q + batch_step;
          end
        end
      end

      // Batch start, after the item update so that the new regions win
      if (batch_start) begin
        alloc_ctx_q <= 1'b0;
        region_q[0] <= t_base_q;
        region_q[1] <= t_base_q + cfg.in_t_stride;
        t_base_q <= t_base_q + batch_t_stride;
        ib_q <= '0;
        item_ctx_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (tile_pop) begin
      cur_tile_q <= tiler_issuer_tile_i;
      cur_pass_q <= tiler_issuer_pass_i;
      cur_last_tile_q <= tiler_issuer_last_tile_i;
      cur_last_pass_q <= tiler_issuer_last_pass_i;
      cur_window_row_first_q <= tiler_issuer_window_row_first_i;
      cur_window_rows_q <= tiler_issuer_window_rows_i;
    end
  end

endmodule
