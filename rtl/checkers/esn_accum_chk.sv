// Checks on the accumulator: lane gating, sweep, bank ownership and handshakes
module esn_accum_chk
  import esn_pkg::*;
#(
    parameter  int unsigned StageCount = 5,
    parameter  int unsigned Window     = 5,
    localparam int unsigned RowWidth   = $clog2(PsumSubBankRows)
) (
    input logic                                           clk_i,
    input logic                                           rst_ni,
    input logic                                           core_all_clear_i,
    input logic                                           mbuf_accum_entry_valid_i,
    input logic                                           entry_tile_slot,
    input ordinal_t                                       entry_ordinal,
    input lane_mask_t                                     entry_lanes,
    input logic                                           filter_accum_valid_i,
    input logic                                           accum_filter_ready_o,
    input logic          [  IssueWidth-1:0]               filter_accum_event_valid_i,
    input psum_event_t   [  IssueWidth-1:0]               filter_accum_event_i,
    input logic                                           filter_accum_pair_end_i,
    input pair_tag_t                                      filter_accum_tag_i,
    input logic                                           fetch_accum_weights_valid_i,
    input logic                                           accum_fetch_weights_ready_o,
    input pair_weights_t                                  fetch_accum_weights_i,
    input logic                                           group_accum_commit_valid_i,
    input ctx_slot_t                                      commit_ctx_slot,
    input logic                                           sweep_busy,
    input logic                                           issue,
    input logic          [      Window-1:0]               issue_take,
    input logic          [      Window-1:0]               issue_take_part,
    input logic          [      Window-1:0]               queue_has_event,
    input logic          [      Window-1:0]               queue_pair_end,
    input ordinal_t      [      Window-1:0]               queue_ordinal,
    input logic                                           issue_pair_end,
    input logic          [PsumSubBanks-1:0]               issue_way_valid,
    input logic          [PsumSubBanks-1:0][RowWidth-1:0] issue_way_row,
    input col_vec_t      [PsumSubBanks-1:0]               issue_way_cols,
    input logic                                           weight_free,
    input logic                                           s2_valid,
    input logic                                           s2_pair_end,
    input logic          [             3:0]               queue_count_q,
    input logic          [             1:0]               push_count,
    input logic                                           s1_tile_slot,
    input logic          [PsumSubBanks-1:0]               s1_way_valid,
    input logic          [PsumSubBanks-1:0][RowWidth-1:0] s1_way_row,
    input lane_mask_t    [PsumSubBanks-1:0]               psum_read_enable,
    input logic                                           s4_tile_slot,
    input logic          [PsumSubBanks-1:0]               s4_way_valid,
    input logic          [PsumSubBanks-1:0][RowWidth-1:0] s4_way_row,
    input lane_mask_t    [PsumSubBanks-1:0]               psum_write_enable,
    input logic          [  StageCount-1:0]               stage_valid,
    input ctx_slot_t     [  StageCount-1:0]               stage_ctx_slot,
    input accum_bundle_t                                  issue_bundle,
    input logic          [             1:0]               issue_weight_index,
    input logic          [             1:0]               lanes_weight_index,
    input logic                                           lanes_weight_free,
    input logic                                           weight_pending,
    input col_vec_t                                       head_col_valid,
    input col_vec_t                                       issue_col_valid,
    input lane_mask_t    [PsumSubBanks-1:0]               lane_read_data,
    input ordinal_t                                       commit_ordinal,
    input lane_mask_t                                     commit_lanes,
    input logic                                           done_valid,
    input ctx_slot_t                                      done_slot
);

  // Shadow of the lane-mask store
  lane_mask_t shadow_lanes_q[NumTileSlots][MaxTileEntries];
  logic [NumTileSlots-1:0][MaxTileEntries-1:0] shadow_known_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shadow_known_q <= '0;
    end else if (mbuf_accum_entry_valid_i) begin
      shadow_known_q[entry_tile_slot][entry_ordinal] <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (mbuf_accum_entry_valid_i) begin
      shadow_lanes_q[entry_tile_slot][entry_ordinal] <= entry_lanes;
    end
  end

  // A pruned lane never touches its buffer
  for (genvar way = 0; way < PsumSubBanks; way++) begin : gen_way
    ordinal_t read_ordinal;
    ordinal_t write_ordinal;
    assign read_ordinal  = {s1_way_row[way], 2'(way)};
    assign write_ordinal = {s4_way_row[way], 2'(way)};

    pruned_lane_not_read :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !s1_way_valid[way] || (shadow_known_q[s1_tile_slot][read_ordinal]
        && (psum_read_enable[way] & ~shadow_lanes_q[s1_tile_slot][read_ordinal]) == '0))
    else
      $error(
          "read of pruned lanes %h at ordinal %0d (tile %0d known %0d lanes %h)",
          psum_read_enable[way],
          read_ordinal,
          s1_tile_slot,
          shadow_known_q[s1_tile_slot][read_ordinal],
          shadow_lanes_q[s1_tile_slot][read_ordinal]
      );

    pruned_lane_not_written :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !s4_way_valid[way] || (shadow_known_q[s4_tile_slot][write_ordinal]
        && (psum_write_enable[way] & ~shadow_lanes_q[s4_tile_slot][write_ordinal]) == '0))
    else $error("write of pruned lanes %h at ordinal %0d", psum_write_enable[way], write_ordinal);

    idle_way_quiet :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        (s1_way_valid[way] || psum_read_enable[way] == '0)
        && (s4_way_valid[way] || psum_write_enable[way] == '0));
  end

  // No accumulate while the banks are swept
  no_accumulate_in_sweep :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !sweep_busy || (!issue && psum_read_enable == '0 && psum_write_enable == '0));

  // Commit and accumulate never share a bank
  logic [NumContexts-1:0] bank_in_flight;

  always_comb begin
    bank_in_flight = '0;
    for (int stage = 0; stage < StageCount; stage++) begin
      if (stage_valid[stage]) begin
        bank_in_flight[stage_ctx_slot[stage]] = 1'b1;
      end
    end
  end

  commit_bank_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !group_accum_commit_valid_i || !bank_in_flight[commit_ctx_slot])
  else $error("commit of context %0d while it accumulates", commit_ctx_slot);

  no_commit_in_sweep :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(sweep_busy && group_accum_commit_valid_i));

  // Bundle rules at issue
  logic        [Window-1:0] window_present;
  logic        [Window-1:0] window_used;
  logic        [Window-1:0] window_before_end;
  int unsigned              bundle_cols;

  always_comb begin
    logic open;
    open = 1'b1;
    for (int position = 0; position < Window; position++) begin
      window_present[position]    = 4'(position) < queue_count_q;
      window_used[position]       = issue_take[position] || issue_take_part[position];
      window_before_end[position] = open;
      open                        = open && !(window_present[position] && queue_pair_end[position]);
    end
    bundle_cols = 0;
    for (int way = 0; way < PsumSubBanks; way++) begin
      if (issue_way_valid[way]) bundle_cols += $countones(issue_way_cols[way]);
    end
  end

  // At most four weights per lane per cycle
  bundle_cols_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !issue || bundle_cols <= MaxBundleCols)
  else $error("bundle of %0d columns", bundle_cols);

  // Only queued entries are used, an entry whole or in part, and only one entry in part
  bundle_takes_queued :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (window_used & ~window_present) == '0 && (issue_take & issue_take_part) == '0
      && $onehot0(
      issue_take_part
  ) && (issue || window_used == '0));

  // Every event leaves on the way of its sub-bank, at the row of its ordinal, and a part
  // always carries columns
  for (genvar position = 0; position < Window; position++) begin : gen_window
    event_on_its_way :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !(issue_take_part[position] || (issue_take[position] && queue_has_event[position]
          && issue_way_valid[queue_ordinal[position][1:0]]))
        || (issue_way_valid[queue_ordinal[position][1:0]]
            && issue_way_row[queue_ordinal[position][1:0]] == queue_ordinal[position][OrdinalWidth-1:2]
            && issue_way_cols[queue_ordinal[position][1:0]] != '0));

    // A bundle ends at a pair end, so a tail never meets the next pair's events
    bundle_within_pair :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !window_used[position] || window_before_end[position]);

    // Hits of one psum row stay in order: an event is used only when no earlier queued event
    // of its sub-bank stays behind
    for (genvar earlier = 0; earlier < position; earlier++) begin : gen_earlier
      sub_bank_order :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          !(window_used[position] && queue_has_event[position] && queue_has_event[earlier]
            && queue_ordinal[earlier][1:0] == queue_ordinal[position][1:0]
            && !issue_take[earlier]));
    end

    // The pair end goes with the pair's last columns, after every earlier entry
    pair_end_last :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !(issue_take[position] && queue_pair_end[position])
        || (issue_take_part == '0 && &issue_take[position:0]));
  end

  bundle_pair_end_taken :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !issue || issue_pair_end == ((issue_take & queue_pair_end) != '0));

  // A weight set is released only by the last bundle of its pair
  weight_free_at_pair_end :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !weight_free || (s2_valid && s2_pair_end));

  // Event queue room
  queue_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(filter_accum_valid_i && accum_filter_ready_o) || queue_count_q + 4'(push_count) <= 4'd8);

  // Handshakes hold until taken
  filter_valid_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni || core_all_clear_i)
      filter_accum_valid_i && !accum_filter_ready_o |=> filter_accum_valid_i);

  filter_data_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni || core_all_clear_i)
      filter_accum_valid_i && !accum_filter_ready_o |=>
      $stable(
      filter_accum_event_valid_i
  ) && $stable(
      filter_accum_event_i
  ) && $stable(
      filter_accum_pair_end_i
  ) && $stable(
      filter_accum_tag_i
  ));

  weights_valid_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni || core_all_clear_i)
      fetch_accum_weights_valid_i && !accum_fetch_weights_ready_o |=> fetch_accum_weights_valid_i);

  weights_data_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni || core_all_clear_i)
      fetch_accum_weights_valid_i && !accum_fetch_weights_ready_o |=>
      $stable(
      fetch_accum_weights_i
  ));

  // What the lanes proof assumes of the issue stage and the scheduler

  // Bundle shape
  ways_need_bundle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      issue_way_valid != '0 |-> issue_bundle.valid);

  // Weight sets: a set is issued again only after the lanes have freed it
  logic [3:0] set_closing_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      set_closing_q <= '0;
    end else if (core_all_clear_i) begin
      set_closing_q <= '0;
    end else begin
      if (lanes_weight_free) set_closing_q[lanes_weight_index] <= 1'b0;
      if (issue_bundle.valid && issue_bundle.pair_end) set_closing_q[issue_weight_index] <= 1'b1;
    end
  end

  // What the issue proof assumes of the mask filter and the lanes: a pair keeps its tag from
  // its first beat to its end, and a set is released only after its pair's last bundle
  logic            filter_pair_open_q;
  pair_tag_t       filter_pair_tag_q;
  logic      [1:0] sets_closed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      filter_pair_open_q <= 1'b0;
      sets_closed_q <= '0;
    end else if (core_all_clear_i) begin
      filter_pair_open_q <= 1'b0;
      sets_closed_q <= '0;
    end else begin
      if (filter_accum_valid_i && accum_filter_ready_o) begin
        filter_pair_open_q <= !filter_accum_pair_end_i;
        filter_pair_tag_q  <= filter_accum_tag_i;
      end
      sets_closed_q <= sets_closed_q + 2'(issue_bundle.valid && issue_bundle.pair_end)
          - 2'(weight_free);
    end
  end

  tag_held_in_pair :
  assert property (@(posedge clk_i) disable iff (!rst_ni || core_all_clear_i)
      filter_accum_valid_i && filter_pair_open_q |-> filter_accum_tag_i == filter_pair_tag_q)
  else $error("pair tag changed within a pair");

  weight_free_after_pair :
  assert property (@(posedge clk_i) disable iff (!rst_ni || core_all_clear_i)
      weight_free |-> sets_closed_q != '0)
  else $error("weight set released before its pair's last bundle");

  weight_set_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      issue_bundle.valid |-> issue_weight_index < 2'd3);

  weight_set_not_reused :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      issue_bundle.valid |-> !set_closing_q[issue_weight_index])
  else $error("weight set %0d issued before it was freed", issue_weight_index);

  // The issue stage's copy of the valid columns is that of the set it issues from
  head_columns_of_issue_set :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      weight_pending |-> head_col_valid == issue_col_valid)
  else $error("issue stage holds columns %b, its weight set %b", head_col_valid, issue_col_valid);

  // Contexts: bundles until the context's end, commit reads only after its done, and bundles of
  // the next allocation at least three cycles after the last commit read and eight after the
  // last bundle
  typedef enum logic [1:0] {
    CtxAccumulate,
    CtxWaitDone,
    CtxCommit
  } ctx_phase_e;

  ctx_phase_e [NumContexts-1:0]      phase_q;
  logic       [NumContexts-1:0][2:0] commit_recent_q;
  logic       [NumContexts-1:0][7:0] bundle_recent_q;
  logic       [NumContexts-1:0]      ctx_tile_q;
  logic       [NumContexts-1:0]      ctx_fresh_q;
  logic       [NumContexts-1:0]      commit_seen_q;
  ordinal_t   [NumContexts-1:0]      last_commit_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q <= {NumContexts{CtxAccumulate}};
      commit_recent_q <= '0;
      bundle_recent_q <= '0;
      ctx_fresh_q <= '1;
      commit_seen_q <= '0;
    end else if (core_all_clear_i) begin
      phase_q <= {NumContexts{CtxAccumulate}};
      commit_recent_q <= '0;
      bundle_recent_q <= '0;
      ctx_fresh_q <= '1;
      commit_seen_q <= '0;
    end else begin
      for (int ctx = 0; ctx < NumContexts; ctx++) begin
        commit_recent_q[ctx] <= {
          commit_recent_q[ctx][1:0],
          group_accum_commit_valid_i && commit_ctx_slot == ctx_slot_t'(ctx)
        };
        bundle_recent_q[ctx] <= {
          bundle_recent_q[ctx][6:0], issue_bundle.valid && issue_bundle.ctx_slot == ctx_slot_t'(ctx)
        };
        if (group_accum_commit_valid_i && commit_ctx_slot == ctx_slot_t'(ctx)) begin
          commit_seen_q[ctx] <= 1'b1;
          last_commit_q[ctx] <= commit_ordinal;
        end
        if (issue_bundle.valid && issue_bundle.ctx_slot == ctx_slot_t'(ctx)) begin
          commit_seen_q[ctx] <= 1'b0;
          ctx_fresh_q[ctx] <= 1'b0;
          ctx_tile_q[ctx] <= issue_bundle.tile_slot;
          phase_q[ctx] <= issue_bundle.pair_end && issue_bundle.ctx_end ? CtxWaitDone
              : CtxAccumulate;
        end else if (done_valid && done_slot == ctx_slot_t'(ctx)
                     && phase_q[ctx] == CtxWaitDone) begin
          phase_q[ctx] <= CtxCommit;
          ctx_fresh_q[ctx] <= 1'b1;
        end
      end
    end
  end

  for (genvar ctx = 0; ctx < NumContexts; ctx++) begin : gen_ctx_phase
    logic bundle_here;
    logic commit_here;

    assign bundle_here = issue_bundle.valid && issue_bundle.ctx_slot == ctx_slot_t'(ctx);
    assign commit_here = group_accum_commit_valid_i && commit_ctx_slot == ctx_slot_t'(ctx);

    no_bundle_after_context_end :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        bundle_here |-> phase_q[ctx] != CtxWaitDone)
    else $error("bundle for context %0d after its last pair", ctx);

    bundle_after_commit_reads :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        bundle_here && phase_q[ctx] == CtxCommit
        |-> commit_recent_q[ctx] == '0 && bundle_recent_q[ctx] == '0 && !commit_here)
    else $error("context %0d allocated again too soon after its commit reads or bundles", ctx);

    commit_ordinals_ascending :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        commit_here && commit_seen_q[ctx] |-> commit_ordinal > last_commit_q[ctx])
    else $error("context %0d commit reads ordinal %0d again or out of order", ctx, commit_ordinal);


    context_keeps_tile :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        bundle_here && !ctx_fresh_q[ctx] |-> issue_bundle.tile_slot == ctx_tile_q[ctx])
    else $error("context %0d changed tile slot within an allocation", ctx);
  end

  // Lane masks reach the lanes from the lane-mask store
  for (genvar way = 0; way < PsumSubBanks; way++) begin : gen_mask_source
    ordinal_t ordinal;
    assign ordinal = {s1_way_row[way], 2'(way)};

    lane_masks_from_store :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        s1_way_valid[way] && shadow_known_q[s1_tile_slot][ordinal]
        |-> lane_read_data[way] == shadow_lanes_q[s1_tile_slot][ordinal])
    else $error("lane mask %h for ordinal %0d", lane_read_data[way], ordinal);
  end

endmodule
