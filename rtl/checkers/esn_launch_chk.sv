// Checks on the aligned launch
module esn_launch_chk
  import esn_pkg::*;
#(
    parameter int unsigned Streams = NumStreams
) (
    input logic                                           clk_i,
    input logic                                           rst_ni,
    input logic                                           core_all_clear_i,
    input stream_entry_t [   Streams-1:0][IssueWidth-1:0] fetch_launch_head_i,
    input logic          [   Streams-1:0][IssueWidth-1:0] fetch_launch_head_valid_i,
    input logic          [   Streams-1:0][           1:0] launch_fetch_pop_o,
    input logic                                           fetch_launch_tag_valid_i,
    input logic                                           launch_fetch_tag_pop_o,
    input logic                                           launch_im2col_valid_o,
    input logic                                           im2col_launch_ready_i,
    input logic          [IssueWidth-1:0]                 launch_im2col_event_valid_o,
    input stream_pos_t   [IssueWidth-1:0]                 launch_im2col_pos_o,
    input logic          [IssueWidth-1:0][   Streams-1:0] launch_im2col_cols_o,
    input logic                                           launch_im2col_pair_end_o,
    input pair_tag_t                                      launch_im2col_tag_o,
    input logic          [           1:0]                 launch_regs_events_o
);

  localparam int unsigned Heads = IssueWidth;

  logic accepted;
  assign accepted = launch_im2col_valid_o && im2col_launch_ready_i;

  // Streams and tag
  for (genvar s = 0; s < Streams; s++) begin : gen_stream
    logic [1:0] visible;
    logic       ascending;

    always_comb begin
      visible = '0;
      for (int i = 0; i < Heads; i++) visible += 2'(fetch_launch_head_valid_i[s][i]);
      ascending = 1'b1;
      for (int i = 0; i + 1 < Heads; i++) begin
        if (fetch_launch_head_valid_i[s][i+1] && !fetch_launch_head_i[s][i].end_of_pair &&
            !fetch_launch_head_i[s][i+1].end_of_pair &&
            fetch_launch_head_i[s][i].pos >= fetch_launch_head_i[s][i+1].pos) begin
          ascending = 1'b0;
        end
      end
    end

    pop_within_visible :
    assert property (@(posedge clk_i) disable iff (!rst_ni) launch_fetch_pop_o[s] <= visible)
    else $error("stream %0d pops %0d of %0d visible heads", s, launch_fetch_pop_o[s], visible);

    for (genvar i = 0; i + 1 < Heads; i++) begin : gen_prefix
      head_valid_prefix :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          fetch_launch_head_valid_i[s][i+1] |-> fetch_launch_head_valid_i[s][i])
      else $error("stream %0d shows head %0d without head %0d", s, i + 1, i);
    end

    heads_ascending :
    assert property (@(posedge clk_i) disable iff (!rst_ni) ascending)
    else $error("stream %0d heads are not ascending within the pair", s);

    // Heads after a pop
    // The launch proof models each decoder FIFO by its visible heads, so we check here that
    // the heads left after a pop move to the front unchanged and that a pair keeps ascending
    // across pops, not only within one window.
    logic          [Heads-1:0] kept_valid;
    stream_entry_t [Heads-1:0] kept_entry;
    logic          [Heads-1:0] kept_valid_q;
    stream_entry_t [Heads-1:0] kept_entry_q;
    logic                      pair_open_q;
    stream_pos_t               popped_pos_q;

    always_comb begin
      for (int i = 0; i < Heads; i++) begin
        kept_valid[i] = 1'b0;
        kept_entry[i] = fetch_launch_head_i[s][i];
        for (int p = 0; p < 4; p++) begin
          if (int'(launch_fetch_pop_o[s]) == p && i + p < Heads) begin
            kept_valid[i] = fetch_launch_head_valid_i[s][i+p];
            kept_entry[i] = fetch_launch_head_i[s][i+p];
          end
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (!rst_ni || core_all_clear_i) begin
        kept_valid_q <= '0;
        pair_open_q  <= 1'b0;
      end else begin
        kept_valid_q <= kept_valid;
        for (int p = 1; p <= Heads; p++) begin
          if (int'(launch_fetch_pop_o[s]) == p) begin
            pair_open_q  <= !fetch_launch_head_i[s][p-1].end_of_pair;
            popped_pos_q <= fetch_launch_head_i[s][p-1].pos;
          end
        end
      end
      kept_entry_q <= kept_entry;
    end

    for (genvar i = 0; i < Heads; i++) begin : gen_kept
      heads_kept_after_pop :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          kept_valid_q[i] |-> fetch_launch_head_valid_i[s][i]
          && fetch_launch_head_i[s][i] == kept_entry_q[i])
      else $error("stream %0d head %0d changed after a pop", s, i);
    end

    ascending_across_pops :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        pair_open_q && fetch_launch_head_valid_i[s][0] && !fetch_launch_head_i[s][0].end_of_pair
        |-> fetch_launch_head_i[s][0].pos > popped_pos_q)
    else
      $error(
          "stream %0d head %h does not follow the popped %h",
          s,
          fetch_launch_head_i[s][0].pos,
          popped_pos_q
      );
  end

  tag_pop_needs_tag :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      launch_fetch_tag_pop_o |-> fetch_launch_tag_valid_i)
  else $error("tag popped while none is valid");

  // Output handshake
  output_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni || core_all_clear_i)
      launch_im2col_valid_o && !im2col_launch_ready_i |=> launch_im2col_valid_o
      && $stable(
      launch_im2col_event_valid_o
  ) && $stable(
      launch_im2col_pos_o
  ) && $stable(
      launch_im2col_cols_o
  ) && $stable(
      launch_im2col_pair_end_o
  ) && $stable(
      launch_im2col_tag_o
  ))
  else $error("launch output changed while stalled");

  output_not_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      launch_im2col_valid_o |-> launch_im2col_event_valid_o != '0 || launch_im2col_pair_end_o)
  else $error("launch output valid with neither events nor pair end");

  event_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      launch_regs_events_o == (accepted ? 2'($countones(
      launch_im2col_event_valid_o
  )) : 2'd0))
  else $error("event count %0d does not match the transfer", launch_regs_events_o);

  // Order within a beat and across beats of a pair
  for (genvar k = 0; k + 1 < Heads; k++) begin : gen_order
    events_prefix :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        launch_im2col_valid_o && launch_im2col_event_valid_o[k+1] |->
        launch_im2col_event_valid_o[k] && launch_im2col_pos_o[k] < launch_im2col_pos_o[k+1])
    else $error("events %0d and %0d out of order", k, k + 1);
  end

  logic        last_valid_q;
  stream_pos_t last_pos_q;
  stream_pos_t beat_last_pos;

  always_comb begin
    beat_last_pos = launch_im2col_pos_o[0];
    for (int k = 1; k < Heads; k++) begin
      if (launch_im2col_event_valid_o[k]) beat_last_pos = launch_im2col_pos_o[k];
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      last_valid_q <= 1'b0;
      last_pos_q   <= '0;
    end else if (core_all_clear_i) begin
      last_valid_q <= 1'b0;
    end else if (accepted) begin
      last_valid_q <= !launch_im2col_pair_end_o && launch_im2col_event_valid_o[0];
      if (launch_im2col_event_valid_o[0]) last_pos_q <= beat_last_pos;
    end
  end

  ascending_across_beats :
  assert property (@(posedge clk_i) disable iff (!rst_ni || core_all_clear_i)
      launch_im2col_valid_o && launch_im2col_event_valid_o[0] && last_valid_q |->
      launch_im2col_pos_o[0] > last_pos_q)
  else $error("event %h does not follow %h", launch_im2col_pos_o[0], last_pos_q);

  // Popped heads against the beat they load
  // Every popped position must reach the next beat with exactly the streams
  // that held it, and an end of pair pops exactly when the beat ends the pair.
  logic                                   popped_q;
  stream_entry_t [Streams-1:0][Heads-1:0] popped_head_q;
  logic          [Streams-1:0][Heads-1:0] popped_take_q;
  logic                                   popped_tag_q;
  logic                                   beat_matches;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      popped_q <= 1'b0;
    end else begin
      popped_q <= !core_all_clear_i && (launch_fetch_pop_o != '0 || launch_fetch_tag_pop_o);
    end
  end

  always_ff @(posedge clk_i) begin
    popped_head_q <= fetch_launch_head_i;
    popped_tag_q  <= launch_fetch_tag_pop_o;
    for (int s = 0; s < Streams; s++) begin
      for (int i = 0; i < Heads; i++) popped_take_q[s][i] <= i < int'(launch_fetch_pop_o[s]);
    end
  end

  always_comb begin
    logic found;
    found = 1'b0;
    beat_matches = (launch_im2col_pair_end_o == popped_tag_q);
    for (int s = 0; s < Streams; s++) begin
      for (int i = 0; i < Heads; i++) begin
        if (popped_take_q[s][i]) begin
          if (popped_head_q[s][i].end_of_pair) begin
            if (!popped_tag_q) beat_matches = 1'b0;
          end else begin
            found = 1'b0;
            for (int k = 0; k < Heads; k++) begin
              if (launch_im2col_event_valid_o[k] && launch_im2col_cols_o[k][s] &&
                  launch_im2col_pos_o[k] == popped_head_q[s][i].pos) begin
                found = 1'b1;
              end
            end
            if (!found) beat_matches = 1'b0;
          end
        end
      end
      for (int k = 0; k < Heads; k++) begin
        if (launch_im2col_event_valid_o[k] && launch_im2col_cols_o[k][s]) begin
          found = 1'b0;
          for (int i = 0; i < Heads; i++) begin
            if (popped_take_q[s][i] && !popped_head_q[s][i].end_of_pair &&
                popped_head_q[s][i].pos == launch_im2col_pos_o[k]) begin
              found = 1'b1;
            end
          end
          if (!found) beat_matches = 1'b0;
        end
      end
    end
  end

  pops_reach_output :
  assert property (@(posedge clk_i) disable iff (!rst_ni || core_all_clear_i)
      popped_q |-> launch_im2col_valid_o && beat_matches)
  else $error("popped heads do not match the launched beat");

  output_from_pops :
  assert property (@(posedge clk_i) disable iff (!rst_ni || core_all_clear_i)
      launch_im2col_valid_o && !$past(
      launch_im2col_valid_o && !im2col_launch_ready_i
  ) |-> popped_q)
  else $error("launch beat without popped heads");

  // Bounded progress
  // Once every stream has shown a live head's position or passed it, at most Heads - 1 heads
  // of each stream lie below it, and every load with a valid tag that does not take it takes
  // Heads of them. We follow the front head of each stream and count those loads.
  localparam int unsigned LoadBound = (Heads - 1) * Streams / Heads + 1;

  logic progress_load;

  assign progress_load = (!launch_im2col_valid_o || im2col_launch_ready_i)
      && fetch_launch_tag_valid_i;

  for (genvar s = 0; s < Streams; s++) begin : gen_progress
    logic       front_live;
    logic       front_passed;
    logic       following_q;
    logic [3:0] loads_q;

    assign front_live = fetch_launch_head_valid_i[s][0] && !fetch_launch_head_i[s][0].end_of_pair;

    always_comb begin
      front_passed = 1'b1;
      for (int t = 0; t < Streams; t++) begin
        logic open;
        logic passed;
        open = 1'b1;
        passed = 1'b0;
        for (int i = 0; i < Heads; i++) begin
          if (fetch_launch_head_valid_i[t][i] && open) begin
            if (fetch_launch_head_i[t][i].end_of_pair
                || fetch_launch_head_i[t][i].pos >= fetch_launch_head_i[s][0].pos) begin
              passed = 1'b1;
            end
            if (fetch_launch_head_i[t][i].end_of_pair) open = 1'b0;
          end
        end
        front_passed &= passed;
      end
    end

    always_ff @(posedge clk_i) begin
      if (!rst_ni || core_all_clear_i) begin
        following_q <= 1'b0;
        loads_q <= '0;
      end else if (following_q || (front_live && front_passed)) begin
        following_q <= launch_fetch_pop_o[s] == '0;
        loads_q <= launch_fetch_pop_o[s] != '0 ? '0 : loads_q + 4'(progress_load);
      end
    end

    head_taken_within_loads :
    assert property (@(posedge clk_i) disable iff (!rst_ni || core_all_clear_i)
        (following_q || (front_live && front_passed)) && progress_load
        && launch_fetch_pop_o[s] == '0 |-> 32'(loads_q) + 1 < LoadBound)
    else $error("stream %0d front head not taken within %0d loads", s, LoadBound);
  end

endmodule
