// Two-port RAM wrapper (one read, one write) with per-slice write enables, read data one cycle later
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

  // A read returns the whole row when any slice is enabled, because the register file macros have
  // one read enable. The read data holds until the next read.
  logic [Width-1:0] mem_q[Depth];
  logic [Width-1:0] write_mask;

  always_comb begin
    for (int slice = 0; slice < Slices; slice++) begin
      write_mask[slice*SliceWidth+:SliceWidth] = {SliceWidth{we_i[slice]}};
    end
  end

`ifdef ESN_ASAP7_RAMS
  // Macro choice by area, from the register files of the ASAP7 platform
  function automatic int unsigned tiled_area(int unsigned depth, int unsigned width,
                                             int unsigned area);
    return ((Depth + depth - 1) / depth) * ((Width + width - 1) / width) * area;
  endfunction

  localparam int unsigned Area32x46 = tiled_area(32, 46, 82);
  localparam int unsigned Area64x64 = tiled_area(64, 64, 229);
  localparam int unsigned Area128x64 = tiled_area(128, 64, 275);
  localparam bit UseMacro = Depth * Width > 4096;
  localparam int unsigned MacroDepth = Area32x46 <= Area64x64 && Area32x46 <= Area128x64 ? 32
      : Area64x64 <= Area128x64 ? 64 : 128;
  localparam int unsigned MacroWidth = MacroDepth == 32 ? 46 : 64;
`else
  localparam bit UseMacro = 1'b0;
  localparam int unsigned MacroDepth = Depth;
  localparam int unsigned MacroWidth = Width;
`endif

  if (UseMacro) begin : gen_macro
    localparam int unsigned MacroAddrWidth = $clog2(MacroDepth);
    localparam int unsigned Rows = (Depth + MacroDepth - 1) / MacroDepth;
    localparam int unsigned Columns = (Width + MacroWidth - 1) / MacroWidth;
    localparam int unsigned RowWidth = Rows > 1 ? $clog2(Rows) : 1;
    localparam int unsigned PaddedWidth = Columns * MacroWidth;

    logic [MacroAddrWidth-1:0] read_index;
    logic [MacroAddrWidth-1:0] write_index;
    logic [RowWidth-1:0] read_row;
    logic [RowWidth-1:0] write_row;
    logic [RowWidth-1:0] read_row_q;
    logic [PaddedWidth-1:0] padded_wdata;
    logic [PaddedWidth-1:0] padded_mask;
    logic [Rows-1:0][PaddedWidth-1:0] row_rdata;

    assign read_index   = MacroAddrWidth'(raddr_i);
    assign write_index  = MacroAddrWidth'(waddr_i);
    assign padded_wdata = PaddedWidth'(wdata_i);
    assign padded_mask  = PaddedWidth'(write_mask);

    if (Rows > 1) begin : gen_rows
      assign read_row  = raddr_i[AddrWidth-1:MacroAddrWidth];
      assign write_row = waddr_i[AddrWidth-1:MacroAddrWidth];
    end else begin : gen_one_row
      assign read_row  = '0;
      assign write_row = '0;
    end

    always_ff @(posedge clk_i) begin
      if (re_i != '0) begin
        read_row_q <= read_row;
      end
    end

    assign rdata_o = row_rdata[read_row_q][Width-1:0];

    for (genvar row = 0; row < Rows; row++) begin : gen_row
      logic read_enable;
      logic write_enable;

      assign read_enable  = re_i != '0 && read_row == RowWidth'(row);
      assign write_enable = we_i != '0 && write_row == RowWidth'(row);

      for (genvar column = 0; column < Columns; column++) begin : gen_column
        localparam int unsigned Lsb = column * MacroWidth;

        if (MacroDepth == 32) begin : gen_32x46
          fakeregfile_32x46 u_macro (
              .rclk     (clk_i),
              .ren_in   (read_enable),
              .raddr_in (read_index),
              .rdata_out(row_rdata[row][Lsb+:MacroWidth]),
              .wclk     (clk_i),
              .wen_in   (write_enable),
              .waddr_in (write_index),
              .wdata_in (padded_wdata[Lsb+:MacroWidth]),
              .wmask_in (padded_mask[Lsb+:MacroWidth])
          );
        end else if (MacroDepth == 64) begin : gen_64x64
          fakeregfile_64x64 u_macro (
              .rclk     (clk_i),
              .ren_in   (read_enable),
              .raddr_in (read_index),
              .rdata_out(row_rdata[row][Lsb+:MacroWidth]),
              .wclk     (clk_i),
              .wen_in   (write_enable),
              .waddr_in (write_index),
              .wdata_in (padded_wdata[Lsb+:MacroWidth]),
              .wmask_in (padded_mask[Lsb+:MacroWidth])
          );
        end else begin : gen_128x64
          fakeregfile_128x64 u_macro (
              .rclk     (clk_i),
              .ren_in   (read_enable),
              .raddr_in (read_index),
              .rdata_out(row_rdata[row][Lsb+:MacroWidth]),
              .wclk     (clk_i),
              .wen_in   (write_enable),
              .waddr_in (write_index),
              .wdata_in (padded_wdata[Lsb+:MacroWidth]),
              .wmask_in (padded_mask[Lsb+:MacroWidth])
          );
        end
      end
    end
  end else begin : gen_model
    always_ff @(posedge clk_i) begin
      if (we_i != '0) begin
        mem_q[waddr_i] <= (mem_q[waddr_i] & ~write_mask) | (wdata_i & write_mask);
      end
      if (re_i != '0) begin
        rdata_o <= mem_q[raddr_i];
      end
    end
  end

endmodule
