// Binner registers at 0x100..0x13F: enable, settings, counters and status
module esn_binner_regs
  import esn_pkg::*;
(
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    // Register window
    input  logic                                  regs_bin_write_i,
    input  logic        [$clog2(BinRegWords)-1:0] regs_bin_index_i,
    input  logic        [$clog2(BinRegWords)-1:0] regs_bin_write_index_i,
    input  logic        [                   31:0] regs_bin_wdata_i,
    output logic        [                   31:0] bin_regs_rdata_o,
    // Settings and enable
    output bin_cfg_t                              regs_all_cfg_o,
    output logic                                  regs_all_enable_o,
    output logic                                  regs_all_enable_rise_o,
    output logic                                  regs_all_enable_fall_o,
    // Counter events
    input  logic                                  intake_regs_event_i,
    input  logic                                  intake_regs_backward_i,
    input  logic                                  intake_regs_range_i,
    input  logic                                  intake_regs_window_i,
    input  logic                                  sets_regs_start_i,
    // Status
    input  logic                                  scan_regs_sweeping_i,
    input  logic        [                    1:0] sets_regs_full_i,
    input  logic                                  intake_regs_held_i,
    input  bin_window_t                           intake_regs_window_tag_i
);

  localparam logic [3:0] RegCtrl = 4'h0;
  localparam logic [3:0] RegStatus = 4'h1;
  localparam logic [3:0] RegWindow = 4'h2;
  localparam logic [3:0] RegIdle = 4'h3;
  localparam logic [3:0] RegShape = 4'h4;
  localparam logic [3:0] RegSet0Base = 4'h5;
  localparam logic [3:0] RegSet1Base = 4'h6;
  localparam logic [3:0] RegTStride = 4'h7;
  localparam logic [3:0] RegChain0 = 4'h8;
  localparam logic [3:0] RegChain1 = 4'h9;
  localparam logic [3:0] RegEvents = 4'hA;
  localparam logic [3:0] RegBackward = 4'hB;
  localparam logic [3:0] RegRange = 4'hC;
  localparam logic [3:0] RegWindows = 4'hD;
  localparam logic [3:0] RegStarts = 4'hE;

  localparam int unsigned NumCounters = 5;
  localparam int unsigned CountEvents = 0;
  localparam int unsigned CountBackward = 1;
  localparam int unsigned CountRange = 2;
  localparam int unsigned CountWindows = 3;
  localparam int unsigned CountStarts = 4;

  logic enable_q;
  bin_cfg_t cfg_q;
  logic settings_write;
  logic enable_write;
  logic [NumCounters-1:0][31:0] counter_q;
  logic [NumCounters-1:0] counter_step;
  logic start_step_q;

  assign enable_write   = regs_bin_write_i && (regs_bin_write_index_i == RegCtrl);
  assign settings_write = regs_bin_write_i && !enable_q;

  // Enable
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enable_q <= 1'b0;
    end else if (enable_write) begin
      enable_q <= regs_bin_wdata_i[0];
    end
  end

  assign regs_all_enable_o = enable_q;
  assign regs_all_enable_rise_o = enable_write && regs_bin_wdata_i[0] && !enable_q;
  assign regs_all_enable_fall_o = enable_write && !regs_bin_wdata_i[0] && enable_q;

  // Settings
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfg_q <= '0;
    end else if (settings_write) begin
      unique case (regs_bin_write_index_i)
        RegWindow: cfg_q.window <= regs_bin_wdata_i;
        RegIdle: cfg_q.idle <= regs_bin_wdata_i;
        RegShape: begin
          cfg_q.width <= regs_bin_wdata_i[7:0];
          cfg_q.height <= regs_bin_wdata_i[15:8];
          cfg_q.last_timestep <= regs_bin_wdata_i[20:16];
          cfg_q.code_width <= regs_bin_wdata_i[27:24];
        end
        RegSet0Base: cfg_q.set_base[0] <= {regs_bin_wdata_i[31:4], 4'h0};
        RegSet1Base: cfg_q.set_base[1] <= {regs_bin_wdata_i[31:4], 4'h0};
        RegTStride: cfg_q.t_stride <= {regs_bin_wdata_i[31:4], 4'h0};
        RegChain0: cfg_q.chain_base[0] <= {regs_bin_wdata_i[31:4], 4'h0};
        RegChain1: cfg_q.chain_base[1] <= {regs_bin_wdata_i[31:4], 4'h0};
        default: ;
      endcase
    end
  end

  assign regs_all_cfg_o = cfg_q;

  // Counters, cleared when the binner is enabled
  assign counter_step[CountEvents] = intake_regs_event_i;
  assign counter_step[CountBackward] = intake_regs_backward_i;
  assign counter_step[CountRange] = intake_regs_range_i;
  assign counter_step[CountWindows] = intake_regs_window_i;
  assign counter_step[CountStarts] = start_step_q;

  // A start is counted one cycle after it is taken. The start depends on an APB START in its
  // pready cycle, and the counter's carry chain is too long to follow that in the same cycle.
  // A start taken together with the enable edge is dropped, as the clear would have won.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      start_step_q <= 1'b0;
    end else begin
      start_step_q <= sets_regs_start_i && !regs_all_enable_rise_o;
    end
  end

  for (genvar c = 0; c < NumCounters; c++) begin : gen_counter
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        counter_q[c] <= '0;
      end else if (regs_all_enable_rise_o) begin
        counter_q[c] <= '0;
      end else if (counter_step[c]) begin
        counter_q[c] <= counter_q[c] + 1'b1;
      end
    end
  end

  // Read mux
  always_comb begin
    bin_regs_rdata_o = '0;
    unique case (regs_bin_index_i)
      RegCtrl: bin_regs_rdata_o = 32'(enable_q);
      RegStatus: begin
        bin_regs_rdata_o[0] = scan_regs_sweeping_i;
        bin_regs_rdata_o[2:1] = sets_regs_full_i;
        bin_regs_rdata_o[3] = intake_regs_held_i;
        bin_regs_rdata_o[12:8] = intake_regs_window_tag_i.timestep;
        bin_regs_rdata_o[16] = intake_regs_window_tag_i.set;
      end
      RegWindow: bin_regs_rdata_o = cfg_q.window;
      RegIdle: bin_regs_rdata_o = cfg_q.idle;
      RegShape: begin
        bin_regs_rdata_o[7:0]   = cfg_q.width;
        bin_regs_rdata_o[15:8]  = cfg_q.height;
        bin_regs_rdata_o[20:16] = cfg_q.last_timestep;
        bin_regs_rdata_o[27:24] = cfg_q.code_width;
      end
      RegSet0Base: bin_regs_rdata_o = cfg_q.set_base[0];
      RegSet1Base: bin_regs_rdata_o = cfg_q.set_base[1];
      RegTStride: bin_regs_rdata_o = cfg_q.t_stride;
      RegChain0: bin_regs_rdata_o = cfg_q.chain_base[0];
      RegChain1: bin_regs_rdata_o = cfg_q.chain_base[1];
      RegEvents: bin_regs_rdata_o = counter_q[CountEvents];
      RegBackward: bin_regs_rdata_o = counter_q[CountBackward];
      RegRange: bin_regs_rdata_o = counter_q[CountRange];
      RegWindows: bin_regs_rdata_o = counter_q[CountWindows];
      RegStarts: bin_regs_rdata_o = counter_q[CountStarts];
      default: ;
    endcase
  end

endmodule
