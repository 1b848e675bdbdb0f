// Top-level testbench of esn_sensor
module tb_esn_sensor;

  import esn_tb_pkg::*;

  localparam int unsigned ResetCycles = 4;
  localparam int unsigned ResultHistory = 1024;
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
  localparam int unsigned RegBinWindows = 32'h134;
  localparam int unsigned RegBinStarts = 32'h138;
  localparam int unsigned RegBinLast = 32'h13C;

  // Chain result registers and fields
  localparam int unsigned RegResInfo = 32'h140;
  localparam int unsigned RegResErrAddr = 32'h144;
  localparam int unsigned RegResLayersDone = 32'h148;
  localparam int unsigned RegResMalformedRows = 32'h14C;
  localparam int unsigned RegResCyclesLo = 32'h150;
  localparam int unsigned RegResCyclesHi = 32'h154;
  localparam int unsigned RegResAddsHi = 32'h164;
  localparam int unsigned RegResChains = 32'h168;
  localparam int unsigned RegResError = 32'h16C;
  localparam int unsigned RegResultLast = 32'h17C;
  localparam logic [31:0] ResStreamErr = 32'h10;
  localparam logic [31:0] ResBinner = 32'h100;
  localparam logic [31:0] ResSet = 32'h200;
  localparam logic [31:0] ResClass = 32'h1_0000;
  localparam logic [31:0] ResErrorBits = 32'h307;
  localparam logic [31:0] BinEnable = 32'h1;
  localparam logic [31:0] BinSweeping = 32'h1;
  localparam logic [31:0] BinSet0Full = 32'h2;
  localparam logic [31:0] BinSet1Full = 32'h4;
  localparam logic [31:0] BinHeld = 32'h8;
  localparam logic [31:0] BinTimestep = 32'h1F00;
  localparam logic [31:0] BinFillingSet = 32'h1_0000;
  localparam logic [31:0] IrqClass = 32'h10;
  localparam logic [31:0] IrqResult = 32'h20;
  localparam logic [31:0] IrqOverrun = 32'h40;
  localparam logic [31:0] IrqAll = 32'h7F;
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
  import "DPI-C" function void esn_sensor_word(
    input longint unsigned word,
    input longint unsigned cycle
  );
  import "DPI-C" function void esn_sensor_idle();
  import "DPI-C" function longint unsigned esn_sensor_idle_due(input int unsigned idle);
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
  import "DPI-C" function void esn_sensor_chain_stopped(
    input int unsigned code,
    input int counts_known
  );
  import "DPI-C" function void esn_sensor_idle_flush();
  import "DPI-C" function int unsigned esn_sensor_expect_result(
    input int unsigned offset,
    output int known
  );
  import "DPI-C" function void esn_sensor_count_fault(
    input int unsigned chain,
    input int unsigned beat,
    input int unsigned resp
  );
  import "DPI-C" function int unsigned esn_sensor_class_words();
  import "DPI-C" function int unsigned esn_sensor_class_word(input int unsigned index);
  import "DPI-C" function int esn_sensor_stream(
    input string spec,
    input int unsigned seed
  );
  import "DPI-C" function int esn_sensor_stream_next(
    output longint unsigned word,
    output int unsigned delay,
    output int aimed,
    output int offset
  );
  import "DPI-C" function int esn_sensor_read_check(
    input int unsigned addr,
    input int unsigned beats,
    input int chain
  );
  import "DPI-C" function int esn_sensor_first_input_read(
    input int unsigned addr,
    input int unsigned beats,
    input int chain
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
  `include "dv/tb/esn_tb_header.svh"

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
  bit reset_in_class;
  bit check_results;
  bit probe_windows;
  int unsigned status_every;

  // Chains as seen at the ports
  logic [31:0] chain_base[ChainCount];
  logic [31:0] set_base[2];
  logic [31:0] set_bytes;
  bit chain_running;
  int unsigned running_chain;
  bit region_check_due[2];
  bit stopped_chain_due;
  int unsigned stopped_code;
  int stopped_layers_expected;
  int unsigned chains_started;
  int unsigned chains_ended;
  longint unsigned chain_end_cycle;
  longint unsigned chain_first_read_cycle;
  int unsigned binner_starts;
  int unsigned apb_wins;
  longint unsigned reads_at_start;
  int unsigned start_order[$];
  int unsigned set_write_bursts;
  int unsigned set_writes[2];

  // Chain writes still waiting for their response, in AW order beside the scans' writes
  bit write_is_chain[$];
  int unsigned chain_writes_open;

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

  // Words aimed at the idle timeout, by the cycle they are taken in relative to the close
  longint unsigned aimed_cycle;
  int unsigned aimed_hits[int];
  int unsigned probes_done;

  // BIN_STATUS polled while the stream runs
  bit status_watch;
  int unsigned status_polls;
  int unsigned held_with_sets_full;

  int unsigned reset_epoch;
  int unsigned count_beat;
  semaphore apb_lock = new(1);

  // Binner starts by the earliest and latest cycle in which the interface lets each be taken,
  // and the BIN_STARTS reads not yet checked against them
  longint unsigned start_earliest[$];
  longint unsigned start_latest[$];
  longint unsigned starts_read_access[$];
  logic [31:0] starts_read_value[$];
  int unsigned starts_offset_hits[int];
  int unsigned starts_reads_exact;
  int unsigned starts_reads_open;
  int unsigned start_sweeps;
  int unsigned apb_race_wins;
  int unsigned apb_race_losses;
  longint unsigned class_accept_cycle;
  longint unsigned scan_response_cycle;
  longint unsigned response_before_start;

  // Test end
  function automatic void finish_test();
    $display("[%0d] %0d chains started (%0d by the binner), %0d ended, %0d words accepted, %0d held cycles",
             cycle, chains_started, binner_starts, chains_ended, words_accepted, held_cycles);
    $display("[%0d] registers compared in full for %0d of %0d ended chains", cycle, chains_fully_compared,
             chains_ended);
    if (check_results)
      $display("[%0d] result registers compared for %0d of %0d chain ends", cycle, results_compared,
               result_state.chains);
    foreach (aimed_hits[offset])
      $display("[%0d] %0d words taken %0d cycles after the idle close was due", cycle, aimed_hits[offset], offset);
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
    int aimed;
    int offset;
    stream_busy = 1'b1;
    while (!stream_abandon && esn_sensor_stream_next(word, delay, aimed, offset) != 0) begin
      repeat (delay) @(posedge clk_i);
      while (stream_pause && !stream_abandon) @(posedge clk_i);
      if (aimed != 0 && !stream_abandon) aim_word(offset);
      if (!stream_abandon) present_word(word);
    end
    stream_busy = 1'b0;
  endtask

  // Waits so that the next word is taken offset cycles after the cycle in which the idle timeout
  // would close the window. A task resumed by a clock edge sees the cycle that edge ended.
  task automatic aim_word(input int offset);
    longint unsigned due;
    longint unsigned target;
    int unsigned windows;
    int known;
    @(posedge clk_i);
    due = esn_sensor_idle_due(idle_cycles);
    if (due == 0) return;
    target = due + longint'(offset);
    if (target <= cycle + 2) return;
    windows = esn_sensor_expect_reg(RegBinWindows, known);
    if (probe_windows) begin
      automatic longint unsigned first_access = due + longint'(probes_done % 2);
      automatic int unsigned expected = windows + (offset >= 1 && first_access > due ? 1 : 0);
      probes_done++;
      fork
        probe_window_count(first_access, due, expected, offset);
      join_none
    end
    while (cycle < target - 1) @(posedge clk_i);
    aimed_cycle = target;
    aimed_hits[offset]++;
  endtask

  // BIN_WINDOWS read whose first access cycle is first_access, when the bus is free for it
  task automatic probe_window_count(input longint unsigned first_access, input longint unsigned due,
                                    input int unsigned expected, input int offset);
    logic [31:0] value;
    if (apb_lock.try_get(1) == 0) return;
    while (cycle + 2 < first_access) @(posedge clk_i);
    if (cycle + 2 != first_access) begin
      apb_lock.put(1);
      return;
    end
    reg_read(RegBinWindows, value);
    apb_lock.put(1);
    if (apb_first_access != first_access)
      tb_error($sformatf("BIN_WINDOWS probe read in cycle %0d, aimed at %0d", apb_first_access, first_access));
    else if (value != expected)
      tb_error($sformatf(
               "BIN_WINDOWS reads %0d in cycle %0d, the idle close due in cycle %0d and the next word taken %0d cycles after it, the model expects %0d",
               value,
               first_access,
               due,
               offset,
               expected
               ));
    else $display("[%0d] BIN_WINDOWS probe in cycle %0d (word %0d cycles after the close): %0d", cycle, first_access, offset, value);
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

  // Accepted words go to the model in order, and the idle timeout closes the window in the
  // cycle the model states unless a word is taken in it
  always @(posedge clk_i) begin
    longint unsigned due;
    if (rst_ni && aer_tvalid && !aer_tready) held_cycles <= held_cycles + 1;
    due = esn_sensor_idle_due(idle_cycles);
    if (rst_ni && aer_tvalid && aer_tready) begin
      if (aimed_cycle != 0 && cycle != aimed_cycle)
        tb_error($sformatf("word aimed at cycle %0d taken in cycle %0d", aimed_cycle, cycle));
      aimed_cycle = 0;
      esn_sensor_word(aer_tdata, cycle);
      last_accept_cycle <= cycle;
      words_accepted <= words_accepted + 1;
    end else if (rst_ni && due != 0 && cycle == due) begin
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
        if (cls_tlast) begin
          class_last_seen <= 1'b1;
          class_accept_cycle <= cycle;
        end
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

  // Chain starts, read checks and first input reads, seen on AR. A chain reads its first
  // descriptor first. The reads are checked against the writes that had their response before
  // this edge, so the write bookkeeping comes last.
  always @(posedge clk_i) begin
    bit scan_write;
    int reader;
    scan_write = 1'b0;
    if (rst_ni && m_axi_awvalid && m_axi_awready)
      for (int unsigned set = 0; set < 2; set++)
        if (m_axi_awaddr >= set_base[set] && m_axi_awaddr - set_base[set] < set_bytes) begin
          set_write_bursts++;
          set_writes[set]++;
          scan_write = 1'b1;
        end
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

      reader = chain_running ? int'(running_chain) : -1;
      if (esn_sensor_read_check(m_axi_araddr, 32'(m_axi_arlen) + 1, reader) != 0)
        tb_error($sformatf("read burst at 0x%08x holds data that the running chain must not read", m_axi_araddr));
      if (esn_reads_note(m_axi_araddr, 32'(m_axi_arlen) + 1) != 0)
        tb_error($sformatf("read burst at 0x%08x breaks the read rules of a descriptor, table, mask stream or weights",
                           m_axi_araddr));
      if (esn_sensor_first_input_read(m_axi_araddr, 32'(m_axi_arlen) + 1, reader) != 0 && chain_writes_open != 0)
        tb_error($sformatf("input read at 0x%08x while %0d writes of the layer before wait for their response",
                           m_axi_araddr, chain_writes_open));
    end

    if (!rst_ni) begin
      write_is_chain.delete();
      chain_writes_open = 0;
    end else begin
      if (m_axi_bvalid && m_axi_bready && write_is_chain.size() != 0)
        if (write_is_chain.pop_front()) chain_writes_open--;
        else scan_response_cycle = cycle;
      if (m_axi_awvalid && m_axi_awready) begin
        write_is_chain.push_back(!scan_write);
        if (!scan_write) chain_writes_open++;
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
    esn_reads_begin(chain_base[chain]);
    chain_first_read_cycle = cycle;
    if (chain == ApbChain) start_pready_cycle[ApbChain] = start_write_cycle;
    chains_started++;
    start_order.push_back(chain);
    reads_at_start = u_memory.read_bursts;
    class_words.delete();
    class_last_seen = 1'b0;
    if (chain != ApbChain) begin
      binner_starts++;
      region_check_due[chain] = 1'b1;
      response_before_start = scan_response_cycle;
    end
  endfunction

  // APB transfers as the block sees them: the first access cycle of the last one, and the START
  // writes by their pready cycle
  longint unsigned apb_first_access;
  longint unsigned start_write_cycle;
  longint unsigned start_pready_cycle[ChainCount];

  // Result state as the specification defines it: RES_CHAINS, IRQ_STATUS.RESULT and OVERRUN and
  // RES_ERROR after each cycle. A chain ends in the first cycle with irq_o high (CYCLES counts
  // up to the cycle before it), and a write takes effect at the end of its pready cycle.
  typedef struct packed {
    logic [31:0] chains;
    logic result;
    logic overrun;
    logic error_known;
    logic [31:0] error;
  } result_state_t;
  result_state_t result_state;
  result_state_t result_after[longint unsigned];
  longint unsigned last_end_cycle;
  longint unsigned reset_exit_cycle;

  // Expected result of the chain that ended last, from the model where it knows the value
  int unsigned ended_index;
  string ended_label;
  bit ended_binner;
  bit ended_set;
  logic [31:0] ended_result[RegResAddsHi/4+1];
  int ended_result_known[RegResAddsHi/4+1];
  longint unsigned ended_cycles_low;
  longint unsigned ended_cycles_high;
  int unsigned results_compared;
  int unsigned results_missed;

  function automatic void update_result_state(input bit chain_end, input bit write_done,
                                              input logic [11:0] write_addr, input logic [31:0] write_data,
                                              input logic [31:0] end_error, input bit end_error_known,
                                              input longint unsigned at);
    bit clear_result = write_done && write_addr == RegIrqStatus && write_data[5];
    bit clear_overrun = write_done && write_addr == RegIrqStatus && write_data[6];
    bit clear_error = write_done && write_addr == RegResError;
    longint unsigned oldest;
    if (chain_end) begin
      if (result_state.result && !clear_result) result_state.overrun = 1'b1;
      else if (clear_overrun) result_state.overrun = 1'b0;
      result_state.result = 1'b1;
      result_state.chains++;
      if (clear_error || (result_state.error_known && result_state.error[2:0] == 0)) begin
        if (!end_error_known) begin
          result_state.error_known = 1'b0;
        end else if (end_error[2:0] != 0) begin
          result_state.error = end_error;
          result_state.error_known = 1'b1;
        end else if (clear_error) begin
          result_state.error = '0;
          result_state.error_known = 1'b1;
        end
      end
    end else begin
      if (clear_result) result_state.result = 1'b0;
      if (clear_overrun) result_state.overrun = 1'b0;
      if (clear_error) begin
        result_state.error = '0;
        result_state.error_known = 1'b1;
      end
    end
    result_after[at] = result_state;
    if (result_after.size() > ResultHistory && result_after.first(oldest) != 0) result_after.delete(oldest);
  endfunction

  // State that a read whose first access cycle is first_access returns
  function automatic result_state_t result_seen(input longint unsigned first_access);
    if (!result_after.exists(first_access - 1)) begin
      tb_error($sformatf("no result state recorded for cycle %0d", first_access - 1));
      return result_state;
    end
    return result_after[first_access-1];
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
    int code_known;
    logic [31:0] layers_expected;
    logic [31:0] code_expected;
    bit chain_end;
    bit write_done;
    logic [31:0] info;
    irq_q <= irq_o;
    chain_end = rst_ni && irq_o && !irq_q;
    write_done = rst_ni && apb_psel && apb_penable && apb_pready && apb_pwrite && apb_pstrb == 4'hF;
    if (rst_ni && apb_psel && apb_penable && apb_pready) apb_first_access <= cycle - 1;
    if (write_done && apb_paddr == 12'(RegCtrl) && apb_pwdata[0]) start_write_cycle = cycle;

    if (!rst_ni) begin
      result_state = '0;
      result_state.error_known = 1'b1;
      result_after.delete();
      last_end_cycle = cycle;
      reset_exit_cycle = cycle;
    end else begin
      if (chain_end) begin
        ended_index = result_state.chains + 1;
        ended_binner = chain_running && running_chain != ApbChain;
        ended_set = ended_binner && running_chain == 1;
        ended_label = chain_running ? $sformatf("chain %0d", running_chain) : "the flush from idle";
        for (int unsigned offset = RegResInfo; offset <= RegResAddsHi; offset += 4)
          ended_result[offset/4] = esn_sensor_expect_result(offset, ended_result_known[offset/4]);
        info = ended_result[RegResInfo/4];
        if (!chain_running && ended_result_known[RegResInfo/4] == 0) info = '0;
        ended_cycles_high = chain_running ? cycle - last_end_cycle - 1 : '1;
        ended_cycles_low = chain_running ? cycle - chain_first_read_cycle : 0;
        if (chain_running && running_chain == ApbChain)
          ended_cycles_low = cycle - start_pready_cycle[ApbChain] - 1;
        if (chain_running && running_chain == ApbChain) ended_cycles_high = ended_cycles_low;
        last_end_cycle = cycle;
      end
      update_result_state(chain_end, write_done, apb_paddr, apb_pwdata, info & ResErrorBits,
                          chain_end && ended_result_known[RegResInfo/4] != 0, cycle);
    end

    if (chain_end && chain_running) begin
      esn_reads_freeze();
      if (!stopped_chain_due) begin
        if (esn_sensor_check_chain() != 0)
          tb_error($sformatf("memory differs from the model after chain %0d", running_chain));
        check_class_frame();
        layers_expected = esn_sensor_expect_reg(RegLayersDone, known);
        code_expected = esn_sensor_expect_reg(RegErrCode, code_known);
        check_chain_reads(layers_expected, code_expected, known != 0 && code_known != 0,
                          esn_sensor_class_words() != 0);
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

  // The descriptors, tables, masks and weights of every layer done, and the class counts of a
  // frame that was sent, must have been read in full, and nothing past what the outcome allows
  function automatic void check_chain_reads(input int unsigned layers, input int unsigned code, input bit outcome_known,
                                            input bit counts_sent);
    if (!outcome_known)
      tb_error($sformatf("the model gives no LAYERS_DONE or ERR_CODE for chain %0d, so its reads are unchecked",
                         running_chain));
    else if (esn_reads_check(layers, code, int'(counts_sent)) != 0)
      tb_error($sformatf("chain %0d completed %0d layers%s without reading all that they need", running_chain, layers,
                         counts_sent ? " and sent its class frame" : ""));
  endfunction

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
  localparam int unsigned ResultReads = 16;
  localparam int unsigned ResultOrder[ResultReads] = '{
      RegStatus,
      RegIrqStatus,
      RegEventsLo,
      RegEventsLo + 4,
      RegCyclesLo,
      RegCyclesLo + 4,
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
    logic [31:0] mask = offset == RegIrqStatus ? IrqAll & ~(IrqResult | IrqOverrun) : '1;
    if (ended_known[offset/4] && (value & mask) != ended_expected[offset/4])
      tb_error($sformatf(
               "chain %0d: register 0x%03x reads 0x%08x, the model expects 0x%08x",
               ended_chain,
               offset,
               value,
               ended_expected[offset/4]
               ));
  endfunction

  // Live registers of the chain that ended, valid where a later STATUS read showed BUSY low
  logic [31:0] live_value[RegAddsHi/4+1];
  bit live_valid[RegAddsHi/4+1];

  function automatic void clear_live();
    foreach (live_valid[index]) live_valid[index] = 1'b0;
  endfunction

  function automatic void set_live(input int unsigned offset, input logic [31:0] value);
    live_value[offset/4] = value;
    live_valid[offset/4] = 1'b1;
  endfunction

  // Every live chain register, for a stop after which no chain starts
  task automatic read_live_registers();
    logic [31:0] value;
    clear_live();
    for (int unsigned offset = RegStatus; offset <= RegAddsHi; offset += 4) begin
      if (!reg_mapped(offset) || offset == RegIrqStatus || offset == RegIrqEnable || offset == RegChainBase)
        continue;
      reg_read(offset, value);
      set_live(offset, value);
    end
  endtask

  function automatic void compare_result_word(input int unsigned offset, input logic [31:0] value,
                                              input logic [31:0] expected, input logic [31:0] mask,
                                              input string source, inout int unsigned compared);
    compared++;
    if ((value & mask) != (expected & mask))
      tb_error($sformatf(
               "result of %s: register 0x%03x reads 0x%08x, %s expects 0x%08x (mask 0x%08x)",
               ended_label,
               offset,
               value,
               source,
               expected,
               mask
               ));
  endfunction

  // The result registers of the chain that ended last, against the model or, where the model
  // leaves a value open, against the live registers read before any later start. The block is
  // read between two reads of RES_CHAINS, which must agree.
  task automatic check_result_block();
    logic [31:0] chains_first;
    logic [31:0] chains_last;
    logic [31:0] value[RegResError/4+1];
    longint unsigned first_access[RegResError/4+1];
    longint unsigned chains_first_access;
    result_state_t seen;
    logic [31:0] expected;
    int unsigned compared = 0;
    longint unsigned cycles;
    int known;
    if (!check_results) return;

    reg_read(RegResChains, chains_first);
    chains_first_access = apb_first_access;
    for (int unsigned offset = RegResInfo; offset <= RegResError; offset += 4) begin
      if (offset == RegResChains) continue;
      reg_read(offset, value[offset/4]);
      first_access[offset/4] = apb_first_access;
    end
    reg_read(RegResChains, chains_last);
    seen = result_seen(chains_first_access);
    if (chains_first != seen.chains)
      tb_error($sformatf("RES_CHAINS reads %0d, %0d chains have ended", chains_first, seen.chains));
    if (chains_last != chains_first || chains_first != ended_index) begin
      results_missed++;
      tb_error($sformatf("result of %s (chain end %0d) replaced while it was read: RES_CHAINS %0d then %0d",
                         ended_label, ended_index, chains_first, chains_last));
      return;
    end

    // Code, binner and set, class and STREAM_ERR
    known = ended_result_known[RegResInfo/4];
    if (known != 0) begin
      compare_result_word(RegResInfo, value[RegResInfo/4], ended_result[RegResInfo/4],
                          known == 2 ? ~ResStreamErr : '1, "the model", compared);
      if (known == 2 && live_valid[RegStatus/4])
        compare_result_word(RegResInfo, value[RegResInfo/4], live_value[RegStatus/4][2] ? ResStreamErr : '0,
                            ResStreamErr, "STATUS.STREAM_ERR", compared);
    end else if (live_valid[RegErrCode/4]) begin
      expected = live_value[RegErrCode/4] | (ended_binner ? ResBinner : '0) | (ended_set ? ResSet : '0);
      compare_result_word(RegResInfo, value[RegResInfo/4], expected, ResErrorBits, "ERR_CODE", compared);
    end

    // Error address
    if (ended_result_known[RegResErrAddr/4] != 0)
      compare_result_word(RegResErrAddr, value[RegResErrAddr/4], ended_result[RegResErrAddr/4], '1,
                          "the model", compared);
    else if (u_memory.error_seen && (value[RegResInfo/4][2:0] == ErrAxiRead || value[RegResInfo/4][2:0] == ErrAxiWrite))
      compare_result_word(RegResErrAddr, value[RegResErrAddr/4], u_memory.error_burst_addr, '1,
                          "the erroring burst", compared);
    else if (live_valid[RegErrAddr/4])
      compare_result_word(RegResErrAddr, value[RegResErrAddr/4], live_value[RegErrAddr/4], '1, "ERR_ADDR",
                          compared);

    // Counts, from the model or as the live registers held them
    for (int unsigned offset = RegResLayersDone; offset <= RegResAddsHi; offset += 4) begin
      int unsigned live_offset;
      case (offset)
        RegResLayersDone: live_offset = RegLayersDone;
        RegResMalformedRows: live_offset = RegMalformedRows;
        default: live_offset = RegCyclesLo + offset - RegResCyclesLo;
      endcase
      if (ended_result_known[offset/4] != 0)
        compare_result_word(offset, value[offset/4], ended_result[offset/4], '1, "the model", compared);
      else if (live_valid[live_offset/4])
        compare_result_word(offset, value[offset/4], live_value[live_offset/4], '1, "the live register", compared);
    end
    cycles = {value[RegResCyclesHi/4], value[RegResCyclesLo/4]};
    if (cycles < ended_cycles_low || cycles > ended_cycles_high)
      tb_error($sformatf("result of %s: CYCLES %0d, outside %0d to %0d from the start and end cycles", ended_label,
                         cycles, ended_cycles_low, ended_cycles_high));

    // First stopping error since it was cleared
    seen = result_seen(first_access[RegResError/4]);
    if (seen.error_known)
      compare_result_word(RegResError, value[RegResError/4], seen.error, '1, "the first error since the clear",
                          compared);
    for (int unsigned offset = RegResAddsHi + 4; offset <= RegResultLast; offset += 4) begin
      if (offset == RegResChains || offset == RegResError) continue;
      reg_read(offset, expected);
      compare_result_word(offset, expected, '0, '1, "an unlisted word", compared);
    end
    results_compared++;
    $display("[%0d] result of %s (chain end %0d): %0d words compared, RES_INFO 0x%08x", cycle, ended_label,
             ended_index, compared, value[RegResInfo/4]);
  endtask

  // IRQ_STATUS bits RESULT and OVERRUN against the result state at the read
  function automatic void check_result_irq(input logic [31:0] irq_status, input longint unsigned read_cycle);
    result_state_t seen;
    if (!check_results) return;
    seen = result_seen(read_cycle);
    if (irq_status[5] != seen.result || irq_status[6] != seen.overrun)
      tb_error($sformatf("IRQ_STATUS 0x%02x in cycle %0d: RESULT %0d OVERRUN %0d, expected %0d and %0d",
                         irq_status, read_cycle, irq_status[5], irq_status[6], seen.result, seen.overrun));
  endfunction

  // Set to leave RESULT pending after each chain end, so that the next end sets OVERRUN
  bit keep_result;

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
      clear_live();
      if (stopped_chain_due) begin
        reg_read(RegIrqStatus, irq_status);
        check_result_irq(irq_status, apb_first_access);
        read_live_registers();
        error_code = live_value[RegErrCode/4];
        layers_done = live_value[RegLayersDone/4];
        if (stopped_code == ErrAborted && ((irq_status & IrqAborted) == 0 || error_code != ErrAborted))
          tb_error($sformatf("after ABORT: IRQ_STATUS 0x%0x ERR_CODE %0d", irq_status, error_code));
        if (stopped_code != ErrAborted && ((irq_status & IrqError) == 0 || error_code != stopped_code))
          tb_error($sformatf("after the error: IRQ_STATUS 0x%0x ERR_CODE %0d, expected code %0d", irq_status,
                             error_code, stopped_code));
        if (stopped_code != ErrAborted && !(u_memory.error_seen && live_value[RegErrAddr/4] == u_memory.error_burst_addr))
          tb_error($sformatf("after the error: ERR_ADDR 0x%08x, the erroring burst starts at 0x%08x",
                             live_value[RegErrAddr/4], u_memory.error_burst_addr));
        if (stopped_layers_expected >= 0 && layers_done != stopped_layers_expected)
          tb_error($sformatf("after the error: LAYERS_DONE %0d, expected %0d", layers_done, stopped_layers_expected));
        if (stopped_layers_expected >= 0 ? esn_sensor_check_chain() != 0 : esn_sensor_check_partial(layers_done) != 0)
          tb_error("memory outside the stopped layer differs from the model");
        if (esn_reads_check(layers_done, error_code, 0) != 0)
          tb_error($sformatf("the stopped chain completed %0d layers without reading all that they need", layers_done));
        if (stopped_code == ErrAborted && abort_in_class
            && (class_last_seen || class_words.size() > class_words_at_abort + 1))
          tb_error($sformatf(
                   "class frame went on after ABORT: %0d words then, %0d at the end, tlast %0d",
                   class_words_at_abort,
                   class_words.size(),
                   class_last_seen
                   ));
        if (class_last_seen) tb_error("a stopped chain sent a whole class frame");
        foreach (class_words[index])
          if (class_words[index] != esn_sensor_class_word(index))
            tb_error($sformatf("class %0d before the stop: count %0d, the model expects %0d", index,
                               class_words[index], esn_sensor_class_word(index)));
        if (abort_in_class)
          $display("[%0d] ABORT after %0d class words, %0d taken in all", cycle, class_words_at_abort,
                   class_words.size());
        check_result_block();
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
            check_result_irq(irq_status, apb_first_access);
          end
          if (ResultOrder[index] != RegStatus) begin
            pending_offsets.push_back(ResultOrder[index]);
            pending_values.push_back(value);
            continue;
          end
          if ((value & StatusBusy) != 0) break;
          compare_result_reg(RegStatus, value);
          set_live(RegStatus, value);
          foreach (pending_offsets[item]) begin
            compare_result_reg(pending_offsets[item], pending_values[item]);
            set_live(pending_offsets[item], pending_values[item]);
          end
          compared += pending_offsets.size();
          pending_offsets.delete();
          pending_values.delete();
        end
        if (!irq_read) begin
          reg_read(RegIrqStatus, irq_status);
          check_result_irq(irq_status, apb_first_access);
        end
        if (compared == ResultReads - 5) chains_fully_compared++;
        else
          $display("[%0d] %0d of %0d registers of chain %0d compared before the next start", cycle,
                   compared, ResultReads - 5, ended_chain);
        check_result_block();
      end
      reg_write(RegIrqStatus, keep_result ? irq_status & ~IrqResult : irq_status);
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
    status_watch = expect_held || status_every != 0;
    fork
      if (status_every != 0) watch_binner_counters();
      else watch_binner_status();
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
    for (int unsigned offset = RegBinCtrl; offset <= (check_results ? RegResultLast : RegBinLast); offset += 4) begin
      apb_lock.get(1);
      apb_access(1'b0, offset, '0, 4'h0, value, slverr);
      apb_lock.put(1);
      if (slverr || (offset != RegBinStatus && value != '0))
        tb_error($sformatf("register 0x%03x after reset: 0x%08x pslverr %0d", offset, value, slverr));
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
          stopped_code = ErrAborted;
          stopped_layers_expected = -1;
          esn_sensor_chain_stopped(ErrAborted, 0);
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

    // A waiting word may still close windows, one every two cycles, before it shows as held
    repeat (16) @(posedge clk_i);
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
    esn_sensor_idle_flush();
    run_stream(second_stream_spec, seed + 1);
    if (esn_sensor_window_status() != ((timesteps - 1) << 8 | set << 16))
      tb_error("the second stream did not stay in one inference up to its last window");
    close_inference();
    while (!irq_o) @(posedge clk_i);
    esn_sensor_discard();
    esn_sensor_region_fault(0, 0, 0);

    apb_lock.get(1);
    reg_read(RegIrqStatus, irq_status);
    check_result_irq(irq_status, apb_first_access);
    if ((irq_status & IrqAll & ~(IrqResult | IrqOverrun)) != IrqError)
      tb_error($sformatf("IRQ_STATUS 0x%0x after the faulty scan, expected ERROR alone", irq_status));
    reg_expect(RegStatus, '0, StatusBusy | StatusFlushing, "STATUS after the faulty scan");
    reg_expect(RegErrCode, ErrAxiWrite, '1, "ERR_CODE after the faulty scan");
    if (!u_memory.error_seen || !u_memory.error_is_write) tb_error("the memory answered no write with SLVERR");
    else reg_expect(RegErrAddr, u_memory.error_burst_addr, '1, "ERR_ADDR after the faulty scan");
    read_live_registers();
    check_result_block();
    reg_write(RegIrqStatus, irq_status);
    apb_lock.put(1);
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
    int aimed;
    int offset;
    program_binner();
    enable_binner();
    if (esn_sensor_stream(stream_spec, seed) != 0) tb_error("bad stream spec");
    fork
      drive_stream();
      begin
        // The chain end handler may hold the bus, so the frame is looked at again once it is free
        if (reset_in_class) begin
          forever begin
            wait (chain_running && running_chain != ApbChain && cls_tvalid);
            apb_lock.get(1);
            if (chain_running && cls_tvalid) break;
            apb_lock.put(1);
            @(posedge clk_i);
          end
          $display("[%0d] reset with class word %0d of chain %0d presented", cycle, class_words.size(), running_chain);
        end else begin
          wait (chains_started != 0 && chain_running);
          repeat ($urandom % 500) @(posedge clk_i);
          while (esn_sensor_window_open() == 0) @(posedge clk_i);
          $display("[%0d] reset with timestep %0d of set %0d open", cycle,
                   esn_sensor_window_status() >> 8 & 'h1F, esn_sensor_window_status() >> 16 & 1);
          apb_lock.get(1);
        end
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
        void'(esn_sensor_stream_next(word, delay, aimed, offset));
        fork
          present_word(word);
          begin
            @(posedge clk_i);
            if (!aer_tvalid) tb_error("no word presented in the first cycle after reset");
          end
        join_none
        reg_expect(RegBinStatus, BinSweeping, BinSweeping | BinSet0Full | BinSet1Full,
                   "BIN_STATUS in the first cycle after reset");
        if (apb_last_waits != 1)
          tb_error($sformatf("APB read in the first cycle after reset took %0d wait states", apb_last_waits));
        reg_expect(RegStatus, '0, '1, "STATUS after reset");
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

  // Enable written while the binner's own chain runs, to the state after enable
  task automatic enable_while_running();
    logic [31:0] status;
    int unsigned waited = 0;
    bus_write(RegBinCtrl, BinEnable);
    esn_sensor_enable(window);
    last_accept_cycle = cycle;
    do begin
      bus_read(RegBinStatus, status);
      waited += 8;
    end while ((status & BinSweeping) != 0 && waited < SweepLimit);
    if ((status & BinSweeping) != 0) tb_error("BIN_STATUS.SWEEPING still set after the sweep time");
  endtask

  // A set whose chain has done no layer yet is full, whatever ENABLE does
  task automatic check_running_set(input string what, input logic [31:0] must_be_clear);
    logic [31:0] status;
    logic [31:0] layers;
    int unsigned set = running_chain;
    bit running = chain_running;
    bus_read(RegBinStatus, status);
    bus_read(RegLayersDone, layers);
    if ((status & must_be_clear) != 0)
      tb_error($sformatf("BIN_STATUS 0x%08x %s, expected bits 0x%08x clear", status, what, must_be_clear));
    if (running && chain_running && layers == 0 && (status & (BinSet0Full << set)) == 0)
      tb_error($sformatf("BIN_STATUS 0x%08x %s: set %0d released before its chain did a layer", status, what, set));
    $display("[%0d] BIN_STATUS 0x%08x %s, LAYERS_DONE %0d", cycle, status, what, layers);
  endtask

  // Disable while a binner chain runs, then enable while the next one runs. Neither touches the
  // running chain, and its set stays full until the chain releases it.
  task automatic test_enable_running();
    logic [31:0] status;
    program_binner();
    enable_binner();
    if (esn_sensor_stream(stream_spec, seed) != 0) tb_error("bad stream spec");
    fork
      drive_stream();
      begin
        wait (chain_running && running_chain != ApbChain);
        drain_stream();
        if (!chain_running) tb_error("the chain ended before the disable");
        bus_write(RegBinCtrl, '0);
        esn_sensor_discard();
        esn_sensor_packets_only(1 - running_chain);
        repeat (2) @(posedge clk_i);
        if (aer_tready) tb_error("s_axis_aer_tready high after ENABLE was cleared");
        check_running_set("after the disable", BinTimestep | BinFillingSet | BinHeld);
        wait (!chain_running);
        repeat (SettleCycles) @(posedge clk_i);
        bus_expect(RegBinStatus, '0, '1, "BIN_STATUS once the chain has released its set");
        check_binner_idle("after the disable", 1'b0);

        enable_binner();
        stream_pause = 1'b0;
        wait (chain_running && running_chain != ApbChain && !stream_pause);
        drain_stream();
        if (!chain_running) tb_error("the chain ended before the enable");
        bus_write(RegBinCtrl, '0);
        esn_sensor_discard();
        esn_sensor_packets_only(1 - running_chain);
        enable_while_running();
        check_running_set("after the enable", BinTimestep | BinFillingSet | BinHeld);
        if (!chain_running) tb_error("the chain ended before the enable was checked");
        stream_pause = 1'b0;
      end
    join
    close_inference();
    wait_chains_done();
    check_binner_idle("after the enable");
  endtask

  // SLVERR on the scan of the last region of an inference while the chain of the one before
  // runs. The chain stops with AXI_WRITE at the scan's burst, and the binner is flushed.
  task automatic test_scan_error_running();
    int unsigned timesteps = (esn_sensor_setting(RegBinShape) >> 16 & 'h1F) + 1;
    program_binner();
    enable_binner();
    run_stream(stream_spec, seed);
    close_inference();
    wait (chain_running);
    if (running_chain != 0) tb_error("the first chain does not read set 0");
    esn_sensor_region_fault(1, timesteps - 1, RespSlverr);
    u_memory.clear_errors();
    stopped_code = ErrAxiWrite;
    stopped_layers_expected = -1;
    stopped_chain_due = 1'b1;
    esn_sensor_chain_stopped(ErrAxiWrite, 0);
    run_stream(second_stream_spec, seed + 1);
    if (esn_sensor_window_status() != ((timesteps - 1) << 8 | 1 << 16))
      tb_error("the second stream did not stay in one inference up to its last window");
    close_inference();
    wait (!chain_running);
    esn_sensor_discard();
    esn_sensor_region_fault(0, 0, 0);
    if (!u_memory.error_seen || !u_memory.error_is_write) tb_error("no scan write met the fault while the chain ran");
    wait (!stopped_chain_due);
    enable_binner_after_flush();

    run_stream(stream_spec, seed + 2);
    close_inference();
    wait_chains_done();
    check_binner_idle("after the faulty scan");
  endtask

  // SLVERR on beat +count_beat of the class-count read-back of a binner chain. No class word may
  // come from that beat or a later one, and the words of earlier beats may have been sent.
  task automatic test_class_read_error();
    int known;
    program_binner();
    enable_binner();
    run_stream(stream_spec, seed);
    close_inference();
    wait (chain_running);
    esn_sensor_count_fault(running_chain, count_beat, RespSlverr);
    u_memory.clear_errors();
    stopped_code = ErrAxiRead;
    stopped_layers_expected = int'(esn_sensor_expect_reg(RegLayersDone, known));
    stopped_chain_due = 1'b1;
    esn_sensor_chain_stopped(ErrAxiRead, 1);
    wait (!chain_running);
    esn_sensor_discard();
    esn_sensor_region_fault(0, 0, 0);
    if (!u_memory.error_seen || u_memory.error_is_write) tb_error("no count read met the fault");
    wait (!stopped_chain_due);
    $display("[%0d] %0d class words taken before the read error on count beat %0d", cycle, class_words.size(),
             count_beat);
    if (class_words.size() > 4 * count_beat)
      tb_error($sformatf("%0d class words sent, where the error on count beat %0d allows at most %0d",
                         class_words.size(), count_beat, 4 * count_beat));
    enable_binner_after_flush();

    run_stream(second_stream_spec, seed + 1);
    close_inference();
    wait_chains_done();
    check_binner_idle("after the read error");
  endtask

  // ABORT while the scan of a 128-row window has started writing, so that its bitmap is still
  // being read, then windows on both bitmaps again
  task automatic test_abort_scan();
    int unsigned writes_before;
    int known;
    program_binner();
    enable_binner();
    run_stream(stream_spec, seed);
    close_inference();
    wait (chain_running);
    if (running_chain != 0) tb_error("the first chain does not read set 0");
    writes_before = set_writes[1];
    run_stream(second_stream_spec, seed + 1);
    if (esn_sensor_expect_reg(RegBinWindows, known) != 1) tb_error("the second stream went past its window");
    close_inference();
    while (set_writes[1] == writes_before && chain_running) @(posedge clk_i);
    if (!chain_running) begin
      tb_error("the chain ended before the scan of set 1 wrote");
    end else begin
      stopped_code = ErrAborted;
      stopped_layers_expected = -1;
      stopped_chain_due = 1'b1;
      esn_sensor_chain_stopped(ErrAborted, 0);
      bus_write(RegCtrl, CtrlAbort);
      esn_sensor_discard();
      $display("[%0d] ABORT after %0d write bursts of the scan", cycle, set_writes[1] - writes_before);
      wait (!stopped_chain_due);
      enable_binner_after_flush();
    end
    for (int unsigned run = 0; run < 2; run++) begin
      run_stream(stream_spec, seed + 2 + run);
      close_inference();
    end
    wait_chains_done();
    check_binner_idle("after the abort");
  endtask

  // Counters and BIN_STATUS against the model while the stream and the chains run. The stream
  // stops for the reads until no word waits, so that the model and the block have binned the same
  // words. BIN_STARTS is compared only while no start can be on its way.
  task automatic watch_binner_counters();
    logic [31:0] value;
    logic [31:0] expected;
    longint unsigned next_check = status_every;
    int known;
    bit settled;
    while (status_watch) begin
      @(posedge clk_i);
      if (words_accepted < next_check) continue;
      next_check = words_accepted + status_every;
      drain_stream();
      repeat (16) @(posedge clk_i);
      for (int unsigned offset = RegBinEvents; offset <= RegBinStarts; offset += 4) begin
        settled = chain_running || esn_sensor_pending() == 0;
        bus_read(offset, value);
        settled &= chain_running || esn_sensor_pending() == 0;
        expected = esn_sensor_expect_reg(offset, known);
        if (offset == RegBinStarts && !settled) continue;
        if (value != expected)
          tb_error($sformatf("while the stream runs: register 0x%03x reads %0d, the model expects %0d", offset,
                             value, expected));
      end
      bus_read(RegBinStatus, value);
      expected = esn_sensor_window_status();
      if ((value & (BinSweeping | BinHeld | BinTimestep | BinFillingSet)) != expected)
        tb_error($sformatf("while the stream runs: BIN_STATUS 0x%08x, the model expects t and set 0x%08x", value,
                           expected));
      if (esn_sensor_pending() != 0 && (value & (BinSet0Full | BinSet1Full)) == 0)
        tb_error($sformatf("BIN_STATUS 0x%08x with an inference waiting for its chain", value));
      status_polls++;
      stream_pause = 1'b0;
    end
  endtask

  // BIN_STARTS reads against the binner starts. A read whose first access cycle is n counts the
  // starts taken up to cycle n - 2, so it must lie between the starts whose latest cycle is at
  // most n - 2 and those whose earliest cycle is. Reads next to a start of known cycle are
  // counted by their distance from it.
  function automatic void check_starts_reads();
    int unsigned low;
    int unsigned high;
    longint unsigned access;
    foreach (starts_read_access[index]) begin
      access = starts_read_access[index];
      low = 0;
      high = 0;
      foreach (start_earliest[start]) begin
        if (start_latest[start] + 2 <= access) low++;
        if (start_earliest[start] + 2 <= access) high++;
        if (start_earliest[start] == start_latest[start] && access + 4 >= start_earliest[start]
            && access <= start_earliest[start] + 5) begin
          starts_offset_hits[int'(access - start_earliest[start])]++;
          if (access + 1 >= start_earliest[start] && access <= start_earliest[start] + 3)
            $display("[%0d] BIN_STARTS read in cycle %0d, %0d cycles from start %0d: %0d", cycle, access,
                     int'(access - start_earliest[start]), start + 1, starts_read_value[index]);
        end
      end
      if (low == high) starts_reads_exact++;
      else starts_reads_open++;
      if (starts_read_value[index] < low || starts_read_value[index] > high)
        tb_error($sformatf(
                 "BIN_STARTS read in cycle %0d reads %0d, the starts taken up to cycle %0d give %0d%s",
                 access,
                 starts_read_value[index],
                 access - 2,
                 low,
                 low == high ? "" : $sformatf(" to %0d", high)
                 ));
    end
    starts_read_access.delete();
    starts_read_value.delete();
  endfunction

  function automatic void note_start(input longint unsigned earliest, input longint unsigned latest);
    start_earliest.push_back(earliest);
    start_latest.push_back(latest);
    $display("[%0d] binner start %0d taken in cycle %0d%s", cycle, start_earliest.size(), earliest,
             earliest == latest ? "" : $sformatf(" to %0d", latest));
  endfunction

  task automatic read_starts_now(input int unsigned reads);
    logic [31:0] value;
    repeat (reads) begin
      reg_read(RegBinStarts, value);
      starts_read_access.push_back(apb_first_access);
      starts_read_value.push_back(value);
    end
  endtask

  // Back-to-back reads, the first with its first access cycle at first_access
  task automatic read_starts_at(input longint unsigned first_access, input int unsigned reads);
    do @(posedge clk_i); while (cycle + 2 < first_access);
    if (cycle + 2 != first_access)
      tb_error($sformatf("BIN_STARTS reads aimed at cycle %0d begin in cycle %0d", first_access, cycle + 2));
    read_starts_now(reads);
  endtask

  // Waits with the bus free for the running chain to present its last class word, which the
  // sink holds
  task automatic wait_last_class(input int expected_chain);
    apb_lock.put(1);
    do @(posedge clk_i);
    while (!(chain_running && cls_tvalid && !cls_tready && class_words.size() + 1 == esn_sensor_class_words()));
    apb_lock.get(1);
    repeat (2) @(posedge clk_i);
    if (expected_chain >= 0 && running_chain != expected_chain)
      tb_error($sformatf("chain %0d runs, chain %0d was expected", running_chain, expected_chain));
    if (irq_o) tb_error("irq_o still high from the chain before, so the next chain end cannot be seen");
  endtask

  // The running chain's last class word is released so that the chain ends in cycle end_cycle:
  // the sink raises tready two cycles before, the word is taken in the next cycle and BUSY is
  // low in the cycle after it. Returns that cycle as the sink saw it, after the end was seen.
  task automatic release_chain(input longint unsigned end_cycle, output longint unsigned done_cycle);
    int unsigned ends_before = chains_ended;
    longint unsigned accepted_before = class_accept_cycle;
    do @(posedge clk_i); while (cycle + 3 < end_cycle);
    if (cycle + 3 != end_cycle)
      tb_error($sformatf("release for an end in cycle %0d made in cycle %0d", end_cycle, cycle + 1));
    #(DriveSkew);
    class_release = 1'b1;
    while (chains_ended == ends_before) @(posedge clk_i);
    #(DriveSkew);
    class_release = 1'b0;
    done_cycle = class_accept_cycle + 1;
    if (class_accept_cycle == accepted_before) tb_error("the chain ended before its last class word was taken");
    if (done_cycle != end_cycle || chain_end_cycle != done_cycle)
      tb_error($sformatf("last class word taken in cycle %0d for an end in cycle %0d, irq_o rose in cycle %0d",
                         class_accept_cycle, end_cycle, chain_end_cycle));
  endtask

  // Ends the running chain with BIN_STARTS read back to back around its end. When a request
  // waits, the binner's start is taken in the end cycle itself, the first with BUSY low.
  task automatic end_chain_with_reads(input bit request_waits);
    longint unsigned end_cycle = cycle + 14;
    longint unsigned done_cycle;
    int phase = request_waits ? start_sweeps % 3 : 0;
    if (request_waits) start_sweeps++;
    fork
      release_chain(end_cycle, done_cycle);
      read_starts_at(end_cycle - 4 + longint'(phase), 6);
    join
    if (request_waits) note_start(done_cycle, done_cycle);
    check_starts_reads();
  endtask

  // Gives the bus to the chain end handler and takes it back once it has cleared the interrupt
  task automatic yield_bus();
    apb_lock.put(1);
    repeat (4) @(posedge clk_i);
    apb_lock.get(1);
  endtask

  // BIN_STATUS and BIN_STARTS read in turn until the sets in full_bits show as full
  task automatic wait_sets_full(input logic [31:0] full_bits);
    logic [31:0] status;
    int unsigned polls = 0;
    do begin
      repeat (8) @(posedge clk_i);
      reg_read(RegBinStatus, status);
      read_starts_now(1);
      polls++;
    end while ((status & full_bits) != full_bits && polls < SweepLimit);
    if ((status & full_bits) != full_bits)
      tb_error($sformatf("BIN_STATUS 0x%08x, sets 0x%08x never showed as full", status, full_bits));
  endtask

  // One inference from a short stream, closed by a marker. Returns the set it fills.
  task automatic bin_inference(input int unsigned stream_seed, output logic [31:0] full_bit);
    int unsigned waiting = esn_sensor_pending();
    full_bit = BinSet0Full << (esn_sensor_window_status() >> 16 & 1);
    run_stream(stream_spec, stream_seed);
    if (esn_sensor_pending() != waiting) tb_error("the stream went past its inference");
    close_inference();
    if (esn_sensor_pending() != waiting + 1) tb_error("the closing marker did not end the inference");
  endtask

  task automatic start_apb_chain();
    read_starts_now(2);
    reg_write(RegCtrl, CtrlStart);
    read_starts_now(3);
  endtask

  // A chain over APB that ends while both sets wait for their chains, then the two binner
  // chains back to back, each starting in the end cycle of the one before
  task automatic starts_behind_apb_chain(input int unsigned stream_seed);
    logic [31:0] full[2];
    start_apb_chain();
    bin_inference(stream_seed, full[0]);
    bin_inference(stream_seed + 1, full[1]);
    wait_sets_full(full[0] | full[1]);
    if (esn_sensor_pending() != 2) tb_error($sformatf("%0d inferences wait, expected 2", esn_sensor_pending()));
    wait_last_class(ApbChain);
    end_chain_with_reads(1'b1);
    yield_bus();
    wait_last_class(full[0] == BinSet0Full ? 0 : 1);
    end_chain_with_reads(1'b1);
    yield_bus();
    wait_last_class(full[1] == BinSet0Full ? 0 : 1);
    end_chain_with_reads(1'b0);
    yield_bus();
  endtask

  // START written with its pready cycle offset cycles from the end of an APB chain behind which
  // a request waits. Only a START in the end cycle itself is taken, and the request then waits
  // for the end of that chain.
  task automatic start_against_request(input int offset, input int unsigned stream_seed);
    logic [31:0] full;
    longint unsigned end_cycle;
    longint unsigned done_cycle;
    longint unsigned pready_cycle;
    int unsigned started = chains_started;
    bit apb_taken;
    start_apb_chain();
    bin_inference(stream_seed, full);
    wait_sets_full(full);
    wait_last_class(ApbChain);
    end_cycle = cycle + 16;
    fork
      release_chain(end_cycle, done_cycle);
      begin
        do @(posedge clk_i); while (cycle + 3 < end_cycle + longint'(offset));
        reg_write(RegCtrl, CtrlStart);
        pready_cycle = start_write_cycle;
        read_starts_now(4);
      end
    join
    if (pready_cycle != end_cycle + longint'(offset))
      tb_error($sformatf("START aimed at cycle %0d has its pready cycle in %0d", end_cycle + longint'(offset),
                         pready_cycle));
    apb_taken = pready_cycle == done_cycle;
    if (!apb_taken) note_start(done_cycle, done_cycle);
    check_starts_reads();
    yield_bus();
    while (chains_started == started + 1) @(posedge clk_i);
    if ((running_chain == ApbChain) != apb_taken)
      tb_error($sformatf("START in cycle %0d against a chain end in cycle %0d: chain %0d started", pready_cycle,
                         done_cycle, running_chain));
    $display("[%0d] START %0d cycles from the chain end: chain %0d started", cycle, offset, running_chain);
    if (apb_taken) begin
      apb_race_wins++;
      wait_last_class(ApbChain);
      end_chain_with_reads(1'b1);
      yield_bus();
    end else begin
      apb_race_losses++;
    end
    wait_last_class(full == BinSet0Full ? 0 : 1);
    end_chain_with_reads(1'b0);
    yield_bus();
  endtask

  // A request served from idle as soon as its set is full. The interface places that start no
  // earlier than the last write response of the scan and before the chain's first descriptor
  // read, and the reads run over the whole span.
  task automatic start_from_idle(input int unsigned stream_seed);
    logic [31:0] full;
    int unsigned started = chains_started;
    full = BinSet0Full << (esn_sensor_window_status() >> 16 & 1);
    read_starts_now(2);
    fork
      begin
        run_stream(stream_spec, stream_seed);
        close_inference();
      end
      while (!(chains_started > started && cycle > chain_first_read_cycle + 8)) read_starts_now(1);
    join
    if (running_chain != (full == BinSet0Full ? 0 : 1))
      tb_error($sformatf("chain %0d started from idle, expected the chain of set mask 0x%0x", running_chain, full));
    if (response_before_start == 0 || response_before_start >= chain_first_read_cycle)
      tb_error($sformatf("no scan write response before the descriptor read in cycle %0d", chain_first_read_cycle));
    note_start(response_before_start, chain_first_read_cycle - 1);
    check_starts_reads();
    wait_last_class(running_chain);
    end_chain_with_reads(1'b0);
    yield_bus();
  endtask

  // BIN_STARTS read in the cycles around binner starts: the first after reset and the second
  // straight after it, each behind a running chain, a START written in and next to the cycle of
  // a start, and a start from idle. APB starts must not count.
  task automatic test_bin_starts();
    int unsigned stream_seed = seed;
    program_binner();
    bus_write(RegChainBase, chain_base[ApbChain]);
    enable_binner();
    class_hold_last = 1'b1;
    class_release = 1'b0;
    apb_lock.get(1);

    starts_behind_apb_chain(stream_seed);
    stream_seed += 2;
    start_from_idle(stream_seed++);
    for (int offset = -1; offset <= 1; offset++) start_against_request(offset, stream_seed++);
    starts_behind_apb_chain(stream_seed);
    stream_seed += 2;

    apb_lock.put(1);
    class_hold_last = 1'b0;
    wait_chains_done();
    check_binner_idle("after the starts");
    if (start_earliest.size() != binner_starts)
      tb_error($sformatf("%0d binner starts placed, %0d binner chains seen", start_earliest.size(), binner_starts));
    foreach (starts_offset_hits[offset])
      $display("[%0d] %0d BIN_STARTS reads %0d cycles from a start", cycle, starts_offset_hits[offset], offset);
    $display("[%0d] %0d BIN_STARTS reads exact, %0d within a start's span; START taken against a request %0d times, refused %0d times",
             cycle, starts_reads_exact, starts_reads_open, apb_race_wins, apb_race_losses);
    for (int offset = -1; offset <= 3; offset++)
      if (!starts_offset_hits.exists(offset))
        tb_error($sformatf("no BIN_STARTS read %0d cycles from a start of known cycle", offset));
    if (apb_race_wins == 0 || apb_race_losses == 0) tb_error("START never met a request in the end cycle and next to it");
  endtask

  // Register accesses against the cycle in which a binner chain ends. The chain ends when its
  // last class word is taken, which the sink releases at a chosen edge, and each trial reads
  // RES_CHAINS or clears RESULT a few cycles before, in or after that cycle. RESULT is left set
  // after every end, so that an end before the clear sets OVERRUN.
  task automatic test_result_race();
    logic [31:0] value;
    int unsigned same_cycle_reads = 0;
    int unsigned same_cycle_writes = 0;
    longint unsigned access;
    result_state_t seen;
    program_binner();
    enable_binner();
    keep_result = 1'b1;
    class_hold_last = 1'b1;
    for (int trial = 0; trial < 12; trial++) begin
      bit clear = trial % 2 == 1;
      int offset = trial / 2 - 2;
      class_release = 1'b0;
      run_stream(second_stream_spec, seed + 10 + 32'(trial));
      close_inference();
      do @(posedge clk_i);
      while (!(cls_tvalid && !cls_tready && class_words.size() + 1 == esn_sensor_class_words()));
      apb_lock.get(1);
      fork
        begin
          repeat (4) @(posedge clk_i);
          #(DriveSkew);
          class_release = 1'b1;
        end
        begin
          repeat (4 + offset) @(posedge clk_i);
          if (clear) reg_write(RegIrqStatus, IrqResult);
          else reg_read(RegResChains, value);
          access = apb_first_access;
        end
      join
      apb_lock.put(1);
      wait (!chain_running);
      repeat (2) @(posedge clk_i);
      if (clear) begin
        $display("[%0d] RESULT cleared at the end of cycle %0d, the chain ended in cycle %0d", cycle, access + 1,
                 last_end_cycle);
        if (access + 1 == last_end_cycle) same_cycle_writes++;
      end else begin
        seen = result_seen(access);
        $display("[%0d] RES_CHAINS read in cycle %0d: %0d, the chain ended in cycle %0d", cycle, access, value,
                 last_end_cycle);
        if (access == last_end_cycle) same_cycle_reads++;
        if (value != seen.chains)
          tb_error($sformatf("RES_CHAINS read in cycle %0d reads %0d, expected %0d with the chain end in cycle %0d",
                             access, value, seen.chains, last_end_cycle));
      end
      wait_chains_done();
    end
    class_hold_last = 1'b0;
    keep_result = 1'b0;
    if (same_cycle_reads == 0) tb_error("no result read began in the cycle of a chain end");
    if (same_cycle_writes == 0) tb_error("no clear of RESULT took effect in the cycle of a chain end");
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
    set_writes[0] = 0;
    set_writes[1] = 0;
    keep_result = 1'b0;
    aimed_cycle = 0;
    probes_done = 0;
    results_compared = 0;
    results_missed = 0;
    stopped_code = ErrAborted;
    stopped_layers_expected = -1;
    apb_first_access = 0;
    start_write_cycle = 0;
    starts_reads_exact = 0;
    starts_reads_open = 0;
    start_sweeps = 0;
    apb_race_wins = 0;
    apb_race_losses = 0;
    class_accept_cycle = 0;
    scan_response_cycle = 0;
    response_before_start = 0;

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
    if (!$value$plusargs("reset_class=%d", reset_in_class)) reset_in_class = 1'b0;
    if (!$value$plusargs("results=%d", check_results)) check_results = 1'b1;
    if (!$value$plusargs("probe=%d", probe_windows)) probe_windows = 1'b0;
    if (!$value$plusargs("status_every=%d", status_every)) status_every = 0;
    if (!$value$plusargs("count_beat=%d", count_beat)) count_beat = 0;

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
      "enable_running": test_enable_running();
      "scan_error_running": test_scan_error_running();
      "class_error": test_class_read_error();
      "abort_scan": test_abort_scan();
      "result_race": test_result_race();
      "bin_starts": test_bin_starts();
      "header": begin
        apb_lock.get(1);
        check_register_header(1'b1);
        apb_lock.put(1);
      end
      default:  tb_error($sformatf("unknown test kind %s", test_kind));
    endcase
    if (apb_off_timing != 0)
      tb_error($sformatf("%0d of %0d APB transfers did not take exactly one wait state", apb_off_timing,
                         apb_transfers));
    finish_test();
  end

endmodule
