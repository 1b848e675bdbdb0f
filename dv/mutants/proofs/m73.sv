// Callers' contract of esn_im2col: the gap decoders keep a position only when its output column
// falls inside the map, with the layer settings and kernel column that also reach im2col
module m73_contract
  import esn_pkg::*;
(
    input logic        [   PadWidth-1:0] pad,
    input logic                          stride2,
    input logic        [  SizeWidth-1:0] out_width,
    input logic        [KernelWidth-1:0] kernel_col,
    input logic                          event_valid,
    input stream_pos_t                   pos,
    input col_vec_t                      cols
);

  logic event_valid_out;
  out_event_t event_out;

  esn_im2col u_im2col (
      .cfg_pad_i                  (pad),
      .cfg_stride2_i              (stride2),
      .cfg_out_width_i            (out_width),
      .launch_im2col_kernel_col_i (kernel_col),
      .launch_im2col_event_valid_i(event_valid),
      .launch_im2col_pos_i        (pos),
      .launch_im2col_cols_i       (cols),
      .im2col_filter_event_valid_o(event_valid_out),
      .im2col_filter_event_o      (event_out)
  );

  // Same rule as the keep test of esn_gap_decoder
  logic signed [15:0] shifted;
  logic signed [15:0] column;

  always_comb begin
    shifted = 16'(pos.col) + 16'(pad) - 16'(kernel_col);
    column  = stride2 ? shifted >>> 1 : shifted;
    if (event_valid) begin
      assume (shifted >= 0 && !(stride2 && shifted[0]) && column < 16'(out_width));
    end
    assert (event_valid_out == event_valid);
    if (event_valid) begin
      assert (event_out.col == column[CoordWidth-1:0] && event_out.row == pos.row &&
              event_out.cols == cols);
    end
  end

endmodule
