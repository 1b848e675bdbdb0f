// Read side of the AXI4 master.
// Each client's request is held in its own register and cut into INCR bursts of up to 16 beats
// that stay inside a 4 KB page. Clients are granted one burst at a time. The descriptor, row
// pointer, mask and window clients go first, by round robin among themselves, and the four weight
// clients take the remaining grants by their own round robin. A route FIFO in AR order steers the
// in-order R beats back to their client.
module esn_dma_read
  import esn_pkg::*;
(
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic                          core_all_clear_i,
    input  logic                          seq_dma_flush_i,
    output logic                          read_idle_o,
    output logic                          read_error_o,
    output addr_t                         read_error_addr_o,
    // Clients
    input  logic     [NumReadClients-1:0] client_dma_read_req_valid_i,
    output logic     [NumReadClients-1:0] dma_client_read_req_ready_o,
    input  dma_req_t [NumReadClients-1:0] client_dma_read_req_i,
    output logic     [NumReadClients-1:0] dma_client_read_valid_o,
    output logic                          dma_client_read_last_o,
    output beat_t                         dma_client_read_data_o,
    // AXI AR and R
    output addr_t                         m_axi_araddr_o,
    output logic     [               7:0] m_axi_arlen_o,
    output logic                          m_axi_arvalid_o,
    input  logic                          m_axi_arready_i,
    input  beat_t                         m_axi_rdata_i,
    input  logic     [               1:0] m_axi_rresp_i,
    input  logic                          m_axi_rvalid_i,
    output logic                          m_axi_rready_o
);

  localparam int unsigned ClientWidth = $clog2(NumReadClients);
  localparam int unsigned BeatCountWidth = $clog2(MaxBurstBeats);
  localparam int unsigned OutstandingWidth = $clog2(MaxReadsOutstanding) + 1;
  localparam int unsigned WeightOutstandingWidth = $clog2(MaxWeightReadsOutstanding) + 1;
  localparam int unsigned FirstWeightClient = int'(RdWeight0);
  localparam int unsigned ClassClients = FirstWeightClient;
  localparam int unsigned ClassWidth = $clog2(ClassClients);

  typedef logic [ClientWidth-1:0] client_t;
  typedef logic [DmaLenWidth-1:0] beats_t;

  typedef struct packed {
    client_t client;
    logic request_last;
    logic [BeatCountWidth-1:0] last_beat;
    addr_t addr;
  } route_t;

  function automatic logic is_weight_client(int unsigned client);
    return client >= FirstWeightClient;
  endfunction

  logic [NumReadClients-1:0] pending_q;
  addr_t [NumReadClients-1:0] next_addr_q;
  beats_t [NumReadClients-1:0] beats_left_q;
  burst_beats_t [NumReadClients-1:0] burst_beats_s0;
  logic [NumReadClients-1:0] eligible_s0;

  logic [OutstandingWidth-1:0] reads_out;
  logic [WeightOutstandingWidth-1:0] weight_out_q;
  logic [ClassWidth-1:0] control_priority_q;
  logic [ClassWidth-1:0] weight_priority_q;
  logic control_grant_valid;
  logic [ClassWidth-1:0] control_grant;
  logic weight_grant_valid;
  logic [ClassWidth-1:0] weight_grant;

  logic grant_valid_s0;
  client_t grant_client_s0;
  logic ar_load_s0;

  logic ar_valid_q;
  addr_t ar_addr_q;
  logic [7:0] ar_len_q;

  route_t route_push;
  route_t route_head;
  logic route_pop;
  logic [BeatCountWidth-1:0] beat_q;
  logic r_ready_q;
  logic r_beat_s0;
  logic r_burst_end_s0;

  logic r_valid_s1;
  logic r_error_s1;
  logic r_last_s1;
  client_t r_client_s1;
  addr_t r_addr_s1;
  beat_t r_data_s1;

  // Burst candidates
  always_comb begin
    for (int client = 0; client < NumReadClients; client++) begin
      burst_beats_s0[client] = burst_beats(next_addr_q[client][11:4], beats_left_q[client]);
      eligible_s0[client] = pending_q[client] &&
          (!is_weight_client(client) ||
           weight_out_q < WeightOutstandingWidth'(MaxWeightReadsOutstanding));
    end
  end

  // Class round robins. Control reads are few and bounded (a descriptor, a pass's row pointer
  // tables, a tile's masks, two windows in flight), and the first pair of a layer waits on all of
  // them, so they win over the weight stream.
  always_comb begin
    control_grant_valid = 1'b0;
    control_grant = control_priority_q;
    weight_grant_valid = 1'b0;
    weight_grant = weight_priority_q;
    for (int step = 0; step < ClassClients; step++) begin
      logic [ClassWidth-1:0] control_candidate;
      logic [ClassWidth-1:0] weight_candidate;
      control_candidate = control_priority_q + ClassWidth'(step);
      weight_candidate  = weight_priority_q + ClassWidth'(step);
      if (!control_grant_valid && eligible_s0[client_t'(control_candidate)]) begin
        control_grant_valid = 1'b1;
        control_grant = control_candidate;
      end
      if (!weight_grant_valid &&
          eligible_s0[client_t'(FirstWeightClient)+client_t'(weight_candidate)]) begin
        weight_grant_valid = 1'b1;
        weight_grant = weight_candidate;
      end
    end
  end

  assign grant_valid_s0 = control_grant_valid || weight_grant_valid;
  assign grant_client_s0 = control_grant_valid ? client_t'(control_grant)
      : client_t'(FirstWeightClient) + client_t'(weight_grant);

  // The AR register reloads in the cycle it is accepted. That puts arready on the enable path of
  // the client registers, but it keeps one AR per cycle without a queue that would go on issuing
  // during a flush.
  assign ar_load_s0 = grant_valid_s0 && (!ar_valid_q || m_axi_arready_i) && !seq_dma_flush_i &&
      reads_out < OutstandingWidth'(MaxReadsOutstanding);

  // Client requests
  always_comb begin
    for (int client = 0; client < NumReadClients; client++) begin
      dma_client_read_req_ready_o[client] = !pending_q[client] && !seq_dma_flush_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= '0;
      next_addr_q <= '0;
      beats_left_q <= '0;
    end else if (core_all_clear_i) begin
      pending_q <= '0;
      next_addr_q <= '0;
      beats_left_q <= '0;
    end else begin
      for (int client = 0; client < NumReadClients; client++) begin
        if (client_dma_read_req_valid_i[client] && dma_client_read_req_ready_o[client]) begin
          pending_q[client] <= client_dma_read_req_i[client].beats != '0;
          next_addr_q[client] <= {client_dma_read_req_i[client].addr[AddrWidth-1:4], 4'h0};
          beats_left_q[client] <= client_dma_read_req_i[client].beats;
        end else if (ar_load_s0 && grant_client_s0 == client_t'(client)) begin
          pending_q[client] <= beats_left_q[client] != beats_t'(burst_beats_s0[client]);
          next_addr_q[client] <= next_addr_q[client] + AddrWidth'({burst_beats_s0[client], 4'h0});
          beats_left_q[client] <= beats_left_q[client] - beats_t'(burst_beats_s0[client]);
        end
      end
    end
  end

  // AR channel
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_valid_q <= 1'b0;
      ar_addr_q <= '0;
      ar_len_q <= '0;
      control_priority_q <= '0;
      weight_priority_q <= '0;
    end else if (core_all_clear_i) begin
      ar_valid_q <= 1'b0;
      ar_addr_q <= '0;
      ar_len_q <= '0;
      control_priority_q <= '0;
      weight_priority_q <= '0;
    end else begin
      if (ar_load_s0) begin
        ar_valid_q <= 1'b1;
        ar_addr_q  <= next_addr_q[grant_client_s0];
        ar_len_q   <= 8'(burst_beats_s0[grant_client_s0] - burst_beats_t'(1));
        if (control_grant_valid) begin
          control_priority_q <= control_grant + 1'b1;
        end else begin
          weight_priority_q <= weight_grant + 1'b1;
        end
      end else if (m_axi_arready_i) begin
        ar_valid_q <= 1'b0;
      end
    end
  end

  assign m_axi_arvalid_o = ar_valid_q;
  assign m_axi_araddr_o = ar_addr_q;
  assign m_axi_arlen_o = ar_len_q;

  // Route FIFO, one entry per burst in AR order
  assign route_push = '{
          client: grant_client_s0,
          request_last: beats_left_q[grant_client_s0] == beats_t'(burst_beats_s0[grant_client_s0]),
          last_beat: BeatCountWidth'(burst_beats_s0[grant_client_s0] - burst_beats_t'(1)),
          addr: next_addr_q[grant_client_s0]
      };
  assign route_pop = r_beat_s0 && r_burst_end_s0;

  esn_fifo #(
      .entry_t(route_t),
      .Depth  (MaxReadsOutstanding)
  ) u_routes (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (core_all_clear_i),
      .push_i     (ar_load_s0),
      .push_data_i(route_push),
      .pop_i      (route_pop),
      .valid_o    (),
      .head_o     (route_head),
      .full_o     (),
      .count_o    (reads_out)
  );

  assign r_beat_s0 = m_axi_rvalid_i && r_ready_q;
  assign r_burst_end_s0 = beat_q == route_head.last_beat;

  // Outstanding bursts
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_q <= '0;
      weight_out_q <= '0;
    end else if (core_all_clear_i) begin
      beat_q <= '0;
      weight_out_q <= '0;
    end else begin
      if (r_beat_s0) begin
        beat_q <= r_burst_end_s0 ? '0 : beat_q + BeatCountWidth'(1);
      end
      weight_out_q <= weight_out_q + WeightOutstandingWidth'(ar_load_s0 && is_weight_client(
          int'(grant_client_s0)
      )) - WeightOutstandingWidth'(route_pop && is_weight_client(
          int'(route_head.client)
      ));
    end
  end

  // rready is held high once out of reset because clients never push back
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_ready_q <= 1'b0;
    end else begin
      r_ready_q <= 1'b1;
    end
  end

  assign m_axi_rready_o = r_ready_q;

  // R beat register
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_valid_s1  <= 1'b0;
      r_error_s1  <= 1'b0;
      r_last_s1   <= 1'b0;
      r_client_s1 <= '0;
      r_addr_s1   <= '0;
    end else if (core_all_clear_i) begin
      r_valid_s1  <= 1'b0;
      r_error_s1  <= 1'b0;
      r_last_s1   <= 1'b0;
      r_client_s1 <= '0;
      r_addr_s1   <= '0;
    end else begin
      r_valid_s1 <= r_beat_s0;
      if (r_beat_s0) begin
        r_error_s1  <= axi_resp_error(m_axi_rresp_i);
        r_last_s1   <= r_burst_end_s0 && route_head.request_last;
        r_client_s1 <= route_head.client;
        r_addr_s1   <= route_head.addr;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (r_beat_s0) begin
      r_data_s1 <= m_axi_rdata_i;
    end
  end

  // Client return, dropped while flushing
  always_comb begin
    for (int client = 0; client < NumReadClients; client++) begin
      dma_client_read_valid_o[client] = r_valid_s1 && !seq_dma_flush_i &&
          r_client_s1 == client_t'(client);
    end
  end

  assign dma_client_read_last_o = r_last_s1;
  assign dma_client_read_data_o = r_data_s1;

  assign read_error_o = r_valid_s1 && r_error_s1;
  assign read_error_addr_o = r_addr_s1;
  assign read_idle_o = reads_out == '0 && !r_valid_s1;

endmodule
