// Cover point of one gap decoder: an EXT run whose residual codeword is zero and lands on the
// last column of the row
module esn_gap_decoder_cover
  import esn_pkg::*;
(
    input logic                 clk_i,
    input logic                 rst_ni,
    input logic                 clear_i,
    input logic [SizeWidth-1:0] in_width_i,
    input logic                 s1_valid_i,
    input logic                 s1_eop_i,
    input logic                 s1_first_i,
    input logic [          2:0] s1_size_i,
    input logic [          7:0] s1_codeword_i [4],
    input logic [          3:0] s1_spike_i,
    input logic                 s4_valid_i,
    input logic                 s4_eop_i,
    input logic [          3:0] s4_spike_i,
    input logic [         10:0] s4_col_i     [4]
);

  localparam int unsigned Codewords = 4;
  // Stages 1 to 4 never stall, so the flag of stage 1 is delayed by three cycles
  localparam int unsigned Delay = 3;

  logic last_ext_q;
  logic [Codewords-1:0] ext_zero;
  logic [Delay-1:0][Codewords-1:0] ext_zero_q;
  longint unsigned ext_last_count;

  initial ext_last_count = 0;

  always_comb begin
    logic previous_ext;
    previous_ext = !s1_first_i && last_ext_q;
    for (int i = 0; i < Codewords; i++) begin
      ext_zero[i] = s1_valid_i && !s1_eop_i && s1_spike_i[i] && s1_codeword_i[i] == '0
          && previous_ext;
      if (3'(i) < s1_size_i) begin
        previous_ext = !s1_spike_i[i];
      end
    end
  end

  always @(posedge clk_i) begin
    if (!rst_ni || clear_i) begin
      last_ext_q <= 1'b0;
      ext_zero_q <= '0;
    end else begin
      if (s1_valid_i && !s1_eop_i) begin
        last_ext_q <= !s1_spike_i[s1_size_i-1];
      end
      ext_zero_q <= {ext_zero_q[Delay-2:0], ext_zero};
    end
  end

  always @(posedge clk_i) begin
    if (rst_ni && s4_valid_i && !s4_eop_i) begin
      for (int i = 0; i < Codewords; i++) begin
        if (ext_zero_q[Delay-1][i] && s4_spike_i[i] && s4_col_i[i] == 11'(in_width_i) - 11'd1) begin
          ext_last_count++;
        end
      end
    end
  end

  final begin
    if (ext_last_count != 0) begin
      $display("COVER corner.ext_last_column %0d", ext_last_count);
    end
  end

endmodule
