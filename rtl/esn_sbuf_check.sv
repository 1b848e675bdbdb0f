// S-Buffer directory stage.
// For each load request we fetch the directory beats of the window's rows and then check one
// row per cycle against the region bounds and the end of the previous passing row. Passing rows
// get their place in the window, and rows that are adjacent in DRAM are merged into runs that
// the loader later requests as one read. The results go straight into the loader's slot arrays.
module esn_sbuf_check
  import esn_pkg::*;
#(
    localparam int unsigned RowIndexWidth = $clog2(MaxWindowRows),
    localparam int unsigned WindowBeatsWidth = SbufAddrWidth,
    localparam int unsigned TableBeatsWidth = $clog2((MaxWindowRows + 3) / 4) + 1
) (
    input  logic                               clk_i,
    input  logic                               rst_ni,
    input  logic                               core_all_clear_i,
    input  layer_cfg_t                         seq_all_cfg_i,
    input  logic                               seq_all_cfg_load_i,
    // Load requests
    input  logic                               seq_sbuf_load_valid_i,
    output logic                               sbuf_seq_load_ready_o,
    input  sbuf_load_t                         seq_sbuf_load_i,
    output logic                               check_idle_o,
    // Directory read
    output logic                               check_loader_req_valid_o,
    input  logic                               loader_check_req_ready_i,
    output dma_req_t                           check_loader_req_o,
    input  logic                               loader_check_dir_valid_i,
    input  beat_t                              loader_check_dir_data_i,
    // Slot arrays of the window being checked
    input  logic                               loader_check_slot_free_i,
    output logic                               check_loader_row_valid_o,
    output logic       [    RowIndexWidth-1:0] check_loader_row_index_o,
    output logic                               check_loader_row_pass_o,
    output logic       [   PacketLenWidth-1:0] check_loader_row_length_o,
    output logic       [ WindowBeatsWidth-1:0] check_loader_row_offset_o,
    output logic                               check_loader_pass_valid_o,
    output logic       [    RowIndexWidth-1:0] check_loader_pass_index_o,
    output logic                               check_loader_run_valid_o,
    output logic       [    RowIndexWidth-1:0] check_loader_run_index_o,
    output logic       [RegionOffsetWidth-1:0] check_loader_run_offset_o,
    output logic       [      DmaLenWidth-1:0] check_loader_run_beats_o,
    // Window summary
    output logic                               check_loader_close_o,
    output sbuf_load_t                         check_loader_load_o,
    output logic       [  TableBeatsWidth-1:0] check_loader_table_beats_o,
    output logic       [ WindowBeatsWidth-1:0] check_loader_packet_beats_o,
    output logic       [      RowIndexWidth:0] check_loader_runs_o,
    output logic                               check_loader_malformed_o
);

  localparam int unsigned DirBeats = (MaxWindowRows + 3) / 4 + 1;
  localparam int unsigned DirBeatWidth = $clog2(DirBeats + 1);
  localparam int unsigned LimitWidth = 2 * SizeWidth + 1;
  localparam int unsigned EndWidth = RegionOffsetWidth + 1;

  typedef enum logic [1:0] {
    CheckIdle,
    CheckRequest,
    CheckRows,
    CheckClose
  } check_state_e;

  check_state_e state_q;
  sbuf_load_t load_q;
  logic [DirBeatWidth-1:0] dir_beats_q;
  logic [DirBeatWidth-1:0] dir_arrived_q;
  beat_t dir_q[DirBeats];

  logic [CoordWidth-1:0] dir_first_beat;
  logic [CoordWidth-2:0] window_last_beat;

  logic [5:0] directory_beats_q;
  logic [LimitWidth-1:0] region_limit_q;

  logic [RowIndexWidth:0] walk_row_q;
  logic [DirBeatWidth-1:0] walk_beat_q;
  logic [1:0] walk_lane_q;
  logic walk_go_s1;
  logic walk_last_s1;

  logic entry_valid_s2;
  logic entry_last_s2;
  logic [RowIndexWidth-1:0] entry_row_s2;
  logic [31:0] entry_s2;
  logic [PacketLenWidth-1:0] entry_length_s2;
  logic [RegionOffsetWidth-1:0] entry_offset_s2;
  logic [EndWidth-1:0] entry_end_s2;
  logic entry_pass_s2;
  logic entry_merge_s2;

  logic [RegionOffsetWidth-1:0] previous_end_q;
  logic [WindowBeatsWidth-1:0] packet_beats_q;
  logic run_open_q;
  logic [RegionOffsetWidth-1:0] run_offset_q;
  logic [DmaLenWidth-1:0] run_beats_q;
  logic [RowIndexWidth:0] runs_q;
  logic [RowIndexWidth:0] passes_q;

  // Region bounds of the layer, loaded with the layer settings and a cycle later
  logic cfg_load_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfg_load_q <= 1'b0;
    end else begin
      cfg_load_q <= seq_all_cfg_load_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (seq_all_cfg_load_i) begin
      directory_beats_q <= 6'((seq_all_cfg_i.in_height + 8'd3) >> 2);
    end
    if (cfg_load_q) begin
      region_limit_q <= LimitWidth'(directory_beats_q) +
          LimitWidth'(seq_all_cfg_i.in_height) * LimitWidth'(seq_all_cfg_i.in_packet_max);
    end
  end

  // Request intake
  assign sbuf_seq_load_ready_o = state_q == CheckIdle;
  assign check_idle_o = state_q == CheckIdle;
  assign dir_first_beat = {2'b00, load_q.window_row_first[CoordWidth-1:2]};
  assign window_last_beat = (CoordWidth - 1)'(({1'b0, seq_sbuf_load_i.window_row_first} +
                                               (CoordWidth + 1)'(seq_sbuf_load_i.window_rows) -
                                               1'b1) >> 2);

  assign check_loader_req_valid_o = state_q == CheckRequest;
  assign check_loader_req_o = '{
          addr: load_q.region + AddrWidth'({dir_first_beat, 4'h0}),
          beats: DmaLenWidth'(dir_beats_q)
      };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= CheckIdle;
      load_q <= '0;
      dir_beats_q <= '0;
    end else if (core_all_clear_i) begin
      state_q <= CheckIdle;
      load_q <= '0;
      dir_beats_q <= '0;
    end else begin
      unique case (state_q)
        CheckIdle: begin
          if (seq_sbuf_load_valid_i) begin
            state_q <= CheckRequest;
            load_q <= seq_sbuf_load_i;
            dir_beats_q <= DirBeatWidth'(window_last_beat -
                                         {1'b0, seq_sbuf_load_i.window_row_first[CoordWidth-1:2]}) +
                1'b1;
          end
        end
        CheckRequest: begin
          if (loader_check_req_ready_i) state_q <= CheckRows;
        end
        CheckRows: begin
          if (entry_valid_s2 && entry_last_s2) state_q <= CheckClose;
        end
        CheckClose: begin
          state_q <= CheckIdle;
        end
        default: state_q <= CheckIdle;
      endcase
    end
  end

  // Directory beats
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dir_arrived_q <= '0;
    end else if (core_all_clear_i) begin
      dir_arrived_q <= '0;
    end else if (state_q == CheckRequest) begin
      dir_arrived_q <= '0;
    end else if (loader_check_dir_valid_i) begin
      dir_arrived_q <= dir_arrived_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (loader_check_dir_valid_i) begin
      dir_q[dir_arrived_q] <= loader_check_dir_data_i;
    end
  end

  // Row walk, one entry per cycle once its beat is in and the slot is free
  assign walk_go_s1 = state_q == CheckRows && walk_row_q < (RowIndexWidth + 1)'(load_q.window_rows) &&
      walk_beat_q < dir_arrived_q && loader_check_slot_free_i;
  assign walk_last_s1 = walk_row_q == (RowIndexWidth + 1)'(load_q.window_rows - 1'b1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_row_q <= '0;
      walk_beat_q <= '0;
      walk_lane_q <= '0;
      entry_valid_s2 <= 1'b0;
      entry_last_s2 <= 1'b0;
      entry_row_s2 <= '0;
    end else if (core_all_clear_i) begin
      walk_row_q <= '0;
      walk_beat_q <= '0;
      walk_lane_q <= '0;
      entry_valid_s2 <= 1'b0;
      entry_last_s2 <= 1'b0;
      entry_row_s2 <= '0;
    end else begin
      if (state_q == CheckRequest) begin
        walk_row_q  <= '0;
        walk_beat_q <= '0;
        walk_lane_q <= load_q.window_row_first[1:0];
      end else if (walk_go_s1) begin
        walk_row_q  <= walk_row_q + 1'b1;
        walk_lane_q <= walk_lane_q + 1'b1;
        if (walk_lane_q == 2'd3) walk_beat_q <= walk_beat_q + 1'b1;
      end
      entry_valid_s2 <= walk_go_s1;
      if (walk_go_s1) begin
        entry_last_s2 <= walk_last_s1;
        entry_row_s2  <= RowIndexWidth'(walk_row_q);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (walk_go_s1) begin
      entry_s2 <= dir_q[walk_beat_q][walk_lane_q*32+:32];
    end
  end

  // Row checks
  assign entry_length_s2 = entry_s2[31:24];
  assign entry_offset_s2 = entry_s2[23:0];
  assign entry_end_s2 = EndWidth'(entry_offset_s2) + EndWidth'(entry_length_s2);
  assign entry_pass_s2 = entry_length_s2 != '0 &&
      entry_length_s2 <= seq_all_cfg_i.in_packet_max &&
      entry_offset_s2 >= RegionOffsetWidth'(directory_beats_q) &&
      entry_end_s2 <= EndWidth'(region_limit_q) && entry_offset_s2 >= previous_end_q;
  assign entry_merge_s2 = run_open_q && entry_offset_s2 == previous_end_q &&
      {1'b0, run_beats_q} + (DmaLenWidth + 1)'(entry_length_s2) <= (DmaLenWidth + 1)'(4095);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      previous_end_q <= '0;
      packet_beats_q <= '0;
      run_open_q <= 1'b0;
      run_offset_q <= '0;
      run_beats_q <= '0;
      runs_q <= '0;
      passes_q <= '0;
    end else if (core_all_clear_i || state_q == CheckRequest) begin
      previous_end_q <= '0;
      packet_beats_q <= '0;
      run_open_q <= 1'b0;
      run_offset_q <= '0;
      run_beats_q <= '0;
      runs_q <= '0;
      passes_q <= '0;
    end else if (entry_valid_s2 && entry_pass_s2) begin
      previous_end_q <= entry_end_s2[RegionOffsetWidth-1:0];
      packet_beats_q <= packet_beats_q + WindowBeatsWidth'(entry_length_s2);
      passes_q <= passes_q + 1'b1;
      run_open_q <= 1'b1;
      if (entry_merge_s2) begin
        run_beats_q <= run_beats_q + DmaLenWidth'(entry_length_s2);
      end else begin
        run_offset_q <= entry_offset_s2;
        run_beats_q  <= DmaLenWidth'(entry_length_s2);
        if (run_open_q) runs_q <= runs_q + 1'b1;
      end
    end
  end

  // Slot array writes
  assign check_loader_row_valid_o = entry_valid_s2;
  assign check_loader_row_index_o = entry_row_s2;
  assign check_loader_row_pass_o = entry_pass_s2;
  assign check_loader_row_length_o = entry_length_s2;
  assign check_loader_row_offset_o = packet_beats_q;
  assign check_loader_pass_valid_o = entry_valid_s2 && entry_pass_s2;
  assign check_loader_pass_index_o = RowIndexWidth'(passes_q);
  assign check_loader_malformed_o = entry_valid_s2 && !entry_pass_s2;

  // A run is written when the next passing row starts a new one, and the open run at the close
  assign check_loader_run_valid_o = (entry_valid_s2 && entry_pass_s2 && !entry_merge_s2 &&
                                     run_open_q) || (state_q == CheckClose && run_open_q);
  assign check_loader_run_index_o = RowIndexWidth'(runs_q);
  assign check_loader_run_offset_o = run_offset_q;
  assign check_loader_run_beats_o = run_beats_q;

  // Window summary
  assign check_loader_close_o = state_q == CheckClose;
  assign check_loader_load_o = load_q;
  assign check_loader_table_beats_o = TableBeatsWidth'((load_q.window_rows + WindowRowWidth'(3)) >> 2);
  assign check_loader_packet_beats_o = packet_beats_q;
  assign check_loader_runs_o = runs_q + (RowIndexWidth + 1)'(run_open_q);

endmodule
