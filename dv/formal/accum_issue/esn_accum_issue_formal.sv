// Proof harness for the accumulator issue stage: one tracked pair, sub-bank and column
module esn_accum_issue_formal
  import esn_pkg::*;
(
    input logic                               clk_i,
    input logic                               clear_i,
    // Mask filter beats
    input logic                               filter_valid_i,
    input logic          [IssueWidth-1:0]     event_valid_i,
    input psum_event_t   [IssueWidth-1:0]     event_i,
    input logic                               pair_end_i,
    input pair_tag_t                          tag_i,
    // Weight sets, stalls and releases
    input logic                               weights_valid_i,
    input pair_weights_t                      weights_i,
    input logic                               mask_write_valid_i,
    input logic                               mask_write_tile_slot_i,
    input ordinal_t                           mask_write_ordinal_i,
    input logic                               sweep_busy_i,
    input logic                               weight_free_i,
    input logic          [               1:0] lanes_weight_index_i,
    // Tracked pair and event
    input logic                               track_pair_i,
    input logic                               track_event_i,
    input logic          [               1:0] track_position_i
);

  localparam int unsigned WeightSets = 3;
  localparam int unsigned QueueDepth = 8;
  localparam int unsigned RowWidth = $clog2(PsumSubBankRows);
  localparam int unsigned SubBankWidth = $clog2(PsumSubBanks);
  localparam int unsigned ColWidth = $clog2(NumStreams);

  typedef logic [3:0] entry_count_t;
  typedef logic [SubBankWidth-1:0] sub_bank_t;

  // Reset in the first cycle only
  logic rst_n_q = 1'b0;
  always_ff @(posedge clk_i) rst_n_q <= 1'b1;

  // Design
  logic filter_ready;
  logic weights_ready;
  accum_bundle_t bundle;
  logic [PsumSubBanks-1:0] way_valid;
  logic [PsumSubBanks-1:0][RowWidth-1:0] way_row;
  col_vec_t [PsumSubBanks-1:0] way_cols;
  logic [1:0] weight_index;
  logic [NumStreams-1:0][NumLanes-1:0][WeightWidth-1:0] weights;

  esn_accum_issue u_issue (
      .clk_i                      (clk_i),
      .rst_ni                     (rst_n_q),
      .clear_i                    (clear_i),
      .filter_accum_valid_i       (filter_valid_i),
      .accum_filter_ready_o       (filter_ready),
      .filter_accum_event_valid_i (event_valid_i),
      .filter_accum_event_i       (event_i),
      .filter_accum_pair_end_i    (pair_end_i),
      .filter_accum_tag_i         (tag_i),
      .fetch_accum_weights_valid_i(weights_valid_i),
      .accum_fetch_weights_ready_o(weights_ready),
      .fetch_accum_weights_i      (weights_i),
      .mask_write_valid_i         (mask_write_valid_i),
      .mask_write_tile_slot_i     (mask_write_tile_slot_i),
      .mask_write_ordinal_i       (mask_write_ordinal_i),
      .sweep_busy_i               (sweep_busy_i),
      .issue_lanes_bundle_o       (bundle),
      .issue_lanes_way_valid_o    (way_valid),
      .issue_lanes_way_row_o      (way_row),
      .issue_lanes_way_cols_o     (way_cols),
      .issue_lanes_weight_index_o (weight_index),
      .lanes_issue_weight_index_i (lanes_weight_index_i),
      .issue_lanes_weights_o      (weights),
      .lanes_issue_weight_free_i  (weight_free_i)
  );

  logic accepted;
  logic weight_push;
  logic pair_issued;

  assign accepted = filter_valid_i && filter_ready;
  assign weight_push = weights_valid_i && weights_ready;
  assign pair_issued = bundle.valid && bundle.pair_end;

  // Tracked sub-bank and column, chosen by the solver and held
  sub_bank_t tracked_way;
  logic [ColWidth-1:0] tracked_col;

  always_ff @(posedge clk_i) begin
    tracked_way <= tracked_way;
    tracked_col <= tracked_col;
  end

  // Weight sets
  // We keep the tracked column's enable of every set not yet issued, oldest first, and count
  // the sets whose pair has been issued but not yet released by the lanes.
  logic [WeightSets-1:0] enable_q;
  logic [1:0] enable_count_q;
  logic [1:0] closed_q;
  logic current_enable;

  assign current_enable = enable_q[0];

  always_ff @(posedge clk_i) begin
    if (!rst_n_q || clear_i) begin
      enable_count_q <= '0;
      closed_q <= '0;
    end else begin
      logic [1:0] kept;
      kept = enable_count_q - 2'(pair_issued);
      if (pair_issued) enable_q <= enable_q >> 1;
      if (weight_push) enable_q[kept] <= weights_i.col_valid[tracked_col];
      enable_count_q <= kept + 2'(weight_push);
      closed_q <= closed_q + 2'(pair_issued) - 2'(weight_free_i);
    end
  end

  // The lanes release a set only after its pair's last bundle
  always_comb assume (!weight_free_i || closed_q != '0);

  // A pair keeps its tag from its first beat to its end
  logic receiving_q;
  pair_tag_t receiving_tag_q;

  always_ff @(posedge clk_i) begin
    if (!rst_n_q || clear_i) begin
      receiving_q <= 1'b0;
    end else if (accepted) begin
      receiving_q <= !pair_end_i;
      receiving_tag_q <= tag_i;
    end
  end

  always_comb if (filter_valid_i && receiving_q) assume (tag_i == receiving_tag_q);

  // Pairs waiting in the queue
  entry_count_t pairs_queued_q;

  always_ff @(posedge clk_i) begin
    if (!rst_n_q || clear_i) begin
      pairs_queued_q <= '0;
    end else begin
      pairs_queued_q <= pairs_queued_q + entry_count_t'(accepted && pair_end_i)
          - entry_count_t'(pair_issued);
    end
  end

  // Tracked columns of this beat: events on the tracked sub-bank with the tracked column
  logic [IssueWidth-1:0] beat_hit;
  entry_count_t beat_hits;

  always_comb begin
    beat_hits = '0;
    for (int k = 0; k < IssueWidth; k++) begin
      beat_hit[k] = event_valid_i[k] && event_i[k].ordinal[SubBankWidth-1:0] == tracked_way
          && event_i[k].cols[tracked_col];
      beat_hits += entry_count_t'(beat_hit[k]);
    end
  end

  // Tracked column issued in this bundle
  logic issued_hit;

  assign issued_hit = bundle.valid && way_valid[tracked_way] && way_cols[tracked_way][tracked_col];

  // Tracked pair and event
  // The pair is the next one received once track_pair_i is seen, and the event one of its
  // hits. We count the pair ends still ahead of the pair, the pair's hits not yet issued, and
  // the hits ahead of the event. A pair whose column is disabled is dropped once that is known.
  logic pair_tracking_q;
  logic pair_received_q;
  entry_count_t ends_ahead_q;
  entry_count_t left_q;
  pair_tag_t pair_tag_q;
  logic event_tracking_q;
  entry_count_t event_ahead_q;
  logic [RowWidth-1:0] event_row_q;
  logic pair_start;
  logic pair_issuing;
  logic pair_disabled;
  logic event_start;
  entry_count_t hits_before;

  assign pair_start = track_pair_i && !pair_tracking_q && !receiving_q && accepted;
  assign pair_issuing = pair_tracking_q && ends_ahead_q == '0;
  assign pair_disabled = pair_issuing && enable_count_q != '0 && !current_enable;

  always_comb begin
    hits_before = '0;
    for (int k = 0; k < IssueWidth; k++) begin
      if (32'(k) < 32'(track_position_i)) hits_before += entry_count_t'(beat_hit[k]);
    end
  end

  assign event_start = track_event_i && !event_tracking_q && accepted && !pair_disabled
      && (pair_start || (pair_tracking_q && !pair_received_q))
      && track_position_i < 2'(IssueWidth) && beat_hit[track_position_i];

  always_ff @(posedge clk_i) begin
    if (!rst_n_q || clear_i) begin
      pair_tracking_q <= 1'b0;
      event_tracking_q <= 1'b0;
    end else begin
      entry_count_t left;
      left = left_q;

      if (pair_tracking_q) begin
        if (pair_issuing && issued_hit) left -= entry_count_t'(1);
        if (accepted && !pair_received_q) begin
          left += beat_hits;
          if (pair_end_i) pair_received_q <= 1'b1;
        end
        if (pair_issued) begin
          if (ends_ahead_q == '0) pair_tracking_q <= 1'b0;
          else ends_ahead_q <= ends_ahead_q - entry_count_t'(1);
        end
        if (pair_disabled) pair_tracking_q <= 1'b0;
      end
      left_q <= left;

      if (pair_start) begin
        pair_tracking_q <= 1'b1;
        pair_received_q <= pair_end_i;
        ends_ahead_q <= pairs_queued_q - entry_count_t'(pair_issued);
        left_q <= beat_hits;
        pair_tag_q <= tag_i;
      end

      if (event_tracking_q) begin
        if (pair_issuing && issued_hit) begin
          if (event_ahead_q == '0) event_tracking_q <= 1'b0;
          event_ahead_q <= event_ahead_q - entry_count_t'(1);
        end
        if (pair_disabled) event_tracking_q <= 1'b0;
      end
      if (event_start) begin
        event_tracking_q <= 1'b1;
        event_ahead_q <= (pair_start ? '0 : left_q - entry_count_t'(pair_issuing && issued_hit))
            + hits_before;
        event_row_q <= RowWidth'(event_i[track_position_i].ordinal >> SubBankWidth);
      end
    end
  end

  // Properties
  // A column leaves only when its pair's weight set enables it. Within the tracked pair each hit
  // leaves once, in queue order, at its own row and with its pair's context, and none is left
  // when the pair's last bundle goes.
  always_comb begin
    if (rst_n_q && !clear_i) begin
      if (bundle.valid) assert (enable_count_q != '0);
      if (issued_hit) assert (current_enable);
      if (pair_issuing && issued_hit) begin
        assert (left_q != '0);
        assert (bundle.ctx_slot == pair_tag_q.ctx_slot && bundle.tile_slot == pair_tag_q.tile_slot);
        if (event_tracking_q && event_ahead_q == '0) begin
          assert (way_row[tracked_way] == event_row_q);
        end
      end
      if (pair_issuing && pair_issued && current_enable) begin
        assert (left_q == entry_count_t'(issued_hit));
        assert (!event_tracking_q || (issued_hit && event_ahead_q == '0));
      end
    end
  end

`ifdef ESN_COVER
  // Reachability: the tracked event leaves split, leaves ahead of an earlier entry that stays,
  // and leaves after an earlier hit of its pair has left in a bundle before
  logic passed_over;
  logic event_waited_q;

  always_ff @(posedge clk_i) begin
    if (event_start) event_waited_q <= 1'b0;
    else if (pair_issuing && issued_hit && event_ahead_q != '0) event_waited_q <= 1'b1;
  end

  always_comb begin
    logic waiting;
    waiting = 1'b0;
    passed_over = 1'b0;
    for (int n = 0; n < 5; n++) begin
      if ((u_issue.take[n] || u_issue.take_part[n]) && u_issue.queue_q[n].has_event
          && u_issue.queue_q[n].ordinal[SubBankWidth-1:0] == tracked_way && waiting) begin
        passed_over = 1'b1;
      end
      if (4'(n) < u_issue.queue_count_q && !u_issue.take[n] && !u_issue.take_part[n]) begin
        waiting = 1'b1;
      end
    end
    cover (rst_n_q && !clear_i && pair_issuing && event_tracking_q && event_ahead_q == '0
           && issued_hit && u_issue.take_part != '0 && u_issue.part_cols[tracked_col]);
    cover (rst_n_q && !clear_i && pair_issuing && event_tracking_q && event_ahead_q == '0
           && issued_hit && passed_over);
    cover (rst_n_q && !clear_i && pair_issuing && event_tracking_q && event_ahead_q == '0
           && issued_hit && event_waited_q);
  end
`endif

  function automatic logic [1:0] ring_add(logic [1:0] index, logic [1:0] count);
    logic [2:0] sum;
    sum = 3'(index) + 3'(count);
    return sum >= 3'(WeightSets) ? 2'(sum - 3'(WeightSets)) : sum[1:0];
  endfunction

  // Induction helpers
  // The weight ring, the pair count and the tracked counts agree with the queue and the sets
  // held in the design.
  entry_count_t [QueueDepth:0] ends_before;
  logic [QueueDepth-1:0] queued;
  logic [QueueDepth-1:0] queued_hit;
  entry_count_t pair_hits;

  always_comb begin
    ends_before[0] = '0;
    pair_hits = '0;
    for (int n = 0; n < QueueDepth; n++) begin
      queued[n] = 4'(n) < u_issue.queue_count_q;
      queued_hit[n] = queued[n] && u_issue.queue_q[n].has_event
          && u_issue.queue_q[n].ordinal[SubBankWidth-1:0] == tracked_way
          && u_issue.queue_q[n].cols[tracked_col];
      ends_before[n+1] = ends_before[n] + entry_count_t'(queued[n] && u_issue.queue_q[n].pair_end);
      if (queued_hit[n] && ends_before[n] == ends_ahead_q) pair_hits += entry_count_t'(1);
    end
  end

  always_comb begin
    if (rst_n_q && !clear_i) begin
      assert (u_issue.queue_count_q <= 4'(QueueDepth));
      for (int n = 0; n < QueueDepth; n++) begin
        if (queued[n] && !u_issue.queue_q[n].has_event) assert (u_issue.queue_q[n].pair_end);
        if (queued[n] && !receiving_q) assert (ends_before[n] < pairs_queued_q);
      end
      assert (pairs_queued_q == ends_before[QueueDepth]);
      assert (u_issue.weight_pending_q == 2'(enable_count_q));
      assert (3'(u_issue.weight_held_q) == 3'(enable_count_q) + 3'(closed_q));
      assert (u_issue.weight_held_q <= 2'(WeightSets));
      assert (u_issue.weight_issue_q < 2'(WeightSets) && u_issue.weight_write_q < 2'(WeightSets));
      assert (u_issue.weight_free_q < 2'(WeightSets));
      assert (u_issue.weight_write_q == ring_add(u_issue.weight_issue_q, enable_count_q));
      assert (u_issue.weight_issue_q == ring_add(u_issue.weight_free_q, closed_q));
      // The flopped columns of the issuing set, as the accumulator checker asserts
      if (u_issue.weight_pending_q != '0) begin
        assert (u_issue.head_col_valid_q == u_issue.weight_set_q[u_issue.weight_issue_q].col_valid);
      end
      for (int k = 0; k < WeightSets; k++) begin
        if (2'(k) < enable_count_q) begin
          assert (enable_q[k] == u_issue.weight_set_q[ring_add(u_issue.weight_issue_q, 2'(k))]
                                 .col_valid[tracked_col]);
        end
      end
      if (pair_tracking_q) begin
        assert (pair_received_q ? ends_ahead_q < pairs_queued_q : ends_ahead_q == pairs_queued_q);
        assert (pair_received_q || (receiving_q && receiving_tag_q == pair_tag_q));
        assert (left_q == pair_hits);
        for (int n = 0; n < QueueDepth; n++) begin
          if (queued[n] && ends_before[n] == ends_ahead_q) begin
            assert (u_issue.queue_q[n].tag == pair_tag_q);
          end
        end
      end
      if (event_tracking_q) begin
        entry_count_t seen;
        assert (pair_tracking_q && event_ahead_q < left_q);
        seen = '0;
        for (int n = 0; n < QueueDepth; n++) begin
          if (queued_hit[n] && ends_before[n] == ends_ahead_q) begin
            if (seen == event_ahead_q) begin
              assert (RowWidth'(u_issue.queue_q[n].ordinal >> SubBankWidth) == event_row_q);
            end
            seen += entry_count_t'(1);
          end
        end
      end
    end
  end

endmodule
