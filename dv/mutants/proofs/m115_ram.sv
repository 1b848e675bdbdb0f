// Proof stand-in for esn_ram_1r1w in the m115 miter: both copies read the same free data
module esn_ram_1r1w #(
    parameter int unsigned Depth = 64,
    parameter int unsigned Width = 384,
    parameter int unsigned Slices = 16,
    localparam int unsigned AddrWidth = $clog2(Depth)
) (
    input  logic                 clk_i,
    input  logic [   Slices-1:0] re_i,
    input  logic [AddrWidth-1:0] raddr_i,
    output logic [    Width-1:0] rdata_o,
    input  logic [   Slices-1:0] we_i,
    input  logic [AddrWidth-1:0] waddr_i,
    input  logic [    Width-1:0] wdata_i
);

  // The miter checks that both copies drive the same ports in every cycle, so two real RAMs
  // started alike would return the same data. Any word the harness gives, shared, covers that.
  assign rdata_o = Width'(m115_miter.ram_read_data_i);

endmodule
