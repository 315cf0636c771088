// Tracking bank measurement update

`include "ctr_assert.svh"

module ctr_track_update
  import ctr_pkg::*;
  import ctr_track_pkg::*;
#(
    parameter bit CARRIER_PHASE_EN = 1'b1
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  chan_cfg_t    [NUM_CHANNELS-1:0] chan_cfg_i,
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
  localparam int unsigned L_GAIN = mult_latency(32, 17) + 1;
  localparam int unsigned L_DOP = mult_latency(33, 28) + 1;
  localparam int unsigned L_SQUARE = mult_latency(STEP_W, STEP_W) + 1;
  localparam int unsigned L_PF = mult_latency(32, 32);
  localparam int unsigned L_PRR = mult_latency(64, 32);
  localparam int unsigned L_RATE = mult_latency(32, 32);

  // Constant scaling by shift and add
  localparam int unsigned SCALES = 2;
  localparam int unsigned SCALE_DOPPLER = 0;
  localparam int unsigned SCALE_RATE = 1;
  localparam int unsigned SCALE_W = 64;
  localparam int unsigned DIGITS_W = 32;

  typedef logic [DIGITS_W-1:0] digit_mask_t;

  function automatic int unsigned scale_constant(int unsigned scale);
    return (scale == SCALE_RATE) ? C_RATE : C_DOPPLER;
  endfunction

  function automatic int unsigned scale_latency(int unsigned scale);
    return (scale == SCALE_RATE) ? L_RATE : L_DOP;
  endfunction

  // Signed digits of a constant, in non-adjacent form
  function automatic digit_mask_t constant_digits(int unsigned constant, bit negative);
    longint unsigned rest;
    digit_mask_t plus;
    digit_mask_t minus;
    rest  = longint'(constant);
    plus  = '0;
    minus = '0;
    for (int k = 0; k < DIGITS_W; k++) begin
      if (rest[0] && rest[1]) begin
        minus[k] = 1'b1;
        rest = rest + 1;
      end else if (rest[0]) begin
        plus[k] = 1'b1;
        rest = rest - 1;
      end
      rest = rest >> 1;
    end
    return negative ? minus : plus;
  endfunction

  function automatic int unsigned count_digits(digit_mask_t mask);
    int unsigned count;
    count = 0;
    for (int k = 0; k < DIGITS_W; k++) begin
      count += int'(mask[k]);
    end
    return count;
  endfunction

  // Position of the nth nonzero digit
  function automatic int unsigned digit_shift(digit_mask_t mask, int unsigned n);
    int unsigned seen;
    int unsigned shift;
    seen  = 0;
    shift = 0;
    for (int k = 0; k < DIGITS_W; k++) begin
      if (mask[k]) begin
        if (seen == n) begin
          shift = k;
        end
        seen++;
      end
    end
    return shift;
  endfunction

  // Rows left after each carry-save level
  function automatic int unsigned scale_rows(int unsigned first_rows, int unsigned level);
    int unsigned rows;
    rows = first_rows;
    for (int unsigned l = 0; l < level; l++) begin
      rows = rows - rows / 3;
    end
    return rows;
  endfunction

  function automatic int unsigned scale_levels(int unsigned first_rows);
    int unsigned levels;
    levels = 0;
    for (int unsigned l = 0; l < first_rows; l++) begin
      if (scale_rows(first_rows, l) > 2) begin
        levels = l + 1;
      end
    end
    return levels;
  endfunction

  // Measurement stages: stage s is computed from register s - 1, and a unit
  // started from register s delivers its output to stage s + latency + 1
  localparam int unsigned ST_STATUS = 1;
  localparam int unsigned LAUNCH_D = 1;
  localparam int unsigned ST_FSUM = 2;
  localparam int unsigned ST_MEAS = 3;
  localparam int unsigned ST_DIFF = LAUNCH_D + LA + 1;
  localparam int unsigned ST_SAT = ST_DIFF + 1;
  localparam int unsigned LAUNCH_A = ST_SAT;
  localparam int unsigned ST_SHIFT = LAUNCH_A + 1;
  localparam int unsigned ST_GAIN = LAUNCH_A + L_GAIN + 1;
  localparam int unsigned ST_LIMIT = ST_GAIN + 1;
  localparam int unsigned ST_RJSUM = ST_LIMIT + 1;
  localparam int unsigned ST_RATEC = ST_RJSUM + 1;
  localparam int unsigned ST_CORR = ST_GAIN + LA + 1;
  localparam int unsigned ST_FSAT = ST_CORR + 1;
  localparam int unsigned ST_SQUARE = LAUNCH_A + L_SQUARE + 1;

  // Record stages
  localparam int unsigned ST_DOPP = LAUNCH_A + L_DOP + 1;
  localparam int unsigned ST_DOPR = ST_DOPP + LA + 1;
  localparam int unsigned ST_DOP = ST_DOPR + 1;
  localparam int unsigned ST_RATEP = ST_RATEC + L_RATE + 1;
  localparam int unsigned ST_RATE = ST_RATEP + 1;
  localparam int unsigned ST_P1 = LAUNCH_A + LA + 1;
  localparam int unsigned ST_PF = LAUNCH_A + L_PF + 1;
  localparam int unsigned LAUNCH_PRR = LAUNCH_A + L_PF;
  localparam int unsigned ST_PRR = LAUNCH_PRR + L_PRR + 1;
  localparam int unsigned LAUNCH_P2 = max2(ST_P1, ST_PF);
  localparam int unsigned ST_P2 = LAUNCH_P2 + LA + 1;
  localparam int unsigned LAUNCH_P3 = max2(ST_P2, ST_PRR);
  localparam int unsigned ST_PHASE = LAUNCH_P3 + LA + 1;
  localparam int unsigned ST_REC = max2(max2(ST_PHASE, ST_RATE), ST_DOP);
  localparam int unsigned LAST = max2(max2(ST_REC, ST_FSAT), ST_SQUARE);

  if (ST_MEAS >= LAUNCH_A || ST_FSUM > LAUNCH_A || ST_RATEC > ST_CORR) begin : g_stage_check
    $error("ctr_track_update: stage order broken");
  end

  if (L_DOP < ADD_LATENCY + 2 || L_RATE < ADD_LATENCY + 2) begin : g_scale_check
    $error("ctr_track_update: constant scaling does not fit its latency");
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

  // Limit a sum that is one bit wider than its result
  function automatic logic signed [31:0] limit33(input logic signed [32:0] value);
    if (value[32] != value[31]) begin
      return value[32] ? -32'sh8000_0000 : 32'sh7fff_ffff;
    end
    return value[31:0];
  endfunction

  function automatic freq_t limit49(input logic signed [FREQ_W:0] value);
    if (value[FREQ_W] != value[FREQ_W-1]) begin
      return value[FREQ_W] ? {1'b1, {(FREQ_W - 1) {1'b0}}} : {1'b0, {(FREQ_W - 1) {1'b1}}};
    end
    return value[FREQ_W-1:0];
  endfunction

  // Configuration of the token's channel at the stages that read it
  chan_cfg_t [2**$bits(channel_t)-1:0] cfg_pad;
  chan_cfg_t                           cfg_meas;
  chan_cfg_t                           cfg_launch;

  assign cfg_pad    = $bits(cfg_pad)'(chan_cfg_i);
  assign cfg_meas   = cfg_pad[tok_q[ST_MEAS-1].channel];
  assign cfg_launch = cfg_pad[tok_q[LAUNCH_A].channel];

  // Time differences and update epoch
  toa_t                            time_diff;
  toa_t                            phase_diff;
  sample_time_t                    epoch;
  sample_time_t                    epoch_base;
  logic         [EPOCH_LEAD_W-1:0] epoch_offset;

  assign epoch_base = (tok_q[LAUNCH_D].op == OP_START) ? tok_q[LAUNCH_D].now :
      tok_q[LAUNCH_D].close_time;
  assign epoch_offset = tok_q[LAUNCH_D].epoch_lead;

  ctr_track_add #(
      .WIDTH(TOA_W)
  ) u_add_time_diff (
      .clk_i  (clk_i),
      .a_i    (tok_q[LAUNCH_D].toa_meas),
      .b_i    (~tok_q[LAUNCH_D].state.toa),
      .carry_i(1'b1),
      .sum_o  (time_diff)
  );

  ctr_track_add #(
      .WIDTH(TOA_W)
  ) u_add_phase_diff (
      .clk_i  (clk_i),
      .a_i    (tok_q[LAUNCH_D].toa_meas),
      .b_i    (~{tok_q[LAUNCH_D].nco.sample_time, 6'd0}),
      .carry_i(1'b1),
      .sum_o  (phase_diff)
  );

  ctr_track_add #(
      .WIDTH(TIME_W)
  ) u_add_epoch (
      .clk_i  (clk_i),
      .a_i    (epoch_base),
      .b_i    (TIME_W'(epoch_offset)),
      .carry_i(1'b0),
      .sum_o  (epoch)
  );

  // One-stage sums: the measured frequency, the corrected rate and jerk, and the
  // record's rate rounded by the product's bit 31
  logic [32:0] measured_freq;
  logic [32:0] corrected_rate;
  logic [32:0] corrected_jerk;
  logic [31:0] rounded_rate;

  ctr_track_sum #(
      .WIDTH(33)
  ) u_sum_freq (
      .a_i    (33'(tok_q[ST_FSUM-1].nco.freq)),
      .b_i    (33'(tok_q[ST_FSUM-1].resid)),
      .carry_i(1'b0),
      .sum_o  (measured_freq)
  );

  ctr_track_sum #(
      .WIDTH(33)
  ) u_sum_rate (
      .a_i    (33'(tok_q[ST_RJSUM-1].state.rate)),
      .b_i    (33'(tok_q[ST_RJSUM-1].rate_limited)),
      .carry_i(1'b0),
      .sum_o  (corrected_rate)
  );

  ctr_track_sum #(
      .WIDTH(33)
  ) u_sum_jerk (
      .a_i    (33'(tok_q[ST_RJSUM-1].state.jerk)),
      .b_i    (33'(tok_q[ST_RJSUM-1].jerk_limited)),
      .carry_i(1'b0),
      .sum_o  (corrected_jerk)
  );

  ctr_track_sum #(
      .WIDTH(32)
  ) u_sum_doppler_rate (
      .a_i    (tok_q[ST_RATE-1].rate_product[63:32]),
      .b_i    ('0),
      .carry_i(tok_q[ST_RATE-1].rate_product[31]),
      .sum_o  (rounded_rate)
  );

  // Pick the Doppler operand
  logic signed [32:0] doppler_x;

  always_comb begin
    track_token_t t;
    t = tok_q[LAUNCH_A];
    if (!t.first) begin
      doppler_x = 33'(t.prop_freq >>> 16);
    end else if (t.measured) begin
      doppler_x = t.freq_sum;
    end else if (t.running) begin
      doppler_x = 33'(t.state.freq >>> 16);
    end else begin
      doppler_x = 33'(t.nco.freq);
    end
  end

  // Gains, Doppler and the period square
  logic signed [        48:0] time_product;
  logic signed [        48:0] freq_product;
  logic signed [        48:0] rate_product;
  logic signed [        40:0] jerk_product;
  logic signed [        60:0] doppler_product;
  logic signed [        63:0] rate_record_product;
  logic signed [SQUARE_W-1:0] square_product;

  ctr_mult #(
      .A_W          (32),
      .B_W          (17),
      .LATENCY      (L_GAIN),
      .SPLIT_PRODUCT(1'b1)
  ) u_mult_time (
      .clk_i(clk_i),
      .a_i  (tok_q[LAUNCH_A].time_error),
      .b_i  ($signed({1'b0, cfg_launch.gain_time})),
      .p_o  (time_product)
  );

  ctr_mult #(
      .A_W          (32),
      .B_W          (17),
      .LATENCY      (L_GAIN),
      .SPLIT_PRODUCT(1'b1)
  ) u_mult_freq (
      .clk_i(clk_i),
      .a_i  (tok_q[LAUNCH_A].resid),
      .b_i  ($signed({1'b0, cfg_launch.gain_freq})),
      .p_o  (freq_product)
  );

  ctr_mult #(
      .A_W          (32),
      .B_W          (17),
      .LATENCY      (L_GAIN),
      .SPLIT_PRODUCT(1'b1)
  ) u_mult_rate (
      .clk_i(clk_i),
      .a_i  (tok_q[LAUNCH_A].resid),
      .b_i  ($signed({1'b0, cfg_launch.gain_rate})),
      .p_o  (rate_product)
  );

  ctr_mult #(
      .A_W          (32),
      .B_W          (9),
      .LATENCY      (L_GAIN),
      .SPLIT_PRODUCT(1'b1)
  ) u_mult_jerk (
      .clk_i(clk_i),
      .a_i  (tok_q[LAUNCH_A].resid),
      .b_i  ($signed({1'b0, cfg_launch.gain_jerk})),
      .p_o  (jerk_product)
  );

  // Scale the Doppler and rate operands by their constants in shift and add
  // Each constant has few signed digits, so its rows are summed directly. The
  // general multiplier's adder tree was rebuilt by synthesis as a ripple chain
  // that missed the clock in the whole design. Each keeps its multiplier's
  // latency, L_DOP or L_RATE.
  logic signed [       32:0] scale_operand[SCALES];
  logic        [SCALE_W-1:0] scale_product[SCALES];

  assign scale_operand[SCALE_DOPPLER] = doppler_x;
  assign scale_operand[SCALE_RATE]    = 33'(tok_q[ST_RATEC].record_rate);

  for (genvar u = 0; u < SCALES; u++) begin : g_scale
    localparam digit_mask_t PLUS = constant_digits(scale_constant(u), 1'b0);
    localparam digit_mask_t MINUS = constant_digits(scale_constant(u), 1'b1);
    localparam int unsigned TERMS = count_digits(PLUS | MINUS);
    localparam int unsigned ROWS = TERMS + 1;
    localparam int unsigned LEVELS = scale_levels(ROWS);
    localparam int unsigned DELAY = scale_latency(u) - 1 - ADD_LATENCY;

    logic signed [       32:0] delay_q [   DELAY];
    logic        [SCALE_W-1:0] sum_q;
    logic        [SCALE_W-1:0] carry_q;
    logic        [SCALE_W-1:0] csa     [LEVELS+1] [ROWS]  /* verilator split_var */;

    // Delay the operand
    always_ff @(posedge clk_i) begin
      delay_q[0] <= scale_operand[u];
      for (int s = 1; s < DELAY; s++) begin
        delay_q[s] <= delay_q[s-1];
      end
    end

    // Form a row for each digit, negative digits inverted
    for (genvar n = 0; n < TERMS; n++) begin : g_term
      localparam int unsigned SHIFT = digit_shift(PLUS | MINUS, n);
      logic [SCALE_W-1:0] term;

      assign term = SCALE_W'(delay_q[DELAY-1]) << SHIFT;
      assign csa[0][n] = MINUS[SHIFT] ? ~term : term;
    end

    // Add one for each inverted row
    assign csa[0][TERMS] = SCALE_W'(count_digits(MINUS));

    // Compress three rows into two, level by level
    for (genvar l = 0; l < LEVELS; l++) begin : g_csa
      localparam int unsigned GROUPS = scale_rows(ROWS, l) / 3;
      localparam int unsigned LEFT = scale_rows(ROWS, l) % 3;

      for (genvar g = 0; g < GROUPS; g++) begin : g_group
        logic [SCALE_W-1:0] a;
        logic [SCALE_W-1:0] b;
        logic [SCALE_W-1:0] c;

        assign a = csa[l][3*g];
        assign b = csa[l][3*g+1];
        assign c = csa[l][3*g+2];
        assign csa[l+1][2*g] = a ^ b ^ c;
        assign csa[l+1][2*g+1] = ((a & b) | (a & c) | (b & c)) << 1;
      end

      for (genvar k = 0; k < LEFT; k++) begin : g_keep
        assign csa[l+1][2*GROUPS+k] = csa[l][3*GROUPS+k];
      end
    end

    // Register the two rows and add them
    always_ff @(posedge clk_i) begin
      sum_q   <= csa[LEVELS][0];
      carry_q <= csa[LEVELS][1];
    end

    ctr_track_add #(
        .WIDTH(SCALE_W)
    ) u_add (
        .clk_i  (clk_i),
        .a_i    (sum_q),
        .b_i    (carry_q),
        .carry_i(1'b0),
        .sum_o  (scale_product[u])
    );
  end

  assign doppler_product     = scale_product[SCALE_DOPPLER][60:0];
  assign rate_record_product = scale_product[SCALE_RATE];

  ctr_mult #(
      .A_W          (STEP_W),
      .B_W          (STEP_W),
      .LATENCY      (L_SQUARE),
      .SPLIT_PRODUCT(1'b1)
  ) u_mult_square (
      .clk_i(clk_i),
      .a_i  ($signed({1'b0, cfg_launch.period})),
      .b_i  ($signed({1'b0, cfg_launch.period})),
      .p_o  (square_product)
  );

  // Corrected time and frequency
  toa_t                   toa_corrected;
  logic signed [FREQ_W:0] freq_corrected;

  ctr_track_add #(
      .WIDTH(TOA_W)
  ) u_add_toa_corr (
      .clk_i  (clk_i),
      .a_i    (tok_q[ST_GAIN].state.toa),
      .b_i    (tok_q[ST_GAIN].time_corr),
      .carry_i(1'b0),
      .sum_o  (toa_corrected)
  );

  ctr_track_add #(
      .WIDTH(FREQ_W + 1)
  ) u_add_freq_corr (
      .clk_i  (clk_i),
      .a_i    ((FREQ_W + 1)'(tok_q[ST_GAIN].state.freq)),
      .b_i    ((FREQ_W + 1)'(tok_q[ST_GAIN].freq_corr)),
      .carry_i(1'b0),
      .sum_o  (freq_corrected)
  );

  // Record rounding
  logic [63:0] doppler_round;

  ctr_track_add #(
      .WIDTH(64)
  ) u_add_doppler_round (
      .clk_i  (clk_i),
      .a_i    (tok_q[ST_DOPP].doppler_product),
      .b_i    (64'd8_388_608),
      .carry_i(1'b0),
      .sum_o  (doppler_round)
  );

  // Carrier phase at the preamble start
  logic signed [63:0] phase_freq_product;
  logic signed [95:0] phase_rate_product;
  logic        [47:0] phase_part;
  logic        [47:0] phase_sum;
  logic        [47:0] carrier_phase;

  if (CARRIER_PHASE_EN) begin : g_phase
    logic signed [63:0] rate_dt_product;

    ctr_mult #(
        .A_W          (32),
        .B_W          (32),
        .LATENCY      (L_PF),
        .SPLIT_PRODUCT(1'b1)
    ) u_mult_phase_freq (
        .clk_i(clk_i),
        .a_i  (tok_q[LAUNCH_A].nco.freq),
        .b_i  (tok_q[LAUNCH_A].phase_dt),
        .p_o  (phase_freq_product)
    );

    ctr_mult #(
        .A_W          (32),
        .B_W          (32),
        .LATENCY      (L_PF),
        .SPLIT_PRODUCT(1'b1)
    ) u_mult_phase_rate (
        .clk_i(clk_i),
        .a_i  (tok_q[LAUNCH_A].nco.rate),
        .b_i  (tok_q[LAUNCH_A].phase_dt),
        .p_o  (rate_dt_product)
    );

    ctr_mult #(
        .A_W          (64),
        .B_W          (32),
        .LATENCY      (L_PRR),
        .SPLIT_PRODUCT(1'b1)
    ) u_mult_phase_square (
        .clk_i(clk_i),
        .a_i  (rate_dt_product),
        .b_i  (tok_q[LAUNCH_PRR].phase_dt),
        .p_o  (phase_rate_product)
    );

    ctr_track_add #(
        .WIDTH(48)
    ) u_add_phase_part (
        .clk_i  (clk_i),
        .a_i    ({tok_q[LAUNCH_A].nco.cycles, tok_q[LAUNCH_A].nco.phase[31:16]}),
        .b_i    (48'(tok_q[LAUNCH_A].angle)),
        .carry_i(1'b0),
        .sum_o  (phase_part)
    );

    ctr_track_add #(
        .WIDTH(48)
    ) u_add_phase_freq (
        .clk_i  (clk_i),
        .a_i    (tok_q[LAUNCH_P2].phase_part),
        .b_i    (tok_q[LAUNCH_P2].phase_freq),
        .carry_i(1'b0),
        .sum_o  (phase_sum)
    );

    ctr_track_add #(
        .WIDTH(48)
    ) u_add_phase_rate (
        .clk_i  (clk_i),
        .a_i    (tok_q[LAUNCH_P3].phase_sum),
        .b_i    (tok_q[LAUNCH_P3].phase_rate),
        .carry_i(1'b0),
        .sum_o  (carrier_phase)
    );
  end else begin : g_no_phase
    assign phase_freq_product = '0;
    assign phase_rate_product = '0;
    assign phase_part = '0;
    assign phase_sum = '0;
    assign carrier_phase = '0;
  end

  // Stage logic
  always_comb begin
    for (int s = 1; s <= LAST; s++) begin
      tok_d[s] = tok_q[s-1];
    end

    // Read the status of a window opened unsettled as unsettled
    begin
      track_token_t t;
      t = tok_q[ST_STATUS-1];
      if (t.first && t.op == OP_RESULT && t.state.win_unsettled &&
          (t.status == CORR_OK || t.status == CORR_EDGE)) begin
        tok_d[ST_STATUS].status = CORR_UNSETTLED;
      end
    end

    tok_d[ST_FSUM].freq_sum = measured_freq;
    tok_d[ST_DIFF].time_diff = time_diff;
    tok_d[ST_DIFF].phase_diff = phase_diff;
    tok_d[ST_DIFF].epoch = epoch;

    // Saturate the differences
    tok_d[ST_SAT].time_error = sat32(64'($signed(tok_q[ST_SAT-1].time_diff)));
    tok_d[ST_SAT].phase_dt = sat32(64'($signed(tok_q[ST_SAT-1].phase_diff)));

    // Decide measurement, lock state and generation
    begin
      track_token_t       t;
      logic         [7:0] misses_inc;
      logic         [1:0] hits_inc;
      logic               measured;
      logic               lost;
      t = tok_q[ST_MEAS-1];
      misses_inc = (t.state.misses == 8'hff) ? 8'hff : t.state.misses + 8'd1;
      hits_inc = t.state.hits + 2'd1;
      measured = (t.op == OP_RESULT) && (t.status == CORR_OK) &&
          (t.cn0 >= cfg_meas.lock_threshold) && !(t.running && t.lock == LOCK_ACQUIRING);
      lost = 1'b0;
      if (t.first) begin
        tok_d[ST_MEAS].measured = measured;
        tok_d[ST_MEAS].restart = 1'b0;
        tok_d[ST_MEAS].take_handoff = 1'b0;
        tok_d[ST_MEAS].lock_new = t.lock;
        tok_d[ST_MEAS].misses_new = t.state.misses;
        tok_d[ST_MEAS].hits_new = t.state.hits;
        tok_d[ST_MEAS].generation_new = t.generation + 4'd1;

        if (measured) begin
          tok_d[ST_MEAS].reason = MISS_NONE;
        end else begin
          case (t.status)
            CORR_OK: begin
              tok_d[ST_MEAS].reason = (t.running && t.lock == LOCK_ACQUIRING) ? MISS_ACQUIRING :
                  MISS_LOW_CN0;
            end
            CORR_EDGE: tok_d[ST_MEAS].reason = MISS_EDGE;
            CORR_EMPTY: tok_d[ST_MEAS].reason = MISS_ACQUIRING;
            CORR_UNSETTLED: tok_d[ST_MEAS].reason = MISS_NOT_SETTLED;
            default: tok_d[ST_MEAS].reason = MISS_ABORTED;
          endcase
        end

        if (t.op == OP_START) begin
          tok_d[ST_MEAS].lock_new   = t.warm ? LOCK_PULL_IN : LOCK_ACQUIRING;
          tok_d[ST_MEAS].misses_new = '0;
          tok_d[ST_MEAS].hits_new   = '0;
        end else if (t.op == OP_RESULT && t.running) begin
          if (t.lock != LOCK_ACQUIRING) begin
            if (measured) begin
              tok_d[ST_MEAS].misses_new = '0;
              if (t.lock == LOCK_PULL_IN) begin
                tok_d[ST_MEAS].hits_new = hits_inc;
                if (hits_inc >= 2'd2) begin
                  tok_d[ST_MEAS].lock_new = LOCK_TRACKING;
                  tok_d[ST_MEAS].hits_new = '0;
                end
              end else begin
                tok_d[ST_MEAS].lock_new = LOCK_TRACKING;
              end
            end else begin
              tok_d[ST_MEAS].misses_new = misses_inc;
              if (t.lock == LOCK_TRACKING) begin
                tok_d[ST_MEAS].lock_new = LOCK_COASTING;
              end
              if (cfg_meas.miss_limit != '0 && misses_inc >= 8'(cfg_meas.miss_limit)) begin
                lost = 1'b1;
                tok_d[ST_MEAS].lock_new = LOCK_ACQUIRING;
              end
            end
          end else begin
            tok_d[ST_MEAS].restart = t.cfg_pending;
            tok_d[ST_MEAS].take_handoff = t.pending && !t.cfg_pending &&
                (t.state.handoff_seq == t.state.seq + 32'd1);
          end
          if (!(t.cfg_pending || lost)) begin
            tok_d[ST_MEAS].generation_new = t.generation;
          end
        end
        tok_d[ST_MEAS].lost = lost;
      end
    end

    // Apply the gains
    tok_d[ST_SHIFT].rate_shift = cfg_launch.gain_rate_shift;
    tok_d[ST_SHIFT].jerk_shift = cfg_launch.gain_jerk_shift;
    tok_d[ST_GAIN].time_corr = toa_t'(54'(time_product) >>> 16);
    tok_d[ST_GAIN].freq_corr = freq_t'(freq_product);
    tok_d[ST_GAIN].rate_corr = RATE_CORR_W'(rate_product) <<< tok_q[ST_GAIN-1].rate_shift;
    tok_d[ST_GAIN].jerk_corr = (JERK_CORR_W'(jerk_product) <<< 10) >>> tok_q[ST_GAIN-1].jerk_shift;

    // Limit the rate and jerk corrections
    tok_d[ST_LIMIT].rate_limited = sat32(64'(tok_q[ST_LIMIT-1].rate_corr >>> 2));
    tok_d[ST_LIMIT].jerk_limited = sat32(64'(tok_q[ST_LIMIT-1].jerk_corr));

    // Add them to the state
    tok_d[ST_RJSUM].rate_sum = corrected_rate;
    tok_d[ST_RJSUM].jerk_sum = corrected_jerk;

    // Limit the rate and jerk, and pick the rate of the record
    begin
      track_token_t t;
      t = tok_q[ST_RATEC-1];
      tok_d[ST_RATEC].record_rate = t.first ? t.state.rate : t.prop_rate;
      if (t.op == OP_RESULT && t.first && t.running && t.measured) begin
        tok_d[ST_RATEC].state.rate  = limit33(t.rate_sum);
        tok_d[ST_RATEC].state.jerk  = limit33(t.jerk_sum);
        tok_d[ST_RATEC].record_rate = limit33(t.rate_sum);
      end
    end

    // Correct the time, and limit the frequency a stage later
    begin
      track_token_t t;
      t = tok_q[ST_CORR-1];
      tok_d[ST_CORR].freq_updated = freq_corrected;
      if (t.op == OP_RESULT && t.first && t.running && t.measured) begin
        tok_d[ST_CORR].state.toa = toa_corrected;
      end
    end

    begin
      track_token_t t;
      t = tok_q[ST_FSAT-1];
      if (t.op == OP_RESULT && t.first && t.running && t.measured) begin
        tok_d[ST_FSAT].state.freq = limit49(t.freq_updated);
      end
    end

    tok_d[ST_SQUARE].period_square = square_product;

    // Finish the record fields
    tok_d[ST_DOPP].doppler_product = 64'(doppler_product);
    tok_d[ST_DOPR].doppler_round = doppler_round;
    tok_d[ST_DOP].doppler = sat32($signed(tok_q[ST_DOP-1].doppler_round) >>> 24);
    tok_d[ST_RATEP].rate_product = 64'(rate_record_product);
    tok_d[ST_RATE].doppler_rate = rounded_rate;
    tok_d[ST_P1].phase_part = phase_part;
    tok_d[ST_PF].phase_freq = 48'(phase_freq_product >>> 22);
    tok_d[ST_PRR].phase_rate = 48'(phase_rate_product >>> 61);
    tok_d[ST_P2].phase_sum = phase_sum;
    tok_d[ST_PHASE].carrier_phase = carrier_phase;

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
  function automatic logic corrects(input track_token_t t);
    return t.op == OP_RESULT && t.first && t.running && t.measured;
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

  // Predictor words stay in range and keep the sign of their exact value
  logic gain_check;
  logic product_check;
  logic limit_check;
  logic rate_check;
  logic freq_check;
  logic time_corr_fits;

  assign gain_check = valid_q[ST_GAIN] && corrects(tok_q[ST_GAIN]);
  assign product_check = valid_q[ST_GAIN-1] && corrects(tok_q[ST_GAIN-1]);
  assign limit_check = valid_q[ST_LIMIT] && corrects(tok_q[ST_LIMIT]);
  assign rate_check = valid_q[ST_RATEC] && corrects(tok_q[ST_RATEC]);
  assign freq_check = valid_q[ST_FSAT] && corrects(tok_q[ST_FSAT]);
  assign time_corr_fits = tok_q[ST_GAIN].time_corr[TOA_W-1:31] == '0 ||
      tok_q[ST_GAIN].time_corr[TOA_W-1:31] == '1;

  `CTR_ASSERT(time_corr_range_a, gain_check |-> time_corr_fits)
  `CTR_ASSERT(freq_corr_range_a, product_check |-> freq_product[48] == freq_product[47])
  `CTR_ASSERT(
      rate_corr_sign_a,
      limit_check |-> tok_q[ST_LIMIT].rate_limited[31] == tok_q[ST_LIMIT].rate_corr[RATE_CORR_W-1])
  `CTR_ASSERT(
      jerk_corr_sign_a,
      limit_check |-> tok_q[ST_LIMIT].jerk_limited[31] == tok_q[ST_LIMIT].jerk_corr[JERK_CORR_W-1])
  `CTR_ASSERT(rate_sign_a,
              rate_check |-> tok_q[ST_RATEC].state.rate[31] == tok_q[ST_RATEC].rate_sum[32])
  `CTR_ASSERT(jerk_sign_a,
              rate_check |-> tok_q[ST_RATEC].state.jerk[31] == tok_q[ST_RATEC].jerk_sum[32])
  `CTR_ASSERT(
      freq_sign_a,
      freq_check |-> tok_q[ST_FSAT].state.freq[FREQ_W-1] == tok_q[ST_FSAT].freq_updated[FREQ_W])
  // verilator lint_on SYNCASYNCNET

endmodule
