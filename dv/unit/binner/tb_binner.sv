// Binner unit testbench: random event streams with enable toggles and flushes against a behavioural
// window reference, regions decoded back from a DMA write sink, class frames read back from a count
// memory under stream backpressure, and the chain result copy against its own reference
module tb_binner;
  import esn_pkg::*;

  localparam int unsigned Width = 20;
  localparam int unsigned Height = 13;
  localparam int unsigned Timesteps = 3;
  localparam int unsigned CodeWidth = 4;
  localparam int unsigned WindowLength = 50;
  localparam int unsigned Phases = 8;
  localparam int unsigned PhaseWindows = 10;
  localparam logic [31:0] Set0Base = 32'h0001_0000;
  localparam logic [31:0] Set1Base = 32'h0002_0000;
  localparam logic [31:0] TStride = 32'h0000_1000;
  localparam logic [31:0] Chain0Base = 32'h0000_C000;
  localparam logic [31:0] Chain1Base = 32'h0000_C100;
  localparam int unsigned MaxCycles = 400000;
  localparam int unsigned WatchdogCycles = 4 * MaxCycles;
  localparam int unsigned QuietCycles = 16;
  localparam int unsigned ErrorFrames = 3;
  localparam int unsigned DirectedChannels = 20;
  localparam int unsigned DirectedErrorBeat = 3;

  // Register words
  localparam int unsigned RegCtrl = 'h00;
  localparam int unsigned RegStatus = 'h01;
  localparam int unsigned RegEvents = 'h0A;
  localparam int unsigned RegBackward = 'h0B;
  localparam int unsigned RegRange = 'h0C;
  localparam int unsigned RegStarts = 'h0E;
  localparam int unsigned RegResultFirst = 'h10;
  localparam int unsigned RegResError = 'h1B;

  logic clk_i = 1'b0;
  logic rst_ni = 1'b0;
  always #1 clk_i = !clk_i;

  logic [63:0] aer_tdata;
  logic aer_tvalid;
  logic aer_tready;
  logic [31:0] cls_tdata;
  logic cls_tlast;
  logic cls_tvalid;
  logic cls_tready;
  logic regs_write;
  logic [4:0] regs_index;
  logic [4:0] regs_write_index;
  logic [31:0] regs_wdata;
  logic [31:0] regs_rdata;
  logic class_done;
  logic start_valid;
  addr_t start_base;
  logic start_ready;
  logic first_layer_done;
  logic stop;
  logic flushing;
  logic clear;
  logic class_start;
  addr_t class_base;
  logic [ChannelWidth-1:0] class_channels;
  logic write_req_valid;
  logic write_req_ready;
  dma_req_t write_req;
  logic write_data_valid;
  logic write_data_ready;
  dma_wdata_t write_data;
  logic write_done;
  logic read_req_valid;
  logic read_req_ready;
  dma_req_t read_req;
  logic read_valid;
  logic read_error;
  beat_t read_data;
  logic result_pulse;
  logic apb_start;
  logic chain_start;
  logic chain_end;
  logic chain_end_drive;
  chain_result_t chain_result;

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
      .m_axis_cls_tready_i       (cls_tready),
      .regs_bin_write_i          (regs_write),
      .regs_bin_index_i          (regs_index),
      .regs_bin_write_index_i    (regs_write_index),
      .regs_bin_wdata_i          (regs_wdata),
      .bin_regs_rdata_o          (regs_rdata),
      .bin_regs_class_o          (class_done),
      .bin_regs_start_valid_o    (start_valid),
      .bin_regs_chain_base_o     (start_base),
      .regs_bin_start_ready_i    (start_ready),
      .bin_regs_result_o         (result_pulse),
      .regs_bin_chain_start_i    (chain_start),
      .regs_bin_chain_end_i      (chain_end),
      .regs_bin_result_i         (chain_result),
      .seq_bin_first_layer_done_i(first_layer_done),
      .seq_bin_stop_i            (stop),
      .seq_bin_flushing_i        (flushing),
      .core_bin_clear_i          (clear),
      .seq_bin_class_start_i     (class_start),
      .seq_bin_class_base_i      (class_base),
      .seq_bin_class_channels_i  (class_channels),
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
      .dma_bin_read_req_ready_i  (read_req_ready),
      .bin_dma_read_req_o        (read_req),
      .dma_bin_read_valid_i      (read_valid),
      .dma_bin_read_data_i       (read_data),
      .dma_bin_read_error_i      (read_error)
  );

  int unsigned errors = 0;

  // Ready choices are drawn once a cycle, so that the design and its checker see the same ready
  logic req_stall;
  logic data_stall;
  logic read_stall;

  // Some class frames meet a consumer that takes nothing for thousands of cycles
  int unsigned cls_stall_left = 0;
  int unsigned long_stalls = 0;
  logic long_stall_seen = 1'b0;

  always @(negedge clk_i) begin
    req_stall  <= ($urandom_range(3) == 0);
    data_stall <= ($urandom_range(4) == 0);
    read_stall <= ($urandom_range(2) == 0);
    if (cls_stall_left != 0) begin
      cls_tready <= 1'b0;
      cls_stall_left--;
      if (cls_tvalid && !long_stall_seen) begin
        long_stall_seen = 1'b1;
        long_stalls++;
      end
    end else begin
      cls_tready <= ($urandom_range(3) != 0);
    end
  end

  // Write sink: one request at a time, random data stalls, a response some cycles after the last
  // beat. A clear ends the flush, so nothing of the stopped scan is still owed then.
  logic [127:0] memory[logic [27:0]];
  logic [31:0] sink_addr;
  int unsigned sink_left;
  int unsigned done_delay[$];

  assign write_req_ready  = (sink_left == 0) && !req_stall;
  assign write_data_ready = (sink_left != 0) && !data_stall;

  always @(posedge clk_i) begin
    if (rst_ni && clear) begin
      sink_left <= 0;
      done_delay.delete();
    end else if (rst_ni) begin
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

  // Read server for the class counts: requests in order, beats with random gaps
  logic [127:0] count_memory[logic [27:0]];
  addr_t read_addr[$];
  int unsigned read_beats[$];

  // The directed frame's one-beat request is refused until the flush, see below
  logic directed_hold = 1'b0;

  assign read_req_ready = !read_stall && !(directed_hold && read_req.beats == DmaLenWidth'(1));

  // A frame may have one beat answered with an error. Its data are inverted, so that a word taken
  // from it also fails the compare, and the error follows in the next cycle as the DMA reports it.
  int error_beat = -1;
  int unsigned frame_beats = 0;
  logic beat_errored = 1'b0;
  int unsigned frame_words_taken = 0;

  always @(posedge clk_i) begin
    read_valid   <= 1'b0;
    beat_errored <= 1'b0;
    read_error   <= beat_errored && read_valid;
    if (rst_ni && clear) begin
      read_addr.delete();
      read_beats.delete();
    end else if (rst_ni) begin
      if (read_req_valid && read_req_ready) begin
        read_addr.push_back(read_req.addr);
        read_beats.push_back(int'(read_req.beats));
      end
      if (read_addr.size() != 0 && $urandom_range(3) != 0) begin
        read_valid <= 1'b1;
        read_data <= count_memory.exists(
            read_addr[0][31:4]
        ) ? count_memory[read_addr[0][31:4]] : 'x;
        if (frame_beats == error_beat) begin
          read_data <= ~count_memory[read_addr[0][31:4]];
          beat_errored <= 1'b1;
        end
        frame_beats++;
        read_addr[0]  = read_addr[0] + 16;
        read_beats[0] = read_beats[0] - 1;
        if (read_beats[0] == 0) begin
          void'(read_addr.pop_front());
          void'(read_beats.pop_front());
        end
      end
    end
  end

  // Reference: the bitmaps of every timestep in window order, dropped from the front as chains
  // start and all at once when the binner discards its windows
  typedef logic [1:0][Height-1:0][Width-1:0] frame_t;
  frame_t expected[$];
  logic ref_open = 1'b0;
  logic [31:0] ref_start;
  int unsigned ref_events = 0;
  int unsigned ref_backward = 0;
  int unsigned ref_range = 0;
  int unsigned ref_starts = 0;
  int unsigned windows_opened = 0;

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
      windows_opened++;
    end else begin
      if ((ts - ref_start) >= 32'h8000_0000) begin
        ref_backward++;
        return;
      end
      while ((ts - ref_start) >= WindowLength) begin
        ref_start += WindowLength;
        expected.push_back('0);
        windows_opened++;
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

  // Any region height up to the largest map, for the scan that outlives its settings
  typedef logic [1:0][MaxMapSize-1:0][Width-1:0] tall_frame_t;

  function automatic tall_frame_t widen(frame_t frame);
    tall_frame_t tall;
    tall = '0;
    for (int channel = 0; channel < 2; channel++) begin
      for (int row = 0; row < Height; row++) tall[channel][row] = frame[channel][row];
    end
    return tall;
  endfunction

  function automatic int check_region(logic [31:0] region, int height, int code_width,
                                      tall_frame_t frame, int index);
    int directory_beats;
    int fails;
    directory_beats = (height + 3) / 4;
    fails = 0;
    for (int row = 0; row < height; row++) begin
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
      if (length != 1 + (code_width * total + 127) / 128) begin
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
          for (int b = 0; b < code_width; b++) begin
            int position;
            position = bit_position + b;
            beat = memory.exists(region[31:4] + offset + 1 + position / 128) ?
                memory[region[31:4]+offset+1+position/128] : 'x;
            code |= int'(beat[position%128]) << b;
          end
          bit_position += code_width;
          if (code == (1 << code_width) - 1) begin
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

  // Register access, shared by the stimulus and the result checks
  semaphore bus = new(1);

  task automatic write_reg(int unsigned index, logic [31:0] data);
    @(negedge clk_i);
    regs_write = 1'b1;
    regs_index = 5'(index);
    regs_write_index = 5'(index);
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
    regs_index = 5'(index);
    #0.1 data = regs_rdata;
  endtask

  // Chain side. A chain starts from a binner request or from software, releases its set with the
  // first layer, may send a class frame, and ends with that frame, from the result thread or
  // through a flush. No start is taken while a flush runs, as BUSY is then high.
  typedef enum logic [1:0] {
    ChainIdle,
    ChainRun,
    ChainClass,
    ChainEnding
  } chain_state_e;

  chain_state_e chain_state = ChainIdle;
  logic next_set = 1'b0;
  logic apb_start_request = 1'b0;
  int unsigned countdown = 0;
  int unsigned starts = 0;
  int unsigned apb_starts = 0;
  int unsigned class_frames = 0;
  int unsigned class_frames_done = 0;
  int unsigned class_errors = 0;
  int unsigned error_frames = 0;
  logic error_window = 1'b0;
  logic directed_frame = 1'b0;
  int unsigned directed_frames = 0;
  logic [31:0] class_expected[$];

  // Like the register file, a software start takes the cycle and the binner's request waits
  logic start_willing;

  always @(negedge clk_i) start_willing <= ($urandom_range(7) == 0);

  assign start_ready = start_willing && start_valid && (chain_state == ChainIdle) && !apb_start &&
      !flushing && !clear;
  assign chain_start = start_ready || apb_start;
  assign chain_end = chain_end_drive || ((chain_state == ChainClass) && class_done);

  always @(posedge clk_i) begin
    first_layer_done <= 1'b0;
    apb_start <= 1'b0;
    class_start <= 1'b0;
    if (rst_ni) begin
      if (chain_end) begin
        chain_state <= ChainIdle;
      end else if (!flushing && !clear) begin
        unique case (chain_state)
          ChainIdle: begin
            if (apb_start_request) begin
              apb_start_request = 1'b0;
              apb_start <= 1'b1;
              apb_starts++;
              chain_state <= ChainRun;
              countdown   <= $urandom_range(600, 50);
            end else if (start_ready) begin
              if (start_base != (next_set ? Chain1Base : Chain0Base)) begin
                $error("start %0d: chain base %h", starts, start_base);
                errors++;
              end
              for (int t = 0; t < Timesteps; t++) begin
                errors += check_region(
                    (next_set ? Set1Base : Set0Base) + t * TStride,
                    Height,
                    CodeWidth,
                    widen(expected.pop_front()),
                    starts * Timesteps + t
                );
              end
              next_set <= !next_set;
              starts++;
              ref_starts++;
              chain_state <= ChainRun;
              countdown   <= $urandom_range(2000, 200);
            end
          end
          ChainRun: begin
            countdown <= countdown - 1;
            if (countdown == 1) begin
              first_layer_done <= 1'b1;
              if (directed_frame || error_window || $urandom_range(1) == 0) begin
                int unsigned channels;
                addr_t base;
                bit directed;
                directed = directed_frame;
                directed_frame = 1'b0;
                channels = directed ? DirectedChannels : $urandom_range(40, 1);
                base = 32'h3000_0000 + 32'($urandom_range(255)) * 32'h100;
                for (int word = 0; word < (channels + 3) / 4 * 4; word++) begin
                  logic [127:0] beat;
                  logic [ 31:0] count;
                  count = $urandom;
                  beat = count_memory.exists(base[31:4] + word / 4) ?
                      count_memory[base[31:4]+word/4] : '0;
                  beat[(word%4)*32+:32] = count;
                  count_memory[base[31:4]+word/4] = beat;
                  if (word < channels) class_expected.push_back(count);
                end
                frame_beats = 0;
                frame_words_taken = 0;
                error_beat = -1;
                if (directed) begin
                  error_beat = DirectedErrorBeat;
                  directed_hold <= 1'b1;
                  directed_frames++;
                end else if (error_window && error_frames < ErrorFrames) begin
                  error_beat = $urandom_range((channels + 3) / 4 - 1);
                  error_frames++;
                end
                if (!directed && $urandom_range(3) == 0)
                  cls_stall_left = $urandom_range(6000, 2000);
                long_stall_seen = 1'b0;
                class_start <= 1'b1;
                class_base <= base;
                class_channels <= ChannelWidth'(channels);
                class_frames++;
                chain_result <= random_result(ErrNone);
                chain_state  <= ChainClass;
              end else begin
                chain_state <= ChainEnding;
              end
            end
          end
          default: ;
        endcase
      end
      if (clear) begin
        class_expected.delete();
      end
    end
    if (!rst_ni || flushing || clear) directed_hold <= 1'b0;
  end

  // Class words against the count memory, with tlast on the last word of the frame only. The
  // frame ends, and the result's CLASS flag is set, exactly when its last word is taken.
  always @(posedge clk_i) begin
    if (rst_ni) begin
      if (cls_tvalid && cls_tready) begin
        if (error_beat >= 0 && frame_words_taken >= 4 * error_beat) begin
          $error("class word %0d taken, beat %0d of the frame was answered with an error",
                 frame_words_taken, error_beat);
          errors++;
        end
        frame_words_taken++;
        if (class_expected.size() == 0) begin
          $error("class word %h with no frame", cls_tdata);
          errors++;
        end else begin
          logic [31:0] word;
          word = class_expected.pop_front();
          if (cls_tdata !== word || cls_tlast !== (class_expected.size() == 0)) begin
            $error("class word %h last %b, expected %h last %b", cls_tdata, cls_tlast, word,
                   class_expected.size() == 0);
            errors++;
          end
        end
      end
      if (class_done !== (cls_tvalid && cls_tready && cls_tlast && !flushing && !clear)) begin
        $error("class done %b at a word taken %b last %b", class_done, cls_tvalid && cls_tready,
               cls_tlast);
        errors++;
      end
      if (class_done) class_frames_done++;
    end
  end

  // Class read-back requests, from the ports. A beat counts as held from its request until its
  // last word is loaded onto the port, which shows one cycle later. The unit must ask for more
  // whenever four more beats fit in its eight-beat queue and beats of the frame are left.
  localparam int unsigned ClassQueueBeats = 8;
  localparam int unsigned ClassRequestBeats = 4;

  logic class_open = 1'b0;
  int unsigned class_frame_beats;
  int unsigned class_frame_words;
  int unsigned class_requested;
  int unsigned class_taken;
  int unsigned class_owed_half_held = 0;

  always @(posedge clk_i) begin
    if (!rst_ni || flushing || clear) begin
      class_open <= 1'b0;
    end else if (class_start) begin
      class_open <= 1'b1;
      class_frame_words = int'(class_channels);
      class_frame_beats = (class_frame_words + 3) / 4;
      class_requested = 0;
      class_taken = 0;
    end else if (class_open) begin
      int unsigned loaded;
      int unsigned popped;
      int unsigned held;
      loaded = class_taken + (cls_tvalid ? 1 : 0);
      popped = (loaded == class_frame_words) ? class_frame_beats : loaded / 4;
      held   = class_requested - popped;
      if (class_requested < class_frame_beats && held + ClassRequestBeats <= ClassQueueBeats) begin
        if (held + ClassRequestBeats == ClassQueueBeats) class_owed_half_held++;
        if (!read_req_valid) begin
          $error("class read request withheld with %0d beats held and %0d of %0d requested", held,
                 class_requested, class_frame_beats);
          errors++;
        end
      end
      if (read_req_valid && read_req_ready) class_requested += int'(read_req.beats);
      if (cls_tvalid && cls_tready) class_taken++;
    end
  end

  // Error response while a one-beat request waits. The directed frame has five beats, so its
  // one-beat second request is offered as soon as the first is taken. The server refuses it until
  // the flush, and the error on the first request's last beat arrives while it waits. The offer
  // must stay up until the flush drops it.
  logic one_beat_waiting = 1'b0;
  int unsigned directed_hits = 0;

  always @(posedge clk_i) begin
    if (rst_ni && !flushing && !clear && directed_hold) begin
      if (read_error && one_beat_waiting) directed_hits++;
      if (one_beat_waiting && !read_req_valid) begin
        $error("one-beat count read request withdrawn before it was taken, with no flush");
        errors++;
      end
    end
    one_beat_waiting <= rst_ni && read_req_valid && !read_req_ready &&
        read_req.beats == DmaLenWidth'(1);
  end

  task automatic class_error_waiting_request();
    int unsigned cycles;
    while (chain_state != ChainIdle || start_valid || apb_start_request) @(negedge clk_i);
    directed_frame = 1'b1;
    apb_start_request = 1'b1;
    cycles = 0;
    while ((directed_frame || directed_hold || chain_state != ChainIdle) && cycles < 20000) begin
      @(negedge clk_i);
      cycles++;
    end
    if (cycles >= 20000) begin
      $error("directed class frame did not end");
      errors++;
    end
  endtask

  // Result reference
  typedef struct packed {
    logic binner;
    logic set;
  } origin_t;

  origin_t ref_origin = '0;
  logic ref_running = 1'b0;
  chain_result_t ref_result = '0;
  origin_t ref_result_origin = '0;
  logic ref_result_class = 1'b0;
  logic [31:0] ref_chains = '0;
  logic [2:0] ref_error_code = '0;
  origin_t ref_error_origin = '0;
  int unsigned error_clear_meets_end = 0;
  int unsigned idle_flush_ends = 0;

  // A chain ends in the cycle after the end input, when DONE or ERROR first reads as set, and the
  // copy takes the values of the end input's cycle
  logic staged = 1'b0;
  chain_result_t staged_result;
  origin_t staged_origin;
  logic staged_class;

  always @(posedge clk_i) begin
    if (rst_ni) begin
      logic error_clear;
      error_clear = regs_write && (regs_write_index == 5'(RegResError));
      if (result_pulse !== staged) begin
        $error("RESULT pulse %b, a chain end was %0s staged", result_pulse, staged ? "" : "not");
        errors++;
      end
      if (staged) begin
        ref_result = staged_result;
        ref_result_origin = staged_origin;
        ref_result_class = staged_class;
        ref_chains++;
      end
      if (staged && staged_result.err_code != ErrNone && error_clear) error_clear_meets_end++;
      if (staged && staged_result.err_code != ErrNone &&
          (error_clear || ref_error_code == '0)) begin
        ref_error_code   = 3'(staged_result.err_code);
        ref_error_origin = staged_origin;
      end else if (error_clear) begin
        ref_error_code   = '0;
        ref_error_origin = '0;
      end
      staged = chain_end;
      if (chain_end) begin
        staged_result = chain_result;
        if (!ref_running) begin
          staged_result.layers_done = '0;
          idle_flush_ends++;
        end
        staged_origin = ref_origin;
        staged_class  = class_done && (chain_result.err_code == ErrNone);
      end
      if (chain_start) begin
        ref_origin  = '{binner: start_ready, set: start_ready && next_set};
        ref_running = 1'b1;
      end else if (chain_end) begin
        ref_origin  = '0;
        ref_running = 1'b0;
      end
    end
  end

  function automatic logic [31:0] expected_result_word(int unsigned index);
    unique case (index)
      0:
      return {
        15'd0,
        ref_result_class,
        6'd0,
        ref_result_origin.set,
        ref_result_origin.binner,
        3'd0,
        ref_result.stream_err,
        1'b0,
        3'(ref_result.err_code)
      };
      1: return ref_result.err_addr;
      2: return ref_result.layers_done;
      3: return ref_result.malformed_rows;
      4: return ref_result.cycles[31:0];
      5: return ref_result.cycles[63:32];
      6: return ref_result.events[31:0];
      7: return ref_result.events[63:32];
      8: return ref_result.adds[31:0];
      9: return ref_result.adds[63:32];
      10: return ref_chains;
      11: return {22'd0, ref_error_origin.set, ref_error_origin.binner, 5'd0, ref_error_code};
      default: return '0;
    endcase
  endfunction

  // Every result word, unlisted ones included, with the bus held
  task automatic check_results(string where);
    for (int unsigned index = 0; index < BinRegWords; index++) begin
      logic [31:0] data;
      read_reg(RegResultFirst + index, data);
      if (data !== expected_result_word(index)) begin
        $error("%s: result word %0d reads %h, expected %h", where, index, data,
               expected_result_word(index));
        errors++;
      end
    end
  endtask

  function automatic chain_result_t random_result(err_code_e code);
    chain_result_t result;
    result.err_code = code;
    result.err_addr = $urandom;
    result.stream_err = 1'($urandom_range(1));
    result.layers_done = $urandom_range(20);
    result.malformed_rows = $urandom;
    result.cycles = {$urandom, $urandom};
    result.events = {$urandom, $urandom};
    result.adds = {$urandom, $urandom};
    return result;
  endfunction

  // Result thread: ends chains that wait for it, sometimes together with a RES_ERROR clear, starts
  // chains from software, writes read-only result words and reads the copy back
  logic stimulus_done = 1'b0;
  int unsigned clear_at;

  // A RES_ERROR write in the current cycle, dropped by the caller at the next negedge
  task automatic write_result_error();
    regs_write = 1'b1;
    regs_index = 5'(RegResError);
    regs_write_index = 5'(RegResError);
    regs_wdata = $urandom;
  endtask

  initial begin
    chain_end_drive = 1'b0;
    chain_result = '0;
    stop = 1'b0;
    wait (rst_ni);
    while (!stimulus_done) begin
      @(negedge clk_i);
      if (chain_state == ChainEnding) begin
        bus.get(1);
        if (chain_state == ChainEnding) begin
          @(negedge clk_i);
          chain_result =
              random_result(($urandom_range(1) == 0) ? ErrNone : err_code_e'($urandom_range(7, 1)));
          chain_end_drive = 1'b1;
          stop = (chain_result.err_code != ErrNone);
          clear_at = $urandom_range(3);
          if (clear_at == 0) write_result_error();
          @(negedge clk_i);
          chain_end_drive = 1'b0;
          stop = 1'b0;
          regs_write = 1'b0;
          if (clear_at == 1) write_result_error();
          @(negedge clk_i);
          regs_write = 1'b0;
          check_results("chain end");
        end
        bus.put(1);
      end else if ($urandom_range(499) == 0) begin
        bus.get(1);
        if ($urandom_range(1) == 0) begin
          write_reg(RegResultFirst + $urandom_range(BinRegWords - 1), $urandom);
        end else if (chain_state == ChainIdle) begin
          apb_start_request = 1'b1;
        end
        check_results("between chains");
        bus.put(1);
      end
    end
  end

  // Flush: tready held low, the class word on the port taken first, then the clear, and the chain
  // ends with the error two cycles later. With no chain running it is the binner's own flush.
  int unsigned flushes = 0;

  task automatic flush(err_code_e code, bit from_idle);
    forever begin
      while (from_idle && chain_state != ChainIdle) @(negedge clk_i);
      bus.get(1);
      @(negedge clk_i);
      if (!from_idle || chain_state == ChainIdle) break;
      bus.put(1);
    end
    flushing = 1'b1;
    repeat ($urandom_range(30, 3)) @(negedge clk_i);
    while (cls_tvalid) @(negedge clk_i);
    clear = 1'b1;
    @(negedge clk_i);
    clear = 1'b0;
    @(negedge clk_i);
    chain_result = random_result(code);
    chain_end_drive = 1'b1;
    stop = 1'b1;
    @(negedge clk_i);
    chain_end_drive = 1'b0;
    stop = 1'b0;
    flushing = 1'b0;
    expected.delete();
    ref_open = 1'b0;
    next_set = 1'b0;
    flushes++;
    check_results("flush");
    bus.put(1);
  endtask

  // An error response on the count read-back stops the chain through a flush. Error frames are
  // only made while the stream is quiet, because the flush drops words that wait in the queue,
  // which the reference has already binned.
  initial begin
    wait (rst_ni);
    forever begin
      @(posedge clk_i);
      if (read_error) begin
        repeat ($urandom_range(24)) @(negedge clk_i);
        flush(ErrAxiRead, 1'b0);
        class_errors++;
      end
    end
  end

  task automatic class_error_window();
    error_window = 1'b1;
    error_frames = 0;
    for (
        int cycle = 0;
        cycle < 100000 && (error_frames < ErrorFrames || chain_state != ChainIdle);
        cycle++
    ) begin
      @(negedge clk_i);
      if (chain_state == ChainIdle && !start_valid && !apb_start_request && error_frames < ErrorFrames)
        apb_start_request = 1'b1;
    end
    error_window = 1'b0;
  endtask

  // Words stop, and the queue is empty once no word has been held for a while
  task automatic quiesce();
    int unsigned quiet;
    quiet = 0;
    for (int cycle = 0; cycle < 50000 && quiet < QuietCycles; cycle++) begin
      logic [31:0] status;
      bus.get(1);
      read_reg(RegStatus, status);
      bus.put(1);
      quiet = status[3] ? 0 : quiet + 1;
    end
    if (quiet < QuietCycles) begin
      $error("words still held after 50000 cycles");
      errors++;
    end
  endtask

  task automatic send_words(int unsigned windows);
    int unsigned goal;
    goal = windows_opened + windows;
    while (windows_opened < goal) begin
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
  endtask

  // Idle timeout. A word taken in or before the closing cycle of the timeout stays in the open
  // window, and a word taken in a later cycle opens a new one. Cycles are counted by the edges
  // seen so far, so a word driven while tb_cycle is n is taken in cycle n.
  localparam int unsigned IdleCycles = 400;
  localparam int unsigned IdleTrials = 16;

  longint unsigned tb_cycle = 0;
  int unsigned idle_offsets[int];

  always @(posedge clk_i) tb_cycle <= tb_cycle + 1;

  // Disable and enable again, with the reference cleared as the enable clears the block
  task automatic disable_binner();
    write_reg(RegCtrl, 0);
    expected.delete();
    ref_open = 1'b0;
  endtask

  task automatic enable_binner();
    write_reg(RegCtrl, 1);
    next_set = 1'b0;
    ref_events = 0;
    ref_backward = 0;
    ref_range = 0;
    ref_starts = 0;
    toggles++;
  endtask

  task automatic restart_with_idle(int unsigned cycles);
    bus.get(1);
    disable_binner();
    write_reg(3, cycles);
    enable_binner();
    bus.put(1);
  endtask

  task automatic wait_status_clear(logic [31:0] mask);
    logic [31:0] status;
    do begin
      bus.get(1);
      read_reg(RegStatus, status);
      bus.put(1);
    end while ((status & mask) != '0);
  endtask

  task automatic wait_unheld();
    wait_status_clear(32'h8);
  endtask

  // One word taken in exactly the given cycle, which must find tready high
  task automatic take_at(logic [63:0] word, longint unsigned target);
    while (tb_cycle < target) @(negedge clk_i);
    if (tb_cycle != target || !aer_tready) begin
      $error("idle word for cycle %0d: cycle %0d, tready %b", target, tb_cycle, aer_tready);
      errors++;
    end
    aer_tvalid = 1'b1;
    aer_tdata  = word;
    @(posedge clk_i);
    reference_word(word);
    @(negedge clk_i);
    aer_tvalid = 1'b0;
  endtask

  function automatic logic [63:0] idle_event(int unsigned column, int unsigned row);
    logic [63:0] word;
    word = '0;
    word[31:0] = now;
    word[40:32] = 9'(column);
    word[49:41] = 9'(row);
    return word;
  endfunction

  task automatic idle_step();
    restart_with_idle(IdleCycles);
    for (int trial = 0; trial < IdleTrials; trial++) begin
      int offset;
      bit right_after_open;
      longint unsigned taken;
      offset = trial % 4 - 1;
      right_after_open = (trial / 4) % 2 == 1;

      // Let the window close on its own, then open one and bin a word into it, either some
      // cycles later or in the cycle after the opening word. In the latter case both sets are
      // let go empty first, so that no bitmap is busy and the opening word is not held.
      wait_unheld();
      repeat (IdleCycles + 50) @(negedge clk_i);
      ref_open = 1'b0;
      if (right_after_open) begin
        wait_status_clear(32'h6);
        repeat (300) @(negedge clk_i);
      end
      take_at(idle_event(0, trial % Height), tb_cycle);
      if (!right_after_open) begin
        wait_unheld();
        repeat (8) @(negedge clk_i);
      end
      taken = tb_cycle;
      take_at(idle_event(1, trial % Height), taken);

      // The last word was binned in the next cycle, so the window closes IdleCycles later
      if (offset >= 1) begin
        while (tb_cycle < taken + 1 + IdleCycles + longint'(offset)) @(negedge clk_i);
        ref_open = 1'b0;
      end
      take_at(idle_event(2, trial % Height), taken + 1 + IdleCycles + longint'(offset));
      idle_offsets[offset]++;
    end
    wait_unheld();
    repeat (IdleCycles + 50) @(negedge clk_i);
    ref_open = 1'b0;

    // Every complete inference of the step starts before the timeout is switched off again
    for (int cycle = 0; cycle < 200000 && expected.size() >= Timesteps; cycle++) @(negedge clk_i);
    restart_with_idle(0);
  endtask

  // Stimulus
  logic [31:0] now;
  logic [31:0] counters[4];
  int unsigned toggles = 0;

  // A scan that runs on after a disable keeps the settings it started with. A 128-row window is
  // scanned, and when the directory piece of rows 64 to 95 is written, with the scan reading
  // about row 100, the binner is disabled and BIN_SHAPE is rewritten with 16 rows, code width 7
  // and one timestep. The region must still be the 128-row one, with every write inside it, and
  // no set may become full. The caller holds the bus.
  localparam int unsigned TallHeight = 128;
  localparam int unsigned TallEvents = 700;
  localparam int unsigned TallQuietCycles = 200;

  logic tall_watch = 1'b0;
  addr_t tall_bursts[$];
  int unsigned tall_burst_beats[$];

  always @(posedge clk_i) begin
    if (tall_watch && write_req_valid && write_req_ready) begin
      tall_bursts.push_back(write_req.addr);
      tall_burst_beats.push_back(int'(write_req.beats));
    end
    if (tall_watch && start_valid) begin
      $error("chain start requested by a scan that outlived its enable");
      errors++;
    end
  end

  function automatic int tall_burst_at(addr_t addr, int unsigned from);
    for (int i = int'(from); i < tall_bursts.size(); i++) begin
      if (tall_bursts[i] == addr) return i;
    end
    return -1;
  endfunction

  task automatic settings_during_scan();
    tall_frame_t frame;
    logic [31:0] status;
    logic [31:0] region_end;
    logic [31:0] next_offset;
    int unsigned cycles;
    int unsigned quiet;
    int unsigned bursts_at_shape;

    disable_binner();
    write_reg(4, (CodeWidth << 24) | ((Timesteps - 1) << 16) | (TallHeight << 8) | Width);
    write_reg(RegCtrl, 1);
    do read_reg(RegStatus, status); while (status[0]);

    // One window of events on every part of the map, closed by a marker
    frame = '0;
    now += 32'd1000;
    for (int event_index = 0; event_index < int'(TallEvents); event_index++) begin
      logic [63:0] word;
      int unsigned row, column, polarity;
      row = $urandom_range(TallHeight - 1);
      column = $urandom_range(Width - 1);
      polarity = $urandom_range(1);
      word = '0;
      word[31:0] = now;
      word[40:32] = 9'(column);
      word[49:41] = 9'(row);
      word[50] = 1'(polarity);
      @(negedge clk_i);
      aer_tvalid = 1'b1;
      aer_tdata  = word;
      while (!aer_tready) @(negedge clk_i);
      @(posedge clk_i);
      frame[polarity][row][column] = 1'b1;
      @(negedge clk_i);
      aer_tvalid = 1'b0;
    end
    tall_bursts.delete();
    tall_burst_beats.delete();
    tall_watch = 1'b1;
    @(negedge clk_i);
    aer_tvalid = 1'b1;
    aer_tdata  = {1'b1, 31'd0, now + WindowLength};
    while (!aer_tready) @(negedge clk_i);
    @(negedge clk_i);
    aer_tvalid = 1'b0;

    // Disable and shrink the map while the scan reads its last rows
    cycles = 0;
    while (tall_burst_at(Set0Base + 16 * 16, 0) < 0 && cycles < 20000) begin
      @(negedge clk_i);
      cycles++;
    end
    write_reg(RegCtrl, 0);
    write_reg(4, (7 << 24) | (0 << 16) | (16 << 8) | Width);
    bursts_at_shape = tall_bursts.size();
    expected.delete();
    ref_open = 1'b0;
    if (cycles >= 20000) begin
      $error("the tall scan wrote no directory piece for rows 64 to 95");
      errors++;
    end

    // The scan ends and its writes are answered
    cycles = 0;
    quiet = 0;
    while (quiet < TallQuietCycles && cycles < 50000) begin
      @(negedge clk_i);
      cycles++;
      if (write_req_valid || sink_left != 0 || done_delay.size() != 0) quiet = 0;
      else quiet++;
    end
    tall_watch = 1'b0;
    if (cycles >= 50000) begin
      $error("the scan did not end after the disable");
      errors++;
    end
    if (tall_burst_at(Set0Base + 16 * 24, bursts_at_shape) < 0) begin
      $error("the directory of rows 96 to 127 was not written after BIN_SHAPE changed");
      errors++;
    end

    // The region as the settings at the scan's start give it
    errors += check_region(Set0Base, TallHeight, CodeWidth, frame, 1000);
    next_offset = (TallHeight + 3) / 4;
    for (int row = 0; row < int'(TallHeight); row++) begin
      logic [31:0] entry;
      entry = read_word(Set0Base + 4 * row);
      if (entry[23:0] != next_offset[23:0]) begin
        $error("tall region row %0d: packet at beat %0d, expected %0d", row, entry[23:0],
               next_offset);
        errors++;
      end
      next_offset = 32'(entry[23:0]) + 32'(entry[31:24]);
    end
    region_end = Set0Base + 16 * next_offset;
    if (tall_bursts.size() == 0) begin
      $error("no write seen from the tall scan");
      errors++;
    end
    foreach (tall_bursts[i]) begin
      if (tall_bursts[i] < Set0Base || tall_bursts[i] + 16 * tall_burst_beats[i] > region_end) begin
        $error("tall scan write of %0d beats at %h, outside the region %h..%h",
               tall_burst_beats[i], tall_bursts[i], Set0Base, region_end);
        errors++;
      end
    end
    read_reg(RegStatus, status);
    if (status[2:1] != '0) begin
      $error("BIN_STATUS %h: a set became full from a scan after the disable", status);
      errors++;
    end
    $display("tall scan: %0d write bursts inside %0d region beats", tall_bursts.size(),
             next_offset);
  endtask

  initial begin
    aer_tvalid = 1'b0;
    aer_tdata = '0;
    regs_write = 1'b0;
    regs_index = '0;
    regs_write_index = '0;
    regs_wdata = '0;
    sink_left = 0;
    flushing = 1'b0;
    clear = 1'b0;
    repeat (4) @(posedge clk_i);
    rst_ni = 1'b1;

    bus.get(1);
    check_results("reset");
    write_reg(2, WindowLength);
    write_reg(3, 0);
    write_reg(4, (CodeWidth << 24) | ((Timesteps - 1) << 16) | (Height << 8) | Width);
    write_reg(5, Set0Base);
    write_reg(6, Set1Base);
    write_reg(7, TStride);
    write_reg(8, Chain0Base);
    write_reg(9, Chain1Base);
    write_reg(RegCtrl, 1);
    bus.put(1);

    now = 32'hFFFF_FF00;
    for (int phase = 0; phase < Phases; phase++) begin
      send_words(PhaseWindows + $urandom_range(PhaseWindows));
      quiesce();
      unique case (phase % 4)
        0: if (phase > 0) idle_step();
        1: begin
          // Disable and enable: windows and full sets not yet started are dropped, and the
          // counters start again
          bus.get(1);
          disable_binner();
          repeat ($urandom_range(3000)) @(negedge clk_i);
          enable_binner();
          bus.put(1);
        end
        2: begin
          class_error_window();
          class_error_waiting_request();
        end
        3: flush(($urandom_range(1) == 0) ? ErrAborted : ErrAxiWrite, phase >= 4);
        default: ;
      endcase
    end

    // Every complete inference must start, and every chain and frame end
    fork
      begin
        while (expected.size() > Timesteps || chain_state != ChainIdle) @(posedge clk_i);
      end
      begin
        repeat (MaxCycles) @(posedge clk_i);
        $error("timeout: %0d windows wait, chain state %s", expected.size(), chain_state.name());
        errors++;
      end
    join_any
    disable fork;
    stimulus_done = 1'b1;
    quiesce();

    bus.get(1);
    read_reg(RegEvents, counters[0]);
    read_reg(RegBackward, counters[1]);
    read_reg(RegRange, counters[2]);
    read_reg(RegStarts, counters[3]);
    if (counters[0] != ref_events || counters[1] != ref_backward || counters[2] != ref_range ||
        counters[3] != ref_starts) begin
      $error("counters %0d %0d %0d %0d, expected %0d %0d %0d %0d", counters[0], counters[1],
             counters[2], counters[3], ref_events, ref_backward, ref_range, ref_starts);
      errors++;
    end
    check_results("end");

    // The unlisted word 0x13C, and the unused bits of BIN_STATUS and BIN_SHAPE, read as zero
    read_reg(15, counters[0]);
    read_reg(1, counters[1]);
    read_reg(4, counters[2]);
    if (counters[0] != '0 || (counters[1] & ~32'h0001_1F0F) != '0
        || (counters[2] & ~32'h0F1F_FFFF) != '0) begin
      $error("reserved bits %h %h %h, expected zero", counters[0], counters[1] & ~32'h0001_1F0F,
             counters[2] & ~32'h0F1F_FFFF);
      errors++;
    end
    settings_during_scan();
    bus.put(1);

    if (starts < 6 || toggles == 0 || flushes == 0 || idle_flush_ends == 0 || class_frames_done < 2 ||
        ref_chains < 8 || class_errors < 2 || long_stalls == 0 || idle_offsets.size() != 4 ||
        class_owed_half_held == 0 || directed_frames == 0 || directed_hits != directed_frames) begin
      $error(
          "too little exercised: %0d starts, %0d toggles, %0d flushes (%0d from idle), %0d class frames, %0d chains, %0d read errors, %0d long class stalls, %0d requests owed with half the queue held, %0d of %0d directed errors with a one-beat request waiting",
          starts, toggles, flushes, idle_flush_ends, class_frames_done, ref_chains, class_errors,
          long_stalls, class_owed_half_held, directed_hits, directed_frames);
      errors++;
    end

    if (errors == 0) begin
      $display(
          "PASS tb_binner: %0d binner starts, %0d software starts, %0d chains, %0d class frames of %0d, %0d enable toggles, %0d flushes (%0d from idle), %0d read errors in class frames (%0d with a one-beat request waiting), %0d long class stalls, %0d error clears at a chain end, %0d events",
          starts, apb_starts, ref_chains, class_frames_done, class_frames, toggles, flushes,
          idle_flush_ends, class_errors, directed_hits, long_stalls, error_clear_meets_end,
          ref_events);
    end else begin
      $display("FAIL tb_binner: %0d errors", errors);
    end
    $finish;
  end

endmodule
