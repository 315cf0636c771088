// Channel register window

`include "ctr_assert.svh"

module ctr_regs_chan
  import ctr_pkg::*;
(
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic               write_i,
    input  logic        [ 3:0] write_index_i,
    input  logic        [ 3:0] read_index_i,
    input  logic        [31:0] wdata_i,
    output logic        [31:0] rdata_o,
    input  logic               busy_i,
    input  logic               epoch_i,
    input  lock_state_e        lock_i,
    input  generation_t        generation_i,
    output chan_cfg_t          cfg_o,
    output logic               pending_o
);

  // Register indices in the window
  localparam logic [3:0] REG_CTRL = 4'd0;
  localparam logic [3:0] REG_STATUS = 4'd1;
  localparam logic [3:0] REG_PREAMBLE_LO = 4'd2;
  localparam logic [3:0] REG_PREAMBLE_HI = 4'd3;
  localparam logic [3:0] REG_FORMAT = 4'd4;
  localparam logic [3:0] REG_PERIOD = 4'd5;
  localparam logic [3:0] REG_START_LO = 4'd6;
  localparam logic [3:0] REG_START_HI = 4'd7;
  localparam logic [3:0] REG_CENTRE_FREQ = 4'd8;
  localparam logic [3:0] REG_CENTRE_RATE = 4'd9;
  localparam logic [3:0] REG_ACQ = 4'd10;
  localparam logic [3:0] REG_CFAR_THRESHOLD = 4'd11;
  localparam logic [3:0] REG_LOCK = 4'd12;
  localparam logic [3:0] REG_GAIN_TIME = 4'd13;
  localparam logic [3:0] REG_GAIN_FREQ = 4'd14;
  localparam logic [3:0] REG_GAIN_RATE = 4'd15;

  // Reset configuration
  localparam logic [31:0] PERIOD_RESET = 32'd281_250;
  localparam logic [15:0] CFAR_THRESHOLD_RESET = 16'h6000;
  localparam logic [15:0] LOCK_THRESHOLD_RESET = 16'h1E00;
  localparam logic [15:0] GAIN_TIME_RESET = 16'h4000;
  localparam logic [15:0] GAIN_FREQ_RESET = 16'h4000;
  localparam logic [15:0] GAIN_RATE_RESET = 16'h1000;
  localparam logic [7:0] GAIN_JERK_RESET = 8'd128;
  localparam logic [4:0] GAIN_JERK_SHIFT_RESET = 5'd10;

  chan_cfg_t shadow_q;
  chan_cfg_t shadow_d;
  chan_cfg_t active_q;
  logic pending_q;
  logic copy;

  function automatic chan_cfg_t reset_cfg();
    chan_cfg_t cfg;
    cfg = '0;
    cfg.corr.preamble_len = 7'd32;
    cfg.corr.decim = decim_t'(64);
    cfg.corr.offsets = 7'd64;
    cfg.period = PERIOD_RESET;
    cfg.bursts = 3'd1;
    cfg.hypotheses = 5'd1;
    cfg.verify_count = 3'd1;
    cfg.cfar.guard = 3'd2;
    cfg.cfar.ref_log2 = 3'd3;
    cfg.cfar.threshold = CFAR_THRESHOLD_RESET;
    cfg.lock_threshold = LOCK_THRESHOLD_RESET;
    cfg.miss_limit = 4'd4;
    cfg.gain_time = GAIN_TIME_RESET;
    cfg.gain_freq = GAIN_FREQ_RESET;
    cfg.gain_rate = GAIN_RATE_RESET;
    cfg.gain_jerk = GAIN_JERK_RESET;
    cfg.gain_jerk_shift = GAIN_JERK_SHIFT_RESET;
    return cfg;
  endfunction

  // Apply a write to the shadow
  always_comb begin
    shadow_d = shadow_q;
    if (write_i) begin
      unique case (write_index_i)
        REG_CTRL: begin
          shadow_d.enable = wdata_i[0];
          shadow_d.warm   = wdata_i[1];
        end
        REG_PREAMBLE_LO: shadow_d.corr.preamble[31:0] = wdata_i;
        REG_PREAMBLE_HI: shadow_d.corr.preamble[63:32] = wdata_i;
        REG_FORMAT: begin
          shadow_d.corr.preamble_len = wdata_i[6:0];
          shadow_d.corr.decim = wdata_i[16:8];
          shadow_d.corr.offsets = wdata_i[30:24];
        end
        REG_PERIOD: shadow_d.period = wdata_i;
        REG_START_LO: shadow_d.start[31:0] = wdata_i;
        REG_START_HI: shadow_d.start[47:32] = wdata_i[15:0];
        REG_CENTRE_FREQ: shadow_d.centre_freq = wdata_i;
        REG_CENTRE_RATE: shadow_d.centre_rate = wdata_i;
        REG_ACQ: begin
          shadow_d.bursts = wdata_i[2:0];
          shadow_d.hypotheses = wdata_i[12:8];
          shadow_d.verify_count = wdata_i[18:16];
          shadow_d.cfar.guard = wdata_i[22:20];
          shadow_d.cfar.ref_log2 = wdata_i[26:24];
        end
        REG_CFAR_THRESHOLD: shadow_d.cfar.threshold = wdata_i[15:0];
        REG_LOCK: begin
          shadow_d.lock_threshold = wdata_i[15:0];
          shadow_d.miss_limit = wdata_i[19:16];
        end
        REG_GAIN_TIME: shadow_d.gain_time = wdata_i[15:0];
        REG_GAIN_FREQ: shadow_d.gain_freq = wdata_i[15:0];
        REG_GAIN_RATE: begin
          shadow_d.gain_rate = wdata_i[15:0];
          shadow_d.gain_rate_shift = wdata_i[18:16];
          shadow_d.gain_jerk_shift = wdata_i[23:19];
          shadow_d.gain_jerk = wdata_i[31:24];
        end
        default: ;
      endcase
    end
  end

  // Make the shadow active at the epoch or while idle
  // A write in the epoch cycle itself waits for the next epoch, because the
  // tracking bank samples the pending flag in that cycle.
  assign copy = pending_q ? (epoch_i || !busy_i) : (write_i && !busy_i && !epoch_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shadow_q  <= reset_cfg();
      active_q  <= reset_cfg();
      pending_q <= 1'b0;
    end else begin
      if (write_i) begin
        shadow_q <= shadow_d;
      end
      if (copy) begin
        active_q  <= shadow_d;
        pending_q <= 1'b0;
      end else begin
        if (write_i && write_index_i != REG_CTRL) begin
          pending_q <= 1'b1;
        end
        active_q.enable <= shadow_d.enable;
        active_q.warm   <= shadow_d.warm;
      end
    end
  end

  // Read the shadow
  always_comb begin
    rdata_o = '0;
    unique case (read_index_i)
      REG_CTRL: rdata_o = {30'b0, shadow_q.warm, shadow_q.enable};
      REG_STATUS: begin
        rdata_o[1:0] = lock_i;
        rdata_o[7:4] = generation_i;
        rdata_o[8]   = busy_i;
        rdata_o[9]   = pending_q;
      end
      REG_PREAMBLE_LO: rdata_o = shadow_q.corr.preamble[31:0];
      REG_PREAMBLE_HI: rdata_o = shadow_q.corr.preamble[63:32];
      REG_FORMAT: begin
        rdata_o[6:0]   = shadow_q.corr.preamble_len;
        rdata_o[16:8]  = shadow_q.corr.decim;
        rdata_o[30:24] = shadow_q.corr.offsets;
      end
      REG_PERIOD: rdata_o = shadow_q.period;
      REG_START_LO: rdata_o = shadow_q.start[31:0];
      REG_START_HI: rdata_o[15:0] = shadow_q.start[47:32];
      REG_CENTRE_FREQ: rdata_o = shadow_q.centre_freq;
      REG_CENTRE_RATE: rdata_o = shadow_q.centre_rate;
      REG_ACQ: begin
        rdata_o[2:0]   = shadow_q.bursts;
        rdata_o[12:8]  = shadow_q.hypotheses;
        rdata_o[18:16] = shadow_q.verify_count;
        rdata_o[22:20] = shadow_q.cfar.guard;
        rdata_o[26:24] = shadow_q.cfar.ref_log2;
      end
      REG_CFAR_THRESHOLD: rdata_o[15:0] = shadow_q.cfar.threshold;
      REG_LOCK: begin
        rdata_o[15:0]  = shadow_q.lock_threshold;
        rdata_o[19:16] = shadow_q.miss_limit;
      end
      REG_GAIN_TIME: rdata_o[15:0] = shadow_q.gain_time;
      REG_GAIN_FREQ: rdata_o[15:0] = shadow_q.gain_freq;
      REG_GAIN_RATE: begin
        rdata_o[15:0]  = shadow_q.gain_rate;
        rdata_o[18:16] = shadow_q.gain_rate_shift;
        rdata_o[23:19] = shadow_q.gain_jerk_shift;
        rdata_o[31:24] = shadow_q.gain_jerk;
      end
      default: ;
    endcase
  end

  assign cfg_o = active_q;
  assign pending_o = pending_q;

  // Check the copy rules
  // verilator lint_off SYNCASYNCNET
  `CTR_ASSERT(StatusNeverWritten, write_i |-> write_index_i != REG_STATUS)
  `CTR_ASSERT(CopyAtEpochOrIdle, copy |-> epoch_i || !busy_i)
  `CTR_ASSERT(ControlFollowsShadow, active_q.enable == shadow_q.enable)
  `CTR_ASSERT(NothingPendingWhenEqual, !pending_q |-> active_q == shadow_q)
  `CTR_ASSERT(PeriodInRange,
              shadow_q.period >= 32'(PERIOD_MIN) && shadow_q.period <= 32'(PERIOD_MAX))
  `CTR_ASSERT(ReferenceLog2InRange, shadow_q.cfar.ref_log2 <= 3'(CFAR_REF_LOG2_MAX))
  // verilator lint_on SYNCASYNCNET

endmodule
