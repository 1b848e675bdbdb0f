// S-Buffer ring storage.
// Eight one-port banks hold the ring, interleaved by beat address. Each bank serves one SPU
// read per cycle, granted by round robin, and otherwise drains its small write queue. Read data
// reach the SPU exactly SbufReadLatency cycles after the request was accepted.
module esn_sbuf_ring
  import esn_pkg::*;
(
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic                            core_all_clear_i,
    // Loader writes, one beat per cycle at most
    input  logic                            loader_ring_write_valid_i,
    input  sbuf_addr_t                      loader_ring_write_addr_i,
    input  beat_t                           loader_ring_write_data_i,
    input  logic                            loader_ring_write_slot_i,
    output logic       [SbufBanks-1:0]      ring_loader_bank_room_o,
    output logic       [          1:0][3:0] ring_loader_landed_o,
    output logic                            ring_writes_pending_o,
    // SPU reads
    input  logic       [  NumSpus-1:0]      spu_sbuf_read_valid_i,
    output logic       [  NumSpus-1:0]      sbuf_spu_read_ready_o,
    input  sbuf_addr_t [  NumSpus-1:0]      spu_sbuf_read_addr_i,
    output beat_t      [  NumSpus-1:0]      sbuf_spu_read_data_o
);

  localparam int unsigned BankWidth = $clog2(SbufBanks);
  localparam int unsigned RowWidth = $clog2(SbufBankRows);
  localparam int unsigned SpuWidth = $clog2(NumSpus);
  localparam int unsigned QueueDepth = 4;
  localparam int unsigned QueueWidth = $clog2(QueueDepth);
  // A queue at this level drains ahead of SPU reads
  localparam int unsigned ForceLevel = 2;

  typedef struct packed {
    logic slot;
    logic [RowWidth-1:0] row;
    beat_t data;
  } bank_write_t;

  bank_write_t queue_q[SbufBanks][QueueDepth];
  logic [SbufBanks-1:0][QueueWidth-1:0] queue_write_q;
  logic [SbufBanks-1:0][QueueWidth-1:0] queue_read_q;
  logic [SbufBanks-1:0][QueueWidth:0] queue_count_q;
  bank_write_t [SbufBanks-1:0] queue_head;

  logic [SbufBanks-1:0][NumSpus-1:0] bank_request;
  logic [SbufBanks-1:0][SpuWidth-1:0] priority_q;
  logic [SbufBanks-1:0][SpuWidth-1:0] bank_grant;
  logic [SbufBanks-1:0] bank_write;
  logic [SbufBanks-1:0] bank_read;
  logic [SbufBanks-1:0] bank_enable;
  logic [SbufBanks-1:0][RowWidth-1:0] bank_row;
  beat_t [SbufBanks-1:0] bank_data_s1;

  logic [NumSpus-1:0] read_accept;
  logic [NumSpus-1:0] read_pending_s1;
  logic [NumSpus-1:0][BankWidth-1:0] read_bank_s1;
  beat_t [NumSpus-1:0] read_data_q;

  logic write_push;
  logic [BankWidth-1:0] write_bank;

  // Write queues
  assign write_push = loader_ring_write_valid_i;
  assign write_bank = loader_ring_write_addr_i[BankWidth-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queue_write_q <= '0;
      queue_read_q  <= '0;
      queue_count_q <= '0;
    end else if (core_all_clear_i) begin
      queue_write_q <= '0;
      queue_read_q  <= '0;
      queue_count_q <= '0;
    end else begin
      for (int bank = 0; bank < SbufBanks; bank++) begin
        logic push;
        push = write_push && write_bank == BankWidth'(bank);
        if (push) queue_write_q[bank] <= queue_write_q[bank] + 1'b1;
        if (bank_write[bank]) queue_read_q[bank] <= queue_read_q[bank] + 1'b1;
        queue_count_q[bank] <= queue_count_q[bank] + (QueueWidth + 1)'(push) -
            (QueueWidth + 1)'(bank_write[bank]);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (write_push) begin
      queue_q[write_bank][queue_write_q[write_bank]] <= '{
          slot: loader_ring_write_slot_i,
          row: RowWidth'(loader_ring_write_addr_i[SbufAddrWidth-1:BankWidth]),
          data: loader_ring_write_data_i
      };
    end
  end

  always_comb begin
    for (int bank = 0; bank < SbufBanks; bank++) begin
      queue_head[bank] = queue_q[bank][queue_read_q[bank]];
      ring_loader_bank_room_o[bank] = queue_count_q[bank] < (QueueWidth + 1)'(ForceLevel);
    end
  end

  // Bank arbitration. SPU reads normally win, but the loader cannot hold back DMA data, so a
  // queue that has reached ForceLevel writes first and the SPU reads of that bank wait.
  always_comb begin
    for (int bank = 0; bank < SbufBanks; bank++) begin
      for (int spu = 0; spu < NumSpus; spu++) begin
        bank_request[bank][spu] = spu_sbuf_read_valid_i[spu] &&
            spu_sbuf_read_addr_i[spu][BankWidth-1:0] == BankWidth'(bank);
      end
      bank_grant[bank] = priority_q[bank];
      for (int step = NumSpus - 1; step >= 0; step--) begin
        logic [SpuWidth-1:0] candidate;
        candidate = priority_q[bank] + SpuWidth'(step);
        if (bank_request[bank][candidate]) bank_grant[bank] = candidate;
      end
      bank_write[bank] = queue_count_q[bank] != '0 &&
          (bank_request[bank] == '0 || queue_count_q[bank] >= (QueueWidth + 1)'(ForceLevel));
      bank_read[bank] = bank_request[bank] != '0 && !bank_write[bank];
      bank_enable[bank] = bank_write[bank] || bank_read[bank];
      bank_row[bank] = bank_write[bank] ? queue_head[bank].row :
          RowWidth'(spu_sbuf_read_addr_i[bank_grant[bank]][SbufAddrWidth-1:BankWidth]);
    end
  end

  always_comb begin
    for (int spu = 0; spu < NumSpus; spu++) begin
      logic [BankWidth-1:0] bank;
      bank = spu_sbuf_read_addr_i[spu][BankWidth-1:0];
      read_accept[spu] = bank_read[bank] && bank_grant[bank] == SpuWidth'(spu);
    end
  end

  assign sbuf_spu_read_ready_o = read_accept;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      priority_q <= '0;
    end else if (core_all_clear_i) begin
      priority_q <= '0;
    end else begin
      for (int bank = 0; bank < SbufBanks; bank++) begin
        if (bank_read[bank]) priority_q[bank] <= bank_grant[bank] + 1'b1;
      end
    end
  end

  for (genvar bank = 0; bank < SbufBanks; bank++) begin : gen_bank
    esn_ram_1p #(
        .Depth(SbufBankRows),
        .Width(BeatWidth)
    ) u_bank (
        .clk_i  (clk_i),
        .req_i  (bank_enable[bank]),
        .we_i   (bank_write[bank]),
        .addr_i (bank_row[bank]),
        .wdata_i(queue_head[bank].data),
        .rdata_o(bank_data_s1[bank])
    );
  end

  // Read return
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_pending_s1 <= '0;
      read_bank_s1 <= '0;
    end else if (core_all_clear_i) begin
      read_pending_s1 <= '0;
      read_bank_s1 <= '0;
    end else begin
      read_pending_s1 <= read_accept;
      for (int spu = 0; spu < NumSpus; spu++) begin
        if (read_accept[spu]) read_bank_s1[spu] <= spu_sbuf_read_addr_i[spu][BankWidth-1:0];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int spu = 0; spu < NumSpus; spu++) begin
      if (read_pending_s1[spu]) read_data_q[spu] <= bank_data_s1[read_bank_s1[spu]];
    end
  end

  assign sbuf_spu_read_data_o = read_data_q;

  // Landed writes per slot, a cycle late
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ring_loader_landed_o <= '0;
    end else if (core_all_clear_i) begin
      ring_loader_landed_o <= '0;
    end else begin
      for (int slot = 0; slot < 2; slot++) begin
        logic [3:0] landed;
        landed = '0;
        for (int bank = 0; bank < SbufBanks; bank++) begin
          landed += 4'(bank_write[bank] && queue_head[bank].slot == slot[0]);
        end
        ring_loader_landed_o[slot] <= landed;
      end
    end
  end

  assign ring_writes_pending_o = queue_count_q != '0;

endmodule
