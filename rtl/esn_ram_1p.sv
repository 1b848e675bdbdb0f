// One-port RAM wrapper, read data one cycle after a read request
module esn_ram_1p #(
    parameter int unsigned Depth = 256,
    parameter int unsigned Width = 128,
    localparam int unsigned AddrWidth = $clog2(Depth)
) (
    input  logic                 clk_i,
    input  logic                 req_i,
    input  logic                 we_i,
    input  logic [AddrWidth-1:0] addr_i,
    input  logic [    Width-1:0] wdata_i,
    output logic [    Width-1:0] rdata_o
);

  // Read data is defined only in the cycle after a read, because the macros may drive their
  // outputs during a write.
  logic [Width-1:0] mem_q[Depth];

`ifdef ESN_ASAP7_RAMS
  localparam bit UseMacro = Depth * Width > 4096;
`else
  localparam bit UseMacro = 1'b0;
`endif

  if (UseMacro) begin : gen_macro
    localparam int unsigned MacroDepth = 128;
    localparam int unsigned MacroWidth = 64;
    localparam int unsigned MacroAddrWidth = $clog2(MacroDepth);
    localparam int unsigned Rows = (Depth + MacroDepth - 1) / MacroDepth;
    localparam int unsigned Columns = (Width + MacroWidth - 1) / MacroWidth;
    localparam int unsigned RowWidth = Rows > 1 ? $clog2(Rows) : 1;
    localparam int unsigned PaddedWidth = Columns * MacroWidth;

    logic [RowWidth-1:0] row;
    logic [RowWidth-1:0] read_row_q;
    logic [PaddedWidth-1:0] padded_wdata;
    logic [Rows-1:0][PaddedWidth-1:0] row_rdata;

    assign padded_wdata = PaddedWidth'(wdata_i);

    if (Rows > 1) begin : gen_rows
      assign row = addr_i[AddrWidth-1:MacroAddrWidth];
    end else begin : gen_one_row
      assign row = '0;
    end

    always_ff @(posedge clk_i) begin
      if (req_i && !we_i) begin
        read_row_q <= row;
      end
    end

    assign rdata_o = row_rdata[read_row_q][Width-1:0];

    for (genvar r = 0; r < Rows; r++) begin : gen_row
      for (genvar column = 0; column < Columns; column++) begin : gen_column
        fakeram7_128x64 u_macro (
            .clk    (clk_i),
            .ce_in  (req_i && row == RowWidth'(r)),
            .we_in  (we_i),
            .addr_in(MacroAddrWidth'(addr_i)),
            .wd_in  (padded_wdata[column*MacroWidth+:MacroWidth]),
            .rd_out (row_rdata[r][column*MacroWidth+:MacroWidth])
        );
      end
    end
  end else begin : gen_model
    always_ff @(posedge clk_i) begin
      if (req_i && we_i) begin
        mem_q[addr_i] <= wdata_i;
      end
      if (req_i && !we_i) begin
        rdata_o <= mem_q[addr_i];
      end
    end
  end

endmodule
