// Checks on the SPU front end: ring reads, packet counts, streams and handshakes
module esn_fetch_chk
  import esn_pkg::*;
  import esn_fetch_pkg::*;
#(
    parameter int unsigned BeatSlots = 4,
    localparam int unsigned SlotCountWidth = $clog2(BeatSlots + 1)
) (
    input logic                                               clk_i,
    input logic                                               rst_ni,
    input logic                                               core_all_clear_i,
    input logic          [ SizeWidth-1:0]                     in_width,
    input logic                                               sbuf_fetch_item_valid_i,
    input logic                                               fetch_sbuf_item_take_o,
    input logic                                               fetch_sbuf_item_ack_o,
    input logic                                               fetch_sbuf_read_valid_o,
    input logic                                               sbuf_fetch_read_ready_i,
    input sbuf_addr_t                                         fetch_sbuf_read_addr_o,
    input logic          [NumStreams-1:0][    IssueWidth-1:0] fetch_launch_head_valid_o,
    input logic          [NumStreams-1:0][               1:0] launch_fetch_pop_i,
    input logic                                               fetch_launch_tag_valid_o,
    input logic                                               launch_fetch_tag_pop_i,
    input logic                                               fetch_accum_weights_valid_o,
    input logic                                               accum_fetch_weights_ready_i,
    input pair_weights_t                                      fetch_accum_weights_o,
    input logic                                               header_return,
    input header_op_t                                         header_op,
    input beat_t                                              sbuf_fetch_read_data_i,
    // Inside the fetch unit
    input logic                                               owed_read_i,
    input col_vec_t                                           desc_valid_i,
    input col_vec_t                                           desc_private_i,
    input row_record_t                                        record_i,
    input col_vec_t                                           private_pending_i,
    input logic          [NumStreams-1:0][SlotCountWidth-1:0] beat_credit_i,
    input logic                                               escape_pop_i,
    input col_vec_t                                           request_mask_i,
    input read_kind_e                                         request_kind_i,
    // Queue occupancies, for the high-water marks printed at the end of the run
    input logic          [NumStreams-1:0][               5:0] desc_counts_i,
    input logic          [NumStreams-1:0][               5:0] private_counts_i,
    input logic          [NumStreams-1:0][               2:0] beat_counts_i,
    input logic          [NumStreams-1:0][               5:0] stream_counts_i,
    input logic          [           2:0]                     tag_count_i,
    input logic          [           1:0]                     weight_count_i,
    input logic          [           1:0]                     job_count_i,
    input logic          [           2:0]                     op_count_i,
    input logic          [           2:0]                     record_count_i
);

  // Ring read port
  read_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni || core_all_clear_i)
      fetch_sbuf_read_valid_o && !sbuf_fetch_read_ready_i |=> fetch_sbuf_read_valid_o &&
      $stable(
      fetch_sbuf_read_addr_o
  ));

  read_in_ring :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !fetch_sbuf_read_valid_o || fetch_sbuf_read_addr_o < sbuf_addr_t'(SbufBeats));

  // Items: at most two taken and not yet acknowledged, acknowledged in order
  logic [1:0] held_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= '0;
    end else if (core_all_clear_i) begin
      held_q <= '0;
    end else begin
      held_q <= held_q + 2'(fetch_sbuf_item_take_o) - 2'(fetch_sbuf_item_ack_o);
    end
  end

  take_with_item :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !fetch_sbuf_item_take_o || sbuf_fetch_item_valid_i);

  take_is_pulse :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fetch_sbuf_item_take_o |=> !fetch_sbuf_item_take_o);

  ack_of_taken :
  assert property (@(posedge clk_i) disable iff (!rst_ni || core_all_clear_i)
      !fetch_sbuf_item_ack_o || held_q != '0);

  // A row goes by broadcast to every decoder with room for all of its beats and no private row
  // of its own still to read, and as private to the others
  for (genvar col = 0; col < NumStreams; col++) begin : g_dispatch
    broadcast_when_room :
    assert property (@(posedge clk_i) disable iff (!rst_ni || core_all_clear_i)
        desc_valid_i[col] && !record_i.end_of_pair |->
        desc_private_i[col] == (private_pending_i[col] ||
        record_i.beats[col] > 4'(BeatSlots) ||
        SlotCountWidth'(record_i.beats[col]) > beat_credit_i[col]))
    else
      $error(
          "stream %0d: row of %0d beats private %0d with credit %0d, private pending %0d",
          col,
          record_i.beats[col],
          desc_private_i[col],
          beat_credit_i[col],
          private_pending_i[col]
      );
  end

  // Coverage of the less common paths, for the unit testbench
  int unsigned owed_private_reads;
  int unsigned private_rows;
  int unsigned escapes;
  int unsigned shared_beats;
  int unsigned table_reads;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owed_private_reads <= 0;
      private_rows <= 0;
      escapes <= 0;
      shared_beats <= 0;
      table_reads <= 0;
    end else if (!core_all_clear_i) begin
      if (owed_read_i) owed_private_reads <= owed_private_reads + 1;
      private_rows <= private_rows + $countones(desc_valid_i & desc_private_i);
      if (escape_pop_i) escapes <= escapes + 1;
      if (fetch_sbuf_read_valid_o && sbuf_fetch_read_ready_i) begin
        if ($countones(request_mask_i) > 1) shared_beats <= shared_beats + 1;
        if (request_kind_i == ReadTable) table_reads <= table_reads + 1;
      end
    end
  end

  // High-water marks of the queues, over every decoder of the unit
  typedef struct {
    int unsigned descriptors;
    int unsigned privates;
    int unsigned beats;
    int unsigned stream;
    int unsigned tags;
    int unsigned weights;
    int unsigned jobs;
    int unsigned ops;
    int unsigned records;
  } marks_t;

  marks_t marks_q;

  function automatic int unsigned larger(int unsigned a, int unsigned b);
    return a > b ? a : b;
  endfunction

  initial marks_q = '{default: 0};

  always @(posedge clk_i) begin
    if (rst_ni) begin
      marks_t marks;
      marks = marks_q;
      for (int col = 0; col < NumStreams; col++) begin
        marks.descriptors = larger(marks.descriptors, int'(desc_counts_i[col]));
        marks.privates = larger(marks.privates, int'(private_counts_i[col]));
        marks.beats = larger(marks.beats, int'(beat_counts_i[col]));
        marks.stream = larger(marks.stream, int'(stream_counts_i[col]));
      end
      marks.tags = larger(marks.tags, int'(tag_count_i));
      marks.weights = larger(marks.weights, int'(weight_count_i));
      marks.jobs = larger(marks.jobs, int'(job_count_i));
      marks.ops = larger(marks.ops, int'(op_count_i));
      marks.records = larger(marks.records, int'(record_count_i));
      marks_q <= marks;
    end
  end

  final begin
    $display(
        "queue marks %m: descriptors %0d private %0d beats %0d stream %0d tags %0d weights %0d jobs %0d row ops %0d records %0d",
        marks_q.descriptors, marks_q.privates, marks_q.beats, marks_q.stream, marks_q.tags,
        marks_q.weights, marks_q.jobs, marks_q.ops, marks_q.records);
  end

  items_held_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni || core_all_clear_i) held_q <= 2'd2);

  // A row that passed the loader checks has counts of at most W_in
  logic [15:0][7:0] counts;
  col_vec_t count_high;

  assign counts = sbuf_fetch_read_data_i;

  always_comb begin
    for (int col = 0; col < NumStreams; col++) begin
      count_high[col] = header_op.present[col] &&
          counts[4*(col>>1)+int'(header_op.channel[col][1:0])] > in_width;
    end
  end

  // Sampled through a flop, because the counts come straight from the read data input
  logic count_bad_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_bad_q <= 1'b0;
    end else begin
      count_bad_q <= header_return && !core_all_clear_i && count_high != '0;
    end
  end

  count_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !count_bad_q)
  else $error("a packet count of a present column is above W_in %0d", in_width);

  // Streams and tags
  for (genvar stream = 0; stream < NumStreams; stream++) begin : g_stream
    heads_are_prefix :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        (fetch_launch_head_valid_o[stream] & (fetch_launch_head_valid_o[stream] + 1'b1)) == '0);

    pop_of_visible :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        launch_fetch_pop_i[stream] == '0 ||
        fetch_launch_head_valid_o[stream][launch_fetch_pop_i[stream]-1'b1]);
  end

  tag_pop_when_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !launch_fetch_tag_pop_i || fetch_launch_tag_valid_o);

  // Weights are held until taken
  weights_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni || core_all_clear_i)
      fetch_accum_weights_valid_o && !accum_fetch_weights_ready_i |=>
      fetch_accum_weights_valid_o && $stable(
      fetch_accum_weights_o
  ));

endmodule
