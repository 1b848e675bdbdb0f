// AXI4 slave memory for the top-level testbench, backed by the C memory image
module esn_axi_mem #(
    parameter int ReadQueueDepth  = 32,
    parameter int WriteQueueDepth = 8,
    parameter int WriteBeatDepth  = 64
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic [ 31:0] s_axi_araddr_i,
    input  logic [  7:0] s_axi_arlen_i,
    input  logic         s_axi_arvalid_i,
    output logic         s_axi_arready_o,
    output logic [  3:0] s_axi_rid_o,
    output logic [127:0] s_axi_rdata_o,
    output logic [  1:0] s_axi_rresp_o,
    output logic         s_axi_rlast_o,
    output logic         s_axi_rvalid_o,
    input  logic         s_axi_rready_i,

    input  logic [ 31:0] s_axi_awaddr_i,
    input  logic [  7:0] s_axi_awlen_i,
    input  logic         s_axi_awvalid_i,
    output logic         s_axi_awready_o,
    input  logic [127:0] s_axi_wdata_i,
    input  logic [ 15:0] s_axi_wstrb_i,
    input  logic         s_axi_wlast_i,
    input  logic         s_axi_wvalid_i,
    output logic         s_axi_wready_o,
    output logic [  3:0] s_axi_bid_o,
    output logic [  1:0] s_axi_bresp_o,
    output logic         s_axi_bvalid_o,
    input  logic         s_axi_bready_i
);

  import esn_tb_pkg::*;

  localparam int unsigned BeatBytes = 16;

  typedef struct {
    logic [31:0] addr;
    int unsigned len;
    longint unsigned due;
  } burst_t;

  typedef struct {
    logic [127:0] data;
    logic [15:0]  strb;
    logic         last;
  } write_beat_t;

  typedef struct {
    logic [31:0] addr;
    logic [1:0] resp;
    longint unsigned due;
  } write_resp_t;

  // Run-time settings, overridden by plusargs
  int unsigned read_latency = 250;
  int unsigned write_latency = 40;
  int unsigned backpressure = 0;
  int unsigned read_hold = 0;
  int unsigned read_stall = 0;

  // Traffic statistics for the test sequences
  longint unsigned read_bursts = 0;
  longint unsigned read_beats = 0;
  longint unsigned write_bursts = 0;
  longint unsigned write_beats = 0;
  longint unsigned write_responses = 0;

  // First error response since clear_errors(), with the address of its burst and the cycle of
  // its handshake. A read error on the beat that the scenario marks as a held next-layer error
  // is kept apart in held_error_*.
  bit error_seen = 1'b0;
  bit error_is_write = 1'b0;
  logic [31:0] error_burst_addr = '0;
  longint unsigned error_cycle = 0;
  bit held_error_seen = 1'b0;
  logic [31:0] held_error_burst_addr = '0;
  longint unsigned held_error_cycle = 0;
  bit rresp_held;

  // One error response aimed at a cycle: the first B, or the first R beat, presented in or after
  // it answers with aimed_resp instead of its own response. Responses of that channel that fall
  // due from aimed_hold_from on wait for the aimed cycle, so the error lands exactly there when
  // one is due in between.
  bit aimed_armed = 1'b0;
  bit aimed_write;
  logic [1:0] aimed_resp;
  longint unsigned aimed_cycle;
  longint unsigned aimed_hold_from;

  // Handshake cycle and burst address of every B response and R beat, kept while log_traffic is
  // set
  bit log_traffic = 1'b0;
  longint unsigned response_log_cycle[$];
  logic [31:0] response_log_addr[$];
  longint unsigned read_log_cycle[$];
  logic [31:0] read_log_addr[$];

  burst_t read_queue[$];
  burst_t write_queue[$];
  write_beat_t write_beats_pending[$];
  write_resp_t response_queue[$];
  int unsigned read_beat_index;
  int unsigned write_beat_index;
  logic [1:0] write_burst_resp;
  longint unsigned cycle;

  initial begin
    void'($value$plusargs("latency=%d", read_latency));
    void'($value$plusargs("wlatency=%d", write_latency));
    void'($value$plusargs("bp=%d", backpressure));
    if (read_latency < 1) read_latency = 1;
    if (write_latency < 1) write_latency = 1;
    if (backpressure > 95) backpressure = 95;
  end

  // arready stays low for the next cycles, as a busy interconnect would hold it
  function automatic void hold_reads(input int unsigned cycles);
    read_hold = cycles;
  endfunction

  // No R beat starts for the next cycles, while AR stays open
  function automatic void stall_reads(input int unsigned cycles);
    read_stall = cycles;
  endfunction

  function automatic bit gap();
    return backpressure != 0 && ($urandom % 100) < backpressure;
  endfunction

  // Nothing is in flight on any channel
  function automatic bit idle();
    return read_queue.size() == 0 && !s_axi_rvalid_o && write_queue.size() == 0
        && write_beats_pending.size() == 0 && response_queue.size() == 0 && !s_axi_bvalid_o;
  endfunction

  // Every write burst has had its response
  function automatic bit writes_idle();
    return write_queue.size() == 0 && write_beats_pending.size() == 0 && response_queue.size() == 0
        && !s_axi_bvalid_o;
  endfunction

  function automatic void clear_errors();
    error_seen = 1'b0;
    error_is_write = 1'b0;
    error_burst_addr = '0;
    held_error_seen = 1'b0;
  endfunction

  function automatic void aim_error(bit is_write, longint unsigned after_cycles, longint unsigned hold_after,
                                    logic [1:0] resp);
    aimed_armed = 1'b1;
    aimed_write = is_write;
    aimed_resp = resp;
    aimed_cycle = cycle + after_cycles;
    aimed_hold_from = cycle + hold_after;
  endfunction

  function automatic bit aimed_hold(bit is_write);
    return aimed_armed && aimed_write == is_write && cycle >= aimed_hold_from && cycle < aimed_cycle;
  endfunction

  function automatic void disarm_error();
    aimed_armed = 1'b0;
  endfunction

  function automatic bit aimed_now(bit is_write);
    if (!aimed_armed || aimed_write != is_write || cycle < aimed_cycle) return 1'b0;
    aimed_armed = 1'b0;
    return 1'b1;
  endfunction

  function automatic void clear_traffic_log();
    response_log_cycle.delete();
    response_log_addr.delete();
    read_log_cycle.delete();
    read_log_addr.delete();
  endfunction

  function automatic void note_error(bit is_write, logic [31:0] burst_addr);
    if (error_seen) return;
    error_seen = 1'b1;
    error_is_write = is_write;
    error_burst_addr = burst_addr;
    error_cycle = cycle;
  endfunction

  function automatic void note_held_error(logic [31:0] burst_addr);
    if (held_error_seen) return;
    held_error_seen = 1'b1;
    held_error_burst_addr = burst_addr;
    held_error_cycle = cycle;
  endfunction

  function automatic void clear_state();
    read_queue.delete();
    write_queue.delete();
    write_beats_pending.delete();
    response_queue.delete();
    read_beat_index  = 0;
    read_stall       = 0;
    write_beat_index = 0;
    write_burst_resp = 2'b00;
  endfunction

  // Match one buffered W beat to the oldest open AW burst
  function automatic void retire_write_beat();
    write_beat_t beat;
    logic [31:0] addr;
    int unsigned resp;

    beat = write_beats_pending.pop_front();
    addr = write_queue[0].addr + write_beat_index * BeatBytes;
    resp = esn_mem_resp(addr, 1) & 3;
    if (resp == 0) esn_mem_write_beat(addr, beat.data, {16'h0, beat.strb});
    else if (write_burst_resp == 2'b00) write_burst_resp = 2'(resp);
    write_beats++;

    if (beat.last != (write_beat_index == write_queue[0].len))
      tb_error($sformatf(
               "AXI memory: wlast %0d on beat %0d of a %0d-beat burst at 0x%08x",
               beat.last,
               write_beat_index,
               write_queue[0].len + 1,
               write_queue[0].addr
               ));

    if (write_beat_index == write_queue[0].len) begin
      response_queue.push_back('{addr: write_queue[0].addr, resp: write_burst_resp,
                               due: cycle + 64'(write_latency) - 1});
      void'(write_queue.pop_front());
      write_beat_index = 0;
      write_burst_resp = 2'b00;
    end else begin
      write_beat_index++;
    end
  endfunction

  // Reset drops every burst in flight, like the memory system the block is reset with
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clear_state();
      cycle <= 0;
      s_axi_arready_o <= 1'b0;
      s_axi_rvalid_o <= 1'b0;
      s_axi_rdata_o <= '0;
      s_axi_rresp_o <= 2'b00;
      rresp_held <= 1'b0;
      s_axi_rlast_o <= 1'b0;
      s_axi_awready_o <= 1'b0;
      s_axi_wready_o <= 1'b0;
      s_axi_bvalid_o <= 1'b0;
      s_axi_bresp_o <= 2'b00;
    end else begin
      cycle <= cycle + 1;

      // Address channels
      if (s_axi_arvalid_i && s_axi_arready_o) begin
        read_queue.push_back('{addr: s_axi_araddr_i, len: 32'(s_axi_arlen_i),
                             due: cycle + 64'(read_latency) - 1});
        read_bursts++;
      end
      if (s_axi_awvalid_i && s_axi_awready_o) begin
        write_queue.push_back('{addr: s_axi_awaddr_i, len: 32'(s_axi_awlen_i), due: 0});
        write_bursts++;
      end
      if (s_axi_wvalid_i && s_axi_wready_o)
        write_beats_pending.push_back('{data: s_axi_wdata_i, strb: s_axi_wstrb_i,
                                      last: s_axi_wlast_i});

      s_axi_arready_o <= read_queue.size() < ReadQueueDepth && !gap() && read_hold == 0;
      if (read_hold != 0) read_hold--;
      s_axi_awready_o <= write_queue.size() < WriteQueueDepth && !gap();
      s_axi_wready_o  <= write_beats_pending.size() < WriteBeatDepth && !gap();

      // Read data in request order
      if (s_axi_rvalid_o && s_axi_rready_i) begin
        read_beats++;
        if (s_axi_rresp_o[1] && rresp_held) note_held_error(read_queue[0].addr);
        else if (s_axi_rresp_o[1]) note_error(1'b0, read_queue[0].addr);
        if (log_traffic) begin
          read_log_cycle.push_back(cycle);
          read_log_addr.push_back(read_queue[0].addr);
        end
        if (read_beat_index == read_queue[0].len) begin
          void'(read_queue.pop_front());
          read_beat_index = 0;
        end else begin
          read_beat_index++;
        end
      end
      if (!s_axi_rvalid_o || s_axi_rready_i) begin
        if (read_queue.size() != 0 && read_queue[0].due <= cycle && read_stall == 0 && !gap()
            && !aimed_hold(1'b0)) begin
          logic [ 31:0] addr;
          bit   [127:0] data;
          int unsigned  resp;
          addr = read_queue[0].addr + read_beat_index * BeatBytes;
          esn_mem_read_beat(addr, data);
          resp = esn_mem_resp(addr, 0);
          if (aimed_now(1'b0)) resp = 32'(aimed_resp);
          s_axi_rdata_o  <= data;
          s_axi_rresp_o  <= 2'(resp & 3);
          rresp_held     <= resp[2];
          s_axi_rlast_o  <= read_beat_index == read_queue[0].len;
          s_axi_rvalid_o <= 1'b1;
        end else begin
          s_axi_rvalid_o <= 1'b0;
        end
      end
      if (read_stall != 0) read_stall--;

      // Write data, one beat a cycle once its burst address is known
      if (write_queue.size() != 0 && write_beats_pending.size() != 0) retire_write_beat();

      // Write responses
      if (s_axi_bvalid_o && s_axi_bready_i) begin
        if (s_axi_bresp_o[1]) note_error(1'b1, response_queue[0].addr);
        if (log_traffic) begin
          response_log_cycle.push_back(cycle);
          response_log_addr.push_back(response_queue[0].addr);
        end
        void'(response_queue.pop_front());
        write_responses++;
      end
      if (!s_axi_bvalid_o || s_axi_bready_i) begin
        if (response_queue.size() != 0 && response_queue[0].due <= cycle && !gap() && !aimed_hold(1'b1)) begin
          s_axi_bresp_o  <= aimed_now(1'b1) ? aimed_resp : response_queue[0].resp;
          s_axi_bvalid_o <= 1'b1;
        end else begin
          s_axi_bvalid_o <= 1'b0;
        end
      end
    end
  end

  assign s_axi_rid_o = '0;
  assign s_axi_bid_o = '0;

endmodule
