// Checks on a gap decoder: queue, beat FIFO and stream FIFO bounds, row beat accounting
module esn_gap_decoder_chk
  import esn_pkg::*;
#(
    parameter int unsigned QueueDepth = 34,
    parameter int unsigned BeatSlots = 4,
    parameter int unsigned OutDepth = 16,
    localparam int unsigned QueueCountWidth = $clog2(QueueDepth + 1),
    localparam int unsigned SlotCountWidth = $clog2(BeatSlots + 1),
    localparam int unsigned OutCountWidth = $clog2(OutDepth + 1)
) (
    input logic                       clk_i,
    input logic                       rst_ni,
    input logic                       settings_load_i,
    input logic [ CodeWidthWidth-1:0] code_width_i,
    input logic [      SizeWidth-1:0] in_width_i,
    input logic [      SizeWidth-1:0] out_width_i,
    input logic [       PadWidth-1:0] pad_i,
    input logic                       stride2_i,
    input logic                       desc_valid_i,
    input logic                       desc_ready_o,
    input logic                       read_valid_o,
    input logic                       read_grant_i,
    input logic                       beat_valid_i,
    input logic [QueueCountWidth-1:0] desc_count,
    input logic [QueueCountWidth-1:0] started_q,
    input logic [ SlotCountWidth-1:0] slot_count_q,
    input logic [ SlotCountWidth-1:0] beats_used_q,
    input logic [  OutCountWidth-1:0] out_count_q,
    input logic [  OutCountWidth-1:0] reserved_q,
    input logic [     IssueWidth-1:0] head_valid_o,
    input logic [                1:0] pop_i,
    input logic [                1:0] beat_pops,
    input logic                       row_done,
    input logic [                3:0] cur_beats_q
);

  // Layer settings are loaded on the strobe, which must come before the layer's first row
  typedef struct packed {
    logic [CodeWidthWidth-1:0] code_width;
    logic [SizeWidth-1:0]      in_width;
    logic [SizeWidth-1:0]      out_width;
    logic [PadWidth-1:0]       pad;
    logic                      stride2;
  } settings_t;

  settings_t settings;
  settings_t loaded_settings_q;
  logic loaded_q;

  assign settings = '{code_width_i, in_width_i, out_width_i, pad_i, stride2_i};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      loaded_q <= 1'b0;
    end else if (settings_load_i) begin
      loaded_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (settings_load_i) begin
      loaded_settings_q <= settings;
    end
  end

  settings_loaded_before_use :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      desc_valid_i |-> loaded_q && loaded_settings_q == settings)
  else $error("a row reaches the decoder before its layer settings were loaded");

  push_with_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !desc_valid_i || desc_ready_o);

  grant_when_asked :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !read_grant_i || read_valid_o);

  queue_bounds :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      desc_count <= QueueCountWidth'(QueueDepth) && started_q <= desc_count);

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

  // The head valids have flops of their own and must follow the entry count
  for (genvar head = 0; head < IssueWidth; head++) begin : g_head
    head_valid_follows_count :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        head_valid_o[head] == (out_count_q > OutCountWidth'(head)))
    else $error("head %0d valid %0d with %0d entries", head, head_valid_o[head], out_count_q);
  end

endmodule
