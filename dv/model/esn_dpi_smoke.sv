// DPI link check of the model sources under Verilator
module esn_dpi_smoke;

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
  import "DPI-C" function int unsigned esn_scenario_fault_beat();
  import "DPI-C" function int unsigned esn_reset_reg(
    input int unsigned offset,
    output int mapped
  );
  import "DPI-C" function int unsigned esn_expect_reg(
    input int unsigned offset,
    output int known
  );
  import "DPI-C" function int esn_scenario_check();
  import "DPI-C" function int esn_scenario_rebase();

  int errors = 0;

  task automatic expect_true(input bit condition, input string what);
    if (!condition) begin
      errors++;
      $display("model-dpi: %s", what);
    end
  endtask

  initial begin
    bit [127:0] beat;
    bit [127:0] pattern;
    int unsigned base;
    int unsigned fault;
    int known;

    // Descriptor word 0 is h, w and cin in bits 31:0 of the first beat
    expect_true(esn_scenario_build("h=12 w=20 cin=33 cout=8 k=3 t=2", 9) == 0, "build failed");
    base = esn_scenario_chain_base();
    esn_mem_read_beat(base, beat);
    expect_true(beat[31:0] == (32'd12 | (32'd20 << 8) | (32'd33 << 16)), "descriptor word 0");
    expect_true(beat[35:32] == 4'd8 && beat[45:42] == 4'd3, "descriptor word 1");
    expect_true(esn_expect_reg(32'h018, known) == 0 && known == 1, "ERR_CODE");
    expect_true(esn_expect_reg(32'h024, known) == 1 && known == 1, "LAYERS_DONE");
    expect_true(esn_scenario_check() > 0, "check passed an untouched memory");

    // Byte strobes select bytes 0 and 15
    pattern = {8'hA5, {14{8'h00}}, 8'h3C};
    esn_mem_write_beat(32'h0000_1000, pattern, 32'h8001);
    esn_mem_read_beat(32'h0000_1000, beat);
    expect_true(beat[7:0] == 8'h3C && beat[127:120] == 8'hA5, "strobed bytes");
    esn_mem_write_beat(32'h0000_1000, '0, 32'h0002);
    esn_mem_read_beat(32'h0000_1000, beat);
    expect_true(beat[15:8] == 8'h00 && beat[7:0] == 8'h3C, "single strobe");

    // Injected error on one read beat
    expect_true(esn_scenario_build("@err=read:mask:3 h=8 w=8", 2) == 0, "error build failed");
    fault = esn_scenario_fault_beat();
    expect_true(esn_mem_resp(fault, 0) == 2 && esn_mem_resp(fault, 1) == 0, "SLVERR beat");
    expect_true(esn_expect_reg(32'h018, known) == 5, "AXI_READ expected");
    expect_true(esn_scenario_rebase() == 0 && esn_mem_resp(fault, 0) == 0, "rebase");

    // Reset values and the esn_mem register map
    expect_true(esn_reset_reg(32'h000, known) == 32'h45534E01 && known == 1, "ID reset value");
    expect_true(esn_reset_reg(32'h014, known) == 0 && known == 1, "CHAIN_BASE reset value");
    expect_true(esn_reset_reg(32'h07F, known) == 0 && known == 1, "SPU_BUSY7 with paddr[1:0] set");
    expect_true(esn_reset_reg(32'h028, known) == 0 && known == 0, "0x028 unmapped");
    expect_true(esn_reset_reg(32'h100, known) == 0 && known == 0, "binner range unmapped");

    if (errors == 0) $display("model-dpi: PASS");
    else $fatal(1, "model-dpi: FAIL (%0d)", errors);
    $finish;
  end

endmodule
