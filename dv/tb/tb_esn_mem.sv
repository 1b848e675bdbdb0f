// Top-level testbench of esn_mem
module tb_esn_mem;

  import esn_tb_pkg::*;

  localparam int unsigned PollInterval = 256;
  localparam int unsigned ResetCycles = 4;
  localparam longint unsigned AimSlack = 4;
  localparam logic [31:0] IrqChainEnd = IrqDone | IrqError | IrqAborted;
  localparam int unsigned RegisterCount = (RegLastMapped >> 2) + 1;

  // Requirements on the performance targets
  localparam real AddsPerPeakRequired = 0.35;
  localparam real SpuUtilizationRequired = 0.6;

  `include "dv/tb/esn_tb_ports.svh"

  esn_mem u_dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .irq_o          (irq_o),
      .apb_psel_i     (apb_psel),
      .apb_penable_i  (apb_penable),
      .apb_pwrite_i   (apb_pwrite),
      .apb_paddr_i    (apb_paddr),
      .apb_pwdata_i   (apb_pwdata),
      .apb_pstrb_i    (apb_pstrb),
      .apb_pready_o   (apb_pready),
      .apb_prdata_o   (apb_prdata),
      .apb_pslverr_o  (apb_pslverr),
      .m_axi_arid_o   (m_axi_arid),
      .m_axi_araddr_o (m_axi_araddr),
      .m_axi_arlen_o  (m_axi_arlen),
      .m_axi_arsize_o (m_axi_arsize),
      .m_axi_arburst_o(m_axi_arburst),
      .m_axi_arvalid_o(m_axi_arvalid),
      .m_axi_arready_i(m_axi_arready),
      .m_axi_rid_i    (m_axi_rid),
      .m_axi_rdata_i  (m_axi_rdata),
      .m_axi_rresp_i  (m_axi_rresp),
      .m_axi_rlast_i  (m_axi_rlast),
      .m_axi_rvalid_i (m_axi_rvalid),
      .m_axi_rready_o (m_axi_rready),
      .m_axi_awid_o   (m_axi_awid),
      .m_axi_awaddr_o (m_axi_awaddr),
      .m_axi_awlen_o  (m_axi_awlen),
      .m_axi_awsize_o (m_axi_awsize),
      .m_axi_awburst_o(m_axi_awburst),
      .m_axi_awvalid_o(m_axi_awvalid),
      .m_axi_awready_i(m_axi_awready),
      .m_axi_wdata_o  (m_axi_wdata),
      .m_axi_wstrb_o  (m_axi_wstrb),
      .m_axi_wlast_o  (m_axi_wlast),
      .m_axi_wvalid_o (m_axi_wvalid),
      .m_axi_wready_i (m_axi_wready),
      .m_axi_bid_i    (m_axi_bid),
      .m_axi_bresp_i  (m_axi_bresp),
      .m_axi_bvalid_i (m_axi_bvalid),
      .m_axi_bready_o (m_axi_bready)
  );

  // Test settings
  string test_kind;
  string test_name;
  string spec_list;
  string chain_specs[$];
  string perf_kind;
  int unsigned seed;
  longint unsigned timeout_cycles;
  longint unsigned after_cycles;
  longint unsigned after_reads;
  longint unsigned after_writes;
  bit abort_both;
  string abort_at;
  int abort_area_kind;
  int abort_area_layer;
  bit area_seen;
  longint unsigned area_seen_cycle;
  int unsigned thin_rows;
  int unsigned reset_count;
  longint unsigned aim_early;
  longint unsigned aim_late;
  int unsigned read_hold;
  bit need_saturation;
  int read_stall_kind;
  int read_stall_layer;
  int unsigned read_stall_cycles;
  int unsigned read_stall_hold;
  bit read_stall_armed;
  bit expect_done;
  longint unsigned err_before;
  longint unsigned err_after;

  // Chain state
  logic [31:0] chain_base;
  longint unsigned start_cycle;
  longint unsigned end_cycle;
  longint unsigned irq_rise_cycle = 0;
  bit flushing_seen;
  logic [31:0] register_values[RegisterCount];
  string perf_result;

  // Interrupt edge
  logic irq_q;

  // Reads the chain rules out, such as data of a layer whose descriptor failed its checks, and
  // a layer's first read of its input while a write of the layer before still waits for its
  // response
  import "DPI-C" function int esn_read_check(
    input int unsigned addr,
    input int unsigned beats
  );
  import "DPI-C" function int esn_first_input_read(
    input int unsigned addr,
    input int unsigned beats
  );
  import "DPI-C" function int esn_area_at(
    input int unsigned addr,
    output int kind,
    output int layer
  );

  // Saturated neuron updates of the model's chain: current above and below the membrane range,
  // membrane plus current above and below it, and a current clamp that changes the membrane
  localparam int SaturationKinds = 5;
  import "DPI-C" function int unsigned esn_scenario_saturations(input int kind);
  longint unsigned saturations[SaturationKinds] = '{default: 0};

  task automatic check_saturations();
    string names[SaturationKinds] = '{"current above 32767", "current below -32768", "membrane above 32767",
                                      "membrane below -32768", "current clamp changing the membrane"};
    for (int kind = 0; kind < SaturationKinds; kind++) begin
      $display("saturation: %s in %0d neuron updates", names[kind], saturations[kind]);
      if (saturations[kind] == 0) tb_error($sformatf("no neuron update of the test saturates: %s", names[kind]));
    end
  endtask

  always @(posedge clk_i) begin
    int kind;
    int layer;
    if (rst_ni && m_axi_arvalid && m_axi_arready) begin
      if (esn_read_check(m_axi_araddr, 32'(m_axi_arlen) + 1) != 0)
        tb_error($sformatf("read burst at 0x%08x holds data that the chain must not read", m_axi_araddr));
      if (esn_reads_note(m_axi_araddr, 32'(m_axi_arlen) + 1) != 0)
        tb_error($sformatf("read burst at 0x%08x breaks the read rules of a descriptor, table, mask stream or weights",
                           m_axi_araddr));
      if (esn_first_input_read(m_axi_araddr, 32'(m_axi_arlen) + 1) != 0 && !u_memory.writes_idle())
        tb_error($sformatf("input read at 0x%08x while a write of the layer before waits for its response",
                           m_axi_araddr));
      if (!area_seen && abort_area_kind >= 0 && esn_area_at(m_axi_araddr, kind, layer) != 0
          && kind == abort_area_kind && layer == abort_area_layer) begin
        area_seen = 1'b1;
        area_seen_cycle = cycle;
      end
      if (read_stall_armed && esn_area_at(m_axi_araddr, kind, layer) != 0 && kind == read_stall_kind
          && layer == read_stall_layer) begin
        read_stall_armed = 1'b0;
        u_memory.stall_reads(read_stall_cycles);
        if (read_stall_hold != 0) u_memory.hold_reads(read_stall_hold);
        $display("[%0d] R stalled for %0d cycles and AR held for %0d from the AR at 0x%08x", cycle,
                 read_stall_cycles, read_stall_hold, m_axi_araddr);
      end
    end
  end

  always @(posedge clk_i) begin
    irq_q <= irq_o;
    if (irq_o && !irq_q) irq_rise_cycle <= cycle;
  end

  // Test end
  function automatic void finish_test();
    string line;
    $display("[%0d] AXI: %0d read bursts, %0d write beats, at most %0d reads outstanding", cycle,
             u_memory.read_bursts, u_memory.write_beats, u_axi_chk.most_reads_outstanding);
    line = $sformatf("%s cycles=%0d", test_name, cycle);
    if (perf_result != "") line = {line, " ", perf_result};
    if (error_count == 0) begin
      $display("PASS %s", line);
      $finish;
    end else begin
      $display("FAIL %s errors=%0d", line, error_count);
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

  `include "dv/tb/esn_tb_apb.svh"
  `include "dv/tb/esn_tb_header.svh"

  // Register snapshot
  function automatic logic [31:0] snapshot(int unsigned offset);
    return register_values[offset>>2];
  endfunction

  function automatic longint unsigned snapshot_pair(int unsigned low_offset);
    return {snapshot(low_offset + 4), snapshot(low_offset)};
  endfunction

  // Every mapped register in address order, so that each low word is read before its high word
  task automatic read_all_registers();
    for (int unsigned index = 0; index < RegisterCount; index++)
      if (reg_mapped(index * 4)) reg_read(index * 4, register_values[index]);
      else register_values[index] = '0;
  endtask

  // Empties all but one row in thin_rows of every input region after timestep 0, so that
  // timestep 0 carries about thin_rows times the spikes of each later one. An emptied row keeps
  // its offset and gets a length of one beat and a header of zero counts.
  task automatic thin_later_timesteps();
    bit [127:0] beat;
    logic [31:0] words[8];
    int unsigned height;
    int unsigned blocks;
    int unsigned timesteps;
    logic [31:0] region;
    logic [31:0] entry_addr;
    logic [31:0] entry;

    for (int unsigned index = 0; index < 2; index++) begin
      esn_mem_read_beat(chain_base + index * 16, beat);
      for (int unsigned word = 0; word < 4; word++) words[index*4+word] = beat[word*32+:32];
    end
    height = 32'(words[0][7:0]);
    blocks = (32'(words[0][25:16]) + 15) / 16;
    timesteps = 32'(words[1][24:19]);

    for (int unsigned t = 1; t < timesteps; t++) begin
      for (int unsigned block = 0; block < blocks; block++) begin
        region = words[4] + t * words[5] + block * words[6];
        for (int unsigned row = 0; row < height; row++) begin
          if (row % thin_rows == 0) continue;
          entry_addr = region + row * 4;
          esn_mem_read_beat(entry_addr & ~32'hF, beat);
          entry = beat[entry_addr[3:2]*32+:32];
          entry[31:24] = 8'd1;
          beat[entry_addr[3:2]*32+:32] = entry;
          esn_mem_write_beat(entry_addr & ~32'hF, beat, 32'hFFFF);
          esn_mem_write_beat(region + 16 * entry[23:0], '0, 32'hFFFF);
        end
      end
    end
    if (esn_scenario_rebase() != 0) tb_error("model rebase after thinning failed");
  endtask

  // Scenario and START
  task automatic build_chain(input int unsigned index);
    int status;
    int known;
    logic [31:0] expected_code;
    logic [31:0] expected_layers;
    logic [31:0] expected_events;
    logic [31:0] expected_adds;
    status = esn_scenario_build(chain_specs[index], seed + index);
    if (status != 0) begin
      tb_error($sformatf("scenario build returned %0d for \"%s\"", status, chain_specs[index]));
      finish_test();
    end
    chain_base = esn_scenario_chain_base();
    for (int kind = 0; kind < SaturationKinds; kind++) saturations[kind] += esn_scenario_saturations(kind);
    if (index == 0 && thin_rows > 1) thin_later_timesteps();
    $display("[%0d] chain %0d seed %0d base 0x%08x: %s", cycle, index, seed + index, chain_base,
             chain_specs[index]);
    expected_code   = esn_expect_reg(RegErrCode, known);
    expected_layers = esn_expect_reg(RegLayersDone, known);
    expected_events = esn_expect_reg(RegEventsLo, known);
    expected_adds   = esn_expect_reg(RegAddsLo, known);
    $display("[%0d] model: ERR_CODE %0d LAYERS_DONE %0d EVENTS %0d ADDS %0d", cycle, expected_code,
             expected_layers, expected_events, expected_adds);
  endtask

  // A nonzero read_hold keeps arready low from the START write until read_hold cycles after
  // its pready cycle
  task automatic start_chain(input logic [31:0] ctrl, input int unsigned read_hold = 0);
    reg_write(RegChainBase, chain_base);
    reg_write(RegIrqEnable, IrqChainEnd);
    u_memory.clear_errors();
    if (read_hold != 0) u_memory.hold_reads(read_hold + 3);
    read_stall_armed = read_stall_kind >= 0;
    reg_write(RegCtrl, ctrl);
    start_cycle   = cycle;
    esn_reads_begin(chain_base);
    flushing_seen = 1'b0;
  endtask

  // Descriptors, tables, masks and weights of the ended chain against its outcome: every layer
  // it completed read in full, and nothing read past what its ERR_CODE allows
  task automatic check_reads(input logic [31:0] layers);
    logic [31:0] code;
    reg_read(RegErrCode, code);
    esn_reads_freeze();
    if (esn_reads_check(layers, code, 0) != 0)
      tb_error($sformatf("the chain ended with code %0d after %0d layers, and its descriptor, table, mask and weight reads do not fit",
                         code, layers));
  endtask

  // End of chain by interrupt, or by STATUS alone when the interrupt is already up or disabled
  task automatic wait_chain_end(input bit use_irq);
    logic [31:0] status;
    forever begin
      if (use_irq && irq_o) break;
      reg_read(RegStatus, status);
      if ((status & StatusFlushing) != 0) flushing_seen = 1'b1;
      if ((status & StatusBusy) == 0) begin
        if (use_irq && !irq_o) tb_error("STATUS.BUSY is low but irq_o is not asserted");
        break;
      end
      for (int unsigned i = 0; i < PollInterval && !(use_irq && irq_o); i++) @(posedge clk_i);
    end
    // The rise is recorded by a nonblocking assignment on the edge after irq_o rises. When
    // the STATUS read returns on the edge that raises irq_o, this task resumes on that next
    // edge ahead of the assignment, so it reads the record one edge later.
    if (use_irq) begin
      repeat (2) @(posedge clk_i);
      end_cycle = irq_rise_cycle;
    end else begin
      end_cycle = cycle;
    end
  endtask

  // Abort and reset trigger
  task automatic wait_for_traffic(input string what);
    longint unsigned first_cycle = cycle;
    longint unsigned first_reads = u_memory.read_bursts;
    longint unsigned first_writes = u_memory.write_beats;
    area_seen = 1'b0;
    forever begin
      @(posedge clk_i);
      if (irq_o) begin
        tb_error($sformatf("chain ended before the %s trigger", what));
        break;
      end
      if (abort_area_kind >= 0) begin
        if (area_seen && cycle - area_seen_cycle >= after_cycles) break;
        continue;
      end
      if (after_cycles != 0 && cycle - first_cycle >= after_cycles) break;
      if (after_reads != 0 && u_memory.read_bursts - first_reads >= after_reads) break;
      if (after_writes != 0 && u_memory.write_beats - first_writes >= after_writes) break;
    end
    $display("[%0d] %s %0d cycles after START, %0d read bursts and %0d write beats so far", cycle,
             what, cycle - start_cycle, u_memory.read_bursts, u_memory.write_beats);
  endtask

  // irq_o follows IRQ_STATUS and IRQ_ENABLE from the cycle after the pready cycle of each
  // write, then W1C clears every bit
  task automatic check_irq_line(input logic [31:0] irq_status);
    logic [31:0] enable;
    for (int bit_index = 0; bit_index < 4; bit_index++) begin
      enable = 32'h1 << bit_index;
      reg_write(RegIrqEnable, enable);
      if (irq_o != ((irq_status & enable) != 0))
        tb_error($sformatf(
                 "irq_o %0d in the cycle after IRQ_ENABLE 0x%x was written, IRQ_STATUS 0x%x",
                 irq_o,
                 enable,
                 irq_status
                 ));
    end

    reg_write(RegIrqEnable, IrqMemBits);
    if (irq_o != ((irq_status & IrqMemBits) != 0))
      tb_error($sformatf("irq_o %0d with every bit enabled, IRQ_STATUS 0x%x", irq_o, irq_status));
    reg_write(RegIrqStatus, IrqMemBits);
    if (irq_o) tb_error("irq_o in the cycle after IRQ_STATUS was cleared");
    reg_expect(RegIrqStatus, '0, '1, "IRQ_STATUS after clear");
    reg_write(RegIrqEnable, IrqChainEnd);
    if (irq_o) tb_error("irq_o still asserted after IRQ_STATUS was cleared");
  endtask

  // Registers and memory against the model once the chain has ended
  task automatic check_chain_end(input bit use_irq);
    logic [31:0] expected;
    int known;
    int mismatches;
    longint unsigned chain_cycles = end_cycle - start_cycle;
    longint unsigned busy_cycles;
    longint unsigned adds;

    if (!u_memory.idle()) tb_error("AXI bursts still in flight after the chain ended");
    read_all_registers();
    if ((snapshot(RegStatus) & (StatusBusy | StatusFlushing)) != 0)
      tb_error($sformatf("STATUS 0x%08x after the chain ended", snapshot(RegStatus)));
    if (snapshot(RegId) != IdValue) tb_error($sformatf("ID reads 0x%08x", snapshot(RegId)));

    // Every register the model predicts
    for (int unsigned offset = 0; offset < RegisterCount * 4; offset += 4) begin
      if (!reg_mapped(offset)) continue;
      expected = esn_expect_reg(offset, known);
      if (known == 0) continue;
      if (snapshot(offset) != expected)
        tb_error(
            $sformatf(
            "register 0x%03x reads 0x%08x, model expects 0x%08x", offset, snapshot(offset), expected
            ));
    end

    // The model leaves ERR_ADDR open for AXI errors, so it is checked against the burst that
    // carried the first error response
    if (snapshot(RegErrCode) == ErrAxiRead || snapshot(RegErrCode) == ErrAxiWrite) begin
      if (!u_memory.error_seen)
        tb_error($sformatf("ERR_CODE %0d without an error response", snapshot(RegErrCode)));
      else if (u_memory.error_is_write != (snapshot(RegErrCode) == ErrAxiWrite))
        tb_error($sformatf(
                 "ERR_CODE %0d after an error response on %s",
                 snapshot(
                     RegErrCode
                 ),
                 u_memory.error_is_write ? "B" : "R"
                 ));
      else if (snapshot(RegErrAddr) != u_memory.error_burst_addr)
        tb_error($sformatf(
                 "ERR_ADDR 0x%08x, the erroring burst starts at 0x%08x",
                 snapshot(
                     RegErrAddr
                 ),
                 u_memory.error_burst_addr
                 ));
    end

    // A read error that the scenario marks as held for the next layer must reach the block
    // before the current layer's own error, which the block takes two cycles after an R beat
    // and one cycle after a B beat. Otherwise the run shows nothing of the held path.
    if (esn_scenario_held_beat() != 0) begin
      if (!u_memory.held_error_seen || !u_memory.error_seen)
        tb_error($sformatf("held next-layer error answered %0d, current layer's error answered %0d",
                           u_memory.held_error_seen, u_memory.error_seen));
      else if (u_memory.held_error_cycle + 2 >= u_memory.error_cycle + (u_memory.error_is_write ? 1 : 2))
        tb_error($sformatf("the held next-layer error (R beat at cycle %0d) is not taken before the current layer's %s error (cycle %0d)",
                           u_memory.held_error_cycle, u_memory.error_is_write ? "B" : "R", u_memory.error_cycle));
      else
        $display("[%0d] next-layer read error of the burst at 0x%08x held %0d cycles before the current layer's error",
                 cycle, u_memory.held_error_burst_addr,
                 u_memory.error_cycle + (u_memory.error_is_write ? 1 : 2) - u_memory.held_error_cycle - 2);
    end

    // Bounds on the counters the model leaves open
    busy_cycles = snapshot_pair(RegCyclesLo);
    adds = snapshot_pair(RegAddsLo);
    if (use_irq && busy_cycles != chain_cycles)
      tb_error($sformatf(
               "CYCLES %0d, expected %0d (one less than the cycles from the START pready cycle to the rise of irq_o)",
               busy_cycles,
               chain_cycles
               ));
    for (int unsigned spu = 0; spu < SpuCount; spu++)
      if (64'(snapshot(RegSpuBusy0 + spu * 4)) > busy_cycles)
        tb_error(
            $sformatf(
            "SPU_BUSY%0d %0d above CYCLES %0d", spu, snapshot(RegSpuBusy0 + spu * 4), busy_cycles));
    if (adds > busy_cycles * PeakAddsPerCycle)
      tb_error($sformatf("ADDS %0d above the peak for %0d cycles", adds, busy_cycles));

    // A chain of valid layers must complete, whatever the model predicts
    if (expect_done && (snapshot(RegErrCode) != 0 || (snapshot(RegIrqStatus) & IrqChainEnd) != IrqDone
                        || snapshot(RegLayersDone) != esn_scenario_layers()))
      tb_error($sformatf("chain of %0d layers ended with IRQ_STATUS 0x%0x ERR_CODE %0d ERR_ADDR 0x%08x LAYERS_DONE %0d, DONE after every layer is required",
                         esn_scenario_layers(), snapshot(RegIrqStatus), snapshot(RegErrCode),
                         snapshot(RegErrAddr), snapshot(RegLayersDone)));

    check_reads(snapshot(RegLayersDone));

    // Memory written by the chain
    mismatches = esn_scenario_check();
    if (mismatches != 0)
      tb_error($sformatf("%0d bytes of memory differ from the model", mismatches));

    $display("[%0d] chain ended after %0d cycles: IRQ_STATUS 0x%0x ERR_CODE %0d ERR_ADDR 0x%08x",
             cycle, chain_cycles, snapshot(RegIrqStatus), snapshot(RegErrCode), snapshot(RegErrAddr
             ));
    $display("[%0d] LAYERS_DONE %0d MALFORMED_ROWS %0d CYCLES %0d EVENTS %0d ADDS %0d", cycle,
             snapshot(RegLayersDone), snapshot(RegMalformedRows), busy_cycles, snapshot_pair(
             RegEventsLo), adds);
  endtask

  // Performance figures of the chain just checked, against the requirements
  task automatic report_performance();
    real busy_cycles = real'(snapshot_pair(RegCyclesLo));
    real adds = real'(snapshot_pair(RegAddsLo));
    real events = real'(snapshot_pair(RegEventsLo));
    real spu_busy = 0.0;
    real adds_per_peak;
    real utilization;
    real events_per_spu_cycle;

    for (int unsigned spu = 0; spu < SpuCount; spu++)
      spu_busy += real'(snapshot(RegSpuBusy0 + spu * 4));
    if (busy_cycles == 0.0) begin
      tb_error("CYCLES is zero, no performance figure");
      return;
    end
    adds_per_peak = adds / (PeakAddsPerCycle * busy_cycles);
    utilization = spu_busy / (SpuCount * busy_cycles);
    events_per_spu_cycle = events / (SpuCount * busy_cycles);

    $display(
        "PERF %s: ADDS/(512*CYCLES) %.3f, SPU utilization %.3f, events per cycle per SPU %.3f, events per busy SPU cycle %.3f (make tb-%s)",
        test_name, adds_per_peak, utilization, events_per_spu_cycle,
        spu_busy == 0.0 ? 0.0 : events / spu_busy, test_name);
    esn_perf_pkg::report(test_name);

    case (perf_kind)
      "adds": begin
        perf_result =
            $sformatf("adds_per_peak=%.3f required=%.2f", adds_per_peak, AddsPerPeakRequired);
        if (adds_per_peak < AddsPerPeakRequired)
          tb_error($sformatf(
                   "%.3f of the 512-add peak is below the required %.2f",
                   adds_per_peak,
                   AddsPerPeakRequired
                   ));
      end
      "spu": begin
        perf_result =
            $sformatf("spu_utilization=%.3f required=%.2f", utilization, SpuUtilizationRequired);
        if (utilization < SpuUtilizationRequired)
          tb_error(
              $sformatf(
              "SPU utilization %.3f is below the required %.2f", utilization, SpuUtilizationRequired
              ));
      end
      default: perf_result = $sformatf("events_per_spu_cycle=%.3f", events_per_spu_cycle);
    endcase
  endtask

  // One chain from START to the final checks. A chain that stopped on an error runs again
  // after the model is rebased, which disarms an injected AXI error.
  task automatic run_chain(input int unsigned index, input logic [31:0] ctrl);
    build_chain(index);
    start_chain(ctrl);
    wait_chain_end(1'b1);
    check_chain_end(1'b1);
    check_irq_line(snapshot(RegIrqStatus));

    if ((snapshot(RegIrqStatus) & IrqError) != 0) begin
      if (esn_scenario_rebase() != 0) tb_error("model rebase failed");
      $display("[%0d] chain %0d again after its error", cycle, index);
      start_chain(ctrl);
      wait_chain_end(1'b1);
      check_chain_end(1'b1);
      check_irq_line(snapshot(RegIrqStatus));
    end
  endtask

  // Register access rules
  task automatic test_registers();
    logic [31:0] value;
    logic [31:0] original;
    logic [31:0] pattern;
    bit slverr;
    int mapped;
    logic [3:0] partial_strobes[5] = '{4'h0, 4'h1, 4'h7, 4'hE, 4'h8};
    int unsigned far_unmapped[3] = '{'h200, 'h800, 'hFFC};
    logic [31:0] after_reset[int unsigned];
    int unsigned read_only[10] = '{
        RegId,
        RegStatus,
        RegErrCode,
        RegErrAddr,
        RegMalformedRows,
        RegLayersDone,
        RegCyclesLo,
        RegEventsLo,
        RegAddsLo,
        RegSpuBusy0
    };

    // Reset values, high words before their low words, and the unmapped holes. The header's
    // reset values are compared with the same reads.
    for (int offset = RegSensorLast; offset >= 0; offset -= 4) begin
      apb_access(1'b0, offset, '0, 4'h0, value, slverr);
      after_reset[offset] = value;
      pattern = esn_reset_reg(offset, mapped);
      if (mapped != 0 && (slverr || value != pattern))
        tb_error($sformatf(
                 "register 0x%03x after reset: 0x%08x pslverr %0d, expected 0x%08x",
                 offset,
                 value,
                 slverr,
                 pattern
                 ));
      if (mapped == 0 && (!slverr || value != '0))
        tb_error($sformatf("read of unmapped 0x%03x: pslverr %0d data 0x%08x", offset, slverr, value
                 ));
    end
    check_header_resets(after_reset, 1'b0);
    reg_expect(RegId | 3, IdValue, '1, "ID with paddr[1:0] set");

    // Read-write registers, reserved bits reading zero
    for (int i = 0; i < 4; i++) begin
      pattern = $urandom;
      reg_write(RegChainBase, pattern);
      reg_expect(RegChainBase, pattern & ~32'hF, '1, "CHAIN_BASE");
      reg_write(RegIrqEnable, pattern);
      reg_expect(RegIrqEnable, pattern & IrqMemBits, '1, "IRQ_ENABLE");
    end
    reg_write(RegIrqEnable, '0);
    reg_write(RegIrqStatus, '1);
    reg_expect(RegIrqStatus, '0, '1, "IRQ_STATUS after writing ones while clear");

    // A partial write changes nothing and answers with pslverr, START included
    reg_write(RegChainBase, 32'h0001_2340);
    foreach (partial_strobes[i]) begin
      apb_access(1'b1, RegChainBase, 32'hFFFF_FFF0, partial_strobes[i], value, slverr);
      if (!slverr)
        tb_error($sformatf("write with pstrb 0x%x answered without pslverr", partial_strobes[i]));
      reg_expect(RegChainBase, 32'h0001_2340, '1, $sformatf(
                 "CHAIN_BASE after a write with pstrb 0x%x", partial_strobes[i]));
      apb_access(1'b1, RegIrqEnable, IrqMemBits, partial_strobes[i], value, slverr);
      reg_expect(RegIrqEnable, '0, '1, $sformatf(
                 "IRQ_ENABLE after a write with pstrb 0x%x", partial_strobes[i]));
    end
    apb_access(1'b1, RegCtrl, CtrlStart, 4'h1, value, slverr);
    if (!slverr) tb_error("START with pstrb 0x1 answered without pslverr");
    reg_expect(RegStatus, '0, '1, "STATUS after START with pstrb 0x1");

    // Read-only registers ignore writes without an error
    foreach (read_only[i]) begin
      reg_read(read_only[i], original);
      reg_write(read_only[i], ~original);
      reg_expect(read_only[i], original, '1, "read-only register after a write");
    end

    // Writes to unmapped addresses, the binner range included
    for (int unsigned offset = 0; offset <= RegSensorLast; offset += 4) begin
      if (reg_mapped(offset)) continue;
      apb_access(1'b1, offset, '1, 4'hF, value, slverr);
      if (!slverr) tb_error($sformatf("write to unmapped 0x%03x without pslverr", offset));
    end
    foreach (far_unmapped[i]) begin
      apb_access(1'b0, far_unmapped[i], '0, 4'h0, value, slverr);
      if (!slverr || value != '0)
        tb_error($sformatf(
                 "read of unmapped 0x%03x: pslverr %0d data 0x%08x", far_unmapped[i], slverr, value
                 ));
      apb_access(1'b1, far_unmapped[i], '1, 4'hF, value, slverr);
      if (!slverr) tb_error($sformatf("write to unmapped 0x%03x without pslverr", far_unmapped[i]));
    end

    // ABORT while idle
    reg_write(RegIrqEnable, IrqChainEnd);
    reg_write(RegCtrl, CtrlAbort);
    repeat (8) @(posedge clk_i);
    reg_expect(RegIrqStatus, '0, '1, "IRQ_STATUS after ABORT while idle");
    reg_expect(RegStatus, '0, '1, "STATUS after ABORT while idle");
    if (irq_o) tb_error("irq_o after ABORT while idle");

    test_reset_apb_phases();
    if (apb_off_timing != 0)
      tb_error($sformatf(
               "%0d of %0d APB transfers did not take exactly one wait state",
               apb_off_timing,
               apb_transfers
               ));
  endtask

  // An APB transfer against the end of reset. Setup in the first cycle after reset, or setup
  // in the last cycle of reset with the access phase in the first, takes the usual wait state.
  // An access phase that begins earlier is held and completes in the second cycle after reset.
  task automatic test_reset_apb_phases();
    logic [31:0] value;
    bit slverr;
    int mapped;
    string phases[3] = '{
        "setup in the first cycle",
        "setup in the last cycle of reset",
        "access phase before the first cycle"
    };
    int unsigned expected_waits[3] = '{1, 1, 2};

    for (int variant = 0; variant < 3; variant++) begin
      reg_write(RegChainBase, 32'h0000_5670);
      apply_reset(1'b0);
      if (variant < 2) repeat (2 - variant) @(posedge clk_i);
      apb_access(1'b0, RegId, '0, 4'h0, value, slverr);
      if (value != IdValue || slverr || apb_last_waits != expected_waits[variant])
        tb_error($sformatf(
                 "ID read with %s: 0x%08x pslverr %0d after %0d wait states, expected %0d",
                 phases[variant],
                 value,
                 slverr,
                 apb_last_waits,
                 expected_waits[variant]
                 ));
      if (variant == 2 && apb_last_waits == 2) apb_off_timing--;
      reg_expect(RegChainBase, esn_reset_reg(RegChainBase, mapped), '1, "CHAIN_BASE after reset");
    end
  endtask

  // START while busy and CHAIN_BASE written while busy leave the chain alone
  task automatic test_busy_controls();
    logic [31:0] status;

    build_chain(0);
    start_chain(CtrlStart | CtrlAbort);
    wait_for_traffic("busy writes");
    reg_write(RegChainBase, chain_base ^ 32'h0010_0000);
    reg_expect(RegChainBase, chain_base ^ 32'h0010_0000, '1, "CHAIN_BASE written while busy");
    reg_write(RegCtrl, CtrlStart);
    reg_read(RegStatus, status);
    if ((status & StatusBusy) == 0 && !irq_o) tb_error("STATUS.BUSY low while the chain runs");
    wait_chain_end(1'b1);
    reg_write(RegChainBase, chain_base);
    check_chain_end(1'b1);
    check_irq_line(snapshot(RegIrqStatus));

    // ABORT while idle
    reg_write(RegCtrl, CtrlAbort);
    repeat (8) @(posedge clk_i);
    reg_expect(RegStatus, '0, StatusBusy | StatusFlushing, "STATUS after ABORT while idle");
    reg_expect(RegIrqStatus, '0, IrqMemBits, "IRQ_STATUS after ABORT while idle");
    reg_expect(RegErrCode, '0, '1, "ERR_CODE after ABORT while idle");

    // The same chain again, with counters from zero
    start_chain(CtrlStart);
    wait_chain_end(1'b1);
    check_chain_end(1'b1);
    check_irq_line(snapshot(RegIrqStatus));
  endtask

  // START right after DONE, with the interrupt still pending
  task automatic test_repeat(input int unsigned index);
    build_chain(index);
    start_chain(CtrlStart);
    wait_chain_end(1'b1);
    check_chain_end(1'b1);

    reg_write(RegCtrl, CtrlStart | CtrlAbort);
    start_cycle = cycle;
    esn_reads_begin(chain_base);
    reg_expect(RegLayersDone, '0, '1, "LAYERS_DONE right after START");
    wait_chain_end(1'b0);
    check_chain_end(1'b0);
    check_irq_line(snapshot(RegIrqStatus));
  endtask

  // Outcome of a chain that an ABORT was aimed at
  typedef struct packed {
    logic [31:0] irq_status;
    logic [31:0] code;
    logic [31:0] address;
    logic [31:0] layers;
  } stop_outcome_t;

  // Once the chain has ended: no burst open, STATUS idle, then the outcome registers
  task automatic read_stop_outcome(input string what, output stop_outcome_t outcome);
    if (!u_memory.idle()) tb_error($sformatf("AXI bursts still in flight after %s", what));
    reg_expect(RegStatus, '0, StatusBusy | StatusFlushing, $sformatf("STATUS after %s", what));
    reg_read(RegIrqStatus, outcome.irq_status);
    reg_read(RegErrCode, outcome.code);
    reg_read(RegErrAddr, outcome.address);
    reg_read(RegLayersDone, outcome.layers);
  endtask

  // ABORTED alone with ERR_ADDR zero, and memory outside the stopped layer as the model has it
  function automatic void check_aborted(input stop_outcome_t outcome, input string what);
    int mismatches;
    if (outcome.code != ErrAborted || (outcome.irq_status & IrqChainEnd) != IrqAborted || outcome.address != 0)
      tb_error($sformatf("%s: code %0d IRQ_STATUS 0x%0x ERR_ADDR 0x%08x, expected ABORTED alone with ERR_ADDR zero",
                         what, outcome.code, outcome.irq_status, outcome.address));
    mismatches = esn_scenario_check_partial(outcome.layers);
    if (mismatches != 0)
      tb_error($sformatf("%s: %0d bytes differ from the model outside the aborted layer %0d", what, mismatches,
                         outcome.layers));
  endfunction

  // ABORT in mid-chain, then the same chain again
  task automatic test_abort();
    logic [31:0] expected_layers;
    stop_outcome_t outcome;
    int known;

    build_chain(0);
    start_chain(CtrlStart);
    wait_for_traffic("abort");
    reg_write(RegCtrl, abort_both ? (CtrlStart | CtrlAbort) : CtrlAbort);
    wait_chain_end(1'b1);
    if (flushing_seen)
      $display("[%0d] idle %0d cycles after START, FLUSHING seen", cycle, end_cycle - start_cycle);
    else $display("[%0d] idle %0d cycles after START", cycle, end_cycle - start_cycle);

    read_stop_outcome("the abort", outcome);
    check_aborted(outcome, "after the abort");
    expected_layers = esn_expect_reg(RegLayersDone, known);
    if (known != 0 && outcome.layers >= expected_layers)
      tb_error($sformatf(
               "LAYERS_DONE %0d after an abort of a %0d-layer chain", outcome.layers, expected_layers));
    check_reads(outcome.layers);
    reg_write(RegIrqStatus, IrqMemBits);

    start_chain(CtrlStart);
    wait_chain_end(1'b1);
    check_chain_end(1'b1);
    check_irq_line(snapshot(RegIrqStatus));
  endtask

  // Reset in mid-traffic, each followed by an access in the first cycle out of reset
  task automatic test_reset();
    logic [31:0] reset_base;

    // APB read in the first cycle
    build_chain(0);
    start_chain(CtrlStart);
    wait_for_traffic("reset");
    apply_reset(1'b1);
    wait_reset_exit();
    reg_expect(RegStatus, '0, '1, "STATUS in the first cycle after reset");
    if (apb_last_waits != 1)
      tb_error($sformatf("first APB read after reset took %0d wait states", apb_last_waits));
    if (!u_memory.idle()) tb_error("AXI memory not idle after reset");
    reg_expect(RegIrqStatus, '0, '1, "IRQ_STATUS after reset");
    reg_read(RegChainBase, reset_base);

    start_chain(CtrlStart);
    wait_chain_end(1'b1);
    check_chain_end(1'b1);
    check_irq_line(snapshot(RegIrqStatus));

    // START in the first cycle runs from the reset value of CHAIN_BASE, where the scenario
    // must place its chain (@base)
    if (reset_base != chain_base)
      tb_error($sformatf(
               "CHAIN_BASE resets to 0x%08x but the chain is at 0x%08x", reset_base, chain_base));
    start_chain(CtrlStart);
    wait_for_traffic("reset");
    apply_reset(1'b1);
    wait_reset_exit();
    reg_write(RegCtrl, CtrlStart);
    start_cycle = cycle;
    esn_reads_begin(chain_base);
    wait_chain_end(1'b0);
    check_chain_end(1'b0);
    check_irq_line(snapshot(RegIrqStatus));
  endtask

  // Resets spread evenly over one full run of the chain, so that they fall into descriptor
  // and window reads, accumulation and commit, and output writes. The chain must sit at the
  // reset value of CHAIN_BASE (@base=0), because every other restart is a START in the first
  // cycle out of reset.
  task automatic test_reset_points();
    longint unsigned full_cycles;
    logic [31:0] reset_base;

    build_chain(0);
    start_chain(CtrlStart);
    wait_chain_end(1'b1);
    check_chain_end(1'b1);
    check_irq_line(snapshot(RegIrqStatus));
    full_cycles = end_cycle - start_cycle;

    for (int unsigned point = 1; point <= reset_count; point++) begin
      if (point == 1 || point % 2 == 0) start_chain(CtrlStart);
      else begin
        reg_write(RegCtrl, CtrlStart);
        start_cycle = cycle;
        esn_reads_begin(chain_base);
      end
      after_reads  = 0;
      after_writes = 0;
      after_cycles = full_cycles * point / (reset_count + 1);
      wait_for_traffic($sformatf("reset %0d of %0d", point, reset_count));
      apply_reset(1'b1);
      wait_reset_exit();

      if (point % 2 == 0) begin
        reg_write(RegCtrl, CtrlStart);
        start_cycle = cycle;
        esn_reads_begin(chain_base);
      end else begin
        reg_expect(RegStatus, '0, '1, "STATUS in the first cycle after reset");
        if (apb_last_waits != 1)
          tb_error($sformatf("first APB read after reset took %0d wait states", apb_last_waits));
        reg_read(RegChainBase, reset_base);
        if (reset_base != chain_base)
          tb_error($sformatf(
                   "CHAIN_BASE resets to 0x%08x but the chain is at 0x%08x", reset_base, chain_base
                   ));
        reg_write(RegCtrl, CtrlStart);
        start_cycle = cycle;
        esn_reads_begin(chain_base);
      end
      if (!u_memory.idle()) tb_error("AXI memory not idle after reset");
      wait_chain_end(1'b0);
      check_chain_end(1'b0);
      check_irq_line(snapshot(RegIrqStatus));
    end
  endtask

  // Register header: reset values and field positions, then the CTRL and STATUS bits of the
  // header on a running chain, which is aborted and run again
  task automatic test_header();
    logic [31:0] value;
    int unsigned layers;

    check_register_header(1'b0);
    build_chain(0);
    reg_write(RegChainBase, chain_base);
    reg_write(RegIrqEnable, IrqChainEnd);
    u_memory.clear_errors();
    reg_write(header_offset("CTRL"), esn_header_value(HeaderCtrlStart));
    start_cycle = cycle;
    esn_reads_begin(chain_base);
    reg_read(header_offset("STATUS"), value);
    if ((value & esn_header_value(HeaderStatusBusy)) == 0)
      tb_error($sformatf("STATUS 0x%08x after START, the header's BUSY bit is clear", value));
    reg_write(header_offset("CTRL"), esn_header_value(HeaderCtrlAbort));
    wait_chain_end(1'b1);
    reg_expect(header_offset("STATUS"), '0,
               esn_header_value(HeaderStatusBusy) | esn_header_value(HeaderStatusFlushing),
               "STATUS after ABORT");
    reg_expect(header_offset("IRQ_STATUS"), esn_header_value(HeaderIrqAborted), '1, "IRQ_STATUS after ABORT");
    reg_expect(header_offset("ERR_CODE"), esn_header_value(HeaderErrAborted), '1, "ERR_CODE after ABORT");
    reg_read(header_offset("LAYERS_DONE"), value);
    layers = value;
    if (esn_scenario_check_partial(layers) != 0)
      tb_error($sformatf("memory differs from the model outside the aborted layer %0d", layers));
    check_reads(layers);
    reg_write(header_offset("IRQ_STATUS"), '1);

    start_chain(CtrlStart);
    wait_chain_end(1'b1);
    check_chain_end(1'b1);
    reg_expect(header_offset("IRQ_STATUS"), esn_header_value(HeaderIrqDone), '1, "IRQ_STATUS after the chain");
    reg_expect(header_offset("ERR_CODE"), esn_header_value(HeaderErrNone), '1, "ERR_CODE after the chain");
  endtask

  // One ABORT or reset, aimed at the cycle `offset` cycles after the START pready cycle, or
  // after the pready cycle of an ABORT that comes `first_abort` cycles after START. The chain
  // ends, undisturbed, `length` cycles after START. Within AimSlack cycles of that end either
  // outcome is taken, because the block may finish in the cycle of the request and a run can
  // differ from the measured one by a cycle or two.
  task automatic aimed_trial(input bit use_reset, input longint unsigned offset, input longint first_abort,
                             input longint unsigned length, input logic [31:0] clean_code);
    stop_outcome_t outcome;
    longint unsigned request_cycle;
    bit late;
    bit early;

    start_chain(CtrlStart);
    if (first_abort >= 0) begin
      repeat (first_abort) @(posedge clk_i);
      reg_write(RegCtrl, CtrlAbort);
    end
    repeat (offset) @(posedge clk_i);

    if (use_reset) begin
      request_cycle = cycle - start_cycle;
      $display("[%0d] reset %0d cycles after START%s", cycle, request_cycle,
               first_abort >= 0 ? " in the flush of an ABORT" : "");
      apply_reset(1'b1);
      wait_reset_exit();
      if (!u_memory.idle()) tb_error("AXI memory not idle after reset");
      reg_expect(RegStatus, '0, '1, $sformatf("STATUS after a reset %0d cycles after START", request_cycle));
      reg_expect(RegIrqStatus, '0, '1, "IRQ_STATUS after reset");
      reg_expect(RegErrCode, '0, '1, "ERR_CODE after reset");
      reg_expect(RegLayersDone, '0, '1, "LAYERS_DONE after reset");
      if (irq_o) tb_error("irq_o after reset");
      return;
    end

    // The ABORT's pready cycle is two cycles after its setup cycle
    reg_write(RegCtrl, CtrlAbort);
    request_cycle = cycle - start_cycle;
    wait_chain_end(1'b1);
    read_stop_outcome("the aimed ABORT", outcome);
    early = request_cycle + AimSlack < length;
    late = request_cycle > length + AimSlack;
    if (first_abort >= 0) early = 1'b1;
    $display("[%0d] ABORT %0d cycles after START%s: code %0d, IRQ_STATUS 0x%0x, LAYERS_DONE %0d", cycle,
             request_cycle, first_abort >= 0 ? " in the flush of another" : "", outcome.code, outcome.irq_status,
             outcome.layers);
    if (outcome.code == ErrAborted) begin
      if (late)
        tb_error($sformatf("ABORT %0d cycles after START, after the chain ended at %0d, reported ABORTED",
                           request_cycle, length));
      check_aborted(outcome, $sformatf("ABORT %0d cycles after START", request_cycle));
    end else begin
      if (early && !(clean_code >= 1 && clean_code <= 3))
        tb_error($sformatf("ABORT %0d cycles after START, before the chain ends at %0d, reported code %0d",
                           request_cycle, length, outcome.code));
      if (outcome.code != clean_code)
        tb_error($sformatf("ABORT %0d cycles after START: code %0d, the chain alone ends with %0d",
                           request_cycle, outcome.code, clean_code));
      else if (outcome.code == 0 && esn_scenario_check() != 0)
        tb_error("memory differs from the model after the chain ended before the ABORT");
      if ((outcome.irq_status & IrqChainEnd) != (outcome.code == 0 ? IrqDone : IrqError))
        tb_error($sformatf("code %0d with IRQ_STATUS 0x%0x", outcome.code, outcome.irq_status));
    end
    check_reads(outcome.layers);
    reg_write(RegIrqStatus, IrqMemBits);
  endtask

  // ABORT (or reset) aimed at every cycle from START to past the end of each chain that
  // stops on its descriptor, and at every cycle of the start and of the end of each chain
  // that runs, so that one lands in each sequencer state. The flush of an ABORT is aimed at
  // the same way. Each chain runs whole and is checked before and after.
  task automatic test_aimed(input bit use_reset);
    longint unsigned length;
    longint unsigned flush_length;
    longint unsigned first_abort;
    logic [31:0] clean_code;
    longint unsigned trials = 0;

    for (int unsigned index = 0; index < chain_specs.size(); index++) begin
      // The second run gives the length, because the first may wait for the psum sweep
      build_chain(index);
      for (int run = 0; run < 2; run++) begin
        start_chain(CtrlStart);
        wait_chain_end(1'b1);
        check_chain_end(1'b1);
        reg_write(RegIrqStatus, IrqMemBits);
      end
      length = end_cycle - start_cycle;
      clean_code = snapshot(RegErrCode);
      $display("[%0d] chain %0d alone: %0d cycles, code %0d", cycle, index, length, clean_code);

      // Later layers of an aborted run keep what the whole runs wrote, so the model starts from
      // the memory as it is now
      if (esn_scenario_rebase() != 0) tb_error("model rebase after the whole runs failed");

      for (longint unsigned offset = 0; offset <= length + AimSlack; offset++) begin
        if (offset == aim_early && length > aim_early + aim_late) offset = length - aim_late;
        aimed_trial(use_reset, offset, -1, length, clean_code);
        trials++;
      end

      // The flush of an ABORT in mid-chain, and the cycles after it
      if (clean_code == 0) begin
        first_abort = length / 2;
        start_chain(CtrlStart);
        repeat (first_abort) @(posedge clk_i);
        reg_write(RegCtrl, CtrlAbort);
        first_abort = cycle - start_cycle;
        wait_chain_end(1'b1);
        flush_length = end_cycle - start_cycle - first_abort;
        reg_expect(RegErrCode, ErrAborted, '1, "ERR_CODE after the ABORT in mid-chain");
        reg_write(RegIrqStatus, IrqMemBits);
        $display("[%0d] chain %0d: flush of an ABORT %0d cycles after START takes %0d cycles", cycle, index,
                 first_abort, flush_length);
        for (longint unsigned offset = 0; offset <= flush_length + 2; offset++) begin
          aimed_trial(use_reset, offset, longint'(length / 2), length, clean_code);
          trials++;
        end
      end

      start_chain(CtrlStart);
      wait_chain_end(1'b1);
      check_chain_end(1'b1);
      check_irq_line(snapshot(RegIrqStatus));
    end
    $display("[%0d] %0d aimed %s", cycle, trials, use_reset ? "resets" : "aborts");
  endtask

  // ABORT while the memory holds the descriptor read's AR, at each cycle from START to past the
  // end of the hold, then the chain whole. The chain cannot end within the hold, so every ABORT
  // must stop it before any layer is done.
  task automatic test_abort_held_descriptor();
    stop_outcome_t outcome;
    longint unsigned request_cycle;

    build_chain(0);
    for (int unsigned offset = 0; offset <= read_hold + 4; offset++) begin
      start_chain(CtrlStart, read_hold);
      repeat (offset) @(posedge clk_i);
      reg_write(RegCtrl, CtrlAbort);
      request_cycle = cycle - start_cycle;
      wait_chain_end(1'b1);
      read_stop_outcome("the ABORT", outcome);
      $display("[%0d] ABORT %0d cycles after START with AR held %0d cycles: code %0d, IRQ_STATUS 0x%0x, %0d read bursts",
               cycle, request_cycle, read_hold, outcome.code, outcome.irq_status, u_memory.read_bursts);
      check_aborted(outcome, "ABORT during the held descriptor read");
      if (outcome.layers != 0)
        tb_error($sformatf("ABORT during the held descriptor read: LAYERS_DONE %0d", outcome.layers));
      check_reads(outcome.layers);
      reg_write(RegIrqStatus, IrqMemBits);
    end

    start_chain(CtrlStart, read_hold);
    wait_chain_end(1'b1);
    check_chain_end(1'b1);
    check_irq_line(snapshot(RegIrqStatus));
  endtask

  // Layer whose data a burst carries: the writer of an output, membrane or count area, the
  // reader of any other. The output of layer L is the input of layer L + 1.
  function automatic int burst_layer(input logic [31:0] addr, input bit is_write);
    int kind;
    int layer;
    if (esn_area_at(addr, kind, layer) == 0) return -1;
    if (is_write) return kind >= area_kind("output") && kind <= area_kind("output") + 2 ? layer : -1;
    if (kind == area_kind("output")) return layer + 1;
    return kind < area_kind("output") ? layer : -1;
  endfunction

  // One error response aimed at `offset` cycles after START. Responses of its channel that fall
  // due from `hold` cycles after START on wait for that cycle, and the first one presented then or
  // later carries the error. A chain that gets it must stop with AXI_WRITE (or AXI_READ) at that
  // burst, with every layer before the burst's own layer done and that one not done, whether the
  // response comes before, in or after the cycle in which the layer before would complete. A
  // chain that gets none must run to DONE as the model has it.
  task automatic error_end_trial(input bit is_write, input longint unsigned offset, input longint unsigned hold,
                                 input logic [31:0] last_addr[$], inout int unsigned last_hits,
                                 inout int unsigned held_hits, inout int unsigned clean_runs);
    stop_outcome_t outcome;
    logic [31:0] busy_cycles;
    logic [31:0] expected_code;
    logic [1:0] resp;
    int kind;
    int area_layer;
    int layer;
    int mismatches;
    string what;

    resp = offset[0] ? 2'b11 : 2'b10;
    start_chain(CtrlStart);
    u_memory.aim_error(is_write, offset, hold, resp);
    wait_chain_end(1'b1);
    u_memory.disarm_error();
    what = $sformatf("%s error aimed %0d cycles after START", is_write ? "B" : "R", offset);

    if (!u_memory.error_seen) begin
      $display("[%0d] %s: no response then or later", cycle, what);
      check_chain_end(1'b1);
      if (snapshot(RegErrCode) != 0 || (snapshot(RegIrqStatus) & IrqChainEnd) != IrqDone)
        tb_error($sformatf("%s: no error response given, yet ERR_CODE %0d IRQ_STATUS 0x%0x", what,
                           snapshot(RegErrCode), snapshot(RegIrqStatus)));
      clean_runs++;
      reg_write(RegIrqStatus, IrqMemBits);
      return;
    end

    read_stop_outcome(what, outcome);
    reg_read(RegCyclesLo, busy_cycles);
    layer = burst_layer(u_memory.error_burst_addr, u_memory.error_is_write);
    expected_code = u_memory.error_is_write ? ErrAxiWrite : ErrAxiRead;
    $display("[%0d] %s: %s on the burst at 0x%08x of layer %0d in cycle %0d, code %0d, IRQ_STATUS 0x%0x, LAYERS_DONE %0d",
             cycle, what, resp == 2'b11 ? "DECERR" : "SLVERR", u_memory.error_burst_addr, layer,
             u_memory.error_cycle - (u_memory.aimed_cycle - offset), outcome.code, outcome.irq_status,
             outcome.layers);
    if (u_memory.error_is_write != is_write)
      tb_error($sformatf("%s: the error response went to %s", what, u_memory.error_is_write ? "B" : "R"));
    if (layer < 0)
      tb_error($sformatf("%s: the burst at 0x%08x belongs to no layer", what, u_memory.error_burst_addr));
    if (outcome.code != expected_code || outcome.address != u_memory.error_burst_addr
        || (outcome.irq_status & IrqChainEnd) != IrqError || outcome.layers != 32'(layer))
      tb_error($sformatf("%s: code %0d ERR_ADDR 0x%08x IRQ_STATUS 0x%0x LAYERS_DONE %0d, expected code %0d ERR_ADDR 0x%08x, ERROR alone and LAYERS_DONE %0d",
                         what, outcome.code, outcome.address, outcome.irq_status, outcome.layers,
                         expected_code, u_memory.error_burst_addr, layer));
    if (64'(busy_cycles) != end_cycle - start_cycle)
      tb_error($sformatf("%s: CYCLES %0d, expected %0d", what, busy_cycles, end_cycle - start_cycle));
    mismatches = esn_scenario_check_partial(outcome.layers);
    if (mismatches != 0)
      tb_error($sformatf("%s: %0d bytes differ from the model outside the stopped layer %0d", what,
                         mismatches, outcome.layers));
    check_reads(outcome.layers);

    if (is_write && layer >= 0 && layer < last_addr.size() && u_memory.error_burst_addr == last_addr[layer])
      last_hits++;
    if (!is_write && layer > 0 && esn_area_at(u_memory.error_burst_addr, kind, area_layer) != 0
        && (kind == area_kind("desc") || kind == area_kind("rowptr")))
      held_hits++;
    reg_write(RegIrqStatus, IrqMemBits);
  endtask

  // B and R error responses aimed at every cycle of a window around the last write response of
  // each layer of each chain. Each chain runs whole first, twice, and the second run gives the
  // cycles of its responses. A B error goes to the first B response at or after its cycle. The R
  // window of a layer starts early enough to take the last beat of the next layer's descriptor
  // or row pointer reads made before that response, and R beats falling due in the window wait
  // for the aimed cycle, so that such an error is moved up to and past the layer's end. A window
  // in which the whole run has no R beat is not swept. Each chain must have an error land on a
  // layer's last write response, and on a next-layer read where its R window holds one. The
  // chain then runs whole once more.
  task automatic test_error_end();
    longint unsigned last_cycle[$];
    logic [31:0] last_addr[$];
    longint held_cycle[$];
    longint unsigned base;
    longint unsigned first;
    longint unsigned hold;
    int kind;
    int area_layer;
    int layer;
    int unsigned window_reads;
    int unsigned held_windows;
    int unsigned last_hits;
    int unsigned held_hits;
    int unsigned clean_runs;
    int unsigned trials = 0;

    for (int unsigned index = 0; index < chain_specs.size(); index++) begin
      build_chain(index);
      for (int run = 0; run < 2; run++) begin
        u_memory.clear_traffic_log();
        u_memory.log_traffic = run == 1;
        start_chain(CtrlStart);
        base = u_memory.cycle;
        wait_chain_end(1'b1);
        u_memory.log_traffic = 1'b0;
        check_chain_end(1'b1);
        reg_write(RegIrqStatus, IrqMemBits);
      end
      if (snapshot(RegErrCode) != 0) begin
        tb_error($sformatf("chain %0d ends with code %0d, the sweep needs one that completes", index,
                           snapshot(RegErrCode)));
        continue;
      end

      // Last write response of each layer
      last_cycle.delete();
      last_addr.delete();
      foreach (u_memory.response_log_addr[entry]) begin
        layer = burst_layer(u_memory.response_log_addr[entry], 1'b1);
        if (layer < 0) begin
          tb_error($sformatf("write burst at 0x%08x belongs to no layer", u_memory.response_log_addr[entry]));
          continue;
        end
        while (last_cycle.size() <= layer) begin
          last_cycle.push_back(0);
          last_addr.push_back('0);
        end
        last_cycle[layer] = u_memory.response_log_cycle[entry] - base;
        last_addr[layer] = u_memory.response_log_addr[entry];
      end
      if (last_cycle.size() != snapshot(RegLayersDone))
        tb_error($sformatf("chain %0d: write responses of %0d layers, LAYERS_DONE %0d", index,
                           last_cycle.size(), snapshot(RegLayersDone)));

      // Last R beat of the next layer's descriptor and tables before each of those responses
      held_cycle.delete();
      foreach (last_cycle[l]) begin
        held_cycle.push_back(-1);
        foreach (u_memory.read_log_addr[entry])
          if (u_memory.read_log_cycle[entry] - base < last_cycle[l]
              && esn_area_at(u_memory.read_log_addr[entry], kind, area_layer) != 0 && area_layer == l + 1
              && (kind == area_kind("desc") || kind == area_kind("rowptr")))
            held_cycle[l] = longint'(u_memory.read_log_cycle[entry] - base);
        $display("[%0d] chain %0d: last write response of layer %0d %0d cycles after START, burst 0x%08x, last next-layer descriptor or table beat before it %0d",
                 cycle, index, l, last_cycle[l], last_addr[l], held_cycle[l]);
      end

      // Later layers of a stopped run keep what the whole runs wrote
      if (esn_scenario_rebase() != 0) tb_error("model rebase after the whole runs failed");

      last_hits = 0;
      held_hits = 0;
      held_windows = 0;
      clean_runs = 0;
      foreach (last_cycle[l]) begin
        first = last_cycle[l] > err_before ? last_cycle[l] - err_before : 0;
        for (longint unsigned offset = first; offset <= last_cycle[l] + err_after; offset++) begin
          error_end_trial(1'b1, offset, offset, last_addr, last_hits, held_hits, clean_runs);
          trials++;
        end

        // The handshake was recorded one cycle after the beat was presented
        if (held_cycle[l] >= 2 && longint'(first) > held_cycle[l] - 2) begin
          first = 64'(held_cycle[l] - 2);
          held_windows++;
        end
        window_reads = 0;
        foreach (u_memory.read_log_cycle[entry])
          if (u_memory.read_log_cycle[entry] - base > first
              && u_memory.read_log_cycle[entry] - base <= last_cycle[l] + err_after + 1)
            window_reads++;
        if (window_reads == 0) begin
          $display("[%0d] chain %0d: no R beat from %0d to %0d cycles after START, R errors not swept there",
                   cycle, index, first, last_cycle[l] + err_after);
          continue;
        end
        hold = first;
        for (longint unsigned offset = first; offset <= last_cycle[l] + err_after; offset++) begin
          error_end_trial(1'b0, offset, hold, last_addr, last_hits, held_hits, clean_runs);
          trials++;
        end
      end
      $display("[%0d] chain %0d: %0d errors on a layer's last write response, %0d on a next-layer descriptor or table read, %0d runs with no response left to aim at",
               cycle, index, last_hits, held_hits, clean_runs);
      if (last_hits == 0)
        tb_error($sformatf("chain %0d: no aimed error landed on a layer's last write response", index));
      if (held_windows != 0 && held_hits == 0)
        tb_error($sformatf("chain %0d: no aimed error landed on a next-layer descriptor or table read", index));

      start_chain(CtrlStart);
      wait_chain_end(1'b1);
      check_chain_end(1'b1);
      check_irq_line(snapshot(RegIrqStatus));
    end
    $display("[%0d] %0d aimed error responses", cycle, trials);
  endtask

  // +abort_at=KIND:LAYER aborts after_cycles after the first read of that area of that layer,
  // KIND being desc, rowptr, mask, weight or output. The first read of layer L's output is
  // layer L + 1's directory prefetch.
  function automatic void parse_abort_area(string text);
    int colon = -1;
    int kind;
    for (int i = 0; i < text.len(); i++) if (text[i] == ":") colon = i;
    if (colon > 0) abort_area_layer = text.substr(colon + 1, text.len() - 1).atoi();
    kind = area_kind(text.substr(0, colon > 0 ? colon - 1 : text.len() - 1));
    if (kind != area_kind("input")) abort_area_kind = kind;
    if (abort_area_kind < 0) tb_error($sformatf("bad +abort_at=%s", text));
  endfunction

  // Area kinds as the scenario numbers them
  function automatic int area_kind(string name);
    string kinds[6] = '{"desc", "input", "weight", "mask", "rowptr", "output"};
    foreach (kinds[i]) if (name == kinds[i]) return i;
    return -1;
  endfunction

  // +read_stall=KIND:LAYER:CYCLES[:HOLD] stalls R for CYCLES cycles, and holds arready low for
  // HOLD cycles, from the first AR of that area of that layer, once per START
  function automatic void parse_read_stall(string text);
    int colons[$];
    for (int i = 0; i < text.len(); i++) if (text[i] == ":") colons.push_back(i);
    colons.push_back(text.len());
    if (colons.size() == 3 || colons.size() == 4) begin
      read_stall_kind = area_kind(text.substr(0, colons[0] - 1));
      read_stall_layer = text.substr(colons[0] + 1, colons[1] - 1).atoi();
      read_stall_cycles = text.substr(colons[1] + 1, colons[2] - 1).atoi();
      if (colons.size() == 4) read_stall_hold = text.substr(colons[2] + 1, colons[3] - 1).atoi();
    end
    if (read_stall_kind < 0 || read_stall_cycles == 0) tb_error($sformatf("bad +read_stall=%s", text));
  endfunction

  // +read_once=KIND requires exactly one read of each structure of that kind in a use
  function automatic void parse_read_once(string text);
    int kind = area_kind(text);
    if (kind < 0 || kind == area_kind("input") || kind == area_kind("output"))
      tb_error($sformatf("bad +read_once=%s", text));
    else esn_reads_once(32'h1 << kind);
  endfunction

  // Splits the '|' separated chains of +spec
  function automatic void split_chains(string text);
    int first = 0;
    for (int i = 0; i <= text.len(); i++) begin
      if (i == text.len() || text[i] == "|") begin
        if (i > first) chain_specs.push_back(text.substr(first, i - 1));
        first = i + 1;
      end
    end
    if (chain_specs.size() == 0) chain_specs.push_back("");
  endfunction

  initial begin
    string text;
    apb_psel = 1'b0;
    apb_penable = 1'b0;
    apb_pwrite = 1'b0;
    apb_paddr = '0;
    apb_pwdata = '0;
    apb_pstrb = '0;
    apb_transfers = 0;
    apb_off_timing = 0;
    apb_last_waits = 0;
    perf_result = "";

    // Plusargs
    if (!$value$plusargs("test=%s", test_kind)) test_kind = "chain";
    if (!$value$plusargs("name=%s", test_name)) test_name = test_kind;
    if (!$value$plusargs("spec=%s", spec_list)) spec_list = "";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("timeout=%d", timeout_cycles)) timeout_cycles = 2_000_000;
    if (!$value$plusargs("perf=%s", perf_kind)) perf_kind = "";
    if (!$value$plusargs("after_cycles=%d", after_cycles)) after_cycles = 0;
    if (!$value$plusargs("after_reads=%d", after_reads)) after_reads = 0;
    if (!$value$plusargs("after_writes=%d", after_writes)) after_writes = 0;
    if (!$value$plusargs("abort_both=%d", abort_both)) abort_both = 1'b0;
    if (!$value$plusargs("abort_at=%s", abort_at)) abort_at = "";
    abort_area_kind = -1;
    abort_area_layer = 0;
    if (abort_at != "") parse_abort_area(abort_at);
    if (!$value$plusargs("thin=%d", thin_rows)) thin_rows = 0;
    if (!$value$plusargs("resets=%d", reset_count)) reset_count = 4;
    if (!$value$plusargs("aim_early=%d", aim_early)) aim_early = 48;
    if (!$value$plusargs("aim_late=%d", aim_late)) aim_late = 24;
    if (!$value$plusargs("read_hold=%d", read_hold)) read_hold = 12;
    if (!$value$plusargs("saturate=%d", need_saturation)) need_saturation = 1'b0;
    read_stall_kind = -1;
    read_stall_layer = 0;
    read_stall_cycles = 0;
    read_stall_hold = 0;
    read_stall_armed = 1'b0;
    if ($value$plusargs("read_stall=%s", text)) parse_read_stall(text);
    if ($value$plusargs("read_once=%s", text)) parse_read_once(text);
    if (!$value$plusargs("expect_done=%d", expect_done)) expect_done = 1'b0;
    if (!$value$plusargs("err_before=%d", err_before)) err_before = 24;
    if (!$value$plusargs("err_after=%d", err_after)) err_after = 16;
    if (after_cycles == 0 && after_reads == 0 && after_writes == 0 && abort_at == "") after_reads = 24;
    split_chains(spec_list);

    // Power-on reset, falling after time zero so that it makes an edge. The memory reads its
    // settings at time zero, so they are printed after it.
    #1ps rst_ni = 1'b0;
    $display("test %s (%s), seed %0d, read latency %0d, write latency %0d, backpressure %0d%%",
             test_name, test_kind, seed, u_memory.read_latency, u_memory.write_latency,
             u_memory.backpressure);
    repeat (ResetCycles) @(posedge clk_i);
    @(negedge clk_i);
    rst_ni = 1'b1;
    wait_reset_exit();

    // First chain, disturbed as the test asks
    case (test_kind)
      "chain": run_chain(0, CtrlStart);
      "regs": test_registers();
      "busy": test_busy_controls();
      "repeat": test_repeat(0);
      "abort": test_abort();
      "reset": test_reset();
      "reset_points": test_reset_points();
      "header": test_header();
      "abort_states": test_aimed(1'b0);
      "reset_states": test_aimed(1'b1);
      "abort_held": test_abort_held_descriptor();
      "error_end": test_error_end();
      default: begin
        tb_error($sformatf("unknown test kind %s", test_kind));
        finish_test();
      end
    endcase
    if (perf_kind != "") report_performance();

    // Remaining chains back to back
    if (test_kind != "regs" && test_kind != "abort_states" && test_kind != "reset_states" && test_kind != "abort_held"
        && test_kind != "error_end") begin
      for (int index = 1; index < chain_specs.size(); index++) begin
        if (test_kind == "repeat") test_repeat(32'(index));
        else run_chain(32'(index), CtrlStart);
      end
    end

    if (need_saturation) check_saturations();
    finish_test();
  end

endmodule
