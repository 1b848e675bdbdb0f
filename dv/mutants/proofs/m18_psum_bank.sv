// Stand-in for esn_psum_bank in the m18 miter, with free outputs that both lane copies share.
// The real bank holds 16 RAMs of 64 rows of 384 bits in each copy, which we keep out of the proof.
// It is the same text in both copies and its outputs are registered, so from a common state and
// with inputs that agree in every cycle, as m18_miter asserts, the two banks give equal outputs.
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
    input  logic         [PsumSubBanks-1:0][       Lanes-1:0] accum_read_enable_i,
    input  ctx_slot_t                                         accum_read_ctx_i,
    input  logic         [PsumSubBanks-1:0][    RowWidth-1:0] accum_read_row_i,
    output logic         [PsumSubBanks-1:0][RowDataWidth-1:0] accum_read_data_o,
    input  logic         [PsumSubBanks-1:0][       Lanes-1:0] accum_write_enable_i,
    input  ctx_slot_t                                         accum_write_ctx_i,
    input  logic         [PsumSubBanks-1:0][    RowWidth-1:0] accum_write_row_i,
    input  logic         [PsumSubBanks-1:0][RowDataWidth-1:0] accum_write_data_i,
    input  logic                                              commit_valid_i,
    input  commit_read_t                                      commit_i,
    output logic         [       Lanes-1:0][   PsumWidth-1:0] commit_psum_o,
    output logic                                              sweep_busy_o
);

  assign accum_read_data_o = m18_miter.bank_read_data_i;
  assign commit_psum_o     = m18_miter.bank_commit_psum_i;
  assign sweep_busy_o      = m18_miter.bank_sweep_busy_i;

endmodule
