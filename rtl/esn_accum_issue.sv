// Bundle issue of the accumulator. Events from the mask filter wait in a short queue, and each
// cycle we issue a bundle with at most four active columns and one event per psum sub-bank,
// taken from the first few entries of the queue. An event whose sub-bank an earlier queued event
// holds is passed over, and an event that does not fit whole is split, its remaining columns
// staying queued for the next bundle. The weight sets of the pairs in flight are held here until
// the read-modify-write lanes have read the last bundle of each pair.
module esn_accum_issue
  import esn_pkg::*;
#(
    parameter  int unsigned WeightSets       = 3,
    localparam int unsigned RowWidth         = $clog2(PsumSubBankRows),
    localparam int unsigned WeightIndexWidth = $clog2(WeightSets)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,
    // Events and weights
    input logic filter_accum_valid_i,
    output logic accum_filter_ready_o,
    input logic [IssueWidth-1:0] filter_accum_event_valid_i,
    input psum_event_t [IssueWidth-1:0] filter_accum_event_i,
    input logic filter_accum_pair_end_i,
    input pair_tag_t filter_accum_tag_i,
    input logic fetch_accum_weights_valid_i,
    output logic accum_fetch_weights_ready_o,
    input pair_weights_t fetch_accum_weights_i,
    // Lane-mask store write in this cycle, and the zero sweep
    input logic mask_write_valid_i,
    input logic mask_write_tile_slot_i,
    input ordinal_t mask_write_ordinal_i,
    input logic sweep_busy_i,
    // Bundle to the lanes
    output accum_bundle_t issue_lanes_bundle_o,
    output logic [PsumSubBanks-1:0] issue_lanes_way_valid_o,
    output logic [PsumSubBanks-1:0][RowWidth-1:0] issue_lanes_way_row_o,
    output col_vec_t [PsumSubBanks-1:0] issue_lanes_way_cols_o,
    output logic [WeightIndexWidth-1:0] issue_lanes_weight_index_o,
    // Weight set read by the adder trees, and its release
    input logic [WeightIndexWidth-1:0] lanes_issue_weight_index_i,
    output logic [NumStreams-1:0][NumLanes-1:0][WeightWidth-1:0] issue_lanes_weights_o,
    input logic lanes_issue_weight_free_i
);

  localparam int unsigned QueueDepth = 8;
  localparam int unsigned Window = 5;
  localparam int unsigned QueueCountWidth = $clog2(QueueDepth + 1);
  localparam int unsigned PopWidth = $clog2(Window + 1);
  localparam int unsigned PushWidth = $clog2(IssueWidth + 1);
  localparam int unsigned WeightCountWidth = $clog2(WeightSets + 1);
  localparam int unsigned SubBankWidth = $clog2(PsumSubBanks);
  localparam int unsigned ColCountWidth = $clog2(NumStreams + 1);

  typedef logic [RowWidth-1:0] row_t;
  typedef logic [SubBankWidth-1:0] sub_bank_t;
  typedef logic [ColCountWidth-1:0] col_count_t;
  typedef logic [WeightIndexWidth-1:0] weight_index_t;

  // One queued event, or a bare pair end when has_event is clear. The columns of a split event
  // are those not yet issued.
  typedef struct packed {
    logic      pair_end;
    logic      has_event;
    ordinal_t  ordinal;
    col_vec_t  cols;
    pair_tag_t tag;
  } queue_entry_t;

  // The lowest set columns of cols, as many as room
  function automatic col_vec_t first_cols(col_vec_t cols, col_count_t room);
    col_vec_t   result;
    col_count_t count;
    result = '0;
    count  = '0;
    for (int col = 0; col < NumStreams; col++) begin
      if (cols[col] && count < room) begin
        result[col] = 1'b1;
      end
      count = count + col_count_t'(cols[col]);
    end
    return result;
  endfunction

  logic weight_free;

  assign weight_free = lanes_issue_weight_free_i;

  // Event queue
  queue_entry_t [QueueDepth-1:0] queue_q;
  queue_entry_t [QueueDepth-1:0] queue_d;
  logic [QueueCountWidth-1:0] queue_count_q;
  queue_entry_t [IssueWidth-1:0] push_entry;
  logic [PushWidth-1:0] push_count;
  logic [PopWidth-1:0] pop_count;
  logic push;
  logic [Window-1:0] take;
  logic [Window-1:0] take_part;
  col_vec_t part_cols;
  logic issue;

  assign accum_filter_ready_o = queue_count_q <= QueueCountWidth'(QueueDepth - IssueWidth);
  assign push = filter_accum_valid_i && accum_filter_ready_o;

  // Compact the valid events and mark the last one with the pair end. A pair end without
  // events becomes an entry of its own.
  always_comb begin
    push_entry = '0;
    push_count = '0;
    for (int position = 0; position < IssueWidth; position++) begin
      if (filter_accum_event_valid_i[position]) begin
        push_entry[push_count].has_event = 1'b1;
        push_entry[push_count].ordinal   = filter_accum_event_i[position].ordinal;
        push_entry[push_count].cols      = filter_accum_event_i[position].cols;
        push_entry[push_count].tag       = filter_accum_tag_i;
        push_count++;
      end
    end
    if (filter_accum_pair_end_i) begin
      if (push_count == 0) begin
        push_entry[0].tag = filter_accum_tag_i;
        push_count = 1;
      end
      push_entry[push_count-1].pair_end = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queue_count_q <= '0;
    end else if (clear_i) begin
      queue_count_q <= '0;
    end else begin
      queue_count_q <= queue_count_q - QueueCountWidth'(pop_count)
                     + (push ? QueueCountWidth'(push_count) : '0);
    end
  end

  // Entries left in the window close up in order, the rest shift by the pop count and the
  // pushed entries follow. A split entry keeps only its remaining columns.
  always_comb begin
    int unsigned kept;

    queue_d = queue_q;
    kept    = 0;
    for (int source = 0; source < QueueDepth; source++) begin
      if (source < int'(queue_count_q) && !(source < Window && take[source])) begin
        queue_d[kept] = queue_q[source];
        if (source < Window && take_part[source]) begin
          queue_d[kept].cols = queue_q[source].cols & ~part_cols;
        end
        kept++;
      end
    end
    if (push) begin
      for (int input_index = 0; input_index < IssueWidth; input_index++) begin
        if (kept + input_index < QueueDepth) begin
          queue_d[kept+input_index] = push_entry[input_index];
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue || push) begin
      queue_q <= queue_d;
    end
  end

  // Weight sets, held from arrival until the last bundle of the pair has read them
  pair_weights_t [      WeightSets-1:0] weight_set_q;
  weight_index_t                        weight_write_q;
  weight_index_t                        weight_issue_q;
  weight_index_t                        weight_free_q;
  logic          [WeightCountWidth-1:0] weight_pending_q;
  logic          [WeightCountWidth-1:0] weight_held_q;
  logic                                 weight_push;
  logic                                 weight_issue_done;

  function automatic weight_index_t next_weight_index(weight_index_t index);
    return index == weight_index_t'(WeightSets - 1) ? '0 : index + weight_index_t'(1);
  endfunction

  assign accum_fetch_weights_ready_o = weight_held_q < WeightCountWidth'(WeightSets);
  assign weight_push = fetch_accum_weights_valid_i && accum_fetch_weights_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      weight_write_q   <= '0;
      weight_issue_q   <= '0;
      weight_free_q    <= '0;
      weight_pending_q <= '0;
      weight_held_q    <= '0;
    end else if (clear_i) begin
      weight_write_q   <= '0;
      weight_issue_q   <= '0;
      weight_free_q    <= '0;
      weight_pending_q <= '0;
      weight_held_q    <= '0;
    end else begin
      if (weight_push) begin
        weight_write_q <= next_weight_index(weight_write_q);
      end
      if (weight_issue_done) begin
        weight_issue_q <= next_weight_index(weight_issue_q);
      end
      if (weight_free) begin
        weight_free_q <= next_weight_index(weight_free_q);
      end
      weight_pending_q <= weight_pending_q + WeightCountWidth'(weight_push)
                        - WeightCountWidth'(weight_issue_done);
      weight_held_q <= weight_held_q + WeightCountWidth'(weight_push)
                     - WeightCountWidth'(weight_free);
    end
  end

  always_ff @(posedge clk_i) begin
    if (weight_push) begin
      weight_set_q[weight_write_q] <= fetch_accum_weights_i;
    end
  end

  // Valid columns of the set that bundles issue from
  // We keep them in flops so that the greedy choice starts at a flop rather than behind the set
  // select. Both candidates (this set and the next one, either of them possibly written in this
  // cycle) are prepared before the late pair end picks one.
  col_vec_t      head_col_valid_q;
  col_vec_t      stay_col_valid;
  col_vec_t      advance_col_valid;
  weight_index_t advance_index;

  assign advance_index = next_weight_index(weight_issue_q);
  assign stay_col_valid = (weight_push && weight_write_q == weight_issue_q) ?
      fetch_accum_weights_i.col_valid : head_col_valid_q;
  assign advance_col_valid = (weight_push && weight_write_q == advance_index) ?
      fetch_accum_weights_i.col_valid : weight_set_q[advance_index].col_valid;

  always_ff @(posedge clk_i) begin
    if (weight_push || weight_issue_done) begin
      head_col_valid_q <= weight_issue_done ? advance_col_valid : stay_col_valid;
    end
  end

  // Stage 0: bundle issue
  col_vec_t                         head_col_valid;
  col_vec_t      [      Window-1:0] head_active;
  col_count_t    [      Window-1:0] head_count;
  sub_bank_t     [      Window-1:0] head_sub_bank;
  logic          [      Window-1:0] head_present;
  logic          [      Window-1:0] head_first;
  logic          [      Window-1:0] head_in_pair;
  logic                             lane_collision;
  accum_bundle_t                    s0_bundle;
  logic          [PsumSubBanks-1:0] s0_way_valid;
  row_t          [PsumSubBanks-1:0] s0_way_row;
  col_vec_t      [PsumSubBanks-1:0] s0_way_cols;

  assign head_col_valid = head_col_valid_q;

  // Per entry, without the greedy choice: its columns, whether it is the first queued event of
  // its sub-bank, and whether it lies before or at the pair end
  always_comb begin
    logic open;

    lane_collision = 1'b0;
    open = 1'b1;
    for (int position = 0; position < Window; position++) begin
      head_present[position]  = QueueCountWidth'(position) < queue_count_q;
      head_active[position]   = queue_q[position].cols & head_col_valid;
      head_count[position]    = col_count_t'($countones(head_active[position]));
      head_sub_bank[position] = queue_q[position].ordinal[SubBankWidth-1:0];
      head_in_pair[position]  = open && head_present[position];
      open = open && !queue_q[position].pair_end;

      head_first[position] = 1'b1;
      for (int earlier = 0; earlier < position; earlier++) begin
        if (queue_q[earlier].has_event && head_sub_bank[earlier] == head_sub_bank[position]) begin
          head_first[position] = 1'b0;
        end
      end

      // Stall while the lane-mask store writes a row that this bundle may read
      if (head_present[position] && queue_q[position].has_event && mask_write_valid_i
          && mask_write_tile_slot_i == queue_q[position].tag.tile_slot
          && mask_write_ordinal_i == queue_q[position].ordinal) begin
        lane_collision = 1'b1;
      end
    end
  end

  assign issue = head_present[0] && weight_pending_q != '0 && !sweep_busy_i && !lane_collision;

  // Greedy in queue order. An event passed over keeps its sub-bank from later events, so the
  // hits of one psum row stay in order, and the pair end is taken only after every earlier
  // entry. The first event that does not fit whole fills the bundle with its lowest columns.
  always_comb begin
    col_count_t cols_taken;
    logic       all_before;
    logic       full;

    take       = '0;
    take_part  = '0;
    part_cols  = '0;
    cols_taken = '0;
    all_before = 1'b1;
    full       = !issue;
    for (int position = 0; position < Window; position++) begin
      if (!full && head_in_pair[position]) begin
        if (!queue_q[position].has_event) begin
          take[position] = all_before;
        end else if (head_first[position] && (all_before || !queue_q[position].pair_end)) begin
          if (cols_taken + head_count[position] <= col_count_t'(MaxBundleCols)) begin
            take[position] = 1'b1;
            cols_taken = cols_taken + head_count[position];
          end else begin
            take_part[position] = cols_taken < col_count_t'(MaxBundleCols);
            part_cols = first_cols(head_active[position], col_count_t'(MaxBundleCols) - cols_taken);
            full = 1'b1;
          end
        end
      end
      all_before = all_before && take[position];
    end
  end

  always_comb begin
    s0_way_valid = '0;
    s0_way_row   = '0;
    s0_way_cols  = '0;
    pop_count    = '0;

    for (int position = 0; position < Window; position++) begin
      if (queue_q[position].has_event
          && ((take[position] && head_count[position] != '0) || take_part[position])) begin
        s0_way_valid[head_sub_bank[position]] = 1'b1;
        s0_way_row[head_sub_bank[position]] = row_t'(queue_q[position].ordinal >> SubBankWidth);
        s0_way_cols[head_sub_bank[position]]  = take_part[position] ? part_cols
                                                                    : head_active[position];
      end
      pop_count = pop_count + PopWidth'(take[position]);
    end

    s0_bundle.valid     = issue;
    s0_bundle.pair_end  = 1'b0;
    s0_bundle.ctx_end   = queue_q[0].tag.ctx_end;
    s0_bundle.ctx_slot  = queue_q[0].tag.ctx_slot;
    s0_bundle.tile_slot = queue_q[0].tag.tile_slot;
    for (int position = 0; position < Window; position++) begin
      if (take[position] && queue_q[position].pair_end) begin
        s0_bundle.pair_end = 1'b1;
      end
    end
  end

  assign weight_issue_done = issue && s0_bundle.pair_end;

  // Outputs
  assign issue_lanes_bundle_o = s0_bundle;
  assign issue_lanes_way_valid_o = s0_way_valid;
  assign issue_lanes_way_row_o = s0_way_row;
  assign issue_lanes_way_cols_o = s0_way_cols;
  assign issue_lanes_weight_index_o = weight_issue_q;
  assign issue_lanes_weights_o = weight_set_q[lanes_issue_weight_index_i].weights;

endmodule
