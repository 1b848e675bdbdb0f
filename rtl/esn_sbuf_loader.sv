// S-Buffer window loader.
// Checked windows sit in two slots and move through allocation, packet reads, row table writes
// and publication in order. A window gets its ring space in one piece before any packet is
// requested, its packet beats are written to the ring as they arrive and each packet header is
// checked on the way. The row table is written last, and the item is published once every beat
// of the window has landed in the banks.
module esn_sbuf_loader
  import esn_pkg::*;
#(
    localparam int unsigned RowIndexWidth = $clog2(MaxWindowRows),
    localparam int unsigned WindowBeatsWidth = SbufAddrWidth,
    localparam int unsigned TableBeatsWidth = $clog2((MaxWindowRows + 3) / 4) + 1
) (
    input  logic                                      clk_i,
    input  logic                                      rst_ni,
    input  logic                                      core_all_clear_i,
    input  layer_cfg_t                                seq_all_cfg_i,
    output logic                                      loader_idle_o,
    // Check stage
    input  logic                                      check_loader_req_valid_i,
    output logic                                      loader_check_req_ready_o,
    input  dma_req_t                                  check_loader_req_i,
    output logic                                      loader_check_dir_valid_o,
    output beat_t                                     loader_check_dir_data_o,
    output logic                                      loader_check_slot_free_o,
    input  logic                                      check_loader_row_valid_i,
    input  logic         [    RowIndexWidth-1:0]      check_loader_row_index_i,
    input  logic                                      check_loader_row_pass_i,
    input  logic         [   PacketLenWidth-1:0]      check_loader_row_length_i,
    input  logic         [ WindowBeatsWidth-1:0]      check_loader_row_offset_i,
    input  logic                                      check_loader_pass_valid_i,
    input  logic         [    RowIndexWidth-1:0]      check_loader_pass_index_i,
    input  logic                                      check_loader_run_valid_i,
    input  logic         [    RowIndexWidth-1:0]      check_loader_run_index_i,
    input  logic         [RegionOffsetWidth-1:0]      check_loader_run_offset_i,
    input  logic         [      DmaLenWidth-1:0]      check_loader_run_beats_i,
    input  logic                                      check_loader_close_i,
    input  sbuf_load_t                                check_loader_load_i,
    input  logic         [  TableBeatsWidth-1:0]      check_loader_table_beats_i,
    input  logic         [ WindowBeatsWidth-1:0]      check_loader_packet_beats_i,
    input  logic         [      RowIndexWidth:0]      check_loader_runs_i,
    input  logic                                      check_loader_malformed_i,
    // DMA read client
    output logic                                      sbuf_dma_read_req_valid_o,
    input  logic                                      dma_sbuf_read_req_ready_i,
    output dma_req_t                                  sbuf_dma_read_req_o,
    input  logic                                      dma_sbuf_read_valid_i,
    input  logic                                      dma_sbuf_read_last_i,
    input  beat_t                                     dma_sbuf_read_data_i,
    // Ring writes
    output logic                                      loader_ring_write_valid_o,
    output sbuf_addr_t                                loader_ring_write_addr_o,
    output beat_t                                     loader_ring_write_data_o,
    output logic                                      loader_ring_write_slot_o,
    input  logic         [        SbufBanks-1:0]      ring_loader_bank_room_i,
    input  logic         [                  1:0][3:0] ring_loader_landed_i,
    // Items
    output logic                                      loader_item_valid_o,
    output window_item_t                              loader_item_o,
    output logic         [ WindowBeatsWidth-1:0]      loader_item_beats_o,
    input  logic                                      item_loader_room_i,
    input  logic                                      item_loader_free_valid_i,
    input  logic         [ WindowBeatsWidth-1:0]      item_loader_free_beats_i,
    output logic                                      sbuf_regs_malformed_row_o
);

  localparam int unsigned Slots = 2;
  localparam int unsigned KindDepth = 16;
  localparam int unsigned KindWidth = $clog2(KindDepth);
  localparam int unsigned SumWidth = $clog2(NumLanes * 255 + 1);
  localparam int unsigned BitsWidth = SumWidth + CodeWidthWidth;
  localparam int unsigned PendingWidth = 8;
  localparam logic [SbufAddrWidth:0] RingBeats = (SbufAddrWidth + 1)'(SbufBeats);

  typedef enum logic [2:0] {
    SlotFree,
    SlotChecked,
    SlotAllocated,
    SlotReceived,
    SlotTabled
  } slot_state_e;

  typedef struct packed {
    logic pass;
    logic [PacketLenWidth-1:0] length;
    logic [WindowBeatsWidth-1:0] offset;
  } row_t;

  typedef struct packed {
    logic [RowIndexWidth-1:0]  row;
    logic [PacketLenWidth-1:0] length;
  } pass_t;

  typedef struct packed {
    logic [RegionOffsetWidth-1:0] offset;
    logic [DmaLenWidth-1:0] beats;
  } run_t;

  typedef struct packed {
    sbuf_load_t load;
    logic [TableBeatsWidth-1:0] table_beats;
    logic [WindowBeatsWidth-1:0] packet_beats;
    logic [RowIndexWidth:0] runs;
  } window_t;

  // Ring address a + b, both below SbufBeats
  function automatic sbuf_addr_t ring_add(sbuf_addr_t a, logic [WindowBeatsWidth-1:0] b);
    logic [SbufAddrWidth:0] sum;
    sum = {1'b0, a} + {1'b0, b};
    if (sum >= RingBeats) sum -= RingBeats;
    return sbuf_addr_t'(sum);
  endfunction

  row_t rows_q[Slots][MaxWindowRows];
  pass_t passes_q[Slots][MaxWindowRows];
  run_t runs_q[Slots][MaxWindowRows];
  window_t window_q[Slots];
  sbuf_addr_t base_q[Slots];
  sbuf_addr_t packet_base_q[Slots];
  slot_state_e [Slots-1:0] slot_state_q;
  logic [Slots-1:0][WindowBeatsWidth-1:0] landed_q;
  logic [Slots-1:0][WindowBeatsWidth-1:0] window_beats;

  logic fill_slot_q;
  logic issue_slot_q;
  logic receive_slot_q;
  logic table_slot_q;

  logic [WindowBeatsWidth-1:0] occupancy_q;
  sbuf_addr_t alloc_ptr_q;
  logic allocate;
  logic issue_active_q;
  logic [RowIndexWidth-1:0] issue_run_q;
  run_t issue_run;
  logic issue_req_valid;

  logic req_valid_q;
  dma_req_t req_q;
  logic req_space;
  logic req_load;
  logic req_from_check;
  logic kind_q[KindDepth];
  logic [KindWidth-1:0] kind_write_q;
  logic [KindWidth-1:0] kind_read_q;
  logic [KindWidth:0] kind_count_q;
  logic beat_packet;

  logic receive_fresh_q;
  logic [RowIndexWidth:0] receive_pass_q;
  logic [PacketLenWidth-1:0] receive_row_beat_q;
  logic [WindowBeatsWidth-1:0] receive_beats_q;
  sbuf_addr_t receive_addr_q;
  pass_t receive_row_q;
  logic [RowIndexWidth:0] receive_pass;
  logic [PacketLenWidth-1:0] receive_row_beat;
  logic [WindowBeatsWidth-1:0] receive_beats;
  sbuf_addr_t receive_addr;
  pass_t receive_row;
  logic receive_row_end;
  logic receive_window_end;
  logic receive_empty;

  logic header_count_ok;
  logic [SumWidth-1:0] header_sum;
  logic header_valid_s2;
  logic header_slot_s2;
  logic [RowIndexWidth-1:0] header_row_s2;
  logic [PacketLenWidth-1:0] header_length_s2;
  logic header_count_ok_s2;
  logic [SumWidth-1:0] header_sum_s2;
  logic [BitsWidth-1:0] header_bits_s2;
  logic [PacketLenWidth:0] header_need_s2;
  logic header_valid_s3;
  logic header_slot_s3;
  logic [RowIndexWidth-1:0] header_row_s3;
  logic [PacketLenWidth-1:0] header_length_s3;
  logic header_count_ok_s3;
  logic [PacketLenWidth:0] header_need_s3;
  logic header_fail_s3;

  logic [TableBeatsWidth-1:0] table_beat_q;
  sbuf_addr_t table_addr;
  beat_t table_data;
  logic table_ready;
  logic table_push;
  logic table_done;
  logic publish;

  logic [PendingWidth-1:0] malformed_pending_q;
  logic malformed_pulse_q;

  always_comb begin
    for (int slot = 0; slot < Slots; slot++) begin
      window_beats[slot] = WindowBeatsWidth'(window_q[slot].table_beats) +
          window_q[slot].packet_beats;
    end
  end

  // Slot arrays, written by the check stage into the fill slot
  assign loader_check_slot_free_o = slot_state_q[fill_slot_q] == SlotFree;

  always_ff @(posedge clk_i) begin
    if (check_loader_row_valid_i) begin
      rows_q[fill_slot_q][check_loader_row_index_i] <= '{
          pass: check_loader_row_pass_i,
          length: check_loader_row_length_i,
          offset: check_loader_row_offset_i
      };
    end
    if (header_fail_s3) begin
      rows_q[header_slot_s3][header_row_s3].pass <= 1'b0;
    end
    if (check_loader_pass_valid_i) begin
      passes_q[fill_slot_q][check_loader_pass_index_i] <= '{
          row: check_loader_row_index_i,
          length: check_loader_row_length_i
      };
    end
    if (check_loader_run_valid_i) begin
      runs_q[fill_slot_q][check_loader_run_index_i] <= '{
          offset: check_loader_run_offset_i,
          beats: check_loader_run_beats_i
      };
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int slot = 0; slot < Slots; slot++) begin
        window_q[slot] <= '0;
        base_q[slot] <= '0;
        packet_base_q[slot] <= '0;
      end
    end else if (core_all_clear_i) begin
      for (int slot = 0; slot < Slots; slot++) begin
        window_q[slot] <= '0;
        base_q[slot] <= '0;
        packet_base_q[slot] <= '0;
      end
    end else begin
      if (check_loader_close_i) begin
        window_q[fill_slot_q] <= '{
            load: check_loader_load_i,
            table_beats: check_loader_table_beats_i,
            packet_beats: check_loader_packet_beats_i,
            runs: check_loader_runs_i
        };
      end
      if (allocate) begin
        base_q[issue_slot_q] <= alloc_ptr_q;
        packet_base_q[issue_slot_q] <= ring_add(
            alloc_ptr_q, WindowBeatsWidth'(window_q[issue_slot_q].table_beats)
        );
      end
    end
  end

  // Allocation and run requests
  assign allocate = slot_state_q[issue_slot_q] == SlotChecked && !issue_active_q &&
      (SbufAddrWidth + 1)'(occupancy_q) + (SbufAddrWidth + 1)'(window_beats[issue_slot_q]) <=
      RingBeats;
  assign issue_run = runs_q[issue_slot_q][issue_run_q];
  assign issue_req_valid = issue_active_q && !check_loader_req_valid_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_slot_q <= 1'b0;
      issue_active_q <= 1'b0;
      issue_run_q <= '0;
      alloc_ptr_q <= '0;
      occupancy_q <= '0;
    end else if (core_all_clear_i) begin
      issue_slot_q <= 1'b0;
      issue_active_q <= 1'b0;
      issue_run_q <= '0;
      alloc_ptr_q <= '0;
      occupancy_q <= '0;
    end else begin
      if (allocate) begin
        alloc_ptr_q <= ring_add(alloc_ptr_q, window_beats[issue_slot_q]);
        issue_run_q <= '0;
        if (window_q[issue_slot_q].runs != '0) issue_active_q <= 1'b1;
        else issue_slot_q <= !issue_slot_q;
      end else if (req_load && !req_from_check && issue_active_q) begin
        issue_run_q <= issue_run_q + 1'b1;
        if ((RowIndexWidth + 1)'(issue_run_q) == window_q[issue_slot_q].runs - 1'b1) begin
          issue_active_q <= 1'b0;
          issue_slot_q   <= !issue_slot_q;
        end
      end
      occupancy_q <= occupancy_q + (allocate ? window_beats[issue_slot_q] : '0) -
          (item_loader_free_valid_i ? item_loader_free_beats_i : '0);
    end
  end

  // DMA request register, directory reads first. The kind of every request is queued when it is
  // loaded, so the returning beats can be steered in request order.
  assign req_space = (!req_valid_q || dma_sbuf_read_req_ready_i) &&
      kind_count_q < (KindWidth + 1)'(KindDepth);
  assign req_from_check = check_loader_req_valid_i;
  assign req_load = req_space && (check_loader_req_valid_i || issue_req_valid);
  assign loader_check_req_ready_o = req_space;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_valid_q <= 1'b0;
      req_q <= '0;
    end else if (core_all_clear_i) begin
      req_valid_q <= 1'b0;
      req_q <= '0;
    end else begin
      if (req_load) begin
        req_valid_q <= 1'b1;
        req_q <= req_from_check ? check_loader_req_i : '{
            addr: window_q[issue_slot_q].load.region + AddrWidth'({issue_run.offset, 4'h0}),
            beats: issue_run.beats
        };
      end else if (dma_sbuf_read_req_ready_i) begin
        req_valid_q <= 1'b0;
      end
    end
  end

  assign sbuf_dma_read_req_valid_o = req_valid_q;
  assign sbuf_dma_read_req_o = req_q;

  always_ff @(posedge clk_i) begin
    if (req_load) kind_q[kind_write_q] <= !req_from_check;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      kind_write_q <= '0;
      kind_read_q  <= '0;
      kind_count_q <= '0;
    end else if (core_all_clear_i) begin
      kind_write_q <= '0;
      kind_read_q  <= '0;
      kind_count_q <= '0;
    end else begin
      if (req_load) kind_write_q <= kind_write_q + 1'b1;
      if (dma_sbuf_read_valid_i && dma_sbuf_read_last_i) kind_read_q <= kind_read_q + 1'b1;
      kind_count_q <= kind_count_q + (KindWidth + 1)'(req_load) -
          (KindWidth + 1)'(dma_sbuf_read_valid_i && dma_sbuf_read_last_i);
    end
  end

  // Returning beats
  assign beat_packet = dma_sbuf_read_valid_i && kind_q[kind_read_q];
  assign loader_check_dir_valid_o = dma_sbuf_read_valid_i && !kind_q[kind_read_q];
  assign loader_check_dir_data_o = dma_sbuf_read_data_i;

  // Packet receive. The first beat of a window takes its start values straight from the slot,
  // because the next window's data can follow the last beat of the previous one.
  assign receive_pass = receive_fresh_q ? '0 : receive_pass_q;
  assign receive_row_beat = receive_fresh_q ? '0 : receive_row_beat_q;
  assign receive_beats = receive_fresh_q ? '0 : receive_beats_q;
  assign receive_addr = receive_fresh_q ? packet_base_q[receive_slot_q] : receive_addr_q;
  assign receive_row = receive_fresh_q ? passes_q[receive_slot_q][0] : receive_row_q;
  assign receive_row_end = receive_row_beat == receive_row.length - 1'b1;
  assign receive_window_end = beat_packet &&
      receive_beats == window_q[receive_slot_q].packet_beats - 1'b1;
  assign receive_empty = slot_state_q[receive_slot_q] == SlotAllocated &&
      window_q[receive_slot_q].packet_beats == '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      receive_slot_q <= 1'b0;
      receive_fresh_q <= 1'b1;
      receive_pass_q <= '0;
      receive_row_beat_q <= '0;
      receive_beats_q <= '0;
      receive_addr_q <= '0;
      receive_row_q <= '0;
    end else if (core_all_clear_i) begin
      receive_slot_q <= 1'b0;
      receive_fresh_q <= 1'b1;
      receive_pass_q <= '0;
      receive_row_beat_q <= '0;
      receive_beats_q <= '0;
      receive_addr_q <= '0;
      receive_row_q <= '0;
    end else if (beat_packet) begin
      receive_fresh_q <= receive_window_end;
      receive_beats_q <= receive_beats + 1'b1;
      receive_addr_q  <= ring_add(receive_addr, WindowBeatsWidth'(1));
      if (receive_row_end) begin
        receive_pass_q <= receive_pass + 1'b1;
        receive_row_beat_q <= '0;
        receive_row_q <= passes_q[receive_slot_q][RowIndexWidth'(receive_pass+1'b1)];
      end else begin
        receive_pass_q <= receive_pass;
        receive_row_beat_q <= receive_row_beat + 1'b1;
        receive_row_q <= receive_row;
      end
      if (receive_window_end) receive_slot_q <= !receive_slot_q;
    end else if (receive_empty) begin
      receive_slot_q <= !receive_slot_q;
    end
  end

  // Header check: counts against the row width, then the packet length they need
  always_comb begin
    header_count_ok = 1'b1;
    header_sum = '0;
    for (int channel = 0; channel < NumLanes; channel++) begin
      logic [7:0] count;
      count = dma_sbuf_read_data_i[channel*8+:8];
      if (count > seq_all_cfg_i.in_width) header_count_ok = 1'b0;
      header_sum += SumWidth'(count);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      header_valid_s2 <= 1'b0;
      header_slot_s2 <= 1'b0;
      header_row_s2 <= '0;
      header_length_s2 <= '0;
      header_count_ok_s2 <= 1'b0;
      header_sum_s2 <= '0;
    end else if (core_all_clear_i) begin
      header_valid_s2 <= 1'b0;
      header_slot_s2 <= 1'b0;
      header_row_s2 <= '0;
      header_length_s2 <= '0;
      header_count_ok_s2 <= 1'b0;
      header_sum_s2 <= '0;
    end else begin
      header_valid_s2 <= beat_packet && receive_row_beat == '0;
      if (beat_packet && receive_row_beat == '0) begin
        header_slot_s2 <= receive_slot_q;
        header_row_s2 <= receive_row.row;
        header_length_s2 <= receive_row.length;
        header_count_ok_s2 <= header_count_ok;
        header_sum_s2 <= header_sum;
      end
    end
  end

  // The packet length a header needs takes its own stage, since the code width comes from the
  // widely shared layer settings. The compare follows in stage 3.
  assign header_bits_s2 = BitsWidth'(header_sum_s2) * BitsWidth'(seq_all_cfg_i.in_code_width);
  assign header_need_s2 = (PacketLenWidth + 1)'((header_bits_s2 + BitsWidth'(127)) >> 7) + 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      header_valid_s3 <= 1'b0;
      header_slot_s3 <= 1'b0;
      header_row_s3 <= '0;
      header_length_s3 <= '0;
      header_count_ok_s3 <= 1'b0;
      header_need_s3 <= '0;
    end else if (core_all_clear_i) begin
      header_valid_s3 <= 1'b0;
      header_slot_s3 <= 1'b0;
      header_row_s3 <= '0;
      header_length_s3 <= '0;
      header_count_ok_s3 <= 1'b0;
      header_need_s3 <= '0;
    end else begin
      header_valid_s3 <= header_valid_s2;
      if (header_valid_s2) begin
        header_slot_s3 <= header_slot_s2;
        header_row_s3 <= header_row_s2;
        header_length_s3 <= header_length_s2;
        header_count_ok_s3 <= header_count_ok_s2;
        header_need_s3 <= header_need_s2;
      end
    end
  end

  assign header_fail_s3 = header_valid_s3 &&
      (!header_count_ok_s3 || header_need_s3 > (PacketLenWidth + 1)'(header_length_s3));

  // Row table, once every header of the window has been checked
  assign table_addr = ring_add(base_q[table_slot_q], WindowBeatsWidth'(table_beat_q));
  assign table_ready = slot_state_q[table_slot_q] == SlotReceived &&
      !(header_valid_s2 && header_slot_s2 == table_slot_q) &&
      !(header_valid_s3 && header_slot_s3 == table_slot_q);
  assign table_push = table_ready && !beat_packet && ring_loader_bank_room_i[table_addr[$clog2(
      SbufBanks
  )-1:0]];
  assign table_done = table_push && table_beat_q == window_q[table_slot_q].table_beats - 1'b1;

  always_comb begin
    table_data = '0;
    for (int lane = 0; lane < 4; lane++) begin
      logic [TableBeatsWidth+1:0] row_index;
      row_t row;
      window_row_t entry;
      row_index = {table_beat_q, 2'(lane)};
      row = rows_q[table_slot_q][RowIndexWidth'(row_index)];
      entry = '0;
      if (row_index < (TableBeatsWidth + 2)'(window_q[table_slot_q].load.window_rows) && row.pass)
      begin
        entry = '{
            valid: 1'b1,
            length: row.length,
            reserved: '0,
            ring_offset: ring_add(packet_base_q[table_slot_q], row.offset)
        };
      end
      table_data[lane*32+:32] = entry;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      table_slot_q <= 1'b0;
      table_beat_q <= '0;
    end else if (core_all_clear_i) begin
      table_slot_q <= 1'b0;
      table_beat_q <= '0;
    end else begin
      if (table_push) table_beat_q <= table_done ? '0 : table_beat_q + 1'b1;
      if (publish) table_slot_q <= !table_slot_q;
    end
  end

  // Ring write port, DMA beats first
  assign loader_ring_write_valid_o = beat_packet || table_push;
  assign loader_ring_write_addr_o = beat_packet ? receive_addr : table_addr;
  assign loader_ring_write_data_o = beat_packet ? dma_sbuf_read_data_i : table_data;
  assign loader_ring_write_slot_o = beat_packet ? receive_slot_q : table_slot_q;

  // Publication once the whole window has landed
  assign publish = slot_state_q[table_slot_q] == SlotTabled &&
      landed_q[table_slot_q] == window_beats[table_slot_q] && item_loader_room_i;
  assign loader_item_valid_o = publish;
  assign loader_item_o = '{
          ctx_slot: window_q[table_slot_q].load.ctx_slot,
          ib: window_q[table_slot_q].load.ib,
          last_ib: window_q[table_slot_q].load.last_ib,
          release_ib: window_q[table_slot_q].load.release_ib,
          release_all: window_q[table_slot_q].load.release_all,
          ring_base: base_q[table_slot_q]
      };
  assign loader_item_beats_o = window_beats[table_slot_q];

  // Slot states
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_slot_q <= 1'b0;
      slot_state_q <= {Slots{SlotFree}};
      landed_q <= '0;
    end else if (core_all_clear_i) begin
      fill_slot_q <= 1'b0;
      slot_state_q <= {Slots{SlotFree}};
      landed_q <= '0;
    end else begin
      if (check_loader_close_i) fill_slot_q <= !fill_slot_q;
      for (int slot = 0; slot < Slots; slot++) begin
        if (check_loader_close_i && fill_slot_q == slot[0]) slot_state_q[slot] <= SlotChecked;
        if (allocate && issue_slot_q == slot[0]) slot_state_q[slot] <= SlotAllocated;
        if ((receive_window_end || receive_empty) && receive_slot_q == slot[0])
          slot_state_q[slot] <= SlotReceived;
        if (table_done && table_slot_q == slot[0]) slot_state_q[slot] <= SlotTabled;
        if (publish && table_slot_q == slot[0]) slot_state_q[slot] <= SlotFree;
        if (allocate && issue_slot_q == slot[0]) landed_q[slot] <= '0;
        else landed_q[slot] <= landed_q[slot] + WindowBeatsWidth'(ring_loader_landed_i[slot]);
      end
    end
  end

  // One pulse per malformed row. Directory and header failures can meet in one cycle, so they
  // are counted first.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      malformed_pending_q <= '0;
      malformed_pulse_q   <= 1'b0;
    end else if (core_all_clear_i) begin
      malformed_pending_q <= '0;
      malformed_pulse_q   <= 1'b0;
    end else begin
      logic [PendingWidth-1:0] total;
      total = malformed_pending_q + PendingWidth'(check_loader_malformed_i) +
          PendingWidth'(header_fail_s3);
      malformed_pulse_q   <= total != '0;
      malformed_pending_q <= total - PendingWidth'(total != '0);
    end
  end

  assign sbuf_regs_malformed_row_o = malformed_pulse_q;

  assign loader_idle_o = slot_state_q == {Slots{SlotFree}} && !req_valid_q && kind_count_q == '0 &&
      !header_valid_s2 && !header_valid_s3 && malformed_pending_q == '0 && !malformed_pulse_q && occupancy_q == '0;

endmodule
