// Unit testbench of esn_dma with an AXI slave memory model and random clients
module tb_dma;
  import esn_pkg::*;

  localparam int unsigned MaxCycles = 3_000_000;
  localparam int unsigned PhaseCycles = 600_000;
  localparam int unsigned ReadRegionBeats = 32'h000F_0000;
  localparam logic [31:0] WriteRegionBase = 32'h8000_0000;
  localparam int unsigned FairnessBound = NumReadClients;

  typedef struct {
    logic [31:0] addr;
    int unsigned beats;
  } request_t;

  typedef struct {
    logic [31:0] addr;
    int unsigned last_beat;
    longint unsigned ready_cycle;
  } burst_t;

  typedef struct {
    logic [127:0] data;
    logic [15:0] strb;
    logic last;
  } wbeat_t;

  typedef struct {
    logic [1:0] resp;
    logic [31:0] addr;
    longint unsigned ready_cycle;
  } bresp_t;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  logic core_all_clear = 1'b0;
  logic flush = 1'b0;
  logic flush_before = 1'b0;
  logic [NumReadClients-1:0] read_held = '0;
  longint unsigned cycle = 0;
  int unsigned errors = 0;

  // DUT ports
  logic dma_seq_idle;
  logic dma_seq_writes_pending;
  logic dma_seq_error;
  logic dma_seq_error_write;
  addr_t dma_seq_error_addr;
  logic dma_seq_held_error;
  addr_t dma_seq_held_error_addr;
  logic [NumReadClients-1:0] rd_req_valid;
  logic [NumReadClients-1:0] rd_req_ready;
  dma_req_t [NumReadClients-1:0] rd_req;
  logic [NumReadClients-1:0] rd_valid;
  logic rd_last;
  beat_t rd_data;
  logic [NumWriteClients-1:0] wr_req_valid;
  logic [NumWriteClients-1:0] wr_req_ready;
  dma_req_t [NumWriteClients-1:0] wr_req;
  logic [NumWriteClients-1:0] wr_data_valid;
  logic [NumWriteClients-1:0] wr_data_ready;
  dma_wdata_t [NumWriteClients-1:0] wr_data;
  logic [3:0] arid;
  addr_t araddr;
  logic [7:0] arlen;
  logic [2:0] arsize;
  logic [1:0] arburst;
  logic arvalid;
  logic arready;
  beat_t rdata;
  logic [1:0] rresp;
  logic rlast;
  logic rvalid;
  logic rready;
  logic [3:0] awid;
  addr_t awaddr;
  logic [7:0] awlen;
  logic [2:0] awsize;
  logic [1:0] awburst;
  logic awvalid;
  logic awready;
  beat_t wdata;
  strb_t wstrb;
  logic wlast;
  logic wvalid;
  logic wready;
  logic [1:0] bresp;
  logic bvalid;
  logic bready;

  esn_dma u_dut (
      .clk_i                        (clk),
      .rst_ni                       (rst_n),
      .core_all_clear_i             (core_all_clear),
      .seq_dma_flush_i              (flush),
      .dma_seq_idle_o               (dma_seq_idle),
      .dma_seq_writes_pending_o     (dma_seq_writes_pending),
      .dma_seq_error_o              (dma_seq_error),
      .dma_seq_error_write_o        (dma_seq_error_write),
      .dma_seq_error_addr_o         (dma_seq_error_addr),
      .seq_dma_read_held_i          (read_held),
      .dma_seq_held_error_o         (dma_seq_held_error),
      .dma_seq_held_error_addr_o    (dma_seq_held_error_addr),
      .client_dma_read_req_valid_i  (rd_req_valid),
      .dma_client_read_req_ready_o  (rd_req_ready),
      .client_dma_read_req_i        (rd_req),
      .dma_client_read_valid_o      (rd_valid),
      .dma_client_read_last_o       (rd_last),
      .dma_client_read_data_o       (rd_data),
      .client_dma_write_req_valid_i (wr_req_valid),
      .dma_client_write_req_ready_o (wr_req_ready),
      .client_dma_write_req_i       (wr_req),
      .client_dma_write_data_valid_i(wr_data_valid),
      .dma_client_write_data_ready_o(wr_data_ready),
      .client_dma_write_data_i      (wr_data),
      .m_axi_arid_o                 (arid),
      .m_axi_araddr_o               (araddr),
      .m_axi_arlen_o                (arlen),
      .m_axi_arsize_o               (arsize),
      .m_axi_arburst_o              (arburst),
      .m_axi_arvalid_o              (arvalid),
      .m_axi_arready_i              (arready),
      .m_axi_rid_i                  (4'h0),
      .m_axi_rdata_i                (rdata),
      .m_axi_rresp_i                (rresp),
      .m_axi_rlast_i                (rlast),
      .m_axi_rvalid_i               (rvalid),
      .m_axi_rready_o               (rready),
      .m_axi_awid_o                 (awid),
      .m_axi_awaddr_o               (awaddr),
      .m_axi_awlen_o                (awlen),
      .m_axi_awsize_o               (awsize),
      .m_axi_awburst_o              (awburst),
      .m_axi_awvalid_o              (awvalid),
      .m_axi_awready_i              (awready),
      .m_axi_wdata_o                (wdata),
      .m_axi_wstrb_o                (wstrb),
      .m_axi_wlast_o                (wlast),
      .m_axi_wvalid_o               (wvalid),
      .m_axi_wready_i               (wready),
      .m_axi_bid_i                  (4'h0),
      .m_axi_bresp_i                (bresp),
      .m_axi_bvalid_i               (bvalid),
      .m_axi_bready_o               (bready)
  );

  always #1 clk = ~clk;

  function automatic int unsigned urange(int unsigned low, int unsigned high);
    return low + ($urandom % (high - low + 1));
  endfunction

  function automatic logic [127:0] background(logic [31:0] addr);
    logic [31:0] mixed;
    mixed = addr * 32'h9E37_79B1;
    return {mixed ^ 32'h5bd1_e995, addr, ~mixed, mixed + addr};
  endfunction

  function automatic logic crosses_page(logic [31:0] addr, int unsigned last_beat);
    return (addr >> 12) != ((addr + 32'(last_beat * 16)) >> 12);
  endfunction

  task automatic fail(string message);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, message);
  endtask

  // Scenario knobs, set per phase
  int unsigned read_requests_left[NumReadClients];
  int unsigned write_requests_left[NumWriteClients];
  int unsigned long_percent = 10;
  int unsigned page_percent = 20;
  int unsigned ready_percent = 70;
  int unsigned gap_percent = 20;
  int unsigned max_latency = 300;
  int unsigned read_error_beat = 0;
  int unsigned read_error_beat2 = 0;
  int unsigned write_error_burst = 0;
  int unsigned write_error_burst2 = 0;

  // Slave state
  burst_t ar_queue[$];
  burst_t aw_queue[$];
  wbeat_t w_queue[$];
  bresp_t b_queue[$];
  int unsigned r_beat = 0;
  int unsigned r_beats_returned = 0;
  int unsigned b_returned = 0;
  int unsigned reads_outstanding = 0;
  int unsigned weight_outstanding = 0;
  int unsigned writes_outstanding = 0;
  logic [7:0] memory_bytes[logic [31:0]];
  logic [31:0] first_read_error_addr;
  logic first_read_error_seen;
  logic [31:0] first_write_error_addr;
  logic first_write_error_seen;
  logic ar_hold;
  logic [31:0] ar_held_addr;
  logic [7:0] ar_held_len;
  logic aw_hold;
  logic [31:0] aw_held_addr;
  logic [7:0] aw_held_len;
  logic w_hold;
  wbeat_t w_held;
  logic [31:0] b_addr_presented;
  longint unsigned error_response_cycle;
  logic [31:0] first_free_error_addr;
  logic first_free_error_seen;
  logic [31:0] held_errors_due[$];
  longint unsigned held_error_cycles[$];
  int unsigned held_error_pulses = 0;
  int unsigned held_pulses_total = 0;
  logic require_writes = 1'b1;

  // Expected write bytes: value and whether the byte must have been written
  logic [7:0] expect_bytes[logic [31:0]];
  logic expect_required[logic [31:0]];
  logic [31:0] write_next_addr = WriteRegionBase;

  // Client state
  request_t read_pending[NumReadClients][$];
  logic [31:0] read_beat_addr[NumReadClients];
  int unsigned read_beat_index[NumReadClients];
  int unsigned fairness_count[NumReadClients];
  logic fairness_waiting[NumReadClients];
  request_t write_active[NumWriteClients];
  logic write_in_data[NumWriteClients];
  int unsigned write_beat_index[NumWriteClients];
  longint unsigned data_beats_accepted = 0;
  longint unsigned aw_beats_issued = 0;
  int unsigned error_pulses = 0;
  logic error_write_seen;
  logic [31:0] error_addr_seen;

  function automatic int unsigned request_beats();
    int unsigned roll;
    roll = urange(0, 99);
    if (roll < long_percent) return urange(129, 700);
    if (roll < 40) return urange(17, 128);
    return urange(1, 16);
  endfunction

  function automatic logic [31:0] read_address(int unsigned client, int unsigned beats);
    logic [31:0] base;
    int unsigned beat;
    base = 32'h0100_0000 * (client + 1);
    beat = urange(0, ReadRegionBeats - beats - 1);
    // Start close to a page end now and then
    if (urange(0, 99) < page_percent) beat = (beat | 32'hFF) - urange(0, 17);
    return base + 32'(beat * 16);
  endfunction

  function automatic logic [31:0] write_address(int unsigned beats);
    logic [31:0] addr;
    if (urange(0, 99) < page_percent) begin
      logic [31:0] near_end;
      near_end = ((write_next_addr >> 12) << 12) + 32'h1000 - 32'(urange(1, 18) * 16);
      write_next_addr = near_end >= write_next_addr ? near_end : near_end + 32'h1000;
    end else begin
      write_next_addr += 32'(urange(0, 5) * 16);
    end
    addr = write_next_addr;
    write_next_addr += 32'(beats * 16);
    return addr;
  endfunction

  function automatic logic clients_done();
    for (int client = 0; client < NumReadClients; client++) begin
      if (read_requests_left[client] != 0 || rd_req_valid[client] || read_pending[client].size() != 0)
        return 1'b0;
    end
    for (int client = 0; client < NumWriteClients; client++) begin
      if (write_requests_left[client] != 0 || wr_req_valid[client] || write_in_data[client])
        return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic logic slave_empty();
    return ar_queue.size() == 0 && aw_queue.size() == 0 && w_queue.size() == 0 &&
        b_queue.size() == 0 && reads_outstanding == 0 && writes_outstanding == 0;
  endfunction

  task automatic reset_clients();
    for (int client = 0; client < NumReadClients; client++) begin
      read_pending[client].delete();
      read_requests_left[client] = 0;
      read_beat_index[client] = 0;
      fairness_waiting[client] = 1'b0;
      rd_req_valid[client] = 1'b0;
    end
    for (int client = 0; client < NumWriteClients; client++) begin
      write_in_data[client] = 1'b0;
      write_requests_left[client] = 0;
      wr_req_valid[client] = 1'b0;
      wr_data_valid[client] = 1'b0;
    end
    data_beats_accepted = 0;
    aw_beats_issued = 0;
  endtask

  // Reset levels
  always @(posedge clk) begin
    if (!rst_n) begin
      if (arvalid || awvalid || wvalid || rready || bready)
        fail("AXI handshake signal active in reset");
    end
  end

  // AR channel
  always @(posedge clk) begin
    if (rst_n) begin
      if (ar_hold && !(arvalid && araddr == ar_held_addr && arlen == ar_held_len))
        fail("AR changed before it was accepted");
      if (arvalid) begin
        if (arid != 0 || arsize != 3'd4 || arburst != 2'b01) fail("AR attribute");
        if (arlen > 15) fail($sformatf("arlen %0d", arlen));
        if (araddr[3:0] != 0) fail("AR misaligned");
        if (crosses_page(araddr, arlen))
          fail($sformatf("AR %h len %0d crosses 4 KB", araddr, arlen));
      end
      if (arvalid && arready) begin
        int unsigned client;
        burst_t burst;
        burst.addr = araddr;
        burst.last_beat = arlen;
        burst.ready_cycle = cycle + urange(1, max_latency);
        if (ar_queue.size() != 0 && ar_queue[$].ready_cycle > burst.ready_cycle)
          burst.ready_cycle = ar_queue[$].ready_cycle;
        ar_queue.push_back(burst);
        reads_outstanding++;
        client = (araddr >> 24) - 1;
        if (client >= int'(RdWeight0) && client < NumReadClients) weight_outstanding++;
        if (reads_outstanding > MaxReadsOutstanding) fail("more than 16 reads outstanding");
        if (weight_outstanding > MaxWeightReadsOutstanding)
          fail("more than 12 weight reads outstanding");
        if (flush_before && !ar_hold) fail("new AR during flush");
        // Round robin: every other waiting client gains one
        for (int other = 0; other < NumReadClients; other++) begin
          if (other == int'(client)) fairness_waiting[other] = 1'b0;
          else if (fairness_waiting[other]) begin
            fairness_count[other]++;
            if (fairness_count[other] > FairnessBound)
              fail($sformatf("read client %0d starved", other));
          end
        end
      end else if (arvalid && flush_before && !ar_hold) begin
        fail("new AR during flush");
      end
      ar_hold <= arvalid && !arready;
      ar_held_addr <= araddr;
      ar_held_len <= arlen;
      arready <= urange(0, 99) < ready_percent;
    end else begin
      ar_hold <= 1'b0;
      arready <= 1'b0;
    end
  end

  // R channel, in AR order
  always @(posedge clk) begin
    if (rst_n) begin
      if (rvalid && rready) begin
        if (rresp[1] && !first_read_error_seen) begin
          first_read_error_seen = 1'b1;
          first_read_error_addr = ar_queue[0].addr;
          error_response_cycle  = cycle;
        end
        // An error beat of a held client is owed as a held error, the first one of any other
        // client as the reported error
        if (rresp[1]) begin
          if (read_held[(ar_queue[0].addr>>24)-1]) begin
            held_errors_due.push_back(ar_queue[0].addr);
            held_error_cycles.push_back(cycle);
          end else if (!first_free_error_seen) begin
            first_free_error_seen = 1'b1;
            first_free_error_addr = ar_queue[0].addr;
            error_response_cycle  = cycle;
          end
        end
        if (r_beat == ar_queue[0].last_beat) begin
          int unsigned client;
          client = (ar_queue[0].addr >> 24) - 1;
          void'(ar_queue.pop_front());
          reads_outstanding--;
          if (client >= int'(RdWeight0) && client < NumReadClients) weight_outstanding--;
          r_beat = 0;
        end else begin
          r_beat++;
        end
        r_beats_returned++;
      end
      if (!rvalid || rready) begin
        if (ar_queue.size() != 0 && ar_queue[0].ready_cycle <= cycle && urange(
                0, 99
            ) >= gap_percent) begin
          int unsigned beat_number;
          beat_number = r_beats_returned + 1;
          rvalid <= 1'b1;
          rdata  <= background(ar_queue[0].addr + 32'(r_beat * 16));
          rlast  <= r_beat == ar_queue[0].last_beat;
          rresp  <= 2'b00;
          if (beat_number == read_error_beat || beat_number == read_error_beat2)
            rresp <= urange(0, 1) ? 2'b10 : 2'b11;
        end else begin
          rvalid <= 1'b0;
        end
      end
    end else begin
      rvalid <= 1'b0;
      rlast  <= 1'b0;
      rresp  <= 2'b00;
      rdata  <= '0;
    end
  end

  // AW, W and B channels
  always @(posedge clk) begin
    if (rst_n) begin
      if (awvalid) begin
        if (awid != 0 || awsize != 3'd4 || awburst != 2'b01) fail("AW attribute");
        if (awlen > 15) fail($sformatf("awlen %0d", awlen));
        if (awaddr[3:0] != 0) fail("AW misaligned");
        if (crosses_page(awaddr, awlen))
          fail($sformatf("AW %h len %0d crosses 4 KB", awaddr, awlen));
        if (awaddr < WriteRegionBase) fail("write outside the write region");
        if (!aw_hold) begin
          aw_beats_issued += awlen + 1;
          if (aw_beats_issued > data_beats_accepted) fail("AW before its data was buffered");
          if (flush_before) fail("new AW during flush");
        end
      end
      if (awvalid && awready) begin
        burst_t burst;
        burst.addr = awaddr;
        burst.last_beat = awlen;
        burst.ready_cycle = 0;
        aw_queue.push_back(burst);
        writes_outstanding++;
      end
      if (wvalid && wready) begin
        w_queue.push_back('{data: wdata, strb: wstrb, last: wlast});
      end
      // Complete a burst once its AW and all its W beats are in
      if (aw_queue.size() != 0 && w_queue.size() > aw_queue[0].last_beat) begin
        burst_t burst;
        logic   error_here;
        burst = aw_queue.pop_front();
        for (int beat = 0; beat <= int'(burst.last_beat); beat++) begin
          wbeat_t w;
          w = w_queue.pop_front();
          if (w.last != (beat == int'(burst.last_beat))) fail("wlast misplaced");
          for (int byte_index = 0; byte_index < 16; byte_index++) begin
            if (w.strb[byte_index]) begin
              logic [31:0] byte_addr;
              byte_addr = burst.addr + 32'(beat * 16 + byte_index);
              memory_bytes[byte_addr] = w.data[byte_index*8+:8];
            end
          end
        end
        b_returned++;
        error_here = b_returned == write_error_burst || b_returned == write_error_burst2;
        b_queue.push_back('{resp: error_here ? (urange(0, 1) ? 2'b10 : 2'b11) : 2'b00,
                          addr: burst.addr, ready_cycle: cycle + urange(1, max_latency)});
      end
      if (bvalid && bready) begin
        writes_outstanding--;
        if (bresp[1] && !first_write_error_seen) begin
          first_write_error_seen = 1'b1;
          first_write_error_addr = b_addr_presented;
          error_response_cycle   = cycle;
        end
      end
      if (!bvalid || bready) begin
        if (b_queue.size() != 0 && b_queue[0].ready_cycle <= cycle && urange(
                0, 99
            ) >= gap_percent) begin
          bresp_t response;
          response = b_queue.pop_front();
          bvalid <= 1'b1;
          bresp <= response.resp;
          b_addr_presented <= response.addr;
        end else begin
          bvalid <= 1'b0;
        end
      end
      if (aw_hold && !(awvalid && awaddr == aw_held_addr && awlen == aw_held_len))
        fail("AW changed before it was accepted");
      if (w_hold && !(wvalid && wdata == w_held.data && wstrb == w_held.strb && wlast == w_held.last))
        fail("W changed before it was accepted");
      aw_held_addr <= awaddr;
      aw_held_len <= awlen;
      w_hold <= wvalid && !wready;
      w_held <= '{data: wdata, strb: wstrb, last: wlast};
      aw_hold <= awvalid && !awready;
      awready <= urange(0, 99) < ready_percent;
      wready <= urange(0, 99) < ready_percent;
    end else begin
      aw_hold <= 1'b0;
      w_hold  <= 1'b0;
      awready <= 1'b0;
      wready  <= 1'b0;
      bvalid  <= 1'b0;
      bresp   <= 2'b00;
    end
  end

  // Read clients
  always @(posedge clk) begin
    if (rst_n) begin
      if ($countones(rd_valid) > 1) fail("read valid not one-hot");
      if (flush && rd_valid != 0) fail("read data delivered during flush");
      if (flush && rd_req_ready != 0) fail("read request accepted during flush");
      for (int client = 0; client < NumReadClients; client++) begin
        if (rd_valid[client]) begin
          if (read_pending[client].size() == 0) begin
            fail($sformatf("read data for idle client %0d", client));
          end else begin
            request_t request;
            logic [31:0] beat_addr;
            request   = read_pending[client][0];
            beat_addr = request.addr + 32'(read_beat_index[client] * 16);
            if (rd_data !== background(beat_addr))
              fail($sformatf("client %0d beat %h data mismatch", client, beat_addr));
            if (rd_last != (read_beat_index[client] == request.beats - 1))
              fail($sformatf(
                   "client %0d last flag wrong at beat %0d of %0d",
                   client,
                   read_beat_index[client],
                   request.beats
                   ));
            if (read_beat_index[client] == request.beats - 1) begin
              void'(read_pending[client].pop_front());
              read_beat_index[client] = 0;
            end else begin
              read_beat_index[client]++;
            end
          end
        end
        if (rd_req_valid[client] && rd_req_ready[client]) begin
          read_pending[client].push_back('{addr: rd_req[client].addr, beats: rd_req[client].beats
                                         });
          if (client < int'(RdWeight0)) begin
            fairness_waiting[client] = 1'b1;
            fairness_count[client]   = 0;
          end
          rd_req_valid[client] <= 1'b0;
        end else if (!rd_req_valid[client] && read_requests_left[client] != 0 && urange(
                0, 99
            ) < 30) begin
          int unsigned beats;
          beats = request_beats();
          if (read_requests_left[client] == 1 && client == int'(RdWindow) && long_percent != 0)
            beats = 4095;
          rd_req_valid[client] <= 1'b1;
          rd_req[client] <= '{addr: read_address(client, beats), beats: DmaLenWidth'(beats)};
          read_requests_left[client]--;
        end
      end
    end
  end

  // Write clients: a request, then its data beats with random gaps
  always @(posedge clk) begin
    if (rst_n) begin
      if (flush && wr_req_ready != 0) fail("write request accepted during flush");
      for (int client = 0; client < NumWriteClients; client++) begin
        if (wr_data_valid[client] && wr_data_ready[client]) begin
          for (int byte_index = 0; byte_index < 16; byte_index++) begin
            if (wr_data[client].strb[byte_index]) begin
              logic [31:0] byte_addr;
              byte_addr = write_active[client].addr + 32'(write_beat_index[client] * 16 + byte_index);
              expect_bytes[byte_addr] = wr_data[client].data[byte_index*8+:8];
              expect_required[byte_addr] = require_writes;
            end
          end
          data_beats_accepted++;
          write_beat_index[client]++;
          if (write_beat_index[client] == write_active[client].beats) write_in_data[client] = 1'b0;
        end
        if (wr_req_valid[client] && wr_req_ready[client]) begin
          write_active[client] = '{addr: wr_req[client].addr, beats: wr_req[client].beats};
          write_in_data[client] = 1'b1;
          write_beat_index[client] = 0;
          wr_req_valid[client] <= 1'b0;
        end else if (!wr_req_valid[client] && !write_in_data[client] &&
                     write_requests_left[client] != 0 && urange(
                0, 99
            ) < 20) begin
          int unsigned beats;
          beats = request_beats();
          if (beats > 300) beats = beats / 3;
          wr_req_valid[client] <= 1'b1;
          wr_req[client] <= '{addr: write_address(beats), beats: DmaLenWidth'(beats)};
          write_requests_left[client]--;
        end
        if (!write_in_data[client]) begin
          wr_data_valid[client] <= 1'b0;
        end else if (!wr_data_valid[client] || wr_data_ready[client]) begin
          if (urange(0, 99) >= gap_percent) begin
            logic [15:0] strb;
            strb = urange(0, 99) < 80 ? 16'hFFFF : 16'($urandom);
            wr_data_valid[client] <= 1'b1;
            wr_data[client] <= '{
                data: {$urandom, $urandom, $urandom, $urandom},
                strb: strb,
                last: write_beat_index[client] == write_active[client].beats - 1
            };
          end else begin
            wr_data_valid[client] <= 1'b0;
          end
        end
      end
    end
  end

  // Status outputs against the slave's view, sampled once both sides have settled
  always @(negedge clk) begin
    if (rst_n) begin
      if (dma_seq_idle && (reads_outstanding != 0 || writes_outstanding != 0 || arvalid || awvalid ||
                           wvalid || ar_queue.size() != 0))
        fail("idle while a burst is outstanding");
      if (!dma_seq_writes_pending && (writes_outstanding != 0 || awvalid || wvalid))
        fail("writes_pending low while a write is outstanding");
      for (int client = 0; client < NumWriteClients; client++) begin
        if (write_in_data[client] && !dma_seq_writes_pending)
          fail("writes_pending low while write data is due");
      end
      if (dma_seq_error) begin
        error_pulses++;
        error_write_seen = dma_seq_error_write;
        error_addr_seen  = dma_seq_error_addr;
        if (cycle - error_response_cycle > 4) fail("error pulse late");
      end
      if (dma_seq_held_error) begin
        held_error_pulses++;
        if (held_errors_due.size() == 0) begin
          fail("held error without an error beat of a held client");
        end else begin
          if (dma_seq_held_error_addr != held_errors_due[0])
            fail($sformatf(
                 "held error addr %h, expected %h", dma_seq_held_error_addr, held_errors_due[0]));
          if (cycle - held_error_cycles[0] > 4) fail("held error pulse late");
          void'(held_errors_due.pop_front());
          void'(held_error_cycles.pop_front());
        end
      end
    end
  end

  // An AR or AW that appears in the first flush cycle was loaded before the flush was seen
  always @(posedge clk) flush_before <= flush;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > MaxCycles) begin
      $display("FAIL tb_dma: watchdog at cycle %0d", cycle);
      $fatal(1);
    end
  end

  task automatic wait_until_done(string phase);
    longint unsigned start;
    start = cycle;
    while (!(clients_done() && slave_empty() && dma_seq_idle && !dma_seq_writes_pending)) begin
      @(posedge clk);
      if (cycle - start > PhaseCycles) begin
        $display("FAIL tb_dma: phase %s did not finish", phase);
        $fatal(1);
      end
    end
  endtask

  task automatic wait_for_idle(string phase);
    longint unsigned start;
    start = cycle;
    while (!dma_seq_idle) begin
      @(posedge clk);
      if (cycle - start > PhaseCycles) begin
        $display("FAIL tb_dma: flush in phase %s did not finish", phase);
        $fatal(1);
      end
    end
  endtask

  task automatic start_traffic(int unsigned reads, int unsigned writes);
    for (int client = 0; client < NumReadClients; client++) read_requests_left[client] = reads;
    for (int client = 0; client < NumWriteClients; client++) write_requests_left[client] = writes;
  endtask

  // Flush, wait for idle, check the slave is drained, then clear
  task automatic flush_and_clear(string phase);
    @(negedge clk);
    flush = 1'b1;
    @(posedge clk);
    wait_for_idle(phase);
    repeat (urange(0, 5)) @(posedge clk);
    @(negedge clk);
    if (!slave_empty())
      fail($sformatf("%s: bursts outstanding after the flush reported idle", phase));
    reset_clients();
    core_all_clear = 1'b1;
    @(negedge clk);
    core_all_clear = 1'b0;
    flush = 1'b0;
  endtask

  task automatic reset_error_tracking();
    error_pulses = 0;
    first_read_error_seen = 1'b0;
    first_write_error_seen = 1'b0;
    error_response_cycle = 0;
    read_error_beat = 0;
    read_error_beat2 = 0;
    write_error_burst = 0;
    write_error_burst2 = 0;
    r_beats_returned = 0;
    b_returned = 0;
    first_free_error_seen = 1'b0;
    held_errors_due.delete();
    held_error_cycles.delete();
    held_error_pulses = 0;
  endtask

  task automatic check_error(string phase, logic expect_write);
    logic [31:0] expect_addr;
    expect_addr = expect_write ? first_write_error_addr : first_read_error_addr;
    if (!(expect_write ? first_write_error_seen : first_read_error_seen))
      fail($sformatf("%s: the injected error was never returned", phase));
    else if (error_pulses != 1)
      fail($sformatf("%s: %0d error pulses, expected 1", phase, error_pulses));
    else if (error_write_seen != expect_write || error_addr_seen != expect_addr)
      fail($sformatf(
           "%s: error write=%0d addr %h, expected write=%0d addr %h",
           phase,
           error_write_seen,
           error_addr_seen,
           expect_write,
           expect_addr
           ));
  endtask

  task automatic check_memory(string phase);
    int unsigned checked = 0;
    foreach (memory_bytes[byte_addr]) begin
      if (!expect_bytes.exists(byte_addr))
        fail($sformatf("%s: stray write at %h", phase, byte_addr));
      else if (memory_bytes[byte_addr] != expect_bytes[byte_addr])
        fail($sformatf(
             "%s: byte %h is %h, expected %h",
             phase,
             byte_addr,
             memory_bytes[byte_addr],
             expect_bytes[byte_addr]
             ));
    end
    foreach (expect_bytes[byte_addr]) begin
      if (expect_required[byte_addr]) begin
        checked++;
        if (!memory_bytes.exists(byte_addr))
          fail($sformatf("%s: byte %h never written", phase, byte_addr));
      end
    end
    $display("tb_dma: %s checked %0d written bytes", phase, checked);
  endtask

  initial begin
    int unsigned seed;
    if (!$value$plusargs("verilator+seed+%d", seed)) seed = 1;
    void'($urandom(seed));
    rst_n = 1'b0;
    reset_clients();
    for (int client = 0; client < NumReadClients; client++) fairness_count[client] = 0;
    ar_queue.delete();
    aw_queue.delete();
    w_queue.delete();
    b_queue.delete();
    r_beat = 0;
    reads_outstanding = 0;
    weight_outstanding = 0;
    writes_outstanding = 0;
    rd_req_valid = '0;
    wr_req_valid = '0;
    wr_data_valid = '0;
    rd_req = '0;
    wr_req = '0;
    wr_data = '0;
    rvalid = 1'b0;
    bvalid = 1'b0;
    arready = 1'b0;
    awready = 1'b0;
    wready = 1'b0;
    reset_error_tracking();
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);

    // Random traffic with long requests and page ends
    start_traffic(30, 15);
    wait_until_done("random");
    check_memory("random");

    // Back-to-back short requests with no gaps and a fast slave
    ready_percent = 100;
    gap_percent   = 0;
    max_latency   = 8;
    long_percent  = 0;
    start_traffic(40, 20);
    wait_until_done("streaming");
    ready_percent = 70;
    gap_percent   = 20;
    max_latency   = 300;
    long_percent  = 10;

    // Weight clients alone, so that only the weight limit holds them back
    long_percent  = 60;
    for (int client = int'(RdWeight0); client < NumReadClients; client++)
    read_requests_left[client] = 12;
    wait_until_done("weights");
    long_percent   = 10;

    // Read error on a chosen beat, a second one later, then a flush. Data that was buffered but
    // not yet committed when the flush came is dropped, so writes from here on are optional.
    require_writes = 1'b0;
    reset_error_tracking();
    read_error_beat  = urange(50, 400);
    read_error_beat2 = read_error_beat + urange(20, 60);
    start_traffic(20, 8);
    while (error_pulses == 0) begin
      @(posedge clk);
      if (clients_done() && slave_empty()) break;
    end
    repeat (urange(0, 200)) @(posedge clk);
    flush_and_clear("read error");
    check_error("read error", 1'b0);

    // Write error on a chosen burst
    reset_error_tracking();
    write_error_burst  = urange(5, 40);
    write_error_burst2 = write_error_burst + urange(1, 5);
    start_traffic(10, 15);
    while (error_pulses == 0) begin
      @(posedge clk);
      if (clients_done() && slave_empty()) break;
    end
    repeat (urange(0, 200)) @(posedge clk);
    flush_and_clear("write error");
    check_error("write error", 1'b1);

    // Read errors while the reads of every client, then of all clients but one, are held for
    // the next layer. A held client's error goes to the held output only, once per error beat.
    for (int round = 0; round < 2; round++) begin
      reset_error_tracking();
      read_held = round == 0 ? '1 : ~(NumReadClients'(1) << urange(0, NumReadClients - 1));
      read_error_beat = urange(30, 300);
      read_error_beat2 = read_error_beat + urange(5, 60);
      start_traffic(20, 8);
      while (r_beats_returned < read_error_beat2 && !(clients_done() && slave_empty()))
      @(posedge clk);
      repeat (10) @(posedge clk);
      if (held_errors_due.size() != 0)
        fail($sformatf("held reads: %0d error beats without a held error", held_errors_due.size()));
      if (round == 0 && held_error_pulses == 0) fail("held reads: no error beat was returned");
      if (first_free_error_seen) begin
        if (error_pulses != 1 || error_write_seen || error_addr_seen != first_free_error_addr)
          fail($sformatf(
               "held reads: %0d error pulses, addr %h, expected one at %h",
               error_pulses,
               error_addr_seen,
               first_free_error_addr
               ));
      end else if (error_pulses != 0) begin
        fail("held reads: error reported for a held client");
      end
      held_pulses_total += held_error_pulses;
      flush_and_clear("held read error");
      read_held = '0;
    end

    // Flushes in mid-traffic without errors
    reset_error_tracking();
    for (int round = 0; round < 4; round++) begin
      start_traffic(20, 10);
      repeat (urange(20, 3000)) @(posedge clk);
      flush_and_clear("flush");
    end
    if (error_pulses != 0) fail("error pulse without an injected error");

    // Normal traffic after the clears
    require_writes = 1'b1;
    start_traffic(25, 12);
    wait_until_done("after flush");
    if (error_pulses != 0 || held_error_pulses != 0) fail("error pulse without an injected error");
    check_memory("final");

    if (errors == 0) begin
      $display("PASS tb_dma: seed %0d, %0d cycles, %0d held read errors", seed, cycle,
               held_pulses_total);
      $finish;
    end else begin
      $display("FAIL tb_dma: %0d errors", errors);
      $fatal(1);
    end
  end

endmodule
