// Checks on the neuron unit: membrane hazards, timestep order, output handshakes
module esn_neuron_chk
  import esn_pkg::*;
#(
    parameter int unsigned MembraneDepth = 32
) (
    input logic                           clk_i,
    input logic                           rst_ni,
    input logic                           core_all_clear_i,
    // Row admission and membrane store
    input logic                           update_valid_i,
    input logic                           read_valid_i,
    input ordinal_t                       update_ordinal_i,
    input logic                           write_valid_i,
    input ordinal_t                       write_ordinal_i,
    input logic       [TimestepWidth-1:0] write_timestep_i,
    input logic                           write_first_timestep_i,
    // Outputs
    input logic                           encoder_valid_i,
    input logic                           encoder_ready_i,
    input logic       [             31:0] encoder_payload_i,
    input logic       [              1:0] req_valid_i,
    input logic       [              1:0] req_ready_i,
    input dma_req_t   [              1:0] req_i,
    input logic       [              1:0] data_valid_i,
    input logic       [              1:0] data_ready_i,
    input dma_wdata_t [              1:0] data_i,
    // Final membrane queue
    input logic       [              7:0] membrane_count_i,
    // Fire stage write enables, registered and as the stage gives them
    input lane_mask_t                     write_lanes_i,
    input lane_mask_t                     fire_lanes_i,
    input logic                           membrane_push_i,
    input logic                           fire_membrane_push_i,
    input logic                           push_copies_agree_i
);

  fire_enables_match :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      write_lanes_i == fire_lanes_i && membrane_push_i == fire_membrane_push_i
      && push_copies_agree_i)
  else
    $error(
        "fire stage write enables %h/%b differ from the stage's %h/%b",
        write_lanes_i,
        membrane_push_i,
        fire_lanes_i,
        fire_membrane_push_i
    );

  membrane_queue_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      int'(membrane_count_i) <= int'(MembraneDepth))
  else $error("final membrane queue holds %0d entries of %0d", membrane_count_i, MembraneDepth);

  int unsigned pending_writes[MaxTileEntries];
  int last_timestep[MaxTileEntries];
  int unsigned data_owed[2];

  always_ff @(posedge clk_i) begin
    if (!rst_ni || core_all_clear_i) begin
      for (int ordinal = 0; ordinal < MaxTileEntries; ordinal++) begin
        pending_writes[ordinal] <= 0;
        last_timestep[ordinal]  <= -1;
      end
      data_owed <= '{0, 0};
    end else begin
      // A row read must see every earlier update of its ordinal already written
      if (read_valid_i) begin
        membrane_read_after_write :
        assert (pending_writes[update_ordinal_i] == 0)
        else
          $error(
              "membrane %0d read while %0d writes are in flight",
              update_ordinal_i,
              pending_writes[update_ordinal_i]
          );
      end
      if (write_valid_i) begin
        if (write_first_timestep_i) begin
          last_timestep[write_ordinal_i] <= int'(write_timestep_i);
        end else begin
          timestep_order :
          assert (last_timestep[write_ordinal_i] == int'(write_timestep_i) - 1)
          else
            $error(
                "membrane %0d updated at t = %0d after t = %0d",
                write_ordinal_i,
                write_timestep_i,
                last_timestep[write_ordinal_i]
            );
          last_timestep[write_ordinal_i] <= int'(write_timestep_i);
        end
      end
      for (int ordinal = 0; ordinal < MaxTileEntries; ordinal++) begin
        pending_writes[ordinal] <= pending_writes[ordinal] +
            ((update_valid_i && update_ordinal_i == ordinal[OrdinalWidth-1:0]) ? 1 : 0) -
            ((write_valid_i && write_ordinal_i == ordinal[OrdinalWidth-1:0]) ? 1 : 0);
      end
      // Data beats follow their request, exactly as many as asked for
      for (int client = 0; client < 2; client++) begin
        int unsigned owed;
        owed = data_owed[client];
        if (data_valid_i[client] && data_ready_i[client]) begin
          write_data_after_request :
          assert (owed != 0)
          else $error("write client %0d sent a data beat without a request", client);
          write_last_on_final_beat :
          assert (data_i[client].last == (owed == 1))
          else $error("write client %0d last flag does not match the request", client);
          owed -= 1;
        end
        if (req_valid_i[client] && req_ready_i[client]) owed += int'(req_i[client].beats);
        data_owed[client] <= owed;
      end
    end
  end

  // Offers end at a clear as they do at a reset
  encoder_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !core_all_clear_i && encoder_valid_i && !encoder_ready_i |=> encoder_valid_i && $stable(
      encoder_payload_i
  ))
  else $error("spike row changed under backpressure");

  for (genvar client = 0; client < 2; client++) begin : g_client
    request_stable :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !core_all_clear_i && req_valid_i[client] && !req_ready_i[client] |=> req_valid_i[client] &&
        $stable(
        req_i[client]
    ))
    else $error("write client %0d request changed under backpressure", client);

    data_stable :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !core_all_clear_i && data_valid_i[client] && !data_ready_i[client] |=> data_valid_i[client] &&
        $stable(
        data_i[client]
    ))
    else $error("write client %0d data changed under backpressure", client);
  end

endmodule
