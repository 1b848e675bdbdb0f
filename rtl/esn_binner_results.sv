// Chain results at 0x140..0x17F: a copy of every ended chain's registers, the chain count and the
// first stopping error since software cleared it. A binner start can follow a chain end in the
// next cycles and clear the live registers, so the copy is what software reads between chains.
// The core's end pulse comes in the last busy cycle, one cycle before DONE or ERROR reads as set.
// The interface counts that later cycle as the chain end, so we stage the final values for one
// cycle and load the copy, count the chain and raise RESULT at the end of the later cycle.
module esn_binner_results
  import esn_pkg::*;
(
    input  logic                                    clk_i,
    input  logic                                    rst_ni,
    // Register window
    input  logic                                    regs_results_write_i,
    input  logic          [$clog2(BinRegWords)-1:0] regs_results_index_i,
    input  logic          [$clog2(BinRegWords)-1:0] regs_results_write_index_i,
    output logic          [                   31:0] results_regs_rdata_o,
    // Chain starts and ends
    input  logic                                    regs_bin_chain_start_i,
    input  logic                                    regs_bin_start_ready_i,
    input  logic                                    sets_results_start_set_i,
    input  logic                                    regs_bin_chain_end_i,
    input  chain_result_t                           regs_bin_result_i,
    input  logic                                    class_results_done_i,
    output logic                                    bin_regs_result_o
);

  localparam logic [3:0] RegInfo = 4'h0;
  localparam logic [3:0] RegErrAddr = 4'h1;
  localparam logic [3:0] RegLayersDone = 4'h2;
  localparam logic [3:0] RegMalformedRows = 4'h3;
  localparam logic [3:0] RegCyclesLo = 4'h4;
  localparam logic [3:0] RegCyclesHi = 4'h5;
  localparam logic [3:0] RegEventsLo = 4'h6;
  localparam logic [3:0] RegEventsHi = 4'h7;
  localparam logic [3:0] RegAddsLo = 4'h8;
  localparam logic [3:0] RegAddsHi = 4'h9;
  localparam logic [3:0] RegChains = 4'hA;
  localparam logic [3:0] RegError = 4'hB;

  typedef struct packed {
    logic binner;
    logic set;
  } origin_t;

  typedef struct packed {
    origin_t   origin;
    err_code_e code;
  } first_error_t;

  origin_t origin_q;
  logic running_q;
  logic end_s1_q;
  chain_result_t result_s1_q;
  origin_t origin_s1_q;
  logic class_s1_q;
  chain_result_t result_q;
  origin_t result_origin_q;
  logic result_class_q;
  logic [31:0] chains_q;
  first_error_t error_q;
  logic error_clear;
  logic chain_error;

  // Origin of the running chain. A chain end with no start before it is a flush of the binner's
  // scan from idle, which no request started.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      origin_q  <= '0;
      running_q <= 1'b0;
    end else if (regs_bin_chain_start_i) begin
      origin_q <= '{
          binner: regs_bin_start_ready_i,
          set: regs_bin_start_ready_i && sets_results_start_set_i
      };
      running_q <= 1'b1;
    end else if (regs_bin_chain_end_i) begin
      origin_q  <= '0;
      running_q <= 1'b0;
    end
  end

  // Final values, one cycle ahead of the copy. The live LAYERS_DONE still holds the chain before
  // when the flush from idle ends, and that flush has no layer done.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      end_s1_q <= 1'b0;
    end else begin
      end_s1_q <= regs_bin_chain_end_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (regs_bin_chain_end_i) begin
      result_s1_q <= regs_bin_result_i;
      if (!running_q) begin
        result_s1_q.layers_done <= '0;
      end
      origin_s1_q <= origin_q;
      class_s1_q  <= class_results_done_i && (regs_bin_result_i.err_code == ErrNone);
    end
  end

  // Result copy
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      result_q <= '0;
      result_origin_q <= '0;
      result_class_q <= 1'b0;
      chains_q <= '0;
    end else if (end_s1_q) begin
      result_q <= result_s1_q;
      result_origin_q <= origin_s1_q;
      result_class_q <= class_s1_q;
      chains_q <= chains_q + 1'b1;
    end
  end

  assign bin_regs_result_o = end_s1_q;

  // First stopping error. A clear and an error end in the same cycle leave the new error.
  assign error_clear = regs_results_write_i && (regs_results_write_index_i == RegError);
  assign chain_error = end_s1_q && (result_s1_q.err_code != ErrNone);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      error_q <= '0;
    end else if (chain_error && (error_clear || (error_q.code == ErrNone))) begin
      error_q <= '{origin: origin_s1_q, code: result_s1_q.err_code};
    end else if (error_clear) begin
      error_q <= '0;
    end
  end

  // Read mux
  always_comb begin
    results_regs_rdata_o = '0;
    unique case (regs_results_index_i)
      RegInfo: begin
        results_regs_rdata_o[2:0] = 3'(result_q.err_code);
        results_regs_rdata_o[4]   = result_q.stream_err;
        results_regs_rdata_o[8]   = result_origin_q.binner;
        results_regs_rdata_o[9]   = result_origin_q.set;
        results_regs_rdata_o[16]  = result_class_q;
      end
      RegErrAddr: results_regs_rdata_o = result_q.err_addr;
      RegLayersDone: results_regs_rdata_o = result_q.layers_done;
      RegMalformedRows: results_regs_rdata_o = result_q.malformed_rows;
      RegCyclesLo: results_regs_rdata_o = result_q.cycles[31:0];
      RegCyclesHi: results_regs_rdata_o = result_q.cycles[63:32];
      RegEventsLo: results_regs_rdata_o = result_q.events[31:0];
      RegEventsHi: results_regs_rdata_o = result_q.events[63:32];
      RegAddsLo: results_regs_rdata_o = result_q.adds[31:0];
      RegAddsHi: results_regs_rdata_o = result_q.adds[63:32];
      RegChains: results_regs_rdata_o = chains_q;
      RegError: begin
        results_regs_rdata_o[2:0] = 3'(error_q.code);
        results_regs_rdata_o[8]   = error_q.origin.binner;
        results_regs_rdata_o[9]   = error_q.origin.set;
      end
      default: ;
    endcase
  end

endmodule
