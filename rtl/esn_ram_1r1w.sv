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

  logic [Width-1:0] mem_q[Depth];
  logic [Width-1:0] write_mask;
  logic [Width-1:0] read_mask;

  // Slice enables as bit masks, so the model is one word update per port
  always_comb begin
    for (int slice = 0; slice < Slices; slice++) begin
      write_mask[slice*SliceWidth+:SliceWidth] = {SliceWidth{we_i[slice]}};
      read_mask[slice*SliceWidth+:SliceWidth]  = {SliceWidth{re_i[slice]}};
    end
  end

  always_ff @(posedge clk_i) begin
    if (we_i != '0) begin
      mem_q[waddr_i] <= (mem_q[waddr_i] & ~write_mask) | (wdata_i & write_mask);
    end
    if (re_i != '0) begin
      rdata_o <= (rdata_o & ~read_mask) | (mem_q[raddr_i] & read_mask);
    end
  end

endmodule
