// Tracking bank propagation

`include "ctr_assert.svh"

module ctr_track_prop
  import ctr_pkg::*;
  import ctr_track_pkg::*;
(
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  chan_cfg_t    [NUM_CHANNELS-1:0] chan_cfg_i,
    input  logic         [            31:0] carrier_const_i,
    input  logic                            in_valid_i,
    input  track_token_t                    in_token_i,
    output logic                            out_valid_o,
    output track_token_t                    out_token_o
);

  // Tokens and configuration words are read a few fields at a stage, and synthesis
  // removes the flops of fields that no later stage reads.
  // verilator lint_off UNUSEDSIGNAL

  function automatic int unsigned max2(int unsigned a, int unsigned b);
    return (a > b) ? a : b;
  endfunction

  // Multiplier latencies, one more where a multiplexer feeds the operands
  localparam int unsigned LA = ADD_LATENCY;
  localparam int unsigned L_THIRD = mult_latency(32, 17);
  localparam int unsigned L_FS = mult_latency(FREQ_W, STEP_W);
  localparam int unsigned L_SPAN = mult_latency(8, 10) + 1;
  localparam int unsigned L_ADV = mult_latency(34, STEP_W) + 1;
  localparam int unsigned L_CUBE = mult_latency(34, STEP_SQUARE_W);
  localparam int unsigned L_DELAY = mult_latency(52, 32);
  localparam int unsigned L_SLOPE = mult_latency(32, 32) + 1;
  localparam int unsigned L_GUARD = mult_latency(8, 10);

  // Stage s is computed from register s - 1, and a unit started from register s
  // delivers its output to stage s + latency + 1
  localparam int unsigned ST_SEL = 1;
  localparam int unsigned ST_TWICE = ST_SEL + 1;
  localparam int unsigned ST_DUE = ST_TWICE + 1;
  localparam int unsigned ST_RNEXT = ST_TWICE + 1;
  localparam int unsigned ST_LIMITS = ST_SEL + LA + 1;
  localparam int unsigned ST_SPAN = ST_SEL + L_SPAN + 1;
  localparam int unsigned ST_OFFSET = ST_SPAN + 1;
  localparam int unsigned ST_GUARD = ST_SEL + 1;
  localparam int unsigned ST_GUARD_SPAN = ST_GUARD + L_GUARD + 1;
  localparam int unsigned LAUNCH_GUARD = max2(ST_LIMITS, ST_GUARD_SPAN);
  localparam int unsigned ST_GUARDED = LAUNCH_GUARD + LA + 1;
  localparam int unsigned ST_ADV = ST_TWICE + L_ADV + 1;
  localparam int unsigned ST_FSUM = ST_ADV + LA + 1;
  localparam int unsigned ST_FNEXT = ST_FSUM + 1;
  localparam int unsigned LAUNCH_CUBIC = ST_SEL + L_THIRD;
  localparam int unsigned LAUNCH_CUBE = LAUNCH_CUBIC + LA;
  localparam int unsigned ST_CUBE = LAUNCH_CUBE + L_CUBE + 1;
  localparam int unsigned ST_LINEAR = ST_SEL + L_FS + 1;
  localparam int unsigned LAUNCH_PHI = max2(ST_CUBE, ST_LINEAR);
  localparam int unsigned ST_PHI = LAUNCH_PHI + LA + 1;
  localparam int unsigned ST_DELAY = ST_PHI + L_DELAY + 1;
  localparam int unsigned LAUNCH_TNEXT = max2(ST_DELAY, ST_LIMITS);
  localparam int unsigned ST_TNEXT = LAUNCH_TNEXT + LA + 1;
  localparam int unsigned LAUNCH_START = max2(ST_TNEXT, ST_OFFSET);
  localparam int unsigned ST_START_DT = LAUNCH_START + 1;
  localparam int unsigned ST_START = LAUNCH_START + LA + 1;
  localparam int unsigned ST_CHECK = ST_START + LA + 1;
  localparam int unsigned ST_SLOPE = ST_START + L_SLOPE + 1;
  localparam int unsigned LAUNCH_FINAL = max2(ST_SLOPE, ST_FNEXT);
  localparam int unsigned ST_FINAL = LAUNCH_FINAL + LA + 1;
  localparam int unsigned LAST = max2(ST_FINAL, ST_CHECK);

  if (ST_GUARDED > ST_START) begin : g_stage_check
    $error("ctr_track_prop: guarded limit comes after the settling check");
  end


  logic         valid_q[LAST+1];
  track_token_t tok_q  [LAST+1];
  track_token_t tok_d  [LAST+1];

  assign valid_q[0] = in_valid_i;
  assign tok_q[0]   = in_token_i;

  function automatic logic signed [31:0] sat32(input logic signed [63:0] value);
    if (value > 64'sh7fff_ffff) begin
      return 32'sh7fff_ffff;
    end else if (value < -64'sh8000_0000) begin
      return -32'sh8000_0000;
    end
    return value[31:0];
  endfunction

  // Step a window count unless its pass was held
  // Synthesis folds a conditional increment into a carry chain that starts at the
  // late condition, so the count steps in two 16-bit halves.
  function automatic seq_t step_seq(input seq_t value, input logic step);
    logic [15:0] low;
    logic [15:0] high;
    low  = value[15:0] + 16'(step);
    high = value[31:16] + 16'(step && value[15:0] == 16'hFFFF);
    return {high, low};
  endfunction

  // Limit a sum that is one or two bits wider than its result
  function automatic logic signed [31:0] limit33(input logic signed [32:0] value);
    if (value[32] != value[31]) begin
      return value[32] ? -32'sh8000_0000 : 32'sh7fff_ffff;
    end
    return value[31:0];
  endfunction

  function automatic freq_t limit50(input logic signed [FREQ_W+1:0] value);
    if (value[FREQ_W+1:FREQ_W-1] != '0 && value[FREQ_W+1:FREQ_W-1] != '1) begin
      return value[FREQ_W+1] ? {1'b1, {(FREQ_W - 1) {1'b0}}} : {1'b0, {(FREQ_W - 1) {1'b1}}};
    end
    return value[FREQ_W-1:0];
  endfunction

  // Configuration of the token's channel, padded to every channel number
  chan_cfg_t [2**$bits(channel_t)-1:0] cfg_pad;
  chan_cfg_t                           cfg_sel;
  chan_cfg_t                           cfg_span;

  assign cfg_pad  = $bits(cfg_pad)'(chan_cfg_i);
  assign cfg_sel  = cfg_pad[tok_q[ST_SEL-1].channel];
  assign cfg_span = cfg_pad[tok_q[ST_SEL].channel];

  // Propagation multipliers
  logic signed [        STEP_W-1:0] step_sel;
  logic signed [        STEP_W-1:0] step_twice;
  logic signed [              48:0] third_product;
  logic signed [              33:0] cubic;
  logic signed [              66:0] advance_product;
  logic signed [              80:0] linear_product;
  logic signed [              17:0] span_product;
  logic signed [STEP_SQUARE_W+33:0] cube_product;
  logic signed [              83:0] delay_product;
  logic signed [              63:0] epoch_slope_product;
  logic signed [              63:0] start_slope_product;
  logic signed [              17:0] guard_product;

  assign step_sel   = $signed({1'b0, tok_q[ST_SEL].step});
  assign step_twice = $signed({1'b0, tok_q[ST_TWICE].step});

  ctr_mult #(
      .A_W          (32),
      .B_W          (17),
      .LATENCY      (L_THIRD),
      .SPLIT_PRODUCT(1'b1)
  ) u_mult_third (
      .clk_i(clk_i),
      .a_i  (tok_q[ST_SEL].prop_jerk),
      .b_i  (17'(THIRD)),
      .p_o  (third_product)
  );

  ctr_mult #(
      .A_W          (FREQ_W),
      .B_W          (STEP_W),
      .LATENCY      (L_FS),
      .SPLIT_PRODUCT(1'b1)
  ) u_mult_linear (
      .clk_i(clk_i),
      .a_i  (tok_q[ST_SEL].prop_freq),
      .b_i  (step_sel),
      .p_o  (linear_product)
  );

  ctr_mult #(
      .A_W          (8),
      .B_W          (10),
      .LATENCY      (L_SPAN),
      .SPLIT_PRODUCT(1'b1)
  ) u_mult_span (
      .clk_i(clk_i),
      .a_i  ($signed({2'b00, cfg_span.corr.offsets[6:1]})),
      .b_i  ($signed({1'b0, cfg_span.corr.decim})),
      .p_o  (span_product)
  );

  ctr_mult #(
      .A_W          (34),
      .B_W          (STEP_W),
      .LATENCY      (L_ADV),
      .SPLIT_PRODUCT(1'b1)
  ) u_mult_advance (
      .clk_i(clk_i),
      .a_i  (tok_q[ST_TWICE].rate_twice),
      .b_i  (step_twice),
      .p_o  (advance_product)
  );

  ctr_mult #(
      .A_W          (8),
      .B_W          (10),
      .LATENCY      (L_GUARD),
      .SPLIT_PRODUCT(1'b1)
  ) u_mult_guard (
      .clk_i(clk_i),
      .a_i  ($signed({2'b00, tok_q[ST_GUARD].guard})),
      .b_i  ($signed({1'b0, tok_q[ST_GUARD].decim})),
      .p_o  (guard_product)
  );

  // Add the third of the jerk to the rate
  ctr_track_add #(
      .WIDTH(34)
  ) u_add_cubic (
      .clk_i  (clk_i),
      .a_i    (34'(tok_q[LAUNCH_CUBIC].prop_rate)),
      .b_i    (34'(third_product >>> 16)),
      .carry_i(1'b0),
      .sum_o  (cubic)
  );

  ctr_mult #(
      .A_W          (34),
      .B_W          (STEP_SQUARE_W),
      .LATENCY      (L_CUBE),
      .SPLIT_PRODUCT(1'b1)
  ) u_mult_cube (
      .clk_i(clk_i),
      .a_i  (cubic),
      .b_i  ($signed(tok_q[LAUNCH_CUBE].step_square)),
      .p_o  (cube_product)
  );

  ctr_mult #(
      .A_W          (52),
      .B_W          (32),
      .LATENCY      (L_DELAY),
      .SPLIT_PRODUCT(1'b1)
  ) u_mult_delay (
      .clk_i(clk_i),
      .a_i  (tok_q[ST_PHI].phi),
      .b_i  (carrier_const_i),
      .p_o  (delay_product)
  );

  ctr_mult #(
      .A_W          (32),
      .B_W          (32),
      .LATENCY      (L_SLOPE),
      .SPLIT_PRODUCT(1'b1)
  ) u_mult_epoch_slope (
      .clk_i(clk_i),
      .a_i  (tok_q[ST_START].rate_next),
      .b_i  (sat32(64'(tok_q[ST_START].epoch_dt))),
      .p_o  (epoch_slope_product)
  );

  ctr_mult #(
      .A_W          (32),
      .B_W          (32),
      .LATENCY      (L_SLOPE),
      .SPLIT_PRODUCT(1'b1)
  ) u_mult_start_slope (
      .clk_i(clk_i),
      .a_i  (tok_q[ST_START].rate_next),
      .b_i  (tok_q[ST_START].start_dt),
      .p_o  (start_slope_product)
  );

  // Rate terms: twice the rate plus the jerk, and the next rate
  logic [33:0] twice_rate;
  logic [32:0] next_rate;

  ctr_track_sum #(
      .WIDTH(34)
  ) u_sum_twice (
      .a_i    (34'(tok_q[ST_TWICE-1].prop_rate) <<< 1),
      .b_i    (34'(tok_q[ST_TWICE-1].prop_jerk)),
      .carry_i(1'b0),
      .sum_o  (twice_rate)
  );

  ctr_track_sum #(
      .WIDTH(33)
  ) u_sum_rate (
      .a_i    (33'(tok_q[ST_TWICE-1].prop_rate)),
      .b_i    (33'(tok_q[ST_TWICE-1].prop_jerk)),
      .carry_i(1'b0),
      .sum_o  (next_rate)
  );

  // Propagation adders
  toa_t                toa_step;
  sample_time_t        earliest;
  sample_time_t        guarded;
  sample_time_t        handoff_limit;
  toa_t                outstanding_half;
  logic         [49:0] freq_advanced;
  logic         [51:0] phi;
  toa_t                toa_next;
  toa_t                start_toa;
  toa_t                beyond_diff;
  sample_time_t        epoch_diff;
  sample_time_t        reach_diff;
  sample_time_t        handoff_diff;
  freq_t               epoch_freq;
  freq_t               start_freq;

  ctr_track_add #(
      .WIDTH(TOA_W)
  ) u_add_toa_step (
      .clk_i  (clk_i),
      .a_i    (tok_q[ST_SEL].prop_toa),
      .b_i    ({16'd0, tok_q[ST_SEL].step, 6'd0}),
      .carry_i(1'b0),
      .sum_o  (toa_step)
  );

  ctr_track_add #(
      .WIDTH(TIME_W)
  ) u_add_earliest (
      .clk_i  (clk_i),
      .a_i    (tok_q[ST_SEL].epoch),
      .b_i    (TIME_W'(tok_q[ST_SEL].settle)),
      .carry_i(1'b0),
      .sum_o  (earliest)
  );

  // Move the limit of an offered window by its snapshot guard and margin
  ctr_track_add #(
      .WIDTH(TIME_W)
  ) u_add_guarded (
      .clk_i  (clk_i),
      .a_i    (tok_q[LAUNCH_GUARD].earliest),
      .b_i    (TIME_W'(tok_q[LAUNCH_GUARD].guard_span)),
      .carry_i(1'b0),
      .sum_o  (guarded)
  );

  ctr_track_add #(
      .WIDTH(TIME_W)
  ) u_add_handoff_limit (
      .clk_i  (clk_i),
      .a_i    (tok_q[ST_SEL].handoff_time),
      .b_i    (TIME_W'(tok_q[ST_SEL].handoff_margin)),
      .carry_i(1'b0),
      .sum_o  (handoff_limit)
  );

  ctr_track_add #(
      .WIDTH(TOA_W)
  ) u_add_outstanding_half (
      .clk_i  (clk_i),
      .a_i    (tok_q[ST_SEL].state.toa),
      .b_i    ({17'd0, tok_q[ST_SEL].step, 5'd0}),
      .carry_i(1'b0),
      .sum_o  (outstanding_half)
  );

  ctr_track_add #(
      .WIDTH(FREQ_W + 2)
  ) u_add_freq_next (
      .clk_i  (clk_i),
      .a_i    ((FREQ_W + 2)'(tok_q[ST_ADV].prop_freq)),
      .b_i    ((FREQ_W + 2)'(tok_q[ST_ADV].freq_advance)),
      .carry_i(1'b0),
      .sum_o  (freq_advanced)
  );

  ctr_track_add #(
      .WIDTH(52)
  ) u_add_phi (
      .clk_i  (clk_i),
      .a_i    (tok_q[LAUNCH_PHI].phase_linear),
      .b_i    (tok_q[LAUNCH_PHI].phase_cubic),
      .carry_i(1'b0),
      .sum_o  (phi)
  );

  ctr_track_add #(
      .WIDTH(TOA_W)
  ) u_add_toa_next (
      .clk_i  (clk_i),
      .a_i    (tok_q[LAUNCH_TNEXT].toa_step),
      .b_i    (~tok_q[LAUNCH_TNEXT].delay),
      .carry_i(1'b1),
      .sum_o  (toa_next)
  );

  ctr_track_add #(
      .WIDTH(TOA_W)
  ) u_add_start (
      .clk_i  (clk_i),
      .a_i    (tok_q[LAUNCH_START].toa_next),
      .b_i    (~TOA_W'(tok_q[LAUNCH_START].start_offset)),
      .carry_i(1'b1),
      .sum_o  (start_toa)
  );

  ctr_track_add #(
      .WIDTH(TOA_W)
  ) u_add_beyond (
      .clk_i  (clk_i),
      .a_i    (tok_q[LAUNCH_START].toa_next),
      .b_i    (~tok_q[LAUNCH_START].outstanding_half),
      .carry_i(1'b1),
      .sum_o  (beyond_diff)
  );

  ctr_track_add #(
      .WIDTH(TIME_W)
  ) u_add_epoch_dt (
      .clk_i  (clk_i),
      .a_i    (tok_q[LAUNCH_START].toa_next[TOA_W-1:TOA_FRAC_W]),
      .b_i    (~tok_q[LAUNCH_START].epoch),
      .carry_i(1'b1),
      .sum_o  (epoch_diff)
  );

  ctr_track_add #(
      .WIDTH(TIME_W)
  ) u_add_reach (
      .clk_i  (clk_i),
      .a_i    (tok_q[ST_START].start),
      .b_i    (~tok_q[ST_START].earliest),
      .carry_i(1'b1),
      .sum_o  (reach_diff)
  );

  ctr_track_add #(
      .WIDTH(TIME_W)
  ) u_add_handoff_reach (
      .clk_i  (clk_i),
      .a_i    (tok_q[ST_START].start),
      .b_i    (~tok_q[ST_START].handoff_limit),
      .carry_i(1'b1),
      .sum_o  (handoff_diff)
  );

  ctr_track_add #(
      .WIDTH(FREQ_W)
  ) u_add_epoch_freq (
      .clk_i  (clk_i),
      .a_i    (tok_q[LAUNCH_FINAL].freq_next),
      .b_i    (~tok_q[LAUNCH_FINAL].epoch_slope),
      .carry_i(1'b1),
      .sum_o  (epoch_freq)
  );

  ctr_track_add #(
      .WIDTH(FREQ_W)
  ) u_add_start_freq (
      .clk_i  (clk_i),
      .a_i    (tok_q[LAUNCH_FINAL].freq_next),
      .b_i    (~tok_q[LAUNCH_FINAL].start_slope),
      .carry_i(1'b1),
      .sum_o  (start_freq)
  );

  // Search centre limit, 40 kHz as a frequency word
  localparam freq_t CENTRE_LIMIT = freq_t'((64'd40_000 << FREQ_W) / 64'(FS));

  // Stage logic
  always_comb begin
    for (int s = 1; s <= LAST; s++) begin
      tok_d[s] = tok_q[s-1];
    end

    // Select the state to propagate
    begin
      track_token_t t;
      t = tok_q[ST_SEL-1];
      tok_d[ST_SEL].step = cfg_sel.period;
      tok_d[ST_SEL].settle = (16'(cfg_sel.corr.decim) << 4) + (16'(cfg_sel.corr.decim) << 2);
      tok_d[ST_SEL].handoff_margin = 16'(UPDATE_EPOCH) + (16'(cfg_sel.corr.decim) << 4) +
          (16'(cfg_sel.corr.decim) << 2);
      tok_d[ST_SEL].open_seq = step_seq(t.open_seq, !t.held);
      if (t.first) begin
        tok_d[ST_SEL].prop_toa = t.state.toa;
        tok_d[ST_SEL].prop_freq = t.state.freq;
        tok_d[ST_SEL].prop_rate = t.state.rate;
        tok_d[ST_SEL].prop_jerk = t.lost ? '0 : t.state.jerk;
        tok_d[ST_SEL].lock_final = t.lock_new;
        tok_d[ST_SEL].handoff_count = t.state.seq;
        tok_d[ST_SEL].open_seq = (t.op == OP_START) ? '0 : t.state.seq + 32'd1;
        case (t.op)
          OP_START: begin
            tok_d[ST_SEL].prop_toa = {cfg_sel.start, 6'd0};
            tok_d[ST_SEL].prop_freq = freq_t'(cfg_sel.centre_freq) <<< 16;
            tok_d[ST_SEL].prop_rate = cfg_sel.centre_rate;
            tok_d[ST_SEL].prop_jerk = '0;
            tok_d[ST_SEL].step = '0;
          end
          OP_HANDOFF: begin
            tok_d[ST_SEL].prop_toa  = t.toa_meas;
            tok_d[ST_SEL].prop_freq = freq_t'(t.handoff_freq) <<< 16;
            tok_d[ST_SEL].prop_rate = t.handoff_rate;
            tok_d[ST_SEL].prop_jerk = '0;
          end
          default: begin
            if (t.restart) begin
              tok_d[ST_SEL].prop_freq = freq_t'(cfg_sel.centre_freq) <<< 16;
              tok_d[ST_SEL].prop_rate = cfg_sel.centre_rate;
              tok_d[ST_SEL].prop_jerk = '0;
            end else if (t.take_handoff) begin
              tok_d[ST_SEL].prop_toa = t.state.handoff_toa;
              tok_d[ST_SEL].prop_freq = t.state.handoff_freq;
              tok_d[ST_SEL].prop_rate = t.state.handoff_rate;
              tok_d[ST_SEL].prop_jerk = '0;
              tok_d[ST_SEL].lock_final = LOCK_PULL_IN;
              tok_d[ST_SEL].step = '0;
            end
          end
        endcase
      end else if (t.handoff_due && !t.held) begin
        tok_d[ST_SEL].prop_toa = t.state.handoff_toa;
        tok_d[ST_SEL].prop_freq = t.state.handoff_freq;
        tok_d[ST_SEL].prop_rate = t.state.handoff_rate;
        tok_d[ST_SEL].prop_jerk = '0;
        tok_d[ST_SEL].lock_final = LOCK_PULL_IN;
        tok_d[ST_SEL].take_handoff = 1'b1;
        tok_d[ST_SEL].step = '0;
      end

      // Mark a window that will be offered to the scheduler
      tok_d[ST_SEL].decim = cfg_sel.corr.decim;
      tok_d[ST_SEL].offered = ((t.op == OP_RESULT && t.running) || t.op == OP_START) &&
          tok_d[ST_SEL].lock_final == LOCK_ACQUIRING &&
          !(t.op == OP_RESULT && t.pending && !(tok_d[ST_SEL].take_handoff || t.restart));
    end

    // Take the guard rows of an offered window's snapshot
    begin
      track_token_t t;
      t = tok_q[ST_GUARD-1];
      tok_d[ST_GUARD].guard = t.offered ? guard_rows(t.decim) : '0;
    end
    tok_d[ST_GUARD_SPAN].guard_span = 16'(guard_product) +
        (tok_q[ST_GUARD_SPAN-1].offered ? 16'(OFFER_MARGIN) : 16'd0);
    tok_d[ST_GUARDED].earliest = guarded;

    // Form the rate terms
    begin
      track_token_t t;
      t = tok_q[ST_TWICE-1];
      tok_d[ST_TWICE].rate_twice = $signed(twice_rate);
      tok_d[ST_TWICE].rate_added = $signed(next_rate);
      tok_d[ST_TWICE].step_square = (t.step == '0) ? '0 : STEP_SQUARE_W'(t.period_square);
      tok_d[ST_TWICE].handoff_next = t.open_seq + 32'd1;
    end

    // Limit the next rate
    begin
      track_token_t t;
      t = tok_q[ST_RNEXT-1];
      tok_d[ST_RNEXT].rate_next = (t.step == '0) ? t.prop_rate : limit33(t.rate_added);
    end

    // Find a pending hand-off that is due at the next window
    begin
      track_token_t t;
      t = tok_q[ST_DUE-1];
      tok_d[ST_DUE].handoff_due = t.op == OP_RESULT && t.running && t.pending &&
          !t.take_handoff && !t.restart && t.state.handoff_seq == t.handoff_next;
    end

    // Collect the time limits
    tok_d[ST_LIMITS].toa_step = toa_step;
    tok_d[ST_LIMITS].earliest = earliest;
    tok_d[ST_LIMITS].handoff_limit = handoff_limit;
    tok_d[ST_LIMITS].outstanding_half = outstanding_half;
    tok_d[ST_SPAN].half_span = 18'(span_product);
    tok_d[ST_OFFSET].start_offset = {tok_q[ST_OFFSET-1].half_span, 6'd0} - 24'd32;

    // Frequency and phase advance
    tok_d[ST_ADV].freq_advance = (FREQ_W + 1)'(advance_product >>> 17);
    tok_d[ST_FSUM].freq_advanced = $signed(freq_advanced);

    // Hold an acquiring search centre within 40 kHz
    // Without a limit the centre of a channel that lost lock keeps ramping with
    // the centre rate, and the window spacing then leaves the range that the
    // period limit is set for. A hand-off search is not limited.
    begin
      track_token_t t;
      t = tok_q[ST_FNEXT-1];
      tok_d[ST_FNEXT].freq_next = limit50(t.freq_advanced);
      if (t.op != OP_HANDOFF && t.lock_final == LOCK_ACQUIRING) begin
        if (t.freq_advanced > (FREQ_W + 2)'(CENTRE_LIMIT)) begin
          tok_d[ST_FNEXT].freq_next = CENTRE_LIMIT;
        end else if (t.freq_advanced < -(FREQ_W + 2)'(CENTRE_LIMIT)) begin
          tok_d[ST_FNEXT].freq_next = -CENTRE_LIMIT;
        end
      end
    end

    tok_d[ST_LINEAR].phase_linear = 52'(linear_product >>> 32);
    tok_d[ST_CUBE].phase_cubic = 52'(cube_product >>> 49);
    tok_d[ST_PHI].phi = $signed(phi);

    // Apply the carrier-aided delay
    tok_d[ST_DELAY].delay = toa_t'(delay_product >>> 42);
    tok_d[ST_TNEXT].toa_next = toa_next;

    // Place the window
    tok_d[ST_START_DT].start_dt = 32'(tok_q[ST_START_DT-1].half_span) -
        32'(tok_q[ST_START_DT-1].toa_next[TOA_FRAC_W-1]);
    tok_d[ST_START].start = start_toa[TOA_W-1:TOA_FRAC_W];
    tok_d[ST_START].epoch_dt = $signed(epoch_diff);
    tok_d[ST_START].beyond = !beyond_diff[TOA_W-1] && (beyond_diff != '0);

    // Check the settling and hand-off limits
    begin
      track_token_t t;
      logic reached;
      logic handoff_done;
      t = tok_q[ST_CHECK-1];
      reached = !reach_diff[TIME_W-1];
      handoff_done = t.beyond && !handoff_diff[TIME_W-1];
      tok_d[ST_CHECK].reached = reached;
      tok_d[ST_CHECK].handoff_done = handoff_done;
      tok_d[ST_CHECK].handoff_count = t.handoff_count + seq_t'(t.beyond);
      if (t.op == OP_HANDOFF) begin
        tok_d[ST_CHECK].recirculate = t.accept && !handoff_done &&
            (t.pass != HANDOFF_PASSES - 8'd1);
      end else if (t.held) begin
        tok_d[ST_CHECK].recirculate = !t.closing;
      end else if ((t.op == OP_RESULT && t.running) || t.op == OP_START) begin
        tok_d[ST_CHECK].recirculate = !reached && (t.pass != MAX_PASSES);
      end else begin
        tok_d[ST_CHECK].recirculate = 1'b0;
      end
    end

    // Form the NCO words
    tok_d[ST_SLOPE].epoch_slope = freq_t'(epoch_slope_product >>> 16);
    tok_d[ST_SLOPE].start_slope = freq_t'(start_slope_product >>> 16);
    tok_d[ST_FINAL].epoch_freq  = epoch_freq;
    tok_d[ST_FINAL].start_freq  = start_freq;
  end

  // Pipeline registers
  // A stage loads only behind a valid token and otherwise holds, so the wide
  // token registers do not toggle while the bank is idle. The fields of a stage
  // are used only while its valid is high, so a held token changes no result.
  for (genvar s = 1; s <= LAST; s++) begin : g_stage
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        valid_q[s] <= 1'b0;
      end else begin
        valid_q[s] <= valid_q[s-1];
      end
    end

    always_ff @(posedge clk_i) begin
      if (valid_q[s-1]) begin
        tok_q[s] <= tok_d[s];
      end
    end
  end

  assign out_valid_o = valid_q[LAST];
  assign out_token_o = tok_q[LAST];

  // Tokens that change the predictor state, for the range checks below
  function automatic logic propagates(input track_token_t t);
    return (t.op == OP_RESULT && t.running) || t.op == OP_START || (t.op == OP_HANDOFF && t.accept);
  endfunction

  // verilator lint_on UNUSEDSIGNAL

  // One token per channel in the datapath, besides a discarded hand-off
  // The assertions sample rst_ni in their disable clause, which lint takes for a
  // synchronous use of the asynchronous reset.
  // verilator lint_off SYNCASYNCNET
  for (genvar s = 1; s <= LAST; s++) begin : g_unique
    for (genvar u = s + 1; u <= LAST; u++) begin : g_pair
      `CTR_ASSERT(channel_unique_a,
                  valid_q[s] && valid_q[u] && !tok_q[s].discard && !tok_q[u].discard |->
                      tok_q[s].channel != tok_q[u].channel)
    end
  end

  // Propagated words keep the sign of their exact value
  logic rate_propagates;
  logic rate_check;
  logic freq_check;
  logic advance_check;

  assign rate_propagates = propagates(tok_q[ST_RNEXT]);
  assign rate_check = valid_q[ST_RNEXT] && rate_propagates && tok_q[ST_RNEXT].step != '0;
  assign freq_check = valid_q[ST_FNEXT] && propagates(tok_q[ST_FNEXT]);
  assign advance_check = valid_q[ST_ADV-1] && propagates(tok_q[ST_ADV-1]);

  // Acquiring search centres stay within the limit
  logic  centre_check;
  freq_t centre_next;

  assign centre_check = valid_q[ST_FNEXT] && propagates(
      tok_q[ST_FNEXT]
  ) && tok_q[ST_FNEXT].op != OP_HANDOFF && tok_q[ST_FNEXT].lock_final == LOCK_ACQUIRING;
  assign centre_next = tok_q[ST_FNEXT].freq_next;

  `CTR_ASSERT(rate_next_sign_a,
              rate_check |-> tok_q[ST_RNEXT].rate_next[31] == tok_q[ST_RNEXT].rate_added[32])
  `CTR_ASSERT(
      freq_next_sign_a,
      freq_check |-> tok_q[ST_FNEXT].freq_next[FREQ_W-1] == tok_q[ST_FNEXT].freq_advanced[FREQ_W+1])
  `CTR_ASSERT(freq_advance_range_a, advance_check |-> advance_product[66] == advance_product[65])
  `CTR_ASSERT(centre_limit_a,
              centre_check |-> centre_next <= CENTRE_LIMIT && centre_next >= -CENTRE_LIMIT)
  // verilator lint_on SYNCASYNCNET

endmodule
