// Final membrane writes of the neuron unit. Entries wait in a RAM queue, and consecutive ordinals
// of a context leave as one write request. A request covers only entries that are already queued,
// because the DMA serves one write request at a time and the encoder behind this unit needs the
// same port. Runs grow to whatever has queued up while the port served the other groups, which
// keeps the number of requests (and the DMA's idle cycle after each) low in the layer's drain.
module esn_membrane_writer
  import esn_pkg::*;
#(
    parameter  int unsigned Depth        = 32,
    parameter  int unsigned MinRun       = 8,
    parameter  int unsigned Slices       = 8,
    localparam int unsigned PtrWidth     = $clog2(Depth),
    localparam int unsigned MembraneBits = NumLanes * MembraneWidth
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic                          core_all_clear_i,
    // Entries from the fire stage
    input  logic       [        Slices:0] neuron_writer_push_i,
    input  addr_t                         neuron_writer_addr_i,
    input  logic                          neuron_writer_run_end_i,
    input  logic       [MembraneBits-1:0] neuron_writer_data_i,
    input  logic       [      PtrWidth:0] neuron_writer_count_i,
    output logic                          writer_neuron_pop_o,
    output logic                          writer_neuron_idle_o,
    // DMA write client
    output logic                          writer_dma_req_valid_o,
    input  logic                          dma_writer_req_ready_i,
    output dma_req_t                      writer_dma_req_o,
    output logic                          writer_dma_data_valid_o,
    input  logic                          dma_writer_data_ready_i,
    output dma_wdata_t                    writer_dma_data_o
);

  localparam int unsigned EntryBeats = MembraneBits / BeatWidth;
  localparam int unsigned EntryWidth = AddrWidth + MembraneBits;

  typedef enum logic [1:0] {
    WriteIdle,
    WriteRequest,
    WriteData
  } write_state_e;

  typedef struct packed {
    addr_t addr;
    logic [MembraneBits-1:0] data;
  } entry_t;

  logic [PtrWidth-1:0] write_q;
  logic [PtrWidth-1:0] read_q;
  logic [Depth-1:0] run_end_q;
  write_state_e state_q;
  logic [PtrWidth:0] run_entries;
  logic run_ready;
  logic run_end_found;
  logic [PtrWidth:0] run_entries_q;
  logic [PtrWidth:0] entries_left_q;
  logic half_q;
  logic beat_taken;
  logic pop;
  logic read;
  logic [PtrWidth-1:0] read_addr;
  entry_t read_entry;
  logic push;

  // The push comes as copies of one flop, one for the queue pointers and one per RAM slice
  assign push = neuron_writer_push_i[Slices];

  // Run length: up to the first context end among the queued entries, else all of them
  always_comb begin
    run_end_found = 1'b0;
    run_entries   = neuron_writer_count_i;
    for (int index = Depth - 1; index >= 0; index--) begin
      logic [PtrWidth-1:0] slot;
      slot = read_q + PtrWidth'(index);
      if (32'(index) < 32'(neuron_writer_count_i) && run_end_q[slot]) begin
        run_end_found = 1'b1;
        run_entries   = (PtrWidth + 1)'(index + 1);
      end
    end
  end

  assign run_ready = (neuron_writer_count_i != '0) &&
      (run_end_found || (32'(neuron_writer_count_i) >= MinRun));

  // Queue pointers and context ends
  assign beat_taken = writer_dma_data_valid_o && dma_writer_data_ready_i;
  assign pop = beat_taken && half_q;
  assign writer_neuron_pop_o = pop;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_q   <= '0;
      read_q    <= '0;
      run_end_q <= '0;
    end else if (core_all_clear_i) begin
      write_q   <= '0;
      read_q    <= '0;
      run_end_q <= '0;
    end else begin
      if (push) begin
        write_q <= write_q + 1'b1;
        run_end_q[write_q] <= neuron_writer_run_end_i;
      end
      if (pop) begin
        read_q <= read_q + 1'b1;
      end
    end
  end

  // Entry store. The head is read when a run starts and the next entry during the second beat of
  // each entry, and a read never meets the write slot because it only covers queued entries.
  assign read = ((state_q == WriteIdle) && run_ready) || (pop && (entries_left_q != 1));
  assign read_addr = (state_q == WriteIdle) ? read_q : read_q + 1'b1;

  esn_ram_1r1w #(
      .Depth (Depth),
      .Width (EntryWidth),
      .Slices(Slices)
  ) u_entries (
      .clk_i  (clk_i),
      .re_i   ({Slices{read}}),
      .raddr_i(read_addr),
      .rdata_o(read_entry),
      .we_i   (neuron_writer_push_i[Slices-1:0]),
      .waddr_i(write_q),
      .wdata_i({neuron_writer_addr_i, neuron_writer_data_i})
  );

  // Request and data beats
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= WriteIdle;
      half_q <= 1'b0;
      run_entries_q <= '0;
      entries_left_q <= '0;
    end else if (core_all_clear_i) begin
      state_q <= WriteIdle;
      half_q <= 1'b0;
      run_entries_q <= '0;
      entries_left_q <= '0;
    end else begin
      unique case (state_q)
        WriteIdle: begin
          if (run_ready) begin
            state_q <= WriteRequest;
            run_entries_q <= run_entries;
          end
        end
        WriteRequest: begin
          if (dma_writer_req_ready_i) begin
            state_q <= WriteData;
            half_q <= 1'b0;
            entries_left_q <= run_entries_q;
          end
        end
        WriteData: begin
          if (beat_taken) begin
            half_q <= !half_q;
            if (half_q) begin
              entries_left_q <= entries_left_q - 1'b1;
              if (entries_left_q == 1) begin
                state_q <= WriteIdle;
              end
            end
          end
        end
        default: state_q <= WriteIdle;
      endcase
    end
  end

  assign writer_dma_req_valid_o = (state_q == WriteRequest);
  assign writer_dma_req_o = '{
          addr: read_entry.addr,
          beats: DmaLenWidth'(32'(run_entries_q) * EntryBeats)
      };
  assign writer_dma_data_valid_o = (state_q == WriteData);
  assign writer_dma_data_o = '{
          data:
          half_q
          ?
          read_entry.data[MembraneBits-1:BeatWidth]
          :
          read_entry.data[BeatWidth-1:0],
          strb: '1,
          last: half_q && (entries_left_q == 1)
      };

  assign writer_neuron_idle_o = (state_q == WriteIdle);

endmodule
