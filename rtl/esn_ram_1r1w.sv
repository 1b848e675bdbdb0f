// Two-port RAM wrapper (one read, one write) with per-slice enables, read data one cycle later
module esn_ram_1r1w #(
    parameter int unsigned Depth = 64,
    parameter int unsigned Width = 384,
    parameter int unsigned Slices = 16,
    localparam int unsigned AddrWidth = $clog2(Depth),
    localparam int unsigned SliceWidth = Width / Slices
) (
    input  logic                 clk_i,
    input  logic [   Slices-1:0] re_i,
    input  logic [AddrWidth-1:0] raddr_i,
    output logic [    Width-1:0] rdata_o,
    input  logic [   Slices-1:0] we_i,
    input  logic [AddrWidth-1:0] waddr_i,
    input  logic [    Width-1:0] wdata_i
);

  logic [Slices-1:0][SliceWidth-1:0] mem_q[Depth];

  always_ff @(posedge clk_i) begin
    for (int slice = 0; slice < Slices; slice++) begin
      if (we_i[slice]) begin
        mem_q[waddr_i][slice] <= wdata_i[slice*SliceWidth+:SliceWidth];
      end
      if (re_i[slice]) begin
        rdata_o[slice*SliceWidth+:SliceWidth] <= mem_q[raddr_i][slice];
      end
    end
  end

endmodule
