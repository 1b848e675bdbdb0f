// Assertions of the core's shared DMA read clients
module esn_core_chk
  import esn_pkg::*;
(
    input logic                          clk_i,
    input logic                          rst_ni,
    input logic     [NumReadClients-1:0] client_dma_read_req_valid,
    input logic     [NumReadClients-1:0] dma_client_read_req_ready,
    input dma_req_t [NumReadClients-1:0] client_dma_read_req,
    input logic     [               1:0] seq_dma_read_req_valid,
    input logic     [               1:0] dma_seq_read_req_ready,
    input dma_req_t [               1:0] seq_dma_read_req,
    input logic                          prefetch_dma_read_req_valid,
    input logic                          dma_prefetch_read_req_ready,
    input dma_req_t                      prefetch_dma_read_req,
    input logic                          bin_dma_read_req_valid_i,
    input logic                          dma_bin_read_req_ready_o,
    input dma_req_t                      bin_dma_read_req_i,
    input logic                          sbuf_prefetch_req_valid,
    input logic                          prefetch_sbuf_req_ready,
    input dma_req_t                      sbuf_prefetch_req
);

  localparam int unsigned Desc = int'(RdDescriptor);
  localparam int unsigned Rowptr = int'(RdRowptr);
  localparam int unsigned Window = int'(RdWindow);

  logic [NumReadClients-1:0] dma_accept;
  logic seq_desc_fire;
  logic seq_rowptr_fire;
  logic prefetch_fire;
  logic bin_fire;
  logic sbuf_fire;

  assign dma_accept = client_dma_read_req_valid & dma_client_read_req_ready;
  assign seq_desc_fire = seq_dma_read_req_valid[Desc] && dma_seq_read_req_ready[Desc];
  assign seq_rowptr_fire = seq_dma_read_req_valid[Rowptr] && dma_seq_read_req_ready[Rowptr];
  assign prefetch_fire = prefetch_dma_read_req_valid && dma_prefetch_read_req_ready;
  assign bin_fire = bin_dma_read_req_valid_i && dma_bin_read_req_ready_o;
  assign sbuf_fire = sbuf_prefetch_req_valid && prefetch_sbuf_req_ready;

  default clocking @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  // Descriptor client: the DMA takes a request exactly when one of its users sees it taken
  assert property (dma_accept[Desc] == (seq_desc_fire || prefetch_fire || bin_fire));
  assert property ($onehot0({seq_desc_fire, prefetch_fire, bin_fire}));
  assert property (seq_desc_fire |-> client_dma_read_req[Desc] == seq_dma_read_req[Desc]);
  assert property (prefetch_fire |-> client_dma_read_req[Desc] == prefetch_dma_read_req);
  assert property (bin_fire |-> client_dma_read_req[Desc] == bin_dma_read_req_i);

  // Row pointer client
  assert property (dma_accept[Rowptr] == seq_rowptr_fire);
  assert property (seq_rowptr_fire |-> client_dma_read_req[Rowptr] == seq_dma_read_req[Rowptr]);

  // Window client: a request reaches the DMA only when the S-Buffer sees it taken
  assert property (dma_accept[Window] |-> sbuf_fire
                   && client_dma_read_req[Window] == sbuf_prefetch_req);

endmodule
