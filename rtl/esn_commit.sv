// Ordered commit of a context: we walk the mask-entry ordinals, read both SPUs' psum rows with
// the entry's lanes and add them with 24-bit saturation. Psum reads cannot be stalled, so an
// ordinal is issued only when the output FIFO has room for its row. Every context, even an empty
// one, leaves as a run of beats flagged first and last so the neuron unit and encoder can frame it.
module esn_commit
  import esn_pkg::*;
#(
    parameter int unsigned Contexts = NumContexts
) (
    input logic clk_i,
    input logic rst_ni,
    input logic [GroupIndexWidth-1:0] group_index_i,
    input logic core_all_clear_i,
    input ctx_job_t [Contexts-1:0] sched_all_ctx_i,
    // Tile masks
    input logic mbuf_group_entry_valid_i,
    input mask_entry_t mbuf_group_entry_i,
    // Scheduler
    input logic sched_group_commit_valid_i,
    input ctx_slot_t sched_group_commit_slot_i,
    output logic group_sched_commit_done_o,
    // Psum reads from both SPUs
    output logic group_spu_commit_valid_o,
    output commit_read_t group_spu_commit_o,
    input logic [SpusPerGroup-1:0][NumLanes-1:0][PsumWidth-1:0] spu_group_commit_psum_i,
    // Rows for the neuron unit
    output logic commit_neuron_valid_o,
    input logic neuron_commit_ready_i,
    output logic commit_neuron_row_valid_o,
    output logic commit_neuron_ctx_first_o,
    output logic commit_neuron_ctx_last_o,
    output commit_row_t commit_neuron_row_o,
    output ctx_job_t commit_neuron_ctx_o,
    output logic commit_idle_o
);

  localparam int unsigned EntryWidth = TileRowWidth + CoordWidth + LaneMaskWidth;
  localparam int unsigned EntryDepth = NumTileSlots * MaxTileEntries;
  localparam int unsigned FifoDepth = 8;
  localparam int unsigned FifoCountWidth = $clog2(FifoDepth + 1);

  typedef enum logic [1:0] {
    CommitIdle,
    CommitIssue,
    CommitDrain,
    CommitDone
  } commit_state_e;

  typedef struct packed {
    logic row_valid;
    logic ctx_first;
    logic ctx_last;
    ordinal_t ordinal;
  } item_t;

  typedef struct packed {
    logic [TileRowWidth-1:0] row;
    coord_t col;
    lane_mask_t lanes;
  } entry_t;

  typedef struct packed {
    item_t  item;
    entry_t entry;
  } read_t;

  typedef struct packed {
    logic row_valid;
    logic ctx_first;
    logic ctx_last;
    commit_row_t row;
  } out_beat_t;

  commit_state_e state_q, state_d;
  ctx_job_t ctx_q;
  ctx_slot_t slot_q;
  logic [EntryCountWidth-1:0] entries_q;
  logic [EntryCountWidth-1:0] ordinal_q;

  logic issue;
  item_t issue_item;
  logic [FifoCountWidth-1:0] fifo_count;
  logic [3:0] inflight;

  logic lookup_valid_q;
  item_t lookup_item_q;
  logic [EntryWidth-1:0] entry_rdata;

  logic spu_valid_q;
  read_t spu_read_q;

  logic [PsumReadLatency-1:0] wait_valid_q;
  read_t [PsumReadLatency-1:0] wait_read_q;

  logic reduce_valid_q;
  read_t reduce_read_q;
  logic [SpusPerGroup-1:0][NumLanes-1:0][PsumWidth-1:0] reduce_psum_q;

  logic push;
  out_beat_t push_beat;
  logic pop;
  out_beat_t head;

  // Entry store
  esn_ram_1r1w #(
      .Depth (EntryDepth),
      .Width (EntryWidth),
      .Slices(1)
  ) u_entries (
      .clk_i  (clk_i),
      .re_i   (issue && issue_item.row_valid),
      .raddr_i({ctx_q.tile_slot, issue_item.ordinal}),
      .rdata_o(entry_rdata),
      .we_i   (mbuf_group_entry_valid_i),
      .waddr_i({mbuf_group_entry_i.tile_slot, mbuf_group_entry_i.ordinal}),
      .wdata_i({mbuf_group_entry_i.row, mbuf_group_entry_i.col, mbuf_group_entry_i.lanes})
  );

  // Ordinal walk
  always_comb begin
    inflight = 4'(lookup_valid_q) + 4'(spu_valid_q) + 4'(reduce_valid_q);
    for (int stage = 0; stage < PsumReadLatency; stage++) begin
      inflight += 4'(wait_valid_q[stage]);
    end
  end

  assign issue = (state_q == CommitIssue) && (32'(fifo_count) + 32'(inflight) < FifoDepth);

  always_comb begin
    issue_item.row_valid = (entries_q != '0);
    issue_item.ctx_first = (ordinal_q == '0);
    issue_item.ctx_last  = (entries_q == '0) || (ordinal_q == entries_q - 1'b1);
    issue_item.ordinal   = ordinal_t'(ordinal_q);
  end

  always_comb begin
    state_d = state_q;
    unique case (state_q)
      CommitIdle: begin
        if (sched_group_commit_valid_i) begin
          state_d = sched_all_ctx_i[sched_group_commit_slot_i].group_exists[group_index_i] ?
              CommitIssue : CommitDone;
        end
      end
      CommitIssue: begin
        if (issue && issue_item.ctx_last) begin
          state_d = CommitDrain;
        end
      end
      CommitDrain: begin
        if (pop && head.ctx_last) begin
          state_d = CommitDone;
        end
      end
      CommitDone: state_d = CommitIdle;
      default: state_d = CommitIdle;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q   <= CommitIdle;
      ordinal_q <= '0;
    end else if (core_all_clear_i) begin
      state_q   <= CommitIdle;
      ordinal_q <= '0;
    end else begin
      state_q <= state_d;
      if (state_q == CommitIdle) begin
        ordinal_q <= '0;
      end else if (issue) begin
        ordinal_q <= ordinal_q + 1'b1;
      end
    end
  end

  // Context snapshot, held until the last beat has left
  always_ff @(posedge clk_i) begin
    if (state_q == CommitIdle && sched_group_commit_valid_i) begin
      ctx_q <= sched_all_ctx_i[sched_group_commit_slot_i];
      slot_q <= sched_group_commit_slot_i;
      entries_q <= sched_all_ctx_i[sched_group_commit_slot_i].group_entries[group_index_i];
    end
  end

  assign group_sched_commit_done_o = (state_q == CommitDone);

  // Entry lookup and psum request
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lookup_valid_q <= 1'b0;
      spu_valid_q <= 1'b0;
      wait_valid_q <= '0;
      reduce_valid_q <= 1'b0;
    end else if (core_all_clear_i) begin
      lookup_valid_q <= 1'b0;
      spu_valid_q <= 1'b0;
      wait_valid_q <= '0;
      reduce_valid_q <= 1'b0;
    end else begin
      lookup_valid_q <= issue;
      spu_valid_q <= lookup_valid_q;
      wait_valid_q <= {wait_valid_q[PsumReadLatency-2:0], spu_valid_q};
      reduce_valid_q <= wait_valid_q[PsumReadLatency-1];
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue) begin
      lookup_item_q <= issue_item;
    end
    if (lookup_valid_q) begin
      spu_read_q.item  <= lookup_item_q;
      spu_read_q.entry <= lookup_item_q.row_valid ? entry_t'(entry_rdata) : '0;
    end
    if (spu_valid_q) begin
      wait_read_q[0] <= spu_read_q;
    end
    for (int stage = 1; stage < PsumReadLatency; stage++) begin
      if (wait_valid_q[stage-1]) begin
        wait_read_q[stage] <= wait_read_q[stage-1];
      end
    end
    if (wait_valid_q[PsumReadLatency-1]) begin
      reduce_read_q <= wait_read_q[PsumReadLatency-1];
      reduce_psum_q <= spu_group_commit_psum_i;
    end
  end

  assign group_spu_commit_valid_o = spu_valid_q && spu_read_q.item.row_valid;
  assign group_spu_commit_o = '{
          ctx_slot: slot_q,
          ordinal: spu_read_q.item.ordinal,
          lanes: spu_read_q.entry.lanes
      };

  // Reduction of SPU 0 and SPU 1
  always_comb begin
    push = reduce_valid_q;
    push_beat.row_valid = reduce_read_q.item.row_valid;
    push_beat.ctx_first = reduce_read_q.item.ctx_first;
    push_beat.ctx_last = reduce_read_q.item.ctx_last;
    push_beat.row.ordinal = reduce_read_q.item.ordinal;
    push_beat.row.row = reduce_read_q.entry.row;
    push_beat.row.col = reduce_read_q.entry.col;
    push_beat.row.lanes = reduce_read_q.entry.lanes;
    for (int lane = 0; lane < NumLanes; lane++) begin
      push_beat.row.current[lane] = reduce_read_q.entry.lanes[lane] ?
          sat_add24(reduce_psum_q[0][lane], reduce_psum_q[1][lane]) : '0;
    end
  end

  // Output FIFO
  assign pop = commit_neuron_valid_o && neuron_commit_ready_i;

  esn_fifo #(
      .entry_t(out_beat_t),
      .Depth  (FifoDepth)
  ) u_rows (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (core_all_clear_i),
      .push_i     (push),
      .push_data_i(push_beat),
      .pop_i      (pop),
      .valid_o    (commit_neuron_valid_o),
      .head_o     (head),
      .full_o     (),
      .count_o    (fifo_count)
  );

  assign commit_neuron_row_valid_o = head.row_valid;
  assign commit_neuron_ctx_first_o = head.ctx_first;
  assign commit_neuron_ctx_last_o = head.ctx_last;
  assign commit_neuron_row_o = head.row;
  assign commit_neuron_ctx_o = ctx_q;

  assign commit_idle_o = (state_q == CommitIdle) && (fifo_count == '0);

endmodule
