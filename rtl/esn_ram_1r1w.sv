// Two-port RAM wrapper (one read, one write) with per-slice enables, read data one cycle later
module esn_ram_1r1w #(
    parameter int unsigned Depth = 64,
    parameter int unsigned Width = 384,
    parameter int unsigned Slices = 16,
    // Smallest size in bits that is built from macros
    parameter int unsigned MacroBits = 4097,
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

  // Slices that are not read hold their data. With the macros, slices share a macro column, and a
  // column is read when any of its slices is, so users take data only from the slices they read.
  logic [Width-1:0] mem_q[Depth];
  logic [Width-1:0] write_mask;
  logic [Width-1:0] read_mask;

  always_comb begin
    for (int slice = 0; slice < Slices; slice++) begin
      write_mask[slice*SliceWidth+:SliceWidth] = {SliceWidth{we_i[slice]}};
      read_mask[slice*SliceWidth+:SliceWidth]  = {SliceWidth{re_i[slice]}};
    end
  end

`ifdef ESN_ASAP7_RAMS
  // Macro choice by area, with whole slices in each macro column
  function automatic int unsigned tiled_area(int unsigned depth, int unsigned width,
                                             int unsigned area);
    int unsigned group_slices;
    int unsigned group_macros;
    group_slices = SliceWidth <= width ? width / SliceWidth : 1;
    group_macros = (group_slices * SliceWidth + width - 1) / width;
    return ((Depth + depth - 1) / depth) * ((Slices + group_slices - 1) / group_slices)
        * group_macros * area;
  endfunction

  localparam int unsigned Area32x46 = tiled_area(32, 46, 82);
  localparam int unsigned Area64x64 = tiled_area(64, 64, 229);
  localparam int unsigned Area128x64 = tiled_area(128, 64, 275);
  localparam bit UseMacro = Depth * Width >= MacroBits;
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
    localparam int unsigned RowWidth = Rows > 1 ? $clog2(Rows) : 1;
    localparam int unsigned GroupSlices = SliceWidth <= MacroWidth ? MacroWidth / SliceWidth : 1;
    localparam int unsigned Groups = (Slices + GroupSlices - 1) / GroupSlices;
    localparam int unsigned GroupWidth = GroupSlices * SliceWidth;
    localparam int unsigned GroupMacros = (GroupWidth + MacroWidth - 1) / MacroWidth;
    localparam int unsigned GroupStorage = GroupMacros * MacroWidth;
    localparam int unsigned PaddedSlices = Groups * GroupSlices;
    localparam int unsigned PaddedWidth = Groups * GroupWidth;

    logic [MacroAddrWidth-1:0] read_index;
    logic [MacroAddrWidth-1:0] write_index;
    logic [      RowWidth-1:0] read_row;
    logic [      RowWidth-1:0] write_row;
    logic [  PaddedSlices-1:0] padded_re;
    logic [  PaddedSlices-1:0] padded_we;
    logic [   PaddedWidth-1:0] padded_wdata;
    logic [   PaddedWidth-1:0] padded_mask;
    logic [   PaddedWidth-1:0] padded_rdata;

    assign read_index   = MacroAddrWidth'(raddr_i);
    assign write_index  = MacroAddrWidth'(waddr_i);
    assign padded_re    = PaddedSlices'(re_i);
    assign padded_we    = PaddedSlices'(we_i);
    assign padded_wdata = PaddedWidth'(wdata_i);
    assign padded_mask  = PaddedWidth'(write_mask);
    assign rdata_o      = padded_rdata[Width-1:0];

    if (Rows > 1) begin : gen_rows
      assign read_row  = raddr_i[AddrWidth-1:MacroAddrWidth];
      assign write_row = waddr_i[AddrWidth-1:MacroAddrWidth];
    end else begin : gen_one_row
      assign read_row  = '0;
      assign write_row = '0;
    end

    for (genvar group = 0; group < Groups; group++) begin : gen_group
      logic                                      read_group;
      logic                                      write_group;
      logic [    RowWidth-1:0]                   read_row_q;
      logic [GroupStorage-1:0]                   group_wdata;
      logic [GroupStorage-1:0]                   group_mask;
      logic [        Rows-1:0][GroupStorage-1:0] row_rdata;

      assign read_group  = padded_re[group*GroupSlices+:GroupSlices] != '0;
      assign write_group = padded_we[group*GroupSlices+:GroupSlices] != '0;
      assign group_wdata = GroupStorage'(padded_wdata[group*GroupWidth+:GroupWidth]);

      // A column group of one slice is written whole, so its write enable alone decides the write.
      // Its mask pins are tied high, which leaves the enable one load per macro instead of 65.
      if (GroupSlices == 1) begin : gen_whole_mask
        assign group_mask = '1;
      end else begin : gen_slice_mask
        assign group_mask = GroupStorage'(padded_mask[group*GroupWidth+:GroupWidth]);
      end

      always_ff @(posedge clk_i) begin
        if (read_group) begin
          read_row_q <= read_row;
        end
      end

      assign padded_rdata[group*GroupWidth+:GroupWidth] = row_rdata[read_row_q][GroupWidth-1:0];

      for (genvar row = 0; row < Rows; row++) begin : gen_row
        logic read_enable;
        logic write_enable;

        assign read_enable  = read_group && read_row == RowWidth'(row);
        assign write_enable = write_group && write_row == RowWidth'(row);

        for (genvar column = 0; column < GroupMacros; column++) begin : gen_column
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
                .wdata_in (group_wdata[Lsb+:MacroWidth]),
                .wmask_in (group_mask[Lsb+:MacroWidth])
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
                .wdata_in (group_wdata[Lsb+:MacroWidth]),
                .wmask_in (group_mask[Lsb+:MacroWidth])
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
                .wdata_in (group_wdata[Lsb+:MacroWidth]),
                .wmask_in (group_mask[Lsb+:MacroWidth])
            );
          end
        end
      end
    end
  end else begin : gen_model
    always_ff @(posedge clk_i) begin
      if (we_i != '0) begin
        mem_q[waddr_i] <= (mem_q[waddr_i] & ~write_mask) | (wdata_i & write_mask);
      end
      if (re_i != '0) begin
        rdata_o <= (rdata_o & ~read_mask) | (mem_q[raddr_i] & read_mask);
      end
    end
  end

endmodule
