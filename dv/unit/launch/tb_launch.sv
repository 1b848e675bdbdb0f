// Launch unit testbench
module tb_launch;
  import esn_pkg::*;

  localparam int unsigned Streams = NumStreams;
  localparam int unsigned Heads = IssueWidth;
  localparam int unsigned Positions = 1 << $bits(stream_pos_t);
  localparam int unsigned WatchdogCycles = 3_000_000;
  localparam int unsigned StallCycles = 2_000;

  logic clk;
  logic rst_n;
  logic clear;

  stream_entry_t [Streams-1:0][Heads-1:0] head;
  logic [Streams-1:0][Heads-1:0] head_valid;
  logic [Streams-1:0][1:0] pop;
  logic tag_valid;
  pair_tag_t tag;
  logic tag_pop;
  logic out_valid;
  logic out_ready;
  logic [Heads-1:0] event_valid;
  stream_pos_t [Heads-1:0] event_pos;
  logic [Heads-1:0][Streams-1:0] event_cols;
  logic pair_end;
  pair_tag_t out_tag;
  logic [1:0] events;

  esn_launch #(
      .Streams(Streams)
  ) u_launch (
      .clk_i                      (clk),
      .rst_ni                     (rst_n),
      .core_all_clear_i           (clear),
      .fetch_launch_head_i        (head),
      .fetch_launch_head_valid_i  (head_valid),
      .launch_fetch_pop_o         (pop),
      .fetch_launch_tag_valid_i   (tag_valid),
      .fetch_launch_tag_i         (tag),
      .launch_fetch_tag_pop_o     (tag_pop),
      .launch_im2col_valid_o      (out_valid),
      .im2col_launch_ready_i      (out_ready),
      .launch_im2col_event_valid_o(event_valid),
      .launch_im2col_pos_o        (event_pos),
      .launch_im2col_cols_o       (event_cols),
      .launch_im2col_pair_end_o   (pair_end),
      .launch_im2col_tag_o        (out_tag),
      .launch_regs_events_o       (events)
  );

  esn_bind u_bind ();

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Stream and tag model
  // Each stream is a FIFO whose entries arrive over time. The heads shown to
  // the launch are the first three that have arrived and are not popped.
  stream_entry_t stream_data[Streams][$];
  int unsigned stream_popped[Streams];
  int unsigned stream_arrived[Streams];
  pair_tag_t tag_data[$];
  int unsigned tag_popped;
  int unsigned tag_arrived;

  typedef struct {
    bit pair_end;
    stream_pos_t pos;
    logic [Streams-1:0] cols;
    pair_tag_t tag;
  } expect_t;
  expect_t expect_q[$];

  int unsigned errors;
  int unsigned cycle;
  int unsigned pairs_made;
  int unsigned events_made;

  // Knobs of the current phase
  int unsigned arrive_percent;
  int unsigned tag_percent;
  int unsigned ready_percent;
  bit unthrottled;

  function automatic void fail(string message);
    $display("ERROR: %s", message);
    errors++;
  endfunction

  function automatic int unsigned chance(int unsigned percent);
    return ($urandom_range(99) < percent) ? 1 : 0;
  endfunction

  // Pair generation
  // Modes: 0 mixed densities, 1 dense, 2 shared base set, 3 empty pair
  task automatic add_pair(int unsigned mode);
    logic [Streams-1:0] held[Positions];
    int unsigned row_first, rows, width;
    int unsigned density[Streams];
    int unsigned base_density;
    pair_tag_t pair_tag;
    stream_entry_t entry;
    expect_t item;

    row_first = $urandom_range(31);
    rows = $urandom_range(4, 1);
    if (row_first + rows > 32) rows = 32 - row_first;
    width = chance(30) ? 128 : $urandom_range(128, 1);
    base_density = $urandom_range(99, 50);
    for (int s = 0; s < Streams; s++) begin
      case (mode)
        0:
        density[s] = chance(15) ? 0 : (chance(25) ? $urandom_range(30, 1) : $urandom_range(99, 50));
        1: density[s] = $urandom_range(99, 50);
        2: density[s] = chance(10) ? 0 : $urandom_range(100, 60);
        default: density[s] = 0;
      endcase
    end

    for (int p = 0; p < Positions; p++) held[p] = '0;
    for (int r = row_first; r < row_first + rows; r++) begin
      for (int c = 0; c < width; c++) begin
        bit in_base;
        in_base = chance(base_density) != 0;
        for (int s = 0; s < Streams; s++) begin
          if (mode == 2) held[r*128+c][s] = in_base && chance(density[s]) != 0;
          else held[r*128+c][s] = chance(density[s]) != 0;
        end
      end
    end

    pair_tag = pair_tag_t'($urandom);
    tag_data.push_back(pair_tag);
    for (int p = 0; p < Positions; p++) begin
      if (held[p] != '0) begin
        item.pair_end = 1'b0;
        item.pos = stream_pos_t'(p);
        item.cols = held[p];
        item.tag = pair_tag;
        expect_q.push_back(item);
        events_made++;
        for (int s = 0; s < Streams; s++) begin
          if (held[p][s]) begin
            entry.end_of_pair = 1'b0;
            entry.pos = stream_pos_t'(p);
            stream_data[s].push_back(entry);
          end
        end
      end
    end
    for (int s = 0; s < Streams; s++) begin
      entry.end_of_pair = 1'b1;
      entry.pos = stream_pos_t'($urandom);
      stream_data[s].push_back(entry);
    end
    item.pair_end = 1'b1;
    item.pos = '0;
    item.cols = '0;
    item.tag = pair_tag;
    expect_q.push_back(item);
    pairs_made++;
  endtask

  // Per-stream directed pair: the listed streams hold the listed columns of row 0
  task automatic add_directed_pair(logic [Streams-1:0] streams, int unsigned first_col,
                                   int unsigned count);
    pair_tag_t pair_tag;
    stream_entry_t entry;
    expect_t item;

    pair_tag = pair_tag_t'($urandom);
    tag_data.push_back(pair_tag);
    for (int c = first_col; c < first_col + count; c++) begin
      if (streams != '0) begin
        item = '{pair_end: 1'b0, pos: stream_pos_t'(c), cols: streams, tag: pair_tag};
        expect_q.push_back(item);
        events_made++;
      end
      for (int s = 0; s < Streams; s++) begin
        if (streams[s]) begin
          entry.end_of_pair = 1'b0;
          entry.pos = stream_pos_t'(c);
          stream_data[s].push_back(entry);
        end
      end
    end
    for (int s = 0; s < Streams; s++) begin
      entry.end_of_pair = 1'b1;
      entry.pos = '0;
      stream_data[s].push_back(entry);
    end
    item = '{pair_end: 1'b1, pos: '0, cols: '0, tag: pair_tag};
    expect_q.push_back(item);
    pairs_made++;
  endtask

  function automatic int unsigned visible(int unsigned s);
    int unsigned shown;
    shown = stream_arrived[s] - stream_popped[s];
    return (shown > Heads) ? Heads : shown;
  endfunction

  // Drive the heads, tag and ready for one cycle
  task automatic drive();
    for (int s = 0; s < Streams; s++) begin
      if (unthrottled) begin
        stream_arrived[s] = stream_data[s].size();
      end else if (chance(arrive_percent) != 0) begin
        stream_arrived[s] += $urandom_range(3, 1);
        if (stream_arrived[s] > stream_data[s].size()) stream_arrived[s] = stream_data[s].size();
      end
      for (int i = 0; i < Heads; i++) begin
        if (i < visible(s)) begin
          head[s][i] = stream_data[s][stream_popped[s]+i];
          head_valid[s][i] = 1'b1;
        end else begin
          head[s][i] = stream_entry_t'($urandom);
          head_valid[s][i] = 1'b0;
        end
      end
    end
    if (unthrottled) tag_arrived = tag_data.size();
    else if (tag_arrived < tag_data.size() && chance(tag_percent) != 0) tag_arrived++;
    tag_valid = tag_arrived > tag_popped;
    tag = tag_valid ? tag_data[tag_popped] : pair_tag_t'($urandom);
    out_ready = unthrottled ? 1'b1 : (chance(ready_percent) != 0);
  endtask

  // Reference of one cycle, from the visible heads only
  // Returns the pops the launch must make when its output register can load.
  task automatic reference_step(output int unsigned want_pop[Streams], output bit want_tag_pop,
                                output int unsigned want_events);
    bit blocked, all_closed, have_bound;
    bit closed[Streams];
    int unsigned live[Streams];
    int unsigned bound;
    int unsigned values[$];
    int unsigned emitted[$];
    int unsigned last_emitted;
    bit pair_done;

    blocked = 1'b0;
    all_closed = 1'b1;
    have_bound = 1'b0;
    bound = 0;
    for (int s = 0; s < Streams; s++) begin
      closed[s] = 1'b0;
      live[s] = 0;
      want_pop[s] = 0;
      if (visible(s) == 0) blocked = 1'b1;
      for (int i = 0; i < visible(s); i++) begin
        if (!closed[s]) begin
          if (head[s][i].end_of_pair) closed[s] = 1'b1;
          else live[s]++;
        end
      end
      if (!closed[s]) begin
        all_closed = 1'b0;
        if (live[s] > 0 && (!have_bound || head[s][live[s]-1].pos < bound)) begin
          bound = head[s][live[s]-1].pos;
          have_bound = 1'b1;
        end
      end
      for (int i = 0; i < live[s]; i++) values.push_back(head[s][i].pos);
    end
    want_tag_pop = 1'b0;
    want_events  = 0;
    if (blocked || !tag_valid) return;

    values.sort();
    foreach (values[n]) begin
      if (emitted.size() < Heads && (n == 0 || values[n] != values[n-1])) begin
        if (!have_bound || values[n] <= bound) emitted.push_back(values[n]);
      end
    end
    want_events = emitted.size();
    last_emitted = (emitted.size() > 0) ? emitted[$] : 0;

    pair_done = all_closed;
    for (int s = 0; s < Streams; s++) begin
      for (int i = 0; i < live[s]; i++) begin
        if (emitted.size() > 0 && head[s][i].pos <= last_emitted) want_pop[s]++;
      end
      if (want_pop[s] != live[s]) pair_done = 1'b0;
    end
    if (pair_done) begin
      want_tag_pop = 1'b1;
      for (int s = 0; s < Streams; s++) want_pop[s]++;
    end
  endtask

  // Output check against the expected event order
  task automatic check_output();
    bit gap;
    expect_t item;

    gap = 1'b0;
    for (int k = 0; k < Heads; k++) begin
      if (!event_valid[k]) begin
        gap = 1'b1;
      end else begin
        if (gap) begin
          fail($sformatf("cycle %0d: event slot %0d valid after an empty slot", cycle, k));
        end
        if (expect_q.size() == 0) begin
          fail($sformatf("cycle %0d: unexpected event at %0h", cycle, event_pos[k]));
          return;
        end
        item = expect_q.pop_front();
        if (item.pair_end || item.pos != event_pos[k] || item.cols != event_cols[k] ||
            item.tag != out_tag) begin
          fail($sformatf(
               "cycle %0d: slot %0d got pos %0h cols %b tag %h, expected %s pos %0h cols %b tag %h",
               cycle,
               k,
               event_pos[k],
               event_cols[k],
               out_tag,
               item.pair_end ? "pair end" : "event",
               item.pos,
               item.cols,
               item.tag
               ));
        end
      end
    end
    if (pair_end) begin
      if (expect_q.size() == 0) begin
        fail($sformatf("cycle %0d: unexpected pair end", cycle));
        return;
      end
      item = expect_q.pop_front();
      if (!item.pair_end || item.tag != out_tag) begin
        fail($sformatf(
             "cycle %0d: pair end with tag %h, expected %s tag %h",
             cycle,
             out_tag,
             item.pair_end ? "pair end" : "event",
             item.tag
             ));
      end
    end
    if (!pair_end && event_valid == '0) begin
      fail($sformatf("cycle %0d: valid output with neither events nor pair end", cycle));
    end
  endtask

  // Handshake hold check
  logic held_valid;
  logic [Heads-1:0] held_event_valid;
  stream_pos_t [Heads-1:0] held_pos;
  logic [Heads-1:0][Streams-1:0] held_cols;
  logic held_pair_end;
  pair_tag_t held_tag;

  // Run the queued pairs to completion
  int unsigned phase_cycles;
  int unsigned phase_events;

  task automatic run_queued(string name);
    int unsigned want_pop[Streams];
    bit want_tag_pop;
    int unsigned want_events;
    int unsigned idle;
    bit finished;

    phase_cycles = 0;
    phase_events = 0;
    idle = 0;
    finished = 1'b0;
    while (!finished) begin
      @(negedge clk);
      drive();
      #1;
      cycle++;
      phase_cycles++;

      // Exact pops from the reference
      reference_step(want_pop, want_tag_pop, want_events);
      if (out_valid && !out_ready) begin
        for (int s = 0; s < Streams; s++) want_pop[s] = 0;
        want_tag_pop = 1'b0;
      end
      for (int s = 0; s < Streams; s++) begin
        if (pop[s] != want_pop[s]) begin
          fail($sformatf(
               "%s cycle %0d: stream %0d pops %0d, reference %0d",
               name,
               cycle,
               s,
               pop[s],
               want_pop[s]
               ));
        end
        if (pop[s] > visible(s)) begin
          fail(
              $sformatf(
              "%s cycle %0d: stream %0d pops %0d of %0d visible", name, cycle, s, pop[s], visible(s)
              ));
        end
      end
      if (tag_pop != want_tag_pop) begin
        fail($sformatf(
             "%s cycle %0d: tag pop %0d, reference %0d", name, cycle, tag_pop, want_tag_pop));
      end
      if (tag_pop && !tag_valid) begin
        fail($sformatf("%s cycle %0d: tag popped while not valid", name, cycle));
      end

      // Output side
      if (held_valid) begin
        if (!out_valid || event_valid != held_event_valid || pair_end != held_pair_end ||
            out_tag != held_tag) begin
          fail($sformatf("%s cycle %0d: output changed while stalled", name, cycle));
        end
        for (int k = 0; k < Heads; k++) begin
          if (held_event_valid[k] && (event_pos[k] != held_pos[k] ||
                                      event_cols[k] != held_cols[k])) begin
            fail($sformatf("%s cycle %0d: event %0d changed while stalled", name, cycle, k));
          end
        end
      end
      held_valid = out_valid && !out_ready;
      held_event_valid = event_valid;
      held_pos = event_pos;
      held_cols = event_cols;
      held_pair_end = pair_end;
      held_tag = out_tag;
      if (out_valid && out_ready) begin
        check_output();
        phase_events += $countones(event_valid);
        if (events != $countones(event_valid)) begin
          fail($sformatf(
               "%s cycle %0d: event count %0d for %0d events",
               name,
               cycle,
               events,
               $countones(
                   event_valid
               )
               ));
        end
      end else if (events != 0) begin
        fail($sformatf("%s cycle %0d: event count %0d without a transfer", name, cycle, events));
      end

      // Apply the pops to the FIFO model
      for (int s = 0; s < Streams; s++) begin
        if (pop[s] <= visible(s)) stream_popped[s] += pop[s];
      end
      if (tag_pop && tag_valid) tag_popped++;

      if (pop != '0 || tag_pop || (out_valid && out_ready)) idle = 0;
      else idle++;
      if (idle > StallCycles) begin
        fail($sformatf(
             "%s: no progress for %0d cycles with %0d items expected",
             name,
             StallCycles,
             expect_q.size()
             ));
        finish_test();
      end
      if (cycle > WatchdogCycles) begin
        fail($sformatf("%s: watchdog after %0d cycles", name, cycle));
        finish_test();
      end
      if (errors > 20) finish_test();

      finished = (expect_q.size() == 0) && !out_valid;
    end

    for (int s = 0; s < Streams; s++) begin
      if (stream_popped[s] != stream_data[s].size()) begin
        fail($sformatf(
             "%s: stream %0d popped %0d of %0d entries",
             name,
             s,
             stream_popped[s],
             stream_data[s].size()
             ));
      end
    end
    if (tag_popped != tag_data.size()) begin
      fail($sformatf("%s: %0d of %0d tags popped", name, tag_popped, tag_data.size()));
    end
  endtask

  task automatic finish_test();
    if (errors == 0)
      $display("PASS tb_launch: %0d pairs, %0d events, %0d cycles", pairs_made, events_made, cycle);
    else $display("FAIL tb_launch: %0d errors", errors);
    if (errors != 0) $fatal(1);
    $finish;
  endtask

  task automatic new_phase();
    for (int s = 0; s < Streams; s++) begin
      stream_data[s].delete();
      stream_popped[s]  = 0;
      stream_arrived[s] = 0;
    end
    tag_data.delete();
    tag_popped  = 0;
    tag_arrived = 0;
  endtask

  task automatic report_rate(string name);
    $display("%s: %0d events in %0d cycles, %0d.%02d events per cycle", name, phase_events,
             phase_cycles, phase_events / phase_cycles, (100 * phase_events / phase_cycles) % 100);
  endtask

  initial begin
    int unsigned seed;

    if (!$value$plusargs("verilator+seed+%d", seed)) seed = 0;
    $display("tb_launch: seed %0d, %0d streams", seed, Streams);
    errors = 0;
    cycle = 0;
    held_valid = 1'b0;
    head = '0;
    head_valid = '0;
    tag_valid = 1'b0;
    tag = '0;
    out_ready = 1'b0;
    clear = 1'b0;
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    clear = 1'b1;
    @(negedge clk);
    clear = 1'b0;

    // Directed: empty pairs, one stream, all streams alike, back to back
    new_phase();
    unthrottled = 1'b0;
    arrive_percent = 60;
    tag_percent = 50;
    ready_percent = 70;
    add_directed_pair('0, 0, 0);
    add_directed_pair('0, 0, 0);
    add_directed_pair(Streams'(1), 3, 5);
    add_directed_pair('1, 0, 40);
    add_directed_pair(Streams'(1) << (Streams - 1), 127, 1);
    add_directed_pair('1, 0, 1);
    add_directed_pair('0, 0, 0);
    for (int s = 0; s < Streams; s++) add_directed_pair(Streams'(1) << s, s, 7);
    run_queued("directed");

    // Random with starvation and backpressure
    for (int round = 0; round < 6; round++) begin
      new_phase();
      arrive_percent = (round % 3 == 0) ? 20 : (round % 3 == 1) ? 60 : 95;
      tag_percent = (round < 3) ? 30 : 90;
      ready_percent = (round % 2 == 0) ? 50 : 90;
      for (int p = 0; p < 250; p++) add_pair(chance(8) != 0 ? 3 : $urandom_range(2));
      run_queued($sformatf("random %0d", round));
    end

    // Throughput without backpressure
    new_phase();
    unthrottled = 1'b1;
    for (int p = 0; p < 200; p++) add_pair(1);
    run_queued("dense");
    report_rate("dense, unthrottled");
    if (phase_events < phase_cycles) begin
      fail($sformatf(
           "dense: %0d events in %0d cycles is below one per cycle", phase_events, phase_cycles));
    end

    new_phase();
    for (int p = 0; p < 200; p++) add_pair(0);
    run_queued("mixed");
    report_rate("mixed, unthrottled");

    finish_test();
  end

endmodule
