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

  // A harness that follows one slice names it in ESN_RAM_TRACK_SLICE. The other slices keep no
  // word and read free data, which covers every value the RAM could return.
  function automatic logic slice_kept(int unsigned slice);
`ifdef ESN_RAM_TRACK_SLICE
    return slice == `ESN_RAM_TRACK_SLICE;
`else
    return 1'b1;
`endif
  endfunction

  // Left undriven on purpose: the proof flow makes it a free input in every cycle
  logic [Width-1:0] other_data;

  // Tracked word, which starts arbitrary like the RAM; zero in slices that are not kept
  logic [Width-1:0] word_q;

  for (genvar slice = 0; slice < Slices; slice++) begin : gen_slice
    logic [SliceWidth-1:0] read_q;

    if (slice_kept(slice)) begin : gen_kept
      logic [SliceWidth-1:0] data_q;

      always_ff @(posedge clk_i) begin
        if (we_i[slice] && waddr_i == track_addr) begin
          data_q <= wdata_i[slice*SliceWidth+:SliceWidth];
        end
        if (re_i[slice]) begin
          read_q <= raddr_i == track_addr ? data_q : other_data[slice*SliceWidth+:SliceWidth];
        end
      end

      assign word_q[slice*SliceWidth+:SliceWidth] = data_q;
    end else begin : gen_free
      always_ff @(posedge clk_i) begin
        if (re_i[slice]) read_q <= other_data[slice*SliceWidth+:SliceWidth];
      end

      assign word_q[slice*SliceWidth+:SliceWidth] = '0;
    end

    assign rdata_o[slice*SliceWidth+:SliceWidth] = read_q;
  end

endmodule
