// Queue of flop entries with the head shown at the output (first-word fall-through). An entry
// pushed in one cycle is at the head from the next cycle on, and there is no path from the push
// data to the head, so the head comes straight from a flop behind a read-pointer mux.
module esn_fifo #(
    parameter type entry_t = logic,
    parameter int unsigned Depth = 2
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic                         clear_i,
    input  logic                         push_i,
    input  entry_t                       push_data_i,
    input  logic                         pop_i,
    output logic                         valid_o,
    output entry_t                       head_o,
    output logic                         full_o,
    output logic   [$clog2(Depth+1)-1:0] count_o
);

  localparam int unsigned PtrWidth = (Depth > 1) ? $clog2(Depth) : 1;
  localparam int unsigned CountWidth = $clog2(Depth + 1);

  entry_t entries_q[Depth];
  logic [PtrWidth-1:0] write_ptr_q;
  logic [PtrWidth-1:0] read_ptr_q;
  logic [CountWidth-1:0] count_q;

  function automatic logic [PtrWidth-1:0] next_ptr(logic [PtrWidth-1:0] ptr);
    return (32'(ptr) == Depth - 1) ? '0 : ptr + 1'b1;
  endfunction

  // Pointers and occupancy
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_ptr_q <= '0;
      read_ptr_q  <= '0;
      count_q     <= '0;
    end else if (clear_i) begin
      write_ptr_q <= '0;
      read_ptr_q  <= '0;
      count_q     <= '0;
    end else begin
      if (push_i) begin
        write_ptr_q <= next_ptr(write_ptr_q);
      end
      if (pop_i) begin
        read_ptr_q <= next_ptr(read_ptr_q);
      end
      if (push_i != pop_i) begin
        count_q <= push_i ? count_q + 1'b1 : count_q - 1'b1;
      end
    end
  end

  // Entries
  always_ff @(posedge clk_i) begin
    if (push_i) begin
      entries_q[write_ptr_q] <= push_data_i;
    end
  end

  assign valid_o = (count_q != '0);
  assign full_o  = (32'(count_q) == Depth);
  assign count_o = count_q;
  assign head_o  = entries_q[read_ptr_q];

endmodule
