// APB register file. Every transfer takes one wait state. Read data is
// captured in the first access cycle and presented with pready in the
// second, and writes take effect in the pready cycle. The 64-bit counters
// are kept as two words with a registered carry, and reading a LO word
// latches the matching HI word. With HasBinner the window at 0x100 to
// 0x17F is passed to the binner, which decodes its own words, the binner
// may start a chain in any idle cycle without an APB START, and every chain
// end hands the final register values to the binner's result copy.
module esn_regs
  import esn_pkg::*;
#(
    parameter bit HasBinner = 1'b0
) (
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  logic                             apb_psel_i,
    input  logic                             apb_penable_i,
    input  logic                             apb_pwrite_i,
    input  logic          [       11:0]      apb_paddr_i,
    input  logic          [       31:0]      apb_pwdata_i,
    input  logic          [        3:0]      apb_pstrb_i,
    output logic                             apb_pready_o,
    output logic          [       31:0]      apb_prdata_o,
    output logic                             apb_pslverr_o,
    output logic                             irq_o,
    output logic                             regs_seq_start_o,
    output logic                             regs_seq_abort_o,
    output addr_t                            regs_seq_chain_base_o,
    input  logic                             seq_regs_busy_i,
    input  logic                             seq_regs_flushing_i,
    input  logic                             seq_regs_done_i,
    input  logic                             seq_regs_error_i,
    input  err_code_e                        seq_regs_error_code_i,
    input  addr_t                            seq_regs_error_addr_i,
    input  logic                             seq_regs_layer_done_i,
    input  logic                             sbuf_regs_malformed_row_i,
    input  logic          [NumSpus-1:0]      spu_regs_stream_error_i,
    input  logic          [NumSpus-1:0][1:0] spu_regs_events_i,
    input  logic          [NumSpus-1:0][6:0] spu_regs_adds_i,
    input  logic          [NumSpus-1:0]      spu_regs_busy_i,
    output logic                             regs_bin_write_o,
    output logic          [        4:0]      regs_bin_index_o,
    output logic          [        4:0]      regs_bin_write_index_o,
    output logic          [       31:0]      regs_bin_wdata_o,
    input  logic          [       31:0]      bin_regs_rdata_i,
    input  logic                             bin_regs_class_i,
    input  logic                             bin_regs_start_valid_i,
    input  addr_t                            bin_regs_chain_base_i,
    output logic                             regs_bin_start_ready_o,
    input  logic                             bin_regs_result_i,
    output logic                             regs_bin_chain_start_o,
    output logic                             regs_bin_chain_end_o,
    output chain_result_t                    regs_bin_result_o
);

  // Word offsets
  localparam logic [9:0] RegId = 10'h000;
  localparam logic [9:0] RegCtrl = 10'h001;
  localparam logic [9:0] RegStatus = 10'h002;
  localparam logic [9:0] RegIrqStatus = 10'h003;
  localparam logic [9:0] RegIrqEnable = 10'h004;
  localparam logic [9:0] RegChainBase = 10'h005;
  localparam logic [9:0] RegErrCode = 10'h006;
  localparam logic [9:0] RegErrAddr = 10'h007;
  localparam logic [9:0] RegMalformedRows = 10'h008;
  localparam logic [9:0] RegLayersDone = 10'h009;
  localparam logic [9:0] RegCyclesLo = 10'h00C;
  localparam logic [9:0] RegCyclesHi = 10'h00D;
  localparam logic [9:0] RegEventsLo = 10'h00E;
  localparam logic [9:0] RegEventsHi = 10'h00F;
  localparam logic [9:0] RegAddsLo = 10'h010;
  localparam logic [9:0] RegAddsHi = 10'h011;
  localparam logic [9:0] RegSpuBusyFirst = 10'h018;
  localparam logic [9:0] RegBinnerFirst = 10'h040;

  localparam int unsigned IrqBits = 7;
  localparam int unsigned IrqDone = 0;
  localparam int unsigned IrqError = 1;
  localparam int unsigned IrqAborted = 2;
  localparam int unsigned IrqStream = 3;
  localparam int unsigned IrqClass = 4;
  localparam int unsigned IrqResult = 5;
  localparam int unsigned IrqOverrun = 6;
  localparam logic [IrqBits-1:0] IrqImplemented = HasBinner ? 7'h7F : 7'h0F;

  // Counters that are 64 bits wide: cycles, events, adds
  localparam int unsigned NumWideCounters = 3;
  localparam int unsigned CounterCycles = 0;
  localparam int unsigned CounterEvents = 1;
  localparam int unsigned CounterAdds = 2;
  localparam int unsigned EventSumWidth = 5;
  localparam int unsigned AddSumWidth = 10;

  logic access_first;
  logic pready_q;
  logic [31:0] prdata_q;
  logic pslverr_q;
  logic [9:0] word;
  logic [9:0] write_word_q;
  logic start_write_q;
  logic binner_write_q;
  logic word_mapped;
  logic binner_window;
  logic write_fire;
  logic write_partial;
  logic write_ctrl;
  logic start_accept;
  logic binner_start_accept;
  logic chain_start;
  logic abort_accept;

  logic [IrqBits-1:0] irq_status_q;
  logic [IrqBits-1:0] irq_status_d;
  logic [IrqBits-1:0] irq_enable_q;
  logic [IrqBits-1:0] irq_enable_d;
  logic irq_enable_write;
  logic irq_q;
  addr_t chain_base_q;
  logic stream_err_q;
  err_code_e err_code_q;
  addr_t err_addr_q;
  logic [31:0] malformed_rows_q;
  logic [31:0] layers_done_q;
  logic [NumSpus-1:0][31:0] spu_busy_q;
  logic [NumSpus-1:0] spu_busy_s1_q;

  logic [NumWideCounters-1:0][31:0] wide_lo_q;
  logic [NumWideCounters-1:0][31:0] wide_hi_q;
  logic [NumWideCounters-1:0] wide_carry_q;
  logic [NumWideCounters-1:0][31:0] wide_hi_now;
  logic [NumWideCounters-1:0][31:0] wide_hi_snap_q;
  logic [NumWideCounters-1:0][AddSumWidth-1:0] wide_step_s1_q;
  logic [NumWideCounters-1:0] wide_lo_read;

  logic [EventSumWidth-1:0] event_sum;
  logic [AddSumWidth-1:0] add_sum;
  logic stream_event;
  logic [IrqBits-1:0] irq_set;
  logic [IrqBits-1:0] irq_clear;
  logic [31:0] read_data;

  // APB handshake with one wait state
  assign word = apb_paddr_i[11:2];
  assign access_first = apb_psel_i && apb_penable_i && !pready_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pready_q <= 1'b0;
    end else begin
      pready_q <= access_first;
    end
  end

  // A write with a partial strobe changes nothing and answers with pslverr
  assign write_partial = apb_pwrite_i && (apb_pstrb_i != 4'hF);

  // Writes take the word and the slave error decoded in the first access cycle, because
  // PADDR arrives late in the cycle and START resets every status counter. PADDR is stable
  // over both access cycles, so the decode is the same.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_word_q <= '0;
    end else if (access_first) begin
      write_word_q <= word;
    end
  end

  // A START write is recognized in the first access cycle as well, because the chain start
  // resets every status register and counter. PWRITE and PWDATA are held until pready.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      start_write_q <= 1'b0;
    end else begin
      start_write_q <= access_first && apb_pwrite_i && word_mapped && !write_partial
          && (word == RegCtrl) && apb_pwdata_i[0];
    end
  end

  assign write_fire = apb_psel_i && apb_penable_i && pready_q && apb_pwrite_i && !pslverr_q;
  assign write_ctrl = write_fire && (write_word_q == RegCtrl);

  // START and ABORT
  assign start_accept = apb_psel_i && apb_penable_i && pready_q && start_write_q
      && !seq_regs_busy_i;
  assign abort_accept = write_ctrl && apb_pwdata_i[1] && seq_regs_busy_i;
  assign regs_seq_abort_o = abort_accept;

  // A binner start waits when an APB START takes the same cycle
  assign binner_start_accept = HasBinner && bin_regs_start_valid_i && !seq_regs_busy_i
      && !start_accept;
  assign chain_start = start_accept || binner_start_accept;
  assign regs_seq_start_o = chain_start;
  assign regs_bin_start_ready_o = binner_start_accept;

  // Chain base, read back at once and taken by the sequencer at START
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chain_base_q <= '0;
    end else if (write_fire && (write_word_q == RegChainBase)) begin
      chain_base_q <= {apb_pwdata_i[31:4], 4'h0};
    end
  end

  assign regs_seq_chain_base_o = binner_start_accept ? bin_regs_chain_base_i : chain_base_q;

  // Interrupt status, a hardware set wins over a W1C of the same bit
  assign stream_event = sbuf_regs_malformed_row_i || (spu_regs_stream_error_i != '0);

  always_comb begin
    irq_set = '0;
    irq_set[IrqDone] = seq_regs_done_i;
    irq_set[IrqError] = seq_regs_error_i && (seq_regs_error_code_i != ErrAborted);
    irq_set[IrqAborted] = seq_regs_error_i && (seq_regs_error_code_i == ErrAborted);
    irq_set[IrqStream] = stream_event;
    irq_set[IrqClass] = bin_regs_class_i;
    irq_clear = '0;
    if (write_fire && (write_word_q == RegIrqStatus)) begin
      irq_clear = apb_pwdata_i[IrqBits-1:0];
    end
    // A result that meets its own acknowledgement is not an overrun
    irq_set[IrqResult] = bin_regs_result_i;
    irq_set[IrqOverrun] = bin_regs_result_i && irq_status_q[IrqResult] && !irq_clear[IrqResult];
    irq_status_d = ((irq_status_q & ~irq_clear) | irq_set) & IrqImplemented;
  end

  assign irq_enable_write = write_fire && (write_word_q == RegIrqEnable);
  assign irq_enable_d = irq_enable_write ? apb_pwdata_i[IrqBits-1:0] & IrqImplemented
      : irq_enable_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_status_q <= '0;
      irq_enable_q <= '0;
    end else begin
      irq_status_q <= irq_status_d;
      if (irq_enable_write) begin
        irq_enable_q <= irq_enable_d;
      end
    end
  end

  // The line is taken from the next-state values, so it leaves a flop in
  // the same cycle as the status bit that raises it
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_q <= 1'b0;
    end else begin
      irq_q <= |(irq_status_d & irq_enable_d);
    end
  end

  assign irq_o = irq_q;

  // Status cleared by START
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stream_err_q <= 1'b0;
      err_code_q <= ErrNone;
      err_addr_q <= '0;
      malformed_rows_q <= '0;
      layers_done_q <= '0;
    end else if (chain_start) begin
      stream_err_q <= 1'b0;
      err_code_q <= ErrNone;
      err_addr_q <= '0;
      malformed_rows_q <= '0;
      layers_done_q <= '0;
    end else begin
      if (stream_event) begin
        stream_err_q <= 1'b1;
      end
      if (seq_regs_error_i) begin
        err_code_q <= seq_regs_error_code_i;
        err_addr_q <= seq_regs_error_addr_i;
      end
      if (sbuf_regs_malformed_row_i) begin
        malformed_rows_q <= malformed_rows_q + 1'b1;
      end
      if (seq_regs_layer_done_i) begin
        layers_done_q <= layers_done_q + 1'b1;
      end
    end
  end

  // Per-cycle steps, registered ahead of every counter so that all of them lag alike
  always_comb begin
    event_sum = '0;
    add_sum   = '0;
    for (int spu = 0; spu < NumSpus; spu++) begin
      event_sum = event_sum + EventSumWidth'(spu_regs_events_i[spu]);
      add_sum   = add_sum + AddSumWidth'(spu_regs_adds_i[spu]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wide_step_s1_q <= '0;
      spu_busy_s1_q  <= '0;
    end else if (chain_start || !seq_regs_busy_i) begin
      wide_step_s1_q <= '0;
      spu_busy_s1_q  <= '0;
    end else begin
      wide_step_s1_q[CounterCycles] <= AddSumWidth'(1);
      wide_step_s1_q[CounterEvents] <= AddSumWidth'(event_sum);
      wide_step_s1_q[CounterAdds]   <= add_sum;
      spu_busy_s1_q                 <= spu_regs_busy_i;
    end
  end

  // Wide counters; the carry into HI lands one cycle after LO wraps
  for (genvar c = 0; c < NumWideCounters; c++) begin : gen_wide
    logic [32:0] lo_sum;
    assign lo_sum = {1'b0, wide_lo_q[c]} + 33'(wide_step_s1_q[c]);
    assign wide_hi_now[c] = wide_hi_q[c] + 32'(wide_carry_q[c]);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        wide_lo_q[c] <= '0;
        wide_hi_q[c] <= '0;
        wide_carry_q[c] <= 1'b0;
      end else if (chain_start) begin
        wide_lo_q[c] <= '0;
        wide_hi_q[c] <= '0;
        wide_carry_q[c] <= 1'b0;
      end else begin
        wide_lo_q[c] <= lo_sum[31:0];
        wide_carry_q[c] <= lo_sum[32];
        wide_hi_q[c] <= wide_hi_now[c];
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        wide_hi_snap_q[c] <= '0;
      end else if (wide_lo_read[c]) begin
        wide_hi_snap_q[c] <= wide_hi_now[c];
      end
    end
  end

  assign wide_lo_read[CounterCycles] = access_first && !apb_pwrite_i && (word == RegCyclesLo);
  assign wide_lo_read[CounterEvents] = access_first && !apb_pwrite_i && (word == RegEventsLo);
  assign wide_lo_read[CounterAdds]   = access_first && !apb_pwrite_i && (word == RegAddsLo);

  // SPU busy cycles
  for (genvar spu = 0; spu < NumSpus; spu++) begin : gen_spu_busy
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        spu_busy_q[spu] <= '0;
      end else if (chain_start) begin
        spu_busy_q[spu] <= '0;
      end else if (spu_busy_s1_q[spu]) begin
        spu_busy_q[spu] <= spu_busy_q[spu] + 1'b1;
      end
    end
  end

  // Binner window, decoded by the binner itself
  assign binner_window = HasBinner && (word[9:5] == RegBinnerFirst[9:5]);

  // A binner write is decoded in the first access cycle and its word index comes from the
  // flopped write word, because the binner's enable edge clears its counters and restarts the
  // intake in the pready cycle. Only the select, enable and write of that cycle are left on the
  // pulse. The read index stays combinational, since read data are taken in the first cycle.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      binner_write_q <= 1'b0;
    end else begin
      binner_write_q <= access_first && apb_pwrite_i && binner_window && !write_partial;
    end
  end

  assign regs_bin_write_o = apb_psel_i && apb_penable_i && apb_pwrite_i && binner_write_q;
  assign regs_bin_index_o = word[4:0];
  assign regs_bin_write_index_o = write_word_q[4:0];

  // Chain end values for the result copy. They are the values the registers take at the end of
  // this cycle. The event and add steps of the end cycle are not included, because every SPU has
  // finished or been cleared at least two cycles before a chain ends.
  logic [NumWideCounters-1:0][32:0] final_lo;
  logic [NumWideCounters-1:0][31:0] final_hi;

  for (genvar c = 0; c < NumWideCounters; c++) begin : gen_final
    logic [31:0] hi_carried;
    assign final_lo[c] = {1'b0, wide_lo_q[c]} + 33'(wide_step_s1_q[c]) +
        33'((c == CounterCycles) && seq_regs_busy_i);
    assign hi_carried = wide_hi_q[c] + (wide_carry_q[c] ? 32'd2 : 32'd1);
    assign final_hi[c] = final_lo[c][32] ? hi_carried : wide_hi_now[c];
  end

  assign regs_bin_chain_start_o = chain_start;
  assign regs_bin_chain_end_o = seq_regs_done_i || seq_regs_error_i;
  assign regs_bin_result_o = '{
          err_code: seq_regs_error_i ? seq_regs_error_code_i : err_code_q,
          err_addr: seq_regs_error_i ? seq_regs_error_addr_i : err_addr_q,
          stream_err: stream_err_q || stream_event,
          layers_done: layers_done_q + 32'(seq_regs_layer_done_i),
          malformed_rows: malformed_rows_q + 32'(sbuf_regs_malformed_row_i),
          cycles: {final_hi[CounterCycles], final_lo[CounterCycles][31:0]},
          events: {final_hi[CounterEvents], final_lo[CounterEvents][31:0]},
          adds: {final_hi[CounterAdds], final_lo[CounterAdds][31:0]}
      };
  assign regs_bin_wdata_o = apb_pwdata_i;

  // Read mux
  always_comb begin
    word_mapped = 1'b1;
    read_data   = '0;
    case (word)
      RegId: read_data = BlockId;
      RegCtrl: read_data = '0;
      RegStatus: read_data = {29'd0, stream_err_q, seq_regs_flushing_i, seq_regs_busy_i};
      RegIrqStatus: read_data = 32'(irq_status_q);
      RegIrqEnable: read_data = 32'(irq_enable_q);
      RegChainBase: read_data = chain_base_q;
      RegErrCode: read_data = 32'(err_code_q);
      RegErrAddr: read_data = err_addr_q;
      RegMalformedRows: read_data = malformed_rows_q;
      RegLayersDone: read_data = layers_done_q;
      RegCyclesLo: read_data = wide_lo_q[CounterCycles];
      RegCyclesHi: read_data = wide_hi_snap_q[CounterCycles];
      RegEventsLo: read_data = wide_lo_q[CounterEvents];
      RegEventsHi: read_data = wide_hi_snap_q[CounterEvents];
      RegAddsLo: read_data = wide_lo_q[CounterAdds];
      RegAddsHi: read_data = wide_hi_snap_q[CounterAdds];
      default: begin
        if (word[9:3] == RegSpuBusyFirst[9:3]) begin
          read_data = spu_busy_q[word[2:0]];
        end else if (binner_window) begin
          read_data = bin_regs_rdata_i;
        end else begin
          word_mapped = 1'b0;
        end
      end
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prdata_q  <= '0;
      pslverr_q <= 1'b0;
    end else if (access_first) begin
      prdata_q  <= apb_pwrite_i ? '0 : read_data;
      pslverr_q <= !word_mapped || write_partial;
    end else begin
      prdata_q  <= '0;
      pslverr_q <= 1'b0;
    end
  end

  assign apb_pready_o  = pready_q;
  assign apb_prdata_o  = prdata_q;
  assign apb_pslverr_o = pslverr_q;

endmodule
