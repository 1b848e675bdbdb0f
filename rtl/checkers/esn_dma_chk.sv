// Checks on the AXI4 master
module esn_dma_chk
  import esn_pkg::*;
(
    input logic                        clk_i,
    input logic                        rst_ni,
    input logic                        core_all_clear_i,
    input logic                        seq_dma_flush_i,
    input logic                        dma_seq_idle_o,
    input logic                        dma_seq_error_o,
    input logic  [ NumReadClients-1:0] dma_client_read_valid_o,
    input logic  [NumWriteClients-1:0] client_dma_write_data_valid_i,
    input logic  [NumWriteClients-1:0] dma_client_write_data_ready_o,
    input addr_t                       m_axi_araddr_o,
    input logic  [                7:0] m_axi_arlen_o,
    input logic  [                2:0] m_axi_arsize_o,
    input logic  [                1:0] m_axi_arburst_o,
    input logic                        m_axi_arvalid_o,
    input logic                        m_axi_arready_i,
    input logic                        m_axi_rlast_i,
    input logic                        m_axi_rvalid_i,
    input logic                        m_axi_rready_o,
    input addr_t                       m_axi_awaddr_o,
    input logic  [                7:0] m_axi_awlen_o,
    input logic  [                2:0] m_axi_awsize_o,
    input logic  [                1:0] m_axi_awburst_o,
    input logic                        m_axi_awvalid_o,
    input logic                        m_axi_awready_i,
    input beat_t                       m_axi_wdata_o,
    input strb_t                       m_axi_wstrb_o,
    input logic                        m_axi_wlast_o,
    input logic                        m_axi_wvalid_o,
    input logic                        m_axi_wready_i,
    input logic                        m_axi_bvalid_i,
    input logic                        m_axi_bready_o,
    // Read issue inside the DMA, for the weight limit and the grant order
    input logic                        read_issue_i,
    input logic                        read_issue_weight_i,
    input logic                        read_control_pending_i
);

  localparam int unsigned Depth = MaxReadsOutstanding;

  logic [7:0] ar_len_q[Depth];
  logic ar_weight_q[Depth];
  logic [$clog2(Depth)-1:0] len_write_q;
  logic [$clog2(Depth)-1:0] len_read_q;
  logic [$clog2(Depth)-1:0] weight_write_q;
  logic [$clog2(Depth)-1:0] weight_read_q;
  logic [7:0] r_beat_q;
  int unsigned reads_out_q;
  int unsigned weight_out_q;
  int unsigned writes_out_q;
  longint unsigned data_beats_q;
  longint unsigned aw_beats_q;
  int unsigned error_pulses_q;
  logic r_beat;
  logic r_burst_end;
  logic ar_new;
  logic aw_new;
  logic ar_waiting_q;
  logic aw_waiting_q;

  assign r_beat = m_axi_rvalid_i && m_axi_rready_o;
  assign r_burst_end = r_beat && r_beat_q == ar_len_q[len_read_q];
  assign ar_new = m_axi_arvalid_o && !ar_waiting_q;
  assign aw_new = m_axi_awvalid_o && !aw_waiting_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_waiting_q <= 1'b0;
      aw_waiting_q <= 1'b0;
    end else begin
      ar_waiting_q <= m_axi_arvalid_o && !m_axi_arready_i;
      aw_waiting_q <= m_axi_awvalid_o && !m_axi_awready_i;
    end
  end

  // Shadow counts
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      len_write_q <= '0;
      len_read_q <= '0;
      weight_write_q <= '0;
      weight_read_q <= '0;
      r_beat_q <= '0;
      reads_out_q <= 0;
      weight_out_q <= 0;
      writes_out_q <= 0;
      data_beats_q <= 0;
      aw_beats_q <= 0;
      error_pulses_q <= 0;
    end else if (core_all_clear_i) begin
      len_write_q <= '0;
      len_read_q <= '0;
      weight_write_q <= '0;
      weight_read_q <= '0;
      r_beat_q <= '0;
      reads_out_q <= 0;
      weight_out_q <= 0;
      writes_out_q <= 0;
      data_beats_q <= 0;
      aw_beats_q <= 0;
      error_pulses_q <= 0;
    end else begin
      if (m_axi_arvalid_o && m_axi_arready_i) begin
        ar_len_q[len_write_q] <= m_axi_arlen_o;
        len_write_q <= len_write_q + 1'b1;
      end
      if (read_issue_i) begin
        ar_weight_q[weight_write_q] <= read_issue_weight_i;
        weight_write_q <= weight_write_q + 1'b1;
      end
      if (r_beat) begin
        r_beat_q <= r_burst_end ? '0 : r_beat_q + 1'b1;
      end
      if (r_burst_end) begin
        len_read_q <= len_read_q + 1'b1;
        weight_read_q <= weight_read_q + 1'b1;
      end
      reads_out_q <= reads_out_q + int'(m_axi_arvalid_o && m_axi_arready_i) - int'(r_burst_end);
      weight_out_q <= weight_out_q + int'(read_issue_i && read_issue_weight_i) -
          int'(r_burst_end && ar_weight_q[weight_read_q]);
      writes_out_q <= writes_out_q + int'(m_axi_awvalid_o && m_axi_awready_i) -
          int'(m_axi_bvalid_i && m_axi_bready_o);
      data_beats_q <= data_beats_q + $countones(
          client_dma_write_data_valid_i & dma_client_write_data_ready_o
      );
      if (aw_new) aw_beats_q <= aw_beats_q + longint'(m_axi_awlen_o) + 1;
      if (dma_seq_error_o) error_pulses_q <= error_pulses_q + 1;
    end
  end

  // Reset levels. Simulation starts from random flop contents, and a flop whose synchronized
  // reset powers up low sees no reset edge, so it clears only on the first clock edge.
  bit first_edge_seen;

  initial first_edge_seen = 1'b0;

  always @(posedge clk_i) first_edge_seen <= 1'b1;

  reset_quiet :
  assert property (@(posedge clk_i) first_edge_seen && !rst_ni |->
                   !m_axi_arvalid_o && !m_axi_awvalid_o && !m_axi_wvalid_o && !m_axi_rready_o &&
                   !m_axi_bready_o)
  else $error("AXI handshake active in reset");

  // Handshake stability
  ar_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   m_axi_arvalid_o && !m_axi_arready_i |=>
                   m_axi_arvalid_o && $stable(
      m_axi_araddr_o
  ) && $stable(
      m_axi_arlen_o
  ))
  else $error("AR changed before it was accepted");

  aw_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   m_axi_awvalid_o && !m_axi_awready_i |=>
                   m_axi_awvalid_o && $stable(
      m_axi_awaddr_o
  ) && $stable(
      m_axi_awlen_o
  ))
  else $error("AW changed before it was accepted");

  w_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   m_axi_wvalid_o && !m_axi_wready_i |=>
                   m_axi_wvalid_o && $stable(
      m_axi_wdata_o
  ) && $stable(
      m_axi_wstrb_o
  ) && $stable(
      m_axi_wlast_o
  ))
  else $error("W changed before it was accepted");

  // Burst shape
  ar_shape :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   m_axi_arvalid_o |-> m_axi_arlen_o <= 8'd15 && m_axi_arsize_o == 3'd4 &&
                   m_axi_arburst_o == 2'b01 && m_axi_araddr_o[3:0] == 4'h0 &&
                   {1'b0, m_axi_araddr_o[11:4]} + {1'b0, m_axi_arlen_o} <= 9'd255)
  else $error("AR %h len %0d breaks the burst rules", m_axi_araddr_o, m_axi_arlen_o);

  aw_shape :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   m_axi_awvalid_o |-> m_axi_awlen_o <= 8'd15 && m_axi_awsize_o == 3'd4 &&
                   m_axi_awburst_o == 2'b01 && m_axi_awaddr_o[3:0] == 4'h0 &&
                   {1'b0, m_axi_awaddr_o[11:4]} + {1'b0, m_axi_awlen_o} <= 9'd255)
  else $error("AW %h len %0d breaks the burst rules", m_axi_awaddr_o, m_axi_awlen_o);

  // The slave must mark the last beat where the burst ends
  r_last_in_place :
  assert property (@(posedge clk_i) disable iff (!rst_ni || core_all_clear_i)
                   r_beat |-> m_axi_rlast_i == r_burst_end)
  else $error("RLAST does not match ARLEN");

  // Outstanding limits
  read_limit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) reads_out_q <= MaxReadsOutstanding)
  else $error("%0d reads outstanding", reads_out_q);

  weight_limit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) weight_out_q <= MaxWeightReadsOutstanding)
  else $error("%0d weight reads outstanding", weight_out_q);

  // Descriptor, row pointer, mask and window reads go ahead of weight reads
  control_before_weights :
  assert property (@(posedge clk_i) disable iff (!rst_ni || core_all_clear_i)
                   read_issue_i && read_issue_weight_i |-> !read_control_pending_i)
  else $error("weight read granted while a control read waits");

  // An AW may only cover beats that clients have already handed over
  aw_after_data :
  assert property (@(posedge clk_i) disable iff (!rst_ni || core_all_clear_i)
                   aw_new |-> aw_beats_q + longint'(m_axi_awlen_o) + 1 <= data_beats_q)
  else $error("AW issued before its data was buffered");

  // Flush
  flush_no_new_ar :
  assert property (@(posedge clk_i) disable iff (!rst_ni) seq_dma_flush_i && $past(
      seq_dma_flush_i
  ) |-> !ar_new && !aw_new)
  else $error("new burst issued during a flush");

  flush_drops_reads :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   seq_dma_flush_i |-> dma_client_read_valid_o == '0)
  else $error("read data delivered during a flush");

  read_one_hot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(dma_client_read_valid_o))
  else $error("read data to several clients");

  idle_means_quiet :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   dma_seq_idle_o |-> reads_out_q == 0 && writes_out_q == 0 && !m_axi_arvalid_o &&
                   !m_axi_awvalid_o && !m_axi_wvalid_o)
  else $error("idle with a burst outstanding");

  single_error :
  assert property (@(posedge clk_i) disable iff (!rst_ni || core_all_clear_i)
                   dma_seq_error_o |-> error_pulses_q == 0)
  else $error("second error pulse before a clear");

endmodule
