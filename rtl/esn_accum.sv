// Accumulator of one SPU. The bundle issue stage packs queued events into bundles for the four
// read-modify-write lanes, which add the weights of the active columns to the psums of every
// lane the neuron mask keeps. The lane masks of the tile's entries are kept here, written from
// the mask loader and read at issue.
module esn_accum
  import esn_pkg::*;
(
    input  logic                                          clk_i,
    input  logic                                          rst_ni,
    input  logic                                          core_all_clear_i,
    input  logic                                          mbuf_accum_entry_valid_i,
    input  mask_entry_t                                   mbuf_accum_entry_i,
    input  logic                                          filter_accum_valid_i,
    output logic                                          accum_filter_ready_o,
    input  logic          [IssueWidth-1:0]                filter_accum_event_valid_i,
    input  psum_event_t   [IssueWidth-1:0]                filter_accum_event_i,
    input  logic                                          filter_accum_pair_end_i,
    input  pair_tag_t                                     filter_accum_tag_i,
    input  logic                                          fetch_accum_weights_valid_i,
    output logic                                          accum_fetch_weights_ready_o,
    input  pair_weights_t                                 fetch_accum_weights_i,
    input  logic                                          group_accum_commit_valid_i,
    input  commit_read_t                                  group_accum_commit_i,
    output logic          [  NumLanes-1:0][PsumWidth-1:0] accum_group_commit_psum_o,
    output logic                                          accum_sched_done_valid_o,
    output ctx_slot_t                                     accum_sched_done_slot_o,
    output logic                                          accum_sched_sweep_busy_o,
    output logic          [           6:0]                accum_regs_adds_o
);

  localparam int unsigned WeightSets = 3;
  localparam int unsigned WeightIndexWidth = $clog2(WeightSets);
  localparam int unsigned SubBankWidth = $clog2(PsumSubBanks);
  localparam int unsigned RowWidth = $clog2(PsumSubBankRows);
  localparam int unsigned LaneRamDepth = NumTileSlots * PsumSubBankRows;
  localparam int unsigned LaneRamAddrWidth = $clog2(LaneRamDepth);

  typedef logic [SubBankWidth-1:0] sub_bank_t;

  logic                              sweep_busy;

  // Lane-mask store
  logic                              entry_valid_q;
  logic                              entry_tile_slot_q;
  ordinal_t                          entry_ordinal_q;
  lane_mask_t                        entry_lanes_q;
  sub_bank_t                         entry_sub_bank;
  logic       [LaneRamAddrWidth-1:0] entry_lane_addr;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_valid_q <= 1'b0;
    end else if (core_all_clear_i) begin
      entry_valid_q <= 1'b0;
    end else begin
      entry_valid_q <= mbuf_accum_entry_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (mbuf_accum_entry_valid_i) begin
      entry_tile_slot_q <= mbuf_accum_entry_i.tile_slot;
      entry_ordinal_q   <= mbuf_accum_entry_i.ordinal;
      entry_lanes_q     <= mbuf_accum_entry_i.lanes;
    end
  end

  assign entry_sub_bank  = entry_ordinal_q[SubBankWidth-1:0];
  assign entry_lane_addr = {entry_tile_slot_q, entry_ordinal_q[OrdinalWidth-1:SubBankWidth]};

  logic       [PsumSubBanks-1:0]                       lane_read;
  logic       [PsumSubBanks-1:0][LaneRamAddrWidth-1:0] lane_read_addr;
  lane_mask_t [PsumSubBanks-1:0]                       lane_read_data;

  for (genvar sub_bank = 0; sub_bank < PsumSubBanks; sub_bank++) begin : gen_lane_ram
    esn_ram_1r1w #(
        .Depth (LaneRamDepth),
        .Width (LaneMaskWidth),
        .Slices(1)
    ) u_lane_ram (
        .clk_i  (clk_i),
        .re_i   (lane_read[sub_bank]),
        .raddr_i(lane_read_addr[sub_bank]),
        .rdata_o(lane_read_data[sub_bank]),
        .we_i   (entry_valid_q && entry_sub_bank == sub_bank_t'(sub_bank)),
        .waddr_i(entry_lane_addr),
        .wdata_i(entry_lanes_q)
    );
  end

  // Bundle issue
  accum_bundle_t                                                       issue_bundle;
  logic          [    PsumSubBanks-1:0]                                issue_way_valid;
  logic          [    PsumSubBanks-1:0][RowWidth-1:0]                  issue_way_row;
  col_vec_t      [    PsumSubBanks-1:0]                                issue_way_cols;
  logic          [WeightIndexWidth-1:0]                                issue_weight_index;
  logic          [WeightIndexWidth-1:0]                                lanes_weight_index;
  logic          [      NumStreams-1:0][NumLanes-1:0][WeightWidth-1:0] lanes_weights;
  logic                                                                lanes_weight_free;

  esn_accum_issue #(
      .WeightSets(WeightSets)
  ) u_issue (
      .clk_i                      (clk_i),
      .rst_ni                     (rst_ni),
      .clear_i                    (core_all_clear_i),
      .filter_accum_valid_i       (filter_accum_valid_i),
      .accum_filter_ready_o       (accum_filter_ready_o),
      .filter_accum_event_valid_i (filter_accum_event_valid_i),
      .filter_accum_event_i       (filter_accum_event_i),
      .filter_accum_pair_end_i    (filter_accum_pair_end_i),
      .filter_accum_tag_i         (filter_accum_tag_i),
      .fetch_accum_weights_valid_i(fetch_accum_weights_valid_i),
      .accum_fetch_weights_ready_o(accum_fetch_weights_ready_o),
      .fetch_accum_weights_i      (fetch_accum_weights_i),
      .mask_write_valid_i         (entry_valid_q),
      .mask_write_tile_slot_i     (entry_tile_slot_q),
      .mask_write_ordinal_i       (entry_ordinal_q),
      .sweep_busy_i               (sweep_busy),
      .issue_lanes_bundle_o       (issue_bundle),
      .issue_lanes_way_valid_o    (issue_way_valid),
      .issue_lanes_way_row_o      (issue_way_row),
      .issue_lanes_way_cols_o     (issue_way_cols),
      .issue_lanes_weight_index_o (issue_weight_index),
      .lanes_issue_weight_index_i (lanes_weight_index),
      .issue_lanes_weights_o      (lanes_weights),
      .lanes_issue_weight_free_i  (lanes_weight_free)
  );

  for (genvar sub_bank = 0; sub_bank < PsumSubBanks; sub_bank++) begin : gen_lane_read
    assign lane_read[sub_bank]      = issue_way_valid[sub_bank];
    assign lane_read_addr[sub_bank] = {issue_bundle.tile_slot, issue_way_row[sub_bank]};
  end

  // Read-modify-write lanes and psum banks
  esn_accum_lanes #(
      .WeightSets(WeightSets)
  ) u_lanes (
      .clk_i                     (clk_i),
      .rst_ni                    (rst_ni),
      .clear_i                   (core_all_clear_i),
      .issue_lanes_bundle_i      (issue_bundle),
      .issue_lanes_way_valid_i   (issue_way_valid),
      .issue_lanes_way_row_i     (issue_way_row),
      .issue_lanes_way_cols_i    (issue_way_cols),
      .issue_lanes_weight_index_i(issue_weight_index),
      .lane_read_data_i          (lane_read_data),
      .lanes_issue_weight_index_o(lanes_weight_index),
      .issue_lanes_weights_i     (lanes_weights),
      .lanes_issue_weight_free_o (lanes_weight_free),
      .group_accum_commit_valid_i(group_accum_commit_valid_i),
      .group_accum_commit_i      (group_accum_commit_i),
      .accum_group_commit_psum_o (accum_group_commit_psum_o),
      .accum_sched_done_valid_o  (accum_sched_done_valid_o),
      .accum_sched_done_slot_o   (accum_sched_done_slot_o),
      .accum_sched_sweep_busy_o  (sweep_busy),
      .accum_regs_adds_o         (accum_regs_adds_o)
  );

  assign accum_sched_sweep_busy_o = sweep_busy;

endmodule
