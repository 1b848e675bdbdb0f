// Weight block header to column channels
module esn_widx_decoder
  import esn_pkg::*;
#(
    localparam int unsigned HeaderBits = 6 * (NumStreams / 2)
) (
    input  logic     [  HeaderBits-1:0]                   header_i,
    input  logic     [  BlockWidth-1:0]                   ib_i,
    input  logic     [ChannelWidth-1:0]                   in_channels_i,
    output logic     [  NumStreams-1:0][ChannelWidth-1:0] channel_o,
    output col_vec_t                                      present_o
);

  logic [5:0] field;
  logic [ChannelWidth-1:0] channel;

  always_comb begin
    present_o = '0;
    for (int col = 0; col < NumStreams; col++) begin
      field = header_i[6*(col>>1)+:6];
      channel = ChannelWidth'({ib_i, 2'(col >> 1), field[3*(col&1)+:2]});
      channel_o[col] = channel;
      present_o[col] = field[3*(col&1)+2] && (channel < in_channels_i);
    end
  end

endmodule
