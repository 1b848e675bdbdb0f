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
#(
    parameter int unsigned Spu = 0
) (
    input logic              clk_i,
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
      for (int unsigned c = 0; c < NumCauses; c++) spu_cycles[Spu][c] <= 0;
      spu_events[Spu] <= 0;
    end else if (measure) begin
      spu_cycles[Spu][cause] <= spu_cycles[Spu][cause] + 1;
      spu_events[Spu] <= spu_events[Spu] + longint'(events);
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

bind esn_spu esn_perf_spu_mon #(
    .Spu(GroupIndex * SpusPerGroup + SpuIndex)
) u_perf_spu_mon (
    .clk_i          (clk_i),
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
