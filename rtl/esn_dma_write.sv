// Write side of the AXI4 master.
// One client request is served at a time, picked by round robin, and its data beats are written
// into a 32-beat buffer while the request is cut into bursts of up to 16 beats inside a 4 KB page.
// A burst is committed to AW only once all its beats are in the buffer, and W then streams the
// committed beats out in order. Buffered data that was never committed is dropped on a clear.
module esn_dma_write
  import esn_pkg::*;
(
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  logic                             core_all_clear_i,
    input  logic                             seq_dma_flush_i,
    output logic                             write_idle_o,
    output logic                             write_pending_o,
    output logic                             write_error_o,
    output addr_t                            write_error_addr_o,
    output logic                             write_binner_done_o,
    // Clients
    input  logic       [NumWriteClients-1:0] client_dma_write_req_valid_i,
    output logic       [NumWriteClients-1:0] dma_client_write_req_ready_o,
    input  dma_req_t   [NumWriteClients-1:0] client_dma_write_req_i,
    input  logic       [NumWriteClients-1:0] client_dma_write_data_valid_i,
    output logic       [NumWriteClients-1:0] dma_client_write_data_ready_o,
    input  dma_wdata_t [NumWriteClients-1:0] client_dma_write_data_i,
    // AXI AW, W and B
    output addr_t                            m_axi_awaddr_o,
    output logic       [                7:0] m_axi_awlen_o,
    output logic                             m_axi_awvalid_o,
    input  logic                             m_axi_awready_i,
    output beat_t                            m_axi_wdata_o,
    output strb_t                            m_axi_wstrb_o,
    output logic                             m_axi_wlast_o,
    output logic                             m_axi_wvalid_o,
    input  logic                             m_axi_wready_i,
    input  logic       [                1:0] m_axi_bresp_i,
    input  logic                             m_axi_bvalid_i,
    output logic                             m_axi_bready_o
);

  localparam int unsigned ClientWidth = $clog2(NumWriteClients);
  localparam int unsigned BeatCountWidth = $clog2(MaxBurstBeats);
  localparam int unsigned BufferBeats = 2 * MaxBurstBeats;
  localparam int unsigned BufferWidth = $clog2(BufferBeats);
  localparam int unsigned ReadyDepth = 4;
  localparam int unsigned ReadyWidth = $clog2(ReadyDepth);
  localparam int unsigned MaxWritesOutstanding = 16;
  localparam int unsigned WriteOutWidth = $clog2(MaxWritesOutstanding);
  localparam int unsigned OutDepth = 4;
  localparam int unsigned OutWidth = $clog2(OutDepth);
  localparam int unsigned EntryWidth = BeatWidth + BeatBytes;

  typedef logic [ClientWidth-1:0] client_t;
  typedef logic [DmaLenWidth-1:0] beats_t;
  typedef logic [BufferWidth-1:0] buffer_ptr_t;

  typedef struct packed {
    logic binner_last;
    addr_t addr;
    logic [BeatCountWidth-1:0] last_beat;
  } burst_t;

  typedef struct packed {
    addr_t addr;
    logic  binner_last;
  } b_entry_t;

  typedef struct packed {
    strb_t strb;
    beat_t data;
  } entry_t;

  client_t priority_q;
  logic grant_valid_s0;
  client_t grant_client_s0;
  logic request_accept_s0;
  dma_req_t granted_req_s0;

  logic active_q;
  client_t client_q;
  beats_t beats_left_q;
  addr_t burst_addr_q;
  burst_beats_t burst_beats_q;
  logic [BeatCountWidth-1:0] burst_beat_q;
  logic data_room_s0;
  logic data_beat_s0;
  logic burst_done_s0;
  addr_t next_burst_addr_s0;

  logic [BufferWidth:0] buffer_count_q;
  buffer_ptr_t buffer_write_q;
  buffer_ptr_t buffer_read_q;
  logic buffer_write_s1;
  buffer_ptr_t buffer_write_addr_s1;
  entry_t buffer_write_data_s1;
  entry_t buffer_read_data_s1;

  burst_t ready_push;
  burst_t ready_head;
  logic [ReadyWidth:0] ready_count;

  logic aw_load_s0;
  logic aw_valid_q;
  addr_t aw_addr_q;
  logic [7:0] aw_len_q;
  logic [WriteOutWidth:0] writes_out;

  logic [BeatCountWidth-1:0] w_burst_last_beat;
  logic [BufferWidth:0] w_committed_q;
  logic w_read_s0;
  logic w_read_s1;
  entry_t out_head;
  logic [OutWidth:0] out_count;
  logic [BeatCountWidth-1:0] w_beat_q;
  logic w_beat_s0;
  logic w_last_s0;

  b_entry_t b_head;
  logic b_ready_q;
  logic b_beat_s0;

  // Request arbitration, one request at a time
  always_comb begin
    grant_valid_s0  = 1'b0;
    grant_client_s0 = priority_q;
    for (int step = 0; step < NumWriteClients; step++) begin
      int unsigned candidate;
      candidate = int'(priority_q) + step;
      if (candidate >= NumWriteClients) candidate -= NumWriteClients;
      if (!grant_valid_s0 && client_dma_write_req_valid_i[candidate]) begin
        grant_valid_s0  = 1'b1;
        grant_client_s0 = client_t'(candidate);
      end
    end
  end

  assign request_accept_s0 = grant_valid_s0 && !active_q && !seq_dma_flush_i;
  assign granted_req_s0 = client_dma_write_req_i[grant_client_s0];

  always_comb begin
    dma_client_write_req_ready_o = '0;
    dma_client_write_req_ready_o[grant_client_s0] = request_accept_s0;
  end

  // Data intake
  assign data_room_s0 = buffer_count_q < (BufferWidth + 1)'(BufferBeats) &&
      ready_count < (ReadyWidth + 1)'(ReadyDepth) && !seq_dma_flush_i;
  assign data_beat_s0 = active_q && data_room_s0 && client_dma_write_data_valid_i[client_q];
  assign burst_done_s0 = data_beat_s0 && burst_beat_q == BeatCountWidth'(burst_beats_q - 1'b1);
  assign next_burst_addr_s0 = burst_addr_q + AddrWidth'({burst_beats_q, 4'h0});

  always_comb begin
    dma_client_write_data_ready_o = '0;
    dma_client_write_data_ready_o[client_q] = active_q && data_room_s0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      priority_q <= '0;
      active_q <= 1'b0;
      client_q <= '0;
      beats_left_q <= '0;
      burst_addr_q <= '0;
      burst_beats_q <= '0;
      burst_beat_q <= '0;
    end else if (core_all_clear_i) begin
      priority_q <= '0;
      active_q <= 1'b0;
      client_q <= '0;
      beats_left_q <= '0;
      burst_addr_q <= '0;
      burst_beats_q <= '0;
      burst_beat_q <= '0;
    end else begin
      if (request_accept_s0) begin
        priority_q <= (grant_client_s0 == client_t'(NumWriteClients - 1)) ? '0
                                                                             : grant_client_s0 + 1'b1;
        active_q <= granted_req_s0.beats != '0;
        client_q <= grant_client_s0;
        beats_left_q <= granted_req_s0.beats;
        burst_addr_q <= {granted_req_s0.addr[AddrWidth-1:4], 4'h0};
        burst_beats_q <= burst_beats(granted_req_s0.addr[11:4], granted_req_s0.beats);
        burst_beat_q <= '0;
      end else if (data_beat_s0) begin
        active_q <= beats_left_q != beats_t'(1);
        beats_left_q <= beats_left_q - 1'b1;
        if (burst_done_s0) begin
          burst_addr_q  <= next_burst_addr_s0;
          burst_beats_q <= burst_beats(next_burst_addr_s0[11:4], beats_left_q - 1'b1);
          burst_beat_q  <= '0;
        end else begin
          burst_beat_q <= burst_beat_q + 1'b1;
        end
      end
    end
  end

  // Data buffer
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      buffer_count_q <= '0;
      buffer_write_q <= '0;
      buffer_read_q <= '0;
      buffer_write_s1 <= 1'b0;
      buffer_write_addr_s1 <= '0;
    end else if (core_all_clear_i) begin
      buffer_count_q <= '0;
      buffer_write_q <= '0;
      buffer_read_q <= '0;
      buffer_write_s1 <= 1'b0;
      buffer_write_addr_s1 <= '0;
    end else begin
      buffer_write_s1 <= data_beat_s0;
      if (data_beat_s0) begin
        buffer_write_addr_s1 <= buffer_write_q;
        buffer_write_q <= buffer_write_q + 1'b1;
      end
      if (w_read_s0) begin
        buffer_read_q <= buffer_read_q + 1'b1;
      end
      buffer_count_q <= buffer_count_q + (BufferWidth + 1)'(data_beat_s0) -
          (BufferWidth + 1)'(w_read_s0);
    end
  end

  always_ff @(posedge clk_i) begin
    if (data_beat_s0) begin
      buffer_write_data_s1 <= '{
          strb: client_dma_write_data_i[client_q].strb,
          data: client_dma_write_data_i[client_q].data
      };
    end
  end

  esn_ram_1r1w #(
      .Depth (BufferBeats),
      .Width (EntryWidth),
      .Slices(1)
  ) u_buffer (
      .clk_i  (clk_i),
      .re_i   (w_read_s0),
      .raddr_i(buffer_read_q),
      .rdata_o(buffer_read_data_s1),
      .we_i   (buffer_write_s1),
      .waddr_i(buffer_write_addr_s1),
      .wdata_i(buffer_write_data_s1)
  );

  // Bursts whose data is complete in the buffer
  assign ready_push = '{
          binner_last: (client_q == client_t'(WrBinner)) && (beats_left_q == beats_t'(1)),
          addr: burst_addr_q,
          last_beat: burst_beat_q
      };

  esn_fifo #(
      .entry_t(burst_t),
      .Depth  (ReadyDepth)
  ) u_ready (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .clear_i(core_all_clear_i),
      .push_i(burst_done_s0),
      .push_data_i(ready_push),
      .pop_i(aw_load_s0),
      .valid_o(),
      .head_o(ready_head),
      .full_o(),
      .count_o(ready_count)
  );

  // AW commit. From here the burst is issued, so its W beats are sent even during a flush.
  assign aw_load_s0 = ready_count != '0 && (!aw_valid_q || m_axi_awready_i) && !seq_dma_flush_i &&
      writes_out < (WriteOutWidth + 1)'(MaxWritesOutstanding);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_valid_q <= 1'b0;
      aw_addr_q  <= '0;
      aw_len_q   <= '0;
    end else if (core_all_clear_i) begin
      aw_valid_q <= 1'b0;
      aw_addr_q  <= '0;
      aw_len_q   <= '0;
    end else begin
      if (aw_load_s0) begin
        aw_valid_q <= 1'b1;
        aw_addr_q  <= ready_head.addr;
        aw_len_q   <= 8'(ready_head.last_beat);
      end else if (m_axi_awready_i) begin
        aw_valid_q <= 1'b0;
      end
    end
  end

  assign m_axi_awvalid_o = aw_valid_q;
  assign m_axi_awaddr_o  = aw_addr_q;
  assign m_axi_awlen_o   = aw_len_q;

  // W burst lengths and B addresses of committed bursts
  esn_fifo #(
      .entry_t(logic [BeatCountWidth-1:0]),
      .Depth  (MaxWritesOutstanding)
  ) u_w_bursts (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (core_all_clear_i),
      .push_i     (aw_load_s0),
      .push_data_i(ready_head.last_beat),
      .pop_i      (w_beat_s0 && w_last_s0),
      .valid_o    (),
      .head_o     (w_burst_last_beat),
      .full_o     (),
      .count_o    ()
  );

  esn_fifo #(
      .entry_t(b_entry_t),
      .Depth  (MaxWritesOutstanding)
  ) u_b_addrs (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (core_all_clear_i),
      .push_i     (aw_load_s0),
      .push_data_i('{addr: ready_head.addr, binner_last: ready_head.binner_last}),
      .pop_i      (b_beat_s0),
      .valid_o    (),
      .head_o     (b_head),
      .full_o     (),
      .count_o    (writes_out)
  );

  // W read from the buffer, at most three beats ahead of the output queue
  assign w_read_s0 = w_committed_q != '0 &&
      (out_count + (OutWidth + 1)'(w_read_s1)) <= (OutWidth + 1)'(OutDepth - 2);
  assign w_beat_s0 = out_count != '0 && m_axi_wready_i;
  assign w_last_s0 = w_beat_q == w_burst_last_beat;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_committed_q <= '0;
      w_read_s1 <= 1'b0;
      w_beat_q <= '0;
    end else if (core_all_clear_i) begin
      w_committed_q <= '0;
      w_read_s1 <= 1'b0;
      w_beat_q <= '0;
    end else begin
      w_committed_q <= w_committed_q +
          (aw_load_s0 ? (BufferWidth + 1)'(ready_head.last_beat) + 1'b1 : '0) -
          (BufferWidth + 1)'(w_read_s0);
      w_read_s1 <= w_read_s0;
      if (w_beat_s0) begin
        w_beat_q <= w_last_s0 ? '0 : w_beat_q + 1'b1;
      end
    end
  end

  esn_fifo #(
      .entry_t(entry_t),
      .Depth  (OutDepth)
  ) u_out (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (core_all_clear_i),
      .push_i     (w_read_s1),
      .push_data_i(buffer_read_data_s1),
      .pop_i      (w_beat_s0),
      .valid_o    (m_axi_wvalid_o),
      .head_o     (out_head),
      .full_o     (),
      .count_o    (out_count)
  );

  assign m_axi_wdata_o = out_head.data;
  assign m_axi_wstrb_o = out_head.strb;
  // The burst length queue's entries have no reset, so WLAST is gated to stay known without WVALID
  assign m_axi_wlast_o = m_axi_wvalid_o && w_last_s0;

  // B responses
  assign b_beat_s0 = m_axi_bvalid_i && b_ready_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_ready_q <= 1'b0;
    end else begin
      b_ready_q <= 1'b1;
    end
  end

  assign m_axi_bready_o = b_ready_q;
  assign write_error_o = b_beat_s0 && axi_resp_error(m_axi_bresp_i);
  assign write_error_addr_o = b_head.addr;
  assign write_binner_done_o = b_beat_s0 && b_head.binner_last;

  assign write_idle_o = writes_out == '0;
  assign write_pending_o = active_q || buffer_count_q != '0 || writes_out != '0;

endmodule
