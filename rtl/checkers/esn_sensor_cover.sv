// Stalls on the two streams of the sensor top, printed as COVER lines
module esn_sensor_cover (
    input logic clk_i,
    input logic rst_ni,
    input logic aer_valid_i,
    input logic aer_ready_i,
    input logic cls_valid_i,
    input logic cls_ready_i
);

  longint unsigned aer_stall_count;
  longint unsigned cls_stall_count;

  initial begin
    aer_stall_count = 0;
    cls_stall_count = 0;
  end

  always @(posedge clk_i) begin
    if (rst_ni) begin
      if (aer_valid_i && !aer_ready_i) aer_stall_count++;
      if (cls_valid_i && !cls_ready_i) cls_stall_count++;
    end
  end

  final begin
    $display("COVER stream_stall.aer %0d", aer_stall_count);
    $display("COVER stream_stall.cls %0d", cls_stall_count);
  end

endmodule
