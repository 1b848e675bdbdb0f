// Events from the mask filter wait in a short queue, and each cycle we issue a bundle of up to
// three of them with at most four active columns and one event per psum sub-bank. Each sub-bank
// has its own read-modify-write lane, in which lane masks are read at issue, psums one cycle
// later, and the weight adder tree and the saturating accumulate take one stage each before the
// write. Writes still in flight are forwarded, so repeated hits on one row accumulate exactly.
module esn_accum
  import esn_pkg::*;
(
    input  logic                                          clk_i,
    input  logic                                          rst_ni,
    input  logic                                          core_all_clear_i,
    input  logic                                          mbuf_accum_entry_valid_i,
    input  mask_entry_t                                   mbuf_accum_entry_i,
    input  logic                                          filter_accum_valid_i,
    output logic                                          accum_filter_ready_o,
    input  logic          [IssueWidth-1:0]                filter_accum_event_valid_i,
    input  psum_event_t   [IssueWidth-1:0]                filter_accum_event_i,
    input  logic                                          filter_accum_pair_end_i,
    input  pair_tag_t                                     filter_accum_tag_i,
    input  logic                                          fetch_accum_weights_valid_i,
    output logic                                          accum_fetch_weights_ready_o,
    input  pair_weights_t                                 fetch_accum_weights_i,
    input  logic                                          group_accum_commit_valid_i,
    input  commit_read_t                                  group_accum_commit_i,
    output logic          [  NumLanes-1:0][PsumWidth-1:0] accum_group_commit_psum_o,
    output logic                                          accum_sched_done_valid_o,
    output ctx_slot_t                                     accum_sched_done_slot_o,
    output logic                                          accum_sched_sweep_busy_o,
    output logic          [           6:0]                accum_regs_adds_o
);

  localparam int unsigned QueueDepth = 8;
  localparam int unsigned QueueCountWidth = $clog2(QueueDepth + 1);
  localparam int unsigned WeightSets = 3;
  localparam int unsigned WeightIndexWidth = $clog2(WeightSets);
  localparam int unsigned WeightCountWidth = $clog2(WeightSets + 1);
  localparam int unsigned SubBankWidth = $clog2(PsumSubBanks);
  localparam int unsigned RowWidth = $clog2(PsumSubBankRows);
  localparam int unsigned ColIndexWidth = $clog2(NumStreams);
  localparam int unsigned ColCountWidth = $clog2(NumStreams + 1);
  localparam int unsigned WeightSumWidth = WeightWidth + $clog2(MaxBundleCols);
  localparam int unsigned LaneRamDepth = NumTileSlots * PsumSubBankRows;
  localparam int unsigned LaneRamAddrWidth = $clog2(LaneRamDepth);

  typedef logic [RowWidth-1:0] row_t;
  typedef logic [SubBankWidth-1:0] sub_bank_t;
  typedef logic [ColIndexWidth-1:0] col_index_t;
  typedef logic [ColCountWidth-1:0] col_count_t;
  typedef logic [WeightIndexWidth-1:0] weight_index_t;
  typedef logic signed [WeightSumWidth-1:0] weight_sum_t;
  typedef logic [NumLanes-1:0][PsumWidth-1:0] psum_row_t;

  // One queued event, or a bare pair end when has_event is clear
  typedef struct packed {
    logic      pair_end;
    logic      has_event;
    ordinal_t  ordinal;
    col_vec_t  cols;
    pair_tag_t tag;
  } queue_entry_t;

  // Per-bundle fields that travel with every stage
  typedef struct packed {
    logic      valid;
    logic      pair_end;
    logic      ctx_end;
    ctx_slot_t ctx_slot;
    logic      tile_slot;
  } bundle_t;

  function automatic col_count_t count_cols(col_vec_t cols);
    col_count_t count;
    count = '0;
    for (int col = 0; col < NumStreams; col++) begin
      count = count + col_count_t'(cols[col]);
    end
    return count;
  endfunction

  function automatic logic [$clog2(NumLanes+1)-1:0] count_lanes(lane_mask_t lanes);
    logic [$clog2(NumLanes+1)-1:0] count;
    count = '0;
    for (int lane = 0; lane < NumLanes; lane++) begin
      count = count + ($clog2(NumLanes + 1))'(lanes[lane]);
    end
    return count;
  endfunction

  function automatic col_vec_t lowest_cols(col_vec_t cols);
    col_vec_t   result;
    col_count_t count;
    result = '0;
    count  = '0;
    for (int col = 0; col < NumStreams; col++) begin
      if (cols[col] && count < col_count_t'(MaxBundleCols)) begin
        result[col] = 1'b1;
        count       = count + col_count_t'(1);
      end
    end
    return result;
  endfunction

  // Position of the n-th set column, n below MaxBundleCols
  function automatic col_index_t nth_col(col_vec_t cols, col_count_t n);
    col_index_t result;
    col_count_t count;
    result = '0;
    count  = '0;
    for (int col = 0; col < NumStreams; col++) begin
      if (cols[col]) begin
        if (count == n) begin
          result = col_index_t'(col);
        end
        count = count + col_count_t'(1);
      end
    end
    return result;
  endfunction

  function automatic psum_t add_weight_sum(psum_t psum, weight_sum_t sum);
    return sat_add24(psum, psum_t'(sum));
  endfunction

  logic clear;
  assign clear = core_all_clear_i;

  logic                              sweep_busy;

  // Lane-mask store
  logic                              entry_valid_q;
  logic                              entry_tile_slot_q;
  ordinal_t                          entry_ordinal_q;
  lane_mask_t                        entry_lanes_q;
  sub_bank_t                         entry_sub_bank;
  logic       [LaneRamAddrWidth-1:0] entry_lane_addr;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_valid_q <= 1'b0;
    end else if (clear) begin
      entry_valid_q <= 1'b0;
    end else begin
      entry_valid_q <= mbuf_accum_entry_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (mbuf_accum_entry_valid_i) begin
      entry_tile_slot_q <= mbuf_accum_entry_i.tile_slot;
      entry_ordinal_q   <= mbuf_accum_entry_i.ordinal;
      entry_lanes_q     <= mbuf_accum_entry_i.lanes;
    end
  end

  assign entry_sub_bank  = entry_ordinal_q[SubBankWidth-1:0];
  assign entry_lane_addr = {entry_tile_slot_q, entry_ordinal_q[OrdinalWidth-1:SubBankWidth]};

  logic       [PsumSubBanks-1:0]                       lane_read;
  logic       [PsumSubBanks-1:0][LaneRamAddrWidth-1:0] lane_read_addr;
  lane_mask_t [PsumSubBanks-1:0]                       lane_read_data;

  for (genvar sub_bank = 0; sub_bank < PsumSubBanks; sub_bank++) begin : gen_lane_ram
    esn_ram_1r1w #(
        .Depth (LaneRamDepth),
        .Width (LaneMaskWidth),
        .Slices(1)
    ) u_lane_ram (
        .clk_i  (clk_i),
        .re_i   (lane_read[sub_bank]),
        .raddr_i(lane_read_addr[sub_bank]),
        .rdata_o(lane_read_data[sub_bank]),
        .we_i   (entry_valid_q && entry_sub_bank == sub_bank_t'(sub_bank)),
        .waddr_i(entry_lane_addr),
        .wdata_i(entry_lanes_q)
    );
  end

  // Event queue
  queue_entry_t [          QueueDepth-1:0] queue_q;
  logic         [     QueueCountWidth-1:0] queue_count_q;
  queue_entry_t [          IssueWidth-1:0] push_entry;
  logic         [$clog2(IssueWidth+1)-1:0] push_count;
  logic         [$clog2(IssueWidth+1)-1:0] pop_count;
  logic                                    push;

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
    end else if (clear) begin
      queue_count_q <= '0;
    end else begin
      queue_count_q <= queue_count_q - QueueCountWidth'(pop_count)
                     + (push ? QueueCountWidth'(push_count) : '0);
    end
  end

  always_ff @(posedge clk_i) begin
    for (int position = 0; position < QueueDepth; position++) begin
      if (position + int'(pop_count) < int'(queue_count_q)) begin
        queue_q[position] <= queue_q[position+int'(pop_count)];
      end else if (push) begin
        for (int input_index = 0; input_index < IssueWidth; input_index++) begin
          if (position + int'(pop_count) == int'(queue_count_q) + input_index) begin
            queue_q[position] <= push_entry[input_index];
          end
        end
      end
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
  logic                                 weight_free;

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
    end else if (clear) begin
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

  // Stage 0: bundle issue
  logic                          beat_second_q;
  col_vec_t                      head_col_valid;
  col_vec_t   [  IssueWidth-1:0] head_active;
  col_count_t [  IssueWidth-1:0] head_count;
  sub_bank_t  [  IssueWidth-1:0] head_sub_bank;
  logic       [  IssueWidth-1:0] head_present;
  logic       [  IssueWidth-1:0] take;
  logic                          head_wide;
  logic                          lane_collision;
  logic                          issue;
  bundle_t                       s0_bundle;
  logic       [PsumSubBanks-1:0] s0_way_valid;
  row_t       [PsumSubBanks-1:0] s0_way_row;
  col_vec_t   [PsumSubBanks-1:0] s0_way_cols;

  assign head_col_valid = weight_set_q[weight_issue_q].col_valid;

  always_comb begin
    col_count_t cols_taken;
    logic       banks_free;

    lane_collision = 1'b0;
    for (int position = 0; position < IssueWidth; position++) begin
      head_present[position]  = QueueCountWidth'(position) < queue_count_q;
      head_active[position]   = queue_q[position].cols & head_col_valid;
      head_count[position]    = count_cols(head_active[position]);
      head_sub_bank[position] = queue_q[position].ordinal[SubBankWidth-1:0];

      // Stall while the lane-mask store writes a row that this bundle may read
      if (head_present[position] && queue_q[position].has_event && entry_valid_q
          && entry_tile_slot_q == queue_q[position].tag.tile_slot
          && entry_ordinal_q == queue_q[position].ordinal) begin
        lane_collision = 1'b1;
      end
    end

    issue = head_present[0] && weight_pending_q != '0 && !sweep_busy && !lane_collision;
    head_wide = queue_q[0].has_event && head_count[0] > col_count_t'(MaxBundleCols);

    // Greedy in queue order, never past a pair end
    take = '0;
    take[0] = issue;
    cols_taken = head_count[0];
    for (int position = 1; position < IssueWidth; position++) begin
      banks_free = 1'b1;
      for (int earlier = 0; earlier < position; earlier++) begin
        if (queue_q[earlier].has_event && head_sub_bank[earlier] == head_sub_bank[position]) begin
          banks_free = 1'b0;
        end
      end
      if (take[position-1] && head_present[position] && !head_wide
          && !queue_q[position-1].pair_end
          && (!queue_q[position].has_event
              || (banks_free && cols_taken + head_count[position]
                  <= col_count_t'(MaxBundleCols)))) begin
        take[position] = 1'b1;
      end
      cols_taken = cols_taken + head_count[position];
    end
  end

  always_comb begin
    int unsigned last_taken;
    col_vec_t    beat_cols;

    s0_way_valid = '0;
    s0_way_row   = '0;
    s0_way_cols  = '0;
    last_taken   = 0;
    beat_cols    = '0;

    for (int position = 0; position < IssueWidth; position++) begin
      if (take[position]) begin
        last_taken = position;
        beat_cols  = head_active[position];
        if (position == 0 && head_wide) begin
          beat_cols = beat_second_q ? beat_cols & ~lowest_cols(beat_cols) : lowest_cols(beat_cols);
        end
        if (queue_q[position].has_event && beat_cols != '0) begin
          s0_way_valid[head_sub_bank[position]] = 1'b1;
          s0_way_row[head_sub_bank[position]]   = row_t'(queue_q[position].ordinal >> SubBankWidth);
          s0_way_cols[head_sub_bank[position]]  = beat_cols;
        end
      end
    end

    s0_bundle.valid     = issue;
    s0_bundle.pair_end  = queue_q[last_taken].pair_end && !(head_wide && !beat_second_q);
    s0_bundle.ctx_end   = queue_q[last_taken].tag.ctx_end;
    s0_bundle.ctx_slot  = queue_q[0].tag.ctx_slot;
    s0_bundle.tile_slot = queue_q[0].tag.tile_slot;

    if (!issue || (head_wide && !beat_second_q)) begin
      pop_count = '0;
    end else begin
      pop_count = '0;
      for (int position = 0; position < IssueWidth; position++) begin
        pop_count = pop_count + ($clog2(IssueWidth + 1))'(take[position]);
      end
    end
  end

  assign weight_issue_done = issue && s0_bundle.pair_end;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_second_q <= 1'b0;
    end else if (clear) begin
      beat_second_q <= 1'b0;
    end else if (issue && head_wide) begin
      beat_second_q <= !beat_second_q;
    end
  end

  for (genvar sub_bank = 0; sub_bank < PsumSubBanks; sub_bank++) begin : gen_lane_read
    assign lane_read[sub_bank]      = s0_way_valid[sub_bank];
    assign lane_read_addr[sub_bank] = {s0_bundle.tile_slot, s0_way_row[sub_bank]};
  end

  // Stage 1: lane masks arrive, psum reads, column slots
  bundle_t                                         s1_bundle_q;
  weight_index_t                                   s1_weight_index_q;
  logic          [ PsumSubBanks-1:0]               s1_way_valid_q;
  row_t          [ PsumSubBanks-1:0]               s1_way_row_q;
  col_vec_t      [ PsumSubBanks-1:0]               s1_way_cols_q;
  lane_mask_t    [ PsumSubBanks-1:0]               s1_lanes;
  lane_mask_t    [ PsumSubBanks-1:0]               psum_read_enable;
  logic          [MaxBundleCols-1:0]               s1_slot_valid;
  col_index_t    [MaxBundleCols-1:0]               s1_slot_col;
  sub_bank_t     [MaxBundleCols-1:0]               s1_slot_way;
  logic          [              6:0]               s1_adds;

  // Stage 2 to 6 registers, declared here for the forwarding compares
  bundle_t                                         s2_bundle_q;
  weight_index_t                                   s2_weight_index_q;
  logic          [ PsumSubBanks-1:0]               s2_way_valid_q;
  row_t          [ PsumSubBanks-1:0]               s2_way_row_q;
  lane_mask_t    [ PsumSubBanks-1:0]               s2_lanes_q;
  logic          [MaxBundleCols-1:0]               s2_slot_valid_q;
  col_index_t    [MaxBundleCols-1:0]               s2_slot_col_q;
  sub_bank_t     [MaxBundleCols-1:0]               s2_slot_way_q;
  logic          [              6:0]               s2_adds_q;

  bundle_t                                         s3_bundle_q;
  logic          [ PsumSubBanks-1:0]               s3_way_valid_q;
  row_t          [ PsumSubBanks-1:0]               s3_way_row_q;
  lane_mask_t    [ PsumSubBanks-1:0]               s3_lanes_q;
  psum_row_t     [ PsumSubBanks-1:0]               s3_psum_q;
  weight_sum_t   [ PsumSubBanks-1:0][NumLanes-1:0] s3_sum_q;

  bundle_t                                         s4_bundle_q;
  logic          [ PsumSubBanks-1:0]               s4_way_valid_q;
  row_t          [ PsumSubBanks-1:0]               s4_way_row_q;
  lane_mask_t    [ PsumSubBanks-1:0]               s4_lanes_q;
  psum_row_t     [ PsumSubBanks-1:0]               s4_psum_q;

  ctx_slot_t                                       s5_ctx_q;
  logic          [ PsumSubBanks-1:0]               s5_way_valid_q;
  row_t          [ PsumSubBanks-1:0]               s5_way_row_q;
  lane_mask_t    [ PsumSubBanks-1:0]               s5_lanes_q;
  psum_row_t     [ PsumSubBanks-1:0]               s5_psum_q;

  psum_row_t     [ PsumSubBanks-1:0]               s6_psum_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_bundle_q    <= '0;
      s1_way_valid_q <= '0;
    end else if (clear) begin
      s1_bundle_q    <= '0;
      s1_way_valid_q <= '0;
    end else begin
      s1_bundle_q    <= s0_bundle;
      s1_way_valid_q <= s0_way_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    s1_weight_index_q <= weight_issue_q;
    s1_way_row_q <= s0_way_row;
    s1_way_cols_q <= s0_way_cols;
  end

  assign s1_lanes = lane_read_data;

  // A row that stage 4 writes in this cycle is not read. The value comes from stage 6 later.
  for (genvar sub_bank = 0; sub_bank < PsumSubBanks; sub_bank++) begin : gen_psum_read
    assign psum_read_enable[sub_bank] = !s1_way_valid_q[sub_bank] ? '0
        : s1_lanes[sub_bank] & ~(s4_way_valid_q[sub_bank]
                                 && s4_bundle_q.ctx_slot == s1_bundle_q.ctx_slot
                                 && s4_way_row_q[sub_bank] == s1_way_row_q[sub_bank]
                                 ? s4_lanes_q[sub_bank] : '0);
  end

  // Column slots are handed out in sub-bank order
  always_comb begin
    col_count_t [PsumSubBanks-1:0] way_count;
    col_count_t                    slot_start;
    logic       [             9:0] adds;

    s1_slot_valid = '0;
    s1_slot_col   = '0;
    s1_slot_way   = '0;
    slot_start    = '0;
    adds          = '0;
    for (int way = 0; way < PsumSubBanks; way++) begin
      way_count[way] = s1_way_valid_q[way] ? count_cols(s1_way_cols_q[way]) : '0;
      for (int slot = 0; slot < MaxBundleCols; slot++) begin
        for (int rank = 0; rank < MaxBundleCols; rank++) begin
          if (col_count_t'(rank) < way_count[way]
              && slot_start + col_count_t'(rank) == col_count_t'(slot)) begin
            s1_slot_valid[slot] = 1'b1;
            s1_slot_col[slot]   = nth_col(s1_way_cols_q[way], col_count_t'(rank));
            s1_slot_way[slot]   = sub_bank_t'(way);
          end
        end
      end
      slot_start = slot_start + way_count[way];
      adds = adds + 10'(way_count[way]) * 10'(count_lanes(s1_lanes[way]));
    end
    s1_adds = adds[6:0];
  end

  // Stage 2: psums arrive, weight select and adder tree
  psum_row_t   [PsumSubBanks-1:0]               psum_read_data;
  weight_sum_t [PsumSubBanks-1:0][NumLanes-1:0] s2_sum;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_bundle_q    <= '0;
      s2_way_valid_q <= '0;
      s2_adds_q      <= '0;
    end else if (clear) begin
      s2_bundle_q    <= '0;
      s2_way_valid_q <= '0;
      s2_adds_q      <= '0;
    end else begin
      s2_bundle_q    <= s1_bundle_q;
      s2_way_valid_q <= s1_way_valid_q;
      s2_adds_q      <= s1_adds;
    end
  end

  always_ff @(posedge clk_i) begin
    s2_weight_index_q <= s1_weight_index_q;
    s2_way_row_q      <= s1_way_row_q;
    s2_lanes_q        <= s1_lanes;
    s2_slot_valid_q   <= s1_slot_valid;
    s2_slot_col_q     <= s1_slot_col;
    s2_slot_way_q     <= s1_slot_way;
  end

  assign weight_free = s2_bundle_q.valid && s2_bundle_q.pair_end;

  always_comb begin
    logic [MaxBundleCols-1:0][NumLanes-1:0][WeightWidth-1:0] slot_weights;

    for (int slot = 0; slot < MaxBundleCols; slot++) begin
      slot_weights[slot] = weight_set_q[s2_weight_index_q].weights[s2_slot_col_q[slot]];
    end
    for (int way = 0; way < PsumSubBanks; way++) begin
      for (int lane = 0; lane < NumLanes; lane++) begin
        s2_sum[way][lane] = '0;
        for (int slot = 0; slot < MaxBundleCols; slot++) begin
          if (s2_slot_valid_q[slot] && s2_slot_way_q[slot] == sub_bank_t'(way)) begin
            s2_sum[way][lane] = s2_sum[way][lane] +
                weight_sum_t'($signed(slot_weights[slot][lane]));
          end
        end
      end
    end
  end

  // A stage 1 read misses the writes of the next three cycles, so we choose the youngest of them
  // per lane one stage early and register the choice. The pipeline never stalls, so stages 3 to
  // 5 now are stages 4 to 6 when the choice is used.
  logic [PsumSubBanks-1:0][NumLanes-1:0][1:0] s2_forward;

  always_comb begin
    for (int way = 0; way < PsumSubBanks; way++) begin
      for (int lane = 0; lane < NumLanes; lane++) begin
        s2_forward[way][lane] = 2'd0;
        if (s5_way_valid_q[way] && s5_ctx_q == s2_bundle_q.ctx_slot
            && s5_way_row_q[way] == s2_way_row_q[way] && s5_lanes_q[way][lane]) begin
          s2_forward[way][lane] = 2'd3;
        end
        if (s4_way_valid_q[way] && s4_bundle_q.ctx_slot == s2_bundle_q.ctx_slot
            && s4_way_row_q[way] == s2_way_row_q[way] && s4_lanes_q[way][lane]) begin
          s2_forward[way][lane] = 2'd2;
        end
        if (s3_way_valid_q[way] && s3_bundle_q.ctx_slot == s2_bundle_q.ctx_slot
            && s3_way_row_q[way] == s2_way_row_q[way] && s3_lanes_q[way][lane]) begin
          s2_forward[way][lane] = 2'd1;
        end
      end
    end
  end

  // Stage 3: saturating accumulate
  logic      [PsumSubBanks-1:0][NumLanes-1:0][1:0] s3_forward_q;
  psum_row_t [PsumSubBanks-1:0]                    s3_result;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s3_bundle_q    <= '0;
      s3_way_valid_q <= '0;
    end else if (clear) begin
      s3_bundle_q    <= '0;
      s3_way_valid_q <= '0;
    end else begin
      s3_bundle_q    <= s2_bundle_q;
      s3_way_valid_q <= s2_way_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    s3_way_row_q <= s2_way_row_q;
    s3_lanes_q   <= s2_lanes_q;
    s3_psum_q    <= psum_read_data;
    s3_sum_q     <= s2_sum;
    s3_forward_q <= s2_forward;
  end

  always_comb begin
    psum_t old_psum;
    for (int way = 0; way < PsumSubBanks; way++) begin
      for (int lane = 0; lane < NumLanes; lane++) begin
        case (s3_forward_q[way][lane])
          2'd1:    old_psum = s4_psum_q[way][lane];
          2'd2:    old_psum = s5_psum_q[way][lane];
          2'd3:    old_psum = s6_psum_q[way][lane];
          default: old_psum = s3_psum_q[way][lane];
        endcase
        s3_result[way][lane] = add_weight_sum(old_psum, s3_sum_q[way][lane]);
      end
    end
  end

  // Stage 4: psum write
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s4_bundle_q    <= '0;
      s4_way_valid_q <= '0;
    end else if (clear) begin
      s4_bundle_q    <= '0;
      s4_way_valid_q <= '0;
    end else begin
      s4_bundle_q    <= s3_bundle_q;
      s4_way_valid_q <= s3_way_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    s4_way_row_q <= s3_way_row_q;
    s4_lanes_q   <= s3_lanes_q;
    s4_psum_q    <= s3_result;
  end

  lane_mask_t [PsumSubBanks-1:0] psum_write_enable;

  for (genvar sub_bank = 0; sub_bank < PsumSubBanks; sub_bank++) begin : gen_psum_write
    assign psum_write_enable[sub_bank] = s4_way_valid_q[sub_bank] ? s4_lanes_q[sub_bank] : '0;
  end

  // Stages 5 and 6: written rows kept for forwarding
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s5_way_valid_q <= '0;
    end else if (clear) begin
      s5_way_valid_q <= '0;
    end else begin
      s5_way_valid_q <= s4_way_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    s5_ctx_q     <= s4_bundle_q.ctx_slot;
    s5_way_row_q <= s4_way_row_q;
    s5_lanes_q   <= s4_lanes_q;
    s5_psum_q    <= s4_psum_q;
    s6_psum_q    <= s5_psum_q;
  end

  // Psum banks
  esn_psum_bank u_psum_bank (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .clear_i             (clear),
      .accum_read_enable_i (psum_read_enable),
      .accum_read_ctx_i    (s1_bundle_q.ctx_slot),
      .accum_read_row_i    (s1_way_row_q),
      .accum_read_data_o   (psum_read_data),
      .accum_write_enable_i(psum_write_enable),
      .accum_write_ctx_i   (s4_bundle_q.ctx_slot),
      .accum_write_row_i   (s4_way_row_q),
      .accum_write_data_i  (s4_psum_q),
      .commit_valid_i      (group_accum_commit_valid_i),
      .commit_i            (group_accum_commit_i),
      .commit_psum_o       (accum_group_commit_psum_o),
      .sweep_busy_o        (sweep_busy)
  );

  assign accum_sched_sweep_busy_o = sweep_busy;

  // Context done, one cycle after the last write of the context
  logic      done_q;
  ctx_slot_t done_slot_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_q      <= 1'b0;
      done_slot_q <= '0;
    end else if (clear) begin
      done_q      <= 1'b0;
      done_slot_q <= '0;
    end else begin
      done_q      <= s4_bundle_q.valid && s4_bundle_q.pair_end && s4_bundle_q.ctx_end;
      done_slot_q <= s4_bundle_q.ctx_slot;
    end
  end

  assign accum_sched_done_valid_o = done_q;
  assign accum_sched_done_slot_o  = done_slot_q;
  assign accum_regs_adds_o        = s2_adds_q;

endmodule
