// Proof harness for the aligned launch: decoder FIFOs with free contents and one tracked item
module esn_launch_formal
  import esn_pkg::*;
#(
    parameter int unsigned Streams = 4,
    parameter bit CheckItem = 1'b1,
    parameter bit CheckOrder = 1'b0,
    parameter int unsigned OrderPair = 0
) (
    input logic                                        clk_i,
    input logic                                        clear_i,
    // Decoder pushes, up to one entry per free slot
    input logic          [Streams-1:0][           1:0] push_count_i,
    input stream_entry_t [Streams-1:0][IssueWidth-1:0] push_entry_i,
    input logic                                        tag_valid_i,
    input pair_tag_t                                   tag_i,
    input logic                                        ready_i,
    // Tracked item
    input logic                                        track_i,
    input logic          [        1:0]                 track_slot_i
);

  localparam int unsigned Heads = IssueWidth;
  localparam int unsigned StreamWidth = $clog2(Streams);

  // The pending count of one stream never exceeds three in the output beat plus three held
  typedef logic [2:0] item_count_t;

  // Reset in the first cycle only
  logic rst_n_q = 1'b0;
  always_ff @(posedge clk_i) rst_n_q <= 1'b1;

  // Decoder FIFOs
  // We model each decoder FIFO by the heads the launch can see, refilled in the same cycle by
  // any number of pushes. Every visible head sequence of a deeper FIFO is one of these.
  stream_entry_t [Streams-1:0][Heads-1:0] fifo_q;
  logic [Streams-1:0][1:0] count_q;
  stream_entry_t [Streams-1:0] last_q;
  logic [Streams-1:0] last_valid_q;
  logic [Streams-1:0][Heads-1:0] head_valid;
  logic [Streams-1:0][1:0] pop;
  logic [Streams-1:0][1:0] kept;
  logic [Streams-1:0][Heads-1:0] pushed;

  always_comb begin
    for (int s = 0; s < Streams; s++) begin
      kept[s] = count_q[s] - pop[s];
      for (int n = 0; n < Heads; n++) begin
        head_valid[s][n] = count_q[s] > 2'(n);
        pushed[s][n] = 2'(n) >= kept[s] && 3'(n) < 3'(kept[s]) + 3'(push_count_i[s]);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_n_q || clear_i) begin
      count_q <= '0;
      last_valid_q <= '0;
    end else begin
      for (int s = 0; s < Streams; s++) begin
        for (int n = 0; n < Heads; n++) begin
          if (n + int'(pop[s]) < Heads) fifo_q[s][n] <= fifo_q[s][n+int'(pop[s])];
          if (pushed[s][n]) begin
            fifo_q[s][n] <= push_entry_i[s][n];
            last_q[s] <= push_entry_i[s][n];
            last_valid_q[s] <= 1'b1;
          end
        end
        count_q[s] <= kept[s] + push_count_i[s];
      end
    end
  end

  // Streams never overflow and ascend strictly within a pair
  always_comb begin
    for (int s = 0; s < Streams; s++) begin
      assume (3'(kept[s]) + 3'(push_count_i[s]) <= 3'(Heads));
      for (int n = 0; n < Heads; n++) begin
        if (pushed[s][n] && !push_entry_i[s][n].end_of_pair) begin
          if (2'(n) == kept[s]) begin
            if (last_valid_q[s] && !last_q[s].end_of_pair) begin
              assume (push_entry_i[s][n].pos > last_q[s].pos);
            end
          end else if (n > 0 && !push_entry_i[s][n-1].end_of_pair) begin
            assume (push_entry_i[s][n].pos > push_entry_i[s][n-1].pos);
          end
        end
      end
    end
  end

  // FIFO invariants
  always_comb begin
    if (rst_n_q) begin
      for (int s = 0; s < Streams; s++) begin
        assert (count_q[s] <= 2'(Heads));
        for (int n = 0; n + 1 < Heads; n++) begin
          if (2'(n + 1) < count_q[s] && !fifo_q[s][n].end_of_pair
              && !fifo_q[s][n+1].end_of_pair) begin
            assert (fifo_q[s][n].pos < fifo_q[s][n+1].pos);
          end
        end
        for (int n = 0; n < Heads; n++) begin
          if (count_q[s] == 2'(n + 1)) assert (last_valid_q[s] && last_q[s] == fifo_q[s][n]);
        end
      end
    end
  end

  // Design
  logic out_valid;
  logic [Heads-1:0] event_valid;
  stream_pos_t [Heads-1:0] event_pos;
  logic [Heads-1:0][Streams-1:0] event_cols;
  logic pair_end;
  pair_tag_t out_tag;
  logic tag_pop;
  logic [1:0] events;
  logic accepted;

  esn_launch #(
      .Streams(Streams)
  ) u_launch (
      .clk_i                      (clk_i),
      .rst_ni                     (rst_n_q),
      .core_all_clear_i           (clear_i),
      .fetch_launch_head_i        (fifo_q),
      .fetch_launch_head_valid_i  (head_valid),
      .launch_fetch_pop_o         (pop),
      .fetch_launch_tag_valid_i   (tag_valid_i),
      .fetch_launch_tag_i         (tag_i),
      .launch_fetch_tag_pop_o     (tag_pop),
      .launch_im2col_valid_o      (out_valid),
      .im2col_launch_ready_i      (ready_i),
      .launch_im2col_event_valid_o(event_valid),
      .launch_im2col_pos_o        (event_pos),
      .launch_im2col_cols_o       (event_cols),
      .launch_im2col_pair_end_o   (pair_end),
      .launch_im2col_tag_o        (out_tag),
      .launch_regs_events_o       (events)
  );

  assign accepted = out_valid && ready_i;

  if (CheckItem) begin : gen_item
    // Tracked item
    // The solver picks the stream, the cycle and the pushed slot. We count the items and pair
    // ends of that stream still ahead of the item, and the item must leave as the next one
    // once none is ahead.
    logic [StreamWidth-1:0] track_stream_q;
    logic tracking_q;
    item_count_t pending_q;
    item_count_t pending_ends_q;
    item_count_t ahead_q;
    item_count_t ends_ahead_q;
    stream_pos_t item_pos_q;
    item_count_t beat_items;
    item_count_t out_items;
    item_count_t out_ends;
    item_count_t fifo_items;
    item_count_t fifo_ends;
    logic [1:0] track_slot;
    logic track_start;

    always_ff @(posedge clk_i) track_stream_q <= track_stream_q;
    always_comb assume (32'(track_stream_q) < Streams);

    // Pops stay within the visible heads, as launch_handshake proves
    always_comb begin
      for (int s = 0; s < Streams; s++) begin
        if (rst_n_q && pop[s] != 2'd0) assume (head_valid[s][pop[s]-2'd1]);
      end
    end

    assign track_slot = kept[track_stream_q] + track_slot_i;
    assign track_start = track_i && !tracking_q && track_slot_i < push_count_i[track_stream_q]
        && !push_entry_i[track_stream_q][track_slot].end_of_pair;

    // Counts in the output beat and the tracked stream's FIFO
    always_comb begin
      out_items = '0;
      for (int k = 0; k < Heads; k++) begin
        out_items += item_count_t'(out_valid && event_valid[k] && event_cols[k][track_stream_q]);
      end
      beat_items = ready_i ? out_items : '0;
      out_ends = item_count_t'(out_valid && pair_end);
      fifo_items = '0;
      fifo_ends = '0;
      for (int n = 0; n < Heads; n++) begin
        if (2'(n) < count_q[track_stream_q]) begin
          if (fifo_q[track_stream_q][n].end_of_pair) fifo_ends += item_count_t'(1);
          else fifo_items += item_count_t'(1);
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (!rst_n_q || clear_i) begin
        tracking_q <= 1'b0;
        pending_q <= '0;
        pending_ends_q <= '0;
      end else begin
        item_count_t items_in;
        item_count_t ends_in;
        item_count_t items_before;
        item_count_t ends_before;
        items_in = '0;
        ends_in = '0;
        items_before = '0;
        ends_before = '0;
        for (int n = 0; n < Heads; n++) begin
          if (pushed[track_stream_q][n]) begin
            if (push_entry_i[track_stream_q][n].end_of_pair) ends_in += item_count_t'(1);
            else items_in += item_count_t'(1);
            if (2'(n) < track_slot) begin
              if (push_entry_i[track_stream_q][n].end_of_pair) ends_before += item_count_t'(1);
              else items_before += item_count_t'(1);
            end
          end
        end
        pending_q <= pending_q - beat_items + items_in;
        pending_ends_q <= pending_ends_q - item_count_t'(accepted && pair_end) + ends_in;

        if (tracking_q && accepted) begin
          if (ahead_q < beat_items) tracking_q <= 1'b0;
          ahead_q <= ahead_q - beat_items;
          ends_ahead_q <= ends_ahead_q - item_count_t'(pair_end);
        end
        if (track_start) begin
          tracking_q <= 1'b1;
          ahead_q <= pending_q - beat_items + items_before;
          ends_ahead_q <= pending_ends_q - item_count_t'(accepted && pair_end) + ends_before;
          item_pos_q <= push_entry_i[track_stream_q][track_slot].pos;
        end
      end
    end

    // The item leaves in order and before its pair's end
    always_comb begin
      if (rst_n_q && !clear_i && tracking_q && out_valid) begin
        item_count_t earlier;
        earlier = '0;
        for (int k = 0; k < Heads; k++) begin
          if (event_valid[k] && event_cols[k][track_stream_q]) begin
            if (earlier == ahead_q) begin
              assert (event_pos[k] == item_pos_q);
              assert (ends_ahead_q == '0);
            end
            earlier += item_count_t'(1);
          end
        end
        if (pair_end && ends_ahead_q == '0) assert (ahead_q < out_items);
      end
    end

`ifdef ESN_COVER
    // Reachability: the tracked item leaves third in a beat that closes its pair
    always_comb begin
      cover (rst_n_q && !clear_i && tracking_q && accepted && pair_end && event_valid[2]
             && event_cols[2][track_stream_q] && ahead_q == item_count_t'(event_cols[0][track_stream_q])
             + item_count_t'(event_cols[1][track_stream_q]));
    end
`endif

    // Induction helpers
    // The pending counts agree with the output beat and the FIFO, and the tracked item sits at
    // the place its counts give, in the beat or in the FIFO.
    always_comb begin
      if (rst_n_q && !clear_i) begin
        assert (pending_q == out_items + fifo_items);
        assert (pending_ends_q == out_ends + fifo_ends);
        if (tracking_q) begin
          assert (ahead_q < pending_q);
          if (ahead_q < out_items) begin
            assert (ends_ahead_q == '0);
          end else begin
            item_count_t seen_items;
            item_count_t seen_ends;
            seen_items = out_items;
            seen_ends = out_ends;
            for (int n = 0; n < Heads; n++) begin
              if (2'(n) < count_q[track_stream_q] && !fifo_q[track_stream_q][n].end_of_pair
                  && seen_items == ahead_q) begin
                assert (fifo_q[track_stream_q][n].pos == item_pos_q);
                assert (seen_ends == ends_ahead_q);
              end
              if (fifo_q[track_stream_q][n].end_of_pair) seen_ends += item_count_t'(1);
              else seen_items += item_count_t'(1);
            end
          end
        end
      end
    end
  end else if (CheckOrder) begin : gen_order
    // Beats are not empty and ascending, one pair of neighbouring events per task because the
    // solver takes far longer on both together
    always_comb begin
      if (rst_n_q && out_valid) begin
        if (OrderPair == 0) assert (event_valid != '0 || pair_end);
        if (event_valid[OrderPair+1]) begin
          assert (event_valid[OrderPair] && event_pos[OrderPair] < event_pos[OrderPair+1]);
        end
      end
    end
  end else begin : gen_handshake
    // Pops stay within the visible heads and the tag goes with a pair end
    always_comb begin
      if (rst_n_q) begin
        for (int s = 0; s < Streams; s++) begin
          assert (pop[s] <= 2'(Heads));
          if (pop[s] != 2'd0) assert (head_valid[s][pop[s]-2'd1]);
        end
        if (tag_pop) begin
          assert (tag_valid_i);
          for (int s = 0; s < Streams; s++) begin
            assert (pop[s] != 2'd0 && fifo_q[s][pop[s]-2'd1].end_of_pair);
          end
        end
      end
    end

    // Progress: with a head in every stream, a tag and room at the output, something moves
    logic every_stream_shown;

    always_comb begin
      every_stream_shown = 1'b1;
      for (int s = 0; s < Streams; s++) if (!head_valid[s][0]) every_stream_shown = 1'b0;
      if (rst_n_q && !clear_i && every_stream_shown && tag_valid_i && (!out_valid || ready_i)) begin
        assert (pop != '0 || tag_pop);
      end
    end

    // Beats are held until taken
    logic held_q;
    logic [Heads-1:0] held_valid_q;
    stream_pos_t [Heads-1:0] held_pos_q;
    logic [Heads-1:0][Streams-1:0] held_cols_q;
    logic held_pair_end_q;
    pair_tag_t held_tag_q;

    always_ff @(posedge clk_i) begin
      held_q <= rst_n_q && !clear_i && out_valid && !ready_i;
      held_valid_q <= event_valid;
      held_pos_q <= event_pos;
      held_cols_q <= event_cols;
      held_pair_end_q <= pair_end;
      held_tag_q <= out_tag;
    end

    always_comb begin
      if (rst_n_q && !clear_i && held_q) begin
        assert (out_valid && event_valid == held_valid_q && pair_end == held_pair_end_q
                && out_tag == held_tag_q && event_cols == held_cols_q
                && event_pos == held_pos_q);
      end
    end

    // A loaded beat carries the tag shown at its load, and closes its pair exactly when that
    // tag was popped
    logic loaded_q;
    logic tag_popped_q;
    pair_tag_t loaded_tag_q;

    always_ff @(posedge clk_i) begin
      loaded_q <= rst_n_q && !clear_i && (!out_valid || ready_i);
      tag_popped_q <= tag_pop;
      loaded_tag_q <= tag_i;
    end

    always_comb begin
      if (rst_n_q && !clear_i && loaded_q) begin
        assert (out_valid ? pair_end == tag_popped_q && out_tag == loaded_tag_q : !tag_popped_q);
      end
    end
  end

endmodule
