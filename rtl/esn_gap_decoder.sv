// Gap decoder of one SPU stream.
// Row descriptors arrive in pair order. A broadcast descriptor finds its beats in the beat
// FIFO, a private one fetches them itself through the shared read port. Up to four
// codewords per cycle are cut from a two-beat window and turned into columns over four
// stages, and the columns that can reach an output column enter the three-head FIFO.
module esn_gap_decoder
  import esn_pkg::*;
#(
    parameter int unsigned QueueDepth = 34,
    parameter int unsigned BeatSlots = 4,
    parameter int unsigned OutDepth = 16,
    localparam int unsigned QueueCountWidth = $clog2(QueueDepth + 1),
    localparam int unsigned SlotCountWidth = $clog2(BeatSlots + 1),
    localparam int unsigned OutCountWidth = $clog2(OutDepth + 1)
) (
    input  logic                               clk_i,
    input  logic                               rst_ni,
    input  logic                               clear_i,
    // Layer settings, loaded on the strobe
    input  logic                               settings_load_i,
    input  logic          [CodeWidthWidth-1:0] code_width_i,
    input  logic          [     SizeWidth-1:0] in_width_i,
    input  logic          [     SizeWidth-1:0] out_width_i,
    input  logic          [      PadWidth-1:0] pad_i,
    input  logic                               stride2_i,
    // Row descriptors
    input  logic                               desc_valid_i,
    input  logic                               desc_end_of_pair_i,
    input  logic                               desc_private_i,
    input  logic          [  TileRowWidth-1:0] desc_row_i,
    input  logic          [   KernelWidth-1:0] desc_kernel_col_i,
    input  sbuf_addr_t                         desc_addr_i,
    input  logic          [               6:0] desc_bit_i,
    input  logic          [               7:0] desc_count_i,
    input  logic          [               3:0] desc_beats_i,
    output logic                               desc_ready_o,
    output logic                               private_pending_o,
    output logic          [SlotCountWidth-1:0] beat_credit_o,
    output logic                               starving_o,
    // Private reads
    output logic                               read_valid_o,
    output sbuf_addr_t                         read_addr_o,
    output logic                               read_last_o,
    input  logic                               read_grant_i,
    // Returned beats
    input  logic                               beat_valid_i,
    input  beat_t                              beat_i,
    // Stream
    output stream_entry_t [    IssueWidth-1:0] head_o,
    output logic          [    IssueWidth-1:0] head_valid_o,
    input  logic          [               1:0] pop_i,
    output logic                               error_o
);

  localparam int unsigned Codewords = 4;
  localparam int unsigned GroupWidth = 3;
  localparam int unsigned RelWidth = 10;
  localparam int unsigned ColWidth = 11;
  localparam int unsigned SignedColWidth = 12;
  localparam int unsigned XWidth = 9;
  localparam logic [XWidth-1:0] XLimit = XWidth'(256);

  // Row descriptor as the decode side needs it, and the beats of a private row
  typedef struct packed {
    logic end_of_pair;
    logic is_private;
    logic [TileRowWidth-1:0] row;
    logic [KernelWidth-1:0] kernel_col;
    logic [6:0] bit_offset;
    logic [7:0] count;
    logic [3:0] beats;
  } desc_t;

  typedef struct packed {
    sbuf_addr_t addr;
    logic [3:0] beats;
  } private_t;

  // Layer settings
  // The local copy keeps the layer inputs off the stage 4 drop logic
  typedef struct packed {
    logic [SizeWidth-1:0] in_width;
    logic [SizeWidth-1:0] out_width;
    logic [PadWidth-1:0]  pad;
    logic                 stride2;
  } settings_t;

  settings_t settings_q;

  always_ff @(posedge clk_i) begin
    if (settings_load_i) begin
      settings_q <= '{
          in_width: in_width_i,
          out_width: out_width_i,
          pad: pad_i,
          stride2: stride2_i
      };
    end
  end

  function automatic sbuf_addr_t ring_next(sbuf_addr_t addr);
    return (addr == sbuf_addr_t'(SbufBeats - 1)) ? '0 : addr + 1'b1;
  endfunction

  // Descriptor queue
  // Every row goes into the descriptor queue, and a private row's beats also go into the private
  // queue, which the fetch below empties in order. A private row at the head of the descriptor
  // queue is decoded only once its fetch has started, so its beats come first.
  desc_t desc_push;
  desc_t desc_head;
  logic desc_head_valid;
  logic desc_full;
  logic [QueueCountWidth-1:0] desc_count;
  private_t private_push;
  private_t private_head;
  logic private_head_valid;
  logic private_push_valid;
  logic [QueueCountWidth-1:0] started_q;
  logic fetch_start;
  logic decode_take;
  logic decodable;
  logic row_load;

  assign desc_push = '{
          end_of_pair: desc_end_of_pair_i,
          is_private: desc_private_i && !desc_end_of_pair_i,
          row: desc_row_i,
          kernel_col: desc_kernel_col_i,
          bit_offset: desc_bit_i,
          count: desc_count_i,
          beats: desc_beats_i
      };
  assign private_push = '{addr: desc_addr_i, beats: desc_beats_i};
  assign private_push_valid = desc_valid_i && desc_private_i && !desc_end_of_pair_i;

  esn_fifo_ram #(
      .entry_t(desc_t),
      .Depth  (QueueDepth)
  ) u_desc_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (clear_i),
      .push_i     (desc_valid_i),
      .push_data_i(desc_push),
      .pop_i      (decode_take),
      .valid_o    (desc_head_valid),
      .head_o     (desc_head),
      .full_o     (desc_full),
      .count_o    (desc_count)
  );

  // A private row is also in the descriptor queue, so this queue fills no earlier than that one
  esn_fifo_ram #(
      .entry_t(private_t),
      .Depth  (QueueDepth)
  ) u_private_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (clear_i),
      .push_i     (private_push_valid),
      .push_data_i(private_push),
      .pop_i      (fetch_start),
      .valid_o    (private_head_valid),
      .head_o     (private_head),
      .full_o     (),
      .count_o    ()
  );

  assign decodable = desc_head_valid && (!desc_head.is_private || started_q != '0);

  // Private fetch
  logic fetch_active_q;
  sbuf_addr_t fetch_addr_q;
  logic [3:0] fetch_left_q;
  logic [SlotCountWidth-1:0] beats_used_q;

  // A private row is decodable as soon as its fetch starts, so the decode side can follow the
  // beats of rows longer than the beat FIFO
  assign fetch_start  = private_head_valid && !fetch_active_q;
  assign read_valid_o = fetch_active_q && (beats_used_q < SlotCountWidth'(BeatSlots));
  assign read_addr_o  = fetch_addr_q;
  assign read_last_o  = fetch_left_q == 4'd1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetch_active_q <= 1'b0;
      fetch_addr_q   <= '0;
      fetch_left_q   <= '0;
      started_q      <= '0;
    end else if (clear_i) begin
      fetch_active_q <= 1'b0;
      fetch_addr_q   <= '0;
      fetch_left_q   <= '0;
      started_q      <= '0;
    end else begin
      if (fetch_start) begin
        fetch_active_q <= 1'b1;
        fetch_addr_q   <= private_head.addr;
        fetch_left_q   <= private_head.beats;
      end else if (fetch_active_q && read_grant_i) begin
        fetch_active_q <= fetch_left_q != 4'd1;
        fetch_addr_q   <= ring_next(fetch_addr_q);
        fetch_left_q   <= fetch_left_q - 4'd1;
      end
      started_q <= started_q + QueueCountWidth'(fetch_start) -
          QueueCountWidth'(row_load && desc_head.is_private);
    end
  end

  assign desc_ready_o = !desc_full;
  assign private_pending_o = private_head_valid || fetch_active_q;

  // Beat FIFO and its credits
  beat_t slots_q[BeatSlots];
  logic [SlotCountWidth-1:0] slot_count_q;
  logic [1:0] beat_pops;
  logic [SlotCountWidth-1:0] reserve_beats;

  assign reserve_beats = (desc_valid_i && !desc_end_of_pair_i && !desc_private_i) ?
      SlotCountWidth'(desc_beats_i) : '0;
  assign beat_credit_o = SlotCountWidth'(BeatSlots) - beats_used_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beats_used_q <= '0;
      slot_count_q <= '0;
    end else if (clear_i) begin
      beats_used_q <= '0;
      slot_count_q <= '0;
    end else begin
      beats_used_q <= beats_used_q + reserve_beats + SlotCountWidth'(read_grant_i) -
          SlotCountWidth'(beat_pops);
      slot_count_q <= slot_count_q + SlotCountWidth'(beat_valid_i) - SlotCountWidth'(beat_pops);
    end
  end

  always_ff @(posedge clk_i) begin
    for (int slot = 0; slot < BeatSlots; slot++) begin
      if (slot + int'(beat_pops) < int'(slot_count_q)) begin
        slots_q[slot] <= slots_q[slot+int'(beat_pops)];
      end else if (beat_valid_i && slot == int'(slot_count_q) - int'(beat_pops)) begin
        slots_q[slot] <= beat_i;
      end
    end
  end

  // Current row
  logic cur_valid_q;
  logic cur_first_q;
  logic [TileRowWidth-1:0] cur_row_q;
  logic signed [3:0] cur_pad_kc_q;
  logic [6:0] cur_offset_q;
  logic [7:0] cur_left_q;
  logic [3:0] cur_beats_q;

  logic [7:0] ones;
  logic [5:0] span[Codewords+1];
  logic [GroupWidth-1:0] group_limit;
  logic [GroupWidth-1:0] group_size;
  logic [OutCountWidth:0] out_free;
  logic [7:0] advance;
  logic [7:0] next_left;
  logic group_issue;
  logic eop_issue;
  logic row_done;

  // The code width is fixed for a layer, so its multiples come from flops
  always_ff @(posedge clk_i) begin
    if (settings_load_i) begin
      ones <= 8'hff >> (4'd8 - code_width_i);
      for (int i = 0; i <= Codewords; i++) begin
        span[i] <= 6'(i) * 6'(code_width_i);
      end
    end
  end

  always_comb begin
    group_limit = (cur_left_q < 8'(Codewords)) ? GroupWidth'(cur_left_q) : GroupWidth'(Codewords);
    group_size  = '0;
    if (cur_valid_q && slot_count_q != '0) begin
      if (cur_beats_q >= 4'd2 && slot_count_q < SlotCountWidth'(2)) begin
        for (int i = 1; i <= Codewords; i++) begin
          if (GroupWidth'(i) <= group_limit && 8'(cur_offset_q) + 8'(span[i]) <= 8'd128) begin
            group_size = GroupWidth'(i);
          end
        end
      end else begin
        group_size = group_limit;
      end
    end
    if ((OutCountWidth + 1)'(group_size) > out_free) begin
      group_size = GroupWidth'(out_free);
    end
  end

  assign group_issue = group_size != '0;
  assign advance = 8'(cur_offset_q) + 8'(span[group_size]);
  assign next_left = cur_left_q - 8'(group_size);
  assign row_done = group_issue && next_left == '0;

  // A row that ends part way into a beat frees that beat as well
  assign beat_pops = group_issue ? 2'(advance[7]) + 2'(row_done && advance[6:0] != '0) : 2'd0;

  assign eop_issue = !cur_valid_q && decodable && desc_head.end_of_pair && out_free != '0;
  assign row_load = decodable && !desc_head.end_of_pair && (!cur_valid_q || row_done);
  assign decode_take = eop_issue || row_load;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cur_valid_q <= 1'b0;
      cur_first_q <= 1'b0;
      cur_row_q <= '0;
      cur_pad_kc_q <= '0;
      cur_offset_q <= '0;
      cur_left_q <= '0;
      cur_beats_q <= '0;
    end else if (clear_i) begin
      cur_valid_q <= 1'b0;
      cur_first_q <= 1'b0;
      cur_row_q <= '0;
      cur_pad_kc_q <= '0;
      cur_offset_q <= '0;
      cur_left_q <= '0;
      cur_beats_q <= '0;
    end else if (row_load) begin
      cur_valid_q <= 1'b1;
      cur_first_q <= 1'b1;
      cur_row_q <= desc_head.row;
      cur_pad_kc_q <= $signed({2'b00, settings_q.pad}) - $signed({1'b0, desc_head.kernel_col});
      cur_offset_q <= desc_head.bit_offset;
      cur_left_q <= desc_head.count;
      cur_beats_q <= desc_head.beats;
    end else if (group_issue) begin
      cur_valid_q  <= !row_done;
      cur_first_q  <= 1'b0;
      cur_offset_q <= advance[6:0];
      cur_left_q   <= next_left;
      cur_beats_q  <= cur_beats_q - 4'(beat_pops);
    end
  end

  // Extract
  logic [2*BeatWidth-1:0] window;
  logic [31:0] shifted;
  logic [7:0] codeword[Codewords];

  assign window  = {slots_q[1], slots_q[0]};
  assign shifted = 32'(window >> cur_offset_q);

  always_comb begin
    for (int i = 0; i < Codewords; i++) begin
      codeword[i] = 8'(shifted >> span[i]) & ones;
    end
  end

  logic s1_valid_q;
  logic s1_eop_q;
  logic s1_first_q;
  logic [TileRowWidth-1:0] s1_row_q;
  logic signed [3:0] s1_pad_kc_q;
  logic [GroupWidth-1:0] s1_size_q;
  logic [7:0] s1_codeword_q[Codewords];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
    end else if (clear_i) begin
      s1_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= group_issue || eop_issue;
    end
  end

  always_ff @(posedge clk_i) begin
    if (group_issue || eop_issue) begin
      s1_eop_q <= eop_issue;
      s1_first_q <= cur_first_q;
      s1_row_q <= cur_row_q;
      s1_pad_kc_q <= cur_pad_kc_q;
      s1_size_q <= eop_issue ? GroupWidth'(1) : group_size;
      s1_codeword_q <= codeword;
    end
  end

  // Increments and pairwise sums
  logic [7:0] increment[Codewords];
  logic [Codewords-1:0] spike;

  always_comb begin
    for (int i = 0; i < Codewords; i++) begin
      spike[i] = 1'b0;
      increment[i] = '0;
      if (!s1_eop_q && GroupWidth'(i) < s1_size_q) begin
        spike[i] = s1_codeword_q[i] != ones;
        increment[i] = spike[i] ? s1_codeword_q[i] + 8'd1 : ones;
      end
    end
  end

  logic s2_valid_q;
  logic s2_eop_q;
  logic s2_first_q;
  logic [TileRowWidth-1:0] s2_row_q;
  logic signed [3:0] s2_pad_kc_q;
  logic [GroupWidth-1:0] s2_size_q;
  logic [Codewords-1:0] s2_spike_q;
  logic [7:0] s2_codeword0_q;
  logic [7:0] s2_codeword2_q;
  logic [8:0] s2_sum01_q;
  logic [8:0] s2_rel1_q;
  logic [8:0] s2_sum23_q;
  logic [8:0] s2_tail3_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
    end else if (clear_i) begin
      s2_valid_q <= 1'b0;
    end else begin
      s2_valid_q <= s1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s1_valid_q) begin
      s2_eop_q <= s1_eop_q;
      s2_first_q <= s1_first_q;
      s2_row_q <= s1_row_q;
      s2_pad_kc_q <= s1_pad_kc_q;
      s2_size_q <= s1_size_q;
      s2_spike_q <= spike;
      s2_codeword0_q <= s1_codeword_q[0];
      s2_codeword2_q <= s1_codeword_q[2];
      s2_sum01_q <= 9'(increment[0]) + 9'(increment[1]);
      s2_rel1_q <= 9'(increment[0]) + 9'(s1_codeword_q[1]);
      s2_sum23_q <= 9'(increment[2]) + 9'(increment[3]);
      s2_tail3_q <= 9'(increment[2]) + 9'(s1_codeword_q[3]);
    end
  end

  // Column offsets within the group
  logic s3_valid_q;
  logic s3_eop_q;
  logic s3_first_q;
  logic [TileRowWidth-1:0] s3_row_q;
  logic signed [3:0] s3_pad_kc_q;
  logic [GroupWidth-1:0] s3_size_q;
  logic [Codewords-1:0] s3_spike_q;
  logic [RelWidth-1:0] s3_rel_q[Codewords];
  logic [RelWidth-1:0] s3_total_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s3_valid_q <= 1'b0;
    end else if (clear_i) begin
      s3_valid_q <= 1'b0;
    end else begin
      s3_valid_q <= s2_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s2_valid_q) begin
      s3_eop_q <= s2_eop_q;
      s3_first_q <= s2_first_q;
      s3_row_q <= s2_row_q;
      s3_pad_kc_q <= s2_pad_kc_q;
      s3_size_q <= s2_size_q;
      s3_spike_q <= s2_spike_q;
      s3_rel_q[0] <= RelWidth'(s2_codeword0_q);
      s3_rel_q[1] <= RelWidth'(s2_rel1_q);
      s3_rel_q[2] <= RelWidth'(s2_sum01_q) + RelWidth'(s2_codeword2_q);
      s3_rel_q[3] <= RelWidth'(s2_sum01_q) + RelWidth'(s2_tail3_q);
      s3_total_q <= RelWidth'(s2_sum01_q) + RelWidth'(s2_sum23_q);
    end
  end

  // Absolute columns; x saturates at 256 so long EXT chains never wrap
  logic [  XWidth-1:0] x_q;
  logic [  XWidth-1:0] x_base;
  logic [ColWidth-1:0] x_next;

  assign x_base = s3_first_q ? '0 : x_q;
  assign x_next = ColWidth'(x_base) + ColWidth'(s3_total_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      x_q <= '0;
    end else if (clear_i) begin
      x_q <= '0;
    end else if (s3_valid_q && !s3_eop_q) begin
      x_q <= (x_next > ColWidth'(XLimit)) ? XLimit : x_next[XWidth-1:0];
    end
  end

  logic s4_valid_q;
  logic s4_eop_q;
  logic s4_first_q;
  logic [TileRowWidth-1:0] s4_row_q;
  logic [GroupWidth-1:0] s4_size_q;
  logic [Codewords-1:0] s4_spike_q;
  logic [ColWidth-1:0] s4_col_q[Codewords];
  logic signed [SignedColWidth-1:0] s4_out_col_q[Codewords];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s4_valid_q <= 1'b0;
    end else if (clear_i) begin
      s4_valid_q <= 1'b0;
    end else begin
      s4_valid_q <= s3_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s3_valid_q) begin
      s4_eop_q   <= s3_eop_q;
      s4_first_q <= s3_first_q;
      s4_row_q   <= s3_row_q;
      s4_size_q  <= s3_size_q;
      s4_spike_q <= s3_spike_q;
      for (int i = 0; i < Codewords; i++) begin
        s4_col_q[i] <= ColWidth'(x_base) + ColWidth'(s3_rel_q[i]);
        s4_out_col_q[i] <= $signed(
            {3'b000, x_base}
        ) + $signed(
            {2'b00, s3_rel_q[i]}
        ) + SignedColWidth'(s3_pad_kc_q);
      end
    end
  end

  // Row end check and column drop
  logic dead_q;
  logic dead_base;
  logic [Codewords-1:0] bad;
  logic [Codewords-1:0] keep;
  logic killed;
  logic [SignedColWidth-1:0] out_col;
  stream_entry_t push_entries[Codewords];
  logic [GroupWidth-1:0] push_count;
  logic group_error;

  assign dead_base = s4_first_q ? 1'b0 : dead_q;

  always_comb begin
    killed = dead_base;
    group_error = 1'b0;
    for (int i = 0; i < Codewords; i++) begin
      bad[i] = s4_spike_q[i] && (s4_col_q[i] >= ColWidth'(settings_q.in_width));
      if (bad[i] && !killed) begin
        group_error = 1'b1;
      end
      killed = killed || bad[i];
      out_col = settings_q.stride2 ? (s4_out_col_q[i] >>> 1) : s4_out_col_q[i];
      keep[i] = s4_spike_q[i] && !killed && !s4_out_col_q[i][SignedColWidth-1] &&
          !(settings_q.stride2 && s4_out_col_q[i][0]) &&
          (out_col < SignedColWidth'(settings_q.out_width));
    end
  end

  always_comb begin
    push_count = '0;
    for (int i = 0; i < Codewords; i++) begin
      push_entries[i] = '0;
    end
    if (s4_valid_q && s4_eop_q) begin
      push_entries[0].end_of_pair = 1'b1;
      push_count = GroupWidth'(1);
    end else if (s4_valid_q) begin
      for (int i = 0; i < Codewords; i++) begin
        if (keep[i]) begin
          push_entries[push_count[1:0]].pos.row = s4_row_q;
          push_entries[push_count[1:0]].pos.col = s4_col_q[i][CoordWidth-1:0];
          push_count = push_count + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dead_q  <= 1'b0;
      error_o <= 1'b0;
    end else if (clear_i) begin
      dead_q  <= 1'b0;
      error_o <= 1'b0;
    end else begin
      error_o <= s4_valid_q && !s4_eop_q && group_error;
      if (s4_valid_q && !s4_eop_q) begin
        dead_q <= killed;
      end
    end
  end

  // Output reservation covers every codeword in flight, so the stream FIFO never overflows
  logic [OutCountWidth-1:0] out_count_q;
  logic [OutCountWidth-1:0] reserved_q;
  logic [GroupWidth-1:0] issue_size;
  logic [GroupWidth-1:0] release_size;

  assign issue_size = eop_issue ? GroupWidth'(1) : group_size;
  assign release_size = s4_valid_q ? s4_size_q : '0;
  assign out_free = (OutCountWidth + 1)'(OutDepth) - (OutCountWidth + 1)'(out_count_q) -
      (OutCountWidth + 1)'(reserved_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reserved_q  <= '0;
      out_count_q <= '0;
    end else if (clear_i) begin
      reserved_q  <= '0;
      out_count_q <= '0;
    end else begin
      reserved_q  <= reserved_q + OutCountWidth'(issue_size) - OutCountWidth'(release_size);
      out_count_q <= out_count_q + OutCountWidth'(push_count) - OutCountWidth'(pop_i);
    end
  end

  // Stream FIFO, shifted so the three heads come straight from flops
  // The next contents are prepared for each of the four pop counts, because the pop comes late
  // from the launch's merge. The pop only selects among them.
  localparam int unsigned PopCounts = 4;

  stream_entry_t                               out_q    [OutDepth];
  stream_entry_t [PopCounts-1:0][OutDepth-1:0] out_next;
  logic          [PopCounts-1:0][OutDepth-1:0] out_load;

  always_comb begin
    for (int pop = 0; pop < PopCounts; pop++) begin
      for (int entry = 0; entry < OutDepth; entry++) begin
        out_next[pop][entry] = out_q[entry];
        out_load[pop][entry] = 1'b0;
        if (entry + pop < int'(out_count_q)) begin
          if (pop != 0 && entry + pop < OutDepth) begin
            out_next[pop][entry] = out_q[entry+pop];
            out_load[pop][entry] = 1'b1;
          end
        end else begin
          for (int index = 0; index < Codewords; index++) begin
            if (entry + pop == int'(out_count_q) + index && GroupWidth'(index) < push_count) begin
              out_next[pop][entry] = push_entries[index];
              out_load[pop][entry] = 1'b1;
            end
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int entry = 0; entry < OutDepth; entry++) begin
      if (out_load[pop_i][entry]) begin
        out_q[entry] <= out_next[pop_i][entry];
      end
    end
  end

  // Head valids
  // The launch takes the head valids from flops of their own, prepared for each pop count like
  // the entries. Decoded from out_count_q, they would sit behind that count's fanout to the
  // entry selects, at the start of the loop through the launch back to pop_i.
  logic [PopCounts-1:0][IssueWidth-1:0] head_valid_next;
  logic [IssueWidth-1:0] head_valid_q;

  always_comb begin
    for (int pop = 0; pop < PopCounts; pop++) begin
      for (int head = 0; head < IssueWidth; head++) begin
        head_valid_next[pop][head] = (OutCountWidth + 1)'(out_count_q) +
            (OutCountWidth + 1)'(push_count) > (OutCountWidth + 1)'(head + pop);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_valid_q <= '0;
    end else if (clear_i) begin
      head_valid_q <= '0;
    end else begin
      head_valid_q <= head_valid_next[pop_i];
    end
  end

  always_comb begin
    for (int head = 0; head < IssueWidth; head++) begin
      head_o[head] = out_q[head];
    end
  end

  assign head_valid_o = head_valid_q;

  assign starving_o = !cur_valid_q && desc_count == '0 && !fetch_active_q &&
      reserved_q == '0 && out_count_q == '0;

endmodule
