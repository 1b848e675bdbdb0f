// Per-SPU W-Buffer: 64 weight block slots and their valid bits
module esn_wbuf
  import esn_pkg::*;
#(
    localparam int unsigned Depth = WbufBlocks * WeightBlockBeats,
    localparam int unsigned RamAddrWidth = $clog2(Depth)
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic                            clear_i,
    // Writes from the weight fetcher
    input  logic                            write_valid_i,
    input  wbuf_write_t                     write_i,
    output logic        [   WbufBlocks-1:0] slot_valid_o,
    // Reads, data one cycle later
    input  logic                            read_valid_i,
    input  logic        [WbufSlotWidth-1:0] read_slot_i,
    input  logic        [              3:0] read_beat_i,
    output beat_t                           read_data_o,
    // Releases
    input  logic                            release_valid_i,
    input  logic        [WbufSlotWidth-1:0] release_slot_i,
    input  logic                            release_all_i
);

  logic [  WbufBlocks-1:0] valid_q;
  logic [  WbufBlocks-1:0] valid_set;
  logic [  WbufBlocks-1:0] valid_clear;
  logic [RamAddrWidth-1:0] write_addr;
  logic [RamAddrWidth-1:0] read_addr;

  // Slot and beat to RAM row (slot * 9 + beat)
  function automatic logic [RamAddrWidth-1:0] row_of(logic [WbufSlotWidth-1:0] slot,
                                                     logic [3:0] beat);
    return RamAddrWidth'({slot, 3'b000}) + RamAddrWidth'(slot) + RamAddrWidth'(beat);
  endfunction

  assign write_addr = row_of(write_i.slot, write_i.beat);
  assign read_addr  = row_of(read_slot_i, read_beat_i);

  esn_ram_1r1w #(
      .Depth (Depth),
      .Width (BeatWidth),
      .Slices(1)
  ) u_ram (
      .clk_i  (clk_i),
      .re_i   (read_valid_i),
      .raddr_i(read_addr),
      .rdata_o(read_data_o),
      .we_i   (write_valid_i),
      .waddr_i(write_addr),
      .wdata_i(write_i.data)
  );

  // Valid bits
  always_comb begin
    valid_set   = '0;
    valid_clear = '0;
    if (write_valid_i && write_i.beat == 4'(WeightBlockBeats - 1)) begin
      valid_set[write_i.slot] = 1'b1;
    end
    if (release_valid_i) begin
      valid_clear[release_slot_i] = 1'b1;
    end
    if (release_all_i) begin
      valid_clear = '1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else if (clear_i) begin
      valid_q <= '0;
    end else begin
      valid_q <= (valid_q & ~valid_clear) | valid_set;
    end
  end

  assign slot_valid_o = valid_q;

endmodule
