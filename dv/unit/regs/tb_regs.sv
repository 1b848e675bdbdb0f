// Register file unit test: APB timing, register map, START and ABORT, counters, binner window
module tb_regs_bench #(
    parameter bit HasBinner = 1'b0
) (
    output logic finished = 1'b0,
    output logic passed = 1'b0
);
  import esn_pkg::*;

  localparam int unsigned Seed = 32'h4E55_0002;
  localparam longint unsigned WatchdogCycles = 20_000_000;
  // Busy cycles at the largest add rate needed to carry ADDS into its high word
  localparam int unsigned WrapCycles = 8_400_000;
  localparam int unsigned MaxAdds = 64;
  localparam int unsigned BinnerWords = 32;

  // Register offsets from the register table
  localparam logic [11:0] AddrId = 12'h000;
  localparam logic [11:0] AddrCtrl = 12'h004;
  localparam logic [11:0] AddrStatus = 12'h008;
  localparam logic [11:0] AddrIrqStatus = 12'h00C;
  localparam logic [11:0] AddrIrqEnable = 12'h010;
  localparam logic [11:0] AddrChainBase = 12'h014;
  localparam logic [11:0] AddrErrCode = 12'h018;
  localparam logic [11:0] AddrErrAddr = 12'h01C;
  localparam logic [11:0] AddrMalformed = 12'h020;
  localparam logic [11:0] AddrLayersDone = 12'h024;
  localparam logic [11:0] AddrCyclesLo = 12'h030;
  localparam logic [11:0] AddrCyclesHi = 12'h034;
  localparam logic [11:0] AddrEventsLo = 12'h038;
  localparam logic [11:0] AddrEventsHi = 12'h03C;
  localparam logic [11:0] AddrAddsLo = 12'h040;
  localparam logic [11:0] AddrAddsHi = 12'h044;
  localparam logic [11:0] AddrSpuBusy0 = 12'h060;
  localparam logic [11:0] AddrBinnerFirst = 12'h100;

  localparam logic [31:0] IrqDone = 32'h1;
  localparam logic [31:0] IrqError = 32'h2;
  localparam logic [31:0] IrqAborted = 32'h4;
  localparam logic [31:0] IrqStream = 32'h8;
  localparam logic [31:0] IrqClass = 32'h10;
  localparam logic [31:0] IrqResult = 32'h20;
  localparam logic [31:0] IrqOverrun = 32'h40;
  localparam logic [31:0] IrqImplemented = HasBinner ? 32'h7F : 32'hF;
  localparam int unsigned NumWideCounters = 3;
  // Distance below the LO wrap at which the wide counters are preloaded
  localparam int unsigned PreloadMargin = 1000;

  logic clk;
  logic rst_n;
  logic psel;
  logic penable;
  logic pwrite;
  logic [11:0] paddr;
  logic [31:0] pwdata;
  logic [3:0] pstrb;
  logic pready;
  logic [31:0] prdata;
  logic pslverr;
  logic irq;
  logic start;
  logic abort;
  addr_t chain_base;
  logic busy;
  logic flushing;
  logic done;
  logic error;
  err_code_e error_code;
  addr_t error_addr;
  logic layer_done;
  logic malformed;
  logic [NumSpus-1:0] stream_error;
  logic [NumSpus-1:0][1:0] events;
  logic [NumSpus-1:0][6:0] adds;
  logic [NumSpus-1:0] spu_busy;
  logic bin_write;
  logic [4:0] bin_index;
  logic [4:0] bin_write_index;
  logic [31:0] bin_wdata;
  logic [31:0] bin_rdata;
  logic bin_class;
  logic bin_result;
  logic bin_result_pulse;
  logic result_at_clear;
  logic bin_start_valid;
  addr_t bin_chain_base;
  logic bin_start_ready;

  esn_regs #(
      .HasBinner(HasBinner)
  ) dut (
      .clk_i                    (clk),
      .rst_ni                   (rst_n),
      .apb_psel_i               (psel),
      .apb_penable_i            (penable),
      .apb_pwrite_i             (pwrite),
      .apb_paddr_i              (paddr),
      .apb_pwdata_i             (pwdata),
      .apb_pstrb_i              (pstrb),
      .apb_pready_o             (pready),
      .apb_prdata_o             (prdata),
      .apb_pslverr_o            (pslverr),
      .irq_o                    (irq),
      .regs_seq_start_o         (start),
      .regs_seq_abort_o         (abort),
      .regs_seq_chain_base_o    (chain_base),
      .seq_regs_busy_i          (busy),
      .seq_regs_flushing_i      (flushing),
      .seq_regs_done_i          (done),
      .seq_regs_error_i         (error),
      .seq_regs_error_code_i    (error_code),
      .seq_regs_error_addr_i    (error_addr),
      .seq_regs_layer_done_i    (layer_done),
      .sbuf_regs_malformed_row_i(malformed),
      .spu_regs_stream_error_i  (stream_error),
      .spu_regs_events_i        (events),
      .spu_regs_adds_i          (adds),
      .spu_regs_busy_i          (spu_busy),
      .regs_bin_write_o         (bin_write),
      .regs_bin_index_o         (bin_index),
      .regs_bin_write_index_o   (bin_write_index),
      .regs_bin_wdata_o         (bin_wdata),
      .bin_regs_rdata_i         (bin_rdata),
      .bin_regs_class_i         (bin_class),
      .bin_regs_start_valid_i   (bin_start_valid),
      .bin_regs_chain_base_i    (bin_chain_base),
      .regs_bin_start_ready_o   (bin_start_ready),
      .bin_regs_result_i        (bin_result),
      .regs_bin_chain_start_o   (),
      .regs_bin_chain_end_o     (),
      .regs_bin_result_o        ()
  );

  // A result either as a plain pulse or in the pready cycle of a write to IRQ_STATUS
  assign bin_result = bin_result_pulse || (result_at_clear && psel && penable && pready && pwrite &&
                                           (paddr[11:2] == AddrIrqStatus[11:2]));

  // Binner stand-in: sixteen plain words
  logic [31:0] binner_words[BinnerWords];

  initial begin
    foreach (binner_words[i]) binner_words[i] = '0;
  end

  always @(posedge clk) begin
    if (bin_write) binner_words[bin_write_index] <= bin_wdata;
  end

  assign bin_rdata = binner_words[bin_index];

  // The clock stops with the bench so that the other configuration runs alone
  logic clock_stop = 1'b0;

  initial begin
    clk = 1'b0;
    while (!clock_stop) #1 clk = !clk;
  end

  int unsigned errors;
  int unsigned checks;
  longint unsigned cycle;
  int unsigned start_pulses;
  int unsigned abort_pulses;

  // Reference counters, updated with what the DUT samples at each edge
  longint unsigned ref_cycles;
  longint unsigned ref_events;
  longint unsigned ref_adds;
  longint unsigned ref_spu_busy[NumSpus];
  // Counter values as of two edges back, which a read in the next access cycle returns
  longint unsigned lag_cycles;
  longint unsigned lag_events;
  longint unsigned lag_adds;
  longint unsigned lag_spu_busy[NumSpus];
  longint unsigned read_cycles;
  longint unsigned read_events;
  longint unsigned read_adds;
  longint unsigned read_spu_busy[NumSpus];
  logic [31:0] ref_irq_status;
  logic [31:0] ref_irq_enable;
  logic reset_seen = 1'b0;
  int unsigned ref_malformed;
  int unsigned ref_layers;
  logic random_traffic;
  logic max_adds;

  function automatic void fail(string message);
    errors++;
    if (errors <= 20) $display("ERROR HasBinner=%0d cycle %0d: %s", HasBinner, cycle, message);
  endfunction

  function automatic void expect_eq(string what, logic [31:0] actual, logic [31:0] expected);
    checks++;
    if (actual !== expected) fail($sformatf("%s = %08h, expected %08h", what, actual, expected));
  endfunction

  // Stand-in for the sequencer's BUSY after a start, used where starts meet
  logic auto_busy;
  int unsigned binner_starts;

  always @(posedge clk) begin
    logic write_done;
    logic binner_write;
    logic apb_start;
    logic binner_start;
    logic [31:0] irq_set;
    cycle++;
    if (start) start_pulses++;
    if (abort) abort_pulses++;
    if (!rst_n) begin
      if (pready !== 1'b0) fail("pready high in reset");
      if (irq !== 1'b0) fail("irq high in reset");
    end
    lag_cycles = ref_cycles;
    lag_events = ref_events;
    lag_adds = ref_adds;
    lag_spu_busy = ref_spu_busy;

    // Completed writes and interrupt sources
    write_done = psel && penable && pready && pwrite && (pstrb == 4'hF);
    irq_set = {
      25'd0,
      bin_result && ref_irq_status[5] &&
          !(write_done && (paddr[11:2] == AddrIrqStatus[11:2]) && pwdata[5]),
      bin_result,
      bin_class,
      (stream_error != '0) || malformed,
      error && (error_code == ErrAborted),
      error && (error_code != ErrAborted),
      done
    };

    // Exactly one pulse per whole-word write to the binner window, in its pready cycle
    binner_write = HasBinner && write_done && (paddr[11:7] == AddrBinnerFirst[11:7]);
    if (rst_n) begin
      checks++;
      if (bin_write !== binner_write)
        fail($sformatf("binner write pulse %b at %03h", bin_write, paddr));
      if (binner_write && (bin_index !== paddr[6:2] || bin_wdata !== pwdata))
        fail($sformatf("binner write index %0d data %08h", bin_index, bin_wdata));
      if (binner_write && (bin_write_index !== paddr[6:2]))
        fail($sformatf("binner write word index %0d at %03h", bin_write_index, paddr));
    end

    // Chain starts: an APB START wins, a binner request takes any other idle cycle
    apb_start = write_done && (paddr[11:2] == AddrCtrl[11:2]) && pwdata[0] && !busy;
    binner_start = HasBinner && bin_start_valid && !busy && !apb_start;
    if (rst_n) begin
      checks++;
      if (start !== (apb_start || binner_start) || bin_start_ready !== binner_start)
        fail($sformatf(
             "start %b binner ready %b, expected %b %b",
             start,
             bin_start_ready,
             apb_start || binner_start,
             binner_start
             ));
      if (binner_start && chain_base !== bin_chain_base)
        fail($sformatf("binner start with chain base %08h", chain_base));
    end
    if (rst_n && binner_start) begin
      binner_starts++;
      bin_start_valid <= 1'b0;
    end
    if (rst_n && auto_busy && start) busy <= 1'b1;

    // Interrupt state
    if (!rst_n) begin
      reset_seen = 1'b1;
      ref_irq_status = '0;
      ref_irq_enable = '0;
    end else begin
      if (write_done && (paddr[11:2] == AddrIrqStatus[11:2])) ref_irq_status &= ~pwdata;
      ref_irq_status = (ref_irq_status | irq_set) & IrqImplemented;
      if (write_done && (paddr[11:2] == AddrIrqEnable[11:2]))
        ref_irq_enable = pwdata & IrqImplemented;
    end
    if (rst_n && busy) begin
      ref_cycles++;
      for (int spu = 0; spu < NumSpus; spu++) begin
        ref_events += events[spu];
        ref_adds += adds[spu];
        if (spu_busy[spu]) ref_spu_busy[spu]++;
      end
    end
    if (rst_n && malformed) ref_malformed++;
    if (rst_n && layer_done) ref_layers++;
    if (!rst_n || start) begin
      ref_malformed = 0;
      ref_layers = 0;
      ref_cycles = 0;
      ref_events = 0;
      ref_adds = 0;
      for (int spu = 0; spu < NumSpus; spu++) ref_spu_busy[spu] = 0;
    end
    if (cycle > WatchdogCycles) begin
      $display("FAIL tb_regs: watchdog");
      $fatal(1);
    end
  end

  // irq_o is a flop that follows IRQ_STATUS and IRQ_ENABLE in the same cycle
  always @(negedge clk) begin
    checks++;
    if (reset_seen && irq !== |(ref_irq_status & ref_irq_enable))
      fail($sformatf("irq %b with IRQ_STATUS %h IRQ_ENABLE %h", irq, ref_irq_status, ref_irq_enable
           ));
  end

  // SPU traffic, changed at the falling edge
  always @(negedge clk) begin
    for (int spu = 0; spu < NumSpus; spu++) begin
      if (max_adds) begin
        events[spu] <= 2'd3;
        adds[spu] <= 7'(MaxAdds);
        spu_busy[spu] <= 1'b1;
      end else if (random_traffic) begin
        events[spu] <= 2'($urandom_range(0, 3));
        adds[spu] <= 7'($urandom_range(0, MaxAdds));
        spu_busy[spu] <= 1'($urandom);
      end else begin
        events[spu] <= '0;
        adds[spu] <= '0;
        spu_busy[spu] <= 1'b0;
      end
    end
  end

  // Hardware events placed in one access cycle of the next transfer
  int unsigned hook_cycle;

  logic hook_binner;

  task automatic apply_hook(input logic on);
    if (hook_cycle != 0 && hook_binner) begin
      if (on) bin_start_valid <= 1'b1;
    end else if (hook_cycle != 0) begin
      done <= on;
      stream_error <= on ? 8'h20 : 8'h00;
    end
  endtask

  // APB master from a falling edge; pready must be low in the first access cycle and high in
  // the second. With release_reset the reset is released as the access phase begins.
  task automatic apb_now(input logic write, input logic [11:0] addr, input logic [31:0] data,
                         input logic [3:0] strb, input logic release_reset,
                         output logic [31:0] rdata, output logic err);
    psel <= 1'b1;
    penable <= 1'b0;
    pwrite <= write;
    paddr <= addr;
    pwdata <= data;
    pstrb <= strb;
    @(negedge clk);
    penable <= 1'b1;
    if (release_reset) rst_n <= 1'b1;
    apply_hook(hook_cycle == 1);
    read_cycles = lag_cycles;
    read_events = lag_events;
    read_adds = lag_adds;
    read_spu_busy = lag_spu_busy;
    if (pready !== 1'b0) fail($sformatf("pready in first access cycle at %03h", addr));
    @(negedge clk);
    apply_hook(hook_cycle == 2);
    if (pready !== 1'b1) fail($sformatf("pready missing in second access cycle at %03h", addr));
    rdata = prdata;
    err   = pslverr;
    @(posedge clk);
    psel <= 1'b0;
    penable <= 1'b0;
    pwrite <= 1'b0;
    pwdata <= $urandom;
    @(negedge clk);
  endtask

  task automatic apb(input logic write, input logic [11:0] addr, input logic [31:0] data,
                     input logic [3:0] strb, output logic [31:0] rdata, output logic err);
    @(negedge clk);
    apb_now(write, addr, data, strb, 1'b0, rdata, err);
  endtask

  task automatic enter_reset();
    @(negedge clk);
    rst_n <= 1'b0;
    idle_cycles(3);
  endtask

  // Live reads return the counts of the cycles up to two before the first access cycle
  task automatic check_live_counters();
    logic [31:0] value;
    read_reg(AddrCyclesLo, value);
    expect_eq("live CYCLES_LO", value, read_cycles[31:0]);
    read_reg(AddrEventsLo, value);
    expect_eq("live EVENTS_LO", value, read_events[31:0]);
    read_reg(AddrAddsLo, value);
    expect_eq("live ADDS_LO", value, read_adds[31:0]);
    for (int spu = 0; spu < NumSpus; spu++) begin
      read_reg(AddrSpuBusy0 + 12'(4 * spu), value);
      expect_eq($sformatf("live SPU_BUSY%0d", spu), value, read_spu_busy[spu][31:0]);
    end
  endtask

  task automatic write_reg(input logic [11:0] addr, input logic [31:0] data);
    logic [31:0] unused;
    logic err;
    apb(1'b1, addr, data, 4'hF, unused, err);
    checks++;
    if (err !== 1'b0) fail($sformatf("pslverr on write to %03h", addr));
  endtask

  task automatic read_reg(input logic [11:0] addr, output logic [31:0] data);
    logic err;
    apb(1'b0, addr, 32'h0, 4'h0, data, err);
    checks++;
    if (err !== 1'b0) fail($sformatf("pslverr on read of %03h", addr));
  endtask

  task automatic check_reg(input string name, input logic [11:0] addr, input logic [31:0] expected);
    logic [31:0] value;
    read_reg(addr, value);
    expect_eq(name, value, expected);
  endtask

  task automatic idle_cycles(input int unsigned count);
    repeat (count) @(negedge clk);
  endtask

  // Sequencer events, each a pulse of the given length
  task automatic pulse_done(input int unsigned length);
    done <= 1'b1;
    idle_cycles(length);
    done <= 1'b0;
  endtask

  task automatic check_irq_line(input logic [31:0] status, input logic [31:0] enable);
    idle_cycles(2);
    checks++;
    if (irq !== |(status & enable))
      fail($sformatf("irq %b with status %h enable %h", irq, status, enable));
  endtask

  // Busy phase as the sequencer would show it after an accepted START
  task automatic run_busy(input int unsigned length);
    busy <= 1'b1;
    idle_cycles(length);
    busy <= 1'b0;
    idle_cycles(4);
  endtask

  task automatic check_counters(input string phase);
    logic [31:0] lo;
    logic [31:0] hi;
    read_reg(AddrCyclesLo, lo);
    read_reg(AddrCyclesHi, hi);
    expect_eq({phase, " CYCLES_LO"}, lo, ref_cycles[31:0]);
    expect_eq({phase, " CYCLES_HI"}, hi, ref_cycles[63:32]);
    read_reg(AddrEventsLo, lo);
    read_reg(AddrEventsHi, hi);
    expect_eq({phase, " EVENTS_LO"}, lo, ref_events[31:0]);
    expect_eq({phase, " EVENTS_HI"}, hi, ref_events[63:32]);
    read_reg(AddrAddsLo, lo);
    read_reg(AddrAddsHi, hi);
    expect_eq({phase, " ADDS_LO"}, lo, ref_adds[31:0]);
    expect_eq({phase, " ADDS_HI"}, hi, ref_adds[63:32]);
    for (int spu = 0; spu < NumSpus; spu++) begin
      read_reg(AddrSpuBusy0 + 12'(4 * spu), lo);
      expect_eq($sformatf("%s SPU_BUSY%0d", phase, spu), lo, ref_spu_busy[spu][31:0]);
    end
  endtask

  initial begin
    logic [31:0] value;
    logic err;
    int unsigned pulses_before;
    longint unsigned low_bound;
    logic [11:0] unmapped[$];
    logic [31:0] seed_value;
    logic [3:0] partial_strobes[$] = '{4'h0, 4'h1, 4'h3, 4'h7, 4'h8, 4'hE, 4'hC};
    logic [31:0] latched_hi[NumWideCounters];
    logic [31:0] binner_expected[BinnerWords];

    // SEED moves the stimulus as well as the initial state, and seed 1 keeps the original stimulus
    if (!$value$plusargs("verilator+seed+%d", seed_value)) seed_value = 1;
    void'($urandom(Seed + seed_value - 1));
    errors = 0;
    checks = 0;
    hook_cycle = 0;
    cycle = 0;
    start_pulses = 0;
    abort_pulses = 0;
    ref_cycles = 0;
    ref_events = 0;
    ref_adds = 0;
    ref_malformed = 0;
    ref_layers = 0;
    for (int spu = 0; spu < NumSpus; spu++) ref_spu_busy[spu] = 0;
    random_traffic = 1'b0;
    max_adds = 1'b0;
    rst_n = 1'b1;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    busy = 1'b0;
    flushing = 1'b0;
    done = 1'b0;
    error = 1'b0;
    error_code = ErrNone;
    error_addr = '0;
    layer_done = 1'b0;
    malformed = 1'b0;
    stream_error = '0;
    bin_class = 1'b0;
    bin_result_pulse = 1'b0;
    result_at_clear = 1'b0;
    bin_start_valid = 1'b0;
    bin_chain_base = '0;
    hook_binner = 1'b0;
    auto_busy = 1'b0;
    binner_starts = 0;

    // A transfer attempted during reset sees no pready
    idle_cycles(1);
    rst_n <= 1'b0;
    idle_cycles(2);
    psel <= 1'b1;
    idle_cycles(1);
    penable <= 1'b1;
    idle_cycles(4);
    psel <= 1'b0;
    penable <= 1'b0;
    rst_n <= 1'b1;

    // Reset values, all zero except ID
    check_reg("ID", AddrId, 32'h45534E01);
    check_reg("CTRL", AddrCtrl, 32'h0);
    check_reg("STATUS", AddrStatus, 32'h0);
    check_reg("IRQ_STATUS", AddrIrqStatus, 32'h0);
    check_reg("IRQ_ENABLE", AddrIrqEnable, 32'h0);
    check_reg("CHAIN_BASE", AddrChainBase, 32'h0);
    check_reg("ERR_CODE", AddrErrCode, 32'h0);
    check_reg("ERR_ADDR", AddrErrAddr, 32'h0);
    check_reg("MALFORMED_ROWS", AddrMalformed, 32'h0);
    check_reg("LAYERS_DONE", AddrLayersDone, 32'h0);
    check_counters("reset");
    for (int c = 0; c < NumWideCounters; c++) begin
      check_reg("HI before any LO read", AddrCyclesHi + 12'(8 * c), 32'h0);
    end

    // Either APB phase may fall in the first cycle after reset. The access phase first, with
    // its setup phase in the last reset cycle, then the setup phase, then a START.
    write_reg(AddrChainBase, 32'h0000_5550);
    write_reg(AddrIrqEnable, IrqImplemented);
    enter_reset();
    apb_now(1'b0, AddrChainBase, 32'h0, 4'h0, 1'b1, value, err);
    checks += 2;
    if (err !== 1'b0) fail("pslverr on a read in the first cycle after reset");
    if (value !== 32'h0) fail($sformatf("CHAIN_BASE %08h in the first cycle after reset", value));
    enter_reset();
    rst_n <= 1'b1;
    apb_now(1'b1, AddrChainBase, 32'h0000_6660, 4'hF, 1'b0, value, err);
    checks++;
    if (err !== 1'b0) fail("pslverr on a write in the first cycle after reset");
    check_reg("CHAIN_BASE written in the first cycle after reset", AddrChainBase, 32'h0000_6660);
    check_reg("IRQ_ENABLE after reset", AddrIrqEnable, 32'h0);
    enter_reset();
    pulses_before = start_pulses;
    apb_now(1'b1, AddrCtrl, 32'h1, 4'hF, 1'b1, value, err);
    checks += 2;
    if (err !== 1'b0) fail("pslverr on START in the first cycle after reset");
    if (start_pulses != pulses_before + 1) fail("START in the first cycle after reset ignored");
    enter_reset();
    rst_n <= 1'b1;
    start_pulses = 0;
    check_reg("CHAIN_BASE after reset", AddrChainBase, 32'h0);
    checks++;
    if (irq !== 1'b0) fail("irq after reset");

    // Unmapped addresses read zero and answer with pslverr
    unmapped = '{
        12'h028,
        12'h02C,
        12'h048,
        12'h04C,
        12'h050,
        12'h05C,
        12'h080,
        12'h0FC,
        12'h180,
        12'h800,
        12'hFFC
    };
    if (!HasBinner) begin
      unmapped.push_back(12'h100);
      unmapped.push_back(12'h13C);
      unmapped.push_back(12'h140);
      unmapped.push_back(12'h17C);
    end
    foreach (unmapped[i]) begin
      apb(1'b0, unmapped[i], 32'h0, 4'h0, value, err);
      checks += 2;
      if (err !== 1'b1) fail($sformatf("no pslverr on read of %03h", unmapped[i]));
      if (value !== 32'h0) fail($sformatf("unmapped %03h reads %08h", unmapped[i], value));
      apb(1'b1, unmapped[i], 32'hFFFF_FFFF, 4'hF, value, err);
      checks++;
      if (err !== 1'b1) fail($sformatf("no pslverr on write to %03h", unmapped[i]));
    end

    // Byte lanes [1:0] of the address are ignored
    check_reg("ID via offset 3", 12'h003, 32'h45534E01);

    // Read-write registers
    write_reg(AddrChainBase, 32'h1234_5678);
    check_reg("CHAIN_BASE", AddrChainBase, 32'h1234_5670);
    checks++;
    if (chain_base !== 32'h1234_5670) fail("chain base output");
    write_reg(AddrIrqEnable, 32'hFFFF_FFFF);
    check_reg("IRQ_ENABLE reserved bits", AddrIrqEnable, IrqImplemented);

    // Binner window: whole words reach the binner, a partial write does not
    if (HasBinner) begin
      for (int i = 0; i < BinnerWords; i++) begin
        binner_expected[i] = $urandom;
        write_reg(AddrBinnerFirst + 12'(4 * i), binner_expected[i]);
      end
      apb(1'b1, AddrBinnerFirst + 12'h8, 32'hFFFF_FFFF, 4'h3, value, err);
      checks++;
      if (err !== 1'b1) fail("no pslverr on a partial write to the binner window");
      for (int i = BinnerWords - 1; i >= 0; i--) begin
        check_reg($sformatf("binner word %0d", i), AddrBinnerFirst + 12'(4 * i),
                  binner_expected[i]);
      end
      check_reg("binner word via offset 1", AddrBinnerFirst + 12'h5, binner_expected[1]);
    end

    // CLASS interrupt, reserved without the binner
    write_reg(AddrIrqEnable, IrqClass);
    bin_class <= 1'b1;
    idle_cycles(1);
    bin_class <= 1'b0;
    idle_cycles(2);
    check_reg("IRQ_STATUS CLASS", AddrIrqStatus, IrqClass & IrqImplemented);
    check_reg("IRQ_ENABLE CLASS", AddrIrqEnable, IrqClass & IrqImplemented);
    write_reg(AddrIrqStatus, IrqClass);
    check_reg("IRQ_STATUS CLASS cleared", AddrIrqStatus, 32'h0);

    // RESULT, OVERRUN for a second result before the first is cleared, and no OVERRUN when a
    // result meets the write that clears RESULT
    bin_result_pulse <= 1'b1;
    idle_cycles(1);
    bin_result_pulse <= 1'b0;
    idle_cycles(2);
    check_reg("IRQ_STATUS RESULT", AddrIrqStatus, IrqResult & IrqImplemented);
    bin_result_pulse <= 1'b1;
    idle_cycles(1);
    bin_result_pulse <= 1'b0;
    idle_cycles(2);
    check_reg("IRQ_STATUS OVERRUN", AddrIrqStatus, (IrqResult | IrqOverrun) & IrqImplemented);
    write_reg(AddrIrqStatus, IrqOverrun);
    check_reg("IRQ_STATUS OVERRUN cleared", AddrIrqStatus, IrqResult & IrqImplemented);
    result_at_clear = 1'b1;
    write_reg(AddrIrqStatus, IrqResult);
    result_at_clear = 1'b0;
    check_reg("IRQ_STATUS RESULT at its clear", AddrIrqStatus, IrqResult & IrqImplemented);
    write_reg(AddrIrqStatus, IrqResult);
    check_reg("IRQ_STATUS RESULT cleared", AddrIrqStatus, 32'h0);

    write_reg(AddrIrqEnable, 32'h0000_0005);
    check_reg("IRQ_ENABLE", AddrIrqEnable, 32'h5);

    // Partial strobes write nothing and answer with pslverr
    foreach (partial_strobes[i]) begin
      apb(1'b1, AddrChainBase, 32'hABCD_EF00, partial_strobes[i], value, err);
      checks++;
      if (err !== 1'b1) fail($sformatf("no pslverr on a write with pstrb %h", partial_strobes[i]));
    end
    check_reg("CHAIN_BASE after partial writes", AddrChainBase, 32'h1234_5670);
    pulses_before = start_pulses;
    apb(1'b1, AddrCtrl, 32'h1, 4'h1, value, err);
    checks += 2;
    if (err !== 1'b1) fail("no pslverr on a partial write to CTRL");
    if (start_pulses != pulses_before) fail("START from a partial write");
    apb(1'b1, AddrIrqEnable, 32'hF, 4'hE, value, err);
    check_reg("IRQ_ENABLE after a partial write", AddrIrqEnable, 32'h5);

    // Read-only registers ignore writes without an error
    write_reg(AddrId, 32'h0);
    write_reg(AddrErrCode, 32'h7);
    write_reg(AddrLayersDone, 32'h55);
    write_reg(AddrCyclesLo, 32'h55);
    check_reg("ID after write", AddrId, 32'h45534E01);
    check_reg("ERR_CODE after write", AddrErrCode, 32'h0);
    check_reg("LAYERS_DONE after write", AddrLayersDone, 32'h0);
    check_reg("CYCLES_LO after write", AddrCyclesLo, 32'h0);

    // ABORT while idle is ignored
    write_reg(AddrCtrl, 32'h2);
    checks++;
    if (abort_pulses != 0 || start_pulses != 0) fail("ABORT while idle had an effect");

    // START while idle: one pulse, then a chain with layers, malformed rows and a stream error
    write_reg(AddrCtrl, 32'h1);
    checks++;
    if (start_pulses != 1) fail($sformatf("%0d START pulses, expected 1", start_pulses));
    random_traffic = 1'b1;
    busy <= 1'b1;
    idle_cycles(5);
    check_reg("STATUS busy", AddrStatus, 32'h1);
    write_reg(AddrCtrl, 32'h1);
    checks++;
    if (start_pulses != 1) fail("START while busy was accepted");
    for (int i = 0; i < 3; i++) begin
      layer_done <= 1'b1;
      idle_cycles(1);
      layer_done <= 1'b0;
      idle_cycles($urandom_range(1, 30));
    end
    for (int i = 0; i < 5; i++) begin
      malformed <= 1'b1;
      idle_cycles($urandom_range(1, 2));
      malformed <= 1'b0;
      idle_cycles($urandom_range(0, 3));
    end
    check_reg("STATUS stream error", AddrStatus, 32'h5);
    check_reg("IRQ_STATUS stream", AddrIrqStatus, IrqStream);
    check_irq_line(IrqStream, 32'h5);
    flushing <= 1'b1;
    idle_cycles(2);
    check_reg("STATUS flushing", AddrStatus, 32'h7);
    flushing <= 1'b0;
    check_live_counters();
    idle_cycles(300);
    done <= 1'b1;
    busy <= 1'b0;
    idle_cycles(1);
    done <= 1'b0;
    random_traffic = 1'b0;
    idle_cycles(4);
    check_reg("STATUS after done", AddrStatus, 32'h4);
    check_reg("IRQ_STATUS after done", AddrIrqStatus, IrqDone | IrqStream);
    checks++;
    if (ref_layers != 3) fail("layer pulses of the stimulus");
    check_reg("LAYERS_DONE", AddrLayersDone, ref_layers);
    check_reg("MALFORMED_ROWS", AddrMalformed, ref_malformed);
    check_counters("first chain");

    // Counters hold while idle
    idle_cycles(50);
    check_counters("idle");

    // W1C: writing zeros does nothing, ones clear
    write_reg(AddrIrqStatus, 32'h0);
    check_reg("IRQ_STATUS after W1C 0", AddrIrqStatus, IrqDone | IrqStream);
    write_reg(AddrIrqStatus, IrqDone);
    check_reg("IRQ_STATUS after W1C DONE", AddrIrqStatus, IrqStream);
    check_irq_line(IrqStream, 32'h5);
    write_reg(AddrIrqStatus, 32'hFFFF_FFFF);
    check_reg("IRQ_STATUS after W1C all", AddrIrqStatus, 32'h0);
    check_irq_line(32'h0, 32'h5);

    // A hardware set in the cycle of a W1C write wins; one cycle earlier it is cleared
    hook_cycle = 2;
    write_reg(AddrIrqStatus, IrqDone | IrqStream);
    hook_cycle = 0;
    done <= 1'b0;
    stream_error <= '0;
    check_reg("IRQ_STATUS set wins", AddrIrqStatus, IrqDone | IrqStream);
    hook_cycle = 1;
    write_reg(AddrIrqStatus, IrqDone | IrqStream);
    hook_cycle = 0;
    done <= 1'b0;
    stream_error <= '0;
    check_reg("IRQ_STATUS set before W1C", AddrIrqStatus, 32'h0);

    // An accepted START clears the status and the counters, not IRQ_STATUS
    stream_error <= 8'h01;
    idle_cycles(1);
    stream_error <= '0;
    error <= 1'b1;
    error_code <= ErrAxiRead;
    error_addr <= 32'hDEAD_BEE0;
    idle_cycles(1);
    error <= 1'b0;
    check_reg("ERR_CODE", AddrErrCode, 32'd5);
    check_reg("ERR_ADDR", AddrErrAddr, 32'hDEAD_BEE0);
    check_reg("IRQ_STATUS error", AddrIrqStatus, IrqError | IrqStream);
    check_irq_line(IrqError | IrqStream, 32'h5);
    write_reg(AddrIrqEnable, IrqError);
    check_irq_line(IrqError | IrqStream, IrqError);
    write_reg(AddrChainBase, 32'h0000_1000);
    write_reg(AddrCtrl, 32'h3);
    checks++;
    if (start_pulses != 2 || abort_pulses != 0) fail("both bits while idle did not start only");
    idle_cycles(1);
    checks++;
    if (chain_base !== 32'h0000_1000) fail("chain base not presented at START");
    check_reg("ERR_CODE after START", AddrErrCode, 32'h0);
    check_reg("ERR_ADDR after START", AddrErrAddr, 32'h0);
    check_reg("MALFORMED_ROWS after START", AddrMalformed, 32'h0);
    check_reg("LAYERS_DONE after START", AddrLayersDone, 32'h0);
    check_reg("STATUS after START", AddrStatus, 32'h0);
    check_reg("IRQ_STATUS kept by START", AddrIrqStatus, IrqError | IrqStream);
    check_counters("after START");

    // Both bits while busy abort; CHAIN_BASE writes while busy are held for the next START
    busy <= 1'b1;
    random_traffic = 1'b1;
    idle_cycles(20);
    write_reg(AddrChainBase, 32'h0000_2000);
    checks++;
    if (chain_base !== 32'h0000_2000) fail("chain base register");
    check_reg("CHAIN_BASE written while busy", AddrChainBase, 32'h0000_2000);
    check_live_counters();
    write_reg(AddrCtrl, 32'h3);
    checks++;
    if (abort_pulses != 1 || start_pulses != 2) fail("both bits while busy did not abort only");
    write_reg(AddrCtrl, 32'h2);
    checks++;
    if (abort_pulses != 2) fail("ABORT while busy");
    flushing <= 1'b1;
    idle_cycles(40);
    error <= 1'b1;
    error_code <= ErrAborted;
    error_addr <= '0;
    busy <= 1'b0;
    flushing <= 1'b0;
    idle_cycles(1);
    error <= 1'b0;
    random_traffic = 1'b0;
    idle_cycles(4);
    check_reg("ERR_CODE aborted", AddrErrCode, 32'd7);
    check_reg("IRQ_STATUS aborted", AddrIrqStatus, IrqError | IrqAborted | IrqStream);
    check_counters("aborted chain");
    write_reg(AddrIrqStatus, 32'hFFFF_FFFF);

    // Each error code reaches ERR_CODE and the matching interrupt bit
    for (int code = 1; code <= 7; code++) begin
      write_reg(AddrCtrl, 32'h1);
      busy <= 1'b1;
      idle_cycles($urandom_range(3, 20));
      error <= 1'b1;
      error_code <= err_code_e'(code);
      busy <= 1'b0;
      value = 32'($urandom) & 32'hFFFF_FFF0;
      error_addr <= value;
      idle_cycles(1);
      error <= 1'b0;
      check_reg($sformatf("ERR_CODE %0d", code), AddrErrCode, 32'(code));
      check_reg($sformatf("ERR_ADDR %0d", code), AddrErrAddr, value);
      check_reg($sformatf("IRQ_STATUS code %0d", code), AddrIrqStatus,
                code == 7 ? IrqAborted : IrqError);
      write_reg(AddrIrqStatus, 32'hFFFF_FFFF);
    end

    // Binner chain starts. A request while idle starts at once with its own chain base and
    // leaves CHAIN_BASE alone. A request in the pready cycle of an APB START waits until
    // BUSY falls. Without the binner no request is taken.
    write_reg(AddrChainBase, 32'h0000_1000);
    pulses_before = start_pulses;
    auto_busy = 1'b1;
    bin_chain_base  <= 32'h0000_7770;
    bin_start_valid <= 1'b1;
    idle_cycles(3);
    checks++;
    if (start_pulses != pulses_before + (HasBinner ? 1 : 0)) fail("binner start while idle");
    busy <= 1'b0;
    bin_start_valid <= 1'b0;
    idle_cycles(2);
    check_reg("CHAIN_BASE after a binner start", AddrChainBase, 32'h0000_1000);
    hook_cycle  = 2;
    hook_binner = 1'b1;
    write_reg(AddrCtrl, 32'h1);
    hook_cycle  = 0;
    hook_binner = 1'b0;
    idle_cycles(10);
    checks++;
    if (start_pulses != pulses_before + (HasBinner ? 2 : 1) || binner_starts != (HasBinner ? 1 : 0))
      fail("binner request beside an APB START");
    busy <= 1'b0;
    idle_cycles(3);
    checks++;
    if (start_pulses != pulses_before + (HasBinner ? 3 : 1) || binner_starts != (HasBinner ? 2 : 0))
      fail("pending binner request after BUSY fell");
    busy <= 1'b0;
    auto_busy = 1'b0;
    bin_start_valid <= 1'b0;
    idle_cycles(2);
    check_counters("binner starts");

    // Every HI word is latched by its LO read. The LO words are preloaded just below the wrap,
    // so that a short busy phase carries all three, and the HI words read before and after a
    // new LO read show the latched and then the current high word.
    write_reg(AddrCtrl, 32'h1);
    idle_cycles(2);
    dut.wide_lo_q[0] = 32'hFFFF_FFFF - PreloadMargin;
    dut.wide_lo_q[1] = 32'hFFFF_FFFF - PreloadMargin;
    dut.wide_lo_q[2] = 32'hFFFF_FFFF - PreloadMargin;
    ref_cycles[31:0] = 32'hFFFF_FFFF - PreloadMargin;
    ref_events[31:0] = 32'hFFFF_FFFF - PreloadMargin;
    ref_adds[31:0]   = 32'hFFFF_FFFF - PreloadMargin;
    for (int c = 0; c < NumWideCounters; c++) begin
      read_reg(AddrCyclesLo + 12'(8 * c), value);
      read_reg(AddrCyclesHi + 12'(8 * c), latched_hi[c]);
    end
    max_adds = 1'b1;
    busy <= 1'b1;
    idle_cycles(PreloadMargin + 100);
    busy <= 1'b0;
    max_adds = 1'b0;
    idle_cycles(4);
    checks++;
    if (ref_cycles[63:32] == 0 || ref_events[63:32] == 0 || ref_adds[63:32] == 0)
      fail("a preloaded counter did not carry");
    for (int c = 0; c < NumWideCounters; c++) begin
      check_reg("HI as latched before the carry", AddrCyclesHi + 12'(8 * c), latched_hi[c]);
    end
    check_counters("preloaded");

    // LO reads latch HI: carry ADDS into its high word, read LO, clear with START, read HI.
    // The carry takes 8.4 million cycles and does not depend on HasBinner, so only the
    // configuration without the binner runs it.
    if (!HasBinner) begin
      write_reg(AddrCtrl, 32'h1);
      max_adds = 1'b1;
      busy <= 1'b1;
      idle_cycles(WrapCycles - 2000);
      // Live LO/HI pairs around the carry form the count as of the LO read
      for (int i = 0; i < 60; i++) begin
        logic [31:0] lo;
        logic [31:0] hi;
        longint unsigned expected;
        read_reg(AddrAddsLo, lo);
        expected = read_adds;
        idle_cycles($urandom_range(0, 5));
        read_reg(AddrAddsHi, hi);
        checks++;
        if ({hi, lo} != expected)
          fail($sformatf("live ADDS %0d, expected %0d", {hi, lo}, expected));
      end
      busy <= 1'b0;
      max_adds = 1'b0;
      idle_cycles(4);
      checks++;
      if (ref_adds[63:32] == 0) fail("ADDS never carried into its high word");
      check_counters("wrap");
      read_reg(AddrAddsLo, value);
      low_bound = ref_adds;
      write_reg(AddrCtrl, 32'h1);
      check_reg("ADDS_HI snapshot after START", AddrAddsHi, low_bound[63:32]);
      check_reg("ADDS_LO after START", AddrAddsLo, 32'h0);
      check_reg("ADDS_HI after LO read", AddrAddsHi, 32'h0);
    end

    $display("tb_regs HasBinner=%0d: %0d errors in %0d checks", HasBinner, errors, checks);
    passed     = (errors == 0);
    finished   = 1'b1;
    clock_stop = 1'b1;
  end

endmodule

module tb_regs;

  logic mem_finished;
  logic mem_passed;
  logic sensor_finished;
  logic sensor_passed;

  tb_regs_bench #(
      .HasBinner(1'b0)
  ) u_mem (
      .finished(mem_finished),
      .passed  (mem_passed)
  );

  tb_regs_bench #(
      .HasBinner(1'b1)
  ) u_sensor (
      .finished(sensor_finished),
      .passed  (sensor_passed)
  );

  initial begin
    wait (mem_finished === 1'b1 && sensor_finished === 1'b1);
    if (mem_passed && sensor_passed) begin
      $display("PASS tb_regs: with and without the binner");
      $finish;
    end else begin
      $display("FAIL tb_regs");
      $fatal(1);
    end
  end

endmodule
