// Top-level testbench of esn_sensor
module tb_esn_sensor;

  import esn_tb_pkg::*;

  localparam int unsigned ResetCycles = 4;
  localparam int unsigned IdleMargin = 4;
  localparam int unsigned SweepLimit = 9000;
  localparam int unsigned SettleCycles = 2000;
  localparam int unsigned StartLatency = 64;
  localparam int unsigned ChainCount = 3;
  localparam int unsigned ApbChain = 2;
  localparam int unsigned MaxClasses = 512;
  localparam int unsigned StatusPollCycles = 40;

  // Binner registers and fields
  localparam int unsigned RegBinCtrl = 32'h100;
  localparam int unsigned RegBinStatus = 32'h104;
  localparam int unsigned RegBinWindow = 32'h108;
  localparam int unsigned RegBinIdle = 32'h10C;
  localparam int unsigned RegBinShape = 32'h110;
  localparam int unsigned RegBinSet0Base = 32'h114;
  localparam int unsigned RegBinChain1 = 32'h124;
  localparam int unsigned RegBinEvents = 32'h128;
  localparam int unsigned RegBinStarts = 32'h138;
  localparam int unsigned RegBinLast = 32'h13C;
  localparam logic [31:0] BinEnable = 32'h1;
  localparam logic [31:0] BinSweeping = 32'h1;
  localparam logic [31:0] BinSet0Full = 32'h2;
  localparam logic [31:0] BinSet1Full = 32'h4;
  localparam logic [31:0] BinHeld = 32'h8;
  localparam logic [31:0] BinTimestep = 32'h1F00;
  localparam logic [31:0] BinFillingSet = 32'h1_0000;
  localparam logic [31:0] IrqClass = 32'h10;
  localparam logic [31:0] IrqAll = 32'h1F;
  localparam logic [31:0] IrqChainEnd = IrqDone | IrqError | IrqAborted;
  localparam logic [1:0] RespSlverr = 2'b10;

  // Chains, binner model, streams and checks (C side)
  import "DPI-C" function int esn_sensor_build(
    input string spec,
    input int unsigned seed
  );
  import "DPI-C" function int unsigned esn_sensor_setting(input int unsigned offset);
  import "DPI-C" function void esn_sensor_enable(input int unsigned window);
  import "DPI-C" function void esn_sensor_discard();
  import "DPI-C" function void esn_sensor_word(input longint unsigned word);
  import "DPI-C" function void esn_sensor_idle();
  import "DPI-C" function int esn_sensor_window_open();
  import "DPI-C" function int unsigned esn_sensor_wrapped_windows();
  import "DPI-C" function void esn_sensor_region_fault(
    input int unsigned set,
    input int unsigned t,
    input int unsigned resp
  );
  import "DPI-C" function int unsigned esn_sensor_window_status();
  import "DPI-C" function int unsigned esn_sensor_pending();
  import "DPI-C" function int esn_sensor_closing_marker(output longint unsigned word);
  import "DPI-C" function int esn_sensor_chain_start(input int unsigned chain);
  import "DPI-C" function int esn_sensor_check_regions(input int unsigned set);
  import "DPI-C" function void esn_sensor_packets_only(input int unsigned set);
  import "DPI-C" function int esn_sensor_check_chain();
  import "DPI-C" function int esn_sensor_check_partial(input int unsigned layers_done);
  import "DPI-C" function void esn_sensor_rebase();
  import "DPI-C" function int unsigned esn_sensor_expect_reg(
    input int unsigned offset,
    output int known
  );
  import "DPI-C" function int unsigned esn_sensor_class_words();
  import "DPI-C" function int unsigned esn_sensor_class_word(input int unsigned index);
  import "DPI-C" function int esn_sensor_stream(
    input string spec,
    input int unsigned seed
  );
  import "DPI-C" function int esn_sensor_stream_next(
    output longint unsigned word,
    output int unsigned delay
  );

  `include "dv/tb/esn_tb_ports.svh"

  // Binner ports
  logic [ 63:0] aer_tdata;
  logic         aer_tvalid;
  logic         aer_tready;
  logic [ 31:0] cls_tdata;
  logic         cls_tlast;
  logic         cls_tvalid;
  logic         cls_tready;

  esn_sensor u_dut (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .irq_o              (irq_o),
      .apb_psel_i         (apb_psel),
      .apb_penable_i      (apb_penable),
      .apb_pwrite_i       (apb_pwrite),
      .apb_paddr_i        (apb_paddr),
      .apb_pwdata_i       (apb_pwdata),
      .apb_pstrb_i        (apb_pstrb),
      .apb_pready_o       (apb_pready),
      .apb_prdata_o       (apb_prdata),
      .apb_pslverr_o      (apb_pslverr),
      .m_axi_arid_o       (m_axi_arid),
      .m_axi_araddr_o     (m_axi_araddr),
      .m_axi_arlen_o      (m_axi_arlen),
      .m_axi_arsize_o     (m_axi_arsize),
      .m_axi_arburst_o    (m_axi_arburst),
      .m_axi_arvalid_o    (m_axi_arvalid),
      .m_axi_arready_i    (m_axi_arready),
      .m_axi_rid_i        (m_axi_rid),
      .m_axi_rdata_i      (m_axi_rdata),
      .m_axi_rresp_i      (m_axi_rresp),
      .m_axi_rlast_i      (m_axi_rlast),
      .m_axi_rvalid_i     (m_axi_rvalid),
      .m_axi_rready_o     (m_axi_rready),
      .m_axi_awid_o       (m_axi_awid),
      .m_axi_awaddr_o     (m_axi_awaddr),
      .m_axi_awlen_o      (m_axi_awlen),
      .m_axi_awsize_o     (m_axi_awsize),
      .m_axi_awburst_o    (m_axi_awburst),
      .m_axi_awvalid_o    (m_axi_awvalid),
      .m_axi_awready_i    (m_axi_awready),
      .m_axi_wdata_o      (m_axi_wdata),
      .m_axi_wstrb_o      (m_axi_wstrb),
      .m_axi_wlast_o      (m_axi_wlast),
      .m_axi_wvalid_o     (m_axi_wvalid),
      .m_axi_wready_i     (m_axi_wready),
      .m_axi_bid_i        (m_axi_bid),
      .m_axi_bresp_i      (m_axi_bresp),
      .m_axi_bvalid_i     (m_axi_bvalid),
      .m_axi_bready_o     (m_axi_bready),
      .s_axis_aer_tdata_i (aer_tdata),
      .s_axis_aer_tvalid_i(aer_tvalid),
      .s_axis_aer_tready_o(aer_tready),
      .m_axis_cls_tdata_o (cls_tdata),
      .m_axis_cls_tlast_o (cls_tlast),
      .m_axis_cls_tvalid_o(cls_tvalid),
      .m_axis_cls_tready_i(cls_tready)
  );

  `include "dv/tb/esn_tb_apb.svh"

  // Test settings
  string test_kind;
  string test_name;
  string chain_spec;
  string stream_spec;
  string second_stream_spec;
  int unsigned seed;
  int unsigned window;
  int unsigned idle_cycles;
  int unsigned class_backpressure;
  longint unsigned timeout_cycles;
  longint unsigned after_reads;
  bit expect_held;
  bit expect_wrap;
  bit abort_in_class;

  // Chains as seen at the ports
  logic [31:0] chain_base[ChainCount];
  logic [31:0] set_base[2];
  logic [31:0] set_bytes;
  bit chain_running;
  int unsigned running_chain;
  bit region_check_due[2];
  bit stopped_chain_due;
  int unsigned chains_started;
  int unsigned chains_ended;
  longint unsigned chain_end_cycle;
  int unsigned binner_starts;
  int unsigned apb_wins;
  longint unsigned reads_at_start;
  int unsigned start_order[$];
  int unsigned set_write_bursts;

  // Class words of the running chain
  logic [31:0] class_words[$];
  int unsigned class_words_at_abort;
  bit class_last_seen;
  bit class_hold_last;
  bit class_release;

  // Stream driver state
  bit stream_pause;
  bit stream_abandon;
  bit stream_busy;
  longint unsigned last_accept_cycle;
  longint unsigned held_cycles;
  longint unsigned words_accepted;

  // BIN_STATUS polled while the stream runs
  bit status_watch;
  int unsigned status_polls;
  int unsigned held_with_sets_full;

  int unsigned reset_epoch;
  semaphore apb_lock = new(1);

  // Test end
  function automatic void finish_test();
    $display("[%0d] %0d chains started (%0d by the binner), %0d ended, %0d words accepted, %0d held cycles",
             cycle, chains_started, binner_starts, chains_ended, words_accepted, held_cycles);
    $display("[%0d] registers compared in full for %0d of %0d ended chains", cycle, chains_fully_compared,
             chains_ended);
    if (status_polls != 0)
      $display("[%0d] BIN_STATUS read %0d times, %0d with HELD and both sets full", cycle, status_polls,
               held_with_sets_full);
    if (error_count == 0) begin
      $display("PASS %s cycles=%0d", test_name, cycle);
      $finish;
    end else begin
      $display("FAIL %s cycles=%0d errors=%0d", test_name, cycle, error_count);
      $fatal(1, "%s failed", test_name);
    end
  endfunction

  // Watchdog and error limit
  always @(posedge clk_i) begin
    if (cycle >= timeout_cycles) begin
      tb_error($sformatf("watchdog: test still running after %0d cycles", cycle));
      finish_test();
    end
    if (error_count >= ErrorLimit) begin
      $display("stopping after %0d errors", error_count);
      finish_test();
    end
  end

  // APB access shared by the sequence and the chain end handler
  task automatic bus_write(input int unsigned offset, input logic [31:0] value);
    apb_lock.get(1);
    reg_write(offset, value);
    apb_lock.put(1);
  endtask

  task automatic bus_read(input int unsigned offset, output logic [31:0] value);
    apb_lock.get(1);
    reg_read(offset, value);
    apb_lock.put(1);
  endtask

  task automatic bus_expect(input int unsigned offset, input logic [31:0] expected,
                            input logic [31:0] mask, input string what);
    apb_lock.get(1);
    reg_expect(offset, expected, mask, what);
    apb_lock.put(1);
  endtask

  // Stream ports refuse transfers in reset, from the edges the AXI checker checks
  always @(posedge clk_i) begin
    if (!u_axi_chk.first_edge && (!rst_ni || u_axi_chk.edges_since_reset < 2) && (aer_tready || cls_tvalid))
      tb_error($sformatf("in reset: s_axis_aer_tready %0d m_axis_cls_tvalid %0d", aer_tready,
                         cls_tvalid));
  end

  // Address-event driver
  task automatic drive_stream();
    longint unsigned word;
    int unsigned delay;
    stream_busy = 1'b1;
    while (!stream_abandon && esn_sensor_stream_next(word, delay) != 0) begin
      repeat (delay) @(posedge clk_i);
      while (stream_pause && !stream_abandon) @(posedge clk_i);
      if (!stream_abandon) present_word(word);
    end
    stream_busy = 1'b0;
  endtask

  // Holds the word until the port takes it, and returns on the edge that takes it
  task automatic present_word(input longint unsigned word);
    #(DriveSkew);
    aer_tdata  = word;
    aer_tvalid = 1'b1;
    do @(posedge clk_i); while (!(aer_tready && rst_ni) && !stream_abandon);
    #(DriveSkew);
    aer_tvalid = 1'b0;
    aer_tdata  = $urandom;
  endtask

  // Accepted words go to the model in order, with the idle timeouts between them
  always @(posedge clk_i) begin
    if (rst_ni && aer_tvalid && !aer_tready) held_cycles <= held_cycles + 1;
    if (rst_ni && aer_tvalid && aer_tready) begin
      if (idle_cycles != 0 && esn_sensor_window_open() != 0
          && cycle - last_accept_cycle + IdleMargin >= idle_cycles
          && cycle - last_accept_cycle <= idle_cycles + IdleMargin)
        tb_error($sformatf(
                 "word taken %0d cycles after the last one, too close to BIN_IDLE %0d to predict",
                 cycle - last_accept_cycle,
                 idle_cycles
                 ));
      esn_sensor_word(aer_tdata);
      last_accept_cycle <= cycle;
      words_accepted <= words_accepted + 1;
    end else if (idle_cycles != 0 && esn_sensor_window_open() != 0
                 && cycle - last_accept_cycle == idle_cycles + IdleMargin) begin
      esn_sensor_idle();
    end
  end

  // Class word sink with random backpressure, and a hold on the last word for the START race
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cls_tready <= 1'b0;
    end else begin
      if (cls_tvalid && cls_tready) begin
        if (!chain_running)
          tb_error($sformatf("class word 0x%08x taken %0d cycles after irq_o rose at the end of chain %0d",
                             cls_tdata, cycle - chain_end_cycle, running_chain));
        if (class_last_seen) tb_error("class word after the tlast of the frame");
        class_words.push_back(cls_tdata);
        if (cls_tlast) class_last_seen <= 1'b1;
      end
      if (class_hold_last && cls_tvalid && !cls_tready
          && class_words.size() + 1 == esn_sensor_class_words())
        cls_tready <= class_release;
      else if (class_hold_last && !class_release && class_words.size() + 1 >= esn_sensor_class_words())
        cls_tready <= 1'b0;
      else cls_tready <= ($urandom % 100) >= class_backpressure;
    end
  end

  logic [31:0] cls_tdata_q;
  logic        cls_tlast_q;
  logic        cls_stalled_q;

  always @(posedge clk_i) begin
    if (rst_ni && cls_stalled_q && (!cls_tvalid || cls_tdata != cls_tdata_q || cls_tlast != cls_tlast_q))
      tb_error("m_axis_cls payload changed or tvalid dropped before tready");
    cls_stalled_q <= rst_ni && cls_tvalid && !cls_tready;
    cls_tdata_q   <= cls_tdata;
    cls_tlast_q   <= cls_tlast;
  end

  // Chain starts and first input reads, seen on AR. A chain reads its first descriptor first.
  always @(posedge clk_i) begin
    if (rst_ni && m_axi_awvalid && m_axi_awready)
      for (int unsigned set = 0; set < 2; set++)
        if (m_axi_awaddr >= set_base[set] && m_axi_awaddr - set_base[set] < set_bytes) set_write_bursts++;
    if (rst_ni && m_axi_arvalid && m_axi_arready) begin
      for (int unsigned chain = 0; chain < ChainCount; chain++)
        if (m_axi_araddr == chain_base[chain]) chain_started(chain);
      for (int unsigned set = 0; set < 2; set++)
        if (region_check_due[set] && m_axi_araddr >= set_base[set]
            && m_axi_araddr - set_base[set] < set_bytes) begin
          region_check_due[set] = 1'b0;
          if (esn_sensor_check_regions(set) != 0)
            tb_error($sformatf("the regions of set %0d differ from the model", set));
        end
    end
  end

  function automatic void chain_started(input int unsigned chain);
    if (chain_running)
      tb_error($sformatf("chain %0d started while chain %0d runs", chain, running_chain));
    if (esn_sensor_chain_start(chain) != 0)
      tb_error($sformatf("chain %0d started out of order or without a full set", chain));
    $display("[%0d] chain %0d started", cycle, chain);

    chain_running = 1'b1;
    running_chain = chain;
    chains_started++;
    start_order.push_back(chain);
    reads_at_start = u_memory.read_bursts;
    class_words.delete();
    class_last_seen = 1'b0;
    if (chain != ApbChain) begin
      binner_starts++;
      region_check_due[chain] = 1'b1;
    end
  endfunction

  // Chain end: memory and class words at the edge the interrupt rises, registers after it
  logic irq_q;
  event chain_ended_event;

  // The model's registers of the chain that ended, kept before the next start replaces them
  int unsigned ended_chain;
  logic [31:0] ended_expected[RegAddsHi/4+1];
  bit ended_known[RegAddsHi/4+1];
  int unsigned chains_fully_compared;

  always @(posedge clk_i) begin
    int known;
    irq_q <= irq_o;
    if (rst_ni && irq_o && !irq_q && chain_running) begin
      if (!stopped_chain_due) begin
        if (esn_sensor_check_chain() != 0)
          tb_error($sformatf("memory differs from the model after chain %0d", running_chain));
        check_class_frame();
        ended_chain = running_chain;
        for (int unsigned offset = RegStatus; offset <= RegAddsHi; offset += 4) begin
          ended_expected[offset/4] = esn_sensor_expect_reg(offset, known);
          ended_known[offset/4] = known != 0 && reg_mapped(offset);
        end
      end
      chain_running = 1'b0;
      chain_end_cycle = cycle;
      region_check_due[0] = 1'b0;
      region_check_due[1] = 1'b0;
      chains_ended++;
      ->chain_ended_event;
    end
  end

  function automatic void check_class_frame();
    int unsigned expected_words = esn_sensor_class_words();
    if (class_words.size() != expected_words)
      tb_error($sformatf(
               "chain %0d sent %0d class words, the model expects %0d",
               running_chain,
               class_words.size(),
               expected_words
               ));
    if (expected_words != 0 && !class_last_seen) tb_error("class frame without tlast");
    foreach (class_words[index])
      if (index < expected_words && class_words[index] != esn_sensor_class_word(index))
        tb_error($sformatf(
                 "class %0d: count %0d, the model expects %0d",
                 index,
                 class_words[index],
                 esn_sensor_class_word(index)
                 ));
  endfunction

  // Registers of each ended chain, read in this order. A start clears them, so a value counts
  // only when a later STATUS read still shows BUSY low.
  localparam int unsigned ResultReads = 14;
  localparam int unsigned ResultOrder[ResultReads] = '{
      RegStatus,
      RegIrqStatus,
      RegEventsLo,
      RegEventsLo + 4,
      RegStatus,
      RegAddsLo,
      RegAddsHi,
      RegStatus,
      RegLayersDone,
      RegErrCode,
      RegStatus,
      RegMalformedRows,
      RegErrAddr,
      RegStatus
  };

  function automatic void compare_result_reg(input int unsigned offset, input logic [31:0] value);
    logic [31:0] mask = offset == RegIrqStatus ? IrqAll : '1;
    if (ended_known[offset/4] && (value & mask) != ended_expected[offset/4])
      tb_error($sformatf(
               "chain %0d: register 0x%03x reads 0x%08x, the model expects 0x%08x",
               ended_chain,
               offset,
               value,
               ended_expected[offset/4]
               ));
  endfunction

  task automatic handle_chain_ends();
    logic [31:0] value;
    logic [31:0] irq_status;
    logic [31:0] error_code;
    logic [31:0] layers_done;
    int unsigned pending_offsets[$];
    logic [31:0] pending_values[$];
    int unsigned compared;
    bit irq_read;
    int unsigned epoch;
    forever begin
      @(chain_ended_event);
      epoch = reset_epoch;
      apb_lock.get(1);
      if (epoch != reset_epoch) begin
        apb_lock.put(1);
        continue;
      end
      if (stopped_chain_due) begin
        reg_read(RegIrqStatus, irq_status);
        reg_read(RegErrCode, error_code);
        reg_read(RegLayersDone, layers_done);
        if ((irq_status & IrqAborted) == 0 || error_code != ErrAborted)
          tb_error($sformatf("after ABORT: IRQ_STATUS 0x%0x ERR_CODE %0d", irq_status, error_code));
        if (esn_sensor_check_partial(layers_done) != 0)
          tb_error("memory outside the aborted layer differs from the model");
        if (abort_in_class && (class_last_seen || class_words.size() > class_words_at_abort + 1))
          tb_error($sformatf(
                   "class frame went on after ABORT: %0d words then, %0d at the end, tlast %0d",
                   class_words_at_abort,
                   class_words.size(),
                   class_last_seen
                   ));
        if (abort_in_class)
          foreach (class_words[index])
            if (class_words[index] != esn_sensor_class_word(index))
              tb_error($sformatf("class %0d before ABORT: count %0d, the model expects %0d", index,
                                 class_words[index], esn_sensor_class_word(index)));
        if (abort_in_class)
          $display("[%0d] ABORT after %0d class words, %0d taken in all", cycle, class_words_at_abort,
                   class_words.size());
        stopped_chain_due = 1'b0;
      end else begin
        compared = 0;
        irq_read = 1'b0;
        pending_offsets.delete();
        pending_values.delete();
        for (int unsigned index = 0; index < ResultReads; index++) begin
          reg_read(ResultOrder[index], value);
          if (ResultOrder[index] == RegIrqStatus) begin
            irq_status = value;
            irq_read = 1'b1;
          end
          if (ResultOrder[index] != RegStatus) begin
            pending_offsets.push_back(ResultOrder[index]);
            pending_values.push_back(value);
            continue;
          end
          if ((value & StatusBusy) != 0) break;
          compare_result_reg(RegStatus, value);
          foreach (pending_offsets[item]) compare_result_reg(pending_offsets[item], pending_values[item]);
          compared += pending_offsets.size();
          pending_offsets.delete();
          pending_values.delete();
        end
        if (!irq_read) reg_read(RegIrqStatus, irq_status);
        if (compared == ResultReads - 5) chains_fully_compared++;
        else
          $display("[%0d] %0d of %0d registers of chain %0d compared before the next start", cycle,
                   compared, ResultReads - 5, ended_chain);
      end
      reg_write(RegIrqStatus, irq_status);
      apb_lock.put(1);
    end
  endtask

  // Binner set-up from the scenario and the test settings
  task automatic program_binner();
    bus_write(RegBinWindow, window);
    bus_write(RegBinIdle, idle_cycles);
    for (int unsigned offset = RegBinShape; offset <= RegBinChain1; offset += 4)
      bus_write(offset, esn_sensor_setting(offset));
    bus_write(RegIrqEnable, IrqChainEnd | IrqClass);
  endtask

  task automatic enable_binner();
    logic [31:0] status;
    int unsigned waited = 0;
    if (chain_running) tb_error("the binner is enabled while a chain runs, the model cannot follow");
    esn_sensor_rebase();
    bus_write(RegBinCtrl, BinEnable);
    esn_sensor_enable(window);
    last_accept_cycle = cycle;
    bus_expect(RegBinEvents, '0, '1, "BIN_EVENTS after enable");
    do begin
      bus_read(RegBinStatus, status);
      waited += 8;
    end while ((status & BinSweeping) != 0 && waited < SweepLimit);
    if ((status & BinSweeping) != 0) tb_error("BIN_STATUS.SWEEPING still set after the sweep time");
  endtask

  task automatic run_stream(input string spec, input int unsigned stream_seed);
    if (esn_sensor_stream(spec, stream_seed) != 0) begin
      tb_error($sformatf("bad stream spec \"%s\"", spec));
      finish_test();
    end
    drive_stream();
  endtask

  // A marker past the open inference closes it, so that every binned window reaches a chain
  task automatic close_inference();
    longint unsigned word;
    if (esn_sensor_closing_marker(word) != 0) present_word(word);
  endtask

  task automatic wait_chains_done();
    int unsigned quiet = 0;
    while (quiet < SettleCycles) begin
      @(posedge clk_i);
      if (chain_running || esn_sensor_pending() != 0 || aer_tvalid
          || (idle_cycles != 0 && esn_sensor_window_open() != 0))
        quiet = 0;
      else quiet++;
    end
  endtask

  // Counters and status once the stream and every chain have ended
  task automatic check_binner_idle(input string what, input bit enabled = 1'b1);
    logic [31:0] value;
    logic [31:0] expected;
    int known;
    for (int unsigned offset = RegBinEvents; offset <= RegBinStarts; offset += 4) begin
      bus_read(offset, value);
      $display("[%0d] %s: binner register 0x%03x reads %0d", cycle, what, offset, value);
      if (value != esn_sensor_expect_reg(offset, known))
        tb_error($sformatf(
                 "%s: register 0x%03x reads %0d, the model expects %0d",
                 what,
                 offset,
                 value,
                 esn_sensor_expect_reg(
                     offset, known
                 )));
    end
    bus_read(RegBinStatus, value);
    if (!enabled) value &= ~(BinSet0Full | BinSet1Full);
    expected = enabled ? esn_sensor_window_status() : '0;
    if ((value & ~(BinTimestep | BinFillingSet)) != 0 || (value & (BinTimestep | BinFillingSet)) != expected)
      tb_error($sformatf("%s: BIN_STATUS 0x%08x, the model expects 0x%08x", what, value, expected));
    if (!u_memory.idle()) tb_error($sformatf("%s: AXI traffic still in flight", what));
  endtask

  // Counts the polls that find a word held with both bitmaps waiting for their sets
  task automatic watch_binner_status();
    logic [31:0] status;
    logic [31:0] held_full = BinHeld | BinSet0Full | BinSet1Full;
    while (status_watch) begin
      repeat (StatusPollCycles) @(posedge clk_i);
      bus_read(RegBinStatus, status);
      status_polls++;
      if ((status & held_full) == held_full) held_with_sets_full++;
    end
  endtask

  // Streams, inference by inference against the model
  task automatic test_stream();
    program_binner();
    enable_binner();
    status_watch = expect_held;
    fork
      watch_binner_status();
    join_none
    run_stream(stream_spec, seed);
    if (second_stream_spec != "") run_stream(second_stream_spec, seed + 1);
    status_watch = 1'b0;
    close_inference();
    wait_chains_done();
    check_binner_idle("after the stream");
    if (chains_started == 0) tb_error("no chain started");
    if (expect_held && held_cycles == 0) tb_error("s_axis_aer_tready was never low with a word presented");
    if (expect_held && held_with_sets_full == 0)
      tb_error("BIN_STATUS never showed HELD with both sets full while the stream ran");
    if (expect_wrap && esn_sensor_wrapped_windows() == 0) tb_error("no window of the stream crossed 2^32");
  endtask

  // Bits a settings register keeps, the others read as zero
  function automatic logic [31:0] setting_bits(input int unsigned offset);
    case (offset)
      RegBinShape: return 32'h0F1F_FFFF;
      RegBinSet0Base, RegBinSet0Base + 4, RegBinSet0Base + 8, RegBinChain1 - 4, RegBinChain1:
      return 32'hFFFF_FFF0;
      default: return '1;
    endcase
  endfunction

  // Register map of the binner and the rules for settings writes
  task automatic test_enable();
    logic [31:0] value;
    logic [31:0] pattern;
    bit slverr;
    for (int unsigned offset = RegBinCtrl; offset <= RegBinLast; offset += 4) begin
      apb_lock.get(1);
      apb_access(1'b0, offset, '0, 4'h0, value, slverr);
      apb_lock.put(1);
      if (slverr || (offset != RegBinStatus && value != '0))
        tb_error($sformatf("binner register 0x%03x after reset: 0x%08x pslverr %0d", offset, value, slverr));
    end
    for (int unsigned offset = RegBinWindow; offset <= RegBinChain1; offset += 4) begin
      pattern = $urandom;
      bus_write(offset, pattern);
      bus_expect(offset, pattern & setting_bits(offset), '1, "binner setting read back");
    end

    // Settings are ignored while enabled, and a disabled binner takes no word
    program_binner();
    enable_binner();
    bus_write(RegBinWindow, window + 1);
    bus_expect(RegBinWindow, window, '1, "BIN_WINDOW written while enabled");
    run_stream(stream_spec, seed);
    wait_chains_done();
    check_binner_idle("first stream");

    // Disable in mid-window discards the open window
    if (esn_sensor_stream(second_stream_spec, seed + 1) != 0) tb_error("bad second stream spec");
    fork
      drive_stream();
      begin
        repeat (400) @(posedge clk_i);
        drain_stream();
        bus_write(RegBinCtrl, '0);

        // A request served just before the write shows its descriptor read some cycles later,
        // so the model drops its waiting inferences only after that
        repeat (StartLatency) @(posedge clk_i);
        esn_sensor_discard();
        repeat (2) @(posedge clk_i);
        if (aer_tready) tb_error("s_axis_aer_tready high after ENABLE was cleared");
        bus_write(RegBinWindow, window + 1);
        bus_expect(RegBinWindow, window + 1, '1, "BIN_WINDOW written while disabled");
        bus_write(RegBinWindow, window);
        wait_chains_done();
        check_binner_idle("after disable", 1'b0);
        enable_binner();
        stream_pause = 1'b0;
      end
    join
    close_inference();
    wait_chains_done();
    check_binner_idle("after enable");
  endtask

  // ABORT while a binner chain runs, then the stream again
  task automatic test_abort();
    program_binner();
    enable_binner();
    if (esn_sensor_stream(stream_spec, seed) != 0) tb_error("bad stream spec");
    fork
      drive_stream();
      begin
        wait (chain_running && running_chain != ApbChain);
        if (!abort_in_class)
          wait (u_memory.read_bursts >= reads_at_start + after_reads || !chain_running);
        drain_stream();
        if (abort_in_class) while (chain_running && class_words.size() == 0) @(posedge clk_i);
        if (chain_running) begin
          stopped_chain_due = 1'b1;
          bus_write(RegCtrl, CtrlAbort);
          class_words_at_abort = class_words.size();
          esn_sensor_discard();
          wait (!stopped_chain_due);
          enable_binner_after_flush();
        end else begin
          tb_error("the chain ended before the abort");
        end
        stream_pause = 1'b0;
      end
    join
    close_inference();
    wait_chains_done();
    check_binner_idle("after the abort");
  endtask

  // Stops the stream and waits until no accepted word waits in the binner, because a disable
  // or a flush discards waiting words that the model has already binned
  task automatic drain_stream();
    logic [31:0] status;
    stream_pause = 1'b1;
    while (aer_tvalid) @(posedge clk_i);
    do bus_read(RegBinStatus, status); while ((status & BinHeld) != 0);
    repeat (4) @(posedge clk_i);
  endtask

  // After a flush the binner sweeps and starts again from set 0 with the same settings
  task automatic enable_binner_after_flush();
    logic [31:0] status;
    int unsigned waited = 0;
    do begin
      bus_read(RegBinStatus, status);
      waited += 8;
    end while ((status & BinSweeping) != 0 && waited < SweepLimit);
    if ((status & (BinSweeping | BinSet0Full | BinSet1Full | BinTimestep | BinFillingSet)) != 0)
      tb_error($sformatf("BIN_STATUS 0x%08x after the flush", status));
    repeat (SettleCycles) @(posedge clk_i);
    esn_sensor_rebase();
    last_accept_cycle = cycle;
  endtask

  // SLVERR on a scan write with no chain running: the flush from idle, then the stream again.
  // The second stream stays within one inference, so that only the closing marker ends its
  // last window and no word is accepted after the faulty scan.
  task automatic test_scan_error();
    logic [31:0] irq_status;
    int unsigned set;
    int unsigned timesteps;
    program_binner();
    enable_binner();
    run_stream(stream_spec, seed);
    close_inference();
    wait_chains_done();
    if (chains_started == 0) tb_error("no chain ran before the faulty scan");

    set = esn_sensor_window_status() >> 16 & 1;
    timesteps = (esn_sensor_setting(RegBinShape) >> 16 & 'h1F) + 1;
    esn_sensor_region_fault(set, timesteps - 1, RespSlverr);
    u_memory.clear_errors();
    run_stream(second_stream_spec, seed + 1);
    if (esn_sensor_window_status() != ((timesteps - 1) << 8 | set << 16))
      tb_error("the second stream did not stay in one inference up to its last window");
    close_inference();
    while (!irq_o) @(posedge clk_i);
    esn_sensor_discard();
    esn_sensor_region_fault(0, 0, 0);

    bus_read(RegIrqStatus, irq_status);
    if ((irq_status & IrqAll) != IrqError)
      tb_error($sformatf("IRQ_STATUS 0x%0x after the faulty scan, expected ERROR alone", irq_status));
    bus_expect(RegStatus, '0, StatusBusy | StatusFlushing, "STATUS after the faulty scan");
    bus_expect(RegErrCode, ErrAxiWrite, '1, "ERR_CODE after the faulty scan");
    if (!u_memory.error_seen || !u_memory.error_is_write) tb_error("the memory answered no write with SLVERR");
    else bus_expect(RegErrAddr, u_memory.error_burst_addr, '1, "ERR_ADDR after the faulty scan");
    bus_write(RegIrqStatus, irq_status);
    if (chain_running) tb_error("a chain started from the faulty set");
    enable_binner_after_flush();

    run_stream(stream_spec, seed + 2);
    close_inference();
    wait_chains_done();
    check_binner_idle("after the faulty scan");
  endtask

  // Disable and enable again while the scan of the first window still runs. The first stream
  // stays in that window, and the closing marker starts its scan just before the disable.
  task automatic test_reenable();
    int unsigned writes_at_enable;
    int unsigned writes_at_first_word;
    longint unsigned words_at_enable;
    program_binner();
    enable_binner();
    run_stream(stream_spec, seed);
    if (esn_sensor_window_status() != 0 || chains_started != 0)
      tb_error("the first stream went past its first window");
    close_inference();
    bus_write(RegBinCtrl, '0);
    bus_write(RegBinCtrl, BinEnable);
    writes_at_enable = set_write_bursts;
    words_at_enable = words_accepted;
    fork
      begin
        while (words_accepted == words_at_enable) @(posedge clk_i);
        writes_at_first_word = set_write_bursts;
      end
    join_none
    esn_sensor_enable(window);
    esn_sensor_packets_only(0);
    last_accept_cycle = cycle;
    bus_expect(RegBinStatus, BinSweeping, BinSweeping | BinSet0Full | BinSet1Full,
               "BIN_STATUS after the enable");

    run_stream(second_stream_spec, seed + 1);
    close_inference();
    wait_chains_done();
    check_binner_idle("after the enable");
    $display("[%0d] %0d region write bursts by the enable, %0d by the first word after it", cycle,
             writes_at_enable, writes_at_first_word);
    if (writes_at_first_word <= writes_at_enable) tb_error("the scan had ended before the enable");
  endtask

  // Reset in mid-window with a word presented in the first cycle after it
  task automatic test_reset();
    longint unsigned word;
    int unsigned delay;
    program_binner();
    enable_binner();
    if (esn_sensor_stream(stream_spec, seed) != 0) tb_error("bad stream spec");
    fork
      drive_stream();
      begin
        wait (chains_started != 0 && chain_running);
        repeat ($urandom % 500) @(posedge clk_i);
        while (esn_sensor_window_open() == 0) @(posedge clk_i);
        $display("[%0d] reset with timestep %0d of set %0d open", cycle,
                 esn_sensor_window_status() >> 8 & 'h1F, esn_sensor_window_status() >> 16 & 1);
        apb_lock.get(1);
        stream_abandon = 1'b1;
        reset_epoch++;
        apply_reset(1'b1);
        aer_tvalid = 1'b0;
        chain_running = 1'b0;
        region_check_due[0] = 1'b0;
        region_check_due[1] = 1'b0;
        wait (!stream_busy);
        stream_abandon = 1'b0;
        wait_reset_exit();
        void'(esn_sensor_stream_next(word, delay));
        fork
          present_word(word);
          begin
            @(posedge clk_i);
            if (!aer_tvalid) tb_error("no word presented in the first cycle after reset");
          end
        join_none
        reg_expect(RegBinStatus, BinSweeping, BinSweeping | BinSet0Full | BinSet1Full,
                   "BIN_STATUS in the first cycle after reset");
        reg_expect(RegBinCtrl, '0, '1, "BIN_CTRL after reset");
        apb_lock.put(1);
      end
    join
    if (aer_tready) tb_error("s_axis_aer_tready high after reset with the binner disabled");
    if (!u_memory.idle()) tb_error("AXI memory not idle after reset");
    program_binner();
    enable_binner();
    while (aer_tvalid) @(posedge clk_i);
    drive_stream();
    close_inference();
    wait_chains_done();
    check_binner_idle("after reset");
  endtask

  // An APB START while the binner waits, then at the cycles around the end of a chain
  task automatic test_start_race();
    longint unsigned word;
    int unsigned order_mark;
    program_binner();
    bus_write(RegChainBase, chain_base[ApbChain]);
    enable_binner();

    // A set fills while an APB chain runs, and its chain follows
    bus_write(RegCtrl, CtrlStart);
    run_stream(stream_spec, seed);
    close_inference();
    wait_chains_done();
    if (start_order.size() < 2 || start_order[0] != ApbChain)
      tb_error("the binner chain did not wait for the APB chain");

    // START written at cycles around the last class word of a chain with a pending request
    class_hold_last = 1'b1;
    for (int offset = -4; offset <= 2; offset++) begin
      class_release = 1'b0;
      bus_write(RegCtrl, CtrlStart);
      wait (chain_running);
      run_stream(second_stream_spec, seed + 10 + 32'(offset));
      close_inference();
      do @(posedge clk_i);
      while (!(cls_tvalid && !cls_tready && class_words.size() + 1 == esn_sensor_class_words()));
      order_mark = start_order.size();
      apb_lock.get(1);
      fork
        reg_write(RegCtrl, CtrlStart);
        begin
          repeat (4 + offset) @(posedge clk_i);
          #(DriveSkew);
          class_release = 1'b1;
        end
      join
      apb_lock.put(1);
      wait_chains_done();
      if (start_order.size() > order_mark && start_order[order_mark] == ApbChain) apb_wins++;
      $display("[%0d] START at offset %0d: %s started first", cycle, offset,
               start_order.size() > order_mark && start_order[order_mark] == ApbChain ? "APB chain" :
               "binner chain");
    end
    class_hold_last = 1'b0;
    if (apb_wins == 0) tb_error("an APB START never won against a pending binner request");
    check_binner_idle("after the race");
  endtask

  initial begin
    apb_psel = 1'b0;
    apb_penable = 1'b0;
    apb_pwrite = 1'b0;
    apb_paddr = '0;
    apb_pwdata = '0;
    apb_pstrb = '0;
    apb_transfers = 0;
    apb_off_timing = 0;
    apb_last_waits = 0;
    aer_tvalid = 1'b0;
    aer_tdata = '0;
    status_watch = 1'b0;
    status_polls = 0;
    chains_fully_compared = 0;
    held_with_sets_full = 0;
    stream_pause = 1'b0;
    stream_abandon = 1'b0;
    reset_epoch = 0;
    held_cycles = 0;
    words_accepted = 0;
    last_accept_cycle = 0;
    class_hold_last = 1'b0;
    class_release = 1'b0;
    stopped_chain_due = 1'b0;
    chain_running = 1'b0;
    chain_end_cycle = 0;
    set_write_bursts = 0;

    // Plusargs
    if (!$value$plusargs("test=%s", test_kind)) test_kind = "stream";
    if (!$value$plusargs("name=%s", test_name)) test_name = test_kind;
    if (!$value$plusargs("spec=%s", chain_spec)) chain_spec = "h=16 w=16 cin=2 cout=10 k=3 t=2 cls=1";
    if (!$value$plusargs("stream=%s", stream_spec)) stream_spec = "";
    if (!$value$plusargs("stream2=%s", second_stream_spec)) second_stream_spec = "";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("window=%d", window)) window = 100;
    if (!$value$plusargs("idle=%d", idle_cycles)) idle_cycles = 0;
    if (!$value$plusargs("cls_bp=%d", class_backpressure)) class_backpressure = 30;
    if (!$value$plusargs("timeout=%d", timeout_cycles)) timeout_cycles = 2_000_000;
    if (!$value$plusargs("after_reads=%d", after_reads)) after_reads = 20;
    if (!$value$plusargs("held=%d", expect_held)) expect_held = 1'b0;
    if (!$value$plusargs("wrap=%d", expect_wrap)) expect_wrap = 1'b0;
    if (!$value$plusargs("abort_class=%d", abort_in_class)) abort_in_class = 1'b0;

    if (esn_sensor_build(chain_spec, seed) != 0) begin
      tb_error($sformatf("scenario build failed for \"%s\"", chain_spec));
      finish_test();
    end
    for (int unsigned chain = 0; chain < 2; chain++)
      chain_base[chain] = esn_sensor_setting(RegBinChain1 - 4 + 4 * chain);
    chain_base[ApbChain] = esn_sensor_setting(RegChainBase);
    set_base[0] = esn_sensor_setting(RegBinSet0Base);
    set_base[1] = esn_sensor_setting(RegBinSet0Base + 4);
    set_bytes = esn_sensor_setting(RegBinSet0Base + 8) * (32'(esn_sensor_setting(RegBinShape) >> 16 & 'h1F) + 1);
    $display("test %s (%s), seed %0d, window %0d us, idle %0d cycles, class backpressure %0d%%",
             test_name, test_kind, seed, window, idle_cycles, class_backpressure);

    // Power-on reset, falling after time zero so that it makes an edge
    #1ps rst_ni = 1'b0;
    repeat (ResetCycles) @(posedge clk_i);
    @(negedge clk_i);
    rst_ni = 1'b1;
    wait_reset_exit();

    fork
      handle_chain_ends();
    join_none
    case (test_kind)
      "stream": test_stream();
      "enable": test_enable();
      "abort":  test_abort();
      "reset":  test_reset();
      "race":   test_start_race();
      "scan_error": test_scan_error();
      "reenable": test_reenable();
      default:  tb_error($sformatf("unknown test kind %s", test_kind));
    endcase
    if (apb_off_timing != 0)
      tb_error($sformatf("%0d of %0d APB transfers did not take exactly one wait state", apb_off_timing,
                         apb_transfers));
    finish_test();
  end

endmodule
