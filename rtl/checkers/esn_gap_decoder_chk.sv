// Checks on a gap decoder: queue, beat FIFO and stream FIFO bounds, row beat accounting
module esn_gap_decoder_chk #(
    parameter int unsigned QueueDepth = 34,
    parameter int unsigned BeatSlots = 4,
    parameter int unsigned OutDepth = 16,
    localparam int unsigned QueueCountWidth = $clog2(QueueDepth + 1),
    localparam int unsigned SlotCountWidth = $clog2(BeatSlots + 1),
    localparam int unsigned OutCountWidth = $clog2(OutDepth + 1)
) (
    input logic                       clk_i,
    input logic                       rst_ni,
    input logic                       desc_valid_i,
    input logic                       desc_ready_o,
    input logic                       read_valid_o,
    input logic                       read_grant_i,
    input logic                       beat_valid_i,
    input logic [QueueCountWidth-1:0] queue_count_q,
    input logic [QueueCountWidth-1:0] pending_count_q,
    input logic [ SlotCountWidth-1:0] slot_count_q,
    input logic [ SlotCountWidth-1:0] beats_used_q,
    input logic [  OutCountWidth-1:0] out_count_q,
    input logic [  OutCountWidth-1:0] reserved_q,
    input logic [                1:0] pop_i,
    input logic [                1:0] beat_pops,
    input logic                       row_done,
    input logic [                3:0] cur_beats_q
);

  push_with_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !desc_valid_i || desc_ready_o);

  grant_when_asked :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !read_grant_i || read_valid_o);

  queue_bounds :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      queue_count_q <= QueueCountWidth'(QueueDepth) && pending_count_q <= queue_count_q);

  // Every beat that arrives was reserved, so the FIFO has room for it
  beat_credit_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      beats_used_q <= SlotCountWidth'(BeatSlots) && slot_count_q <= beats_used_q);

  beat_arrival_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !beat_valid_i || slot_count_q < SlotCountWidth'(BeatSlots) || beat_pops != '0);

  beat_pops_present :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      SlotCountWidth'(beat_pops) <= slot_count_q);

  // A row frees exactly the beats it was given
  row_beats_used_up :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !row_done || cur_beats_q == 4'(beat_pops))
  else $error("row ends with %0d beats left and %0d popped", cur_beats_q, beat_pops);

  stream_bounds :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      32'(out_count_q) + 32'(reserved_q) <= OutDepth && OutCountWidth'(pop_i) <= out_count_q);

endmodule
