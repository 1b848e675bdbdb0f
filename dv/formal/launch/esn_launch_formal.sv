// Proof harness for the aligned launch: decoder FIFOs with free contents and one tracked item
module esn_launch_formal
  import esn_pkg::*;
#(
    parameter int unsigned Streams = 4,
    parameter bit CheckItem = 1'b1,
    parameter bit CheckOrder = 1'b0,
    parameter bit CheckProgress = 1'b0,
    parameter int unsigned ReadyWait = 2,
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

  // The item and progress tasks follow one stream that the solver picks, and take the pop
  // rule as given
  logic [StreamWidth-1:0] track_stream_q;

  always_ff @(posedge clk_i) track_stream_q <= track_stream_q;
  always_comb assume (32'(track_stream_q) < Streams);

  if (CheckItem || CheckProgress) begin : gen_pops_assumed
    always_comb begin
      for (int s = 0; s < Streams; s++) begin
        if (rst_n_q && pop[s] != 2'd0) assume (head_valid[s][pop[s]-2'd1]);
      end
    end
  end

  if (CheckItem) begin : gen_item
    // Tracked item
    // The solver picks the stream, the cycle and the pushed slot. We count the items and pair
    // ends of that stream still ahead of the item, and the item must leave as the next one
    // once none is ahead.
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
  end else if (CheckProgress) begin : gen_progress
    // Bounded progress of one tracked head
    // Fairness: the output is never stalled for more than ReadyWait cycles in a row, and the
    // tag stays valid and no clear comes while the tracked head waits. The head is tracked from
    // a cycle in which every stream has shown its position or passed it, that is, shows a live
    // head at or above it or its pair end. From then on no entry of the pair can arrive below it,
    // at most Heads - 1 heads of each stream lie below it, and every load that does not take it
    // takes Heads of them (Heads distinct positions). So it is taken within LoadBound loads, and
    // it leaves within CycleBound cycles of the tracking cycle (cycle 0).
    localparam int unsigned BelowBound = (Heads - 1) * Streams;
    localparam int unsigned LoadBound = BelowBound / Heads + 1;
    localparam int unsigned CycleBound = (LoadBound + 1) * (ReadyWait + 1) - 1;

    typedef logic [4:0] small_count_t;
    typedef logic [7:0] cycle_count_t;

    logic [1:0] stall_q;
    logic out_load;

    // Downstream takes a beat within ReadyWait cycles
    assign out_load = !out_valid || ready_i;

    always_ff @(posedge clk_i) begin
      if (!rst_n_q) stall_q <= '0;
      else stall_q <= out_valid && !ready_i ? stall_q + 2'd1 : '0;
    end

    always_comb begin
      if (rst_n_q && out_valid && 32'(stall_q) == ReadyWait) assume (ready_i);
    end

    // Heads of the pair below a position, and whether every stream has shown it or passed it
    function automatic small_count_t count_below(stream_entry_t [Streams-1:0][Heads-1:0] fifo,
                                                 logic [Streams-1:0][1:0] count,
                                                 stream_pos_t pos);
      small_count_t below;
      below = '0;
      for (int s = 0; s < Streams; s++) begin
        logic open;
        open = 1'b1;
        for (int n = 0; n < Heads; n++) begin
          if (2'(n) < count[s] && open) begin
            if (fifo[s][n].end_of_pair) open = 1'b0;
            else if (fifo[s][n].pos < pos) below += small_count_t'(1);
          end
        end
      end
      return below;
    endfunction

    function automatic logic all_shown(stream_entry_t [Streams-1:0][Heads-1:0] fifo,
                                       logic [Streams-1:0][1:0] count, stream_pos_t pos);
      logic shown;
      shown = 1'b1;
      for (int s = 0; s < Streams; s++) begin
        logic open;
        logic passed;
        open = 1'b1;
        passed = 1'b0;
        for (int n = 0; n < Heads; n++) begin
          if (2'(n) < count[s] && open) begin
            if (fifo[s][n].end_of_pair || fifo[s][n].pos >= pos) passed = 1'b1;
            if (fifo[s][n].end_of_pair) open = 1'b0;
          end
        end
        shown &= passed;
      end
      return shown;
    endfunction

    // Tracked head
    // waiting: not yet taken into a beat; taken: in the output register until it is accepted.
    logic waiting_q;
    logic taken_q;
    logic [1:0] index_q;
    stream_pos_t item_pos_q;
    small_count_t loads_q;
    cycle_count_t cycles_q;
    logic track_start;
    logic waiting;
    logic [1:0] index;
    small_count_t loads;
    cycle_count_t cycles;
    logic head_live;
    logic popped;

    always_comb begin
      head_live = 32'(track_slot_i) < Heads && track_slot_i < count_q[track_stream_q];
      for (int n = 0; n < Heads; n++) begin
        if (2'(n) <= track_slot_i && fifo_q[track_stream_q][n].end_of_pair) head_live = 1'b0;
      end
    end

    assign track_start = rst_n_q && !clear_i && track_i && !waiting_q && !taken_q && head_live
        && tag_valid_i && all_shown(fifo_q, count_q, fifo_q[track_stream_q][track_slot_i].pos);
    assign waiting = track_start || waiting_q;
    assign index = track_start ? track_slot_i : index_q;
    assign loads = track_start ? '0 : loads_q;
    assign cycles = track_start ? '0 : cycles_q;
    assign popped = pop[track_stream_q] > index;

    always_comb begin
      if (rst_n_q && (waiting || taken_q)) assume (!clear_i);
      if (rst_n_q && waiting) assume (tag_valid_i);
    end

    always_ff @(posedge clk_i) begin
      if (!rst_n_q || clear_i) begin
        waiting_q <= 1'b0;
        taken_q <= 1'b0;
      end else begin
        if (track_start) item_pos_q <= fifo_q[track_stream_q][track_slot_i].pos;
        if (waiting || taken_q) cycles_q <= cycles + cycle_count_t'(1);
        if (waiting) begin
          index_q <= index - pop[track_stream_q];
          loads_q <= loads + small_count_t'(out_load);
          if (popped) begin
            waiting_q <= 1'b0;
            taken_q <= 1'b1;
          end else begin
            waiting_q <= 1'b1;
          end
        end
        if (taken_q && ready_i) taken_q <= 1'b0;
      end
    end

    // The head is taken within LoadBound loads and leaves by cycle CycleBound
    always_comb begin
      if (rst_n_q && !clear_i) begin
        if (waiting && out_load && !popped) assert (32'(loads) + 1 < LoadBound);
        if (waiting || taken_q) assert (32'(cycles) <= CycleBound);
        if (waiting) assert (32'(cycles) < CycleBound);
        if (taken_q && 32'(cycles) == CycleBound) assert (out_valid && ready_i);
      end
    end

`ifdef ESN_COVER
    // Reachability: the head is taken by the last load the bound allows, and a taken head
    // leaves after the longest stall
    always_comb begin
      cover (rst_n_q && !clear_i && waiting && out_load && popped
             && 32'(loads) + 1 == LoadBound);
      cover (rst_n_q && !clear_i && taken_q && ready_i && 32'(stall_q) == ReadyWait);
    end
`endif

    // Induction helpers
    // The stall count stays within its bound, the cycles spent are within the loads and the
    // current stall, a waiting head sits at its index with every stream still past it and
    // fewer heads below it for every load spent, and a taken head is in the output register.
    always_comb begin
      if (rst_n_q && !clear_i) begin
        assert (32'(stall_q) <= ReadyWait);
        if (waiting_q || taken_q) begin
          assert (32'(cycles_q) <= 32'(loads_q) * (ReadyWait + 1) + 32'(stall_q));
          assert (32'(loads_q) <= LoadBound);
        end
        if (waiting_q) begin
          assert (!taken_q);
          assert (index_q < count_q[track_stream_q]);
          assert (fifo_q[track_stream_q][index_q].pos == item_pos_q);
          for (int n = 0; n < Heads; n++) begin
            if (2'(n) <= index_q) assert (!fifo_q[track_stream_q][n].end_of_pair);
          end
          assert (all_shown(fifo_q, count_q, item_pos_q));
          assert (32'(count_below(fifo_q, count_q, item_pos_q)) + Heads * 32'(loads_q)
                  <= BelowBound);
        end
        if (taken_q) assert (out_valid);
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
