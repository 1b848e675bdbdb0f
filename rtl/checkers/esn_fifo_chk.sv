// Checks on a FIFO: handshake, occupancy and data order against a queue model
module esn_fifo_chk #(
    parameter int unsigned Depth = 2,
    parameter int unsigned Width = 1,
    // The queue may report full a little early, but never late
    parameter bit FullEarly = 1'b0
) (
    input logic                       clk_i,
    input logic                       rst_ni,
    input logic                       clear_i,
    input logic                       push_i,
    input logic [          Width-1:0] push_data_i,
    input logic                       pop_i,
    input logic                       valid_o,
    input logic [          Width-1:0] head_o,
    input logic                       full_o,
    input logic [$clog2(Depth+1)-1:0] count_o
);

  // Handshake
  no_push_when_full :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i) push_i |-> !full_o)
  else $error("FIFO push while full (depth %0d)", Depth);

  no_pop_when_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i) pop_i |-> valid_o)
  else $error("FIFO pop while empty");

  // Occupancy
  count_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(count_o) <= Depth)
  else $error("FIFO holds %0d entries, depth %0d", count_o, Depth);

  flags_match_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_o == (count_o != '0) &&
      (FullEarly ? (32'(count_o) < Depth || full_o) : full_o == (32'(count_o) == Depth)))
  else $error("FIFO flags disagree with the count %0d", count_o);

  empty_after_clear :
  assert property (@(posedge clk_i) disable iff (!rst_ni) clear_i |=> count_o == '0)
  else $error("FIFO not empty after a clear");

  // Data order
  logic [Width-1:0] model_q[$];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      model_q.delete();
    end else if (clear_i) begin
      model_q.delete();
    end else begin
      model_count :
      assert (32'(count_o) == model_q.size())
      else $error("FIFO count %0d, %0d entries pushed and not popped", count_o, model_q.size());
      if (valid_o && model_q.size() != 0) begin
        head_order :
        assert (head_o == model_q[0])
        else $error("FIFO head %0h, %0h expected", head_o, model_q[0]);
      end
      if (pop_i && model_q.size() != 0) begin
        void'(model_q.pop_front());
      end
      if (push_i) begin
        model_q.push_back(push_data_i);
      end
    end
  end

endmodule
