// Weight fetcher unit testbench
module tb_wfetch;
  import esn_pkg::*;

  localparam int unsigned WatchdogCycles = 400_000;
  localparam int unsigned MaxLatency = 80;

  logic clk;
  logic rst_n;
  logic clear;
  layer_cfg_t cfg;
  logic cmd_valid;
  logic cmd_ready;
  weight_cmd_t cmd;
  logic idle;
  logic req_valid;
  logic req_ready;
  dma_req_t req;
  logic read_valid;
  logic read_last;
  beat_t read_data;
  logic [SpusPerGroup-1:0] write_valid;
  wbuf_write_t write;
  logic [SpusPerGroup-1:0][WbufBlocks-1:0] slot_free;

  esn_wfetch #(
      .GroupIndex(0)
  ) u_wfetch (
      .clk_i                      (clk),
      .rst_ni                     (rst_n),
      .core_all_clear_i           (clear),
      .seq_all_cfg_i              (cfg),
      .seq_wfetch_cmd_valid_i     (cmd_valid),
      .wfetch_seq_cmd_ready_o     (cmd_ready),
      .seq_wfetch_cmd_i           (cmd),
      .wfetch_seq_idle_o          (idle),
      .wfetch_dma_read_req_valid_o(req_valid),
      .dma_wfetch_read_req_ready_i(req_ready),
      .wfetch_dma_read_req_o      (req),
      .dma_wfetch_read_valid_i    (read_valid),
      .dma_wfetch_read_last_i     (read_last),
      .dma_wfetch_read_data_i     (read_data),
      .wfetch_spu_write_valid_o   (write_valid),
      .wfetch_spu_write_o         (write),
      .spu_wfetch_slot_free_i     (slot_free)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  int unsigned errors;
  int unsigned cycle;

  function automatic void fail(string message);
    $display("ERROR: cycle %0d: %s", cycle, message);
    errors++;
  endfunction

  function automatic beat_t memory_beat(addr_t addr);
    return {addr, ~addr, addr ^ 32'h5a5a_a5a5, addr + 32'd1};
  endfunction

  // Expected block order, from the block address rule
  typedef struct {
    int unsigned j;
    addr_t addr;
  } block_t;
  block_t expect_q[$];
  int unsigned expect_beat;

  weight_cmd_t cmd_q[$];

  task automatic queue_command(int unsigned ob, int unsigned ib_first, int unsigned ib_count);
    weight_cmd_t c;
    block_t b;
    int unsigned kk;

    kk = cfg.kernel_positions;
    c.ob = BlockWidth'(ob);
    c.ib_first = BlockWidth'(ib_first);
    c.ib_count = (BlockWidth + 1)'(ib_count);
    cmd_q.push_back(c);
    for (int ib = ib_first; ib < ib_first + ib_count; ib++) begin
      for (int pp = 0; pp < kk; pp++) begin
        b.j = ib * kk + pp;
        b.addr = cfg.weight_base + ((ob * cfg.in_blocks + ib) * kk + pp) * 144;
        expect_q.push_back(b);
      end
    end
  endtask

  // SPU slot model: valid from the cycle after beat 8, released at random, or in
  // write order one block per release period when the period is set
  typedef struct {
    int unsigned spu;
    int unsigned slot;
  } held_t;
  logic [SpusPerGroup-1:0][WbufBlocks-1:0] slot_valid;
  int unsigned release_percent;
  int unsigned release_period;
  int unsigned release_timer;
  held_t held_q[$];

  assign slot_free = ~slot_valid;

  // DMA model: in-order returns after a random latency
  typedef struct {
    addr_t addr;
    int unsigned beats;
    int unsigned due;
  } burst_t;
  burst_t burst_q[$];
  int unsigned ready_percent;
  int unsigned gap_percent;
  int unsigned outstanding;
  int unsigned max_outstanding;
  int unsigned returned_beat;

  always @(negedge clk) begin
    if (rst_n) begin
      req_ready <= ($urandom_range(99) < ready_percent);
    end
  end

  always @(posedge clk) begin
    if (rst_n && !clear) begin
      cycle++;

      // Requests
      if (req_valid && req_ready) begin
        burst_t b;
        if (req.beats == 0 || req.beats > MaxBurstBeats)
          fail($sformatf("request of %0d beats", req.beats));
        if (req.addr[3:0] != 0) fail($sformatf("misaligned request %h", req.addr));
        b.addr  = req.addr;
        b.beats = req.beats;
        b.due   = cycle + $urandom_range(MaxLatency, 4);
        burst_q.push_back(b);
        outstanding++;
        if (outstanding > max_outstanding) max_outstanding = outstanding;
        if (outstanding > MaxWeightReadsOutstanding)
          fail($sformatf("%0d reads outstanding", outstanding));
      end

      // W-Buffer writes
      for (int spu = 0; spu < SpusPerGroup; spu++) begin
        if (write_valid[spu]) begin
          block_t b;
          if (expect_q.size() == 0) begin
            fail("write with no block expected");
          end else begin
            b = expect_q[0];
            if (spu != b.j % 2 || write.slot != (b.j / 2) % 64 || write.beat != expect_beat ||
                write.data != memory_beat(
                    b.addr + 16 * expect_beat
                )) begin
              fail($sformatf(
                   "write spu %0d slot %0d beat %0d, expected block %0d spu %0d slot %0d beat %0d",
                   spu,
                   write.slot,
                   write.beat,
                   b.j,
                   b.j % 2,
                   (b.j / 2) % 64,
                   expect_beat
                   ));
            end
            if (slot_valid[spu][write.slot])
              fail($sformatf("write into valid slot %0d of spu %0d", write.slot, spu));
            if (expect_beat == WeightBlockBeats - 1) begin
              expect_beat = 0;
              void'(expect_q.pop_front());
              slot_valid[spu][write.slot] <= 1'b1;
              if (release_period != 0) held_q.push_back('{spu, write.slot});
            end else begin
              expect_beat++;
            end
          end
        end
      end
      if (write_valid == '1) fail("write to both SPUs in one cycle");

      // Releases
      if (release_period != 0 && held_q.size() > 0 && ++release_timer >= release_period) begin
        release_timer = 0;
        slot_valid[held_q[0].spu][held_q[0].slot] <= 1'b0;
        void'(held_q.pop_front());
      end
      for (int spu = 0; spu < SpusPerGroup; spu++) begin
        for (int slot = 0; slot < WbufBlocks; slot++) begin
          if (slot_valid[spu][slot] && $urandom_range(99) < release_percent)
            slot_valid[spu][slot] <= 1'b0;
        end
      end
    end
  end

  // Read data, driven between edges
  always @(negedge clk) begin
    read_valid <= 1'b0;
    read_last  <= 1'b0;
    read_data  <= beat_t'({$urandom, $urandom, $urandom, $urandom});
    if (rst_n && burst_q.size() > 0 && burst_q[0].due <= cycle && $urandom_range(
            99
        ) >= gap_percent) begin
      read_valid <= 1'b1;
      read_data  <= memory_beat(burst_q[0].addr + 16 * returned_beat);
      read_last  <= (returned_beat == burst_q[0].beats - 1);
      if (returned_beat == burst_q[0].beats - 1) begin
        returned_beat = 0;
        void'(burst_q.pop_front());
        outstanding--;
      end else begin
        returned_beat++;
      end
    end
  end

  // Command driver
  task automatic send_commands();
    while (cmd_q.size() > 0) begin
      @(negedge clk);
      if ($urandom_range(3) != 0) begin
        cmd_valid = 1'b1;
        cmd = cmd_q[0];
        @(posedge clk);
        while (!cmd_ready) @(posedge clk);
        void'(cmd_q.pop_front());
        @(negedge clk);
        cmd_valid = 1'b0;
        cmd = weight_cmd_t'($urandom);
      end
    end
  endtask

  task automatic setup_layer(int unsigned kk, int unsigned in_blocks);
    cfg = '0;
    cfg.kernel_positions = KernelPosWidth'(kk);
    cfg.in_blocks = (BlockWidth + 1)'(in_blocks);
    cfg.weight_base = {4'h0, 24'($urandom), 4'h0};
  endtask

  task automatic run_case(string name);
    int unsigned start;
    start = cycle;
    send_commands();
    while ((expect_q.size() > 0 || !idle) && cycle - start < WatchdogCycles) @(posedge clk);
    if (expect_q.size() > 0 || !idle)
      fail($sformatf("%s: %0d blocks left, idle %0d", name, expect_q.size(), idle));
    $display("%s: %0d cycles, at most %0d reads outstanding", name, cycle - start, max_outstanding);
  endtask

  initial begin
    int unsigned seed;
    if (!$value$plusargs("verilator+seed+%d", seed)) seed = 0;
    $display("tb_wfetch: seed %0d", seed);
    errors = 0;
    cycle = 0;
    cfg = '0;
    cmd_valid = 1'b0;
    cmd = '0;
    slot_valid = '0;
    outstanding = 0;
    max_outstanding = 0;
    returned_beat = 0;
    expect_beat = 0;
    ready_percent = 70;
    gap_percent = 10;
    release_percent = 5;
    release_period = 0;
    release_timer = 0;
    clear = 1'b0;
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // Resident layer: one command for 126 blocks
    setup_layer(9, 14);
    queue_command(2, 0, 14);
    run_case("resident k3");

    // Streamed layer: runs of 49 blocks, two batches, slots wrap
    setup_layer(49, 3);
    for (int batch = 0; batch < 3; batch++) for (int ib = 0; ib < 3; ib++) queue_command(1, ib, 1);
    release_percent = 30;
    ready_percent = 100;
    gap_percent = 0;
    run_case("streamed k7");

    // Kernel 1 with many input blocks, slow release
    setup_layer(1, 32);
    queue_command(31, 0, 32);
    queue_command(31, 5, 20);
    release_percent = 2;
    ready_percent = 40;
    gap_percent = 30;
    run_case("k1");

    // Slow in-order release with every slot reused. Each burst then waits for the slots
    // of all the blocks it touches, including one it enters by a single beat.
    @(negedge clk);
    slot_valid = '0;
    setup_layer(9, 14);
    queue_command(0, 0, 14);
    queue_command(1, 0, 14);
    release_percent = 0;
    release_period = 200;
    ready_percent = 100;
    gap_percent = 0;
    run_case("in-order release");
    release_period = 0;
    held_q.delete();

    // Random runs
    for (int round = 0; round < 20; round++) begin
      int unsigned kk, n_ib;
      kk   = (round % 4 == 0) ? 1 : (round % 4 == 1) ? 9 : (round % 4 == 2) ? 25 : 49;
      n_ib = $urandom_range(32, 1);
      setup_layer(kk, n_ib);
      for (int c = 0; c < 4; c++) begin
        int unsigned first, count;
        first = $urandom_range(n_ib - 1);
        count = $urandom_range(n_ib - first, 1);
        if (count * kk > 128) count = (128 / kk > 0) ? 128 / kk : 1;
        if (first + count > n_ib) count = n_ib - first;
        queue_command($urandom_range(31), first, count);
      end
      release_percent = $urandom_range(40, 1);
      ready_percent = $urandom_range(100, 30);
      gap_percent = $urandom_range(50);
      run_case($sformatf("random %0d", round));
    end

    if (errors == 0) $display("PASS tb_wfetch");
    else $display("FAIL tb_wfetch: %0d errors", errors);
    if (errors != 0) $fatal(1);
    $finish;
  end

  initial begin
    #(64'd10 * WatchdogCycles * 10);
    $display("FAIL tb_wfetch: watchdog");
    $fatal(1);
  end

endmodule
