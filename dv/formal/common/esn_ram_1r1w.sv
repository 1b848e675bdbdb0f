// Proof stand-in for esn_ram_1r1w: one tracked word, free read data elsewhere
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

  // A harness that follows one address names it in ESN_RAM_TRACK. Without it every instance
  // keeps an arbitrary address of its own, which is enough where no proof reads the data.
  logic [AddrWidth-1:0] track_addr;

`ifdef ESN_RAM_TRACK
  assign track_addr = AddrWidth'(`ESN_RAM_TRACK);
`else
  logic [AddrWidth-1:0] track_addr_q;

  always_ff @(posedge clk_i) track_addr_q <= track_addr_q;
  assign track_addr = track_addr_q;
`endif

  // Left undriven on purpose: the proof flow makes it a free input in every cycle
  logic [Width-1:0] other_data;

  // Starts arbitrary, like the RAM
  logic [Width-1:0] word_q;

  always_ff @(posedge clk_i) begin
    for (int slice = 0; slice < Slices; slice++) begin
      if (we_i[slice] && waddr_i == track_addr) begin
        word_q[slice*SliceWidth+:SliceWidth] <= wdata_i[slice*SliceWidth+:SliceWidth];
      end
      if (re_i[slice]) begin
        rdata_o[slice*SliceWidth+:SliceWidth] <= raddr_i == track_addr ?
            word_q[slice*SliceWidth+:SliceWidth] : other_data[slice*SliceWidth+:SliceWidth];
      end
    end
  end

endmodule
