// Directory prefetch test: layers with random first-window requests, in-order DMA returns with
// random gaps, and flushes with a clear under traffic. Every beat the S-Buffer side receives is
// compared with the memory image, and hits must never reach the DMA's window client.
module tb_prefetch;
  import esn_pkg::*;

  localparam int unsigned Layers = 400;
  localparam int unsigned WatchdogCycles = 2_000_000;
  localparam int unsigned HeldBeats = (MaxWindowRows + 3) / 4;
  localparam int unsigned ClientDesc = 0;
  localparam int unsigned ClientWindow = 1;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic clear = 1'b0;
  logic flush = 1'b0;
  logic start = 1'b0;
  addr_t in_base = '0;
  logic [SizeWidth-1:0] in_height = '0;

  logic desc_req_valid;
  logic desc_req_ready = 1'b0;
  dma_req_t desc_req;
  logic desc_valid = 1'b0;
  logic desc_busy;
  logic window_valid = 1'b0;
  logic read_last = 1'b0;
  beat_t read_data = '0;

  logic sbuf_req_valid = 1'b0;
  logic sbuf_req_ready;
  dma_req_t sbuf_req = '0;
  logic sbuf_valid;
  logic sbuf_last;
  beat_t sbuf_data;

  logic window_req_valid;
  logic window_req_ready = 1'b0;
  dma_req_t window_req;

  always #1 clk = ~clk;

  esn_dir_prefetch u_dut (
      .clk_i                          (clk),
      .rst_ni                         (rst_n),
      .core_all_clear_i               (clear),
      .seq_dma_flush_i                (flush),
      .seq_prefetch_start_i           (start),
      .seq_prefetch_in_base_i         (in_base),
      .seq_prefetch_in_height_i       (in_height),
      .prefetch_dma_read_req_valid_o  (desc_req_valid),
      .dma_prefetch_read_req_ready_i  (desc_req_ready),
      .prefetch_dma_read_req_o        (desc_req),
      .dma_prefetch_read_valid_i      (desc_valid),
      .dma_prefetch_read_last_i       (read_last),
      .dma_prefetch_read_data_i       (read_data),
      .prefetch_dma_read_busy_o       (desc_busy),
      .sbuf_prefetch_req_valid_i      (sbuf_req_valid),
      .prefetch_sbuf_req_ready_o      (sbuf_req_ready),
      .sbuf_prefetch_req_i            (sbuf_req),
      .prefetch_sbuf_read_valid_o     (sbuf_valid),
      .prefetch_sbuf_read_last_o      (sbuf_last),
      .prefetch_sbuf_read_data_o      (sbuf_data),
      .prefetch_dma_window_req_valid_o(window_req_valid),
      .dma_prefetch_window_req_ready_i(window_req_ready),
      .prefetch_dma_window_req_o      (window_req),
      .dma_prefetch_window_valid_i    (window_valid),
      .dma_prefetch_window_last_i     (read_last),
      .dma_prefetch_window_data_i     (read_data)
  );

  esn_bind u_bind ();

  // Memory content is a function of the beat address
  function automatic beat_t memory_beat(addr_t addr);
    logic [31:0] beat_addr;
    beat_addr = addr >> 4;
    return {beat_addr ^ 32'hA5A5_0000, beat_addr * 32'd2654435761, ~beat_addr, beat_addr + 32'd7};
  endfunction

  typedef struct {
    int unsigned client;
    addr_t addr;
    logic last;
    longint unsigned due;
  } beat_entry_t;

  typedef struct {
    addr_t addr;
    logic  last;
  } expect_t;

  beat_entry_t returns[$];
  expect_t expected[$];
  longint unsigned cycle = 0;
  int errors = 0;
  int unsigned hits = 0;
  int unsigned misses = 0;
  int unsigned beats_checked = 0;
  int unsigned window_requests = 0;
  int unsigned expected_window_requests = 0;
  int unsigned clears = 0;
  int unsigned backpressure = 20;
  logic dropping = 1'b0;

  task automatic fail(string message);
    errors++;
    $display("ERROR tb_prefetch [%0d] %s", cycle, message);
  endtask

  always @(posedge clk) cycle++;

  // DMA model: requests are taken with random backpressure, beats of both clients return in
  // request order, at most one per cycle, and are dropped while flushing
  always @(posedge clk) begin
    if (rst_n) begin
      if (desc_req_valid && desc_req_ready) begin
        for (int b = 0; b < int'(desc_req.beats); b++) begin
          returns.push_back('{client: ClientDesc, addr: desc_req.addr + 16 * b,
                            last: (b == int'(desc_req.beats) - 1),
                            due: cycle + $urandom_range(3, 300)});
        end
      end
      if (window_req_valid && window_req_ready) begin
        window_requests++;
        for (int b = 0; b < int'(window_req.beats); b++) begin
          returns.push_back('{client: ClientWindow, addr: window_req.addr + 16 * b,
                            last: (b == int'(window_req.beats) - 1),
                            due: cycle + $urandom_range(3, 300)});
        end
      end
    end
  end

  always @(negedge clk) begin
    desc_valid <= 1'b0;
    window_valid <= 1'b0;
    read_last <= 1'b0;
    read_data <= {4{$urandom}};
    desc_req_ready <= !flush && ($urandom_range(0, 99) >= backpressure);
    window_req_ready <= !flush && ($urandom_range(0, 99) >= backpressure);
    if (rst_n && returns.size() != 0 && returns[0].due <= cycle && $urandom_range(0, 99) < 85) begin
      beat_entry_t entry;
      entry = returns.pop_front();
      if (!flush) begin
        desc_valid <= (entry.client == ClientDesc);
        window_valid <= (entry.client == ClientWindow);
        read_last <= entry.last;
        read_data <= memory_beat(entry.addr);
      end
    end
  end

  // The busy flag covers the directory read from the start until its last beat
  always @(posedge clk) begin
    if (rst_n && !clear && desc_valid && !desc_busy) fail("directory beat while not busy");
  end

  // S-Buffer side: every returned beat against the expected queue
  always @(posedge clk) begin
    if (rst_n && !clear && sbuf_valid) begin
      if (dropping) begin
        // Beats after a flush started belong to a stopped layer
      end else if (expected.size() == 0) begin
        fail("beat with no request outstanding");
      end else begin
        expect_t e;
        e = expected.pop_front();
        beats_checked++;
        if (sbuf_data != memory_beat(e.addr))
          fail($sformatf("beat of %08h carries wrong data", e.addr));
        if (sbuf_last != e.last)
          fail($sformatf("beat of %08h has last %0b, expected %0b", e.addr, sbuf_last, e.last));
      end
    end
  end

  // Requests are driven at the falling edge and taken by the monitor below
  int unsigned requests_taken = 0;

  always @(posedge clk) begin
    if (rst_n && sbuf_req_valid && sbuf_req_ready) begin
      requests_taken++;
      for (int b = 0; b < int'(sbuf_req.beats); b++) begin
        expected.push_back('{addr: sbuf_req.addr + 16 * b, last: (b == int'(sbuf_req.beats) - 1)
                           });
      end
    end
  end

  task automatic sbuf_request(addr_t addr, int unsigned beats);
    int unsigned taken;
    taken = requests_taken;
    @(negedge clk);
    sbuf_req_valid = 1'b1;
    sbuf_req.addr  = addr;
    sbuf_req.beats = DmaLenWidth'(beats);
    wait (requests_taken != taken);
    @(negedge clk);
    sbuf_req_valid = 1'b0;
  endtask

  task automatic wait_drained();
    int unsigned guard;
    guard = 0;
    while (expected.size() != 0 || returns.size() != 0) begin
      @(posedge clk);
      guard++;
      if (guard > 20000) begin
        fail($sformatf("%0d beats never arrived", expected.size()));
        expected.delete();
        return;
      end
    end
    repeat (3) @(posedge clk);
  endtask

  task automatic flush_and_clear();
    flush <= 1'b1;
    dropping = 1'b1;
    repeat ($urandom_range(1, 20)) @(posedge clk);
    while (returns.size() != 0) @(posedge clk);
    repeat (2) @(posedge clk);
    flush <= 1'b0;
    clear <= 1'b1;
    @(posedge clk);
    clear <= 1'b0;
    expected.delete();
    dropping = 1'b0;
    clears++;
    @(posedge clk);
  endtask

  task automatic run_layer(int unsigned index);
    int unsigned directory;
    int unsigned held;
    int unsigned first_beats;
    addr_t first_addr;
    logic expect_hit;
    int unsigned kind;
    int unsigned later;

    in_height <= SizeWidth'($urandom_range(1, 128));
    in_base   <= addr_t'({$urandom_range(0, 32'h000F_FFFF), 4'h0});
    @(posedge clk);
    directory = (int'(in_height) + 3) / 4;
    held = directory > HeldBeats ? HeldBeats : directory;
    backpressure = $urandom_range(0, 60);

    start <= 1'b1;
    @(posedge clk);
    start <= 1'b0;

    // The directory read names the first window's beats
    fork
      begin
        while (!(desc_req_valid && desc_req_ready)) @(posedge clk);
        if (desc_req.addr != in_base || int'(desc_req.beats) != held)
          fail($sformatf(
               "directory read %08h/%0d, expected %08h/%0d",
               desc_req.addr,
               desc_req.beats,
               in_base,
               held
               ));
      end
    join_none

    // The first request arrives before, during or after the directory returns
    repeat ($urandom_range(0, 400)) @(posedge clk);
    kind = $urandom_range(0, 9);
    if (kind < 6) begin
      first_addr  = in_base;
      first_beats = $urandom_range(1, held);
      expect_hit  = 1'b1;
    end else if (kind < 8 && held < 18) begin
      first_addr  = in_base;
      first_beats = $urandom_range(held + 1, 24);
      expect_hit  = 1'b0;
    end else begin
      first_addr  = in_base + 16 * $urandom_range(1, 40);
      first_beats = $urandom_range(1, 20);
      expect_hit  = 1'b0;
    end
    sbuf_request(first_addr, first_beats);
    if (expect_hit) hits++;
    else misses++;
    if (!expect_hit) expected_window_requests++;

    // Later requests of the layer always go to the DMA, even at the held address. Some layers
    // keep up to 20 of them outstanding, more than the S-Buffer loader ever does.
    later = ($urandom_range(0, 3) == 0) ? $urandom_range(8, 20) : $urandom_range(0, 4);
    for (int r = 0; r < int'(later); r++) begin
      repeat ((later > 4) ? 0 : $urandom_range(0, 30)) @(posedge clk);
      if ($urandom_range(0, 3) == 0) sbuf_request(in_base, $urandom_range(1, held));
      else sbuf_request(in_base + 16 * $urandom_range(0, 200), $urandom_range(1, 40));
      expected_window_requests++;
    end

    // Some layers stop in a flush with beats still in flight
    if ($urandom_range(0, 9) == 0) begin
      repeat ($urandom_range(0, 200)) @(posedge clk);
      flush_and_clear();
    end else begin
      wait_drained();
    end
    disable fork;
    if (window_requests != expected_window_requests) begin
      fail($sformatf(
           "layer %0d: %0d window reads reached the DMA, expected %0d",
           index,
           window_requests,
           expected_window_requests
           ));
      expected_window_requests = window_requests;
    end
  endtask

  initial begin
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);
    for (int l = 0; l < int'(Layers); l++) run_layer(l);
    if (hits < Layers / 3 || misses < Layers / 10 || clears < Layers / 30)
      fail($sformatf("too few cases: %0d hits, %0d misses, %0d clears", hits, misses, clears));
    if (errors == 0)
      $display(
          "PASS tb_prefetch: %0d layers, %0d hits, %0d misses, %0d clears, %0d beats checked",
          Layers,
          hits,
          misses,
          clears,
          beats_checked
      );
    else begin
      $display("FAIL tb_prefetch: %0d errors", errors);
      $fatal(1);
    end
    $finish;
  end

  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $display("FAIL tb_prefetch: watchdog at cycle %0d", cycle);
    $fatal(1);
  end

endmodule
