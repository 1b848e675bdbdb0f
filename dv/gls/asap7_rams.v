// Simulation models of the ASAP7 fake RAM macros that the RAM wrappers instantiate

// One port, no write mask. A write leaves the read data unknown, because the wrapper takes read
// data only in the cycle after a read. An idle cycle holds the read data.
module esn_gls_ram_1p (
    clk,
    ce_in,
    we_in,
    addr_in,
    wd_in,
    rd_out
);
  parameter Depth = 128;
  parameter Width = 64;
  parameter AddrWidth = 7;

  input clk;
  input ce_in;
  input we_in;
  input [AddrWidth-1:0] addr_in;
  input [Width-1:0] wd_in;
  output reg [Width-1:0] rd_out;

  reg [Width-1:0] memory[0:Depth-1];
  integer i;

  always @(posedge clk) begin
    if (ce_in !== 1'b0) begin
      if (ce_in === 1'b1 && we_in === 1'b0) begin
        rd_out <= ^addr_in === 1'bx ? {Width{1'bx}} : memory[addr_in];
      end else begin
        rd_out <= {Width{1'bx}};
      end

      // Unknown enables or address corrupt what a write could have reached
      if (we_in !== 1'b0) begin
        if (^addr_in === 1'bx) begin
          for (i = 0; i < Depth; i = i + 1) memory[i] <= {Width{1'bx}};
        end else if (ce_in === 1'b1 && we_in === 1'b1) begin
          memory[addr_in] <= wd_in;
        end else begin
          memory[addr_in] <= {Width{1'bx}};
        end
      end
    end
  end
endmodule

// One read port and one write port with a bit mask. A read returns the data before a write to
// the same row in the same cycle, as the wrapper's behavioural body does. An idle read port holds
// its data, which the wrapper relies on for slices that are not read.
module esn_gls_regfile (
    rclk,
    ren_in,
    raddr_in,
    rdata_out,
    wclk,
    wen_in,
    waddr_in,
    wdata_in,
    wmask_in
);
  parameter Depth = 32;
  parameter Width = 46;
  parameter AddrWidth = 5;

  input rclk;
  input ren_in;
  input [AddrWidth-1:0] raddr_in;
  output reg [Width-1:0] rdata_out;
  input wclk;
  input wen_in;
  input [AddrWidth-1:0] waddr_in;
  input [Width-1:0] wdata_in;
  input [Width-1:0] wmask_in;

  reg [Width-1:0] memory[0:Depth-1];
  integer i;

  // Read
  always @(posedge rclk) begin
    if (ren_in === 1'b1) begin
      rdata_out <= ^raddr_in === 1'bx ? {Width{1'bx}} : memory[raddr_in];
    end else if (ren_in !== 1'b0) begin
      rdata_out <= {Width{1'bx}};
    end
  end

  // Write, bit by bit. A bit whose enable is unknown keeps its value only if the write would not
  // change it.
  reg [Width-1:0] row;
  reg enable;
  integer b;

  always @(posedge wclk) begin
    if (wen_in !== 1'b0 && wmask_in !== {Width{1'b0}}) begin
      if (^waddr_in === 1'bx) begin
        for (i = 0; i < Depth; i = i + 1) memory[i] <= {Width{1'bx}};
      end else begin
        row = memory[waddr_in];
        for (b = 0; b < Width; b = b + 1) begin
          enable = wen_in & wmask_in[b];
          if (enable === 1'b1) row[b] = wdata_in[b];
          else if (enable !== 1'b0 && row[b] !== wdata_in[b]) row[b] = 1'bx;
        end
        memory[waddr_in] <= row;
      end
    end
  end
endmodule

module fakeram7_128x64 (
    clk,
    ce_in,
    we_in,
    addr_in,
    wd_in,
    rd_out
);
  input clk;
  input ce_in;
  input we_in;
  input [6:0] addr_in;
  input [63:0] wd_in;
  output [63:0] rd_out;

  esn_gls_ram_1p #(
      .Depth(128),
      .Width(64),
      .AddrWidth(7)
  ) u_ram (
      .clk(clk),
      .ce_in(ce_in),
      .we_in(we_in),
      .addr_in(addr_in),
      .wd_in(wd_in),
      .rd_out(rd_out)
  );
endmodule

module fakeregfile_32x46 (
    rclk,
    ren_in,
    raddr_in,
    rdata_out,
    wclk,
    wen_in,
    waddr_in,
    wdata_in,
    wmask_in
);
  input rclk;
  input ren_in;
  input [4:0] raddr_in;
  output [45:0] rdata_out;
  input wclk;
  input wen_in;
  input [4:0] waddr_in;
  input [45:0] wdata_in;
  input [45:0] wmask_in;

  esn_gls_regfile #(
      .Depth(32),
      .Width(46),
      .AddrWidth(5)
  ) u_regfile (
      .rclk(rclk),
      .ren_in(ren_in),
      .raddr_in(raddr_in),
      .rdata_out(rdata_out),
      .wclk(wclk),
      .wen_in(wen_in),
      .waddr_in(waddr_in),
      .wdata_in(wdata_in),
      .wmask_in(wmask_in)
  );
endmodule

module fakeregfile_64x64 (
    rclk,
    ren_in,
    raddr_in,
    rdata_out,
    wclk,
    wen_in,
    waddr_in,
    wdata_in,
    wmask_in
);
  input rclk;
  input ren_in;
  input [5:0] raddr_in;
  output [63:0] rdata_out;
  input wclk;
  input wen_in;
  input [5:0] waddr_in;
  input [63:0] wdata_in;
  input [63:0] wmask_in;

  esn_gls_regfile #(
      .Depth(64),
      .Width(64),
      .AddrWidth(6)
  ) u_regfile (
      .rclk(rclk),
      .ren_in(ren_in),
      .raddr_in(raddr_in),
      .rdata_out(rdata_out),
      .wclk(wclk),
      .wen_in(wen_in),
      .waddr_in(waddr_in),
      .wdata_in(wdata_in),
      .wmask_in(wmask_in)
  );
endmodule

module fakeregfile_128x64 (
    rclk,
    ren_in,
    raddr_in,
    rdata_out,
    wclk,
    wen_in,
    waddr_in,
    wdata_in,
    wmask_in
);
  input rclk;
  input ren_in;
  input [6:0] raddr_in;
  output [63:0] rdata_out;
  input wclk;
  input wen_in;
  input [6:0] waddr_in;
  input [63:0] wdata_in;
  input [63:0] wmask_in;

  esn_gls_regfile #(
      .Depth(128),
      .Width(64),
      .AddrWidth(7)
  ) u_regfile (
      .rclk(rclk),
      .ren_in(ren_in),
      .raddr_in(raddr_in),
      .rdata_out(rdata_out),
      .wclk(wclk),
      .wen_in(wen_in),
      .waddr_in(waddr_in),
      .wdata_in(wdata_in),
      .wmask_in(wmask_in)
  );
endmodule
