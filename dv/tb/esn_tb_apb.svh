// APB master and reset tasks of the top-level testbenches. The including module includes
// esn_tb_ports.svh first and declares ResetCycles.

  localparam realtime DriveSkew = 0.05ns;
  localparam int unsigned ApbWaitLimit = 64;

  // APB statistics
  int unsigned apb_last_waits;
  int unsigned apb_transfers;
  int unsigned apb_off_timing;

  // APB master. Every task starts on a clock edge. Inputs change one skew after the edge,
  // with blocking assignments, because Verilator loses an NBA from a resumed task when an
  // earlier NBA in the same time step wrote the same variable.
  task automatic apb_access(input bit write, input int unsigned offset, input logic [31:0] wdata,
                            input logic [3:0] strb, output logic [31:0] rdata, output bit slverr);
    int unsigned waits = 0;

    #(DriveSkew);
    apb_psel = 1'b1;
    apb_penable = 1'b0;
    apb_pwrite = write;
    apb_paddr = 12'(offset);
    apb_pwdata = write ? wdata : $urandom;
    apb_pstrb = write ? strb : 4'h0;
    @(posedge clk_i);

    #(DriveSkew);
    apb_penable = 1'b1;
    @(posedge clk_i);
    while (!apb_pready && waits < ApbWaitLimit) begin
      waits++;
      @(posedge clk_i);
    end
    if (!apb_pready) tb_error($sformatf("APB access to 0x%03x got no pready", offset));

    rdata = apb_prdata;
    slverr = apb_pslverr;
    apb_last_waits = waits;
    apb_transfers++;
    if (waits != 1) apb_off_timing++;
    #(DriveSkew);
    apb_psel = 1'b0;
    apb_penable = 1'b0;
  endtask

  task automatic reg_write(input int unsigned offset, input logic [31:0] value);
    logic [31:0] ignored;
    bit slverr;
    apb_access(1'b1, offset, value, 4'hF, ignored, slverr);
    if (slverr) tb_error($sformatf("pslverr on write of 0x%08x to 0x%03x", value, offset));
  endtask

  task automatic reg_read(input int unsigned offset, output logic [31:0] value);
    bit slverr;
    apb_access(1'b0, offset, '0, 4'h0, value, slverr);
    if (slverr) tb_error($sformatf("pslverr on read of 0x%03x", offset));
  endtask

  task automatic reg_expect(input int unsigned offset, input logic [31:0] expected,
                            input logic [31:0] mask, input string what);
    logic [31:0] value;
    reg_read(offset, value);
    if ((value & mask) != (expected & mask))
      tb_error($sformatf(
               "%s: register 0x%03x reads 0x%08x, expected 0x%08x (mask 0x%08x)",
               what,
               offset,
               value,
               expected,
               mask
               ));
  endtask

  // Reset of the block and the memory together
  task automatic apply_reset(input bit mid_cycle);
    if (mid_cycle) repeat (1 + $urandom % 1800) #1ps;
    else @(negedge clk_i);
    rst_ni = 1'b0;
    repeat (ResetCycles) @(posedge clk_i);
    @(negedge clk_i);
    rst_ni = 1'b1;
  endtask

  // Returns on the edge after which the block is out of reset
  task automatic wait_reset_exit();
    repeat (2) @(posedge clk_i);
  endtask
