// Checks on every two-port RAM instance
module esn_ram_1r1w_chk #(
    parameter int unsigned Depth = 64,
    parameter int unsigned Slices = 16,
    localparam int unsigned AddrWidth = $clog2(Depth)
) (
    input logic                 clk_i,
    input logic [   Slices-1:0] re_i,
    input logic [AddrWidth-1:0] raddr_i,
    input logic [   Slices-1:0] we_i,
    input logic [AddrWidth-1:0] waddr_i
);

  // Simulation starts from random flop contents, which the first clock edge clears
  bit first_edge_seen;

  initial first_edge_seen = 1'b0;

  always @(posedge clk_i) first_edge_seen <= 1'b1;

  // A macro does not define read data when both ports meet on one address
  no_same_address_collision :
  assert property (@(posedge clk_i) first_edge_seen |-> !((re_i & we_i) != '0 && raddr_i == waddr_i))
  else $error("read and write of address %0d in one cycle", raddr_i);

endmodule
