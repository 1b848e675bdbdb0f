// Accumulator test: random and directed event streams checked through the commit port
module tb_accum;
  import esn_pkg::*;

  localparam int unsigned RandomJobs = 90;
  localparam int unsigned SaturationEvents = 8700;
  localparam int unsigned WatchdogCycles = 400_000;
  localparam int unsigned StallCycles = 20_000;
  localparam int PsumMax = (1 << (PsumWidth - 1)) - 1;
  localparam int PsumMin = -(1 << (PsumWidth - 1));

  typedef enum logic [1:0] {
    ItemPair,
    ItemMaskLoad
  } item_kind_e;

  typedef struct {
    item_kind_e  kind;
    int unsigned job;
    int unsigned pair;
    int unsigned tile_slot;
  } item_t;

  class pair_c;
    pair_weights_t                  weights;
    pair_tag_t                      tag;
    logic          [IssueWidth-1:0] bundle_valid   [$];
    psum_event_t   [IssueWidth-1:0] bundle_event   [$];
    logic                           bundle_pair_end[$];
  endclass

  class job_c;
    int unsigned ctx_slot;
    int unsigned tile_slot;
    pair_c       pairs     [$];
  endclass

  // Clock, reset and DUT
  logic                                          clk = 1'b0;
  logic                                          rst_n = 1'b0;
  logic                                          core_all_clear = 1'b0;
  logic                                          entry_valid = 1'b0;
  mask_entry_t                                   entry = '0;
  logic                                          filter_valid = 1'b0;
  logic                                          filter_ready;
  logic          [IssueWidth-1:0]                event_valid = '0;
  psum_event_t   [IssueWidth-1:0]                events = '0;
  logic                                          pair_end = 1'b0;
  pair_tag_t                                     tag = '0;
  logic                                          weights_valid = 1'b0;
  logic                                          weights_ready;
  pair_weights_t                                 weights = '0;
  logic                                          commit_valid = 1'b0;
  commit_read_t                                  commit = '0;
  logic          [  NumLanes-1:0][PsumWidth-1:0] commit_psum;
  logic                                          done_valid;
  ctx_slot_t                                     done_slot;
  logic                                          sweep_busy;
  logic          [           6:0]                adds;

  always #1 clk = ~clk;

  esn_accum u_dut (
      .clk_i                      (clk),
      .rst_ni                     (rst_n),
      .core_all_clear_i           (core_all_clear),
      .mbuf_accum_entry_valid_i   (entry_valid),
      .mbuf_accum_entry_i         (entry),
      .filter_accum_valid_i       (filter_valid),
      .accum_filter_ready_o       (filter_ready),
      .filter_accum_event_valid_i (event_valid),
      .filter_accum_event_i       (events),
      .filter_accum_pair_end_i    (pair_end),
      .filter_accum_tag_i         (tag),
      .fetch_accum_weights_valid_i(weights_valid),
      .accum_fetch_weights_ready_o(weights_ready),
      .fetch_accum_weights_i      (weights),
      .group_accum_commit_valid_i (commit_valid),
      .group_accum_commit_i       (commit),
      .accum_group_commit_psum_o  (commit_psum),
      .accum_sched_done_valid_o   (done_valid),
      .accum_sched_done_slot_o    (done_slot),
      .accum_sched_sweep_busy_o   (sweep_busy),
      .accum_regs_adds_o          (adds)
  );

  esn_bind u_bind ();

  // Reference state
  lane_mask_t lanes_model[NumTileSlots][MaxTileEntries];
  int psum_model[NumContexts][MaxTileEntries][NumLanes];
  longint adds_expected = 0;
  longint adds_seen = 0;
  int errors = 0;
  longint cycle = 0;
  longint last_progress = 0;

  job_c jobs[$];
  item_t items[$];
  pair_c weight_order[$];

  logic [NumContexts-1:0] ctx_busy = '0;
  logic [NumContexts-1:0] done_expected = '0;
  logic [NumContexts-1:0] skip_commit = '0;
  logic [NumContexts-1:0] commit_all_lanes = '0;
  int unsigned ctx_tile[NumContexts];
  int unsigned tile_outstanding[NumTileSlots] = '{0, 0};
  logic [NumTileSlots-1:0] tile_loading = '0;
  int unsigned load_requests[$];
  int unsigned done_queue[$];
  int unsigned dones_seen = 0;
  int unsigned dones_wanted = 0;
  int unsigned commits_checked = 0;
  int unsigned sweeps_seen = 0;
  bit stimulus_done = 0;

  function automatic int unsigned pick(int unsigned bound);
    return $urandom_range(bound - 1, 0);
  endfunction

  function automatic int saturate(longint value);
    if (value > PsumMax) return PsumMax;
    if (value < PsumMin) return PsumMin;
    return int'(value);
  endfunction

  function automatic int unsigned ones(logic [31:0] bits);
    int unsigned count = 0;
    for (int index = 0; index < 32; index++) count += bits[index];
    return count;
  endfunction

  // Stimulus generation
  function automatic col_vec_t random_cols(bit wide);
    col_vec_t cols;
    if (wide) begin
      cols = '1;
      for (int drop = pick(4); drop > 0; drop--) cols[pick(NumStreams)] = 1'b0;
      while (ones(32'(cols)) < 5) cols[pick(NumStreams)] = 1'b1;
    end else begin
      cols = '0;
      for (int count = 1 + pick(2) * pick(3); count > 0; count--) cols[pick(NumStreams)] = 1'b1;
    end
    return cols;
  endfunction

  function automatic pair_weights_t random_weights();
    pair_weights_t set;
    int unsigned   style = pick(8);
    for (int col = 0; col < NumStreams; col++) begin
      set.col_valid[col] = pick(5) != 0;
      for (int lane = 0; lane < NumLanes; lane++) begin
        case (style)
          0: set.weights[col][lane] = 8'sd127;
          1: set.weights[col][lane] = -8'sd128;
          default: set.weights[col][lane] = 8'(pick(256));
        endcase
      end
    end
    if (pick(10) == 0) set.col_valid = '1;
    return set;
  endfunction

  function automatic pair_c make_pair(int unsigned ctx_slot, int unsigned tile_slot, bit ctx_end,
                                      bit null_pair);
    pair_c       pair = new();
    ordinal_t    ordinals                                    [$];
    col_vec_t    cols                                        [$];
    ordinal_t    previous = ordinal_t'(pick(MaxTileEntries));
    int unsigned count;
    int unsigned style = pick(6);
    int unsigned choice;
    int unsigned next;

    pair.weights = random_weights();
    pair.tag.ctx_slot = ctx_slot_t'(ctx_slot);
    pair.tag.tile_slot = tile_slot[0];
    pair.tag.kernel_col = KernelWidth'(pick(7));
    pair.tag.ctx_end = ctx_end;
    if (null_pair) pair.weights.col_valid = '0;

    count = null_pair ? 0 : pick(45);
    // Style 0 hits one row, styles 1 and 2 ascend like a real pair, others mix repeats and jumps
    for (int index = 0; index < count; index++) begin
      if (style == 1 || style == 2) begin
        ordinals.push_back(previous + ordinal_t'(1 + pick(3)));
        cols.push_back(random_cols(pick(12) == 0));
      end else begin
        choice = style == 0 ? 0 : pick(10);
        case (choice)
          0, 1, 2, 3: ordinals.push_back(previous);
          4:          ordinals.push_back(previous + ordinal_t'(4));
          5:          ordinals.push_back(previous - ordinal_t'(4));
          6:          ordinals.push_back(previous + ordinal_t'(1));
          default:    ordinals.push_back(ordinal_t'(pick(MaxTileEntries)));
        endcase
        cols.push_back(random_cols(pick(4) == 0));
      end
      previous = ordinals[$];
    end

    // Pack into bundles of one to three events in random positions
    next = 0;
    while (next < count) begin
      logic        [IssueWidth-1:0] valid;
      psum_event_t [IssueWidth-1:0] bundle;
      valid  = '0;
      bundle = '0;
      for (int position = 0; position < IssueWidth; position++) begin
        bundle[position].ordinal = ordinal_t'(pick(MaxTileEntries));
        bundle[position].cols = col_vec_t'(pick(256));
        if (next < count && (pick(4) != 0 || (position == IssueWidth - 1 && valid == '0))) begin
          valid[position] = 1'b1;
          bundle[position].ordinal = ordinals[next];
          bundle[position].cols = cols[next];
          next++;
        end
      end
      pair.bundle_valid.push_back(valid);
      pair.bundle_event.push_back(bundle);
      pair.bundle_pair_end.push_back(1'b0);
      if (pick(25) == 0) begin
        pair.bundle_valid.push_back('0);
        pair.bundle_event.push_back('0);
        pair.bundle_pair_end.push_back(1'b0);
      end
    end
    if (pair.bundle_valid.size() == 0 || pick(3) == 0) begin
      pair.bundle_valid.push_back('0);
      pair.bundle_event.push_back('0);
      pair.bundle_pair_end.push_back(1'b1);
    end else begin
      pair.bundle_pair_end[$] = 1'b1;
    end
    return pair;
  endfunction

  function automatic job_c make_job(int unsigned ctx_slot, int unsigned tile_slot);
    job_c        job = new();
    int unsigned pairs = 1 + pick(7);
    job.ctx_slot  = ctx_slot;
    job.tile_slot = tile_slot;
    for (int index = 0; index < pairs; index++) begin
      job.pairs.push_back(make_pair(ctx_slot, tile_slot, 1'b0, pick(12) == 0));
    end
    job.pairs.push_back(make_pair(ctx_slot, tile_slot, 1'b1, pick(2) == 0));
    return job;
  endfunction

  // Back-to-back wide hits of one sign on ordinals 1 and 3, enough to pass the 24-bit bound
  function automatic job_c make_saturation_job(int unsigned ctx_slot, int unsigned tile_slot);
    job_c job = new();
    for (int sign = 0; sign < 2; sign++) begin
      pair_c pair;
      pair = new();
      pair.tag = '0;
      pair.tag.ctx_slot = ctx_slot_t'(ctx_slot);
      pair.tag.tile_slot = tile_slot[0];
      pair.weights.col_valid = '1;
      for (int col = 0; col < NumStreams; col++) begin
        for (int lane = 0; lane < NumLanes; lane++) begin
          pair.weights.weights[col][lane] = sign == 0 ? 8'sd127 : -8'sd128;
        end
      end
      for (int index = 0; index < SaturationEvents; index++) begin
        psum_event_t [IssueWidth-1:0] bundle;
        bundle = '0;
        bundle[0].ordinal = sign == 0 ? ordinal_t'(1) : ordinal_t'(3);
        bundle[0].cols = '1;
        pair.bundle_valid.push_back(3'b001);
        pair.bundle_event.push_back(bundle);
        pair.bundle_pair_end.push_back(index == SaturationEvents - 1);
      end
      job.pairs.push_back(pair);
    end
    job.pairs.push_back(make_pair(ctx_slot, tile_slot, 1'b1, 1'b1));
    job.ctx_slot  = ctx_slot;
    job.tile_slot = tile_slot;
    return job;
  endfunction

  // The job order follows the scheduler: contexts 0, 1, 2, 3, 0 ... and at most three open
  task automatic build_items();
    int unsigned open_jobs    [          $];
    int unsigned next_pair    [          $];
    int          ctx_job      [NumContexts] = '{-1, -1, -1, -1};
    bit          closed       [          $];
    int unsigned next_ctx = 0;
    int unsigned created = 0;

    items.push_back('{ItemMaskLoad, 0, 0, 0});
    items.push_back('{ItemMaskLoad, 0, 0, 1});
    while (created < RandomJobs + 1 || open_jobs.size() != 0) begin
      if (created > 0 && pick(30) == 0) begin
        int unsigned slot = pick(NumTileSlots);
        bit          busy = 0;
        foreach (open_jobs[index]) busy |= jobs[open_jobs[index]].tile_slot == slot;
        if (!busy) items.push_back('{ItemMaskLoad, 0, 0, slot});
      end
      if (created < RandomJobs + 1 && open_jobs.size() < 3 && (open_jobs.size() == 0 || pick(
              3
          ) == 0) && (ctx_job[next_ctx] < 0 || closed[ctx_job[next_ctx]])) begin
        job_c job = created == RandomJobs ? make_saturation_job(
            next_ctx, pick(NumTileSlots)
        ) : make_job(
            next_ctx, pick(NumTileSlots)
        );
        ctx_job[next_ctx] = jobs.size();
        open_jobs.push_back(jobs.size());
        jobs.push_back(job);
        closed.push_back(0);
        next_pair.push_back(0);
        next_ctx = (next_ctx + 1) % NumContexts;
        created++;
      end
      if (open_jobs.size() != 0) begin
        int unsigned position = pick(open_jobs.size());
        int unsigned job = open_jobs[position];
        items.push_back('{ItemPair, job, next_pair[job], 0});
        weight_order.push_back(jobs[job].pairs[next_pair[job]]);
        next_pair[job]++;
        if (next_pair[job] == jobs[job].pairs.size()) begin
          closed[job] = 1;
          open_jobs.delete(position);
        end
      end
    end
  endtask

  // Reference model
  function automatic void apply_job(job_c job);
    foreach (job.pairs[pair_index]) begin
      pair_c pair = job.pairs[pair_index];
      foreach (pair.bundle_valid[bundle_index]) begin
        for (int position = 0; position < IssueWidth; position++) begin
          if (pair.bundle_valid[bundle_index][position]) begin
            psum_event_t event_in;
            col_vec_t    active;
            lane_mask_t  lanes;
            event_in = pair.bundle_event[bundle_index][position];
            active   = event_in.cols & pair.weights.col_valid;
            lanes    = lanes_model[job.tile_slot][event_in.ordinal];
            adds_expected += ones(32'(active)) * ones(32'(lanes));
            for (int lane = 0; lane < NumLanes; lane++) begin
              longint sum;
              sum = 0;
              if (!lanes[lane]) continue;
              for (int col = 0; col < NumStreams; col++) begin
                if (active[col]) sum += $signed(pair.weights.weights[col][lane]);
              end
              psum_model[job.ctx_slot][event_in.ordinal][lane] =
                  saturate(psum_model[job.ctx_slot][event_in.ordinal][lane] + sum);
            end
          end
        end
      end
    end
  endfunction

  // Drivers change inputs on the falling edge and sample ready on the rising edge
  task automatic send_weights(pair_c pair);
    repeat (pick(
        4
    ) == 0 ? pick(
        6
    ) : 0) begin
      weights_valid = 1'b0;
      @(negedge clk);
    end
    weights_valid = 1'b1;
    weights = pair.weights;
    @(posedge clk);
    while (!weights_ready) @(posedge clk);
    @(negedge clk);
    weights_valid = 1'b0;
    weights = pair_weights_t'({$urandom, $urandom});
  endtask

  task automatic send_bundle(logic [IssueWidth-1:0] valid, psum_event_t [IssueWidth-1:0] bundle,
                             logic end_of_pair, pair_tag_t bundle_tag);
    repeat (pick(
        3
    ) == 0 ? pick(
        5
    ) : 0) begin
      filter_valid = 1'b0;
      @(negedge clk);
    end
    filter_valid = 1'b1;
    event_valid = valid;
    events = bundle;
    pair_end = end_of_pair;
    tag = bundle_tag;
    @(posedge clk);
    while (!filter_ready) @(posedge clk);
    last_progress = cycle;
    @(negedge clk);
    filter_valid = 1'b0;
    event_valid = IssueWidth'(pick(8));
    pair_end = 1'b0;
  endtask

  task automatic send_pair(pair_c pair);
    foreach (pair.bundle_valid[index]) begin
      send_bundle(pair.bundle_valid[index], pair.bundle_event[index], pair.bundle_pair_end[index],
                  pair.tag);
    end
    if (pair.tag.ctx_end) begin
      done_expected[pair.tag.ctx_slot] = 1'b1;
      dones_wanted++;
    end
  endtask

  task automatic start_job(job_c job);
    while (ctx_busy[job.ctx_slot] || tile_loading[job.tile_slot]) @(negedge clk);
    ctx_busy[job.ctx_slot] = 1'b1;
    ctx_tile[job.ctx_slot] = job.tile_slot;
    tile_outstanding[job.tile_slot]++;
    apply_job(job);
  endtask

  // Lane masks: block 0 is fully retained, other blocks of 16 are pruned, full, sparse or random
  task automatic load_masks(int unsigned slot);
    int unsigned style = 0;
    logic        slot_bit;
    slot_bit = slot != 0;
    for (int ordinal = 0; ordinal < MaxTileEntries; ordinal++) begin
      lane_mask_t lanes;
      if (ordinal % 16 == 0) style = ordinal == 0 ? 1 : pick(5);
      case (style)
        0: lanes = '0;
        1: lanes = '1;
        2: lanes = lane_mask_t'(1) << pick(NumLanes);
        default: lanes = lane_mask_t'(pick(1 << NumLanes));
      endcase
      if (pick(3) == 0) begin
        entry_valid = 1'b0;
        @(negedge clk);
      end
      entry_valid = 1'b1;
      entry.tile_slot = slot_bit;
      entry.ordinal = ordinal_t'(ordinal);
      entry.row = TileRowWidth'(pick(32));
      entry.col = coord_t'(pick(128));
      entry.lanes = lanes;
      lanes_model[slot][ordinal] = lanes;
      @(negedge clk);
    end
    entry_valid = 1'b0;
  endtask

  // Rewriting a slot in use with the same lanes is harmless, and it makes mask writes meet
  // lane-mask reads of the same row
  task automatic refresh_masks(int unsigned slot);
    for (int ordinal = 0; ordinal < MaxTileEntries; ordinal++) begin
      entry_valid = 1'b1;
      entry.tile_slot = slot != 0;
      entry.ordinal = ordinal_t'(ordinal);
      entry.lanes = lanes_model[slot][ordinal];
      @(negedge clk);
    end
    entry_valid = 1'b0;
  endtask

  initial begin : mask_loader
    int unsigned                    refreshes = 0;
    logic        [NumTileSlots-1:0] loaded = '0;
    @(negedge clk);
    forever begin
      int unsigned slot;
      if (load_requests.size() != 0) begin
        slot = load_requests.pop_front();
        load_masks(slot);
        tile_loading[slot] = 1'b0;
        loaded[slot] = 1'b1;
        refreshes = 0;
      end else if (loaded == '1 && refreshes < 4 && pick(200) == 0) begin
        slot = pick(NumTileSlots);
        refresh_masks(slot);
        refreshes++;
      end else begin
        @(negedge clk);
      end
    end
  end

  // Commit reads: all lanes, the entry's lanes or a random subset, then the model row is cleared
  logic        [NumLanes-1:0][PsumWidth-1:0]                commit_expected;
  int unsigned                                              commit_ordinal;
  logic        [         1:0]                               check_valid_q = '0;
  logic        [         1:0][ NumLanes-1:0][PsumWidth-1:0] check_psum_q;
  int unsigned                                              check_ordinal_q    [2];

  task automatic commit_context(int unsigned ctx_slot, bit all_lanes);
    for (int ordinal = 0; ordinal < MaxTileEntries; ordinal++) begin
      lane_mask_t  lanes;
      int unsigned mode;
      mode = all_lanes ? 0 : pick(10);
      repeat (pick(
          4
      ) == 0 ? pick(
          3
      ) : 0) begin
        commit_valid = 1'b0;
        @(negedge clk);
      end
      lanes = mode < 5 ? '1 : mode < 8 ? lanes_model[ctx_tile[ctx_slot]][ordinal]
                                       : lane_mask_t'(pick(1 << NumLanes));
      commit_valid = 1'b1;
      commit.ctx_slot = ctx_slot_t'(ctx_slot);
      commit.ordinal = ordinal_t'(ordinal);
      commit.lanes = lanes;
      for (int lane = 0; lane < NumLanes; lane++) begin
        commit_expected[lane] = lanes[lane] ? PsumWidth'(psum_model[ctx_slot][ordinal][lane]) : '0;
        if (lanes[lane]) psum_model[ctx_slot][ordinal][lane] = 0;
      end
      commit_ordinal = ordinal;
      @(negedge clk);
    end
    commit_valid = 1'b0;
    repeat (4) @(negedge clk);
  endtask

  always @(posedge clk) begin
    check_valid_q <= {check_valid_q[0], commit_valid};
    check_psum_q <= {check_psum_q[0], commit_expected};
    check_ordinal_q[0] <= commit_ordinal;
    check_ordinal_q[1] <= check_ordinal_q[0];
    if (check_valid_q[1]) begin
      commits_checked++;
      if (commit_psum != check_psum_q[1]) begin
        errors++;
        if (errors < 10) begin
          $display("ERROR cycle %0d: ordinal %0d psum mismatch", cycle, check_ordinal_q[1]);
          for (int lane = 0; lane < NumLanes; lane++) begin
            if (commit_psum[lane] != check_psum_q[1][lane]) begin
              $display("  lane %0d: got %0d expected %0d", lane, $signed(commit_psum[lane]),
                       $signed(check_psum_q[1][lane]));
            end
          end
        end
      end
    end
  end

  initial begin : committer
    @(negedge clk);
    forever begin
      int unsigned ctx_slot;
      while (done_queue.size() == 0) @(negedge clk);
      ctx_slot = done_queue.pop_front();
      if (!skip_commit[ctx_slot]) begin
        commit_context(ctx_slot, commit_all_lanes[ctx_slot]);
      end
      skip_commit[ctx_slot] = 1'b0;
      commit_all_lanes[ctx_slot] = 1'b0;
      tile_outstanding[ctx_tile[ctx_slot]]--;
      ctx_busy[ctx_slot] = 1'b0;
    end
  end

  // Monitors
  int unsigned sweep_length = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n && !core_all_clear) begin
      adds_seen += adds;
      if (done_valid) begin
        dones_seen++;
        if (!done_expected[done_slot]) begin
          errors++;
          $display("ERROR cycle %0d: unexpected done for context %0d", cycle, done_slot);
        end
        done_expected[done_slot] = 1'b0;
        done_queue.push_back(int'(done_slot));
      end
      if (sweep_busy) begin
        sweep_length++;
      end else if (sweep_length != 0) begin
        sweeps_seen++;
        if (sweep_length != PsumSweepCycles) begin
          errors++;
          $display("ERROR: sweep lasted %0d cycles", sweep_length);
        end
        sweep_length = 0;
      end
    end
    if (cycle > WatchdogCycles || (rst_n && cycle - last_progress > StallCycles)) begin
      $display("FAIL tb_accum: watchdog at cycle %0d", cycle);
      $fatal(1);
    end
  end

  // Packing coverage, counted at the issue stage and the psum read
  int unsigned cover_split = 0;
  int unsigned cover_split_behind = 0;
  int unsigned cover_split_pair_end = 0;
  int unsigned cover_split_repeat = 0;
  int unsigned cover_passed_over = 0;
  int unsigned cover_four_events = 0;
  int unsigned cover_row_repeat = 0;
  int unsigned cover_tail_split = 0;
  int unsigned cover_tail_passed = 0;
  logic split_q = 1'b0;
  ctx_slot_t split_ctx_q;
  ordinal_t split_ordinal_q;
  logic [PsumSubBanks-1:0] read_way_q = '0;
  ctx_slot_t read_ctx_q;
  logic [PsumSubBanks-1:0][5:0] read_row_q;

  always @(posedge clk) begin
    if (rst_n && !core_all_clear && u_dut.u_issue.issue) begin
      automatic logic [4:0] take = u_dut.u_issue.take;
      automatic logic [4:0] part = u_dut.u_issue.take_part;
      automatic logic left = 1'b0;
      automatic int unsigned ways = 0;
      for (int position = 0; position < 5; position++) begin
        if ((take[position] || part[position]) && left) cover_passed_over++;
        if (!take[position] && !part[position] && u_dut.u_issue.head_present[position]
            && u_dut.u_issue.head_in_pair[position]) begin
          left = 1'b1;
        end
        if (part[position]) begin
          cover_split++;
          if (position != 0) cover_split_behind++;
          if (u_dut.u_issue.queue_q[position].pair_end) cover_split_pair_end++;
        end
      end
      // A pair's last event held back behind a split or passed-over event of its pair, with the
      // next pair's first entry in the window
      for (int position = 1; position + 1 < 5; position++) begin
        if (u_dut.u_issue.queue_q[position].pair_end && u_dut.u_issue.queue_q[position].has_event
            && !take[position] && u_dut.u_issue.head_present[position+1]) begin
          for (int earlier = 0; earlier < position; earlier++) begin
            if (part[earlier]) cover_tail_split++;
            if (u_dut.u_issue.queue_q[earlier].has_event && !take[earlier] && !part[earlier]
                && !u_dut.u_issue.head_first[earlier]) begin
              cover_tail_passed++;
            end
          end
        end
      end
      for (int way = 0; way < PsumSubBanks; way++) ways += u_dut.u_issue.s0_way_valid[way];
      if (ways == PsumSubBanks) cover_four_events++;
      if (split_q && u_dut.u_issue.queue_q[0].tag.ctx_slot == split_ctx_q
          && u_dut.u_issue.s0_way_valid[split_ordinal_q[1:0]]
          && u_dut.u_issue.s0_way_row[split_ordinal_q[1:0]] == split_ordinal_q[7:2]) begin
        cover_split_repeat++;
      end
      split_q <= part != '0;
      for (int position = 0; position < 5; position++) begin
        if (part[position]) begin
          split_ctx_q <= u_dut.u_issue.queue_q[position].tag.ctx_slot;
          split_ordinal_q <= u_dut.u_issue.queue_q[position].ordinal;
        end
      end
    end else begin
      split_q <= 1'b0;
    end

    read_way_q <= u_dut.u_lanes.s1_way_valid_q;
    read_ctx_q <= u_dut.u_lanes.s1_bundle_q.ctx_slot;
    read_row_q <= u_dut.u_lanes.s1_way_row_q;
    for (int way = 0; way < PsumSubBanks; way++) begin
      if (rst_n && u_dut.u_lanes.s1_way_valid_q[way] && read_way_q[way]
          && read_ctx_q == u_dut.u_lanes.s1_bundle_q.ctx_slot
          && read_row_q[way] == u_dut.u_lanes.s1_way_row_q[way]) begin
        cover_row_repeat++;
      end
    end
  end

  // Directed pairs for the pair-end rule: one event per entry of ordinals and cols, three
  // entries to a bundle, the pair end on the last bundle
  function automatic pair_c make_directed_pair(int unsigned ctx_slot, int unsigned tile_slot,
                                               int unsigned ordinals[$], col_vec_t cols[$]);
    pair_c pair = new();
    pair.weights = random_weights();
    pair.weights.col_valid = '1;
    pair.tag = '0;
    pair.tag.ctx_slot = ctx_slot_t'(ctx_slot);
    pair.tag.tile_slot = tile_slot[0];
    for (int first = 0; first < ordinals.size(); first += IssueWidth) begin
      logic        [IssueWidth-1:0] valid;
      psum_event_t [IssueWidth-1:0] bundle;
      valid  = '0;
      bundle = '0;
      for (int position = 0; position < IssueWidth; position++) begin
        if (first + position < ordinals.size()) begin
          valid[position] = 1'b1;
          bundle[position].ordinal = ordinal_t'(ordinals[first+position]);
          bundle[position].cols = cols[first+position];
        end
      end
      pair.bundle_valid.push_back(valid);
      pair.bundle_event.push_back(bundle);
      pair.bundle_pair_end.push_back(first + IssueWidth >= ordinals.size());
    end
    return pair;
  endfunction

  // Bundles go in back to back. With hold_weights the weight sets follow only once the events
  // of both pairs are queued, so the issue stage sees pair P's tail and pair Q side by side.
  int unsigned directed_queue_full = 0;

  task automatic run_directed_job(job_c job, bit hold_weights);
    start_job(job);
    fork
      begin
        foreach (job.pairs[pair_index]) begin
          pair_c pair = job.pairs[pair_index];
          foreach (pair.bundle_valid[index]) begin
            filter_valid = 1'b1;
            event_valid = pair.bundle_valid[index];
            events = pair.bundle_event[index];
            pair_end = pair.bundle_pair_end[index];
            tag = pair.tag;
            @(posedge clk);
            while (!filter_ready) @(posedge clk);
            last_progress = cycle;
            @(negedge clk);
          end
          if (pair.tag.ctx_end) begin
            done_expected[pair.tag.ctx_slot] = 1'b1;
            dones_wanted++;
          end
        end
        filter_valid = 1'b0;
        event_valid = '0;
        pair_end = 1'b0;
      end
      begin
        if (hold_weights) begin
          // Three entries of P and the first bundle of Q
          while (u_dut.u_issue.queue_count_q < 4'd6) @(negedge clk);
          directed_queue_full++;
        end
        foreach (job.pairs[pair_index]) begin
          weights_valid = 1'b1;
          weights = job.pairs[pair_index].weights;
          @(posedge clk);
          while (!weights_ready) @(posedge clk);
          @(negedge clk);
        end
        weights_valid = 1'b0;
      end
    join
  endtask

  // Pair P ends with C (ordinal 5, sub-bank 1) behind A (ordinal 4, six columns, split) and B
  // (ordinal 8, passed over behind A's sub-bank), and pair Q follows at once on rows 2, 4, 5
  // and 8. Mixing P's tail with Q's events would add the wrong weights to those rows.
  task automatic directed_pair_end();
    int unsigned ordinals_p[$];
    int unsigned ordinals_q[$];
    col_vec_t    cols_p[$];
    col_vec_t    cols_q[$];
    for (int variant = 0; variant < 4; variant++) begin
      job_c job = new();
      job.ctx_slot = 2;
      job.tile_slot = variant % NumTileSlots;
      ordinals_p = '{4, 8, 5};
      cols_p = '{8'b0111_1110, 8'b0001_0001, 8'b1000_0000};
      ordinals_q = '{2, 4, 5, 8};
      cols_q = '{8'b0000_0011, 8'b1100_0001, 8'b0010_0000, 8'b0000_1100};
      // Variants 2 and 3 split a five-column A and end P with a two-column C
      if (variant >= 2) begin
        cols_p = '{8'b1011_0101, 8'b0100_0010, 8'b0001_1000};
      end
      job.pairs.push_back(make_directed_pair(job.ctx_slot, job.tile_slot, ordinals_p, cols_p));
      job.pairs.push_back(make_directed_pair(job.ctx_slot, job.tile_slot, ordinals_q, cols_q));
      job.pairs.push_back(make_directed_pair(job.ctx_slot, job.tile_slot, ordinals_p, cols_q[0:2]));
      job.pairs.push_back(make_pair(job.ctx_slot, job.tile_slot, 1'b1, 1'b1));
      run_directed_job(job, variant % 2 == 0);
      while (ctx_busy != '0) @(negedge clk);
    end
  endtask

  // Weight stream in pair order
  initial begin : weight_driver
    while (!rst_n) @(negedge clk);
    foreach (weight_order[index]) send_weights(weight_order[index]);
  end

  // Main sequence
  initial begin : main_sequence
    int unsigned seed;
    if (!$value$plusargs("verilator+seed+%d", seed)) seed = 1;
    void'($urandom(seed));
    for (int ctx_slot = 0; ctx_slot < NumContexts; ctx_slot++) begin
      for (int ordinal = 0; ordinal < MaxTileEntries; ordinal++) begin
        for (int lane = 0; lane < NumLanes; lane++) psum_model[ctx_slot][ordinal][lane] = 0;
      end
    end
    build_items();

    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    last_progress = cycle;

    // Random jobs and the saturation job
    foreach (items[index]) begin
      automatic item_t item = items[index];
      if (item.kind == ItemMaskLoad) begin
        while (tile_outstanding[item.tile_slot] != 0 || tile_loading[item.tile_slot]) begin
          @(negedge clk);
        end
        tile_loading[item.tile_slot] = 1'b1;
        load_requests.push_back(item.tile_slot);
      end else begin
        automatic job_c job = jobs[item.job];
        if (item.pair == 0) start_job(job);
        send_pair(job.pairs[item.pair]);
      end
    end
    while (ctx_busy != '0) @(negedge clk);

    directed_pair_end();

    // Clear in the middle of nothing: fill context 0, clear, and expect every row back at zero
    begin
      automatic job_c job = make_job(0, 0);
      automatic job_c late_job = make_job(1, 0);
      start_job(job);
      fork
        foreach (job.pairs[index]) send_weights(job.pairs[index]);
        foreach (job.pairs[index]) send_pair(job.pairs[index]);
      join
      skip_commit[0] = 1'b1;
      while (ctx_busy != '0) @(negedge clk);
      core_all_clear = 1'b1;
      @(negedge clk);
      core_all_clear = 1'b0;
      for (int ctx_slot = 0; ctx_slot < NumContexts; ctx_slot++) begin
        for (int ordinal = 0; ordinal < MaxTileEntries; ordinal++) begin
          for (int lane = 0; lane < NumLanes; lane++) psum_model[ctx_slot][ordinal][lane] = 0;
        end
      end

      // This job arrives while the sweep is still running
      start_job(late_job);
      fork
        foreach (late_job.pairs[index]) send_weights(late_job.pairs[index]);
        foreach (late_job.pairs[index]) send_pair(late_job.pairs[index]);
      join
      while (ctx_busy != '0) @(negedge clk);
      ctx_busy[0] = 1'b1;
      ctx_tile[0] = 0;
      commit_all_lanes[0] = 1'b1;
      tile_outstanding[0]++;
      done_queue.push_back(0);
      while (ctx_busy != '0) @(negedge clk);
      repeat (10) @(negedge clk);
    end
    stimulus_done = 1;

    if (adds_seen != adds_expected) begin
      errors++;
      $display("ERROR: adds counted %0d, expected %0d", adds_seen, adds_expected);
    end
    if (dones_seen != dones_wanted) begin
      errors++;
      $display("ERROR: %0d done pulses, expected %0d", dones_seen, dones_wanted);
    end
    if (cover_split == 0 || cover_split_behind == 0 || cover_split_pair_end == 0
        || cover_split_repeat == 0 || cover_passed_over == 0 || cover_four_events == 0
        || cover_row_repeat == 0 || cover_tail_split == 0 || cover_tail_passed == 0
        || directed_queue_full != 2) begin
      errors++;
      $display(
          "ERROR: packing not covered: %0d splits (%0d behind the head, %0d of a pair end, %0d followed by the same row), %0d events passed over, %0d bundles of four events, %0d repeated row reads, %0d and %0d pair ends behind a split and a passed-over event with the next pair queued, %0d directed cases with both pairs queued",
          cover_split, cover_split_behind, cover_split_pair_end, cover_split_repeat,
          cover_passed_over, cover_four_events, cover_row_repeat, cover_tail_split,
          cover_tail_passed, directed_queue_full);
    end
    if (sweeps_seen != 2) begin
      errors++;
      $display("ERROR: %0d sweeps seen, expected 2", sweeps_seen);
    end
    if (errors == 0) begin
      $display("PASS tb_accum: seed %0d, %0d jobs, %0d commit reads, %0d adds, %0d cycles", seed,
               jobs.size() + 2, commits_checked, adds_seen, cycle);
      $display(
          "tb_accum: %0d splits (%0d behind the head, %0d of a pair end, %0d followed by the same row), %0d events passed over, %0d bundles of four events, %0d repeated row reads, %0d and %0d pair ends behind a split and a passed-over event with the next pair queued",
          cover_split, cover_split_behind, cover_split_pair_end, cover_split_repeat,
          cover_passed_over, cover_four_events, cover_row_repeat, cover_tail_split,
          cover_tail_passed);
      $finish;
    end else begin
      $display("FAIL tb_accum: %0d errors", errors);
      $fatal(1);
    end
  end

endmodule
