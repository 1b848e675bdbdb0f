// Aligned launch of one SPU.
// We merge the eight decoder streams of a pair online and issue, each cycle,
// the three smallest distinct positions that every stream has already shown
// or passed, each with the vector of streams that hold it. Every head is
// compared with every other head in parallel, and a head's rank is the
// number of distinct positions below it, so the pop counts that close the
// loop back to the decoder FIFOs never wait for a minimum tree.
module esn_launch
  import esn_pkg::*;
#(
    parameter int unsigned Streams = NumStreams
) (
    input  logic                                           clk_i,
    input  logic                                           rst_ni,
    input  logic                                           core_all_clear_i,
    input  stream_entry_t [   Streams-1:0][IssueWidth-1:0] fetch_launch_head_i,
    input  logic          [   Streams-1:0][IssueWidth-1:0] fetch_launch_head_valid_i,
    output logic          [   Streams-1:0][           1:0] launch_fetch_pop_o,
    input  logic                                           fetch_launch_tag_valid_i,
    input  pair_tag_t                                      fetch_launch_tag_i,
    output logic                                           launch_fetch_tag_pop_o,
    // Up to three events per cycle, ascending; pair_end closes the pair
    output logic                                           launch_im2col_valid_o,
    input  logic                                           im2col_launch_ready_i,
    output logic          [IssueWidth-1:0]                 launch_im2col_event_valid_o,
    output stream_pos_t   [IssueWidth-1:0]                 launch_im2col_pos_o,
    output logic          [IssueWidth-1:0][   Streams-1:0] launch_im2col_cols_o,
    output logic                                           launch_im2col_pair_end_o,
    output pair_tag_t                                      launch_im2col_tag_o,
    output logic          [           1:0]                 launch_regs_events_o
);

  localparam int unsigned Heads = IssueWidth;
  localparam int unsigned PosWidth = $bits(stream_pos_t);
  localparam int unsigned PopWidth = 2;

  // Counts are thermometer codes saturating at Heads (bit k: at least k + 1)
  typedef logic [Heads-1:0] count_t;
  typedef logic [PosWidth-1:0] pos_t;

  function automatic count_t count_add(count_t a, count_t b);
    count_t sum;
    for (int k = 0; k < Heads; k++) begin
      sum[k] = a[k] | b[k];
      for (int m = 0; m < k; m++) sum[k] |= a[m] & b[k-1-m];
    end
    return sum;
  endfunction

  function automatic logic rank_is(count_t rank, int unsigned k);
    logic [Heads:0] at_least;
    at_least = {rank, 1'b1};
    return at_least[k] && !at_least[k+1];
  endfunction

  // Balanced tree so that the rank is a few levels of and-or logic
  function automatic count_t count_tree(count_t [Streams-1:0] counts);
    count_t [2*Streams-1:0] node;
    node = '0;
    for (int s = 0; s < Streams; s++) node[Streams+s] = counts[s];
    for (int n = Streams - 1; n >= 1; n--) node[n] = count_add(node[2*n], node[2*n+1]);
    return node[1];
  endfunction

  // Head decode
  pos_t [Streams-1:0][Heads-1:0] head_pos;
  logic [Streams-1:0][Heads-1:0] head_live;
  logic [Streams-1:0][Heads-1:0] head_last;
  logic [Streams-1:0][Heads-1:0] head_first_end;
  logic [Streams-1:0]            stream_closed;

  always_comb begin
    for (int s = 0; s < Streams; s++) begin
      logic open;
      open = 1'b1;
      for (int i = 0; i < Heads; i++) begin
        head_pos[s][i] = fetch_launch_head_i[s][i].pos;
        head_live[s][i] = open && fetch_launch_head_valid_i[s][i]
            && !fetch_launch_head_i[s][i].end_of_pair;
        head_first_end[s][i] = open && fetch_launch_head_valid_i[s][i]
            && fetch_launch_head_i[s][i].end_of_pair;
        open = head_live[s][i];
      end
      for (int i = 0; i < Heads; i++) begin
        head_last[s][i] = head_live[s][i] && ((i == Heads - 1) ? 1'b1 : !head_live[s][i+1]);
      end
      stream_closed[s] = |head_first_end[s];
    end
  end

  // Head against head
  // below[s][i][t][j] says head (s,i) sorts strictly below head (t,j). Heads
  // of one stream are strictly ascending, so those entries are constants and
  // each pair of streams needs one comparator pair per pair of heads.
  logic [Streams-1:0][Heads-1:0][Streams-1:0][Heads-1:0] below;
  logic [Streams-1:0][Heads-1:0][Streams-1:0][Heads-1:0] equal;

  for (genvar s = 0; s < Streams; s++) begin : gen_compare_s
    for (genvar i = 0; i < Heads; i++) begin : gen_compare_i
      for (genvar t = 0; t < Streams; t++) begin : gen_compare_t
        for (genvar j = 0; j < Heads; j++) begin : gen_compare_j
          if (s == t) begin : gen_same_stream
            assign below[s][i][t][j] = (i < j);
            assign equal[s][i][t][j] = (i == j);
          end else if (s < t) begin : gen_lower_stream
            assign below[s][i][t][j] = head_pos[s][i] < head_pos[t][j];
            assign equal[s][i][t][j] = head_pos[s][i] == head_pos[t][j];
          end else begin : gen_upper_stream
            assign below[s][i][t][j] = !below[t][j][s][i] && !equal[t][j][s][i];
            assign equal[s][i][t][j] = equal[t][j][s][i];
          end
        end
      end
    end
  end

  // Leaders and ranks
  // A leader is the copy of a position in the lowest stream that holds it,
  // so counting leaders below a head counts distinct positions.
  logic   [Streams-1:0][Heads-1:0] head_leader;
  count_t [Streams-1:0][Heads-1:0] head_rank;
  logic   [Streams-1:0][Heads-1:0] head_covered;

  always_comb begin
    for (int s = 0; s < Streams; s++) begin
      for (int i = 0; i < Heads; i++) begin
        head_leader[s][i] = head_live[s][i];
        for (int t = 0; t < s; t++) begin
          for (int j = 0; j < Heads; j++) begin
            if (head_live[t][j] && equal[t][j][s][i]) head_leader[s][i] = 1'b0;
          end
        end
      end
    end
  end

  for (genvar t = 0; t < Streams; t++) begin : gen_rank_t
    for (genvar j = 0; j < Heads; j++) begin : gen_rank_j
      count_t [Streams-1:0] stream_count;
      logic   [Streams-1:0] stream_shown;

      always_comb begin
        for (int s = 0; s < Streams; s++) begin
          stream_count[s] = '0;
          stream_shown[s] = stream_closed[s];
          for (int i = 0; i < Heads; i++) begin
            stream_count[s] =
                count_add(stream_count[s], count_t'(head_leader[s][i] && below[s][i][t][j]));
            if (head_last[s][i] && !below[s][i][t][j]) stream_shown[s] = 1'b1;
          end
        end
      end

      // Every stream must have shown all of its copies of this position
      assign head_rank[t][j] = count_tree(stream_count);
      assign head_covered[t][j] = &stream_shown;
    end
  end

  // Selection
  logic [Streams-1:0][Heads-1:0] head_emit;
  logic [Streams-1:0]            stream_done;
  logic                          pair_end;
  logic                          out_load;

  always_comb begin
    for (int s = 0; s < Streams; s++) begin
      stream_done[s] = stream_closed[s];
      for (int i = 0; i < Heads; i++) begin
        head_emit[s][i] = fetch_launch_tag_valid_i && head_live[s][i] && head_covered[s][i]
            && !head_rank[s][i][Heads-1];
        if (head_live[s][i] && !head_emit[s][i]) stream_done[s] = 1'b0;
      end
    end
    pair_end = fetch_launch_tag_valid_i && (&stream_done);
  end

  // Pops
  // Emitted heads form a prefix of each stream. At a pair end every live head is emitted and the
  // end marker goes too, so that count comes from the heads alone and the late pair end only
  // selects between the two counts.
  logic [Streams-1:0][PopWidth-1:0] emit_pop;
  logic [Streams-1:0][PopWidth-1:0] end_pop;

  assign out_load = !launch_im2col_valid_o || im2col_launch_ready_i;

  always_comb begin
    for (int s = 0; s < Streams; s++) begin
      emit_pop[s] = '0;
      end_pop[s]  = '0;
      for (int i = 0; i < Heads; i++) begin
        if (head_emit[s][i]) emit_pop[s] = PopWidth'(i + 1);
        if (head_live[s][i] || head_first_end[s][i]) end_pop[s] = PopWidth'(i + 1);
      end
      launch_fetch_pop_o[s] = !out_load ? '0 : pair_end ? end_pop[s] : emit_pop[s];
    end
  end

  assign launch_fetch_tag_pop_o = out_load && pair_end;

  // Event build
  logic [Heads-1:0]              event_valid_d;
  pos_t [Heads-1:0]              event_pos_d;
  logic [Heads-1:0][Streams-1:0] event_cols_d;
  logic                          out_valid_d;

  always_comb begin
    for (int k = 0; k < Heads; k++) begin
      event_pos_d[k] = '0;
      for (int s = 0; s < Streams; s++) begin
        event_cols_d[k][s] = 1'b0;
        for (int i = 0; i < Heads; i++) begin
          if (head_emit[s][i] && rank_is(head_rank[s][i], k)) begin
            event_cols_d[k][s] = 1'b1;
            if (head_leader[s][i]) event_pos_d[k] |= head_pos[s][i];
          end
        end
      end
      event_valid_d[k] = |event_cols_d[k];
    end
    out_valid_d = event_valid_d[0] || pair_end;
  end

  // Output register
  logic out_valid_q;
  logic out_enable;

  assign out_enable = out_load && out_valid_d;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
      launch_im2col_event_valid_o <= '0;
      launch_im2col_pair_end_o <= 1'b0;
    end else if (core_all_clear_i) begin
      out_valid_q <= 1'b0;
      launch_im2col_event_valid_o <= '0;
      launch_im2col_pair_end_o <= 1'b0;
    end else if (out_load) begin
      out_valid_q <= out_valid_d;
      launch_im2col_event_valid_o <= event_valid_d;
      launch_im2col_pair_end_o <= pair_end;
    end
  end

  always_ff @(posedge clk_i) begin
    if (out_enable) begin
      launch_im2col_pos_o  <= event_pos_d;
      launch_im2col_cols_o <= event_cols_d;
      launch_im2col_tag_o  <= fetch_launch_tag_i;
    end
  end

  assign launch_im2col_valid_o = out_valid_q;

  // Event count
  always_comb begin
    launch_regs_events_o = '0;
    if (out_valid_q && im2col_launch_ready_i) begin
      for (int k = 0; k < Heads; k++) begin
        launch_regs_events_o += 2'(launch_im2col_event_valid_o[k]);
      end
    end
  end

endmodule
