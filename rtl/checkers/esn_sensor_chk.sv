// Checks on the sensor top
module esn_sensor_chk (
    input logic clk_i,
    input logic rst_ni,
    input logic class_read_valid_i,
    input logic seq_read_valid_i
);

  // The count read-back and the descriptor reads share one DMA client
  shared_read_client :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(class_read_valid_i && seq_read_valid_i))
  else $error("class and descriptor reads requested together");

endmodule
