// AXI master and reset rules of esn_mem, checked at its ports
module esn_axi_chk #(
    parameter int unsigned MaxReadsOutstanding = 16,
    parameter int unsigned MaxBurstBeats = 16
) (
    input logic clk_i,
    input logic rst_ni,

    input logic [  3:0] arid,
    input logic [ 31:0] araddr,
    input logic [  7:0] arlen,
    input logic [  2:0] arsize,
    input logic [  1:0] arburst,
    input logic         arvalid,
    input logic         arready,
    input logic [127:0] rdata,
    input logic [  1:0] rresp,
    input logic         rlast,
    input logic         rvalid,
    input logic         rready,

    input logic [  3:0] awid,
    input logic [ 31:0] awaddr,
    input logic [  7:0] awlen,
    input logic [  2:0] awsize,
    input logic [  1:0] awburst,
    input logic         awvalid,
    input logic         awready,
    input logic [127:0] wdata,
    input logic [ 15:0] wstrb,
    input logic         wlast,
    input logic         wvalid,
    input logic         wready,
    input logic [  1:0] bresp,
    input logic         bvalid,
    input logic         bready,

    input logic apb_pready,
    input logic irq
);

  import esn_tb_pkg::*;

  localparam int unsigned PageBytes = 4096;
  localparam int unsigned BeatBytes = 16;
  localparam logic [2:0] SizeBeat = 3'd4;
  localparam logic [1:0] BurstIncr = 2'b01;

  function automatic bit crosses_page(logic [31:0] addr, logic [7:0] len);
    return 32'(addr[11:0]) + (32'(len) + 1) * BeatBytes > PageBytes;
  endfunction

  // Payload held while valid waits for ready
  ar_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    arvalid && !arready |=> arvalid && $stable(
      {arid, araddr, arlen, arsize, arburst}
  ))
  else tb_error("AR payload changed or valid dropped before arready");

  aw_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    awvalid && !awready |=> awvalid && $stable(
      {awid, awaddr, awlen, awsize, awburst}
  ))
  else tb_error("AW payload changed or valid dropped before awready");

  w_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wvalid && !wready |=> wvalid && $stable(
      {wdata, wstrb, wlast}
  ))
  else tb_error("W payload changed or valid dropped before wready");

  // The same rule on the memory side keeps the slave model honest
  r_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rvalid && !rready |=> rvalid && $stable(
      {rdata, rresp, rlast}
  ))
  else tb_error("R payload changed or valid dropped before rready");

  b_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) bvalid && !bready |=> bvalid && $stable(
      bresp
  ))
  else tb_error("B payload changed or valid dropped before bready");

  // Burst shape
  ar_shape :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    arvalid |-> arid == '0 && 32'(arlen) < MaxBurstBeats && arsize == SizeBeat && arburst == BurstIncr
             && araddr[3:0] == '0)
  else
    tb_error($sformatf(
             "AR id %0d addr 0x%08x len %0d size %0d burst %0d breaks the burst rules",
             arid,
             araddr,
             arlen,
             arsize,
             arburst
             ));

  aw_shape :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    awvalid |-> awid == '0 && 32'(awlen) < MaxBurstBeats && awsize == SizeBeat && awburst == BurstIncr
             && awaddr[3:0] == '0)
  else
    tb_error($sformatf(
             "AW id %0d addr 0x%08x len %0d size %0d burst %0d breaks the burst rules",
             awid,
             awaddr,
             awlen,
             awsize,
             awburst
             ));

  ar_page :
  assert property (@(posedge clk_i) disable iff (!rst_ni) arvalid |-> !crosses_page(araddr, arlen))
  else tb_error($sformatf("AR burst at 0x%08x of %0d beats crosses 4 KB", araddr, arlen + 1));

  aw_page :
  assert property (@(posedge clk_i) disable iff (!rst_ni) awvalid |-> !crosses_page(awaddr, awlen))
  else tb_error($sformatf("AW burst at 0x%08x of %0d beats crosses 4 KB", awaddr, awlen + 1));

  // Outstanding reads and write burst lengths
  int unsigned reads_outstanding;
  int unsigned most_reads_outstanding = 0;
  int unsigned write_data_beats;
  int unsigned address_lengths[$];
  int unsigned data_lengths[$];

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reads_outstanding = 0;
      write_data_beats  = 0;
      address_lengths.delete();
      data_lengths.delete();
    end else begin
      if (arvalid && arready) reads_outstanding++;
      if (rvalid && rready && rlast) begin
        if (reads_outstanding == 0) tb_error("R last beat with no read outstanding");
        else reads_outstanding--;
      end
      if (reads_outstanding > most_reads_outstanding) most_reads_outstanding = reads_outstanding;
      if (reads_outstanding > MaxReadsOutstanding)
        tb_error($sformatf("%0d read bursts outstanding", reads_outstanding));

      if (awvalid && awready) address_lengths.push_back(32'(awlen) + 1);
      if (wvalid && wready) begin
        write_data_beats++;
        if (wlast) begin
          data_lengths.push_back(write_data_beats);
          write_data_beats = 0;
        end else if (write_data_beats >= MaxBurstBeats) begin
          tb_error($sformatf("W burst runs to %0d beats without wlast", write_data_beats + 1));
          write_data_beats = 0;
        end
      end
      while (address_lengths.size() != 0 && data_lengths.size() != 0) begin
        if (address_lengths[0] != data_lengths[0])
          tb_error(
              $sformatf(
              "wlast after %0d beats of a %0d-beat AW burst", data_lengths[0], address_lengths[0]));
        void'(address_lengths.pop_front());
        void'(data_lengths.pop_front());
      end
    end
  end

  // Ports refuse transfers until the block leaves reset on the second edge after rst_ni rises
  int unsigned edges_since_reset;
  bit first_edge = 1'b1;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) edges_since_reset <= 0;
    else if (edges_since_reset < 2) edges_since_reset <= edges_since_reset + 1;
  end

  // A synchronizer flop that starts from a random zero makes no reset edge at power-on, and the
  // flops behind it clear only on the first clock edge. That edge is not checked.
  always @(posedge clk_i) begin
    first_edge <= 1'b0;
    if (!first_edge && (!rst_ni || edges_since_reset < 2)) begin
      if (arvalid || awvalid || wvalid || rready || bready || apb_pready || irq)
        tb_error($sformatf(
                 {
                   "port active in reset: arvalid %0d awvalid %0d wvalid %0d ",
                   "rready %0d bready %0d pready %0d irq %0d"
                 },
                 arvalid,
                 awvalid,
                 wvalid,
                 rready,
                 bready,
                 apb_pready,
                 irq
                 ));
    end
  end

endmodule
