// Tile cutter of the sequencer. For each pass it reads the row pointer tables
// of the existing blocks into a RAM and checks them, then cuts the pass into
// tiles, growing a tile by one output row per cycle. The row reads run two
// cycles ahead of the decision. Cut tiles wait in a one-entry queue for the
// issuer.
module esn_tiler
  import esn_pkg::*;
(
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic                            seq_tiler_clear_i,
    input  layer_cfg_t                      seq_tiler_cfg_i,
    input  logic                            seq_tiler_start_i,
    output logic                            tiler_seq_table_error_o,
    // Row pointer reads
    output logic                            tiler_dma_read_req_valid_o,
    input  logic                            dma_tiler_read_req_ready_i,
    output dma_req_t                        tiler_dma_read_req_o,
    input  logic                            dma_tiler_read_valid_i,
    input  logic                            dma_tiler_read_last_i,
    input  beat_t                           dma_tiler_read_data_i,
    // Cut tiles
    output logic                            tiler_issuer_tile_valid_o,
    input  logic                            issuer_tiler_tile_ready_i,
    output mbuf_load_t                      tiler_issuer_tile_o,
    output logic       [     PassWidth-1:0] tiler_issuer_pass_o,
    output logic                            tiler_issuer_first_tile_o,
    output logic                            tiler_issuer_last_tile_o,
    output logic                            tiler_issuer_last_pass_o,
    output logic       [    CoordWidth-1:0] tiler_issuer_window_row_first_o,
    output logic       [WindowRowWidth-1:0] tiler_issuer_window_rows_o,
    output logic                            tiler_issuer_tables_sent_o
);

  localparam int unsigned RowWidth = SizeWidth;
  localparam int unsigned EntriesPerBeat = BeatWidth / 32;
  localparam int unsigned TableBeats = (MaxMapSize + EntriesPerBeat) / EntriesPerBeat;
  localparam int unsigned TableAddrWidth = $clog2(TableBeats);
  localparam int unsigned TableSliceWidth = EntriesPerBeat * GlobalOrdinalWidth;
  localparam int unsigned PositionWidth = 2 * SizeWidth;
  localparam int unsigned GroupWidth = $clog2(NumGroups);

  typedef logic [RowWidth-1:0] row_t;
  typedef logic [GlobalOrdinalWidth-1:0] gord_t;

  // One cut tile, handed from the cutter to the issuer
  typedef struct packed {
    logic [PassWidth-1:0] pass;
    logic first_tile;
    logic last_tile;
    logic last_pass;
    logic [CoordWidth-1:0] row_first;
    logic [TileRowWidth:0] rows;
    logic [CoordWidth-1:0] window_row_first;
    logic [WindowRowWidth-1:0] window_rows;
    logic [NumGroups-1:0] group_exists;
    logic [NumGroups-1:0][BlockWidth-1:0] group_ob;
    logic [NumGroups-1:0][EntryCountWidth-1:0] group_entries;
    logic [NumGroups-1:0][GlobalOrdinalWidth-1:0] group_ordinal_base;
  } tile_t;

  typedef enum logic [2:0] {
    CutIdle,
    CutTableReq,
    CutTableWait,
    CutRows,
    CutPush,
    CutDone,
    CutError
  } cut_state_e;

  layer_cfg_t cfg;
  assign cfg = seq_tiler_cfg_i;

  cut_state_e cut_state_q, cut_state_d;

  logic [PassWidth-1:0] pass_q;
  logic [BlockWidth:0] ob_base_q;
  logic [NumGroups-1:0] pass_exists;
  logic [GroupWidth:0] pass_groups;
  logic pass_first_tile_q;
  logic pass_last;
  logic [TableAddrWidth:0] table_beats;
  addr_t table_addr_q;
  logic [GroupWidth:0] req_group_q;
  logic req_fire;

  logic [GroupWidth:0] rx_group_q;
  logic [TableAddrWidth:0] rx_beat_q;
  logic [31:0] rx_prev_q;
  logic rx_fire;
  logic rx_done;

  logic chk_valid_s1_q;
  logic [EntriesPerBeat-1:0][31:0] chk_entry_s1_q;
  logic [31:0] chk_prev_s1_q;
  logic chk_has_prev_s1_q;
  logic [EntriesPerBeat-1:0] chk_live_s1_q;
  logic chk_valid_s2_q;
  logic [EntriesPerBeat-1:0][32:0] chk_diff_s2_q;
  logic [EntriesPerBeat-1:0] chk_compare_s2_q;
  logic [EntriesPerBeat-1:0] chk_big_s2_q;
  logic table_error_q;
  logic [EntriesPerBeat-1:0] rx_live;

  logic [NumGroups-1:0] table_we;
  logic [TableAddrWidth-1:0] table_waddr;
  logic [NumGroups*TableSliceWidth-1:0] table_wdata;
  logic [NumGroups-1:0] table_re;
  logic [NumGroups*TableSliceWidth-1:0] table_rdata;

  row_t cut_r0_q;
  row_t cut_r1_q;
  gord_t [NumGroups-1:0] cut_base_q;
  gord_t [NumGroups-1:0] cut_end_q;
  logic [CoordWidth-1:0] cut_lo_q;
  logic [CoordWidth-1:0] cut_hi_q;
  row_t rd_row_q;
  logic rd_valid;
  logic [RowWidth:0] rd_hi_raw;
  logic [CoordWidth-1:0] rd_hi;
  logic [RowWidth-1:0] rd_count;

  logic ev_valid_s1_q;
  row_t ev_row_s1_q;
  logic [CoordWidth-1:0] ev_hi_s1_q;
  logic [RowWidth-1:0] ev_count_s1_q;
  logic ev_valid_s2_q;
  row_t ev_row_s2_q;
  logic [CoordWidth-1:0] ev_hi_s2_q;
  gord_t [NumGroups-1:0] ev_entry_s2_q;
  logic ev_over_s2_q;
  logic ev_positions_over_s2_q;
  gord_t [NumGroups-1:0] ev_entry_s1;
  logic [NumGroups-1:0] ev_over_s1;
  logic [PositionWidth-1:0] ev_positions_s1;

  logic ev_expected;
  logic ev_first;
  logic ev_fits;
  logic ev_accept;
  logic ev_close;
  logic cut_restart;

  tile_t tile_q;
  tile_t tile_d;
  logic tile_valid_q;
  logic tile_push;
  logic tile_pop;
  row_t next_r0;
  logic [RowWidth:0] next_lo_raw;

  // Pass shape
  always_comb begin
    pass_exists = '0;
    for (int g = 0; g < NumGroups; g++) begin
      pass_exists[g] = ((ob_base_q + (BlockWidth + 1)'(g)) < cfg.out_blocks);
    end
    pass_groups = '0;
    for (int g = 0; g < NumGroups; g++) begin
      pass_groups = pass_groups + (GroupWidth + 1)'(pass_exists[g]);
    end
  end

  assign pass_last = ((ob_base_q + (BlockWidth + 1)'(NumGroups)) >= cfg.out_blocks);
  assign table_beats = (TableAddrWidth + 1)'((cfg.out_height + RowWidth'(EntriesPerBeat)) >> 2);

  // Table requests, one per existing group
  assign tiler_dma_read_req_valid_o = (cut_state_q == CutTableReq);
  assign tiler_dma_read_req_o.addr = table_addr_q;
  assign tiler_dma_read_req_o.beats = DmaLenWidth'(table_beats);
  assign req_fire = tiler_dma_read_req_valid_o && dma_tiler_read_req_ready_i;

  // Table beats into the RAM and the checker
  assign rx_fire = dma_tiler_read_valid_i
      && ((cut_state_q == CutTableReq) || (cut_state_q == CutTableWait));
  assign rx_done = (rx_group_q == pass_groups);

  always_comb begin
    for (int i = 0; i < EntriesPerBeat; i++) begin
      rx_live[i] = ({rx_beat_q, 2'(i)} <= (TableAddrWidth + 3)'(cfg.out_height));
    end
  end

  always_comb begin
    table_we = '0;
    if (rx_fire) begin
      table_we[rx_group_q[GroupWidth-1:0]] = 1'b1;
    end
    table_waddr = rx_beat_q[TableAddrWidth-1:0];
    for (int g = 0; g < NumGroups; g++) begin
      for (int i = 0; i < EntriesPerBeat; i++) begin
        table_wdata[g*TableSliceWidth+i*GlobalOrdinalWidth+:GlobalOrdinalWidth] =
            dma_tiler_read_data_i[i*32+:GlobalOrdinalWidth];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rx_group_q <= '0;
      rx_beat_q  <= '0;
      rx_prev_q  <= '0;
    end else if (seq_tiler_clear_i || seq_tiler_start_i || cut_restart) begin
      rx_group_q <= '0;
      rx_beat_q  <= '0;
      rx_prev_q  <= '0;
    end else if (rx_fire) begin
      rx_prev_q <= dma_tiler_read_data_i[BeatWidth-32+:32];
      if (dma_tiler_read_last_i) begin
        rx_group_q <= rx_group_q + 1'b1;
        rx_beat_q  <= '0;
      end else begin
        rx_beat_q <= rx_beat_q + 1'b1;
      end
    end
  end

  // Table check. Entries must never decrease and a row holds at most W_out
  // entries. We also reject an entry that does not fit a 15-bit ordinal.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chk_valid_s1_q <= 1'b0;
      chk_valid_s2_q <= 1'b0;
      table_error_q  <= 1'b0;
    end else if (seq_tiler_clear_i || seq_tiler_start_i) begin
      chk_valid_s1_q <= 1'b0;
      chk_valid_s2_q <= 1'b0;
      table_error_q  <= 1'b0;
    end else begin
      chk_valid_s1_q <= rx_fire;
      chk_valid_s2_q <= chk_valid_s1_q;
      if (chk_valid_s2_q) begin
        for (int i = 0; i < EntriesPerBeat; i++) begin
          if (chk_big_s2_q[i]) begin
            table_error_q <= 1'b1;
          end
          if (chk_compare_s2_q[i] && (chk_diff_s2_q[i][32]
              || (chk_diff_s2_q[i][31:0] > 32'(cfg.out_width)))) begin
            table_error_q <= 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (rx_fire) begin
      chk_entry_s1_q <= dma_tiler_read_data_i;
      chk_prev_s1_q <= rx_prev_q;
      chk_has_prev_s1_q <= (rx_beat_q != '0);
      chk_live_s1_q <= rx_live;
    end
    if (chk_valid_s1_q) begin
      for (int i = 0; i < EntriesPerBeat; i++) begin
        if (i == 0) begin
          chk_diff_s2_q[i] <= {1'b0, chk_entry_s1_q[i]} - {1'b0, chk_prev_s1_q};
          chk_compare_s2_q[i] <= chk_live_s1_q[i] && chk_has_prev_s1_q;
        end else begin
          chk_diff_s2_q[i] <= {1'b0, chk_entry_s1_q[i]} - {1'b0, chk_entry_s1_q[i-1]};
          chk_compare_s2_q[i] <= chk_live_s1_q[i];
        end
        chk_big_s2_q[i] <= chk_live_s1_q[i] && (chk_entry_s1_q[i][31:GlobalOrdinalWidth] != '0);
      end
    end
  end

  assign tiler_seq_table_error_o = table_error_q;

  esn_ram_1r1w #(
      .Depth (TableBeats),
      .Width (NumGroups * TableSliceWidth),
      .Slices(NumGroups)
  ) u_table_ram (
      .clk_i  (clk_i),
      .re_i   (table_re),
      .raddr_i(rd_row_q[RowWidth-1:2]),
      .rdata_o(table_rdata),
      .we_i   (table_we),
      .waddr_i(table_waddr),
      .wdata_i(table_wdata)
  );

  // Row reads run ahead of the evaluation. A result is used only when it
  // carries the row right after the current end of the tile.
  assign rd_valid = (cut_state_q == CutRows) && (rd_row_q <= cfg.out_height);
  assign table_re = rd_valid ? pass_exists : '0;

  always_comb begin
    rd_hi_raw = (RowWidth + 1)'((rd_row_q - 1'b1) << cfg.stride2)
        + (RowWidth + 1)'(cfg.kernel) - (RowWidth + 1)'(cfg.pad) - 1'b1;
    if (rd_hi_raw >= (RowWidth + 1)'(cfg.in_height)) begin
      rd_hi = CoordWidth'(cfg.in_height - 1'b1);
    end else begin
      rd_hi = rd_hi_raw[CoordWidth-1:0];
    end
    rd_count = RowWidth'(rd_hi) - RowWidth'(cut_lo_q) + 1'b1;
  end

  always_comb begin
    for (int g = 0; g < NumGroups; g++) begin
      ev_entry_s1[g] = table_rdata[g*TableSliceWidth+ev_row_s1_q[1:0]*GlobalOrdinalWidth+:GlobalOrdinalWidth];
      ev_over_s1[g] = pass_exists[g]
          && ((ev_entry_s1[g] - cut_base_q[g]) > gord_t'(MaxTileEntries));
    end
    ev_positions_s1 = ev_count_s1_q * cfg.in_width;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ev_valid_s1_q <= 1'b0;
      ev_valid_s2_q <= 1'b0;
    end else if (seq_tiler_clear_i || seq_tiler_start_i || (cut_state_q != CutRows) || ev_close) begin
      ev_valid_s1_q <= 1'b0;
      ev_valid_s2_q <= 1'b0;
    end else begin
      ev_valid_s1_q <= rd_valid;
      ev_valid_s2_q <= ev_valid_s1_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rd_valid) begin
      ev_row_s1_q <= rd_row_q;
      ev_hi_s1_q <= rd_hi;
      ev_count_s1_q <= rd_count;
    end
    if (ev_valid_s1_q) begin
      ev_row_s2_q <= ev_row_s1_q;
      ev_hi_s2_q <= ev_hi_s1_q;
      ev_entry_s2_q <= ev_entry_s1;
      ev_over_s2_q <= (ev_over_s1 != '0);
      ev_positions_over_s2_q <= (ev_positions_s1 > PositionWidth'(MaxWindowPositions));
    end
  end

  // Grow the tile by one row or close it
  assign ev_expected = ev_valid_s2_q && (ev_row_s2_q == cut_r1_q + 1'b1);
  assign ev_first = (cut_r1_q == cut_r0_q);
  assign ev_fits = ev_first || (((ev_row_s2_q - cut_r0_q) <= row_t'(MaxTileRows))
      && !ev_over_s2_q && !ev_positions_over_s2_q);
  assign ev_accept = (cut_state_q == CutRows) && ev_expected && ev_fits;
  assign ev_close = (cut_state_q == CutRows) && ev_expected
      && (!ev_fits || (ev_row_s2_q == cfg.out_height));

  // Tile record
  always_comb begin
    tile_d = '0;
    tile_d.pass = pass_q;
    tile_d.first_tile = pass_first_tile_q;
    tile_d.last_tile = (cut_r1_q == cfg.out_height);
    tile_d.last_pass = pass_last;
    tile_d.row_first = cut_r0_q[CoordWidth-1:0];
    tile_d.rows = (TileRowWidth + 1)'(cut_r1_q - cut_r0_q);
    tile_d.window_row_first = cut_lo_q;
    tile_d.window_rows = WindowRowWidth'(cut_hi_q - cut_lo_q + 1'b1);
    tile_d.group_exists = pass_exists;
    for (int g = 0; g < NumGroups; g++) begin
      tile_d.group_ob[g] = BlockWidth'(ob_base_q + (BlockWidth + 1)'(g));
      if (pass_exists[g]) begin
        tile_d.group_entries[g] = EntryCountWidth'(cut_end_q[g] - cut_base_q[g]);
        tile_d.group_ordinal_base[g] = cut_base_q[g];
      end
    end
  end

  assign tile_push = (cut_state_q == CutPush) && !tile_valid_q;
  assign cut_restart = tile_push && (cut_r1_q == cfg.out_height) && !pass_last;

  // First input row of the window of a tile that starts at next_r0
  assign next_r0 = cut_r1_q;
  assign next_lo_raw = (RowWidth + 1)'(next_r0 << cfg.stride2) - (RowWidth + 1)'(cfg.pad);

  always_comb begin
    cut_state_d = cut_state_q;
    unique case (cut_state_q)
      CutIdle:  cut_state_d = CutIdle;
      CutTableReq: begin
        if (req_fire && (req_group_q + 1'b1 == pass_groups)) begin
          cut_state_d = CutTableWait;
        end
      end
      CutTableWait: begin
        if (table_error_q) begin
          cut_state_d = CutError;
        end else if (rx_done && !chk_valid_s1_q && !chk_valid_s2_q) begin
          cut_state_d = CutRows;
        end
      end
      CutRows: begin
        if (ev_close) begin
          cut_state_d = CutPush;
        end
      end
      CutPush: begin
        if (tile_push) begin
          if (cut_r1_q != cfg.out_height) begin
            cut_state_d = CutRows;
          end else if (pass_last) begin
            cut_state_d = CutDone;
          end else begin
            cut_state_d = CutTableReq;
          end
        end
      end
      CutDone:  cut_state_d = CutDone;
      CutError: cut_state_d = CutError;
      default:  cut_state_d = CutIdle;
    endcase
    if (seq_tiler_start_i) begin
      cut_state_d = CutTableReq;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cut_state_q <= CutIdle;
    end else if (seq_tiler_clear_i) begin
      cut_state_q <= CutIdle;
    end else begin
      cut_state_q <= cut_state_d;
    end
  end

  // Pass and table request state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pass_q <= '0;
      ob_base_q <= '0;
      pass_first_tile_q <= 1'b0;
      table_addr_q <= '0;
      req_group_q <= '0;
    end else if (seq_tiler_clear_i) begin
      pass_q <= '0;
      ob_base_q <= '0;
      pass_first_tile_q <= 1'b0;
      table_addr_q <= '0;
      req_group_q <= '0;
    end else if (seq_tiler_start_i) begin
      pass_q <= '0;
      ob_base_q <= '0;
      pass_first_tile_q <= 1'b1;
      table_addr_q <= cfg.rowptr_base;
      req_group_q <= '0;
    end else begin
      if (req_fire) begin
        table_addr_q <= table_addr_q + (AddrWidth'(table_beats) << 4);
        req_group_q  <= req_group_q + 1'b1;
      end
      if (tile_push) begin
        pass_first_tile_q <= 1'b0;
      end
      if (cut_restart) begin
        pass_q <= pass_q + 1'b1;
        ob_base_q <= ob_base_q + (BlockWidth + 1)'(NumGroups);
        pass_first_tile_q <= 1'b1;
        req_group_q <= '0;
      end
    end
  end

  // Tile cut state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cut_r0_q   <= '0;
      cut_r1_q   <= '0;
      cut_base_q <= '0;
      cut_end_q  <= '0;
      cut_lo_q   <= '0;
      cut_hi_q   <= '0;
      rd_row_q   <= '0;
    end else if (seq_tiler_clear_i || seq_tiler_start_i || cut_restart) begin
      cut_r0_q   <= '0;
      cut_r1_q   <= '0;
      cut_base_q <= '0;
      cut_end_q  <= '0;
      cut_lo_q   <= '0;
      cut_hi_q   <= '0;
      rd_row_q   <= row_t'(1);
    end else begin
      if (rx_fire && (rx_beat_q == '0)) begin
        cut_base_q[rx_group_q[GroupWidth-1:0]] <= dma_tiler_read_data_i[GlobalOrdinalWidth-1:0];
      end
      if (rd_valid) begin
        rd_row_q <= rd_row_q + 1'b1;
      end
      if (ev_accept) begin
        cut_r1_q  <= ev_row_s2_q;
        cut_end_q <= ev_entry_s2_q;
        cut_hi_q  <= ev_hi_s2_q;
      end
      if (tile_push && (cut_r1_q != cfg.out_height)) begin
        cut_r0_q   <= next_r0;
        cut_base_q <= cut_end_q;
        rd_row_q   <= next_r0 + 1'b1;
        cut_lo_q   <= next_lo_raw[RowWidth] ? '0 : next_lo_raw[CoordWidth-1:0];
      end
    end
  end

  // One-entry tile queue
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tile_valid_q <= 1'b0;
    end else if (seq_tiler_clear_i || seq_tiler_start_i) begin
      tile_valid_q <= 1'b0;
    end else if (tile_push) begin
      tile_valid_q <= 1'b1;
    end else if (tile_pop) begin
      tile_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (tile_push) begin
      tile_q <= tile_d;
    end
  end

  assign tile_pop = tile_valid_q && issuer_tiler_tile_ready_i;
  assign tiler_issuer_tile_valid_o = tile_valid_q;
  assign tiler_issuer_tile_o.tile_slot = 1'b0;
  assign tiler_issuer_tile_o.tile_row_first = tile_q.row_first;
  assign tiler_issuer_tile_o.tile_rows = tile_q.rows;
  assign tiler_issuer_tile_o.group_exists = tile_q.group_exists;
  assign tiler_issuer_tile_o.group_ob = tile_q.group_ob;
  assign tiler_issuer_tile_o.group_entries = tile_q.group_entries;
  assign tiler_issuer_tile_o.group_ordinal_base = tile_q.group_ordinal_base;
  assign tiler_issuer_pass_o = tile_q.pass;
  assign tiler_issuer_first_tile_o = tile_q.first_tile;
  assign tiler_issuer_last_tile_o = tile_q.last_tile;
  assign tiler_issuer_last_pass_o = tile_q.last_pass;
  assign tiler_issuer_window_row_first_o = tile_q.window_row_first;
  assign tiler_issuer_window_rows_o = tile_q.window_rows;
  assign tiler_issuer_tables_sent_o = (cut_state_q != CutTableReq);

endmodule
