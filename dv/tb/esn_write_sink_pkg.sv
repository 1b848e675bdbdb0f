// DMA write client model shared by the unit testbenches
package esn_write_sink_pkg;
  import esn_pkg::*;

  // Requests queue up in order and their data beats land in a byte memory of the testbench.
  // Each call returns the first problem it found, or an empty string.
  class esn_write_sink;
    dma_req_t pending[$];
    int beat_index;

    function void clear();
      pending.delete();
      beat_index = 0;
    endfunction

    function void take_request(dma_req_t req);
      pending.push_back(req);
    endfunction

    function string take_beat(dma_wdata_t data, ref logic [7:0] memory[int unsigned]);
      int unsigned address;
      string problem;

      if (pending.size() == 0) return "data beat without a request";
      problem = "";
      address = pending[0].addr + 16 * beat_index;
      for (int byte_index = 0; byte_index < 16; byte_index++) begin
        if (data.strb[byte_index]) begin
          if (memory.exists(address + byte_index) && problem == "") begin
            problem = $sformatf("address %h written twice", address + byte_index);
          end
          memory[address+byte_index] = data.data[8*byte_index+:8];
        end
      end

      beat_index++;
      if (data.last != (beat_index == int'(pending[0].beats)) && problem == "") begin
        problem = $sformatf("last flag on beat %0d of %0d", beat_index, pending[0].beats);
      end
      if (beat_index == int'(pending[0].beats)) begin
        void'(pending.pop_front());
        beat_index = 0;
      end
      return problem;
    endfunction
  endclass

endpackage
