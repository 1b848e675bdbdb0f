// Output column of one launched event
module esn_im2col
  import esn_pkg::*;
(
    input  logic        [   PadWidth-1:0] cfg_pad_i,
    input  logic                          cfg_stride2_i,
    input  logic        [  SizeWidth-1:0] cfg_out_width_i,
    input  logic        [KernelWidth-1:0] launch_im2col_kernel_col_i,
    input  logic                          launch_im2col_event_valid_i,
    input  stream_pos_t                   launch_im2col_pos_i,
    input  col_vec_t                      launch_im2col_cols_i,
    output logic                          im2col_filter_event_valid_o,
    output out_event_t                    im2col_filter_event_o
);

  // x + pad - kc spans -6 to 130
  localparam int unsigned ShiftWidth = CoordWidth + 2;

  logic signed [ShiftWidth-1:0] shifted;
  logic        [ShiftWidth-2:0] out_col;

  assign shifted = $signed(
      {2'b00, launch_im2col_pos_i.col}
  ) + $signed(
      {{(ShiftWidth - PadWidth) {1'b0}}, cfg_pad_i}
  ) - $signed(
      {{(ShiftWidth - KernelWidth) {1'b0}}, launch_im2col_kernel_col_i}
  );

  assign out_col = cfg_stride2_i ? {1'b0, shifted[ShiftWidth-2:1]} : shifted[ShiftWidth-2:0];

  assign im2col_filter_event_valid_o = launch_im2col_event_valid_i
      && !shifted[ShiftWidth-1]
      && !(cfg_stride2_i && shifted[0])
      && ({1'b0, out_col} < {1'b0, cfg_out_width_i});

  assign im2col_filter_event_o.row = launch_im2col_pos_i.row;
  assign im2col_filter_event_o.col = out_col[CoordWidth-1:0];
  assign im2col_filter_event_o.cols = launch_im2col_cols_i;

endmodule
