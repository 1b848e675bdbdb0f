// Proof harness for the launch and im2col: decoder FIFOs with free contents and one tracked item
module esn_launch_formal
  import esn_pkg::*;
#(
    parameter int unsigned Streams = 4,
    parameter int unsigned Depth = 4,
    parameter int unsigned PosBits = 3,
    parameter bit CheckItem = 1'b1
) (
    input logic                                      clk_i,
    input logic                                      clear_i,
    // Decoder pushes, positions from a small range
    input logic        [Streams-1:0]                 push_valid_i,
    input logic        [Streams-1:0]                 push_end_i,
    input logic        [Streams-1:0][   PosBits-1:0] push_pos_i,
    input logic                                      tag_push_i,
    input pair_tag_t                                 tag_entry_i,
    input logic                                      ready_i,
    // Tracked item and layer settings
    input logic                                      track_i,
    input logic        [$clog2(Streams)-1:0]         track_stream_i,
    input logic        [   PadWidth-1:0]             pad_i,
    input logic                                      stride2_i,
    input logic        [  SizeWidth-1:0]             out_width_i,
    // im2col over its whole input range
    input logic        [ KernelWidth-1:0]            free_kernel_col_i,
    input stream_pos_t                               free_pos_i
);

  localparam int unsigned Heads = IssueWidth;
  localparam int unsigned CountWidth = $clog2(Depth + 1);
  localparam int unsigned TagDepth = 3;
  localparam int unsigned ItemWidth = 4;

  typedef logic [ItemWidth-1:0] item_count_t;

  // Reset in the first cycle only
  logic rst_n_q = 1'b0;
  always_ff @(posedge clk_i) rst_n_q <= 1'b1;

  // Entries are stored with the small position only, so the upper position bits of every
  // stored entry are zero by construction rather than by an invariant the solver must find
  typedef struct packed {
    logic end_of_pair;
    logic [PosBits-1:0] pos;
  } small_entry_t;

  small_entry_t [Streams-1:0] push_small;

  always_comb begin
    for (int s = 0; s < Streams; s++) begin
      push_small[s].end_of_pair = push_end_i[s];
      push_small[s].pos = push_pos_i[s];
    end
  end

  // Decoder FIFOs
  small_entry_t [Streams-1:0][Depth-1:0] fifo_q;
  logic [Streams-1:0][CountWidth-1:0] count_q;
  logic [Streams-1:0] last_live_q;
  logic [Streams-1:0][PosBits-1:0] last_pos_q;
  stream_entry_t [Streams-1:0][Heads-1:0] head;
  logic [Streams-1:0][Heads-1:0] head_valid;
  logic [Streams-1:0][1:0] pop;

  always_comb begin
    for (int s = 0; s < Streams; s++) begin
      for (int i = 0; i < Heads; i++) begin
        head[s][i].end_of_pair = fifo_q[s][i].end_of_pair;
        head[s][i].pos = stream_pos_t'(fifo_q[s][i].pos);
        head_valid[s][i] = count_q[s] > CountWidth'(i);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_n_q || clear_i) begin
      count_q <= '0;
      last_live_q <= '0;
    end else begin
      for (int s = 0; s < Streams; s++) begin
        logic [CountWidth-1:0] kept;
        kept = count_q[s] - CountWidth'(pop[s]);
        for (int n = 0; n < Depth; n++) begin
          if (n + int'(pop[s]) < Depth) fifo_q[s][n] <= fifo_q[s][n+int'(pop[s])];
        end
        if (push_valid_i[s]) begin
          fifo_q[s][kept] <= push_small[s];
          last_live_q[s]  <= !push_end_i[s];
          last_pos_q[s]   <= push_pos_i[s];
        end
        count_q[s] <= kept + CountWidth'(push_valid_i[s]);
      end
    end
  end

  // Streams are strictly ascending within a pair and never overflow
  always_comb begin
    for (int s = 0; s < Streams; s++) begin
      if (push_valid_i[s]) begin
        assume (count_q[s] - CountWidth'(pop[s]) < CountWidth'(Depth));
        if (last_live_q[s] && !push_end_i[s]) begin
          assume (push_pos_i[s] > last_pos_q[s]);
        end
      end
    end
  end

  // Induction helpers: no FIFO holds more than its depth, live entries of a pair ascend, and the
  // last push is the youngest entry
  always_comb begin
    if (rst_n_q) begin
      for (int s = 0; s < Streams; s++) begin
        assert (count_q[s] <= CountWidth'(Depth));
        for (int n = 0; n + 1 < Depth; n++) begin
          if (CountWidth'(n + 1) < count_q[s] && !fifo_q[s][n].end_of_pair
              && !fifo_q[s][n+1].end_of_pair) begin
            assert (fifo_q[s][n].pos < fifo_q[s][n+1].pos);
          end
        end
        for (int n = 0; n < Depth; n++) begin
          if (count_q[s] == CountWidth'(n + 1)) begin
            assert (last_live_q[s] == !fifo_q[s][n].end_of_pair);
            if (last_live_q[s]) assert (last_pos_q[s] == fifo_q[s][n].pos);
          end
        end
      end
    end
  end

  // Tag FIFO
  pair_tag_t [TagDepth-1:0] tag_q;
  logic [1:0] tag_count_q;
  logic tag_pop;

  always_ff @(posedge clk_i) begin
    if (!rst_n_q || clear_i) begin
      tag_count_q <= '0;
    end else begin
      if (tag_pop) tag_q[0] <= tag_q[1];
      if (tag_pop) tag_q[1] <= tag_q[2];
      if (tag_push_i) tag_q[tag_count_q-2'(tag_pop)] <= tag_entry_i;
      tag_count_q <= tag_count_q - 2'(tag_pop) + 2'(tag_push_i);
    end
  end

  always_comb begin
    if (tag_push_i) assume (tag_count_q - 2'(tag_pop) < 2'(TagDepth));
    if (rst_n_q) assert (tag_count_q <= 2'(TagDepth));
  end

  // Design
  logic out_valid;
  logic [Heads-1:0] event_valid;
  stream_pos_t [Heads-1:0] event_pos;
  logic [Heads-1:0][Streams-1:0] event_cols;
  logic pair_end;
  pair_tag_t out_tag;
  logic [1:0] events;

  esn_launch #(
      .Streams(Streams)
  ) u_launch (
      .clk_i                      (clk_i),
      .rst_ni                     (rst_n_q),
      .core_all_clear_i           (clear_i),
      .fetch_launch_head_i        (head),
      .fetch_launch_head_valid_i  (head_valid),
      .launch_fetch_pop_o         (pop),
      .fetch_launch_tag_valid_i   (tag_count_q != '0),
      .fetch_launch_tag_i         (tag_q[0]),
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

  // im2col of each launched event, with the layer settings held for the run
  logic [PadWidth-1:0] pad_q;
  logic stride2_q;
  logic [SizeWidth-1:0] out_width_q;
  logic [Heads-1:0] col_valid;
  out_event_t [Heads-1:0] col_event;

  always_ff @(posedge clk_i) begin
    pad_q <= pad_q;
    stride2_q <= stride2_q;
    out_width_q <= out_width_q;
  end

  for (genvar k = 0; k < Heads; k++) begin : gen_im2col
    esn_im2col u_im2col (
        .cfg_pad_i                  (pad_q),
        .cfg_stride2_i              (stride2_q),
        .cfg_out_width_i            (out_width_q),
        .launch_im2col_kernel_col_i (out_tag.kernel_col),
        .launch_im2col_event_valid_i(event_valid[k]),
        .launch_im2col_pos_i        (event_pos[k]),
        .launch_im2col_cols_i       (col_vec_t'(event_cols[k])),
        .im2col_filter_event_valid_o(col_valid[k]),
        .im2col_filter_event_o      (col_event[k])
    );
  end

  // Output column computed here from the definition
  function automatic logic [CoordWidth:0] expected_col(stream_pos_t pos, logic [KernelWidth-1:0] kc,
                                                       logic [PadWidth-1:0] pad, logic stride2,
                                                       logic [SizeWidth-1:0] width);
    int shifted;
    int column;
    shifted = int'(pos.col) + int'(pad) - int'(kc);
    column  = stride2 ? shifted >>> 1 : shifted;
    if (shifted < 0 || (stride2 && shifted[0]) || column >= int'(width)) return '1;
    return (CoordWidth + 1)'(column);
  endfunction

  if (CheckItem) begin : gen_item
    // Tracked item: the next live entry pushed into the tracked stream once track_i is seen
    logic [$clog2(Streams)-1:0] track_stream_q;
    logic tracking_q;
    logic armed_q;
    item_count_t pushed_q;
    item_count_t left_q;
    item_count_t ends_pushed_q;
    item_count_t ends_left_q;
    item_count_t item_index_q;
    item_count_t item_ends_q;
    logic [PosBits-1:0] item_pos_q;
    stream_pos_t item_pos;
    logic accepted;
    logic item_push;

    always_ff @(posedge clk_i) track_stream_q <= track_stream_q;
    always_comb assume (32'(track_stream_q) < Streams);

    assign accepted = out_valid && ready_i;
    assign item_pos = stream_pos_t'(item_pos_q);
    assign item_push = push_valid_i[track_stream_q] && !push_end_i[track_stream_q];

    always_ff @(posedge clk_i) begin
      if (!rst_n_q || clear_i) begin
        tracking_q <= 1'b0;
        armed_q <= 1'b0;
        pushed_q <= '0;
        left_q <= '0;
        ends_pushed_q <= '0;
        ends_left_q <= '0;
      end else begin
        if (push_valid_i[track_stream_q]) begin
          if (push_end_i[track_stream_q]) ends_pushed_q <= ends_pushed_q + item_count_t'(1);
          else pushed_q <= pushed_q + item_count_t'(1);
        end
        if (accepted) begin
          item_count_t beat_items;
          beat_items = '0;
          for (int k = 0; k < Heads; k++) begin
            beat_items += item_count_t'(event_valid[k] && event_cols[k][track_stream_q]);
          end
          left_q <= left_q + beat_items;
          if (pair_end) ends_left_q <= ends_left_q + item_count_t'(1);
        end
        if (track_i && !tracking_q) armed_q <= 1'b1;
        if ((armed_q || track_i) && !tracking_q && item_push) begin
          tracking_q <= 1'b1;
          armed_q <= 1'b0;
          item_index_q <= pushed_q;
          item_ends_q <= ends_pushed_q;
          item_pos_q <= push_pos_i[track_stream_q];
        end
        if (tracking_q && accepted) begin
          item_count_t index;
          index = left_q;
          for (int k = 0; k < Heads; k++) begin
            if (event_valid[k] && event_cols[k][track_stream_q]) begin
              if (item_index_q == index) tracking_q <= 1'b0;
              index += item_count_t'(1);
            end
          end
        end
      end
    end

    // Items leave in push order: the k-th item of the tracked stream in a beat is the next one
    // after those already gone, and the beat comes before its pair's end leaves
    always_comb begin
      if (rst_n_q && !clear_i) begin
        assert (item_count_t'(pushed_q - left_q) <= item_count_t'(Depth + Heads));
        if (tracking_q) begin
          assert (item_count_t'(item_index_q - left_q) < item_count_t'(Depth + Heads));
          assert (item_count_t'(item_ends_q - ends_left_q) <= item_count_t'(Depth));
        end
        if (tracking_q && out_valid) begin
          for (int k = 0; k < Heads; k++) begin
            logic [CoordWidth:0] column;
            item_count_t earlier;
            earlier = '0;
            for (int j = 0; j < k; j++) begin
              earlier += item_count_t'(event_valid[j] && event_cols[j][track_stream_q]);
            end
            if (event_valid[k] && event_cols[k][track_stream_q]
                && item_index_q == left_q + earlier) begin
              assert (event_pos[k] == item_pos);
              assert (ends_left_q == item_ends_q);
              column = expected_col(item_pos, out_tag.kernel_col, pad_q, stride2_q, out_width_q);
              assert (col_valid[k] == (column != '1));
              if (col_valid[k]) begin
                assert (col_event[k].col == column[CoordWidth-1:0]);
                assert (col_event[k].row == item_pos.row);
                assert (col_event[k].cols[track_stream_q]);
              end
            end
          end
        end
      end
    end

`ifdef ESN_COVER
    // Reachability: the tracked item leaves third in a beat that closes its pair
    always_comb begin
      cover (rst_n_q && !clear_i && tracking_q && accepted && pair_end && event_valid[2]
             && event_cols[2][track_stream_q] && item_index_q == left_q + item_count_t'(
             event_cols[0][track_stream_q]) + item_count_t'(event_cols[1][track_stream_q]));
    end
`endif

    // Induction helpers: the counters agree with the entries held in the tracked stream's FIFO
    // and the output register, and the tracked item sits in one of them at the place its index
    // and its pair count give
    item_count_t out_items;
    item_count_t out_ends;
    item_count_t fifo_items;
    item_count_t fifo_ends;

    always_comb begin
      out_items = '0;
      for (int k = 0; k < Heads; k++) begin
        out_items += item_count_t'(out_valid && event_valid[k] && event_cols[k][track_stream_q]);
      end
      out_ends = item_count_t'(out_valid && pair_end);
      fifo_items = '0;
      fifo_ends = '0;
      for (int n = 0; n < Depth; n++) begin
        if (CountWidth'(n) < count_q[track_stream_q]) begin
          if (fifo_q[track_stream_q][n].end_of_pair) fifo_ends += item_count_t'(1);
          else fifo_items += item_count_t'(1);
        end
      end
    end

    always_comb begin
      if (rst_n_q && !clear_i) begin
        assert (pushed_q == left_q + out_items + fifo_items);
        assert (ends_pushed_q == ends_left_q + out_ends + fifo_ends);
        if (tracking_q) begin
          item_count_t ahead;
          item_count_t ends_ahead;
          item_count_t seen_items;
          item_count_t seen_ends;
          ahead = item_index_q - left_q;
          ends_ahead = item_ends_q - ends_left_q;
          if (ahead < out_items) begin
            assert (ends_ahead == '0);
          end else begin
            assert (ahead - out_items < fifo_items);
            seen_items = '0;
            seen_ends = out_ends;
            for (int n = 0; n < Depth; n++) begin
              if (CountWidth'(n) < count_q[track_stream_q]
                  && !fifo_q[track_stream_q][n].end_of_pair
                  && seen_items == ahead - out_items) begin
                assert (fifo_q[track_stream_q][n].pos == item_pos_q);
                assert (seen_ends == ends_ahead);
              end
              if (fifo_q[track_stream_q][n].end_of_pair) seen_ends += item_count_t'(1);
              else seen_items += item_count_t'(1);
            end
          end
        end
      end
    end

    // im2col against the definition over every position
    logic free_valid;
    out_event_t free_event;
    logic [CoordWidth:0] free_column;

    esn_im2col u_im2col_free (
        .cfg_pad_i                  (pad_i),
        .cfg_stride2_i              (stride2_i),
        .cfg_out_width_i            (out_width_i),
        .launch_im2col_kernel_col_i (free_kernel_col_i),
        .launch_im2col_event_valid_i(1'b1),
        .launch_im2col_pos_i        (free_pos_i),
        .launch_im2col_cols_i       ('1),
        .im2col_filter_event_valid_o(free_valid),
        .im2col_filter_event_o      (free_event)
    );

    always_comb begin
      free_column = expected_col(free_pos_i, free_kernel_col_i, pad_i, stride2_i, out_width_i);
      assert (free_valid == (free_column != '1));
      if (free_valid) assert (free_event.col == free_column[CoordWidth-1:0]);
      assert (free_event.row == free_pos_i.row && free_event.cols == '1);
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
          assert (tag_count_q != '0);
          for (int s = 0; s < Streams; s++) begin
            assert (pop[s] != 2'd0 && head[s][pop[s]-2'd1].end_of_pair);
          end
        end
      end
    end

    // Progress: with a head in every stream, a tag and room at the output, something moves
    logic every_stream_shown;

    always_comb begin
      every_stream_shown = 1'b1;
      for (int s = 0; s < Streams; s++) if (!head_valid[s][0]) every_stream_shown = 1'b0;
      if (rst_n_q && !clear_i && every_stream_shown && tag_count_q != '0
          && (!out_valid || ready_i)) begin
        assert (pop != '0 || tag_pop);
      end
    end

    // Beats are ascending and held until taken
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
      if (rst_n_q && out_valid) begin
        assert (event_valid != '0 || pair_end);
        for (int k = 0; k + 1 < Heads; k++) begin
          if (event_valid[k+1]) assert (event_valid[k] && event_pos[k] < event_pos[k+1]);
        end
      end
      if (rst_n_q && !clear_i && held_q) begin
        assert (out_valid && event_valid == held_valid_q && pair_end == held_pair_end_q
                && out_tag == held_tag_q && event_cols == held_cols_q
                && event_pos == held_pos_q);
      end
    end
  end

endmodule
