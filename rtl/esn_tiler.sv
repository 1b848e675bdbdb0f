// Work generator behind the sequencer. The cutter loads and checks the row
// pointer tables of a pass, then cuts the pass into tiles one output row per
// cycle. The issuer takes one tile at a time, loads its masks, allocates its
// contexts in batches and sends the window loads and weight commands.
module esn_tiler
  import esn_pkg::*;
(
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic                           seq_tiler_clear_i,
    input  layer_cfg_t                     seq_tiler_cfg_i,
    input  logic                           seq_tiler_start_i,
    output logic                           tiler_seq_issued_o,
    output logic                           tiler_seq_table_error_o,
    // Row pointer reads
    output logic                           tiler_dma_read_req_valid_o,
    input  logic                           dma_tiler_read_req_ready_i,
    output dma_req_t                       tiler_dma_read_req_o,
    input  logic                           dma_tiler_read_valid_i,
    input  logic                           dma_tiler_read_last_i,
    input  beat_t                          dma_tiler_read_data_i,
    // Tile masks
    output logic                           tiler_mbuf_load_valid_o,
    input  logic                           mbuf_tiler_load_ready_i,
    output mbuf_load_t                     tiler_mbuf_load_o,
    input  logic                           mbuf_tiler_load_done_i,
    // Window loads
    output logic                           tiler_sbuf_load_valid_o,
    input  logic                           sbuf_tiler_load_ready_i,
    output sbuf_load_t                     tiler_sbuf_load_o,
    // Weight commands
    output logic        [   NumGroups-1:0] tiler_wfetch_cmd_valid_o,
    input  logic        [   NumGroups-1:0] wfetch_tiler_cmd_ready_i,
    output weight_cmd_t                    tiler_wfetch_cmd_o,
    // Context allocation
    output logic                           tiler_sched_alloc_valid_o,
    input  logic                           sched_tiler_alloc_ready_i,
    output ctx_job_t                       tiler_sched_alloc_job_o,
    input  ctx_slot_t                      sched_tiler_alloc_slot_i,
    input  logic        [NumTileSlots-1:0] sched_tiler_tile_busy_i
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

  typedef enum logic [3:0] {
    IssIdle,
    IssWeightPass,
    IssMaskWait,
    IssMaskReq,
    IssMaskDone,
    IssAlloc,
    IssWeightIb,
    IssLoad,
    IssDone
  } iss_state_e;

  layer_cfg_t cfg;
  assign cfg = seq_tiler_cfg_i;

  // ---------------------------------------------------------------------
  // Cutter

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

  // Table check: entries never decrease, a row holds at most W_out entries
  // and every entry fits an ordinal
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

  // Row reads run ahead of the evaluation; a result is used only when it
  // carries the row right after the tile's current end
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

  // ---------------------------------------------------------------------
  // Issuer

  iss_state_e iss_state_q, iss_state_d;

  tile_t cur_q;
  logic tile_slot_q;
  logic [TimestepWidth-1:0] t0_q;
  logic batch_pair;
  logic batch_last;
  logic alloc_ctx_q;
  ctx_slot_t [BatchContexts-1:0] ctx_slot_q;
  logic [BlockWidth-1:0] ib_q;
  logic last_ib;
  logic item_ctx_q;
  logic item_release_ib;
  addr_t t_base_q;
  addr_t [BatchContexts-1:0] region_q;
  logic [NumGroups-1:0] wcmd_pending_q;
  logic [NumGroups-1:0] wcmd_onehot;
  logic [GroupWidth-1:0] wcmd_group;
  logic wcmd_fire;
  logic mask_done_seen_q;
  logic mask_fire;
  logic alloc_fire;
  logic load_fire;
  logic batch_start;
  logic [NumGroups-1:0] ib_cmd_groups;
  ctx_job_t job;

  assign tile_pop = (iss_state_q == IssIdle) && tile_valid_q;
  assign batch_pair = ((t0_q + 1'b1) < cfg.timesteps);
  assign batch_last = ((t0_q + TimestepWidth'(BatchContexts)) >= cfg.timesteps);
  assign last_ib = (({1'b0, ib_q} + 1'b1) == cfg.in_blocks);
  assign item_release_ib = !batch_pair || item_ctx_q;

  always_comb begin
    for (int g = 0; g < NumGroups; g++) begin
      ib_cmd_groups[g] = cur_q.group_exists[g] && (cur_q.group_entries[g] != '0);
    end
  end

  // Weight commands go out one group at a time, lowest group first
  always_comb begin
    wcmd_onehot = '0;
    wcmd_group  = '0;
    for (int g = NumGroups - 1; g >= 0; g--) begin
      if (wcmd_pending_q[g]) begin
        wcmd_group = GroupWidth'(g);
      end
    end
    if (wcmd_pending_q != '0) begin
      wcmd_onehot[wcmd_group] = 1'b1;
    end
  end

  assign tiler_wfetch_cmd_valid_o = ((iss_state_q == IssWeightPass) || (iss_state_q == IssWeightIb))
      ? wcmd_onehot : '0;
  assign tiler_wfetch_cmd_o.ob = cur_q.group_ob[wcmd_group];
  assign tiler_wfetch_cmd_o.ib_first = (iss_state_q == IssWeightPass) ? '0 : ib_q;
  assign tiler_wfetch_cmd_o.ib_count = (iss_state_q == IssWeightPass) ? cfg.in_blocks
      : (BlockWidth + 1)'(1);
  assign wcmd_fire = (tiler_wfetch_cmd_valid_o & wfetch_tiler_cmd_ready_i) != '0;

  // Mask load
  assign tiler_mbuf_load_valid_o = (iss_state_q == IssMaskReq);
  assign tiler_mbuf_load_o.tile_slot = tile_slot_q;
  assign tiler_mbuf_load_o.tile_row_first = cur_q.row_first;
  assign tiler_mbuf_load_o.tile_rows = cur_q.rows;
  assign tiler_mbuf_load_o.group_exists = cur_q.group_exists;
  assign tiler_mbuf_load_o.group_ob = cur_q.group_ob;
  assign tiler_mbuf_load_o.group_entries = cur_q.group_entries;
  assign tiler_mbuf_load_o.group_ordinal_base = cur_q.group_ordinal_base;
  assign mask_fire = tiler_mbuf_load_valid_o && mbuf_tiler_load_ready_i;

  // Context allocation
  always_comb begin
    job = '0;
    job.pass = cur_q.pass;
    job.tile_slot = tile_slot_q;
    job.tile_row_first = cur_q.row_first;
    job.tile_rows = cur_q.rows;
    job.window_row_first = cur_q.window_row_first;
    job.window_rows = cur_q.window_rows;
    job.timestep = t0_q + TimestepWidth'(alloc_ctx_q);
    job.first_timestep = (job.timestep == '0);
    job.last_timestep = ((job.timestep + 1'b1) == cfg.timesteps);
    job.last_tile = cur_q.last_tile;
    job.group_exists = cur_q.group_exists;
    job.group_entries = cur_q.group_entries;
    job.group_ordinal_base = cur_q.group_ordinal_base;
  end

  assign tiler_sched_alloc_valid_o = (iss_state_q == IssAlloc);
  assign tiler_sched_alloc_job_o = job;
  assign alloc_fire = tiler_sched_alloc_valid_o && sched_tiler_alloc_ready_i;

  // Window loads
  assign tiler_sbuf_load_valid_o = (iss_state_q == IssLoad);
  assign tiler_sbuf_load_o.ctx_slot = ctx_slot_q[item_ctx_q];
  assign tiler_sbuf_load_o.ib = ib_q;
  assign tiler_sbuf_load_o.last_ib = last_ib;
  assign tiler_sbuf_load_o.release_ib = item_release_ib;
  assign tiler_sbuf_load_o.release_all = cur_q.last_tile && batch_last && last_ib && item_release_ib;
  assign tiler_sbuf_load_o.region = region_q[item_ctx_q];
  assign tiler_sbuf_load_o.window_row_first = cur_q.window_row_first;
  assign tiler_sbuf_load_o.window_rows = cur_q.window_rows;
  assign load_fire = tiler_sbuf_load_valid_o && sbuf_tiler_load_ready_i;

  assign batch_start = ((iss_state_q == IssMaskDone) && (mask_done_seen_q || mbuf_tiler_load_done_i))
      || (load_fire && item_release_ib && last_ib && !batch_last);

  always_comb begin
    iss_state_d = iss_state_q;
    unique case (iss_state_q)
      IssIdle: begin
        if (tile_pop) begin
          if (cfg.weights_resident && tile_q.first_tile) begin
            iss_state_d = IssWeightPass;
          end else begin
            iss_state_d = IssMaskWait;
          end
        end
      end
      IssWeightPass: begin
        if (wcmd_fire && ((wcmd_pending_q & ~wcmd_onehot) == '0)) begin
          iss_state_d = IssMaskWait;
        end
      end
      IssMaskWait: begin
        if (!sched_tiler_tile_busy_i[tile_slot_q]) begin
          iss_state_d = IssMaskReq;
        end
      end
      IssMaskReq: begin
        if (mask_fire) begin
          iss_state_d = IssMaskDone;
        end
      end
      IssMaskDone: begin
        if (batch_start) begin
          iss_state_d = IssAlloc;
        end
      end
      IssAlloc: begin
        if (alloc_fire && (!batch_pair || alloc_ctx_q)) begin
          if (!cfg.weights_resident && (ib_cmd_groups != '0)) begin
            iss_state_d = IssWeightIb;
          end else begin
            iss_state_d = IssLoad;
          end
        end
      end
      IssWeightIb: begin
        if (wcmd_fire && ((wcmd_pending_q & ~wcmd_onehot) == '0)) begin
          iss_state_d = IssLoad;
        end
      end
      IssLoad: begin
        if (load_fire && item_release_ib) begin
          if (!last_ib) begin
            if (!cfg.weights_resident && (ib_cmd_groups != '0)) begin
              iss_state_d = IssWeightIb;
            end
          end else if (!batch_last) begin
            iss_state_d = IssAlloc;
          end else if (cur_q.last_tile && cur_q.last_pass) begin
            iss_state_d = IssDone;
          end else begin
            iss_state_d = IssIdle;
          end
        end
      end
      IssDone: iss_state_d = IssDone;
      default: iss_state_d = IssIdle;
    endcase
    if (seq_tiler_start_i) begin
      iss_state_d = IssIdle;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      iss_state_q <= IssIdle;
    end else if (seq_tiler_clear_i) begin
      iss_state_q <= IssIdle;
    end else begin
      iss_state_q <= iss_state_d;
    end
  end

  assign tiler_seq_issued_o = (iss_state_q == IssDone);

  // Issuer counters and addresses
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tile_slot_q <= 1'b0;
      t0_q <= '0;
      alloc_ctx_q <= 1'b0;
      ctx_slot_q <= '0;
      ib_q <= '0;
      item_ctx_q <= 1'b0;
      t_base_q <= '0;
      region_q <= '0;
      wcmd_pending_q <= '0;
      mask_done_seen_q <= 1'b0;
    end else if (seq_tiler_clear_i || seq_tiler_start_i) begin
      tile_slot_q <= 1'b0;
      t0_q <= '0;
      alloc_ctx_q <= 1'b0;
      ctx_slot_q <= '0;
      ib_q <= '0;
      item_ctx_q <= 1'b0;
      t_base_q <= '0;
      region_q <= '0;
      wcmd_pending_q <= '0;
      mask_done_seen_q <= 1'b0;
    end else begin
      // Tile start
      if (tile_pop) begin
        t0_q <= '0;
        t_base_q <= cfg.in_base;
        if (cfg.weights_resident && tile_q.first_tile) begin
          wcmd_pending_q <= tile_q.group_exists;
        end
      end

      // Masks
      if (mask_fire) begin
        mask_done_seen_q <= 1'b0;
      end else if (mbuf_tiler_load_done_i) begin
        mask_done_seen_q <= 1'b1;
      end

      if (alloc_fire) begin
        ctx_slot_q[alloc_ctx_q] <= sched_tiler_alloc_slot_i;
        alloc_ctx_q <= 1'b1;
        if (!batch_pair || alloc_ctx_q) begin
          wcmd_pending_q <= cfg.weights_resident ? '0 : ib_cmd_groups;
        end
      end

      if (wcmd_fire) begin
        wcmd_pending_q <= wcmd_pending_q & ~wcmd_onehot;
      end

      if (load_fire) begin
        region_q[item_ctx_q] <= region_q[item_ctx_q] + cfg.in_ib_stride;
        item_ctx_q <= !item_release_ib;
        if (item_release_ib) begin
          if (!last_ib) begin
            ib_q <= ib_q + 1'b1;
            wcmd_pending_q <= cfg.weights_resident ? '0 : ib_cmd_groups;
          end else if (batch_last) begin
            tile_slot_q <= !tile_slot_q;
          end else begin
            t0_q <= t0_q + TimestepWidth'(BatchContexts);
          end
        end
      end

      // Batch start, after the item update so that the new regions win
      if (batch_start) begin
        alloc_ctx_q <= 1'b0;
        region_q[0] <= t_base_q;
        region_q[1] <= t_base_q + cfg.in_t_stride;
        t_base_q <= t_base_q + (cfg.in_t_stride << 1);
        ib_q <= '0;
        item_ctx_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (tile_pop) begin
      cur_q <= tile_q;
    end
  end

endmodule
