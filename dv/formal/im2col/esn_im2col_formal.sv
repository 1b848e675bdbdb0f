// Proof harness for im2col: every input against the output column written from its definition
module esn_im2col_formal
  import esn_pkg::*;
(
    input logic [   PadWidth-1:0] pad_i,
    input logic                   stride2_i,
    input logic [  SizeWidth-1:0] out_width_i,
    input logic [KernelWidth-1:0] kernel_col_i,
    input logic                   event_valid_i,
    input stream_pos_t            pos_i,
    input col_vec_t               cols_i
);

  logic       out_valid;
  out_event_t out_event;

  esn_im2col u_im2col (
      .cfg_pad_i                  (pad_i),
      .cfg_stride2_i              (stride2_i),
      .cfg_out_width_i            (out_width_i),
      .launch_im2col_kernel_col_i (kernel_col_i),
      .launch_im2col_event_valid_i(event_valid_i),
      .launch_im2col_pos_i        (pos_i),
      .launch_im2col_cols_i       (cols_i),
      .im2col_filter_event_valid_o(out_valid),
      .im2col_filter_event_o      (out_event)
  );

  // The sequencer refuses a layer whose output is wider than the map
  always_comb assume (32'(out_width_i) <= MaxMapSize);

  // Output column x + pad - kc, halved at stride 2; -1 where there is none
  int shifted;
  int column;
  logic kept;

  always_comb begin
    shifted = int'(pos_i.col) + int'(pad_i) - int'(kernel_col_i);
    column = stride2_i ? shifted >>> 1 : shifted;
    kept = shifted >= 0 && !(stride2_i && shifted[0]) && column < int'(out_width_i);
  end

  always_comb begin
    assert (out_valid == (event_valid_i && kept));
    if (kept) assert (int'(out_event.col) == column);
    assert (out_event.row == pos_i.row && out_event.cols == cols_i);
  end

endmodule
