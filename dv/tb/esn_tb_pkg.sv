// Register map, DPI-C imports and error accounting of the esn_mem testbench
package esn_tb_pkg;

  // Memory image and reference model (C side)
  import "DPI-C" function void esn_mem_read_beat(
    input int unsigned addr,
    output bit [127:0] data
  );
  import "DPI-C" function void esn_mem_write_beat(
    input int unsigned addr,
    input bit [127:0] data,
    input int unsigned strb
  );
  import "DPI-C" function int unsigned esn_mem_resp(
    input int unsigned addr,
    input int is_write
  );
  import "DPI-C" function int esn_scenario_build(
    input string spec,
    input int unsigned seed
  );
  import "DPI-C" function int unsigned esn_scenario_chain_base();
  import "DPI-C" function int unsigned esn_scenario_layers();
  import "DPI-C" function int unsigned esn_scenario_held_beat();
  import "DPI-C" function int unsigned esn_expect_reg(
    input int unsigned offset,
    output int known
  );
  import "DPI-C" function int esn_scenario_check();
  import "DPI-C" function int esn_scenario_rebase();
  import "DPI-C" function int esn_scenario_check_partial(input int unsigned layers_done);
  import "DPI-C" function int unsigned esn_reset_reg(
    input int unsigned offset,
    output int mapped
  );

  // Descriptors, tables, masks and weights against what each use of a chain must and may read
  import "DPI-C" function void esn_reads_begin(input int unsigned chain_base);
  import "DPI-C" function int esn_reads_note(
    input int unsigned addr,
    input int unsigned beats
  );
  import "DPI-C" function void esn_reads_freeze();
  import "DPI-C" function int esn_reads_check(
    input int unsigned layers_done,
    input int unsigned err_code,
    input int counts_sent
  );
  import "DPI-C" function void esn_reads_once(input int unsigned kinds);

  // Register offsets
  localparam int unsigned RegId = 32'h000;
  localparam int unsigned RegCtrl = 32'h004;
  localparam int unsigned RegStatus = 32'h008;
  localparam int unsigned RegIrqStatus = 32'h00C;
  localparam int unsigned RegIrqEnable = 32'h010;
  localparam int unsigned RegChainBase = 32'h014;
  localparam int unsigned RegErrCode = 32'h018;
  localparam int unsigned RegErrAddr = 32'h01C;
  localparam int unsigned RegMalformedRows = 32'h020;
  localparam int unsigned RegLayersDone = 32'h024;
  localparam int unsigned RegCyclesLo = 32'h030;
  localparam int unsigned RegEventsLo = 32'h038;
  localparam int unsigned RegAddsLo = 32'h040;
  localparam int unsigned RegAddsHi = 32'h044;
  localparam int unsigned RegSpuBusy0 = 32'h060;
  localparam int unsigned RegLastMapped = 32'h07C;
  localparam int unsigned RegBinnerFirst = 32'h100;
  localparam int unsigned RegBinnerLast = 32'h13C;
  localparam int unsigned RegSensorLast = 32'h17C;

  localparam logic [31:0] IdValue = 32'h45534E01;
  localparam int unsigned SpuCount = 8;
  localparam int unsigned PeakAddsPerCycle = 512;

  // Register fields
  localparam logic [31:0] CtrlStart = 32'h1;
  localparam logic [31:0] CtrlAbort = 32'h2;
  localparam logic [31:0] StatusBusy = 32'h1;
  localparam logic [31:0] StatusFlushing = 32'h2;
  localparam logic [31:0] IrqDone = 32'h1;
  localparam logic [31:0] IrqError = 32'h2;
  localparam logic [31:0] IrqAborted = 32'h4;
  localparam logic [31:0] IrqMemBits = 32'hF;

  localparam int unsigned ErrAxiRead = 5;
  localparam int unsigned ErrAxiWrite = 6;
  localparam int unsigned ErrAborted = 7;

  // Register map and reset values come from the model
  function automatic bit reg_mapped(int unsigned offset);
    int mapped;
    void'(esn_reset_reg(offset, mapped));
    return mapped != 0;
  endfunction

  // Error accounting shared by the testbench and its checkers
  int unsigned error_count = 0;
  longint unsigned sim_cycle = 0;
  localparam int unsigned ErrorLimit = 20;

  function automatic void tb_error(string message);
    error_count++;
    $display("[%0d] ERROR: %s", sim_cycle, message);
  endfunction

endpackage
