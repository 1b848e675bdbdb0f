// Scheduler unit test against a slot and commit reference model
module tb_sched;
  import esn_pkg::*;

  localparam int unsigned Seed = 32'h5C4E_D001;
  localparam int unsigned WatchdogCycles = 1_000_000;
  localparam int unsigned TargetContexts = 3000;
  localparam int unsigned ClearAtContext = 1200;
  localparam int unsigned MaxContexts = 4096;

  logic clk;
  logic rst_n;
  logic core_all_clear;
  logic alloc_valid;
  logic alloc_ready;
  ctx_job_t alloc_job;
  ctx_slot_t alloc_slot;
  logic [NumTileSlots-1:0] tile_busy;
  logic sched_idle;
  logic [NumContexts-1:0] ctx_valid;
  ctx_job_t [NumContexts-1:0] ctx_table;
  logic [NumSpus-1:0] done_valid;
  ctx_slot_t [NumSpus-1:0] done_slot;
  logic [NumSpus-1:0] sweep_busy;
  logic [NumGroups-1:0] commit_valid;
  ctx_slot_t [NumGroups-1:0] commit_slot;
  logic [NumGroups-1:0] commit_done;

  esn_sched dut (
      .clk_i                     (clk),
      .rst_ni                    (rst_n),
      .core_all_clear_i          (core_all_clear),
      .seq_sched_alloc_valid_i   (alloc_valid),
      .sched_seq_alloc_ready_o   (alloc_ready),
      .seq_sched_alloc_job_i     (alloc_job),
      .sched_seq_alloc_slot_o    (alloc_slot),
      .sched_seq_tile_busy_o     (tile_busy),
      .sched_seq_idle_o          (sched_idle),
      .sched_all_ctx_valid_o     (ctx_valid),
      .sched_all_ctx_o           (ctx_table),
      .spu_sched_done_valid_i    (done_valid),
      .spu_sched_done_slot_i     (done_slot),
      .spu_sched_sweep_busy_i    (sweep_busy),
      .sched_group_commit_valid_o(commit_valid),
      .sched_group_commit_slot_o (commit_slot),
      .group_sched_commit_done_i (commit_done)
  );

  esn_bind u_bind ();

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  // Reference state, contexts numbered in allocation order
  int unsigned cycle;
  int unsigned errors;
  int unsigned next_ctx;
  int unsigned epoch_first;
  int unsigned ctx_slot_of[MaxContexts];
  logic [NumGroups-1:0] ctx_exists[MaxContexts];
  logic ctx_tile[MaxContexts];
  logic [NumSpus-1:0] ctx_spu_done[MaxContexts];
  logic [NumGroups-1:0] ctx_passed[MaxContexts];
  int unsigned ctx_done_due[MaxContexts][NumSpus];
  logic [NumSpus-1:0] ctx_done_sent[MaxContexts];
  int ref_slot_ctx[NumContexts];
  int unsigned ref_alloc_slot;
  int unsigned commit_countdown[NumGroups];
  logic [NumGroups-1:0] commit_busy;
  ctx_slot_t commit_held_slot[NumGroups];
  int unsigned spu_last_due[NumSpus];
  logic silent_absent_spus;
  logic spu_in_order;
  int unsigned sweep_left;
  int unsigned commits_seen;
  int unsigned skews;
  int unsigned absent_contexts;

  function automatic void fail(string message);
    errors++;
    if (errors <= 10) $display("ERROR cycle %0d: %s", cycle, message);
  endfunction

  function automatic ctx_job_t random_job(int unsigned index);
    ctx_job_t job;
    job = '0;
    job.pass = PassWidth'($urandom_range(0, 7));
    job.tile_slot = $urandom_range(0, 3) == 0 ? 1'($urandom) : 1'((index >> 2) & 1);
    job.tile_rows = (TileRowWidth + 1)'($urandom_range(1, 32));
    job.timestep = TimestepWidth'(index & 31);
    job.group_exists = 4'b0001;
    for (int g = 1; g < NumGroups; g++) begin
      if ($urandom_range(0, 3) != 0) job.group_exists[g] = 1'b1;
    end
    for (int g = 0; g < NumGroups; g++) begin
      job.group_entries[g] = EntryCountWidth'($urandom_range(0, 256));
      job.group_ordinal_base[g] = GlobalOrdinalWidth'($urandom);
    end
    return job;
  endfunction

  // Oldest context that a group has neither committed nor stepped over
  function automatic int oldest_pending(int unsigned g);
    for (int unsigned c = epoch_first; c < next_ctx; c++) begin
      if (!ctx_passed[c][g]) return int'(c);
    end
    return -1;
  endfunction

  function automatic logic ctx_live(int unsigned c);
    return ctx_passed[c] != '1;
  endfunction

  task automatic reset_reference();
    for (int s = 0; s < NumContexts; s++) ref_slot_ctx[s] = -1;
    ref_alloc_slot = 0;
    epoch_first = next_ctx;
    commit_busy = '0;
    for (int g = 0; g < NumGroups; g++) begin
      commit_countdown[g] = 0;
    end
    for (int spu = 0; spu < NumSpus; spu++) spu_last_due[spu] = cycle;
  endtask

  initial begin
    int unsigned seed_value;
    // SEED moves the stimulus as well as the initial state, and seed 1 keeps the original stimulus
    if (!$value$plusargs("verilator+seed+%d", seed_value)) seed_value = 1;
    void'($urandom(Seed + seed_value - 1));
    rst_n = 1'b0;
    core_all_clear = 1'b0;
    alloc_valid = 1'b0;
    alloc_job = '0;
    done_valid = '0;
    done_slot = '0;
    sweep_busy = '1;
    commit_done = '0;
    cycle = 0;
    errors = 0;
    next_ctx = 0;
    commits_seen = 0;
    skews = 0;
    absent_contexts = 0;
    silent_absent_spus = 1'b0;
    spu_in_order = 1'b1;
    sweep_left = 64;
    reset_reference();
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
  end

  always @(posedge clk) begin
    if (rst_n && core_all_clear) begin
      // The scheduler clears at this edge
      cycle++;
      reset_reference();
      core_all_clear <= 1'b0;
      sweep_left = 64;
      silent_absent_spus = 1'b1;
      spu_in_order = 1'b0;
    end else if (rst_n) begin
      logic [NumContexts-1:0] exp_valid;
      logic [NumTileSlots-1:0] exp_tile_busy;
      logic exp_ready;
      logic alloc_fire;
      logic do_clear;
      cycle++;

      // Expected slot table
      exp_valid = '0;
      exp_tile_busy = '0;
      for (int s = 0; s < NumContexts; s++) begin
        if (ref_slot_ctx[s] >= 0) begin
          exp_valid[s] = 1'b1;
          exp_tile_busy[ctx_tile[ref_slot_ctx[s]]] = 1'b1;
        end
      end
      exp_ready = !exp_valid[ref_alloc_slot] && (sweep_busy == '0);
      if (ctx_valid !== exp_valid)
        fail($sformatf("ctx valid %b, expected %b", ctx_valid, exp_valid));
      if (tile_busy !== exp_tile_busy)
        fail($sformatf("tile busy %b, expected %b", tile_busy, exp_tile_busy));
      if (sched_idle !== (exp_valid == '0)) fail("idle mismatch");
      if (alloc_ready !== exp_ready)
        fail($sformatf("alloc ready %b, expected %b", alloc_ready, exp_ready));
      if (alloc_slot !== ctx_slot_t'(ref_alloc_slot)) fail("alloc slot mismatch");
      for (int s = 0; s < NumContexts; s++) begin
        if (ref_slot_ctx[s] >= 0 && ctx_table[s].tile_slot !== ctx_tile[ref_slot_ctx[s]]) begin
          fail("context table tile slot mismatch");
        end
      end

      // Commit offers: never early, never later than the skip slack
      for (int g = 0; g < NumGroups; g++) begin
        int   c;
        logic may_offer;
        c = oldest_pending(g);
        may_offer = (c >= 0) && ctx_exists[c][g] && ctx_spu_done[c][2*g] && ctx_spu_done[c][2*g+1];
        if (commit_valid[g]) begin
          if (!may_offer) begin
            fail($sformatf("group %0d offered slot %0d too early", g, commit_slot[g]));
          end else if (commit_slot[g] !== ctx_slot_t'(ctx_slot_of[c])) begin
            fail($sformatf(
                 "group %0d offered slot %0d, expected %0d", g, commit_slot[g], ctx_slot_of[c]));
          end
          if (commit_busy[g] && commit_slot[g] !== commit_held_slot[g]) fail("offer slot changed");
        end else if (commit_busy[g]) begin
          fail($sformatf("group %0d dropped its offer", g));
        end
        if (may_offer && !commit_valid[g]) fail($sformatf("group %0d offer missing", g));
      end

      // Apply this cycle's commits; a group steps over one absent context
      // per cycle
      for (int g = 0; g < NumGroups; g++) begin
        int c;
        c = oldest_pending(g);
        if (commit_done[g]) begin
          if (c >= 0) ctx_passed[c][g] = 1'b1;
          commits_seen++;
        end else if (c >= 0 && !ctx_exists[c][g]) begin
          ctx_passed[c][g] = 1'b1;
        end
      end

      // Apply this cycle's SPU done pulses
      for (int spu = 0; spu < NumSpus; spu++) begin
        if (done_valid[spu]) begin
          int c;
          c = ref_slot_ctx[done_slot[spu]];
          if (c < 0) fail("done for an empty slot in the reference");
          else ctx_spu_done[c][spu] = 1'b1;
        end
      end

      // Apply this cycle's allocation
      alloc_fire = alloc_valid && alloc_ready;
      if (alloc_fire) begin
        int unsigned c;
        c = next_ctx;
        ctx_slot_of[c] = ref_alloc_slot;
        ctx_exists[c] = alloc_job.group_exists;
        ctx_tile[c] = alloc_job.tile_slot;
        ctx_spu_done[c] = '0;
        ctx_done_sent[c] = '0;
        ctx_passed[c] = '0;
        if (alloc_job.group_exists != '1) absent_contexts++;
        for (int spu = 0; spu < NumSpus; spu++) begin
          int unsigned due;
          due = cycle + 2 + $urandom_range(0, 40);
          if ($urandom_range(0, 300) == 0) begin
            due += $urandom_range(500, 1500);
            skews++;
          end
          if (spu_in_order && due <= spu_last_due[spu]) due = spu_last_due[spu] + 1;
          if (spu_in_order) spu_last_due[spu] = due;
          ctx_done_due[c][spu] = due;
          if (silent_absent_spus && !alloc_job.group_exists[spu/2]) ctx_done_sent[c][spu] = 1'b1;
        end
        ref_slot_ctx[ref_alloc_slot] = int'(c);
        ref_alloc_slot = (ref_alloc_slot + 1) % NumContexts;
        next_ctx++;
      end

      // Free slots whose context every group has committed; done pulses
      // of absent groups that are still due are dropped with the slot
      for (int s = 0; s < NumContexts; s++) begin
        if (ref_slot_ctx[s] >= 0 && !ctx_live(ref_slot_ctx[s])) begin
          ctx_done_sent[ref_slot_ctx[s]] = '1;
          ref_slot_ctx[s] = -1;
        end
      end

      // One mid-run clear, which also restarts the sweep
      do_clear = (next_ctx == ClearAtContext) && alloc_fire;
      core_all_clear <= do_clear;

      // Commit durations
      for (int g = 0; g < NumGroups; g++) begin
        logic done_now;
        done_now = 1'b0;
        if (!do_clear && commit_valid[g] && !commit_done[g]) begin
          if (!commit_busy[g]) begin
            commit_busy[g] = 1'b1;
            commit_held_slot[g] = commit_slot[g];
            commit_countdown[g] = $urandom_range(0, 3) == 0 ? $urandom_range(20, 120) :
                $urandom_range(0, 6);
          end
          if (commit_countdown[g] == 0) begin
            done_now = 1'b1;
            commit_busy[g] = 1'b0;
          end else begin
            commit_countdown[g]--;
          end
        end else begin
          commit_busy[g] = 1'b0;
        end
        commit_done[g] <= done_now;
      end

      // SPU done pulses, at most one per SPU and cycle
      for (int spu = 0; spu < NumSpus; spu++) begin
        logic sent;
        sent = 1'b0;
        done_valid[spu] <= 1'b0;
        if (!do_clear) begin
          int unsigned first;
          first = $urandom_range(0, NumContexts - 1);
          for (int s = 0; s < NumContexts && !sent; s++) begin
            int c;
            c = ref_slot_ctx[(first+s)%NumContexts];
            if (c >= 0 && !ctx_done_sent[c][spu] && ctx_done_due[c][spu] <= cycle) begin
              if (!spu_in_order || c == oldest_unsent(spu)) begin
                ctx_done_sent[c][spu] = 1'b1;
                done_valid[spu] <= 1'b1;
                done_slot[spu]  <= ctx_slot_t'(ctx_slot_of[c]);
                sent = 1'b1;
              end
            end
          end
        end
      end

      // Sweep, then allocations with random gaps
      if (sweep_left > 0) sweep_left--;
      sweep_busy <= (sweep_left > 0) ? '1 : ($urandom_range(0, 200) == 0 ? 8'h01 : '0);
      if (do_clear) begin
        alloc_valid <= 1'b0;
      end else if (!alloc_valid || alloc_fire) begin
        alloc_valid <= (next_ctx < TargetContexts) && ($urandom_range(0, 2) != 0);
        alloc_job   <= random_job(next_ctx);
      end

      if (next_ctx >= TargetContexts && ctx_valid == '0 && exp_valid == '0) begin
        if (errors == 0 && commits_seen > 0) begin
          $display("PASS tb_sched: %0d contexts, %0d commits, %0d skewed, %0d with absent groups",
                   next_ctx, commits_seen, skews, absent_contexts);
          $finish;
        end else begin
          $display("FAIL tb_sched: %0d errors", errors);
          $fatal(1);
        end
      end
      if (cycle >= WatchdogCycles) begin
        $display("FAIL tb_sched: watchdog after %0d cycles, %0d contexts", cycle, next_ctx);
        $fatal(1);
      end
      if (errors > 10) begin
        $display("FAIL tb_sched: %0d errors", errors);
        $fatal(1);
      end
    end
  end

  function automatic int oldest_unsent(int unsigned spu);
    for (int unsigned c = epoch_first; c < next_ctx; c++) begin
      if (!ctx_done_sent[c][spu]) return int'(c);
    end
    return -1;
  endfunction

endmodule
