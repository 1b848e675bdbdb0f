// Address-event intake and time windows. Words wait in a two-entry queue, so tready comes from its
// count, and the head word is judged against the window start s and end s + L with one 32-bit
// subtract each. A word past the end closes the window and stays at the head until the next
// window's bitmap is free, which walks through empty windows one close every two cycles.
// In-range events leave as registered bit writes for the bitmap of the open window.
module esn_binner_intake
  import esn_pkg::*;
(
    input  logic               clk_i,
    input  logic               rst_ni,
    // Address-event stream
    input  logic        [63:0] s_axis_aer_tdata_i,
    input  logic               s_axis_aer_tvalid_i,
    output logic               s_axis_aer_tready_o,
    // Settings and control
    input  bin_cfg_t           regs_all_cfg_i,
    input  logic               regs_all_enable_i,
    input  logic               regs_all_enable_rise_i,
    input  logic               regs_all_enable_fall_i,
    input  logic               seq_bin_flushing_i,
    input  logic               core_bin_clear_i,
    input  logic               scan_intake_sweeping_i,
    input  logic        [ 1:0] scan_intake_bitmap_busy_i,
    // Bit writes into the open window's bitmap
    output logic               intake_scan_write_valid_o,
    output logic               intake_scan_write_bitmap_o,
    output coord_t             intake_scan_write_row_o,
    output logic               intake_scan_write_polarity_o,
    output coord_t             intake_scan_write_col_o,
    // Closed windows
    output logic               intake_scan_close_o,
    output logic               intake_scan_close_bitmap_o,
    output bin_window_t        intake_scan_close_window_o,
    // Counters and status
    output logic               intake_regs_event_o,
    output logic               intake_regs_backward_o,
    output logic               intake_regs_range_o,
    output logic               intake_regs_window_o,
    output logic               intake_regs_held_o,
    output bin_window_t        intake_regs_window_tag_o
);

  localparam int unsigned QueueDepth = 2;
  localparam int unsigned FieldWidth = 9;

  typedef struct packed {
    logic marker;
    logic polarity;
    logic [FieldWidth-1:0] y;
    logic [FieldWidth-1:0] x;
    logic [31:0] timestamp;
  } aer_word_t;

  aer_word_t word;
  aer_word_t head;
  logic head_valid;
  logic queue_full;
  logic accept;
  logic consume;

  logic open_q;
  logic [31:0] start_q;
  logic [31:0] end_q;
  logic [31:0] end_next_q;
  logic settle_q;
  logic fill_bitmap_q;
  bin_window_t window_q;
  logic [31:0] idle_count_q;
  logic [31:0] idle_limit_q;

  logic restart;
  logic run;
  logic bitmap_free;
  logic judge;
  logic [31:0] from_start;
  logic [31:0] from_end;
  logic backward;
  logic past_end;
  logic open_window;
  logic drop_backward;
  logic close_by_word;
  logic bin_word;
  logic idle_cycle;
  logic close_by_idle;
  logic close_window;
  logic in_range;

  assign restart = regs_all_enable_rise_i || regs_all_enable_fall_i || core_bin_clear_i;
  assign run = regs_all_enable_i && !seq_bin_flushing_i && !scan_intake_sweeping_i;

  // Word queue
  assign s_axis_aer_tready_o = run && !queue_full;
  assign accept = s_axis_aer_tvalid_i && s_axis_aer_tready_o;
  assign word = '{
          marker: s_axis_aer_tdata_i[63],
          polarity: s_axis_aer_tdata_i[50],
          y: s_axis_aer_tdata_i[49:41],
          x: s_axis_aer_tdata_i[40:32],
          timestamp: s_axis_aer_tdata_i[31:0]
      };

  esn_fifo #(
      .entry_t(aer_word_t),
      .Depth  (QueueDepth)
  ) u_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (restart),
      .push_i     (accept),
      .push_data_i(word),
      .pop_i      (consume),
      .valid_o    (head_valid),
      .head_o     (head),
      .full_o     (queue_full),
      .count_o    ()
  );

  // Judgement of the head word
  assign bitmap_free = !scan_intake_bitmap_busy_i[fill_bitmap_q];
  assign judge = run && head_valid && bitmap_free && !settle_q;
  assign from_start = head.timestamp - start_q;
  assign from_end = head.timestamp - end_q;
  assign backward = from_start[31];
  assign past_end = !from_start[31] && !from_end[31];

  assign open_window = judge && !open_q;
  assign drop_backward = judge && open_q && backward;
  assign close_by_word = judge && open_q && past_end;
  assign bin_word = open_window || (judge && open_q && !backward && !past_end);
  assign consume = bin_word || drop_backward;

  assign in_range = ({1'b0, head.x} < {2'b0, regs_all_cfg_i.width}) &&
      ({1'b0, head.y} < {2'b0, regs_all_cfg_i.height});

  // Idle timeout, counted while the open window has its bitmap and no word arrives. The limit is
  // taken while the binner is disabled, which is the only time its setting can change.
  assign idle_cycle = run && open_q && bitmap_free && !head_valid && !accept &&
      (regs_all_cfg_i.idle != '0);
  assign close_by_idle = idle_cycle && (idle_count_q == idle_limit_q);
  assign close_window = close_by_word || close_by_idle;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      idle_count_q <= '0;
      idle_limit_q <= '0;
    end else begin
      if (!regs_all_enable_i) begin
        idle_limit_q <= regs_all_cfg_i.idle - 1'b1;
      end
      if (restart || !idle_cycle || close_by_idle) begin
        idle_count_q <= '0;
      end else begin
        idle_count_q <= idle_count_q + 1'b1;
      end
    end
  end

  // Window state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= 1'b0;
      settle_q <= 1'b0;
      fill_bitmap_q <= 1'b0;
      window_q <= '0;
    end else if (restart) begin
      open_q <= 1'b0;
      settle_q <= 1'b0;
      fill_bitmap_q <= 1'b0;
      window_q <= '0;
    end else begin
      settle_q <= close_by_word;
      if (open_window) begin
        open_q <= 1'b1;
      end
      if (close_by_idle) begin
        open_q <= 1'b0;
      end
      if (close_window) begin
        fill_bitmap_q <= !fill_bitmap_q;
        if (window_q.timestep == regs_all_cfg_i.last_timestep) begin
          window_q.timestep <= '0;
          window_q.set <= !window_q.set;
        end else begin
          window_q.timestep <= window_q.timestep + 1'b1;
        end
      end
    end
  end

  // Window bounds. An open sums both ends from the timestamp, so the next word is judged in the
  // following cycle. After a close the end of the following window is summed in the cycle after
  // the end moves, which is why a judgement waits out that cycle.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      start_q <= '0;
      end_q <= '0;
      end_next_q <= '0;
    end else begin
      if (open_window) begin
        start_q <= head.timestamp;
        end_q <= head.timestamp + regs_all_cfg_i.window;
        end_next_q <= head.timestamp + {regs_all_cfg_i.window[30:0], 1'b0};
      end else if (close_by_word) begin
        start_q <= end_q;
        end_q   <= end_next_q;
      end else if (settle_q) begin
        end_next_q <= end_q + regs_all_cfg_i.window;
      end
    end
  end

  // Bit write
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      intake_scan_write_valid_o <= 1'b0;
    end else begin
      intake_scan_write_valid_o <= bin_word && !head.marker && in_range && !restart;
    end
  end

  always_ff @(posedge clk_i) begin
    if (bin_word) begin
      intake_scan_write_bitmap_o <= fill_bitmap_q;
      intake_scan_write_row_o <= head.y[CoordWidth-1:0];
      intake_scan_write_polarity_o <= head.polarity;
      intake_scan_write_col_o <= head.x[CoordWidth-1:0];
    end
  end

  assign intake_scan_close_o = close_window && !restart;
  assign intake_scan_close_bitmap_o = fill_bitmap_q;
  assign intake_scan_close_window_o = window_q;

  assign intake_regs_event_o = bin_word && !head.marker && in_range && !restart;
  assign intake_regs_backward_o = drop_backward && !restart;
  assign intake_regs_range_o = bin_word && !head.marker && !in_range && !restart;
  assign intake_regs_window_o = intake_scan_close_o;
  // HELD is registered, because the close decision comes after the 32-bit subtract. A word that
  // closes a window and then needs a busy bitmap counts as held in the close cycle, so that HELD
  // does not drop for one cycle between two waits of the same word.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      intake_regs_held_o <= 1'b0;
    end else begin
      intake_regs_held_o <= regs_all_enable_i && head_valid && !restart &&
          (!bitmap_free || (close_by_word && scan_intake_bitmap_busy_i[!fill_bitmap_q]));
    end
  end
  assign intake_regs_window_tag_o = window_q;

endmodule
