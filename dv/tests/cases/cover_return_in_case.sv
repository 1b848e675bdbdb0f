// Line coverage of case arms that end in return, for the waiver of esn_gap_row_encoder. Build it
// with --binary --coverage-line, run it and annotate coverage.dat with --annotate-all: every arm
// of with_return shows a count of 0, and the arms of with_result count as expected.
module cover_return_in_case;

  function automatic logic [7:0] with_return(logic [3:0] width, logic [7:0] gap);
    unique case (width)
      4'd3: begin
        return gap + 8'd1;
      end
      4'd4: return gap + 8'd2;
      default: return '0;
    endcase
  endfunction

  function automatic logic [7:0] with_result(logic [3:0] width, logic [7:0] gap);
    logic [7:0] result;
    unique case (width)
      4'd3: result = gap + 8'd1;
      4'd4: result = gap + 8'd2;
      default: result = '0;
    endcase
    return result;
  endfunction

  logic clk = 1'b0;
  logic [3:0] width = '0;
  logic [7:0] returned;
  logic [7:0] assigned;

  always #1 clk = !clk;

  always_comb returned = with_return(width, 8'd5);
  always_comb assigned = with_result(width, 8'd5);

  always @(posedge clk) begin
    if (returned != assigned) $error("width %0d: %0d and %0d", width, returned, assigned);
    width <= width + 1'b1;
    if (width == 4'd15) $finish;
  end

endmodule
