// Queue of Depth entries kept in an esn_ram_1r1w register file behind two flop entries.
// The head is a flop, so an entry pushed in one cycle can be popped in the next, and reads from
// the register file keep the flop entries filled for a pop in every cycle.
module esn_fifo_ram #(
    parameter type entry_t = logic,
    parameter int unsigned Depth = 34,
    parameter int unsigned MacroBits = 512,
    localparam int unsigned CountWidth = $clog2(Depth + 1)
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic                    clear_i,
    input  logic                    push_i,
    input  entry_t                  push_data_i,
    input  logic                    pop_i,
    output logic                    valid_o,
    output entry_t                  head_o,
    output logic                    full_o,
    output logic   [CountWidth-1:0] count_o
);

  localparam int unsigned StageDepth = 2;
  localparam int unsigned RamDepth = Depth - StageDepth;
  localparam int unsigned RamAddrWidth = $clog2(RamDepth);
  localparam int unsigned RamCountWidth = $clog2(RamDepth + 1);
  localparam int unsigned EntryWidth = $bits(entry_t);

  entry_t stage_q[StageDepth];
  logic [1:0] stage_count_q;
  logic read_pending_q;
  logic [RamAddrWidth-1:0] ram_write_ptr_q;
  logic [RamAddrWidth-1:0] ram_read_ptr_q;
  logic [RamCountWidth-1:0] ram_count_q;
  logic [CountWidth-1:0] count_q;
  entry_t ram_data;

  logic [1:0] kept;
  logic [1:0] filled;
  logic bypass;
  logic ram_write;
  logic ram_read;

  // Entries that stay in the flops, then the one read last cycle, then a bypassed push
  assign kept = stage_count_q - 2'(pop_i);
  assign filled = kept + 2'(read_pending_q);
  assign bypass = push_i && ram_count_q == '0 && filled < 2'(StageDepth);
  assign ram_write = push_i && !bypass;
  // A read is issued only when its data will find room even without a pop
  assign ram_read = ram_count_q != '0 && filled < 2'(StageDepth);

  function automatic logic [RamAddrWidth-1:0] ram_next(logic [RamAddrWidth-1:0] index);
    return (index == RamAddrWidth'(RamDepth - 1)) ? '0 : index + 1'b1;
  endfunction

  esn_ram_1r1w #(
      .Depth    (RamDepth),
      .Width    (EntryWidth),
      .Slices   (1),
      .MacroBits(MacroBits)
  ) u_ram (
      .clk_i  (clk_i),
      .re_i   (ram_read),
      .raddr_i(ram_read_ptr_q),
      .rdata_o(ram_data),
      .we_i   (ram_write),
      .waddr_i(ram_write_ptr_q),
      .wdata_i(push_data_i)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_count_q <= '0;
      read_pending_q <= 1'b0;
      ram_write_ptr_q <= '0;
      ram_read_ptr_q <= '0;
      ram_count_q <= '0;
      count_q <= '0;
    end else if (clear_i) begin
      stage_count_q <= '0;
      read_pending_q <= 1'b0;
      ram_write_ptr_q <= '0;
      ram_read_ptr_q <= '0;
      ram_count_q <= '0;
      count_q <= '0;
    end else begin
      stage_count_q  <= filled + 2'(bypass);
      read_pending_q <= ram_read;
      if (ram_write) begin
        ram_write_ptr_q <= ram_next(ram_write_ptr_q);
      end
      if (ram_read) begin
        ram_read_ptr_q <= ram_next(ram_read_ptr_q);
      end
      ram_count_q <= ram_count_q + RamCountWidth'(ram_write) - RamCountWidth'(ram_read);
      count_q <= count_q + CountWidth'(push_i) - CountWidth'(pop_i);
    end
  end

  // Flop entries shift on a pop and fill in order
  always_ff @(posedge clk_i) begin
    for (int slot = 0; slot < StageDepth; slot++) begin
      if (slot < int'(kept)) begin
        if (pop_i && slot + 1 < StageDepth) begin
          stage_q[slot] <= stage_q[slot+1];
        end
      end else if (slot == int'(kept) && read_pending_q) begin
        stage_q[slot] <= ram_data;
      end else if (slot == int'(filled) && bypass) begin
        stage_q[slot] <= push_data_i;
      end
    end
  end

  // The register file is full only while its last read is on the way to the flops
  assign valid_o = stage_count_q != '0;
  assign head_o  = stage_q[0];
  assign full_o  = count_q == CountWidth'(Depth) || ram_count_q == RamCountWidth'(RamDepth);
  assign count_o = count_q;

endmodule
