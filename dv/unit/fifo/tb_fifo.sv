// FIFO unit test: random push, pop and clear against a queue model, for several depths of the
// flop FIFO and of the register-file FIFO
module tb_fifo;

  localparam int unsigned Seed = 32'h0F1F_0001;
  localparam int unsigned Cycles = 200_000;
  localparam int unsigned NumFifos = 7;
  localparam int unsigned Depths[NumFifos] = '{1, 2, 3, 8, 4, 7, 34};
  localparam bit InRam[NumFifos] = '{0, 0, 0, 0, 1, 1, 1};

  typedef struct packed {
    logic       last;
    logic [4:0] tag;
    logic [9:0] value;
  } entry_t;

  logic clk;
  logic rst_n;
  logic clear;
  logic [NumFifos-1:0] push;
  logic [NumFifos-1:0] pop;
  entry_t [NumFifos-1:0] push_data;
  logic [NumFifos-1:0] valid;
  entry_t [NumFifos-1:0] head;
  logic [NumFifos-1:0] full;
  logic [NumFifos-1:0][5:0] count;

  int unsigned errors;
  int unsigned pushes[NumFifos];
  int unsigned fulls[NumFifos];
  int unsigned both[NumFifos];
  int unsigned early_fulls[NumFifos];
  entry_t model[NumFifos][$];

  for (genvar f = 0; f < NumFifos; f++) begin : g_fifo
    localparam int unsigned CountWidth = $clog2(Depths[f] + 1);
    logic [CountWidth-1:0] fifo_count;

    if (InRam[f]) begin : g_ram
      esn_fifo_ram #(
          .entry_t(entry_t),
          .Depth  (Depths[f])
      ) dut (
          .clk_i      (clk),
          .rst_ni     (rst_n),
          .clear_i    (clear),
          .push_i     (push[f]),
          .push_data_i(push_data[f]),
          .pop_i      (pop[f]),
          .valid_o    (valid[f]),
          .head_o     (head[f]),
          .full_o     (full[f]),
          .count_o    (fifo_count)
      );
    end else begin : g_flop
      esn_fifo #(
          .entry_t(entry_t),
          .Depth  (Depths[f])
      ) dut (
          .clk_i      (clk),
          .rst_ni     (rst_n),
          .clear_i    (clear),
          .push_i     (push[f]),
          .push_data_i(push_data[f]),
          .pop_i      (pop[f]),
          .valid_o    (valid[f]),
          .head_o     (head[f]),
          .full_o     (full[f]),
          .count_o    (fifo_count)
      );
    end

    assign count[f] = 6'(fifo_count);
  end

  esn_bind u_bind ();

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  // Stimulus, with push and pop rates that change every few hundred cycles
  int unsigned seed;

  initial begin
    int unsigned push_rate;
    int unsigned pop_rate;
    // SEED moves the stimulus as well as the initial state, and seed 1 keeps the original stimulus
    if (!$value$plusargs("verilator+seed+%d", seed)) seed = 1;
    void'($urandom(Seed + seed - 1));
    errors = 0;
    rst_n = 1'b0;
    clear = 1'b0;
    push = '0;
    pop = '0;
    push_data = '0;
    repeat (3) @(posedge clk);
    #0.5 rst_n = 1'b1;
    push_rate = 50;
    pop_rate  = 50;
    for (int cycle = 0; cycle < Cycles; cycle++) begin
      @(negedge clk);
      if (cycle % 500 == 0) begin
        push_rate = $urandom_range(5, 95);
        pop_rate  = $urandom_range(5, 95);
      end
      clear = ($urandom_range(0, 999) == 0);
      for (int f = 0; f < NumFifos; f++) begin
        push[f] = !full[f] && ($urandom_range(1, 100) <= push_rate);
        pop[f] = valid[f] && ($urandom_range(1, 100) <= pop_rate);
        push_data[f] = entry_t'($urandom);
      end
    end
    @(negedge clk);
    push  = '0;
    pop   = '0;
    clear = 1'b0;
    repeat (2) @(posedge clk);
    for (int f = 0; f < NumFifos; f++) begin
      // A depth-1 FIFO is never pushed and popped in one cycle
      if (pushes[f] == 0 || fulls[f] == 0 || (Depths[f] > 1 && both[f] == 0)) begin
        $display("FAIL tb_fifo: depth %0d saw %0d pushes, %0d full cycles, %0d push-pop cycles",
                 Depths[f], pushes[f], fulls[f], both[f]);
        errors++;
      end
    end
    if (errors == 0) begin
      $display(
          "PASS tb_fifo: %0d cycles, flop depths 1, 2, 3 and 8, register-file depths 4, 7 and 34",
          Cycles);
      for (int f = 0; f < NumFifos; f++) begin
        string kind;
        kind = InRam[f] ? "register-file" : "flop";
        $display("tb_fifo: %s depth %0d: %0d pushes, %0d full cycles, %0d of them early", kind,
                 Depths[f], pushes[f], fulls[f], early_fulls[f]);
      end
      $finish;
    end else begin
      $display("FAIL tb_fifo: %0d errors", errors);
      $fatal(1);
    end
  end

  // Queue model
  always @(posedge clk) begin
    if (rst_n) begin
      for (int f = 0; f < NumFifos; f++) begin
        // The register-file FIFO may show full while its last read is on the way to its two
        // flop entries, so up to two entries early
        if (valid[f] != (model[f].size() != 0) || 32'(count[f]) != model[f].size() ||
            (model[f].size() == Depths[f] && !full[f]) ||
            (full[f] && model[f].size() + (InRam[f] ? 2 : 0) < Depths[f])) begin
          $display("FAIL tb_fifo: depth %0d shows count %0d valid %0b full %0b, model holds %0d",
                   Depths[f], count[f], valid[f], full[f], model[f].size());
          errors++;
        end else if (valid[f] && head[f] != model[f][0]) begin
          $display("FAIL tb_fifo: depth %0d head %0h, %0h expected", Depths[f], head[f],
                   model[f][0]);
          errors++;
        end
        early_fulls[f] += int'(full[f] && model[f].size() < Depths[f]);
        if (clear) begin
          model[f].delete();
        end else begin
          if (pop[f]) begin
            void'(model[f].pop_front());
          end
          if (push[f]) begin
            model[f].push_back(push_data[f]);
            pushes[f]++;
          end
          fulls[f] += int'(full[f]);
          both[f] += int'(push[f] && pop[f]);
        end
      end
      if (errors > 10) begin
        $display("FAIL tb_fifo: %0d errors", errors);
        $fatal(1);
      end
    end
  end

endmodule
