// Types shared by the parts of the SPU fetch unit
package esn_fetch_pkg;
  import esn_pkg::*;

  localparam int unsigned BeatIndexWidth = 8;

  typedef enum logic [2:0] {
    PairIdle,
    PairSetup,
    PairWait,
    PairRead,
    PairFinish,
    PairNull,
    PairDrain
  } pair_state_e;

  typedef enum logic [1:0] {
    ReadTable,
    ReadHeader,
    ReadData,
    ReadEop
  } read_kind_e;

  // Window of an item, as the row walker needs it
  typedef struct packed {
    sbuf_addr_t ring_base;
    logic [CoordWidth-1:0] tile_row_first;
    logic [TileRowWidth:0] tile_rows;
    logic [CoordWidth-1:0] window_row_first;
  } fetch_window_t;

  // Pair job from the pair sequencer to the row walker. The first job of an item drops the
  // walker's cached table beat, and the last one marks its final end of pair as the item's end.
  typedef struct packed {
    logic is_null;
    logic item_first;
    logic item_end;
    fetch_window_t window;
    logic [KernelWidth-1:0] kernel_row;
    logic [KernelWidth-1:0] kernel_col;
    col_vec_t present;
    logic [NumStreams-1:0][3:0] channel;
  } pair_job_t;

  // Row waiting for its packet header, or an end of pair waiting for its turn (present is then
  // the mask of its streams)
  typedef struct packed {
    logic item_end;
    logic [TileRowWidth-1:0] row;
    logic [KernelWidth-1:0] kernel_col;
    sbuf_addr_t data_addr;
    col_vec_t present;
    logic [NumStreams-1:0][3:0] channel;
  } row_op_t;

  // Row whose header has returned, as the header pipeline takes it
  typedef struct packed {
    logic [TileRowWidth-1:0] row;
    logic [KernelWidth-1:0] kernel_col;
    sbuf_addr_t data_addr;
    col_vec_t present;
    logic [NumStreams-1:0][3:0] channel;
  } header_op_t;

  // Row or end of pair, ready for dispatch
  typedef struct packed {
    logic end_of_pair;
    logic item_end;
    col_vec_t eop_mask;
    logic [TileRowWidth-1:0] row;
    logic [KernelWidth-1:0] kernel_col;
    col_vec_t need;
    logic [NumStreams-1:0][SbufAddrWidth-1:0] addr;
    logic [NumStreams-1:0][6:0] bit_offset;
    logic [NumStreams-1:0][7:0] count;
    logic [NumStreams-1:0][3:0] beats;
    logic [NumStreams-1:0][BeatIndexWidth-1:0] first;
    logic [NumStreams-1:0][BeatIndexWidth-1:0] last;
  } row_record_t;

  function automatic sbuf_addr_t ring_add(sbuf_addr_t addr, logic [BeatIndexWidth-1:0] delta);
    logic [SbufAddrWidth:0] sum;
    sum = (SbufAddrWidth + 1)'(addr) + (SbufAddrWidth + 1)'(delta);
    if (sum >= (SbufAddrWidth + 1)'(SbufBeats)) begin
      sum = sum - (SbufAddrWidth + 1)'(SbufBeats);
    end
    return sum[SbufAddrWidth-1:0];
  endfunction

endpackage
