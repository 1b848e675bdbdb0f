// Input region sets: full flags, chain start requests in fill order and their release
module esn_binner_sets
  import esn_pkg::*;
(
    input  logic           clk_i,
    input  logic           rst_ni,
    input  bin_cfg_t       regs_all_cfg_i,
    input  logic           regs_all_enable_rise_i,
    input  logic           regs_all_enable_fall_i,
    input  logic           core_bin_clear_i,
    // Last scan of a set
    input  logic           scan_sets_done_i,
    input  logic           scan_sets_done_set_i,
    output logic     [1:0] sets_scan_full_o,
    // Chain starts and the events that release a set
    output logic           bin_regs_start_valid_o,
    output addr_t          bin_regs_chain_base_o,
    input  logic           regs_bin_start_ready_i,
    input  logic           seq_bin_first_layer_done_i,
    input  logic           seq_bin_stop_i,
    output logic           sets_regs_start_o,
    output logic           sets_results_start_set_o
);

  logic [1:0] full_q;
  logic [1:0] pending_q;
  logic next_q;
  logic running_q;
  logic running_set_q;
  logic release_set;

  assign release_set = running_q && (seq_bin_first_layer_done_i || seq_bin_stop_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      full_q <= '0;
      pending_q <= '0;
      next_q <= 1'b0;
      running_q <= 1'b0;
      running_set_q <= 1'b0;
    end else if (core_bin_clear_i) begin
      full_q <= '0;
      pending_q <= '0;
      next_q <= 1'b0;
      running_q <= 1'b0;
      running_set_q <= 1'b0;
    end else begin
      // Enable keeps only the set of a running chain; disable drops the requests
      if (regs_all_enable_rise_i) begin
        for (int k = 0; k < 2; k++) begin
          if (!(running_q && (running_set_q == k[0]))) begin
            full_q[k] <= 1'b0;
          end
        end
        pending_q <= '0;
        next_q <= 1'b0;
      end else if (regs_all_enable_fall_i) begin
        pending_q <= '0;
        next_q <= 1'b0;
      end else begin
        if (scan_sets_done_i) begin
          full_q[scan_sets_done_set_i] <= 1'b1;
          pending_q[scan_sets_done_set_i] <= 1'b1;
        end
        if (regs_bin_start_ready_i) begin
          pending_q[next_q] <= 1'b0;
          next_q <= !next_q;
        end
      end

      if (regs_bin_start_ready_i) begin
        running_q <= 1'b1;
        running_set_q <= next_q;
      end else if (release_set) begin
        running_q <= 1'b0;
      end
      if (release_set) begin
        full_q[running_set_q] <= 1'b0;
      end
    end
  end

  assign sets_scan_full_o = full_q;
  assign bin_regs_start_valid_o = pending_q[next_q];
  assign bin_regs_chain_base_o = regs_all_cfg_i.chain_base[next_q];
  assign sets_regs_start_o = regs_bin_start_ready_i;
  assign sets_results_start_set_o = next_q;

endmodule
