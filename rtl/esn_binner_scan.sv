// Bitmaps and their scan. Each bitmap is a 128-row RAM of 256 one-bit slices (polarity 0 in bits
// [127:0], polarity 1 above), so an event sets its bit with no read. A closed bitmap is read one
// row per cycle into a two-row buffer, and each row is cleared in the cycle after its read. A
// two-channel instance of the group's row encoder codes the rows with channel c at bit 128 * c,
// and the group's writer appends packets and the directory to the timestep's region in contexts
// of 32 rows. Both bitmaps are swept to
// zero together, one row per cycle, after reset, on enable and after a flush.
module esn_binner_scan
  import esn_pkg::*;
(
    input  logic              clk_i,
    input  logic              rst_ni,
    input  bin_cfg_t          regs_all_cfg_i,
    input  logic              regs_all_enable_rise_i,
    input  logic              regs_all_enable_fall_i,
    input  logic              seq_bin_flushing_i,
    input  logic              core_bin_clear_i,
    // Bit writes and closed windows from the intake
    input  logic              intake_scan_write_valid_i,
    input  logic              intake_scan_write_bitmap_i,
    input  coord_t            intake_scan_write_row_i,
    input  logic              intake_scan_write_polarity_i,
    input  coord_t            intake_scan_write_col_i,
    input  logic              intake_scan_close_i,
    input  logic              intake_scan_close_bitmap_i,
    input  bin_window_t       intake_scan_close_window_i,
    output logic              scan_intake_sweeping_o,
    output logic        [1:0] scan_intake_bitmap_busy_o,
    // Sets
    input  logic        [1:0] sets_scan_full_i,
    output logic              scan_sets_done_o,
    output logic              scan_sets_done_set_o,
    // DMA write client
    output logic              scan_dma_req_valid_o,
    input  logic              dma_scan_req_ready_i,
    output dma_req_t          scan_dma_req_o,
    output logic              scan_dma_data_valid_o,
    input  logic              dma_scan_data_ready_i,
    output dma_wdata_t        scan_dma_data_o,
    input  logic              dma_scan_write_done_i
);

  localparam int unsigned NumRows = MaxMapSize;
  localparam int unsigned RowAddrWidth = $clog2(NumRows);
  localparam int unsigned NumChannels = 2;
  localparam int unsigned PacketChannels = 16;
  localparam int unsigned ChunkBits = 64;
  localparam int unsigned RowChunks = BinRowBits / ChunkBits;
  localparam int unsigned BeatDepth = 16;
  localparam int unsigned ContextRows = MaxTileRows;
  localparam int unsigned OutstandingWidth = 8;
  localparam logic [2:0] RowStrideLog2 = 3'd7;

  typedef enum logic [1:0] {
    ScanIdle,
    ScanRegion,
    ScanBase,
    ScanActive
  } scan_state_e;

  typedef struct packed {
    logic [RowChunks-1:0]  chunks;
    logic [BinRowBits-1:0] bits;
  } row_entry_t;

  typedef struct packed {
    logic [SizeWidth-1:0]        height;
    logic [BinTimestepWidth-1:0] last_timestep;
    logic [CodeWidthWidth-1:0]   code_width;
    addr_t                       set_base;
    addr_t                       t_stride;
  } scan_cfg_t;

  scan_state_e state_q;
  logic [1:0] busy_q;
  bin_window_t [1:0] window_q;
  logic next_bitmap_q;
  logic bitmap_q;
  logic counted_q;
  bin_window_t scan_window_q;
  scan_cfg_t scan_cfg_q;
  addr_t offset_q;
  addr_t region_q;

  logic sweep_pending_q;
  logic sweep_q;
  logic [RowAddrWidth-1:0] sweep_row_q;

  logic [SizeWidth-1:0] read_row_q;
  logic read_s1_q;
  logic [RowAddrWidth-1:0] read_row_s1_q;
  logic read_last_s1_q;
  logic buffer_valid;
  logic [1:0] buffer_count;
  row_entry_t head;
  logic [SizeWidth-1:0] writer_row_q;
  logic [OutstandingWidth-1:0] outstanding_q;

  logic restart;
  logic scan_start;
  logic reading;
  logic rows_owed;
  logic read_issue;
  logic row_release;
  logic writer_pop;
  logic writer_idle;
  logic encoder_idle;
  logic last_timestep;
  logic scan_done;
  logic [BinRowBits-1:0] read_data[2];
  row_entry_t read_entry;

  assign restart = regs_all_enable_rise_i || regs_all_enable_fall_i;

  // Scan control
  // An enable or disable drops the closed windows, so none may start its scan in that cycle
  assign scan_start = (state_q == ScanIdle) && busy_q[next_bitmap_q] &&
      !sets_scan_full_i[window_q[next_bitmap_q].set] && !scan_intake_sweeping_o &&
      !seq_bin_flushing_i && !restart;
  assign reading = (state_q == ScanActive) && (read_row_q != scan_cfg_q.height);
  assign rows_owed = (state_q == ScanRegion) || (state_q == ScanBase) || reading || read_s1_q;
  assign last_timestep = (scan_window_q.timestep == scan_cfg_q.last_timestep);
  assign scan_done = (state_q == ScanActive) && !reading && !read_s1_q &&
      !buffer_valid && (writer_row_q == scan_cfg_q.height) && writer_idle &&
      encoder_idle && (!last_timestep || (outstanding_q == '0));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= ScanIdle;
      next_bitmap_q <= 1'b0;
      bitmap_q <= 1'b0;
      counted_q <= 1'b0;
    end else if (core_bin_clear_i) begin
      state_q <= ScanIdle;
      next_bitmap_q <= 1'b0;
      bitmap_q <= 1'b0;
      counted_q <= 1'b0;
    end else begin
      unique case (state_q)
        ScanIdle: begin
          if (scan_start) begin
            state_q <= ScanRegion;
          end
        end
        ScanRegion: state_q <= ScanBase;
        ScanBase: state_q <= ScanActive;
        ScanActive: begin
          if (scan_done) begin
            state_q <= ScanIdle;
          end
        end
        default: state_q <= ScanIdle;
      endcase
      if (scan_start) begin
        next_bitmap_q <= !next_bitmap_q;
        bitmap_q <= next_bitmap_q;
        counted_q <= 1'b1;
      end
      if (restart) begin
        next_bitmap_q <= 1'b0;
        counted_q <= 1'b0;
      end
    end
  end

  // Settings of the scan, taken at its start. Settings can be written once the binner is
  // disabled, and a scan that was under way then still runs to its end on its own copy.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scan_cfg_q <= '0;
    end else if (scan_start) begin
      scan_cfg_q.height <= regs_all_cfg_i.height;
      scan_cfg_q.last_timestep <= regs_all_cfg_i.last_timestep;
      scan_cfg_q.code_width <= regs_all_cfg_i.code_width;
      scan_cfg_q.set_base <= regs_all_cfg_i.set_base[window_q[next_bitmap_q].set];
      scan_cfg_q.t_stride <= regs_all_cfg_i.t_stride;
    end
  end

  // Region of the timestep, two stages for the multiply and the add
  always_ff @(posedge clk_i) begin
    if (scan_start) begin
      scan_window_q <= window_q[next_bitmap_q];
    end
    if (state_q == ScanRegion) begin
      offset_q <= addr_t'(scan_window_q.timestep) * scan_cfg_q.t_stride;
    end
    if (state_q == ScanBase) begin
      region_q <= scan_cfg_q.set_base + offset_q;
    end
  end

  assign scan_sets_done_o = scan_done && counted_q && last_timestep;
  assign scan_sets_done_set_o = scan_window_q.set;

  // Closed bitmaps. A disable or enable drops every closed window that is not being read.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= '0;
    end else if (core_bin_clear_i) begin
      busy_q <= '0;
    end else begin
      for (int b = 0; b < 2; b++) begin
        if (restart && !((state_q != ScanIdle) && (bitmap_q == b[0]))) begin
          busy_q[b] <= 1'b0;
        end else if (intake_scan_close_i && (intake_scan_close_bitmap_i == b[0])) begin
          busy_q[b] <= 1'b1;
        end else if (read_s1_q && read_last_s1_q && (bitmap_q == b[0])) begin
          busy_q[b] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (intake_scan_close_i) begin
      window_q[intake_scan_close_bitmap_i] <= intake_scan_close_window_i;
    end
  end

  assign scan_intake_bitmap_busy_o = busy_q;

  // Sweep, after the rows of a scan under way have been read
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sweep_pending_q <= 1'b1;
      sweep_q <= 1'b0;
      sweep_row_q <= '0;
    end else begin
      if (core_bin_clear_i || regs_all_enable_rise_i) begin
        sweep_pending_q <= 1'b1;
        sweep_q <= 1'b0;
        sweep_row_q <= '0;
      end else if (sweep_pending_q && !rows_owed) begin
        sweep_pending_q <= 1'b0;
        sweep_q <= 1'b1;
      end else if (sweep_q) begin
        sweep_row_q <= sweep_row_q + 1'b1;
        if (sweep_row_q == RowAddrWidth'(NumRows - 1)) begin
          sweep_q <= 1'b0;
        end
      end
    end
  end

  assign scan_intake_sweeping_o = sweep_pending_q || sweep_q;

  // Row reads, one ahead of the encoder
  assign read_issue = reading && (32'(buffer_count) + 32'(read_s1_q) < 2) && !sweep_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_row_q <= '0;
      read_s1_q <= 1'b0;
      read_row_s1_q <= '0;
      read_last_s1_q <= 1'b0;
    end else if (core_bin_clear_i) begin
      read_row_q <= '0;
      read_s1_q <= 1'b0;
      read_row_s1_q <= '0;
      read_last_s1_q <= 1'b0;
    end else begin
      if (state_q == ScanBase) begin
        read_row_q <= '0;
      end else if (read_issue) begin
        read_row_q <= read_row_q + 1'b1;
      end
      read_s1_q <= read_issue;
      if (read_issue) begin
        read_row_s1_q  <= read_row_q[RowAddrWidth-1:0];
        read_last_s1_q <= (read_row_q + 1'b1 == scan_cfg_q.height);
      end
    end
  end

  // Bitmap RAMs: the sweep, the scan's clear and the intake's bit write never meet on one RAM.
  // An event writes its own one-hot bit as data, because a data bit shared by all 256 slices
  // would be one net driving every macro data pin.
  logic [BinRowBits-1:0] event_bit;

  always_comb begin
    event_bit = '0;
    event_bit[{intake_scan_write_polarity_i, intake_scan_write_col_i}] = 1'b1;
  end

  for (genvar b = 0; b < 2; b++) begin : gen_bitmap
    logic                    clear_row;
    logic                    event_write;
    logic [  BinRowBits-1:0] write_enable;
    logic [RowAddrWidth-1:0] write_row;
    logic [  BinRowBits-1:0] write_data;
    logic [  BinRowBits-1:0] read_enable;

    assign clear_row   = sweep_q || (read_s1_q && (bitmap_q == b[0]));
    assign event_write = intake_scan_write_valid_i && (intake_scan_write_bitmap_i == b[0]);

    always_comb begin
      if (clear_row) begin
        write_enable = '1;
        write_data   = '0;
      end else begin
        write_enable = event_write ? event_bit : '0;
        write_data   = event_bit;
      end
      if (sweep_q) begin
        write_row = sweep_row_q;
      end else if (clear_row) begin
        write_row = read_row_s1_q;
      end else begin
        write_row = intake_scan_write_row_i;
      end
    end

    assign read_enable = {BinRowBits{read_issue && (bitmap_q == b[0])}};

    esn_ram_1r1w #(
        .Depth (NumRows),
        .Width (BinRowBits),
        .Slices(BinRowBits)
    ) u_bitmap (
        .clk_i  (clk_i),
        .re_i   (read_enable),
        .raddr_i(read_row_q[RowAddrWidth-1:0]),
        .rdata_o(read_data[b]),
        .we_i   (write_enable),
        .waddr_i(write_row),
        .wdata_i(write_data)
    );
  end

  // Row buffer
  always_comb begin
    read_entry.bits = read_data[bitmap_q];
    for (int chunk = 0; chunk < RowChunks; chunk++) begin
      read_entry.chunks[chunk] = |read_entry.bits[chunk*ChunkBits+:ChunkBits];
    end
  end

  esn_fifo #(
      .entry_t(row_entry_t),
      .Depth  (2)
  ) u_buffer (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (core_bin_clear_i),
      .push_i     (read_s1_q),
      .push_data_i(read_entry),
      .pop_i      (row_release),
      .valid_o    (buffer_valid),
      .head_o     (head),
      .full_o     (),
      .count_o    (buffer_count)
  );

  // Rows as the writer sees them, in contexts of 32 rows
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      writer_row_q <= '0;
    end else if (core_bin_clear_i || (state_q == ScanBase)) begin
      writer_row_q <= '0;
    end else if (writer_pop) begin
      writer_row_q <= writer_row_q + 1'b1;
    end
  end

  // Scan writes not yet answered
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_q <= '0;
    end else if (core_bin_clear_i) begin
      outstanding_q <= '0;
    end else begin
      outstanding_q <= outstanding_q + OutstandingWidth'(scan_dma_req_valid_o && dma_scan_req_ready_i)
          - OutstandingWidth'(dma_scan_write_done_i);
    end
  end

  // Row encoder and writer
  logic [$clog2(BeatDepth+1)-1:0] beat_count;
  beat_t beat;
  logic beat_pop;
  logic record_valid;
  logic [NumChannels-1:0][7:0] counts;
  logic [PacketChannels-1:0][7:0] packet_counts;
  logic [PacketLenWidth-1:0] data_beats;
  logic record_pop;

  esn_gap_row_encoder #(
      .NumChannels(NumChannels)
  ) u_row_encoder (
      .clk_i                        (clk_i),
      .rst_ni                       (rst_ni),
      .core_all_clear_i             (core_bin_clear_i),
      .code_width_i                 (scan_cfg_q.code_width),
      .stride_log2_i                (RowStrideLog2),
      .bitmap_encoder_valid_i       (buffer_valid),
      .bitmap_encoder_bits_i        (head.bits),
      .bitmap_encoder_chunks_i      (head.chunks),
      .encoder_bitmap_release_o     (row_release),
      .encoder_writer_beat_count_o  (beat_count),
      .encoder_writer_beat_o        (beat),
      .writer_encoder_beat_pop_i    (beat_pop),
      .encoder_writer_record_valid_o(record_valid),
      .encoder_writer_counts_o      (counts),
      .encoder_writer_data_beats_o  (data_beats),
      .writer_encoder_record_pop_i  (record_pop),
      .encoder_idle_o               (encoder_idle)
  );

  // Channels 2 to 15 of the packet header count zero
  assign packet_counts = $bits(packet_counts)'(counts);

  esn_gap_writer u_writer (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .core_all_clear_i(core_bin_clear_i),
      .directory_beats_i(6'((scan_cfg_q.height + 8'd3) >> 2)),
      .out_height_i(scan_cfg_q.height),
      .row_writer_valid_i((state_q == ScanActive) && (writer_row_q != scan_cfg_q.height)),
      .row_writer_region_i(region_q),
      .row_writer_row_i(writer_row_q[CoordWidth-1:0]),
      .row_writer_offset_index_i('0),
      .row_writer_ctx_first_i(writer_row_q[4:0] == '0),
      .row_writer_ctx_last_i        ((writer_row_q[4:0] == 5'(ContextRows - 1)) ||
                                     (writer_row_q + 1'b1 == scan_cfg_q.height)),
      .writer_row_pop_o(writer_pop),
      .encoder_writer_beat_count_i(beat_count),
      .encoder_writer_beat_i(beat),
      .writer_encoder_beat_pop_o(beat_pop),
      .encoder_writer_record_valid_i(record_valid),
      .encoder_writer_counts_i(packet_counts),
      .encoder_writer_data_beats_i(data_beats),
      .writer_encoder_record_pop_o(record_pop),
      .writer_dma_req_valid_o(scan_dma_req_valid_o),
      .dma_writer_req_ready_i(dma_scan_req_ready_i),
      .writer_dma_req_o(scan_dma_req_o),
      .writer_dma_data_valid_o(scan_dma_data_valid_o),
      .dma_writer_data_ready_i(dma_scan_data_ready_i),
      .writer_dma_data_o(scan_dma_data_o),
      .writer_idle_o(writer_idle)
  );

endmodule
