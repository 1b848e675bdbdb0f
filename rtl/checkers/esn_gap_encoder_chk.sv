// Checks on the gap encoder: input order, internal FIFOs and the DMA write client
module esn_gap_encoder_chk
  import esn_pkg::*;
(
    input logic             clk_i,
    input logic             rst_ni,
    input logic             core_all_clear_i,
    input logic             neuron_encoder_valid_i,
    input logic             encoder_neuron_ready_o,
    input logic             neuron_encoder_ctx_first_i,
    input logic             collect_idle_i,
    input logic             encoder_dma_req_valid_o,
    input logic             dma_encoder_req_ready_i,
    input dma_req_t         encoder_dma_req_o,
    input logic             encoder_dma_data_valid_o,
    input logic             dma_encoder_data_ready_i,
    input dma_wdata_t       encoder_dma_data_o,
    input logic       [1:0] full_i,
    input logic             release_i,
    input logic       [4:0] beat_count_i,
    input logic             beat_pop_i,
    input logic             record_valid_i,
    input logic             record_pop_i
);

  int unsigned data_owed;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || core_all_clear_i) begin
      data_owed <= 0;
    end else begin
      int unsigned owed;
      owed = data_owed;
      if (encoder_dma_data_valid_o && dma_encoder_data_ready_i) begin
        write_data_after_request :
        assert (owed != 0)
        else $error("packet data beat without a request");
        write_last_on_final_beat :
        assert (encoder_dma_data_o.last == (owed == 1))
        else $error("packet last flag does not match the request");
        owed -= 1;
      end
      if (encoder_dma_req_valid_o && dma_encoder_req_ready_i) begin
        request_shape :
        assert (encoder_dma_req_o.beats != 0 && 32'(encoder_dma_req_o.beats) <= MaxPacketBeats &&
                encoder_dma_req_o.addr[3:0] == 4'h0)
        else
          $error(
              "bad packet request of %0d beats at %h",
              encoder_dma_req_o.beats,
              encoder_dma_req_o.addr
          );
        owed += int'(encoder_dma_req_o.beats);
      end
      data_owed <= owed;
    end
  end

  // A context opens with its first beat
  context_starts_first :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      collect_idle_i && neuron_encoder_valid_i |-> neuron_encoder_ctx_first_i)
  else $error("spike row outside a context");

  release_only_full :
  assert property (@(posedge clk_i) disable iff (!rst_ni) release_i |-> full_i != '0)
  else $error("row encoder released a bitmap that was not handed over");

  beat_fifo_bounds :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      beat_count_i <= 5'd16 && !(beat_pop_i && beat_count_i == '0))
  else $error("beat FIFO overflow or underflow");

  record_fifo_underflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) record_pop_i |-> record_valid_i)
  else $error("row record popped while empty");

  request_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !core_all_clear_i && encoder_dma_req_valid_o && !dma_encoder_req_ready_i |=> encoder_dma_req_valid_o &&
      $stable(
      encoder_dma_req_o
  ))
  else $error("packet request changed under backpressure");

  data_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !core_all_clear_i && encoder_dma_data_valid_o && !dma_encoder_data_ready_i |=> encoder_dma_data_valid_o &&
      $stable(
      encoder_dma_data_o
  ))
  else $error("packet data changed under backpressure");

  // A clear empties the neuron unit's spike FIFO like a reset, so a row offered in the clear
  // cycle may go away
  input_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !core_all_clear_i && neuron_encoder_valid_i && !encoder_neuron_ready_o |=>
      neuron_encoder_valid_i)
  else $error("spike row withdrawn before it was taken");

endmodule
