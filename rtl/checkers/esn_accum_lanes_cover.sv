// Cover point of one accumulator: a psum row hit by the bundle of the cycle before, which the
// stage 2 forward choice marks with distance 1
module esn_accum_lanes_cover
  import esn_pkg::*;
(
    input logic                                              clk_i,
    input logic                                              rst_ni,
    input logic                                              s2_valid_i,
    input logic [PsumSubBanks-1:0][NumLanes-1:0][1:0] s2_forward_i
);

  longint unsigned hit_next_count;

  initial hit_next_count = 0;

  always @(posedge clk_i) begin
    if (rst_ni && s2_valid_i) begin
      logic hit;
      hit = 1'b0;
      for (int way = 0; way < PsumSubBanks; way++) begin
        for (int lane = 0; lane < NumLanes; lane++) begin
          hit = hit || (s2_forward_i[way][lane] == 2'd1);
        end
      end
      if (hit) hit_next_count++;
    end
  end

  final begin
    if (hit_next_count != 0) begin
      $display("COVER corner.psum_hit_consecutive %0d", hit_next_count);
    end
  end

endmodule
