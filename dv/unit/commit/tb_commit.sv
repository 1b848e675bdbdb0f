// Commit unit testbench: entry store, psum reads of two SPU models, saturating reduction
`timescale 1ns / 1ps

module tb_commit;
  import esn_pkg::*;

  localparam int unsigned GroupIndex = 3;
  localparam int unsigned Seed = 32'h5EED_0003;
  localparam int unsigned WatchdogCycles = 1_000_000;
  localparam int unsigned NumTiles = 40;
  localparam int unsigned ClearRounds = 12;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = !clk;

  ctx_job_t [NumContexts-1:0] ctx_table;
  logic entry_valid;
  mask_entry_t entry;
  logic offer_valid;
  ctx_slot_t offer_slot;
  logic done;
  logic spu_valid;
  commit_read_t spu_read;
  logic [SpusPerGroup-1:0][NumLanes-1:0][PsumWidth-1:0] psum;
  logic row_valid_out;
  logic row_ready;
  logic row_has_row;
  logic row_first;
  logic row_last;
  commit_row_t row;
  ctx_job_t row_ctx;
  logic idle;
  logic core_clear = 1'b0;

  esn_commit dut (
      .clk_i                     (clk),
      .rst_ni                    (rst_n),
      .group_index_i             (GroupIndexWidth'(GroupIndex)),
      .core_all_clear_i          (core_clear),
      .sched_all_ctx_i           (ctx_table),
      .mbuf_group_entry_valid_i  (entry_valid),
      .mbuf_group_entry_i        (entry),
      .sched_group_commit_valid_i(offer_valid),
      .sched_group_commit_slot_i (offer_slot),
      .group_sched_commit_done_o (done),
      .group_spu_commit_valid_o  (spu_valid),
      .group_spu_commit_o        (spu_read),
      .spu_group_commit_psum_i   (psum),
      .commit_neuron_valid_o     (row_valid_out),
      .neuron_commit_ready_i     (row_ready),
      .commit_neuron_row_valid_o (row_has_row),
      .commit_neuron_ctx_first_o (row_first),
      .commit_neuron_ctx_last_o  (row_last),
      .commit_neuron_row_o       (row),
      .commit_neuron_ctx_o       (row_ctx),
      .commit_idle_o             (idle)
  );

  esn_bind u_bind ();

  int errors = 0;
  longint cycle = 0;
  int unsigned ready_percent = 100;
  int unsigned clears_busy = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) begin
      $display("FAIL tb_commit: watchdog after %0d cycles", cycle);
      $fatal(1);
    end
  end

  task automatic fail(string message);
    errors++;
    if (errors < 20) $display("ERROR %0t: %s", $time, message);
  endtask

  // Reference 24-bit saturating add
  function automatic logic [PsumWidth-1:0] saturate_sum(logic [PsumWidth-1:0] a,
                                                        logic [PsumWidth-1:0] b);
    longint sum;
    sum = longint'($signed(a)) + longint'($signed(b));
    if (sum > 8388607) sum = 8388607;
    if (sum < -8388608) sum = -8388608;
    return PsumWidth'(sum);
  endfunction

  // Psum contents of both SPUs per context slot and ordinal
  logic [NumLanes-1:0][PsumWidth-1:0] psum_model[SpusPerGroup][NumContexts][MaxTileEntries];
  mask_entry_t tile_entries[NumTileSlots][MaxTileEntries];
  int unsigned reads_seen;

  commit_read_t read_stage_q;
  logic read_stage_valid_q = 1'b0;

  always @(posedge clk) begin
    read_stage_valid_q <= spu_valid;
    read_stage_q <= spu_read;
    for (int spu = 0; spu < SpusPerGroup; spu++) begin
      for (int lane = 0; lane < NumLanes; lane++) begin
        if (read_stage_valid_q && read_stage_q.lanes[lane]) begin
          psum[spu][lane] <= psum_model[spu][read_stage_q.ctx_slot][read_stage_q.ordinal][lane];
        end else begin
          psum[spu][lane] <= PsumWidth'($urandom());
        end
      end
    end
    if (rst_n && spu_valid) begin
      mask_entry_t stored;
      reads_seen++;
      stored = tile_entries[ctx_table[spu_read.ctx_slot].tile_slot][spu_read.ordinal];
      if (!offer_valid || spu_read.ctx_slot != offer_slot) fail("psum read of a slot not offered");
      if (spu_read.lanes != stored.lanes) fail("psum read with the wrong lanes");
    end
  end

  // Expected rows, in commit order
  typedef struct {
    logic has_row;
    logic first;
    logic last;
    commit_row_t row;
    ctx_slot_t slot;
  } expect_t;

  expect_t expected[$];

  always @(posedge clk) begin
    if (rst_n) row_ready <= ($urandom_range(99, 0) < ready_percent);
    if (rst_n && row_valid_out && row_ready) begin
      if (expected.size() == 0) begin
        fail("row without an expected row");
      end else begin
        expect_t head;
        head = expected.pop_front();
        if (row_has_row !== head.has_row || row_first !== head.first || row_last !== head.last ||
            (head.has_row && row !== head.row) || row_ctx !== ctx_table[head.slot]) begin
          fail($sformatf(
               "row: got %0b %0b %0b ordinal %0d lanes %h, expected %0b %0b %0b ordinal %0d lanes %h",
               row_has_row,
               row_first,
               row_last,
               row.ordinal,
               row.lanes,
               head.has_row,
               head.first,
               head.last,
               head.row.ordinal,
               head.row.lanes
               ));
        end
      end
    end
    // A core clear drops every row still owed, after the one popped in its own cycle
    if (rst_n && core_clear) expected.delete();
  end

  task automatic load_tile(int tile_slot, int entries);
    for (int ordinal = 0; ordinal < entries; ordinal++) begin
      mask_entry_t value;
      value.tile_slot = 1'(tile_slot);
      value.ordinal = 8'(ordinal);
      value.row = 5'(ordinal / 8);
      value.col = 7'($urandom());
      value.lanes = ($urandom_range(3, 0) == 0) ? 16'hFFFF : 16'($urandom());
      tile_entries[tile_slot][ordinal] = value;
      entry_valid <= 1'b1;
      entry <= value;
      @(posedge clk);
    end
    entry_valid <= 1'b0;
  endtask

  // Psum model and expected rows of one context
  task automatic expect_context(int slot, int tile_slot, int entries);
    ctx_job_t ctx;
    ctx = ctx_table[slot];
    for (int spu = 0; spu < SpusPerGroup; spu++) begin
      for (int ordinal = 0; ordinal < entries; ordinal++) begin
        for (int lane = 0; lane < NumLanes; lane++) begin
          unique case ($urandom_range(
              3, 0
          ))
            0: psum_model[spu][slot][ordinal][lane] = 24'h7FFFF0 + 24'($urandom_range(15, 0));
            1: psum_model[spu][slot][ordinal][lane] = 24'h800000 + 24'($urandom_range(15, 0));
            default: psum_model[spu][slot][ordinal][lane] = 24'($urandom());
          endcase
        end
      end
    end
    if (ctx.group_exists[GroupIndex]) begin
      if (entries == 0) begin
        expected.push_back('{1'b0, 1'b1, 1'b1, '0, 2'(slot)});
      end
      for (int ordinal = 0; ordinal < entries; ordinal++) begin
        expect_t item;
        item.has_row = 1'b1;
        item.first = (ordinal == 0);
        item.last = (ordinal == entries - 1);
        item.slot = 2'(slot);
        item.row.ordinal = 8'(ordinal);
        item.row.row = tile_entries[tile_slot][ordinal].row;
        item.row.col = tile_entries[tile_slot][ordinal].col;
        item.row.lanes = tile_entries[tile_slot][ordinal].lanes;
        for (int lane = 0; lane < NumLanes; lane++) begin
          item.row.current[lane] = item.row.lanes[lane] ? saturate_sum(
              psum_model[0][slot][ordinal][lane], psum_model[1][slot][ordinal][lane]) : '0;
        end
        expected.push_back(item);
      end
    end
  endtask

  // SEED moves the stimulus as well as the initial state, and seed 1 keeps the original stimulus
  int unsigned seed;

  initial begin
    int   slot;
    int   contexts;
    logic back_to_back;
    if (!$value$plusargs("verilator+seed+%d", seed)) seed = 1;
    void'($urandom(Seed + seed - 1));
    entry_valid = 1'b0;
    entry = '0;
    offer_valid = 1'b0;
    offer_slot = '0;
    ctx_table = '0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    slot = 0;
    contexts = 0;
    back_to_back = 1'b0;
    for (int tile = 0; tile < NumTiles; tile++) begin
      int entries;
      int tile_slot;
      int kind;
      tile_slot = tile % 2;
      kind = $urandom_range(9, 0);
      entries = (kind == 0) ? 0 : (kind == 1) ? 1 : (kind == 2) ? 256 : $urandom_range(60, 2);
      ready_percent = (tile % 3 == 0) ? 100 : $urandom_range(90, 10);
      load_tile(tile_slot, entries);
      for (int t = 0; t < 3; t++) begin
        ctx_job_t ctx;
        int unsigned timeout;
        ctx = '0;
        ctx.tile_slot = 1'(tile_slot);
        ctx.timestep = 6'(t);
        ctx.group_exists = 4'($urandom());
        if ($urandom_range(3, 0) != 0) ctx.group_exists[GroupIndex] = 1'b1;
        for (int group = 0; group < NumGroups; group++) begin
          ctx.group_entries[group] = 9'($urandom_range(256, 0));
          ctx.group_ordinal_base[group] = 15'($urandom());
        end
        ctx.group_entries[GroupIndex] = 9'(entries);
        ctx_table[slot] = ctx;
        expect_context(slot, tile_slot, entries);
        if (!back_to_back) begin
          repeat ($urandom_range(3, 1)) @(posedge clk);
          offer_valid <= 1'b1;
        end
        offer_slot <= 2'(slot);
        timeout = 0;
        do begin
          @(posedge clk);
          timeout++;
        end while (!done);
        if (expected.size() != 0) fail("commit done before its rows were handed on");
        if (!ctx.group_exists[GroupIndex] && timeout > 3) fail("absent group not done at once");
        // The next offer follows in the cycle after done, or the offer drops
        back_to_back = (t < 2) && ($urandom_range(1, 0) == 0);
        if (!back_to_back) offer_valid <= 1'b0;
        slot = (slot + 1) % NumContexts;
        contexts++;
      end
    end
    offer_valid <= 1'b0;
    repeat (10) @(posedge clk);
    if (!idle) fail("commit not idle at the end");

    // Core clear during a commit, then the same context again from its first ordinal
    for (int round = 0; round < ClearRounds; round++) begin
      int tile_slot;
      int entries;
      int wait_cycles;
      ctx_job_t ctx;
      tile_slot = round % 2;
      entries   = $urandom_range(60, 8);
      load_tile(tile_slot, entries);
      ctx = '0;
      ctx.tile_slot = 1'(tile_slot);
      ctx.group_exists[GroupIndex] = 1'b1;
      ctx.group_entries[GroupIndex] = 9'(entries);
      ctx_table[slot] = ctx;
      expect_context(slot, tile_slot, entries);
      ready_percent = $urandom_range(40, 5);
      offer_slot  <= 2'(slot);
      offer_valid <= 1'b1;
      wait_cycles = $urandom_range(entries, 1);
      for (int step = 0; step < wait_cycles && !done; step++) @(posedge clk);
      if (done) begin
        offer_valid <= 1'b0;
        @(posedge clk);
      end
      clears_busy += int'(!idle);

      // The scheduler's offer goes away in the cycle after the clear, as the scheduler is
      // cleared too
      core_clear <= 1'b1;
      @(posedge clk);
      core_clear  <= 1'b0;
      offer_valid <= 1'b0;
      @(negedge clk);
      if (!idle || row_valid_out || spu_valid || done) fail("commit not idle after a core clear");
      if (expected.size() != 0) fail("rows still expected after a core clear");

      expect_context(slot, tile_slot, entries);
      @(posedge clk);
      offer_valid <= 1'b1;
      do @(posedge clk); while (!done);
      offer_valid <= 1'b0;
      if (expected.size() != 0) fail("commit after a core clear done before its rows");
      slot = (slot + 1) % NumContexts;
      contexts++;
    end
    repeat (10) @(posedge clk);
    if (!idle) fail("commit not idle after the clear rounds");
    if (clears_busy == 0) fail("no core clear landed during a commit");

    if (errors == 0) begin
      $display(
          "PASS tb_commit: %0d contexts, %0d psum reads, %0d clears in a commit, seed %0d, %0d cycles",
          contexts, reads_seen, clears_busy, seed, cycle);
      $finish;
    end else begin
      $display("FAIL tb_commit: %0d errors", errors);
      $fatal(1);
    end
  end

endmodule
