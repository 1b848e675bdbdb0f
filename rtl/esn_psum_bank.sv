// Partial-sum storage of one SPU, with four context banks of four sub-bank RAMs each. Every RAM
// has one read and one write port, shared by the accumulate pipeline, the commit port and the
// zero sweep. The scheduler keeps commit and accumulate on different banks, and the sweep runs
// while neither is active, so the port steering below never has to arbitrate a real conflict.
module esn_psum_bank
  import esn_pkg::*;
#(
    parameter int unsigned Contexts = NumContexts,
    parameter int unsigned Lanes = NumLanes,
    localparam int unsigned RowWidth = $clog2(PsumSubBankRows),
    localparam int unsigned RowDataWidth = Lanes * PsumWidth
) (
    input  logic                                              clk_i,
    input  logic                                              rst_ni,
    input  logic                                              clear_i,
    // Accumulate reads, data one cycle later
    input  logic         [PsumSubBanks-1:0][       Lanes-1:0] accum_read_enable_i,
    input  ctx_slot_t                                         accum_read_ctx_i,
    input  logic         [PsumSubBanks-1:0][    RowWidth-1:0] accum_read_row_i,
    output logic         [PsumSubBanks-1:0][RowDataWidth-1:0] accum_read_data_o,
    // Accumulate writes
    input  logic         [PsumSubBanks-1:0][       Lanes-1:0] accum_write_enable_i,
    input  ctx_slot_t                                         accum_write_ctx_i,
    input  logic         [PsumSubBanks-1:0][    RowWidth-1:0] accum_write_row_i,
    input  logic         [PsumSubBanks-1:0][RowDataWidth-1:0] accum_write_data_i,
    // Commit reads, data PsumReadLatency cycles later
    input  logic                                              commit_valid_i,
    input  commit_read_t                                      commit_i,
    output logic         [       Lanes-1:0][   PsumWidth-1:0] commit_psum_o,
    output logic                                              sweep_busy_o
);

  localparam int unsigned SubBankWidth = $clog2(PsumSubBanks);

  typedef logic [RowWidth-1:0] row_t;
  typedef logic [Lanes-1:0] lane_bits_t;
  typedef logic [SubBankWidth-1:0] sub_bank_t;

  // Zero sweep
  logic sweep_q;
  row_t sweep_row_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sweep_q     <= 1'b1;
      sweep_row_q <= '0;
    end else if (clear_i) begin
      sweep_q     <= 1'b1;
      sweep_row_q <= '0;
    end else if (sweep_q) begin
      sweep_row_q <= sweep_row_q + row_t'(1);
      if (sweep_row_q == row_t'(PsumSweepCycles - 1)) begin
        sweep_q <= 1'b0;
      end
    end
  end

  assign sweep_busy_o = sweep_q;

  // Commit read, then zero write one cycle later
  sub_bank_t  commit_sub_bank;
  row_t       commit_row;
  logic       zero_valid_q;
  ctx_slot_t  zero_ctx_q;
  sub_bank_t  zero_sub_bank_q;
  row_t       zero_row_q;
  lane_bits_t zero_lanes_q;

  lane_bits_t commit_lanes;

  assign commit_lanes    = commit_i.lanes[Lanes-1:0];
  assign commit_sub_bank = commit_i.ordinal[SubBankWidth-1:0];
  assign commit_row      = commit_i.ordinal[OrdinalWidth-1:SubBankWidth];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      zero_valid_q <= 1'b0;
    end else if (clear_i) begin
      zero_valid_q <= 1'b0;
    end else begin
      zero_valid_q <= commit_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (commit_valid_i) begin
      zero_ctx_q      <= commit_i.ctx_slot;
      zero_sub_bank_q <= commit_sub_bank;
      zero_row_q      <= commit_row;
      zero_lanes_q    <= commit_lanes;
    end
  end

  // Port steering and RAMs
  lane_bits_t [Contexts-1:0][PsumSubBanks-1:0]                   ram_read_enable;
  row_t       [Contexts-1:0][PsumSubBanks-1:0]                   ram_read_row;
  logic       [Contexts-1:0][PsumSubBanks-1:0][RowDataWidth-1:0] ram_read_data;
  lane_bits_t [Contexts-1:0][PsumSubBanks-1:0]                   ram_write_enable;
  row_t       [Contexts-1:0][PsumSubBanks-1:0]                   ram_write_row;
  logic       [Contexts-1:0][PsumSubBanks-1:0][RowDataWidth-1:0] ram_write_data;

  always_comb begin
    lane_bits_t accum_enable;
    lane_bits_t commit_enable;

    for (int bank = 0; bank < Contexts; bank++) begin
      for (int sub_bank = 0; sub_bank < PsumSubBanks; sub_bank++) begin
        // Read port
        accum_enable = accum_read_ctx_i == ctx_slot_t'(bank) ? accum_read_enable_i[sub_bank] : '0;
        commit_enable = commit_valid_i && commit_i.ctx_slot == ctx_slot_t'(bank)
                     && commit_sub_bank == sub_bank_t'(sub_bank) ? commit_lanes : '0;
        if (accum_enable != '0) begin
          ram_read_enable[bank][sub_bank] = accum_enable;
          ram_read_row[bank][sub_bank]    = accum_read_row_i[sub_bank];
        end else begin
          ram_read_enable[bank][sub_bank] = commit_enable;
          ram_read_row[bank][sub_bank]    = commit_row;
        end

        // Write port
        accum_enable = accum_write_ctx_i == ctx_slot_t'(bank) ? accum_write_enable_i[sub_bank] : '0;
        if (sweep_q) begin
          ram_write_enable[bank][sub_bank] = '1;
          ram_write_row[bank][sub_bank]    = sweep_row_q;
          ram_write_data[bank][sub_bank]   = '0;
        end else if (accum_enable != '0) begin
          ram_write_enable[bank][sub_bank] = accum_enable;
          ram_write_row[bank][sub_bank]    = accum_write_row_i[sub_bank];
          ram_write_data[bank][sub_bank]   = accum_write_data_i[sub_bank];
        end else begin
          ram_write_enable[bank][sub_bank] = zero_valid_q && zero_ctx_q == ctx_slot_t'(bank)
                                          && zero_sub_bank_q == sub_bank_t'(sub_bank)
                                           ? zero_lanes_q : '0;
          ram_write_row[bank][sub_bank] = zero_row_q;
          ram_write_data[bank][sub_bank] = '0;
        end
      end
    end
  end

  for (genvar bank = 0; bank < Contexts; bank++) begin : gen_bank
    for (genvar sub_bank = 0; sub_bank < PsumSubBanks; sub_bank++) begin : gen_sub_bank
      esn_ram_1r1w #(
          .Depth (PsumSubBankRows),
          .Width (RowDataWidth),
          .Slices(Lanes)
      ) u_ram (
          .clk_i  (clk_i),
          .re_i   (ram_read_enable[bank][sub_bank]),
          .raddr_i(ram_read_row[bank][sub_bank]),
          .rdata_o(ram_read_data[bank][sub_bank]),
          .we_i   (ram_write_enable[bank][sub_bank]),
          .waddr_i(ram_write_row[bank][sub_bank]),
          .wdata_i(ram_write_data[bank][sub_bank])
      );
    end
  end

  // Accumulate read data, selected by the bank that was read
  ctx_slot_t accum_read_ctx_q;

  always_ff @(posedge clk_i) begin
    if (accum_read_enable_i != '0) begin
      accum_read_ctx_q <= accum_read_ctx_i;
    end
  end

  always_comb begin
    for (int sub_bank = 0; sub_bank < PsumSubBanks; sub_bank++) begin
      accum_read_data_o[sub_bank] = ram_read_data[accum_read_ctx_q][sub_bank];
    end
  end

  // Commit data, lanes that were not read forced to zero
  logic [Lanes-1:0][PsumWidth-1:0] commit_psum_q;

  always_ff @(posedge clk_i) begin
    if (zero_valid_q) begin
      for (int lane = 0; lane < Lanes; lane++) begin
        commit_psum_q[lane] <= zero_lanes_q[lane]
            ? ram_read_data[zero_ctx_q][zero_sub_bank_q][lane*PsumWidth+:PsumWidth] : '0;
      end
    end
  end

  assign commit_psum_o = commit_psum_q;

endmodule
