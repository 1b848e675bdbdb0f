// Checks on the SPU event path between the launch and the accumulator
module esn_spu_chk
  import esn_pkg::*;
(
    input logic                                     clk_i,
    input logic                                     rst_ni,
    input logic                                     core_all_clear_i,
    // Launch to im2col
    input logic                                     launch_im2col_valid,
    input logic                                     im2col_launch_ready,
    input logic                                     launch_im2col_pair_end,
    input logic [                   IssueWidth-1:0] launch_im2col_event_valid,
    input logic [                   IssueWidth-1:0] im2col_event_valid_s1,
    input logic                                     launch_fetch_tag_pop,
    // Skid stage to the mask filter
    input logic                                     bundle_push,
    input logic                                     bundle_valid_q,
    input logic                                     spare_valid_q,
    input logic [                   IssueWidth-1:0] bundle_event_valid,
    input logic                                     bundle_pair_end,
    input logic [                   IssueWidth-1:0] spare_event_valid,
    input logic                                     spare_pair_end,
    input logic                                     filter_im2col_ready,
    input logic [$bits(out_event_t)*IssueWidth-1:0] bundle_events,
    input logic [            $bits(pair_tag_t)-1:0] bundle_tag,
    input logic [$bits(out_event_t)*IssueWidth-1:0] im2col_events_s1,
    input logic [            $bits(pair_tag_t)-1:0] launch_im2col_tag,
    // Mask filter to accumulator
    input logic                                     filter_accum_valid,
    input logic                                     accum_filter_ready,
    input logic                                     filter_accum_pair_end
);

  // Enough for every pair that fits between the launch and the accumulator
  localparam int unsigned CountWidth = 16;
  localparam int unsigned MaxPairsInFlight = 64;

  logic filter_accept;
  assign filter_accept = bundle_valid_q && filter_im2col_ready;

  // im2col drops nothing
  // The gap decoders keep only positions whose output column lies in the map, so the
  // im2col bound never removes an event. The equivalence proof of mutant m73 assumes this.
  im2col_keeps_every_event :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      launch_im2col_valid |-> im2col_event_valid_s1 == launch_im2col_event_valid)
  else $error("im2col dropped an event that the decoders kept");

  // Skid stage handshake
  skid_never_overflows :
  assert property (@(posedge clk_i) disable iff (!rst_ni) bundle_push |-> !spare_valid_q)
  else $error("bundle pushed into a full skid stage");

  skid_spare_needs_bundle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) spare_valid_q |-> bundle_valid_q)
  else $error("spare bundle held without a bundle in front");

  filter_input_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni || core_all_clear_i)
      bundle_valid_q && !filter_im2col_ready |=> bundle_valid_q
      && $stable(
      bundle_event_valid
  ) && $stable(
      bundle_events
  ) && $stable(
      bundle_pair_end
  ) && $stable(
      bundle_tag
  ))
  else $error("mask filter input changed while stalled");

  bundle_not_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      bundle_valid_q |-> bundle_event_valid != '0 || bundle_pair_end)
  else $error("empty bundle offered to the mask filter");

  // Events kept by im2col are neither lost nor duplicated in the skid stage
  logic [CountWidth-1:0] events_in_q;
  logic [CountWidth-1:0] events_out_q;
  logic [CountWidth-1:0] events_held;
  logic [CountWidth-1:0] pair_ends_launched_q;
  logic [CountWidth-1:0] pair_ends_delivered_q;

  assign events_held = (bundle_valid_q ? CountWidth'($countones(
      bundle_event_valid
  )) : '0) + (spare_valid_q ? CountWidth'($countones(
      spare_event_valid
  )) : '0);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      events_in_q <= '0;
      events_out_q <= '0;
      pair_ends_launched_q <= '0;
      pair_ends_delivered_q <= '0;
    end else if (core_all_clear_i) begin
      events_in_q <= '0;
      events_out_q <= '0;
      pair_ends_launched_q <= '0;
      pair_ends_delivered_q <= '0;
    end else begin
      if (bundle_push) events_in_q <= events_in_q + CountWidth'($countones(im2col_event_valid_s1));
      if (filter_accept) events_out_q <= events_out_q + CountWidth'($countones(bundle_event_valid));
      if (launch_fetch_tag_pop) pair_ends_launched_q <= pair_ends_launched_q + 1'b1;
      if (filter_accum_valid && accum_filter_ready && filter_accum_pair_end) begin
        pair_ends_delivered_q <= pair_ends_delivered_q + 1'b1;
      end
    end
  end

  skid_conserves_events :
  assert property (@(posedge clk_i) disable iff (!rst_ni || core_all_clear_i)
      events_in_q - events_out_q == events_held)
  else
    $error(
        "skid stage holds %0d events, counters say %0d", events_held, events_in_q - events_out_q
    );

  // Skid stage against a reference queue
  // The queue takes every non-empty bundle that the launch hands over and is deeper than the
  // stage, so a bundle lost, repeated, reordered or changed in the stage shows at the filter.
  localparam int unsigned BundleWidth = IssueWidth + $bits(out_event_t) * IssueWidth + 1
      + $bits(pair_tag_t);
  localparam int unsigned RefDepth = 4;

  logic [RefDepth-1:0][BundleWidth-1:0] ref_bundle_q;
  logic [1:0] ref_head_q;
  logic [2:0] ref_count_q;
  logic ref_push;
  logic [BundleWidth-1:0] offered_bundle;

  assign ref_push = launch_im2col_valid && im2col_launch_ready
      && (im2col_event_valid_s1 != '0 || launch_im2col_pair_end);
  assign offered_bundle = {bundle_event_valid, bundle_events, bundle_pair_end, bundle_tag};

  always_ff @(posedge clk_i) begin
    if (!rst_ni || core_all_clear_i) begin
      ref_head_q  <= '0;
      ref_count_q <= '0;
    end else begin
      if (ref_push && ref_count_q < 3'(RefDepth)) begin
        ref_bundle_q[ref_head_q+ref_count_q[1:0]] <= {
          im2col_event_valid_s1, im2col_events_s1, launch_im2col_pair_end, launch_im2col_tag
        };
      end
      if (filter_accept) ref_head_q <= ref_head_q + 1'b1;
      ref_count_q <= ref_count_q + 3'(ref_push) - 3'(filter_accept && ref_count_q != '0);
    end
  end

  skid_holds_two :
  assert property (@(posedge clk_i) disable iff (!rst_ni || core_all_clear_i) ref_count_q <= 3'd2)
  else $error("skid stage took %0d bundles not yet passed on", ref_count_q);

  skid_ready_while_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni || core_all_clear_i)
      im2col_launch_ready == (ref_count_q < 3'd2))
  else $error("skid ready %0b with %0d bundles held", im2col_launch_ready, ref_count_q);

  skid_offers_while_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni || core_all_clear_i)
      bundle_valid_q == (ref_count_q != '0))
  else $error("skid valid %0b with %0d bundles held", bundle_valid_q, ref_count_q);

  skid_bundle_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni || core_all_clear_i)
      filter_accept && ref_count_q != '0 |-> offered_bundle == ref_bundle_q[ref_head_q])
  else $error("skid stage passed on a bundle out of order or changed");

  // Pair ends reach the accumulator once each and in bounded time
  pair_end_not_duplicated :
  assert property (@(posedge clk_i) disable iff (!rst_ni || core_all_clear_i)
      CountWidth'(pair_ends_launched_q - pair_ends_delivered_q) <= CountWidth'(MaxPairsInFlight))
  else $error("%0d pair ends launched, %0d delivered", pair_ends_launched_q, pair_ends_delivered_q);

  launch_pair_end_taken :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      launch_im2col_valid && im2col_launch_ready && launch_im2col_pair_end |-> bundle_push)
  else $error("pair end dropped between the launch and the skid stage");

  spare_pair_end_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      spare_valid_q |-> spare_event_valid != '0 || spare_pair_end)
  else $error("empty bundle held in the skid stage");

endmodule
