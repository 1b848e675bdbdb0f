// Binner unit testbench: random event streams against a behavioural window reference, with the
// regions decoded back from a DMA write sink
module tb_binner;
  import esn_pkg::*;

  localparam int unsigned Width = 20;
  localparam int unsigned Height = 13;
  localparam int unsigned Timesteps = 3;
  localparam int unsigned CodeWidth = 4;
  localparam int unsigned WindowLength = 50;
  localparam int unsigned Inferences = 6;
  localparam logic [31:0] Set0Base = 32'h0001_0000;
  localparam logic [31:0] Set1Base = 32'h0002_0000;
  localparam logic [31:0] TStride = 32'h0000_1000;
  localparam int unsigned MaxCycles = 400000;
  localparam int unsigned WatchdogCycles = 4 * MaxCycles;

  logic clk_i = 1'b0;
  logic rst_ni = 1'b0;
  always #1 clk_i = !clk_i;

  logic [63:0] aer_tdata;
  logic aer_tvalid;
  logic aer_tready;
  logic [31:0] cls_tdata;
  logic cls_tlast;
  logic cls_tvalid;
  logic regs_write;
  logic [3:0] regs_index;
  logic [31:0] regs_wdata;
  logic [31:0] regs_rdata;
  logic regs_class;
  logic start_valid;
  addr_t start_base;
  logic start_ready;
  logic first_layer_done;
  logic write_req_valid;
  logic write_req_ready;
  dma_req_t write_req;
  logic write_data_valid;
  logic write_data_ready;
  dma_wdata_t write_data;
  logic write_done;
  logic read_req_valid;
  dma_req_t read_req;

  esn_bind u_bind ();

  esn_binner u_dut (
      .clk_i                     (clk_i),
      .rst_ni                    (rst_ni),
      .s_axis_aer_tdata_i        (aer_tdata),
      .s_axis_aer_tvalid_i       (aer_tvalid),
      .s_axis_aer_tready_o       (aer_tready),
      .m_axis_cls_tdata_o        (cls_tdata),
      .m_axis_cls_tlast_o        (cls_tlast),
      .m_axis_cls_tvalid_o       (cls_tvalid),
      .m_axis_cls_tready_i       (1'b1),
      .regs_bin_write_i          (regs_write),
      .regs_bin_index_i          (regs_index),
      .regs_bin_wdata_i          (regs_wdata),
      .bin_regs_rdata_o          (regs_rdata),
      .bin_regs_class_o          (regs_class),
      .bin_regs_start_valid_o    (start_valid),
      .bin_regs_chain_base_o     (start_base),
      .regs_bin_start_ready_i    (start_ready),
      .seq_bin_first_layer_done_i(first_layer_done),
      .seq_bin_stop_i            (1'b0),
      .seq_bin_flushing_i        (1'b0),
      .core_bin_clear_i          (1'b0),
      .seq_bin_class_start_i     (1'b0),
      .seq_bin_class_base_i      ('0),
      .seq_bin_class_channels_i  ('0),
      .bin_seq_class_done_o      (),
      .bin_seq_class_held_o      (),
      .bin_dma_write_req_valid_o (write_req_valid),
      .dma_bin_write_req_ready_i (write_req_ready),
      .bin_dma_write_req_o       (write_req),
      .bin_dma_write_data_valid_o(write_data_valid),
      .dma_bin_write_data_ready_i(write_data_ready),
      .bin_dma_write_data_o      (write_data),
      .dma_bin_write_done_i      (write_done),
      .bin_dma_read_req_valid_o  (read_req_valid),
      .dma_bin_read_req_ready_i  (1'b0),
      .bin_dma_read_req_o        (read_req),
      .dma_bin_read_valid_i      (1'b0),
      .dma_bin_read_data_i       ('0)
  );

  // Write sink: one request at a time, random data stalls, a response some cycles after the last beat
  logic [127:0] memory[logic [27:0]];
  logic [31:0] sink_addr;
  int unsigned sink_left;
  int unsigned done_delay[$];
  int unsigned errors = 0;

  // Stall choices are drawn once a cycle, so that the design and its checker see the same ready
  logic req_stall;
  logic data_stall;

  always @(negedge clk_i) begin
    req_stall  <= ($urandom_range(3) == 0);
    data_stall <= ($urandom_range(4) == 0);
  end

  assign write_req_ready  = (sink_left == 0) && !req_stall;
  assign write_data_ready = (sink_left != 0) && !data_stall;

  always @(posedge clk_i) begin
    if (rst_ni) begin
      if (write_req_valid && write_req_ready) begin
        sink_addr <= write_req.addr;
        sink_left <= int'(write_req.beats);
      end
      if (write_data_valid && write_data_ready) begin
        logic [127:0] old;
        old = memory.exists(sink_addr[31:4]) ? memory[sink_addr[31:4]] : '0;
        for (int b = 0; b < 16; b++) begin
          if (write_data.strb[b]) old[b*8+:8] = write_data.data[b*8+:8];
        end
        memory[sink_addr[31:4]] = old;
        sink_addr <= sink_addr + 16;
        sink_left <= sink_left - 1;
        if (write_data.last != (sink_left == 1)) begin
          $error("write last flag wrong");
          errors++;
        end
        if (sink_left == 1) done_delay.push_back($urandom_range(30, 5));
      end
    end
  end

  always @(posedge clk_i) begin
    write_done <= 1'b0;
    if (done_delay.size() != 0) begin
      if (done_delay[0] == 0) begin
        void'(done_delay.pop_front());
        write_done <= 1'b1;
      end else begin
        done_delay[0] = done_delay[0] - 1;
      end
    end
  end

  // Reference: the bitmaps of every timestep of every inference, in window order
  typedef logic [1:0][Height-1:0][Width-1:0] frame_t;
  frame_t expected[$];
  logic ref_open = 1'b0;
  logic [31:0] ref_start;
  int unsigned ref_events = 0;
  int unsigned ref_backward = 0;
  int unsigned ref_range = 0;

  function automatic void reference_word(logic [63:0] word);
    logic [31:0] ts;
    logic [8:0] x, y;
    ts = word[31:0];
    x  = word[40:32];
    y  = word[49:41];
    if (!ref_open) begin
      ref_open  = 1'b1;
      ref_start = ts;
      expected.push_back('0);
    end else begin
      if ((ts - ref_start) >= 32'h8000_0000) begin
        ref_backward++;
        return;
      end
      while ((ts - ref_start) >= WindowLength) begin
        ref_start += WindowLength;
        expected.push_back('0);
      end
    end
    if (word[63]) return;
    if (x >= Width || y >= Height) begin
      ref_range++;
      return;
    end
    expected[$][word[50]][y][x] = 1'b1;
    ref_events++;
  endfunction

  // Region decoder
  function automatic logic [31:0] read_word(logic [31:0] addr);
    logic [127:0] beat;
    beat = memory.exists(addr[31:4]) ? memory[addr[31:4]] : 'x;
    return beat[addr[3:2]*32+:32];
  endfunction

  function automatic int check_region(logic [31:0] region, frame_t frame, int index);
    int directory_beats;
    int fails;
    directory_beats = (Height + 3) / 4;
    fails = 0;
    for (int row = 0; row < Height; row++) begin
      logic [31:0] entry;
      int offset, length, bit_position, total;
      logic [127:0] header;
      logic [1:0][Width-1:0] got;
      entry = read_word(region + 4 * row);
      offset = int'(entry[23:0]);
      length = int'(entry[31:24]);
      header = memory.exists(region[31:4] + offset) ? memory[region[31:4]+offset] : 'x;
      got = '0;
      total = 0;
      for (int channel = 0; channel < 16; channel++) total += int'(header[channel*8+:8]);
      if (length != 1 + (CodeWidth * total + 127) / 128) begin
        $error("frame %0d row %0d: length %0d for %0d codewords", index, row, length, total);
        fails++;
      end
      for (int channel = 2; channel < 16; channel++) begin
        if (header[channel*8+:8] != 0) begin
          $error("frame %0d row %0d: channel %0d count nonzero", index, row, channel);
          fails++;
        end
      end
      bit_position = 0;
      for (int channel = 0; channel < 2; channel++) begin
        int column;
        column = 0;
        for (int k = 0; k < int'(header[channel*8+:8]); k++) begin
          int code;
          logic [127:0] beat;
          code = 0;
          for (int b = 0; b < CodeWidth; b++) begin
            int position;
            position = bit_position + b;
            beat = memory.exists(region[31:4] + offset + 1 + position / 128) ?
                memory[region[31:4]+offset+1+position/128] : 'x;
            code |= int'(beat[position%128]) << b;
          end
          bit_position += CodeWidth;
          if (code == (1 << CodeWidth) - 1) begin
            column += code;
          end else begin
            column += code;
            if (column < Width) got[channel][column] = 1'b1;
            else begin
              $error("frame %0d row %0d: column %0d out of the row", index, row, column);
              fails++;
            end
            column++;
          end
        end
      end
      for (int channel = 0; channel < 2; channel++) begin
        if (got[channel] !== frame[channel][row]) begin
          $error("frame %0d row %0d polarity %0d: got %b expected %b", index, row, channel,
                 got[channel], frame[channel][row]);
          fails++;
        end
      end
      if (row == 0 && offset != directory_beats) begin
        $error("frame %0d: first packet at %0d", index, offset);
        fails++;
      end
    end
    return fails;
  endfunction

  // Register access
  task automatic write_reg(int unsigned index, logic [31:0] data);
    @(negedge clk_i);
    regs_write = 1'b1;
    regs_index = 4'(index);
    regs_wdata = data;
    @(negedge clk_i);
    regs_write = 1'b0;
  endtask

  // The stream loop waits on tready without a limit, so the whole run has a cycle watchdog
  initial begin
    repeat (WatchdogCycles) @(posedge clk_i);
    $display("FAIL tb_binner: watchdog after %0d cycles", WatchdogCycles);
    $fatal(1, "tb_binner watchdog");
  end

  task automatic read_reg(int unsigned index, output logic [31:0] data);
    @(negedge clk_i);
    regs_index = 4'(index);
    #0.1 data = regs_rdata;
  endtask

  // Chain side: take each start after a while, check the set's regions, release after a while
  int unsigned inference = 0;
  int unsigned release_countdown = 0;

  always @(posedge clk_i) begin
    first_layer_done <= 1'b0;
    start_ready <= 1'b0;
    if (rst_ni) begin
      if (release_countdown > 0) begin
        release_countdown <= release_countdown - 1;
        if (release_countdown == 1) first_layer_done <= 1'b1;
      end else if (start_valid && !start_ready && $urandom_range(7) == 0) begin
        logic set;
        set = inference[0];
        if (start_base != (set ? 32'hC100 : 32'hC000)) begin
          $error("inference %0d: chain base %h", inference, start_base);
          errors++;
        end
        for (int t = 0; t < Timesteps && inference < Inferences; t++) begin
          errors += check_region(
              (set ? Set1Base : Set0Base) + t * TStride,
              expected[inference*Timesteps+t],
              inference * Timesteps + t
          );
        end
        start_ready <= 1'b1;
        inference <= inference + 1;
        release_countdown <= $urandom_range(2000, 200);
      end
    end
  end

  // Stimulus
  logic [31:0] now;
  logic [31:0] counters[3];

  initial begin
    aer_tvalid = 1'b0;
    aer_tdata  = '0;
    regs_write = 1'b0;
    regs_index = '0;
    regs_wdata = '0;
    sink_left  = 0;
    repeat (4) @(posedge clk_i);
    rst_ni = 1'b1;

    write_reg(2, WindowLength);
    write_reg(3, 0);
    write_reg(4, (CodeWidth << 24) | ((Timesteps - 1) << 16) | (Height << 8) | Width);
    write_reg(5, Set0Base);
    write_reg(6, Set1Base);
    write_reg(7, TStride);
    write_reg(8, 32'hC000);
    write_reg(9, 32'hC100);
    write_reg(0, 1);

    now = 32'hFFFF_FF00;
    while (expected.size() < Inferences * Timesteps + 1) begin
      logic [63:0] word;
      int unsigned pick;
      pick = $urandom_range(99);
      if (pick < 3) now += $urandom_range(200);
      else if (pick < 50) now += $urandom_range(3);
      word = '0;
      word[31:0] = (pick >= 95) ? now - $urandom_range(40, 1) : now;
      word[40:32] = 9'($urandom_range(Width + 1));
      word[49:41] = 9'($urandom_range(Height + 1));
      word[50] = 1'($urandom_range(1));
      word[63] = ($urandom_range(19) == 0);
      @(negedge clk_i);
      aer_tvalid = 1'b1;
      aer_tdata  = word;
      while (!aer_tready) @(negedge clk_i);
      @(posedge clk_i);
      reference_word(word);
      @(negedge clk_i);
      aer_tvalid = 1'b0;
      if ($urandom_range(3) == 0) repeat ($urandom_range(5)) @(negedge clk_i);
    end

    fork
      wait (inference == Inferences);
      begin
        repeat (MaxCycles) @(posedge clk_i);
        $error("timeout: %0d of %0d inferences started", inference, Inferences);
        errors++;
      end
    join_any
    disable fork;

    // The last words may still wait for a bitmap while the chain side releases sets
    for (int cycle = 0; cycle < 50000 && u_dut.u_intake.head_valid; cycle++) begin
      @(posedge clk_i);
    end
    repeat (2) @(posedge clk_i);

    read_reg(10, counters[0]);
    read_reg(11, counters[1]);
    read_reg(12, counters[2]);
    if (counters[0] != ref_events || counters[1] != ref_backward || counters[2] != ref_range) begin
      $error("counters %0d %0d %0d, expected %0d %0d %0d", counters[0], counters[1], counters[2],
             ref_events, ref_backward, ref_range);
      errors++;
    end

    // The unlisted word 0x13C, and the unused bits of BIN_STATUS and BIN_SHAPE, read as zero
    read_reg(15, counters[0]);
    read_reg(1, counters[1]);
    read_reg(4, counters[2]);
    if (counters[0] != '0 || (counters[1] & ~32'h0001_1F0F) != '0
        || (counters[2] & ~32'h0F1F_FFFF) != '0) begin
      $error("reserved bits %h %h %h, expected zero", counters[0],
             counters[1] & ~32'h0001_1F0F, counters[2] & ~32'h0F1F_FFFF);
      errors++;
    end

    if (errors == 0) $display("PASS tb_binner: %0d inferences, %0d events", inference, ref_events);
    else $display("FAIL tb_binner: %0d errors", errors);
    $finish;
  end

endmodule
