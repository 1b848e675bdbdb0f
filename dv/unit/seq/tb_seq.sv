// Sequencer unit test: descriptor checks, tiling, work order, weight commands and flushes.
// Descriptors and row pointer tables sit in a memory model behind the two read clients;
// the other units are handshake models. Expected work comes from a reference tiler.
module tb_seq;
  import esn_pkg::*;

  localparam int unsigned Seed = 32'h5E90_0003;
  localparam int unsigned WatchdogCycles = 6_000_000;
  localparam int unsigned MaxLayers = 16;
  localparam int unsigned DescWords = 18;
  localparam int unsigned RandomChains = 30;

  // Scenario kinds
  localparam int unsigned InjectNone = 0;
  localparam int unsigned InjectAxiRead = 1;
  localparam int unsigned InjectAxiWrite = 2;
  localparam int unsigned InjectAbort = 3;
  // A write error or an abort of the current layer once the next layer holds a pending error
  localparam int unsigned InjectWriteOverPending = 4;
  localparam int unsigned InjectAbortOverPending = 5;
  // An abort while the next descriptor's request waits for the read client
  localparam int unsigned InjectAbortDescWait = 6;

  // Where an error response is placed around a chain's report
  localparam int unsigned LateNone = 0;
  localparam int unsigned LateFromDescriptor = 1;
  localparam int unsigned LateAtReport = 2;
  localparam int unsigned LateAtSettle = 3;

  logic clk;
  logic rst_n;

  logic start;
  logic abort;
  addr_t chain_base;
  logic busy;
  logic flushing;
  logic done;
  logic error;
  err_code_e error_code;
  addr_t error_addr;
  logic layer_done;
  logic dma_flush;
  logic dma_idle;
  logic dma_writes_pending;
  logic dma_error;
  logic dma_error_write;
  addr_t dma_error_addr;
  logic [1:0] read_held;
  logic held_error;
  addr_t held_error_addr;
  logic all_clear;
  layer_cfg_t cfg;
  logic cfg_load;
  logic [1:0] read_req_valid;
  logic [1:0] read_req_ready;
  dma_req_t [1:0] read_req;
  logic [1:0] read_valid;
  logic read_last;
  beat_t read_data;
  logic mbuf_valid;
  logic mbuf_ready;
  mbuf_load_t mbuf_load;
  logic mbuf_done;
  logic sbuf_valid;
  logic sbuf_ready;
  sbuf_load_t sbuf_load;
  logic sbuf_idle;
  logic [NumGroups-1:0] wcmd_valid;
  logic [NumGroups-1:0] wcmd_ready;
  weight_cmd_t wcmd;
  logic [NumGroups-1:0] wfetch_idle;
  logic alloc_valid;
  logic alloc_ready;
  ctx_job_t alloc_job;
  ctx_slot_t alloc_slot;
  logic [NumTileSlots-1:0] tile_busy;
  logic sched_idle;
  logic [NumGroups-1:0] group_idle;

  esn_seq dut (
      .clk_i                    (clk),
      .rst_ni                   (rst_n),
      .regs_seq_start_i         (start),
      .regs_seq_abort_i         (abort),
      .regs_seq_chain_base_i    (chain_base),
      .seq_regs_busy_o          (busy),
      .seq_regs_flushing_o      (flushing),
      .seq_regs_done_o          (done),
      .seq_regs_error_o         (error),
      .seq_regs_error_code_o    (error_code),
      .seq_regs_error_addr_o    (error_addr),
      .seq_regs_layer_done_o    (layer_done),
      .seq_dma_flush_o          (dma_flush),
      .dma_seq_idle_i           (dma_idle),
      .dma_seq_writes_pending_i (dma_writes_pending),
      .dma_seq_error_i          (dma_error),
      .dma_seq_error_write_i    (dma_error_write),
      .dma_seq_error_addr_i     (dma_error_addr),
      .seq_dma_read_held_o      (read_held),
      .dma_seq_held_error_i     (held_error),
      .dma_seq_held_error_addr_i(held_error_addr),
      .seq_all_clear_o          (all_clear),
      .seq_all_cfg_o            (cfg),
      .seq_all_cfg_load_o       (cfg_load),
      .seq_dma_read_req_valid_o (read_req_valid),
      .dma_seq_read_req_ready_i (read_req_ready),
      .seq_dma_read_req_o       (read_req),
      .dma_seq_read_valid_i     (read_valid),
      .dma_seq_read_last_i      (read_last),
      .dma_seq_read_data_i      (read_data),
      .seq_mbuf_load_valid_o    (mbuf_valid),
      .mbuf_seq_load_ready_i    (mbuf_ready),
      .seq_mbuf_load_o          (mbuf_load),
      .mbuf_seq_load_done_i     (mbuf_done),
      .seq_sbuf_load_valid_o    (sbuf_valid),
      .sbuf_seq_load_ready_i    (sbuf_ready),
      .seq_sbuf_load_o          (sbuf_load),
      .sbuf_seq_idle_i          (sbuf_idle),
      .seq_wfetch_cmd_valid_o   (wcmd_valid),
      .wfetch_seq_cmd_ready_i   (wcmd_ready),
      .seq_wfetch_cmd_o         (wcmd),
      .wfetch_seq_idle_i        (wfetch_idle),
      .seq_sched_alloc_valid_o  (alloc_valid),
      .sched_seq_alloc_ready_i  (alloc_ready),
      .seq_sched_alloc_job_o    (alloc_job),
      .sched_seq_alloc_slot_i   (alloc_slot),
      .sched_seq_tile_busy_i    (tile_busy),
      .sched_seq_idle_i         (sched_idle),
      .group_seq_idle_i         (group_idle)
  );

  esn_bind u_bind ();

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  // ---------------------------------------------------------------------
  // Bookkeeping

  int unsigned cycle;
  int unsigned errors;
  int unsigned checks;

  function automatic void fail(string message);
    errors++;
    if (errors <= 25) $display("ERROR cycle %0d: %s", cycle, message);
  endfunction

  function automatic void expect_true(logic condition, string message);
    checks++;
    if (!condition) fail(message);
  endfunction

  // Memory model, one entry per beat
  beat_t mem[int unsigned];

  function automatic logic [31:0] mem_word(int unsigned byte_addr);
    beat_t beat;
    beat = mem.exists(byte_addr >> 4) ? mem[byte_addr>>4] : '0;
    return beat[((byte_addr>>2)&3)*32+:32];
  endfunction

  task automatic mem_set_word(int unsigned byte_addr, logic [31:0] value);
    beat_t beat;
    beat = mem.exists(byte_addr >> 4) ? mem[byte_addr>>4] : '0;
    beat[((byte_addr>>2)&3)*32+:32] = value;
    mem[byte_addr>>4] = beat;
  endtask

  // ---------------------------------------------------------------------
  // Chain under test: descriptor words and addresses

  int unsigned num_layers;
  int misalign_word;
  logic [31:0] desc[MaxLayers][DescWords];
  int unsigned desc_addr[MaxLayers];
  int unsigned table_fault_pass[MaxLayers];
  int unsigned next_free_addr;

  // Field access as the descriptor table lays it out
  function automatic int unsigned f_in_h(int l);
    return desc[l][0][7:0];
  endfunction
  function automatic int unsigned f_in_w(int l);
    return desc[l][0][15:8];
  endfunction
  function automatic int unsigned f_cin(int l);
    return desc[l][0][25:16];
  endfunction
  function automatic int unsigned f_cout(int l);
    return desc[l][1][9:0];
  endfunction
  function automatic int unsigned f_k(int l);
    return desc[l][1][13:10];
  endfunction
  function automatic int unsigned f_s(int l);
    return desc[l][1][15:14];
  endfunction
  function automatic int unsigned f_p(int l);
    return desc[l][1][18:16];
  endfunction
  function automatic int unsigned f_t(int l);
    return desc[l][1][24:19];
  endfunction
  function automatic int unsigned f_wi(int l);
    return desc[l][2][3:0];
  endfunction
  function automatic int unsigned f_wo(int l);
    return desc[l][2][7:4];
  endfunction
  function automatic int unsigned f_thr(int l);
    return desc[l][2][31:16];
  endfunction
  function automatic logic f_last(int l);
    return desc[l][3][3];
  endfunction
  function automatic int unsigned f_addr(int l, int word);
    return desc[l][word];
  endfunction

  function automatic int out_size(int l, int in_size);
    int span;
    span = in_size + 2 * int'(f_p(l)) - int'(f_k(l));
    if (span < 0) return -1;
    return (span >> (f_s(l) - 1)) + 1;
  endfunction
  function automatic int unsigned h_out(int l);
    return out_size(l, f_in_h(l));
  endfunction
  function automatic int unsigned w_out(int l);
    return out_size(l, f_in_w(l));
  endfunction
  function automatic int unsigned n_ib(int l);
    return (f_cin(l) + 15) / 16;
  endfunction
  function automatic int unsigned n_ob(int l);
    return (f_cout(l) + 15) / 16;
  endfunction
  function automatic int unsigned table_beats(int l);
    return (h_out(l) + 1 + 3) / 4;
  endfunction
  function automatic int unsigned table_addr(int l, int unsigned ob);
    return f_addr(l, 13) + ob * 16 * table_beats(l);
  endfunction
  function automatic int unsigned rowptr(int l, int unsigned ob, int unsigned row);
    return mem_word(table_addr(l, ob) + 4 * row);
  endfunction

  // Descriptor checks in the order of the error table
  function automatic err_code_e expected_desc_error(int l);
    int unsigned k;
    k = f_k(l);
    if (f_in_h(l) < 1 || f_in_h(l) > 128 || f_in_w(l) < 1 || f_in_w(l) > 128) return ErrDescRange;
    if (f_cin(l) < 1 || f_cin(l) > 512 || f_cout(l) < 1 || f_cout(l) > 512) return ErrDescRange;
    if (!(k == 1 || k == 3 || k == 5 || k == 7)) return ErrDescRange;
    if (!(f_s(l) == 1 || f_s(l) == 2)) return ErrDescRange;
    if (f_p(l) > (k - 1) / 2) return ErrDescRange;
    if (f_t(l) < 1 || f_t(l) > 32) return ErrDescRange;
    if (f_wi(l) < 3 || f_wi(l) > 8 || f_wo(l) < 3 || f_wo(l) > 8) return ErrDescRange;
    if (f_thr(l) < 1 || f_thr(l) > 32767) return ErrDescRange;
    if (out_size(l, f_in_h(l)) < 1 || out_size(l, f_in_w(l)) < 1) return ErrDescShape;
    if (out_size(l, f_in_h(l)) > 128 || out_size(l, f_in_w(l)) > 128) return ErrDescShape;
    for (int w = 4; w <= 16; w++) if (desc[l][w][3:0] != 0) return ErrDescAlign;
    if (!f_last(l) && desc[l][17][3:0] != 0) return ErrDescAlign;
    return ErrNone;
  endfunction

  // ---------------------------------------------------------------------
  // Expected work, produced by the reference tiler

  typedef struct packed {
    logic [7:0]  layer;
    logic [31:0] addr;
    logic [11:0] beats;
  } exp_read_t;

  typedef struct packed {
    logic [7:0]  layer;
    logic [31:0] tile;
    mbuf_load_t  load;
  } exp_mbuf_t;

  typedef struct packed {
    logic [7:0] layer;
    logic [31:0] tile;
    ctx_job_t job;
  } exp_alloc_t;

  typedef struct packed {
    logic [7:0] layer;
    logic [31:0] alloc_index;
    logic [NumGroups-1:0][31:0] wcmd_needed;
    sbuf_load_t load;
  } exp_item_t;

  typedef struct packed {
    logic [7:0]  layer;
    weight_cmd_t cmd;
  } exp_wcmd_t;

  exp_read_t exp_reads[$];
  exp_mbuf_t exp_mbufs[$];
  exp_alloc_t exp_allocs[$];
  exp_item_t exp_items[$];
  exp_wcmd_t exp_wcmds[NumGroups][$];
  int unsigned exp_wcmd_total[NumGroups];
  int unsigned exp_tiles;
  int unsigned exp_allocs_total;
  int exp_end_layer;
  err_code_e exp_end_code;
  int unsigned exp_end_addr;
  int unsigned ref_tiles_total;
  int unsigned ref_streamed_layers;
  int unsigned ref_resident_layers;

  // Greedy tiles of one pass, exactly as the processing order states
  task automatic plan_pass(int l, int unsigned pass);
    int unsigned hout;
    int unsigned s;
    int unsigned p;
    int unsigned k;
    int unsigned hin;
    int unsigned win;
    logic [NumGroups-1:0] exists;
    int unsigned r0;
    int unsigned r1;
    int unsigned tile_in_pass;
    int unsigned batch;
    hout = h_out(l);
    s = f_s(l);
    p = f_p(l);
    k = f_k(l);
    hin = f_in_h(l);
    win = f_in_w(l);
    batch = (n_ib(l) * k * k <= 128) ? 1 : BatchContexts;
    for (int g = 0; g < NumGroups; g++) exists[g] = (4 * pass + g) < n_ob(l);

    r0 = 0;
    tile_in_pass = 0;
    while (r0 < hout) begin
      int lo;
      int hi;
      logic last_tile;
      mbuf_load_t mload;
      logic [NumGroups-1:0][EntryCountWidth-1:0] entries;
      logic [NumGroups-1:0][GlobalOrdinalWidth-1:0] base;
      int unsigned first_alloc;

      r1 = r0 + 1;
      while (r1 < hout) begin
        int unsigned cand;
        logic fits;
        int cand_hi;
        int cand_lo;
        cand = r1 + 1;
        fits = (cand - r0) <= 32;
        for (int g = 0; g < NumGroups; g++) begin
          if (exists[g] && rowptr(l, 4 * pass + g, cand) - rowptr(l, 4 * pass + g, r0) > 256)
            fits = 1'b0;
        end
        cand_lo = int'(r0 * s) - int'(p);
        if (cand_lo < 0) cand_lo = 0;
        cand_hi = int'((cand - 1) * s) - int'(p) + int'(k) - 1;
        if (cand_hi > int'(hin) - 1) cand_hi = int'(hin) - 1;
        if ((cand_hi - cand_lo + 1) * int'(win) > 2048) fits = 1'b0;
        if (!fits) break;
        r1 = cand;
      end

      lo = int'(r0 * s) - int'(p);
      if (lo < 0) lo = 0;
      hi = int'((r1 - 1) * s) - int'(p) + int'(k) - 1;
      if (hi > int'(hin) - 1) hi = int'(hin) - 1;
      last_tile = (r1 == hout);
      for (int g = 0; g < NumGroups; g++) begin
        entries[g] = exists[g] ?
            EntryCountWidth'(rowptr(l, 4 * pass + g, r1) - rowptr(l, 4 * pass + g, r0)) : '0;
        base[g] = exists[g] ? GlobalOrdinalWidth'(rowptr(l, 4 * pass + g, r0)) : '0;
      end

      // Resident weights go out once per pass, those of the first pass as soon as the
      // descriptor has passed its checks (planned with the layer)
      if (tile_in_pass == 0 && pass != 0 && n_ib(l) * k * k <= 128) begin
        for (int g = 0; g < NumGroups; g++) begin
          if (exists[g]) begin
            exp_wcmd_t e;
            e.layer = 8'(l);
            e.cmd.ob = BlockWidth'(4 * pass + g);
            e.cmd.ib_first = '0;
            e.cmd.ib_count = (BlockWidth + 1)'(n_ib(l));
            exp_wcmds[g].push_back(e);
            exp_wcmd_total[g]++;
          end
        end
      end

      mload = '0;
      mload.tile_row_first = CoordWidth'(r0);
      mload.tile_rows = (TileRowWidth + 1)'(r1 - r0);
      mload.group_exists = exists;
      for (int g = 0; g < NumGroups; g++) mload.group_ob[g] = BlockWidth'(4 * pass + g);
      mload.group_entries = entries;
      mload.group_ordinal_base = base;
      begin
        exp_mbuf_t e;
        e.layer = 8'(l);
        e.tile  = exp_tiles;
        e.load  = mload;
        exp_mbufs.push_back(e);
      end

      // Batches of up to two timesteps when streamed and of one when resident, ib first, then
      // context
      for (int unsigned t0 = 0; t0 < f_t(l); t0 += batch) begin
        int unsigned contexts;
        contexts = (f_t(l) - t0 >= batch) ? batch : f_t(l) - t0;
        first_alloc = exp_allocs_total;
        for (int unsigned c = 0; c < contexts; c++) begin
          exp_alloc_t e;
          e.layer = 8'(l);
          e.tile = exp_tiles;
          e.job = '0;
          e.job.pass = PassWidth'(pass);
          e.job.tile_row_first = CoordWidth'(r0);
          e.job.tile_rows = (TileRowWidth + 1)'(r1 - r0);
          e.job.window_row_first = CoordWidth'(lo);
          e.job.window_rows = WindowRowWidth'(hi - lo + 1);
          e.job.timestep = TimestepWidth'(t0 + c);
          e.job.first_timestep = (t0 + c == 0);
          e.job.last_timestep = (t0 + c == f_t(l) - 1);
          e.job.last_tile = last_tile;
          e.job.group_exists = exists;
          e.job.group_entries = entries;
          e.job.group_ordinal_base = base;
          exp_allocs.push_back(e);
          exp_allocs_total++;
        end
        for (int unsigned ib = 0; ib < n_ib(l); ib++) begin
          if (n_ib(l) * k * k > 128) begin
            for (int g = 0; g < NumGroups; g++) begin
              if (exists[g] && entries[g] != 0) begin
                exp_wcmd_t e;
                e.layer = 8'(l);
                e.cmd.ob = BlockWidth'(4 * pass + g);
                e.cmd.ib_first = BlockWidth'(ib);
                e.cmd.ib_count = (BlockWidth + 1)'(1);
                exp_wcmds[g].push_back(e);
                exp_wcmd_total[g]++;
              end
            end
          end
          for (int unsigned c = 0; c < contexts; c++) begin
            exp_item_t   e;
            int unsigned t;
            t = t0 + c;
            e.layer = 8'(l);
            e.alloc_index = first_alloc + c;
            for (int g = 0; g < NumGroups; g++) e.wcmd_needed[g] = exp_wcmd_total[g];
            e.load = '0;
            e.load.ib = BlockWidth'(ib);
            e.load.last_ib = (ib == n_ib(l) - 1);
            e.load.release_ib = (c == contexts - 1);
            e.load.release_all = last_tile && (t0 + contexts == f_t(l)) && (ib == n_ib(l) - 1) &&
                (c == contexts - 1);
            e.load.region = f_addr(l, 4) + t * f_addr(l, 5) + ib * f_addr(l, 6);
            e.load.window_row_first = CoordWidth'(lo);
            e.load.window_rows = WindowRowWidth'(hi - lo + 1);
            exp_items.push_back(e);
          end
        end
      end

      exp_tiles++;
      ref_tiles_total++;
      tile_in_pass++;
      r0 = r1;
    end
  endtask

  // A table is good when entries never decrease and a row holds at most W_out entries
  function automatic logic table_good(int l, int unsigned ob);
    for (int unsigned r = 1; r <= h_out(l); r++) begin
      int unsigned a;
      int unsigned b;
      a = rowptr(l, ob, r - 1);
      b = rowptr(l, ob, r);
      if (b < a || b - a > w_out(l)) return 1'b0;
    end
    return 1'b1;
  endfunction

  task automatic plan_chain();
    exp_reads.delete();
    exp_mbufs.delete();
    exp_allocs.delete();
    exp_items.delete();
    for (int g = 0; g < NumGroups; g++) begin
      exp_wcmds[g].delete();
      exp_wcmd_total[g] = wcmd_fired[g];
    end
    exp_tiles = mbuf_loads_accepted;
    exp_allocs_total = alloc_fired;
    exp_end_layer = -1;
    exp_end_code = ErrNone;
    exp_end_addr = 0;
    for (int l = 0; l < int'(num_layers); l++) begin
      err_code_e code;
      code = expected_desc_error(l);
      if (code != ErrNone) begin
        exp_end_layer = l;
        exp_end_code  = code;
        exp_end_addr  = desc_addr[l];
        return;
      end
      if (n_ib(l) * f_k(l) * f_k(l) <= 128) begin
        ref_resident_layers++;
        for (int g = 0; g < NumGroups && g < int'(n_ob(l)); g++) begin
          exp_wcmd_t e;
          e.layer = 8'(l);
          e.cmd.ob = BlockWidth'(g);
          e.cmd.ib_first = '0;
          e.cmd.ib_count = (BlockWidth + 1)'(n_ib(l));
          exp_wcmds[g].push_back(e);
          exp_wcmd_total[g]++;
        end
      end else begin
        ref_streamed_layers++;
      end
      for (int unsigned pass = 0; 4 * pass < n_ob(l); pass++) begin
        logic good;
        good = 1'b1;
        for (int g = 0; g < NumGroups; g++) begin
          if (4 * pass + g < n_ob(l)) begin
            exp_read_t e;
            e.layer = 8'(l);
            e.addr  = table_addr(l, 4 * pass + g);
            e.beats = 12'(table_beats(l));
            exp_reads.push_back(e);
            if (!table_good(l, 4 * pass + g)) good = 1'b0;
          end
        end
        if (!good) begin
          exp_end_layer = l;
          exp_end_code  = ErrMaskTable;
          exp_end_addr  = desc_addr[l];
          return;
        end
        plan_pass(l, pass);
      end
      if (f_last(l)) begin
        exp_end_layer = l;
        exp_end_code  = ErrNone;
        return;
      end
    end
  endtask

  // ---------------------------------------------------------------------
  // Chain construction

  function automatic int unsigned alloc_mem(int unsigned bytes);
    int unsigned a;
    a = next_free_addr;
    next_free_addr += (bytes + 15) & ~32'hF;
    next_free_addr += 32'h100;
    return a;
  endfunction

  // Row pointer tables with a density profile; fault 1 makes a row decrease,
  // fault 2 makes a row longer than W_out
  task automatic write_tables(int l, int unsigned density, int unsigned fault,
                              int unsigned fault_ob);
    int unsigned hout;
    int unsigned wout;
    hout = h_out(l);
    wout = w_out(l);
    for (int unsigned ob = 0; ob < n_ob(l); ob++) begin
      int unsigned total;
      int unsigned fault_row;
      total = 0;
      fault_row = $urandom_range(1, hout);
      for (int unsigned r = 0; r <= hout; r++) begin
        logic [31:0] value;
        value = total;
        if (fault != 0 && ob == fault_ob && r == fault_row) begin
          if (fault == 1 && rowptr(l, ob, r - 1) > 0) value = rowptr(l, ob, r - 1) - 1;
          else value = rowptr(l, ob, r - 1) + wout + 1;
        end
        mem_set_word(table_addr(l, ob) + 4 * r, value);
        if (r < hout) begin
          int unsigned row_entries;
          unique case (density)
            0: row_entries = $urandom_range(0, 3) == 0 ? $urandom_range(0, wout) : 0;
            1: row_entries = $urandom_range(0, wout);
            2: row_entries = wout - $urandom_range(0, wout / 8);
            default: row_entries = $urandom_range(0, 1) ? wout : $urandom_range(0, wout / 4);
          endcase
          total += row_entries;
        end
      end
      // Padding entries after the last row are never checked
      for (int unsigned r = hout + 1; r < 4 * table_beats(l); r++) begin
        mem_set_word(table_addr(l, ob) + 4 * r, $urandom);
      end
    end
  endtask

  typedef struct packed {
    logic [7:0] in_h;
    logic [7:0] in_w;
    logic [9:0] cin;
    logic [9:0] cout;
    logic [3:0] k;
    logic [1:0] s;
    logic [2:0] p;
    logic [5:0] t;
    logic [3:0] wi;
    logic [3:0] wo;
    logic last;
  } shape_t;

  function automatic shape_t random_shape(int unsigned size_class);
    shape_t sh;
    int unsigned kernels[4] = '{1, 3, 5, 7};
    sh.k = 4'(kernels[$urandom_range(0, 3)]);
    sh.s = 2'($urandom_range(1, 2));
    sh.p = 3'($urandom_range(0, (sh.k - 1) / 2));
    unique case (size_class)
      0: begin
        sh.in_h = 8'($urandom_range(1, 12));
        sh.in_w = 8'($urandom_range(1, 12));
      end
      1: begin
        sh.in_h = 8'($urandom_range(8, 48));
        sh.in_w = 8'($urandom_range(8, 64));
      end
      default: begin
        sh.in_h = 8'($urandom_range(64, 128));
        sh.in_w = 8'($urandom_range(64, 128));
      end
    endcase
    // Keep the map at least one kernel wide after padding
    if (sh.in_h + 2 * sh.p < sh.k) sh.in_h = 8'(sh.k);
    if (sh.in_w + 2 * sh.p < sh.k) sh.in_w = 8'(sh.k);
    sh.cin = 10'($urandom_range(0, 3) == 0 ? $urandom_range(129, 512) : $urandom_range(1, 64));
    sh.cout = 10'($urandom_range(0, 2) == 0 ? $urandom_range(65, 160) : $urandom_range(1, 64));
    sh.t = 6'($urandom_range(0, 3) == 0 ? $urandom_range(1, 32) : $urandom_range(1, 5));
    sh.wi = 4'($urandom_range(3, 8));
    sh.wo = 4'($urandom_range(3, 8));
    sh.last = 1'b0;
    // Large maps stay short so that a chain runs in reasonable time
    if (size_class >= 2) begin
      sh.t   = 6'($urandom_range(1, 3));
      sh.cin = 10'($urandom_range(1, 48));
    end
    return sh;
  endfunction

  // Reserved bits and words are filled with garbage when asked, because they are ignored
  task automatic set_layer(int l, shape_t sh, logic garbage);
    for (int w = 0; w < DescWords; w++) desc[l][w] = '0;
    desc[l][0] = {garbage ? 6'($urandom) : 6'd0, sh.cin, sh.in_w, sh.in_h};
    desc[l][1] = {garbage ? 7'($urandom) : 7'd0, sh.t, sh.p, sh.s, sh.k, sh.cout};
    desc[l][2] = {16'($urandom_range(1, 32767)), 8'($urandom), sh.wo, sh.wi};
    desc[l][3] = {garbage ? 28'($urandom) : 28'd0, sh.last, 3'($urandom)};
    for (int w = 4; w <= 17; w++) desc[l][w] = $urandom & 32'hFFFF_FFF0;
    table_fault_pass[l] = 0;
  endtask

  // Places the tables of layer l in memory (word 13) and writes its descriptor
  task automatic place_layer(int l, int unsigned density, int unsigned fault);
    if (expected_desc_error(l) == ErrNone) begin
      desc[l][13] = alloc_mem(n_ob(l) * 16 * table_beats(l));
      write_tables(l, density, fault, $urandom_range(0, n_ob(l) - 1));
    end
  endtask

  task automatic write_chain(logic garbage);
    for (int l = 0; l < int'(num_layers); l++) desc_addr[l] = alloc_mem(128);
    for (int l = 0; l < int'(num_layers); l++) begin
      if (l + 1 < int'(num_layers) && !f_last(l)) desc[l][17] = desc_addr[l+1];
      if (l == 0 && misalign_word >= 4) desc[l][misalign_word] = desc[l][misalign_word] | 32'h8;
      for (int w = 0; w < 32; w++) begin
        logic [31:0] value;
        value = (w < DescWords) ? desc[l][w] : (garbage ? $urandom : 32'h0);
        mem_set_word(desc_addr[l] + 4 * w, value);
      end
    end
  endtask

  // ---------------------------------------------------------------------
  // Unit models, driven at the falling edge

  int unsigned ready_percent;
  int unsigned inject_kind;
  int unsigned inject_after;
  logic inject_armed;
  logic inject_optional;
  logic expect_quiet;
  logic desc_wait_held = 1'b0;
  int unsigned desc_wait_aborts = 0;

  // DMA read path
  typedef struct packed {
    logic client;
    logic [31:0] addr;
    logic [31:0] burst_addr;
    logic last;
    logic [31:0] due;
  } beat_entry_t;
  beat_entry_t read_queue[$];
  int unsigned rowptr_beats_seen;

  // Scheduler model
  logic [NumContexts-1:0] slot_valid;
  ctx_job_t slot_job[NumContexts];
  int unsigned slot_alloc_index[NumContexts];
  int unsigned slot_items[NumContexts];
  int unsigned slot_free_at[NumContexts];
  int unsigned next_slot;
  int unsigned oldest_slot;
  int unsigned alloc_fired;
  int unsigned alloc_slot_of[int unsigned];
  int unsigned slot_items_needed[NumContexts];

  // Other units
  int unsigned mbuf_due;
  logic mbuf_pending;
  int unsigned mbuf_loads_accepted;
  logic tile_slot_of[int unsigned];
  int unsigned sbuf_busy_until;
  int unsigned wfetch_busy_until[NumGroups];
  int unsigned group_busy_until[NumGroups];
  int unsigned writes_until;
  int unsigned wcmd_fired[NumGroups];

  function automatic logic [NumTileSlots-1:0] model_tile_busy();
    logic [NumTileSlots-1:0] busy_slots;
    busy_slots = '0;
    for (int s = 0; s < NumContexts; s++) begin
      if (slot_valid[s]) busy_slots[slot_job[s].tile_slot] = 1'b1;
    end
    return busy_slots;
  endfunction

  function automatic logic chance(int unsigned percent);
    return $urandom_range(0, 99) < percent;
  endfunction

  task automatic reset_models();
    read_queue.delete();
    slot_valid = '0;
    next_slot = 0;
    oldest_slot = 0;
    mbuf_pending = 1'b0;
    sbuf_busy_until = 0;
    writes_until = 0;
    for (int g = 0; g < NumGroups; g++) begin
      wfetch_busy_until[g] = 0;
      group_busy_until[g]  = 0;
    end
  endtask

  always @(negedge clk) begin
    if (rst_n) begin
      // Read requests and returning beats
      for (int c = 0; c < 2; c++) read_req_ready[c] <= !dma_flush && chance(ready_percent);
      if ((inject_armed && inject_kind == InjectAbortDescWait && dut.layer_active_q)
          || desc_wait_held)
        read_req_ready[0] <= 1'b0;
      read_valid <= '0;
      read_last  <= 1'b0;
      read_data  <= {4{$urandom}};
      if (dma_flush) begin
        if (read_queue.size() > 0 && chance(50)) void'(read_queue.pop_front());
      end else if (read_queue.size() > 0 && read_queue[0].due <= cycle && chance(80)) begin
        beat_entry_t b;
        b = read_queue.pop_front();
        read_valid[b.client] <= 1'b1;
        read_last <= b.last;
        read_data <= mem.exists(b.addr >> 4) ? mem[b.addr>>4] : '0;
        if (b.client == 1'b1) begin
          rowptr_beats_seen++;
          if (inject_armed && inject_kind == InjectAxiRead && rowptr_beats_seen >= inject_after) begin
            // The failing beat is not delivered. A read of the next layer reports its error on
            // the held output, as the DMA does, and the chain stops after the current layer.
            read_valid <= '0;
            if (read_held[1]) begin
              held_error <= 1'b1;
              held_error_addr <= b.burst_addr;
              held_errors_injected++;
            end else begin
              dma_error <= 1'b1;
              dma_error_write <= 1'b0;
              dma_error_addr <= b.burst_addr;
            end
            exp_end_addr = b.burst_addr;
            inject_armed = 1'b0;
          end
        end
      end
      dma_idle <= (read_queue.size() == 0);
      dma_writes_pending <= (writes_until > cycle);

      // Other units
      mbuf_ready <= !mbuf_pending && chance(ready_percent);
      mbuf_done <= 1'b0;
      if (mbuf_pending && mbuf_due <= cycle) begin
        mbuf_done <= 1'b1;
        mbuf_pending = 1'b0;
      end
      sbuf_ready <= chance(ready_percent);
      sbuf_idle  <= (sbuf_busy_until <= cycle);
      for (int g = 0; g < NumGroups; g++) begin
        wcmd_ready[g]  <= chance(ready_percent);
        wfetch_idle[g] <= (wfetch_busy_until[g] <= cycle);
        group_idle[g]  <= (group_busy_until[g] <= cycle);
      end

      // Scheduler: free the oldest context once its items are in and its time is up
      if (slot_valid[oldest_slot] && slot_items[oldest_slot] == slot_items_needed[oldest_slot]
          && slot_free_at[oldest_slot] <= cycle) begin
        slot_valid[oldest_slot] = 1'b0;
        oldest_slot = (oldest_slot + 1) % NumContexts;
        writes_until = cycle + $urandom_range(0, 30);
        for (int g = 0; g < NumGroups; g++) group_busy_until[g] = cycle + $urandom_range(0, 40);
      end
      alloc_ready <= !slot_valid[next_slot] && chance(ready_percent);
      alloc_slot  <= ctx_slot_t'(next_slot);
      tile_busy   <= model_tile_busy();
      sched_idle  <= (slot_valid == '0);
    end
  end

  // ---------------------------------------------------------------------
  // Monitors at the rising edge

  int current_layer;
  int read_layer;
  int unsigned early_desc_reads;
  int unsigned held_errors_injected;
  logic chain_running;
  logic chain_ended;
  logic saw_flush;
  logic saw_clear;
  int unsigned clear_cycle;
  int unsigned desc_reads;
  int unsigned layer_tile_count;
  logic last_tile_slot;
  int unsigned layers_completed;
  logic cfg_checked;
  logic cfg_strobed = 1'b0;
  int unsigned cfg_loads;
  int unsigned inject_cycle;
  int unsigned flush_cycles;

  // Monitor state for a chain about to start
  task automatic start_chain_tracking();
    current_layer = 0;
    read_layer = -1;
    chain_running = 1'b1;
    chain_ended = 1'b0;
    saw_flush = 1'b0;
    saw_clear = 1'b0;
    layer_tile_count = 0;
    flush_cycles = 0;
  endtask

  function automatic void cfg_field(int l, string name, longint unsigned actual,
                                    longint unsigned expected);
    checks++;
    if (actual != expected)
      fail($sformatf("layer %0d %s = %0d, expected %0d", l, name, actual, expected));
  endfunction

  // Decoded fields and derived values against the descriptor
  task automatic check_cfg(int l);
    int unsigned k;
    k = f_k(l);
    cfg_field(l, "in_height", cfg.in_height, f_in_h(l));
    cfg_field(l, "in_width", cfg.in_width, f_in_w(l));
    cfg_field(l, "out_height", cfg.out_height, h_out(l));
    cfg_field(l, "out_width", cfg.out_width, w_out(l));
    cfg_field(l, "in_channels", cfg.in_channels, f_cin(l));
    cfg_field(l, "out_channels", cfg.out_channels, f_cout(l));
    cfg_field(l, "in_blocks", cfg.in_blocks, n_ib(l));
    cfg_field(l, "out_blocks", cfg.out_blocks, n_ob(l));
    cfg_field(l, "kernel", cfg.kernel, k);
    cfg_field(l, "kernel_positions", cfg.kernel_positions, k * k);
    cfg_field(l, "stride2", cfg.stride2, f_s(l) == 2);
    cfg_field(l, "pad", cfg.pad, f_p(l));
    cfg_field(l, "timesteps", cfg.timesteps, f_t(l));
    cfg_field(l, "in_code_width", cfg.in_code_width, f_wi(l));
    cfg_field(l, "out_code_width", cfg.out_code_width, f_wo(l));
    cfg_field(l, "in_packet_max", cfg.in_packet_max, 1 + (f_in_w(l) * f_wi(l) + 7) / 8);
    cfg_field(l, "out_packet_max", cfg.out_packet_max, 1 + (w_out(l) * f_wo(l) + 7) / 8);
    cfg_field(l, "leak", cfg.leak, desc[l][2][15:8]);
    cfg_field(l, "threshold", cfg.threshold, desc[l][2][31:16]);
    cfg_field(l, "reset_subtract", cfg.reset_subtract, desc[l][3][0]);
    cfg_field(l, "write_membranes", cfg.write_membranes, desc[l][3][1]);
    cfg_field(l, "classifier", cfg.classifier, desc[l][3][2]);
    cfg_field(l, "last", cfg.last, desc[l][3][3]);
    cfg_field(l, "weights_resident", cfg.weights_resident, n_ib(l) * k * k <= 128);
    cfg_field(l, "in_base", cfg.in_base, desc[l][4]);
    cfg_field(l, "in_t_stride", cfg.in_t_stride, desc[l][5]);
    cfg_field(l, "in_ib_stride", cfg.in_ib_stride, desc[l][6]);
    cfg_field(l, "out_base", cfg.out_base, desc[l][7]);
    cfg_field(l, "out_t_stride", cfg.out_t_stride, desc[l][8]);
    cfg_field(l, "out_ob_stride", cfg.out_ob_stride, desc[l][9]);
    cfg_field(l, "weight_base", cfg.weight_base, desc[l][10]);
    cfg_field(l, "mask_base", cfg.mask_base, desc[l][11]);
    cfg_field(l, "mask_ob_stride", cfg.mask_ob_stride, desc[l][12]);
    cfg_field(l, "rowptr_base", cfg.rowptr_base, desc[l][13]);
    cfg_field(l, "membrane_base", cfg.membrane_base, desc[l][14]);
    cfg_field(l, "membrane_ob_stride", cfg.membrane_ob_stride, desc[l][15]);
    cfg_field(l, "count_base", cfg.count_base, desc[l][16]);
  endtask

  always @(posedge clk) begin
    cycle++;
    if (cycle > WatchdogCycles) begin
      $display("FAIL tb_seq: watchdog at cycle %0d", cycle);
      $fatal(1);
    end
    if (rst_n) begin
      if (dma_error) dma_error <= 1'b0;
      if (held_error) held_error <= 1'b0;

      // Nothing may move between a clear or a descriptor error and the next START
      if (expect_quiet) begin
        if (read_req_valid != '0 || mbuf_valid || sbuf_valid || alloc_valid || wcmd_valid != '0) begin
          fail("request while the sequencer should be idle");
        end
      end

      // Descriptor reads
      // The next layer's descriptor may be read while the current layer drains, once its work
      // has been issued
      if (read_req_valid[0] && read_req_ready[0]) begin
        checks++;
        desc_reads++;
        read_layer++;
        if (read_layer != current_layer) begin
          early_desc_reads++;
          if (read_layer != current_layer + 1) fail("descriptor read two layers ahead");
          if (exp_mbufs.size() > 0 && exp_mbufs[0].layer == current_layer)
            fail("next descriptor read before the current layer's masks were requested");
        end
        if (read_layer < 0 || read_layer >= int'(num_layers)) begin
          fail("descriptor read past the chain");
        end else begin
          if (read_req[0].addr != desc_addr[read_layer] || read_req[0].beats != 8) begin
            fail($sformatf(
                 "descriptor read %08h/%0d, expected %08h/8",
                 read_req[0].addr,
                 read_req[0].beats,
                 desc_addr[read_layer]
                 ));
          end
        end
        for (int b = 0; b < 8; b++) begin
          beat_entry_t e;
          e.client = 1'b0;
          e.addr = read_req[0].addr + 16 * b;
          e.burst_addr = read_req[0].addr;
          e.last = (b == 7);
          e.due = cycle + $urandom_range(2, 30) + b;
          read_queue.push_back(e);
        end
        cfg_checked = 1'b0;
        cfg_strobed = 1'b0;
      end

      // The settings strobe comes once per checked layer, with every field in place, and only
      // after the previous layer has completed
      if (cfg_load) begin
        checks++;
        cfg_loads++;
        if (cfg_strobed) fail("second settings strobe for one descriptor");
        if (read_layer != current_layer) fail("settings strobe before the previous layer ended");
        if (current_layer >= 0 && current_layer < int'(num_layers)) check_cfg(current_layer);
        cfg_strobed = 1'b1;
      end

      // Row pointer reads
      if (read_req_valid[1] && read_req_ready[1]) begin
        checks++;
        if (exp_reads.size() == 0) begin
          fail($sformatf("unexpected row pointer read at %08h", read_req[1].addr));
        end else begin
          exp_read_t e;
          e = exp_reads.pop_front();
          if (e.layer != read_layer || e.addr != read_req[1].addr || e.beats != read_req[1].beats) begin
            fail($sformatf(
                 "row pointer read %08h/%0d, expected %08h/%0d of layer %0d",
                 read_req[1].addr,
                 read_req[1].beats,
                 e.addr,
                 e.beats,
                 e.layer
                 ));
          end
        end
        for (int b = 0; b < int'(read_req[1].beats); b++) begin
          beat_entry_t e;
          e.client = 1'b1;
          e.addr = read_req[1].addr + 16 * b;
          e.burst_addr = read_req[1].addr + 16 * (b & ~15);
          e.last = (b == int'(read_req[1].beats) - 1);
          e.due = cycle + $urandom_range(2, 40) + b;
          read_queue.push_back(e);
        end
      end

      // Mask loads
      if (mbuf_valid && mbuf_ready) begin
        checks++;
        if (mbuf_pending) fail("mask load while the previous one is in progress");
        if (model_tile_busy() & (1 << mbuf_load.tile_slot)) fail("mask load into a busy tile slot");
        if (exp_mbufs.size() == 0) begin
          fail("unexpected mask load");
        end else begin
          exp_mbuf_t e;
          e = exp_mbufs.pop_front();
          if (layer_tile_count > 0 && mbuf_load.tile_slot == last_tile_slot)
            fail("tile slots do not alternate");
          last_tile_slot = mbuf_load.tile_slot;
          layer_tile_count++;
          tile_slot_of[e.tile] = mbuf_load.tile_slot;
          if (e.layer != current_layer || mbuf_load.tile_row_first != e.load.tile_row_first
              || mbuf_load.tile_rows != e.load.tile_rows
              || mbuf_load.group_exists != e.load.group_exists) begin
            fail($sformatf(
                 "mask load rows %0d+%0d exists %b, expected %0d+%0d exists %b",
                 mbuf_load.tile_row_first,
                 mbuf_load.tile_rows,
                 mbuf_load.group_exists,
                 e.load.tile_row_first,
                 e.load.tile_rows,
                 e.load.group_exists
                 ));
          end
          for (int g = 0; g < NumGroups; g++) begin
            if (e.load.group_exists[g] && (mbuf_load.group_ob[g] != e.load.group_ob[g]
                || mbuf_load.group_entries[g] != e.load.group_entries[g]
                || mbuf_load.group_ordinal_base[g] != e.load.group_ordinal_base[g])) begin
              fail($sformatf(
                   "mask load group %0d ob %0d entries %0d base %0d, expected %0d %0d %0d",
                   g,
                   mbuf_load.group_ob[g],
                   mbuf_load.group_entries[g],
                   mbuf_load.group_ordinal_base[g],
                   e.load.group_ob[g],
                   e.load.group_entries[g],
                   e.load.group_ordinal_base[g]
                   ));
            end
          end
        end
        mbuf_pending = 1'b1;
        mbuf_loads_accepted++;
        mbuf_due = cycle + $urandom_range(2, 40);
      end

      // Context allocation
      if (alloc_valid && alloc_ready) begin
        checks++;
        if (exp_allocs.size() == 0) begin
          fail("unexpected allocation");
        end else begin
          exp_alloc_t e;
          ctx_job_t   job;
          e = exp_allocs.pop_front();
          job = alloc_job;
          job.tile_slot = 1'b0;
          if (!tile_slot_of.exists(e.tile)) fail("allocation before the tile's mask load");
          else if (alloc_job.tile_slot != tile_slot_of[e.tile])
            fail("allocation tile slot differs from its mask load");
          for (int g = 0; g < NumGroups; g++) begin
            if (!e.job.group_exists[g]) begin
              job.group_entries[g] = '0;
              job.group_ordinal_base[g] = '0;
            end
          end
          if (e.layer != current_layer || job != e.job) begin
            fail($sformatf(
                 "allocation t=%0d rows %0d+%0d win %0d+%0d, expected t=%0d rows %0d+%0d win %0d+%0d",
                 alloc_job.timestep,
                 alloc_job.tile_row_first,
                 alloc_job.tile_rows,
                 alloc_job.window_row_first,
                 alloc_job.window_rows,
                 e.job.timestep,
                 e.job.tile_row_first,
                 e.job.tile_rows,
                 e.job.window_row_first,
                 e.job.window_rows
                 ));
          end
        end
        if (slot_valid[next_slot]) fail("allocation into a busy slot");
        slot_valid[next_slot] = 1'b1;
        slot_job[next_slot] = alloc_job;
        slot_alloc_index[next_slot] = alloc_fired;
        slot_items[next_slot] = 0;
        slot_items_needed[next_slot] = n_ib(current_layer);
        slot_free_at[next_slot] = cycle + $urandom_range(5, 60) + (chance(3) ? 800 : 0) +
            (inject_kind >= InjectWriteOverPending ? 400 : 0);
        alloc_slot_of[alloc_fired] = next_slot;
        alloc_fired++;
        next_slot = (next_slot + 1) % NumContexts;
      end

      // Weight commands
      for (int g = 0; g < NumGroups; g++) begin
        if (wcmd_valid[g] && wcmd_ready[g]) begin
          checks++;
          if (exp_wcmds[g].size() == 0) begin
            fail($sformatf("unexpected weight command to group %0d", g));
          end else begin
            exp_wcmd_t e;
            e = exp_wcmds[g].pop_front();
            if (e.layer != current_layer || e.cmd != wcmd) begin
              fail($sformatf(
                   "group %0d weight command {%0d,%0d,%0d}, expected {%0d,%0d,%0d}",
                   g,
                   wcmd.ob,
                   wcmd.ib_first,
                   wcmd.ib_count,
                   e.cmd.ob,
                   e.cmd.ib_first,
                   e.cmd.ib_count
                   ));
            end
          end
          wcmd_fired[g]++;
          wfetch_busy_until[g] = cycle + $urandom_range(1, 50);
        end
      end

      // Window loads
      if (sbuf_valid && sbuf_ready) begin
        checks++;
        if (exp_items.size() == 0) begin
          fail("unexpected window load");
        end else begin
          exp_item_t  e;
          sbuf_load_t expected;
          e = exp_items.pop_front();
          expected = e.load;
          if (!alloc_slot_of.exists(e.alloc_index)) begin
            fail("window load before its allocation");
          end else begin
            expected.ctx_slot = ctx_slot_t'(alloc_slot_of[e.alloc_index]);
          end
          for (int g = 0; g < NumGroups; g++) begin
            if (wcmd_fired[g] < e.wcmd_needed[g])
              fail($sformatf("window load ahead of the weight command of group %0d", g));
          end
          if (e.layer != current_layer || sbuf_load != expected) begin
            fail($sformatf(
                 "window ctx %0d ib %0d flags %b%b%b region %08h rows %0d+%0d, expected ctx %0d ib %0d flags %b%b%b region %08h rows %0d+%0d",
                 sbuf_load.ctx_slot,
                 sbuf_load.ib,
                 sbuf_load.last_ib,
                 sbuf_load.release_ib,
                 sbuf_load.release_all,
                 sbuf_load.region,
                 sbuf_load.window_row_first,
                 sbuf_load.window_rows,
                 expected.ctx_slot,
                 expected.ib,
                 expected.last_ib,
                 expected.release_ib,
                 expected.release_all,
                 expected.region,
                 expected.window_row_first,
                 expected.window_rows
                 ));
          end
        end
        if (!slot_valid[sbuf_load.ctx_slot]) fail("window load for a free context");
        slot_items[sbuf_load.ctx_slot]++;
        sbuf_busy_until = cycle + $urandom_range(2, 20);
      end

      // Layer and chain ends
      if (layer_done) begin
        checks++;
        if (!chain_running) fail("layer done outside a chain");
        if (slot_valid != '0 || !sched_idle) fail("layer done with contexts in flight");
        if (group_idle != '1 || !sbuf_idle || wfetch_idle != '1 || dma_writes_pending)
          fail("layer done before the units drained");
        if ((exp_reads.size() > 0 && exp_reads[0].layer == current_layer)
            || (exp_mbufs.size() > 0 && exp_mbufs[0].layer == current_layer)
            || (exp_allocs.size() > 0 && exp_allocs[0].layer == current_layer)
            || (exp_items.size() > 0 && exp_items[0].layer == current_layer)) begin
          fail($sformatf("layer %0d done with work left", current_layer));
        end
        for (int g = 0; g < NumGroups; g++) begin
          if (exp_wcmds[g].size() > 0 && exp_wcmds[g][0].layer == current_layer)
            fail("layer done with weight commands left");
        end
        // The current configuration still holds the completed layer
        check_cfg(current_layer);
        layers_completed++;
        current_layer++;
        layer_tile_count = 0;
      end
      if (done) begin
        checks++;
        if (exp_end_code != ErrNone || current_layer - 1 != exp_end_layer) begin
          fail($sformatf(
               "chain done after layer %0d, expected end at layer %0d with code %0d",
               current_layer - 1,
               exp_end_layer,
               exp_end_code
               ));
        end
        chain_running = 1'b0;
        chain_ended   = 1'b1;
        expect_quiet  = 1'b1;
      end
      if (error && report_watch) begin
        reports_code.push_back(error_code);
        reports_addr.push_back(error_addr);
        saw_flush = 1'b0;
        saw_clear = 1'b0;
        chain_running = 1'b0;
        chain_ended = 1'b1;
        expect_quiet = 1'b1;
      end else if (error) begin
        checks++;
        if (error_code != exp_end_code || error_addr != exp_end_addr) begin
          fail($sformatf(
               "error %0d at %08h, expected %0d at %08h",
               error_code,
               error_addr,
               exp_end_code,
               exp_end_addr
               ));
        end
        if (exp_end_code <= ErrDescAlign && current_layer != exp_end_layer)
          fail("descriptor error on the wrong layer");
        if (exp_end_code >= ErrMaskTable && !saw_clear)
          fail("flush error reported without a clear");
        if (exp_end_code <= ErrDescAlign && exp_reads.size() > 0 && exp_reads[0].layer == current_layer) begin
          fail("descriptor error after a data read of its layer");
        end
        chain_running = 1'b0;
        chain_ended   = 1'b1;
        expect_quiet  = 1'b1;
      end

      // Flush sequence
      if (dma_flush) begin
        saw_flush = 1'b1;
        flush_cycles++;
        if (!flushing) fail("flush without STATUS.FLUSHING");
      end
      // The request found waiting by the abort stays up until the clear
      if (desc_wait_held && dma_flush) begin
        checks++;
        if (!read_req_valid[0]) fail("descriptor request dropped during the flush");
      end
      if (all_clear) desc_wait_held = 1'b0;
      if (all_clear) begin
        checks++;
        if (saw_clear) fail("second clear in one flush");
        if (!saw_flush) fail("clear without a flush");
        saw_clear   = 1'b1;
        clear_cycle = cycle;
        reset_models();
        expect_quiet = 1'b1;
        exp_reads.delete();
        exp_mbufs.delete();
        exp_allocs.delete();
        exp_items.delete();
        for (int g = 0; g < NumGroups; g++) exp_wcmds[g].delete();
      end
      if (saw_clear && busy && cycle > clear_cycle + 4) fail("busy held long after the clear");

      // Injected faults while the layer runs
      if (inject_armed && chain_running && cycle >= inject_cycle && !dma_flush) begin
        if (inject_kind == InjectAxiWrite) begin
          dma_error <= 1'b1;
          dma_error_write <= 1'b1;
          dma_error_addr <= 32'h00C0_FFE0;
          exp_end_code = ErrAxiWrite;
          exp_end_addr = 32'h00C0_FFE0;
          inject_armed = 1'b0;
        end else if (inject_kind == InjectAbort && busy) begin
          abort <= 1'b1;
          exp_end_code = ErrAborted;
          exp_end_addr = 0;
          inject_armed = 1'b0;
        end else if (inject_kind == InjectAbortDescWait && read_req_valid[0] && !read_req_ready[0]
            && dut.layer_active_q) begin
          abort <= 1'b1;
          exp_end_code = ErrAborted;
          exp_end_addr = 0;
          inject_armed = 1'b0;
          desc_wait_held = 1'b1;
          desc_wait_aborts++;
        end else if (inject_kind >= InjectWriteOverPending && dut.pend_valid_q) begin
          // The current layer's own error wins over the held one
          if (inject_kind == InjectWriteOverPending) begin
            dma_error <= 1'b1;
            dma_error_write <= 1'b1;
            dma_error_addr <= 32'h00C0_FFF0;
            exp_end_code = ErrAxiWrite;
            exp_end_addr = 32'h00C0_FFF0;
          end else begin
            abort <= 1'b1;
            exp_end_code = ErrAborted;
            exp_end_addr = 0;
          end
          if (layer_done || current_layer != 0) fail("pending error after the first layer ended");
          inject_armed = 1'b0;
        end
      end else begin
        abort <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------
  // Error responses around a chain's report

  // The DMA reports only its first error response until a clear
  logic dma_latch = 1'b0;

  always @(posedge clk) begin
    if (all_clear) dma_latch <= 1'b0;
    else if (dma_error) dma_latch <= 1'b1;
  end

  logic report_watch = 1'b0;
  err_code_e reports_code[$];
  addr_t reports_addr[$];

  int unsigned late_mode = LateNone;
  int late_offset;
  int late_step;
  logic late_write;
  addr_t late_addr;
  logic late_start = 1'b0;
  logic late_fired = 1'b0;
  logic late_start_done = 1'b0;
  logic start_due = 1'b0;
  logic settle_due = 1'b0;

  // Pulses are driven at the falling edge, so the sequencer takes them at the next rising edge.
  // The last descriptor beat seen here is followed by three check cycles, so the report of a
  // failed descriptor comes three falling edges later.
  always @(negedge clk) begin
    logic fire;
    fire = 1'b0;

    // START in the cycle after the pulse
    if (start_due) begin
      start <= 1'b0;
      start_due = 1'b0;
    end else if (late_start && late_fired && !late_start_done) begin
      start <= 1'b1;
      chain_base <= desc_addr[0];
      start_due = 1'b1;
      late_start_done = 1'b1;
    end

    if (rst_n && !late_fired) begin
      unique case (late_mode)
        LateFromDescriptor: begin
          if (read_valid[0] && read_last) late_step = 0;
          else if (late_step >= 0) late_step++;
          if (late_step == 3 && late_offset >= 0)
            expect_true(error, "descriptor failure not reported three cycles after its last beat");
          fire = (late_step == 3 + late_offset);
        end
        LateAtReport: fire = error;
        LateAtSettle: begin
          fire = settle_due;
          settle_due = all_clear;
        end
        default: ;
      endcase
    end

    if (fire) begin
      dma_error <= 1'b1;
      dma_error_write <= late_write;
      dma_error_addr <= late_addr;
      late_fired = 1'b1;
    end
  end

  // One chain with an error response placed around its report. The chain either fails its
  // descriptor check (kernel 2) or is aborted. The response must never be lost: it stops the
  // chain if it comes first, and otherwise gets a flush and a report of its own.
  task automatic late_error_case(string name, int unsigned mode, int offset, logic write,
                                 logic with_start);
    shape_t sh;
    err_code_e axi_code;
    err_code_e expected_code[$];
    addr_t expected_addr[$];
    int unsigned quiet;
    int unsigned waited;

    num_layers = 1;
    sh = random_shape(0);
    sh.last = 1'b1;
    set_layer(0, sh, 1'b0);
    if (mode == LateFromDescriptor) desc[0][1][13:10] = 4'd2;
    place_layer(0, 1, 0);
    write_chain(1'b0);
    plan_chain();
    ready_percent = 70;
    inject_kind = InjectNone;
    inject_armed = 1'b0;

    axi_code = write ? ErrAxiWrite : ErrAxiRead;
    late_addr = 32'h00BA_D000 + 32'($urandom_range(0, 255)) * 16;
    if (mode == LateFromDescriptor) begin
      if (offset >= 0) begin
        expected_code.push_back(ErrDescRange);
        expected_addr.push_back(desc_addr[0]);
      end
    end else begin
      expected_code.push_back(ErrAborted);
      expected_addr.push_back('0);
    end
    expected_code.push_back(axi_code);
    expected_addr.push_back(late_addr);

    reports_code.delete();
    reports_addr.delete();
    report_watch = 1'b1;
    start_chain_tracking();
    late_offset = offset;
    late_step = -1;
    late_write = write;
    late_start = with_start;
    late_fired = 1'b0;
    late_start_done = 1'b0;
    settle_due = 1'b0;
    late_mode = mode;

    @(negedge clk);
    chain_base <= desc_addr[0];
    start <= 1'b1;
    expect_quiet = 1'b0;
    @(negedge clk);
    start <= 1'b0;
    if (mode != LateFromDescriptor) begin
      repeat ($urandom_range(10, 40)) @(negedge clk);
      expect_true(busy && !flushing, {name, ": chain not running at the abort"});
      abort <= 1'b1;
    end

    // Until the pulse has been given and the block has stayed idle for a while
    quiet = 0;
    waited = 0;
    while ((!late_fired || quiet < 40) && waited < 20000) begin
      @(negedge clk);
      quiet = busy ? 0 : quiet + 1;
      waited++;
    end
    late_mode = LateNone;
    late_start = 1'b0;
    report_watch = 1'b0;

    expect_true(late_fired, {name, ": the error response was never given"});
    expect_true(!busy, {name, ": busy at the end"});
    expect_true(!dma_latch, {name, ": DMA error latch left set with the block idle"});
    checks++;
    if (reports_code.size() != expected_code.size()) begin
      fail($sformatf("%s: %0d reports, expected %0d", name, reports_code.size(),
                     expected_code.size()));
    end
    for (int i = 0; i < reports_code.size() && i < expected_code.size(); i++) begin
      checks++;
      if (reports_code[i] != expected_code[i] || reports_addr[i] != expected_addr[i]) begin
        fail($sformatf("%s: report %0d is %0d at %08h, expected %0d at %08h", name, i,
                       reports_code[i], reports_addr[i], expected_code[i], expected_addr[i]));
      end
    end
    $display("  %-28s %0d reports", name, reports_code.size());
    expect_quiet = 1'b0;
    chain_running = 1'b0;
  endtask

  // ---------------------------------------------------------------------
  // Test sequence

  // Two layers whose second has a table fault or a zero channel count
  task automatic plan_two_layers(int unsigned table_fault, logic zero_channels);
    shape_t sh;
    num_layers = 2;
    sh = random_shape(1);
    set_layer(0, sh, 1'b0);
    place_layer(0, 1, 0);
    sh = random_shape(1);
    sh.cout = 10'($urandom_range(33, 200));
    sh.last = 1'b1;
    set_layer(1, sh, 1'b0);
    if (zero_channels) desc[1][2][31:16] = 16'd0;
    place_layer(1, 1, table_fault);
  endtask

  task automatic run_chain(string name, int unsigned kind, int unsigned ready, logic garbage);
    int unsigned start_cycle;
    write_chain(garbage);
    plan_chain();
    ready_percent = ready;
    inject_kind   = kind;
    inject_armed  = (kind != InjectNone);
    inject_after  = $urandom_range(1, 40);
    if (kind == InjectAxiRead) begin
      int unsigned total;
      total = 0;
      foreach (exp_reads[i]) total += exp_reads[i].beats;
      inject_after = $urandom_range(1, total < 40 ? total : 40);
    end
    inject_cycle = cycle + $urandom_range(5, 300);
    if (kind == InjectAbortDescWait) inject_cycle = cycle;
    rowptr_beats_seen = 0;
    if (kind == InjectAxiRead) begin
      exp_end_code = ErrAxiRead;
    end
    start_chain_tracking();
    @(negedge clk);
    chain_base <= desc_addr[0];
    start <= 1'b1;
    expect_quiet = 1'b0;
    @(negedge clk);
    start <= 1'b0;
    chain_base <= $urandom;
    start_cycle = cycle;
    while (!chain_ended) @(negedge clk);
    @(negedge clk);
    expect_true(!busy, {name, ": busy after the end of the chain"});
    if (!inject_optional) expect_true(!inject_armed, {name, ": the fault was never injected"});
    expect_true(!dma_latch, {name, ": DMA error latch left set"});
    if (exp_end_code >= ErrMaskTable) begin
      expect_true(saw_flush && saw_clear, {name, ": flush and clear missing"});
    end else begin
      expect_true(!saw_flush && !saw_clear, {name, ": flush without an error"});
    end
    // Nothing moves after the end
    repeat (20) @(negedge clk);
    expect_quiet = 1'b0;
    $display("  %-28s end code %0d after %0d cycles (%0d layers, %0d tiles so far)", name,
             exp_end_code, cycle - start_cycle, layers_completed, ref_tiles_total);
    misalign_word = -1;
  endtask

  // One good layer that ends the chain
  task automatic single_layer(shape_t sh, int unsigned density);
    num_layers = 1;
    sh.last = 1'b1;
    set_layer(0, sh, 1'b0);
    place_layer(0, density, 0);
  endtask

  // Two small random layers, the second ending the chain
  task automatic two_small_layers();
    shape_t sh;
    num_layers = 2;
    sh = random_shape(1);
    set_layer(0, sh, 1'b0);
    place_layer(0, 1, 0);
    sh = random_shape(1);
    sh.last = 1'b1;
    set_layer(1, sh, 1'b0);
    place_layer(1, 1, 0);
  endtask

  initial begin
    shape_t sh;
    int unsigned seed_value;
    // SEED moves the stimulus as well as the initial state, and seed 1 keeps the original stimulus
    if (!$value$plusargs("verilator+seed+%d", seed_value)) seed_value = 1;
    void'($urandom(Seed + seed_value - 1));
    errors = 0;
    checks = 0;
    cycle = 0;
    inject_optional = 1'b0;
    next_free_addr = 32'h0001_0000;
    ref_tiles_total = 0;
    ref_streamed_layers = 0;
    ref_resident_layers = 0;
    layers_completed = 0;
    alloc_fired = 0;
    mbuf_loads_accepted = 0;
    misalign_word = -1;
    for (int g = 0; g < NumGroups; g++) wcmd_fired[g] = 0;
    expect_quiet = 1'b1;
    chain_running = 1'b0;
    start = 1'b0;
    abort = 1'b0;
    chain_base = '0;
    dma_error = 1'b0;
    dma_error_write = 1'b0;
    dma_error_addr = '0;
    held_error = 1'b0;
    held_error_addr = '0;
    early_desc_reads = 0;
    held_errors_injected = 0;
    read_req_ready = '0;
    read_valid = '0;
    read_last = 1'b0;
    read_data = '0;
    dma_idle = 1'b1;
    dma_writes_pending = 1'b0;
    mbuf_ready = 1'b0;
    mbuf_done = 1'b0;
    sbuf_ready = 1'b0;
    sbuf_idle = 1'b1;
    wcmd_ready = '0;
    wfetch_idle = '1;
    alloc_ready = 1'b0;
    alloc_slot = '0;
    tile_busy = '0;
    sched_idle = 1'b1;
    group_idle = '1;
    ready_percent = 70;
    reset_models();
    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (3) @(negedge clk);

    // Directed: resident 8 x 8, three timesteps
    sh = '{
        in_h: 8,
        in_w: 8,
        cin: 16,
        cout: 16,
        k: 3,
        s: 1,
        p: 1,
        t: 3,
        wi: 4,
        wo: 4,
        last: 1
    };
    single_layer(sh, 1);
    run_chain("resident 8x8 T=3", InjectNone, 70, 1'b0);

    // Directed: streamed, two passes, the second with one group
    sh = '{
        in_h: 16,
        in_w: 16,
        cin: 512,
        cout: 80,
        k: 3,
        s: 1,
        p: 1,
        t: 2,
        wi: 4,
        wo: 4,
        last: 1
    };
    single_layer(sh, 1);
    run_chain("streamed 512 ch two passes", InjectNone, 70, 1'b0);

    // Directed: window limit with k = 7 on 128 x 128, dense masks
    sh = '{
        in_h: 128,
        in_w: 128,
        cin: 16,
        cout: 64,
        k: 7,
        s: 1,
        p: 3,
        t: 1,
        wi: 8,
        wo: 8,
        last: 1
    };
    single_layer(sh, 2);
    run_chain("k7 128x128 dense", InjectNone, 90, 1'b0);
    single_layer(sh, 0);
    run_chain("k7 128x128 window limit", InjectNone, 90, 1'b0);

    // Directed: stride 2, odd size, five timesteps, sparse masks
    sh = '{
        in_h: 127,
        in_w: 100,
        cin: 48,
        cout: 64,
        k: 5,
        s: 2,
        p: 2,
        t: 5,
        wi: 3,
        wo: 6,
        last: 1
    };
    single_layer(sh, 0);
    run_chain("stride 2 k5 T=5", InjectNone, 60, 1'b1);

    // Directed: 1 x 1 map, k = 1, T = 32
    sh = '{
        in_h: 1,
        in_w: 1,
        cin: 10,
        cout: 10,
        k: 1,
        s: 2,
        p: 0,
        t: 32,
        wi: 3,
        wo: 3,
        last: 1
    };
    single_layer(sh, 1);
    run_chain("1x1 k1 T=32", InjectNone, 70, 1'b0);

    // Directed: rows capped at 32 with empty masks on a tall thin map
    sh = '{
        in_h: 128,
        in_w: 4,
        cin: 16,
        cout: 16,
        k: 3,
        s: 1,
        p: 1,
        t: 1,
        wi: 3,
        wo: 3,
        last: 1
    };
    single_layer(sh, 0);
    run_chain("32-row cap", InjectNone, 70, 1'b0);

    // Descriptor errors, each check alone, as the second layer of a chain
    for (int check = 0; check < 32; check++) begin
      shape_t good;
      good = '{
          in_h: 9,
          in_w: 7,
          cin: 20,
          cout: 20,
          k: 3,
          s: 1,
          p: 1,
          t: 2,
          wi: 4,
          wo: 4,
          last: 0
      };
      num_layers = 2;
      set_layer(0, good, 1'b0);
      good.last = 1'b1;
      set_layer(1, good, 1'b0);
      unique case (check)
        0: desc[1][0][7:0] = 8'd0;
        1: desc[1][0][7:0] = 8'($urandom_range(129, 255));
        2: desc[1][0][15:8] = 8'd0;
        3: desc[1][0][15:8] = 8'($urandom_range(129, 255));
        4: desc[1][0][25:16] = 10'd0;
        5: desc[1][0][25:16] = 10'($urandom_range(513, 1023));
        6: desc[1][1][9:0] = 10'd0;
        7: desc[1][1][9:0] = 10'($urandom_range(513, 1023));
        8: desc[1][1][13:10] = 4'(2 * $urandom_range(0, 7));
        9: desc[1][1][13:10] = 4'(2 * $urandom_range(4, 7) + 1);
        10: desc[1][1][15:14] = 2'(3 * $urandom_range(0, 1));
        11: desc[1][1][18:16] = 3'($urandom_range(2, 7));
        12: desc[1][1][24:19] = 6'd0;
        13: desc[1][1][24:19] = 6'($urandom_range(33, 63));
        14:
        desc[1][2][3:0] = 4'($urandom_range(0, 1) ? $urandom_range(0, 2) : $urandom_range(9, 15));
        15:
        desc[1][2][7:4] = 4'($urandom_range(0, 1) ? $urandom_range(0, 2) : $urandom_range(9, 15));
        16: desc[1][2][31:16] = 16'd0;
        17: desc[1][2][31:16] = 16'($urandom_range(32768, 65535));
        18: begin
          // H + 2p < k
          desc[1][0][7:0]   = 8'd1;
          desc[1][1][13:10] = 4'd7;
          desc[1][1][18:16] = 3'd2;
        end
        19: begin
          // W + 2p < k
          desc[1][0][15:8]  = 8'd2;
          desc[1][1][13:10] = 4'd5;
          desc[1][1][18:16] = 3'd1;
        end
        20: desc[1][1][18:16] = 3'd2;
        31: begin
          // A misaligned next pointer on the last layer is ignored
          desc[1][17] = 32'h0000_1234;
        end
        default: desc[1][4+(check-21)] = desc[1][4+(check-21)] | 32'($urandom_range(1, 15));
      endcase
      if (check == 20) desc[1][1][13:10] = 4'd3;
      place_layer(0, 1, 0);
      place_layer(1, 1, 0);
      run_chain($sformatf("descriptor check %0d", check), InjectNone, 80, 1'b1);
      if (check != 31)
        expect_true(exp_end_code inside {ErrDescRange, ErrDescShape, ErrDescAlign},
                    "descriptor case is legal");
    end
    begin
      // Alignment of every address word of a layer that is not the last, including next
      for (int word = 4; word <= 17; word++) begin
        shape_t good;
        good = '{
            in_h: 5,
            in_w: 6,
            cin: 16,
            cout: 17,
            k: 1,
            s: 1,
            p: 0,
            t: 1,
            wi: 3,
            wo: 3,
            last: 0
        };
        num_layers = 2;
        set_layer(0, good, 1'b0);
        good.last = 1'b1;
        set_layer(1, good, 1'b0);
        place_layer(0, 1, 0);
        place_layer(1, 1, 0);
        misalign_word = word;
        run_chain($sformatf("alignment of word %0d", word), InjectNone, 80, 1'b0);
        expect_true(exp_end_code == ErrDescAlign && exp_end_layer == 0, "alignment case");
      end
    end

    // Bad row pointer tables: a decreasing row and a row longer than W_out
    for (int fault = 1; fault <= 2; fault++) begin
      for (int repeat_index = 0; repeat_index < 3; repeat_index++) begin
        num_layers = 1;
        sh = random_shape(1);
        sh.cout = 10'($urandom_range(33, 200));
        sh.last = 1'b1;
        set_layer(0, sh, 1'b0);
        place_layer(0, 1, fault);
        run_chain($sformatf("table fault %0d", fault), InjectNone, 70, 1'b0);
        expect_true(exp_end_code == ErrMaskTable, "table fault planned");
      end
    end

    // The same faults in the second layer's tables, found while the first layer drains
    for (int fault = 1; fault <= 2; fault++) begin
      for (int repeat_index = 0; repeat_index < 2; repeat_index++) begin
        plan_two_layers(fault, 1'b0);
        run_chain($sformatf("next layer table fault %0d", fault), InjectNone, 70, 1'b0);
        expect_true(exp_end_code == ErrMaskTable && exp_end_layer == 1, "next table fault planned");
        expect_true(current_layer == 1,
                    "first layer completed before the next layer's table fault");
      end
    end

    // A write error or an abort of the first layer while the second holds a table fault or a
    // failed descriptor check
    // A short first layer can end before the held error appears, which is a plain chain with a
    // failing second layer, so each case is drawn again until the error is injected over it
    for (int kind = InjectWriteOverPending; kind <= InjectAbortOverPending; kind++) begin
      for (int fault = 0; fault <= 1; fault++) begin
        int unsigned attempts;
        attempts = 0;
        inject_optional = 1'b1;
        do begin
          plan_two_layers(fault == 0 ? 1 : 0, fault == 1);
          run_chain($sformatf("current error over pending %0d/%0d", kind, fault), kind, 70, 1'b0);
          attempts++;
        end while (inject_armed && attempts < 8);
        inject_optional = 1'b0;
        expect_true(
            !inject_armed, $sformatf(
            "current error over pending %0d/%0d: no held error in %0d chains", kind, fault, attempts
            ));
      end
    end

    // Flushes: AXI read and write errors and aborts in the middle of a layer
    for (int kind = InjectAxiRead; kind <= InjectAbort; kind++) begin
      for (int repeat_index = 0; repeat_index < 3; repeat_index++) begin
        two_small_layers();
        run_chain($sformatf("flush kind %0d", kind), kind, 70, 1'b0);
      end
      // A normal chain after the flush
      sh = random_shape(0);
      single_layer(sh, 1);
      run_chain("chain after flush", InjectNone, 70, 1'b0);
    end

    // An abort while the second layer's descriptor request waits for the client
    for (int repeat_index = 0; repeat_index < 3; repeat_index++) begin
      two_small_layers();
      run_chain("abort in a waiting descriptor request", InjectAbortDescWait, 70, 1'b0);
    end
    if (desc_wait_aborts != 3)
      fail($sformatf("%0d of 3 aborts met a waiting descriptor request", desc_wait_aborts));
    sh = random_shape(0);
    single_layer(sh, 1);
    run_chain("chain after an abort in the request", InjectNone, 70, 1'b0);

    // Error responses around a chain's report: before, in and after the report of a failed
    // descriptor, with a START in the cycle after, and in the last two cycles of a flush
    for (int offset = -3; offset <= 2; offset++) begin
      for (int write = 0; write <= 1; write++) begin
        late_error_case($sformatf("report %0d, %0s error", offset, write ? "write" : "read"),
                        LateFromDescriptor, offset, write[0], 1'b0);
      end
    end
    late_error_case("report 0, START after", LateFromDescriptor, 0, 1'b1, 1'b1);
    late_error_case("abort report", LateAtReport, 0, 1'b1, 1'b0);
    late_error_case("abort settle", LateAtSettle, 0, 1'b1, 1'b0);
    sh = random_shape(0);
    single_layer(sh, 1);
    run_chain("chain after late errors", InjectNone, 70, 1'b0);

    // Random chains of random layers
    for (int chain = 0; chain < int'(RandomChains); chain++) begin
      num_layers = $urandom_range(1, 4);
      for (int l = 0; l < int'(num_layers); l++) begin
        sh = random_shape($urandom_range(0, 5) == 0 ? 2 : $urandom_range(0, 1));
        sh.last = (l == int'(num_layers) - 1);
        set_layer(l, sh, chance(30));
        place_layer(l, $urandom_range(0, 3), 0);
      end
      run_chain($sformatf("random chain %0d", chain), InjectNone, $urandom_range(30, 100), chance(30
                ));
    end

    if (cfg_loads < layers_completed)
      fail($sformatf("%0d settings strobes for %0d layers", cfg_loads, layers_completed));
    if (early_desc_reads == 0) fail("no descriptor was read while a layer drained");
    $display("  %0d descriptors read while the previous layer drained, %0d held read errors",
             early_desc_reads, held_errors_injected);
    if (errors == 0 && layers_completed > 0) begin
      $display(
          "PASS tb_seq: seed %0d, %0d checks, %0d layers, %0d tiles (%0d resident, %0d streamed layers)",
          seed_value, checks, layers_completed, ref_tiles_total, ref_resident_layers,
          ref_streamed_layers);
      $finish;
    end else begin
      $display("FAIL tb_seq: %0d errors in %0d checks", errors, checks);
      $fatal(1);
    end
  end

endmodule
