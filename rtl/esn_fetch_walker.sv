// Row walker of the SPU fetch unit.
// For each pair job we step through the tile's input rows of the pair's kernel row, read the
// row table beat that covers the row (one beat holds four rows), and request the packet header
// of every row that has one. Table entries stay cached for the whole item, so only its first
// pairs wait for table reads. Row ops wait in a small queue for their headers.
// An end-of-pair marker follows the last row, and columns without a channel get theirs first.
// A marker behind headers still in flight takes a slot of the read port, so it returns in order
// with them and the next pair's reads can start at once.
module esn_fetch_walker
  import esn_pkg::*;
  import esn_fetch_pkg::*;
(
    input  logic       clk_i,
    input  logic       rst_ni,
    input  logic       core_all_clear_i,
    input  layer_cfg_t seq_all_cfg_i,
    input  logic       pair_walker_job_valid_i,
    input  pair_job_t  pair_walker_job_i,
    output logic       walker_pair_job_pop_o,
    // Table, header and marker reads, returns in order
    output logic       walker_read_valid_o,
    output sbuf_addr_t walker_read_addr_o,
    output read_kind_e walker_read_kind_o,
    input  logic       read_walker_grant_i,
    input  logic       read_walker_table_return_i,
    input  logic       read_walker_header_return_i,
    input  logic       read_walker_eop_return_i,
    input  beat_t      sbuf_fetch_read_data_i,
    // Head row op and end-of-pair markers for the header pipeline
    output header_op_t walker_header_op_o,
    output logic       walker_header_eop_valid_o,
    output col_vec_t   walker_header_eop_mask_o,
    output logic       walker_header_eop_item_end_o,
    input  logic       header_walker_token_return_i
);

  localparam int unsigned RowTokens = 6;
  localparam int unsigned TokenWidth = $clog2(RowTokens + 1);
  localparam int unsigned TableLines = 8;
  localparam int unsigned LineWidth = $clog2(TableLines);
  localparam int unsigned TagWidth = 5 - LineWidth;

  // Row table entries of one beat, only the fields the walker uses
  typedef struct packed {
    logic [3:0] valid;
    logic [3:0][SbufAddrWidth-1:0] offset;
  } table_line_t;

  logic clear;
  assign clear = core_all_clear_i;

  layer_cfg_t cfg;
  assign cfg = seq_all_cfg_i;

  logic walk_grant;
  logic table_return;
  logic header_return;
  logic eop_return;
  assign walk_grant = read_walker_grant_i;
  assign table_return = read_walker_table_return_i;
  assign header_return = read_walker_header_return_i;
  assign eop_return = read_walker_eop_return_i;

  typedef enum logic [2:0] {
    WalkIdle,
    WalkStart,
    WalkRow,
    WalkTable,
    WalkEnd
  } walk_state_e;

  walk_state_e walk_state_q;
  pair_job_t walk_job_q;
  fetch_window_t window;
  logic [TileRowWidth:0] walk_row_q;
  logic signed [9:0] walk_y_q;
  logic signed [9:0] walk_window_row_q;
  logic [TableLines-1:0] line_valid_q;
  logic [TableLines-1:0][TagWidth-1:0] line_tag_q;
  table_line_t [TableLines-1:0] line_q;
  logic [4:0] fill_index_q;
  table_line_t line_fill;
  table_line_t line_read;
  logic [TokenWidth-1:0] tokens_used_q;
  logic token_free;

  row_op_t ops_q[RowTokens];
  logic [$clog2(RowTokens)-1:0] op_write_ptr_q;
  logic [$clog2(RowTokens)-1:0] op_read_ptr_q;
  logic [TokenWidth-1:0] op_count_q;
  row_op_t op_push;
  row_op_t op_head;
  logic op_push_valid;
  logic op_pop;

  logic signed [9:0] first_y;
  logic signed [9:0] row_step;
  logic row_in_map;
  logic [4:0] table_index;
  logic cache_hit;
  logic table_valid;
  sbuf_addr_t table_offset;
  logic row_advance;
  logic row_read;

  assign window = walk_job_q.window;
  assign row_step = cfg.stride2 ? 10'sd2 : 10'sd1;
  assign first_y = cfg.stride2 ? $signed(
      {2'b00, window.tile_row_first, 1'b0}
  ) : $signed(
      {3'b000, window.tile_row_first}
  );
  assign row_in_map = walk_y_q >= 0 && walk_y_q < $signed({2'b00, cfg.in_height});
  assign table_index = walk_window_row_q[6:2];
  assign line_read = line_q[table_index[LineWidth-1:0]];
  assign cache_hit = line_valid_q[table_index[LineWidth-1:0]] &&
      line_tag_q[table_index[LineWidth-1:0]] == table_index[4:LineWidth];
  assign table_valid = line_read.valid[walk_window_row_q[1:0]];
  assign table_offset = line_read.offset[walk_window_row_q[1:0]];

  always_comb begin
    for (int entry = 0; entry < 4; entry++) begin
      line_fill.valid[entry]  = sbuf_fetch_read_data_i[32*entry+31];
      line_fill.offset[entry] = sbuf_fetch_read_data_i[32*entry+:SbufAddrWidth];
    end
  end
  assign token_free = tokens_used_q < TokenWidth'(RowTokens);

  // End of pair markers
  // A marker goes straight into the header pipeline when nothing is in flight ahead of it, and
  // otherwise through the read port, from which it returns in order with the headers.
  logic job_ends_at_start;
  logic eop_wanted;
  col_vec_t eop_mask;
  logic eop_item_end;
  logic eop_direct;
  logic eop_request;
  logic eop_issued;
  logic job_done;
  logic job_take;

  assign job_ends_at_start = walk_job_q.is_null || walk_job_q.present == '0;

  always_comb begin
    eop_wanted = 1'b0;
    eop_mask = '0;
    eop_item_end = 1'b0;
    if (walk_state_q == WalkStart) begin
      eop_mask = walk_job_q.is_null ? '1 : ~walk_job_q.present;
      eop_wanted = eop_mask != '0;
      eop_item_end = walk_job_q.item_end && job_ends_at_start;
    end else if (walk_state_q == WalkEnd) begin
      eop_mask = walk_job_q.present;
      eop_wanted = 1'b1;
      eop_item_end = walk_job_q.item_end;
    end
  end

  assign eop_direct = eop_wanted && token_free && op_count_q == '0;
  assign eop_request = eop_wanted && token_free && op_count_q != '0;
  assign eop_issued = eop_direct || (eop_request && walk_grant);
  assign job_done = eop_issued && (walk_state_q == WalkEnd || job_ends_at_start);
  assign job_take = pair_walker_job_valid_i && (walk_state_q == WalkIdle || job_done);
  assign walker_pair_job_pop_o = job_take;

  // Read requests
  always_comb begin
    walker_read_valid_o = 1'b0;
    walker_read_addr_o = '0;
    walker_read_kind_o = ReadTable;
    row_advance = 1'b0;
    row_read = 1'b0;
    if (eop_request) begin
      walker_read_valid_o = 1'b1;
      walker_read_kind_o  = ReadEop;
    end else if (walk_state_q == WalkRow && walk_row_q != window.tile_rows) begin
      if (!row_in_map) begin
        row_advance = 1'b1;
      end else if (!cache_hit) begin
        walker_read_valid_o = 1'b1;
        walker_read_addr_o  = ring_add(window.ring_base, BeatIndexWidth'(table_index));
      end else if (!table_valid) begin
        row_advance = 1'b1;
      end else if (token_free) begin
        walker_read_valid_o = 1'b1;
        walker_read_addr_o = table_offset;
        walker_read_kind_o = ReadHeader;
        row_advance = walk_grant;
        row_read = walk_grant;
      end
    end
  end

  always_comb begin
    op_push = '0;
    op_push.row = walk_row_q[TileRowWidth-1:0];
    op_push.kernel_col = walk_job_q.kernel_col;
    op_push.data_addr = ring_add(table_offset, BeatIndexWidth'(1));
    op_push.present = walk_job_q.present;
    op_push.channel = walk_job_q.channel;
    if (!row_read) begin
      op_push.item_end = eop_item_end;
      op_push.present  = eop_mask;
    end
  end

  assign op_push_valid = row_read || (eop_request && walk_grant);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_state_q <= WalkIdle;
      walk_job_q <= '0;
      walk_row_q <= '0;
      walk_y_q <= '0;
      walk_window_row_q <= '0;
      line_valid_q <= '0;
      line_tag_q <= '0;
      fill_index_q <= '0;
    end else if (clear) begin
      walk_state_q <= WalkIdle;
      walk_job_q <= '0;
      walk_row_q <= '0;
      walk_y_q <= '0;
      walk_window_row_q <= '0;
      line_valid_q <= '0;
      line_tag_q <= '0;
      fill_index_q <= '0;
    end else begin
      if (job_take) begin
        walk_job_q <= pair_walker_job_i;
      end
      unique case (walk_state_q)
        WalkIdle: begin
          if (job_take) begin
            walk_state_q <= WalkStart;
          end
        end
        WalkStart: begin
          // A new item's table is elsewhere in the ring
          if (walk_job_q.item_first) begin
            line_valid_q <= '0;
          end
          walk_row_q <= '0;
          walk_y_q <= first_y - $signed({8'b0, cfg.pad}) + $signed({7'b0, walk_job_q.kernel_row});
          walk_window_row_q <= first_y - $signed(
              {8'b0, cfg.pad}
          ) + $signed(
              {7'b0, walk_job_q.kernel_row}
          ) - $signed(
              {3'b0, window.window_row_first}
          );
          if (job_done) begin
            walk_state_q <= job_take ? WalkStart : WalkIdle;
          end else if (!eop_wanted || eop_issued) begin
            walk_state_q <= WalkRow;
          end
        end
        WalkRow: begin
          if (walk_row_q == window.tile_rows) begin
            walk_state_q <= WalkEnd;
          end else if (walker_read_valid_o && walker_read_kind_o == ReadTable && walk_grant) begin
            fill_index_q <= table_index;
            walk_state_q <= WalkTable;
          end else if (row_advance) begin
            walk_row_q <= walk_row_q + 1'b1;
            walk_y_q <= walk_y_q + row_step;
            walk_window_row_q <= walk_window_row_q + row_step;
          end
        end
        WalkTable: begin
          if (table_return) begin
            line_valid_q[fill_index_q[LineWidth-1:0]] <= 1'b1;
            line_tag_q[fill_index_q[LineWidth-1:0]] <= fill_index_q[4:LineWidth];
            walk_state_q <= WalkRow;
          end
        end
        WalkEnd: begin
          if (job_done) begin
            walk_state_q <= job_take ? WalkStart : WalkIdle;
          end
        end
        default: walk_state_q <= WalkIdle;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (table_return) begin
      line_q[fill_index_q[LineWidth-1:0]] <= line_fill;
    end
  end

  // Row ops and markers wait here for their returns, which come in order
  assign op_pop  = header_return || eop_return;
  assign op_head = ops_q[op_read_ptr_q];

  always_ff @(posedge clk_i) begin
    if (op_push_valid) begin
      ops_q[op_write_ptr_q] <= op_push;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      op_write_ptr_q <= '0;
      op_read_ptr_q <= '0;
      op_count_q <= '0;
      tokens_used_q <= '0;
    end else if (clear) begin
      op_write_ptr_q <= '0;
      op_read_ptr_q <= '0;
      op_count_q <= '0;
      tokens_used_q <= '0;
    end else begin
      if (op_push_valid) begin
        op_write_ptr_q <= (op_write_ptr_q == ($clog2(RowTokens))'(RowTokens - 1)) ? '0 :
            op_write_ptr_q + 1'b1;
      end
      if (op_pop) begin
        op_read_ptr_q <= (op_read_ptr_q == ($clog2(RowTokens))'(RowTokens - 1)) ? '0 :
            op_read_ptr_q + 1'b1;
      end
      op_count_q <= op_count_q + TokenWidth'(op_push_valid) - TokenWidth'(op_pop);
      tokens_used_q <= tokens_used_q + TokenWidth'(op_push_valid || eop_direct) -
          TokenWidth'(header_walker_token_return_i);
    end
  end

  // A returned marker and a direct one never meet: a direct one needs an empty op queue
  always_comb begin
    walker_header_op_o.row = op_head.row;
    walker_header_op_o.kernel_col = op_head.kernel_col;
    walker_header_op_o.data_addr = op_head.data_addr;
    walker_header_op_o.present = op_head.present;
    walker_header_op_o.channel = op_head.channel;
  end
  assign walker_header_eop_valid_o = eop_direct || eop_return;
  assign walker_header_eop_mask_o = eop_return ? op_head.present : eop_mask;
  assign walker_header_eop_item_end_o = eop_return ? op_head.item_end : eop_item_end;

endmodule
