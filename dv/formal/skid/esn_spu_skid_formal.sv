// Proof harness for the SPU's skid stage, with the SPU's other units cut away
module esn_spu_skid_formal
  import esn_pkg::*;
(
    input logic                                     clk_i,
    input logic                                     clear_i,
    input logic         [GroupIndexWidth-1:0]       group_index_i,
    input logic         [  SpuIndexWidth-1:0]       spu_index_i,
    input layer_cfg_t                               cfg_i,
    input logic                                     cfg_load_i,
    input ctx_job_t     [    NumContexts-1:0]       ctx_i,
    input logic                                     item_valid_i,
    input window_item_t                             item_i,
    input logic                                     read_ready_i,
    input beat_t                                    read_data_i,
    input logic                                     weight_write_valid_i,
    input wbuf_write_t                              weight_write_i,
    input logic                                     tile_start_i,
    input logic                                     tile_slot_i,
    input logic                                     entry_valid_i,
    input mask_entry_t                              entry_i,
    input logic                                     commit_valid_i,
    input commit_read_t                             commit_i,
    // Tracked bundle
    input logic                                     track_i
);

  // Reset in the first cycle only
  logic rst_n_q = 1'b0;
  always_ff @(posedge clk_i) rst_n_q <= 1'b1;

  // Design
  // The launch, the mask filter, the fetch unit and the accumulator are black boxes whose
  // outputs the proof flow makes free in every cycle, so the launch's beats and the filter's
  // ready follow no rule at all. im2col stays in, because it is combinational.
  esn_spu u_spu (
      .clk_i                      (clk_i),
      .rst_ni                     (rst_n_q),
      .group_index_i              (group_index_i),
      .spu_index_i                (spu_index_i),
      .core_all_clear_i           (clear_i),
      .seq_all_cfg_i              (cfg_i),
      .seq_all_cfg_load_i         (cfg_load_i),
      .sched_all_ctx_i            (ctx_i),
      .sbuf_spu_item_valid_i      (item_valid_i),
      .sbuf_spu_item_i            (item_i),
      .spu_sbuf_item_take_o       (),
      .spu_sbuf_item_ack_o        (),
      .spu_sbuf_read_valid_o      (),
      .sbuf_spu_read_ready_i      (read_ready_i),
      .spu_sbuf_read_addr_o       (),
      .sbuf_spu_read_data_i       (read_data_i),
      .wfetch_spu_write_valid_i   (weight_write_valid_i),
      .wfetch_spu_write_i         (weight_write_i),
      .spu_wfetch_slot_free_o     (),
      .mbuf_spu_tile_start_i      (tile_start_i),
      .mbuf_spu_tile_slot_i       (tile_slot_i),
      .mbuf_spu_entry_valid_i     (entry_valid_i),
      .mbuf_spu_entry_i           (entry_i),
      .group_spu_commit_valid_i   (commit_valid_i),
      .group_spu_commit_i         (commit_i),
      .spu_group_commit_psum_o    (),
      .spu_sched_done_valid_o     (),
      .spu_sched_done_slot_o      (),
      .spu_sched_sweep_busy_o     (),
      .spu_regs_events_o          (),
      .spu_regs_adds_o            (),
      .spu_regs_busy_o            (),
      .spu_regs_stream_error_o    ()
  );

  // Stage boundary
  // The reference side reads only the nets between im2col and the stage and between the stage
  // and the filter, and builds its own bundle from them.
  typedef struct packed {
    logic [IssueWidth-1:0] event_valid;
    out_event_t [IssueWidth-1:0] events;
    logic pair_end;
    pair_tag_t tag;
  } bundle_t;

  logic in_valid;
  logic in_ready;
  logic in_take;
  bundle_t in_bundle;
  logic out_valid;
  logic out_ready;
  logic out_take;
  bundle_t out_bundle;

  assign in_valid = u_spu.launch_im2col_valid;
  assign in_ready = u_spu.im2col_launch_ready;
  assign in_bundle.event_valid = u_spu.im2col_event_valid_s1;
  assign in_bundle.events = u_spu.im2col_event_s1;
  assign in_bundle.pair_end = u_spu.launch_im2col_pair_end;
  assign in_bundle.tag = u_spu.launch_im2col_tag;

  assign out_valid = u_spu.bundle_valid_q;
  assign out_ready = u_spu.filter_im2col_ready;
  assign out_bundle.event_valid = u_spu.bundle_q.event_valid;
  assign out_bundle.events = u_spu.bundle_q.events;
  assign out_bundle.pair_end = u_spu.bundle_q.pair_end;
  assign out_bundle.tag = u_spu.bundle_q.tag;

  // A bundle with neither an event nor a pair end is taken and dropped
  assign in_take = in_valid && in_ready && (in_bundle.event_valid != '0 || in_bundle.pair_end);
  assign out_take = out_valid && out_ready;

  // Reference count and tracked bundle
  logic [1:0] held_q;
  logic tracking_q;
  logic ahead_q;
  bundle_t tracked_q;
  logic [1:0] held_after_take;

  assign held_after_take = held_q - 2'(out_take);

  always_ff @(posedge clk_i) begin
    if (!rst_n_q || clear_i) begin
      held_q <= '0;
      tracking_q <= 1'b0;
    end else begin
      held_q <= held_after_take + 2'(in_take);
      if (tracking_q && out_take) begin
        if (!ahead_q) tracking_q <= 1'b0;
        ahead_q <= 1'b0;
      end
      if (track_i && in_take && !tracking_q) begin
        tracking_q <= 1'b1;
        ahead_q <= held_after_take != '0;
        tracked_q <= in_bundle;
      end
    end
  end

  // Two entries, ready exactly while one is free, and a bundle offered exactly while one is held
  always_comb begin
    if (rst_n_q && !clear_i) begin
      assert (held_q <= 2'd2);
      assert (in_ready == (held_q < 2'd2));
      assert (out_valid == (held_q != '0));
      if (out_valid) assert (out_bundle.event_valid != '0 || out_bundle.pair_end);
    end
  end

  // The tracked bundle leaves whole, once, after exactly the bundles taken before it
  always_comb begin
    if (rst_n_q && !clear_i && tracking_q) begin
      assert (2'(ahead_q) < held_q);
      if (out_take && !ahead_q) assert (out_bundle == tracked_q);
    end
  end

  // An offered bundle is held unchanged until taken
  logic stalled_q;
  bundle_t stalled_bundle_q;

  always_ff @(posedge clk_i) begin
    stalled_q <= rst_n_q && !clear_i && out_valid && !out_ready;
    stalled_bundle_q <= out_bundle;
  end

  always_comb begin
    if (rst_n_q && !clear_i && stalled_q) assert (out_valid && out_bundle == stalled_bundle_q);
  end

  // A clear empties the stage
  logic cleared_q;

  always_ff @(posedge clk_i) cleared_q <= rst_n_q && clear_i;

  always_comb begin
    if (cleared_q) assert (!out_valid && in_ready);
  end

`ifdef ESN_COVER
  // Reachability: the stage fills, the tracked bundle waits behind another, and the stage drains
  logic full_seen_q;
  logic tracked_behind_q;
  logic tracked_left_q;

  always_ff @(posedge clk_i) begin
    if (!rst_n_q || clear_i) begin
      full_seen_q <= 1'b0;
      tracked_behind_q <= 1'b0;
      tracked_left_q <= 1'b0;
    end else begin
      if (held_q == 2'd2) full_seen_q <= 1'b1;
      if (tracking_q && ahead_q && held_q == 2'd2) tracked_behind_q <= 1'b1;
      if (tracked_behind_q && tracking_q && out_take && !ahead_q) tracked_left_q <= 1'b1;
    end
  end

  always_comb begin
    if (rst_n_q && !clear_i) begin
      cover (held_q == 2'd2 && !out_ready);
      cover (tracked_left_q && held_q == '0 && !in_valid);
    end
  end
`endif

  // Induction helpers
  // The reference count is the stage's two valid flags, the spare entry is never empty, and
  // the tracked bundle sits in the entry that its place gives.
  always_comb begin
    if (rst_n_q && !clear_i) begin
      assert (held_q == 2'(u_spu.bundle_valid_q) + 2'(u_spu.spare_valid_q));
      if (u_spu.spare_valid_q) assert (u_spu.spare_q.event_valid != '0 || u_spu.spare_q.pair_end);
      if (tracking_q && !ahead_q) assert (u_spu.bundle_q == tracked_q);
      if (tracking_q && ahead_q) assert (u_spu.spare_q == tracked_q);
    end
  end

endmodule
