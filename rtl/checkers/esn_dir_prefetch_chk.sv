// Assertions of the first-window directory prefetch
module esn_dir_prefetch_chk
  import esn_pkg::*;
(
    input logic           clk_i,
    input logic           rst_ni,
    input logic           core_all_clear_i,
    input logic           prefetch_dma_read_req_valid_o,
    input logic           dma_prefetch_read_req_ready_i,
    input dma_req_t       prefetch_dma_read_req_o,
    input logic           prefetch_dma_window_req_valid_o,
    input logic           dma_prefetch_window_valid_i,
    input logic           play_valid_q,
    input logic           take,
    input logic     [4:0] outstanding_q
);

  default clocking @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni || core_all_clear_i);

  // Directory request held until taken
  assert property (prefetch_dma_read_req_valid_o && !dma_prefetch_read_req_ready_i
                   |=> prefetch_dma_read_req_valid_o && $stable(
      prefetch_dma_read_req_o
  ));

  // Held beats and forwarded beats never reach the S-Buffer together
  assert property (!(play_valid_q && dma_prefetch_window_valid_i));

  // A request is either answered here or forwarded, never both
  assert property (!(take && prefetch_dma_window_req_valid_o));
  assert property (take |-> outstanding_q == '0);

  // Window beats come only for forwarded requests, and the count never wraps
  assert property (prefetch_dma_window_req_valid_o |-> outstanding_q != 5'd31);
  assert property (dma_prefetch_window_valid_i |-> outstanding_q != '0);

endmodule
