// Formal harness: the launch fed by four decoder FIFOs with free contents
module esn_launch_formal
  import esn_pkg::*;
#(
    parameter int unsigned Streams = 4,
    parameter int unsigned Depth = 4,
    parameter int unsigned PosBits = 3,
    parameter bit FreeHeads = 1'b0
) (
    input logic                                               clk_i,
    input logic      [Streams-1:0]                            push_valid_i,
    input logic      [Streams-1:0]                            push_end_i,
    input logic      [Streams-1:0][   PosBits-1:0]            push_pos_i,
    input logic      [Streams-1:0][IssueWidth-1:0][PosBits:0] free_head_i,
    input logic      [Streams-1:0][IssueWidth-1:0]            free_head_valid_i,
    input logic                                               free_tag_valid_i,
    input logic                                               tag_push_i,
    input pair_tag_t                                          tag_entry_i,
    input logic                                               ready_i,
    input logic                                               clear_i
);

  localparam int unsigned Heads = IssueWidth;
  localparam int unsigned CountWidth = $clog2(Depth + 1);
  localparam int unsigned TagDepth = 3;

  // Positions are drawn from a small range, enough for every order and
  // coincidence of four streams of three heads, and the solver stays fast.
  stream_entry_t [Streams-1:0] push_entry_i;
  always_comb begin
    for (int s = 0; s < Streams; s++) begin
      push_entry_i[s].end_of_pair = push_end_i[s];
      push_entry_i[s].pos = stream_pos_t'(push_pos_i[s]);
    end
  end

  // Reset for the first cycle only
  logic rst_n_q = 1'b0;
  always_ff @(posedge clk_i) rst_n_q <= 1'b1;

  // Decoder FIFOs and tag FIFO
  pair_tag_t [TagDepth-1:0] tag_q;
  logic [1:0] tag_count_q;
  logic tag_pop;
  stream_entry_t [Streams-1:0][Depth-1:0] fifo_q;
  logic [Streams-1:0][CountWidth-1:0] count_q;
  logic [Streams-1:0] last_live_q;
  stream_pos_t [Streams-1:0] last_pos_q;
  stream_entry_t [Streams-1:0][Heads-1:0] head;
  logic [Streams-1:0][Heads-1:0] head_valid;
  logic [Streams-1:0][1:0] pop;

  // With free heads every cycle shows unrelated heads, which is enough for
  // the one-step properties and lets k-induction close.
  logic tag_valid;

  always_comb begin
    for (int s = 0; s < Streams; s++) begin
      for (int i = 0; i < Heads; i++) begin
        if (FreeHeads) begin
          head[s][i].end_of_pair = free_head_i[s][i][PosBits];
          head[s][i].pos = stream_pos_t'(free_head_i[s][i][PosBits-1:0]);
          head_valid[s][i] = free_head_valid_i[s][i];
        end else begin
          head[s][i] = fifo_q[s][i];
          head_valid[s][i] = count_q[s] > CountWidth'(i);
        end
      end
    end
    tag_valid = FreeHeads ? free_tag_valid_i : (tag_count_q != '0);
  end

  always_comb begin
    if (FreeHeads) begin
      for (int s = 0; s < Streams; s++) begin
        for (int i = 0; i + 1 < Heads; i++) begin
          if (head_valid[s][i+1]) assume (head_valid[s][i]);
          if (!head[s][i].end_of_pair && !head[s][i+1].end_of_pair) begin
            assume (head[s][i].pos < head[s][i+1].pos);
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_n_q) begin
      fifo_q <= '0;
      count_q <= '0;
      last_live_q <= '0;
    end else if (clear_i) begin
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
          fifo_q[s][kept] <= push_entry_i[s];
          last_live_q[s]  <= !push_entry_i[s].end_of_pair;
          last_pos_q[s]   <= push_entry_i[s].pos;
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
        if (last_live_q[s] && !push_entry_i[s].end_of_pair) begin
          assume (push_entry_i[s].pos > last_pos_q[s]);
        end
      end
    end
  end

  // Tag FIFO

  always_ff @(posedge clk_i) begin
    if (!rst_n_q) begin
      tag_q <= '0;
      tag_count_q <= '0;
    end else if (clear_i) begin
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
      .fetch_launch_tag_valid_i   (tag_valid),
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

  // Pops stay within the visible heads
  always_comb begin
    if (rst_n_q) begin
      for (int s = 0; s < Streams; s++) begin
        assert (pop[s] <= 2'(Heads));
        if (pop[s] != 2'd0) assert (head_valid[s][pop[s]-2'd1]);
      end
      if (tag_pop) assert (tag_valid);
    end
  end

  // Progress: with a head in every stream, a tag and room at the output, something moves
  logic every_stream_shown;
  always_comb begin
    every_stream_shown = 1'b1;
    for (int s = 0; s < Streams; s++) if (!head_valid[s][0]) every_stream_shown = 1'b0;
    if (rst_n_q && !clear_i && every_stream_shown && tag_valid && (!out_valid || ready_i)) begin
      assert (pop != '0 || tag_pop);
    end
  end

  // Output order within a beat
  always_comb begin
    if (rst_n_q && out_valid) begin
      assert (event_valid != '0 || pair_end);
      for (int k = 0; k + 1 < Heads; k++) begin
        if (event_valid[k+1]) assert (event_valid[k] && event_pos[k] < event_pos[k+1]);
      end
    end
  end

  // Held output, order across beats, popped heads against the next beat
  logic held_q;
  logic [Heads-1:0] held_valid_q;
  stream_pos_t [Heads-1:0] held_pos_q;
  logic [Heads-1:0][Streams-1:0] held_cols_q;
  logic held_pair_end_q;
  pair_tag_t held_tag_q;
  logic order_valid_q;
  stream_pos_t order_pos_q;
  logic popped_q;
  stream_entry_t [Streams-1:0][Heads-1:0] popped_head_q;
  logic [Streams-1:0][1:0] popped_count_q;
  logic popped_tag_q;
  pair_tag_t popped_tag_value_q;
  stream_pos_t beat_last;

  always_comb begin
    beat_last = event_pos[0];
    for (int k = 1; k < Heads; k++) if (event_valid[k]) beat_last = event_pos[k];
  end

  always_ff @(posedge clk_i) begin
    if (!rst_n_q || clear_i) begin
      held_q <= 1'b0;
      order_valid_q <= 1'b0;
      popped_q <= 1'b0;
    end else begin
      held_q   <= out_valid && !ready_i;
      popped_q <= pop != '0 || tag_pop;
      if (out_valid && ready_i) begin
        order_valid_q <= !pair_end && event_valid[0];
        if (event_valid[0]) order_pos_q <= beat_last;
      end
    end
    held_valid_q <= event_valid;
    held_pos_q <= event_pos;
    held_cols_q <= event_cols;
    held_pair_end_q <= pair_end;
    held_tag_q <= out_tag;
    popped_head_q <= head;
    popped_count_q <= pop;
    popped_tag_q <= tag_pop;
    popped_tag_value_q <= tag_q[0];
  end

  always_comb begin
    if (rst_n_q && !clear_i && held_q) begin
      assert (out_valid && event_valid == held_valid_q && pair_end == held_pair_end_q &&
              out_tag == held_tag_q && event_cols == held_cols_q && event_pos == held_pos_q);
    end
    if (!FreeHeads && rst_n_q && !clear_i && out_valid && order_valid_q && event_valid[0]) begin
      assert (event_pos[0] > order_pos_q);
    end
    if (rst_n_q && !clear_i && out_valid && !held_q) assert (popped_q);
    if (rst_n_q && !clear_i && popped_q) begin
      assert (out_valid && pair_end == popped_tag_q);
      if (pair_end) assert (out_tag == popped_tag_value_q);
      for (int s = 0; s < Streams; s++) begin
        for (int i = 0; i < Heads; i++) begin
          if (i < int'(popped_count_q[s])) begin
            if (popped_head_q[s][i].end_of_pair) begin
              assert (popped_tag_q);
            end else begin
              assert ((event_valid[0] && event_cols[0][s] && event_pos[0] == popped_head_q[s][i].pos)
                  || (event_valid[1] && event_cols[1][s] && event_pos[1] == popped_head_q[s][i].pos)
                  || (event_valid[2] && event_cols[2][s] && event_pos[2] == popped_head_q[s][i].pos));
            end
          end
        end
        for (int k = 0; k < Heads; k++) begin
          if (event_valid[k] && event_cols[k][s]) begin
            assert ((popped_count_q[s] > 2'd0 && !popped_head_q[s][0].end_of_pair &&
                     popped_head_q[s][0].pos == event_pos[k]) ||
                    (popped_count_q[s] > 2'd1 && !popped_head_q[s][1].end_of_pair &&
                     popped_head_q[s][1].pos == event_pos[k]) ||
                    (popped_count_q[s] > 2'd2 && !popped_head_q[s][2].end_of_pair &&
                     popped_head_q[s][2].pos == event_pos[k]));
          end
        end
      end
    end
  end

  // Every stream that ends the pair pops its end of pair in the same beat
  always_comb begin
    if (rst_n_q && tag_pop) begin
      for (int s = 0; s < Streams; s++) begin
        assert (pop[s] != 2'd0 && head[s][pop[s]-2'd1].end_of_pair);
      end
    end
  end

endmodule
