// Per-SPU cycle breakdown of the layer job, printed with the performance figures

package esn_perf_pkg;
  import esn_pkg::*;

  typedef enum int unsigned {
    CauseIssue,
    CauseHeld,
    CauseStarved,
    CausePairChange,
    CauseWeights,
    CauseHandOver,
    CauseMasks,
    CauseNoItem,
    CauseContext,
    NumCauses
  } cause_e;

  // Set by the core monitor, read by the SPU monitors
  logic measure;
  logic restart;
  logic context_wait;

  localparam int unsigned SpuNumberWidth = $clog2(NumSpus);

  longint unsigned spu_cycles[NumSpus][NumCauses];
  longint unsigned spu_events[NumSpus];
  longint unsigned job_cycles;
  longint unsigned first_add_cycle;
  longint unsigned last_add_cycle;
  bit any_add;

  // First cycle of each step of the layer start
  typedef enum int unsigned {
    StartWeights,
    StartMasks,
    StartMasksIn,
    StartWindow,
    StartItem,
    NumStartSteps
  } start_step_e;

  longint unsigned start_cycle[NumStartSteps];
  bit start_seen[NumStartSteps];

  // Why an issued bundle took no further entry
  typedef enum int unsigned {
    CloseColumns,
    CloseSubBank,
    CloseBoth,
    CloseEntries,
    CloseQueue,
    ClosePairEnd,
    CloseWide,
    NumCloses
  } close_e;

  longint unsigned spu_bundles[NumSpus];
  longint unsigned spu_bundle_events[NumSpus];
  longint unsigned spu_bundle_split[NumSpus];
  longint unsigned spu_bundle_cols[NumSpus][MaxBundleCols + 1];
  longint unsigned spu_bundle_close[NumSpus][NumCloses];
  longint unsigned spu_wait_weights[NumSpus];
  longint unsigned spu_wait_other[NumSpus];
  longint unsigned spu_row_splits[NumSpus];

  function automatic string close_name(close_e reason);
    case (reason)
      CloseColumns: return "columns";
      CloseSubBank: return "sub-bank";
      CloseBoth:    return "columns and sub-bank";
      CloseEntries: return "entry limit";
      CloseQueue:   return "queue empty";
      ClosePairEnd: return "pair end";
      default:      return "wide head";
    endcase
  endfunction

  function automatic string cause_name(cause_e cause);
    case (cause)
      CauseIssue:      return "issuing";
      CauseHeld:       return "held";
      CauseStarved:    return "starved";
      CausePairChange: return "pair_change";
      CauseWeights:    return "weights";
      CauseHandOver:   return "hand_over";
      CauseMasks:      return "masks";
      CauseNoItem:     return "no_item";
      default:         return "context";
    endcase
  endfunction

  function automatic string field(int unsigned cause, real share);
    return $sformatf(" %s %.3f", cause_name(cause_e'(cause)), share);
  endfunction

  function automatic void report(string test);
    longint unsigned total[NumCauses];
    longint unsigned issue_cycles = 0;
    longint unsigned events = 0;
    longint unsigned accounted;
    string line;

    if (job_cycles == 0) begin
      $display("PERF %s: no cycles measured for the breakdown", test);
      return;
    end
    $display("PERF %s: %0d cycles, %0d from START to the first add, %0d from the last add to done",
             test, job_cycles, any_add ? first_add_cycle : job_cycles,
             any_add ? job_cycles - 1 - last_add_cycle : job_cycles);
    $display(
        "PERF %s: from START to the first weight command %0d, mask load %0d, masks in %0d, window load %0d, window item %0d",
        test, start_cycle[StartWeights], start_cycle[StartMasks], start_cycle[StartMasksIn],
        start_cycle[StartWindow], start_cycle[StartItem]);

    foreach (total[cause]) total[cause] = 0;
    for (int unsigned spu = 0; spu < NumSpus; spu++) begin
      accounted = 0;
      line = $sformatf("PERF %s: spu%0d", test, spu);
      for (int unsigned cause = 0; cause < NumCauses; cause++) begin
        total[cause] += spu_cycles[spu][cause];
        accounted += spu_cycles[spu][cause];
        line = {line, field(cause, real'(spu_cycles[spu][cause]) / real'(job_cycles))};
      end
      events += spu_events[spu];
      issue_cycles += spu_cycles[spu][CauseIssue];
      $display("%s", line);
      if (accounted != job_cycles)
        $display(
            "PERF %s: spu%0d breakdown covers %0d of %0d cycles", test, spu, accounted, job_cycles
        );
    end

    line = $sformatf("PERF %s: all SPUs", test);
    for (int unsigned cause = 0; cause < NumCauses; cause++) begin
      line = {line, field(cause, real'(total[cause]) / real'(NumSpus * job_cycles))};
    end
    $display("%s; %.2f events per issuing cycle", line,
             issue_cycles == 0 ? 0.0 : real'(events) / real'(issue_cycles));
    report_bundles(test);
  endfunction

  function automatic void report_bundles(string test);
    longint unsigned bundles = 0;
    longint unsigned bundle_events = 0;
    longint unsigned bundle_split = 0;
    longint unsigned bundle_cols[MaxBundleCols + 1];
    longint unsigned bundle_close[NumCloses];
    longint unsigned issue_wait_weights = 0;
    longint unsigned issue_wait_other = 0;
    longint unsigned filter_row_splits = 0;
    longint unsigned cols = 0;
    string line;

    foreach (bundle_cols[count]) bundle_cols[count] = 0;
    foreach (bundle_close[reason]) bundle_close[reason] = 0;
    for (int unsigned spu = 0; spu < NumSpus; spu++) begin
      bundles += spu_bundles[spu];
      bundle_events += spu_bundle_events[spu];
      bundle_split += spu_bundle_split[spu];
      foreach (bundle_cols[count]) bundle_cols[count] += spu_bundle_cols[spu][count];
      foreach (bundle_close[reason]) bundle_close[reason] += spu_bundle_close[spu][reason];
      issue_wait_weights += spu_wait_weights[spu];
      issue_wait_other += spu_wait_other[spu];
      filter_row_splits += spu_row_splits[spu];
    end

    if (bundles == 0) begin
      $display("PERF %s: no bundles issued", test);
      return;
    end
    for (int unsigned count = 0; count <= MaxBundleCols; count++)
    cols += count * bundle_cols[count];
    $display(
        "PERF %s: %0d bundles, %.2f events and %.2f columns per bundle, %.3f of bundles carry a split event",
        test, bundles, real'(bundle_events) / real'(bundles), real'(cols) / real'(bundles),
        real'(bundle_split) / real'(bundles));
    line = $sformatf("PERF %s: bundles by columns", test);
    for (int unsigned count = 0; count <= MaxBundleCols; count++)
    line = {line, $sformatf(" %0d:%.3f", count, real'(bundle_cols[count]) / real'(bundles))};
    $display("%s", line);
    line = $sformatf("PERF %s: bundles closed by", test);
    for (int unsigned reason = 0; reason < NumCloses; reason++)
    line = {
      line,
      $sformatf(
          "%s %s %.3f",
          reason == 0 ? "" : ",",
          close_name(
              close_e'(reason)
          ),
          real'(bundle_close[reason]) / real'(bundles)
      )
    };
    $display("%s", line);
    $display(
        "PERF %s: accumulator queue waiting for weights %0d, other issue stalls %0d, mask filter row splits %0d (SPU cycles)",
        test, issue_wait_weights, issue_wait_other, filter_row_splits);
  endfunction
endpackage

// Job window, first and last adds, context allocation stalls
module esn_perf_core_mon
  import esn_pkg::*;
  import esn_perf_pkg::*;
(
    input logic                          clk_i,
    input logic                          start,
    input logic                          busy,
    input logic [      NumSpus-1:0][6:0] adds,
    input logic                          alloc_valid,
    input logic                          alloc_ready,
    input logic                          layer_done,
    input logic [NumStartSteps-1:0]      step
);

  // Per-layer first and last adds of a chain, printed by the performance tests
  logic layer_prints;
  int unsigned layer_q;
  logic layer_add_q;
  longint unsigned layer_first_q;
  longint unsigned layer_last_q;

  initial layer_prints = $test$plusargs("perf=");

  always_comb begin
    esn_perf_pkg::measure = busy && !start;
    esn_perf_pkg::restart = start;
    esn_perf_pkg::context_wait = alloc_valid && !alloc_ready;
  end

  always_ff @(posedge clk_i) begin
    if (start) begin
      esn_perf_pkg::job_cycles <= 0;
      esn_perf_pkg::any_add <= 1'b0;
      for (int unsigned i = 0; i < NumStartSteps; i++) esn_perf_pkg::start_seen[i] <= 1'b0;
    end else if (busy) begin
      for (int unsigned i = 0; i < NumStartSteps; i++) begin
        if (step[i] && !esn_perf_pkg::start_seen[i]) begin
          esn_perf_pkg::start_cycle[i] <= esn_perf_pkg::job_cycles;
          esn_perf_pkg::start_seen[i]  <= 1'b1;
        end
      end
      esn_perf_pkg::job_cycles <= esn_perf_pkg::job_cycles + 1;
      if (adds != '0) begin
        if (!esn_perf_pkg::any_add) esn_perf_pkg::first_add_cycle <= esn_perf_pkg::job_cycles;
        esn_perf_pkg::last_add_cycle <= esn_perf_pkg::job_cycles;
        esn_perf_pkg::any_add <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (start) begin
      layer_q <= 0;
      layer_add_q <= 1'b0;
    end else if (busy) begin
      if (adds != '0) begin
        if (!layer_add_q) layer_first_q <= esn_perf_pkg::job_cycles;
        layer_last_q <= esn_perf_pkg::job_cycles;
        layer_add_q  <= 1'b1;
      end
      if (layer_done) begin
        if (layer_prints)
          $display("PERF layer %0d: first add %0d, last add %0d, done %0d", layer_q,
                   layer_add_q ? layer_first_q : 0, layer_add_q ? layer_last_q : 0,
                   esn_perf_pkg::job_cycles);
        layer_q <= layer_q + 1;
        layer_add_q <= 1'b0;
      end
    end
  end

endmodule

// One SPU: every cycle of the job goes to exactly one cause
module esn_perf_spu_mon
  import esn_pkg::*;
  import esn_fetch_pkg::*;
  import esn_perf_pkg::*;
(
    input logic              clk_i,
    input logic        [SpuNumberWidth-1:0] spu,
    input logic        [1:0] events,
    input logic              launch_valid,
    input logic              launch_ready,
    input logic              launch_pair_end,
    input logic              tag_valid,
    input logic              tag_ctx_end,
    input logic              item_valid,
    input pair_state_e       pair_state,
    input logic              pair_left,
    input logic              block_present,
    input logic              group_active,
    input logic              mask_wait
);

  logic   pair_started_q;
  cause_e cause;

  always_comb begin
    if (events != '0) cause = CauseIssue;
    else if (launch_valid && !launch_ready) cause = CauseHeld;
    else if (tag_valid && tag_ctx_end) cause = CauseHandOver;
    else if (tag_valid && pair_started_q) cause = CauseStarved;
    else if (tag_valid) cause = CausePairChange;
    else if (pair_state == PairWait && pair_left && !block_present) cause = CauseWeights;
    else if (pair_state == PairWait || pair_state == PairRead) cause = CausePairChange;
    else if (pair_state == PairSetup && group_active && mask_wait) cause = CauseMasks;
    else if (pair_state != PairIdle || item_valid) cause = CauseHandOver;
    else if (context_wait) cause = CauseContext;
    else cause = CauseNoItem;
  end

  always_ff @(posedge clk_i) begin
    if (launch_valid && launch_ready && launch_pair_end) pair_started_q <= 1'b0;
    else if (events != '0) pair_started_q <= 1'b1;

    if (restart) begin
      for (int unsigned c = 0; c < NumCauses; c++) spu_cycles[spu][c] <= 0;
      spu_events[spu] <= 0;
    end else if (measure) begin
      spu_cycles[spu][cause] <= spu_cycles[spu][cause] + 1;
      spu_events[spu] <= spu_events[spu] + longint'(events);
    end
  end

endmodule

// Bundle fill of one SPU's accumulator
module esn_perf_bundle_mon
  import esn_pkg::*;
  import esn_perf_pkg::*;
#(
    parameter  int unsigned Window     = 5,
    localparam int unsigned CountWidth = $clog2(NumStreams + 1)
) (
    input logic                                        clk_i,
    input logic     [SpuNumberWidth-1:0]               spu,
    input logic                                        issue,
    input logic                                        split,
    input logic                                        wide,
    input logic     [      Window-1:0]                 take,
    input logic     [      Window-1:0]                 present,
    input logic     [      Window-1:0]                 has_event,
    input logic     [      Window-1:0]                 pair_end,
    input logic     [      Window-1:0][CountWidth-1:0] count,
    input logic     [      Window-1:0][           1:0] sub_bank,
    input logic     [PsumSubBanks-1:0]                 way_valid,
    input col_vec_t [PsumSubBanks-1:0]                 way_cols,
    input logic                                        queue_waiting,
    input logic                                        weights_missing,
    input logic                                        filter_split
);

  int unsigned events;
  int unsigned cols;
  close_e      reason;

  always_comb begin
    int unsigned position;
    int unsigned cols_before;
    logic        over;
    logic        conflict;

    events = 0;
    cols   = 0;
    for (int way = 0; way < PsumSubBanks; way++) begin
      if (way_valid[way]) begin
        events++;
        cols += $countones(way_cols[way]);
      end
    end

    // The first entry in queue order that the bundle did not take whole
    position = Window;
    for (int index = Window - 1; index >= 0; index--) begin
      if (!take[index]) position = index;
    end
    cols_before = 0;
    conflict = 1'b0;
    for (int index = 0; index < Window; index++) begin
      if (index < position) begin
        cols_before += count[index];
        if (has_event[index] && position < Window && sub_bank[index] == sub_bank[position])
          conflict = 1'b1;
      end
    end
    over = position < Window && cols_before + count[position] > MaxBundleCols;

    if (wide) reason = CloseWide;
    else if (position == Window) reason = CloseEntries;
    else if (!present[position]) reason = CloseQueue;
    else if (position > 0 && pair_end[position-1]) reason = ClosePairEnd;
    else if (!has_event[position]) reason = CloseEntries;
    else if (over && conflict) reason = CloseBoth;
    else if (conflict) reason = CloseSubBank;
    else reason = CloseColumns;
  end

  always_ff @(posedge clk_i) begin
    if (restart) begin
      spu_bundles[spu] <= 0;
      spu_bundle_events[spu] <= 0;
      spu_bundle_split[spu] <= 0;
      for (int unsigned count = 0; count <= MaxBundleCols; count++)
      spu_bundle_cols[spu][count] <= 0;
      for (int unsigned close = 0; close < NumCloses; close++) spu_bundle_close[spu][close] <= 0;
      spu_wait_weights[spu] <= 0;
      spu_wait_other[spu]   <= 0;
      spu_row_splits[spu]   <= 0;
    end else if (measure) begin
      if (issue) begin
        spu_bundles[spu] <= spu_bundles[spu] + 1;
        spu_bundle_events[spu] <= spu_bundle_events[spu] + longint'(events);
        if (split) spu_bundle_split[spu] <= spu_bundle_split[spu] + 1;
        spu_bundle_cols[spu][cols] <= spu_bundle_cols[spu][cols] + 1;
        spu_bundle_close[spu][reason] <= spu_bundle_close[spu][reason] + 1;
      end else if (queue_waiting && weights_missing) begin
        spu_wait_weights[spu] <= spu_wait_weights[spu] + 1;
      end else if (queue_waiting) begin
        spu_wait_other[spu] <= spu_wait_other[spu] + 1;
      end
      if (filter_split) spu_row_splits[spu] <= spu_row_splits[spu] + 1;
    end
  end

endmodule

bind esn_core esn_perf_core_mon u_perf_core_mon (
    .clk_i(clk_i),
    .start(regs_seq_start),
    .busy(seq_regs_busy),
    .adds(spu_regs_adds),
    .alloc_valid(seq_sched_alloc_valid),
    .alloc_ready(sched_seq_alloc_ready),
    .layer_done(seq_regs_layer_done),
    .step({
      sbuf_spu_item_valid != '0,
      seq_sbuf_load_valid && sbuf_seq_load_ready,
      mbuf_seq_load_done,
      seq_mbuf_load_valid,
      (seq_wfetch_cmd_valid & wfetch_seq_cmd_ready) != '0
    })
);

bind esn_spu esn_perf_spu_mon u_perf_spu_mon (
    .clk_i          (clk_i),
    .spu            ({group_index_i, spu_index_i}),
    .events         (spu_regs_events_o),
    .launch_valid   (launch_im2col_valid),
    .launch_ready   (im2col_launch_ready),
    .launch_pair_end(launch_im2col_pair_end),
    .tag_valid      (fetch_launch_tag_valid),
    .tag_ctx_end    (fetch_launch_tag.ctx_end),
    .item_valid     (sbuf_spu_item_valid_i),
    .pair_state     (u_fetch.u_pair.pair_state_q),
    .pair_left      (u_fetch.u_pair.pp_q < seq_all_cfg_i.kernel_positions),
    .block_present  (u_fetch.u_pair.slot_valid[u_fetch.u_pair.slot_q]),
    .group_active   (u_fetch.u_pair.group_active_q),
    .mask_wait      (u_fetch.u_pair.mask_wait)
);

bind esn_spu esn_perf_bundle_mon #(
    .Window(5)
) u_perf_bundle_mon (
    .clk_i(clk_i),
    .spu  ({group_index_i, spu_index_i}),
    .issue(u_accum.u_issue.issue),
    .split(u_accum.u_issue.take_part != '0),
    .wide(1'b0),
    .take(u_accum.u_issue.take),
    .present(u_accum.u_issue.head_present),
    .has_event({
      u_accum.u_issue.queue_q[4].has_event,
      u_accum.u_issue.queue_q[3].has_event,
      u_accum.u_issue.queue_q[2].has_event,
      u_accum.u_issue.queue_q[1].has_event,
      u_accum.u_issue.queue_q[0].has_event
    }),
    .pair_end({
      u_accum.u_issue.queue_q[4].pair_end,
      u_accum.u_issue.queue_q[3].pair_end,
      u_accum.u_issue.queue_q[2].pair_end,
      u_accum.u_issue.queue_q[1].pair_end,
      u_accum.u_issue.queue_q[0].pair_end
    }),
    .count(u_accum.u_issue.head_count),
    .sub_bank(u_accum.u_issue.head_sub_bank),
    .way_valid(u_accum.u_issue.s0_way_valid),
    .way_cols(u_accum.u_issue.s0_way_cols),
    .queue_waiting(u_accum.u_issue.head_present[0]),
    .weights_missing(u_accum.u_issue.weight_pending_q == '0),
    .filter_split(u_mask_filter.s1_advance && !u_mask_filter.s1_all_issued)
);
