// Correlator peak measurements

`include "ctr_assert.svh"

module ctr_corr_post
  import ctr_pkg::*;
#(
    parameter int unsigned OFFSET_W = 6,
    parameter int unsigned SUM_W = SAMPLE_W + 9,
    parameter int unsigned POWER_W = 2 * SUM_W - 2,
    parameter int unsigned NOISE_W = POWER_W + OFFSET_W,
    parameter int unsigned VECTOR_W = 2 * SUM_W
) (
    input logic clk_i,
    input logic rst_ni,
    input logic start_i,

    // Correlation outcome
    input logic signed [   SUM_W-1:0] sum_i_i      [3],
    input logic signed [   SUM_W-1:0] sum_q_i      [3],
    input logic signed [VECTOR_W-1:0] vector_i_i,
    input logic signed [VECTOR_W-1:0] vector_q_i,
    input logic        [ POWER_W-1:0] peak_power_i,
    input logic        [ NOISE_W-1:0] noise_i,
    input logic        [  OFFSET_W:0] noise_count_i,
    input logic        [OFFSET_W-1:0] peak_i,

    // Job settings
    input logic         [OFFSET_W:0] offsets_i,
    input logic         [       8:0] ref_count_i,
    input decim_t                    decim_i,
    input logic         [       7:0] bin_i,
    input logic                      first_odd_i,
    input logic         [       8:0] first_row_i,
    input sample_time_t              first_time_i,

    // Measurements
    output logic               done_o,
    output logic               edge_o,
    output toa_t               toa_o,
    output logic signed [31:0] resid_freq_o,
    output logic        [15:0] angle_o,
    output logic        [15:0] cn0_o
);

  localparam int unsigned CORDIC_W = 30;
  localparam int unsigned ANGLE_W = 16;
  localparam int unsigned CORDIC_LATENCY = 2 * ANGLE_W + 6;
  localparam int unsigned LENGTH_W = $clog2(VECTOR_W + 1);
  localparam int unsigned MAG_W = SUM_W + 1;
  localparam int unsigned LOG2_W = 64;
  localparam int unsigned LOG2_OUT_W = $clog2(LOG2_W) + 8;
  localparam int unsigned LOG2_LATENCY = 3;
  localparam int unsigned DELTA_W = LOG2_OUT_W + 4;
  localparam int unsigned DIV_N_W = 40;
  localparam int unsigned DIV_D_W = SUM_W;
  localparam int unsigned DIV_LATENCY = 2 * DIV_N_W;
  localparam int unsigned MULT_LATENCY = 3;
  localparam int unsigned FREQ_W = 27;
  localparam int unsigned SPAN_W = 18;
  localparam int unsigned STEP_W = 8;
  localparam logic signed [15:0] DB_PER_OCTAVE = 16'sd12330;
  localparam logic [15:0] DB_RATE = 16'd19070;

  // Schedule of the steps
  localparam int unsigned STEP_ARITH = 3;
  localparam int unsigned STEP_LOG2_SUM = LOG2_LATENCY + 5;
  localparam int unsigned STEP_CN0 = STEP_LOG2_SUM + MULT_LATENCY;
  localparam int unsigned STEP_MAGNITUDES = CORDIC_LATENCY + 3;
  localparam int unsigned STEP_VECTORS = CORDIC_LATENCY + 4;
  localparam int unsigned STEP_FEED = STEP_VECTORS + 1;
  localparam int unsigned STEP_DIVIDE = STEP_FEED + MULT_LATENCY;
  localparam int unsigned STEP_FRACTION = STEP_DIVIDE + 2 + DIV_LATENCY;
  localparam int unsigned STEP_SLIP = STEP_FRACTION + 3;
  localparam int unsigned STEP_LAST = STEP_SLIP + MULT_LATENCY + 1;

  logic              active_q;
  logic [STEP_W-1:0] step_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      step_q   <= '0;
    end else if (start_i) begin
      active_q <= 1'b1;
      step_q   <= '0;
    end else if (active_q) begin
      step_q <= step_q + 1'b1;
      if (step_q == STEP_W'(STEP_LAST)) begin
        active_q <= 1'b0;
      end
    end
  end

  // Add two words, the upper half chosen by the lower carry
  localparam int unsigned ADD_W = 33;
  localparam int unsigned ADD_LOW_W = 16;

  function automatic logic [ADD_W-1:0] add_split(logic [ADD_W-1:0] a, logic [ADD_W-1:0] b);
    logic [ADD_LOW_W:0] low;
    logic [ADD_W-ADD_LOW_W-1:0] high_zero;
    logic [ADD_W-ADD_LOW_W-1:0] high_one;
    low = {1'b0, a[ADD_LOW_W-1:0]} + {1'b0, b[ADD_LOW_W-1:0]};
    high_zero = a[ADD_W-1:ADD_LOW_W] + b[ADD_W-1:ADD_LOW_W];
    high_one = a[ADD_W-1:ADD_LOW_W] + b[ADD_W-1:ADD_LOW_W] + 1'b1;
    return {low[ADD_LOW_W] ? high_one : high_zero, low[ADD_LOW_W-1:0]};
  endfunction

  function automatic logic at_step(input logic [STEP_W-1:0] step, input int unsigned wanted);
    return 32'(step) == wanted;
  endfunction

  // Normalize the phase vector, whose angle alone is used
  logic        [VECTOR_W-1:0] significant;
  logic        [LENGTH_W-1:0] length;
  logic        [LENGTH_W-1:0] length_q;
  logic signed [CORDIC_W-1:0] scaled_i_q;
  logic signed [CORDIC_W-1:0] scaled_q_q;

  assign significant = (vector_i_i ^ {VECTOR_W{vector_i_i[VECTOR_W-1]}}) |
                       (vector_q_i ^ {VECTOR_W{vector_q_i[VECTOR_W-1]}});

  always_comb begin
    length = '0;
    for (int unsigned k = 0; k < VECTOR_W; k++) begin
      if (significant[k]) begin
        length = LENGTH_W'(k + 1);
      end
    end
  end

  // Shift left by CORDIC_W - 1 first, so that one right shift by the length
  // serves both directions
  localparam int unsigned RAISED_W = VECTOR_W + CORDIC_W - 1;

  logic signed [RAISED_W-1:0] raised_i;
  logic signed [RAISED_W-1:0] raised_q;

  assign raised_i = {vector_i_i, (CORDIC_W - 1)'(0)};
  assign raised_q = {vector_q_i, (CORDIC_W - 1)'(0)};

  always_ff @(posedge clk_i) begin
    if (active_q) begin
      length_q   <= length;
      scaled_i_q <= CORDIC_W'(raised_i >>> length_q);
      scaled_q_q <= CORDIC_W'(raised_q >>> length_q);
    end
  end

  // Feed the four vectors to the CORDIC
  logic                       cordic_valid;
  logic signed [CORDIC_W-1:0] cordic_x;
  logic signed [CORDIC_W-1:0] cordic_y;
  logic                       cordic_valid_out;
  logic        [ ANGLE_W-1:0] cordic_angle;
  logic        [  CORDIC_W:0] cordic_magnitude;

  always_comb begin
    cordic_valid = active_q && step_q < STEP_W'(4);
    unique case (step_q[1:0])
      2'd0: begin
        cordic_x = CORDIC_W'(sum_i_i[0]);
        cordic_y = CORDIC_W'(sum_q_i[0]);
      end
      2'd1: begin
        cordic_x = CORDIC_W'(sum_i_i[1]);
        cordic_y = CORDIC_W'(sum_q_i[1]);
      end
      2'd2: begin
        cordic_x = CORDIC_W'(sum_i_i[2]);
        cordic_y = CORDIC_W'(sum_q_i[2]);
      end
      default: begin
        cordic_x = scaled_i_q;
        cordic_y = scaled_q_q;
      end
    endcase
  end

  ctr_cordic #(
      .IN_W   (CORDIC_W),
      .ANGLE_W(ANGLE_W)
  ) u_cordic (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .valid_i    (cordic_valid),
      .x_i        (cordic_x),
      .y_i        (cordic_y),
      .valid_o    (cordic_valid_out),
      .angle_o    (cordic_angle),
      .magnitude_o(cordic_magnitude)
  );

  // Capture magnitudes and angles as they leave
  logic [MAG_W-1:0] magnitude_q[3];
  logic [ANGLE_W-1:0] peak_angle_q;
  logic [ANGLE_W-1:0] vector_angle_q;

  always_ff @(posedge clk_i) begin
    for (int unsigned v = 0; v < 3; v++) begin
      if (active_q && at_step(step_q, CORDIC_LATENCY + v)) begin
        magnitude_q[v] <= MAG_W'(cordic_magnitude);
      end
    end
    if (active_q && at_step(step_q, CORDIC_LATENCY + 1)) begin
      peak_angle_q <= cordic_angle;
    end
    if (active_q && at_step(step_q, CORDIC_LATENCY + 3)) begin
      vector_angle_q <= cordic_angle;
    end
  end

  // Feed the five logarithms
  logic                  log2_valid;
  logic [    LOG2_W-1:0] log2_in;
  logic                  log2_valid_out;
  logic [LOG2_OUT_W-1:0] log2_out;

  always_comb begin
    log2_valid = active_q && step_q < STEP_W'(5);
    unique case (step_q[2:0])
      3'd0: log2_in = LOG2_W'(peak_power_i);
      3'd1: log2_in = LOG2_W'(noise_count_i);
      3'd2: log2_in = LOG2_W'(noise_i);
      3'd3: log2_in = LOG2_W'(ref_count_i);
      default: log2_in = LOG2_W'(decim_i);
    endcase
  end

  ctr_log2 #(
      .IN_W  (LOG2_W),
      .FRAC_W(8)
  ) u_log2 (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(log2_valid),
      .x_i    (log2_in),
      .valid_o(log2_valid_out),
      .log2_o (log2_out)
  );

  // Add the first two logarithms and subtract the rest
  // The step decode is registered a cycle ahead, to keep it off the add.
  logic                      delta_first_q;
  logic                      delta_plus_q;
  logic signed [DELTA_W-1:0] delta_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      delta_first_q <= 1'b0;
      delta_plus_q  <= 1'b0;
    end else begin
      delta_first_q <= active_q && at_step(step_q, LOG2_LATENCY - 1);
      delta_plus_q  <= active_q && at_step(step_q, LOG2_LATENCY);
    end
  end

  always_ff @(posedge clk_i) begin
    if (active_q && log2_valid_out) begin
      if (delta_first_q) begin
        delta_q <= DELTA_W'(log2_out);
      end else if (delta_plus_q) begin
        delta_q <= delta_q + DELTA_W'(log2_out);
      end else begin
        delta_q <= delta_q - DELTA_W'(log2_out);
      end
    end
  end

  // Scale to decibels
  logic signed [DELTA_W+15:0] db_product;
  logic signed [        31:0] db_value;
  logic        [        15:0] cn0_q;

  ctr_mult #(
      .A_W    (DELTA_W),
      .B_W    (16),
      .LATENCY(MULT_LATENCY)
  ) u_db (
      .clk_i(clk_i),
      .a_i  (delta_q),
      .b_i  (DB_PER_OCTAVE),
      .p_o  (db_product)
  );

  // Fold the rounding half and the rate constant into one 32-bit add
  localparam logic signed [31:0] DB_OFFSET = (32'(DB_RATE) << 12) + 32'd2048;

  logic signed [31:0] db_sum;

  assign db_sum   = 32'(db_product) + DB_OFFSET;
  assign db_value = db_sum >>> 12;

  // The value lies between 23 and 232 dB-Hz for every input, so it needs no clamp
  always_ff @(posedge clk_i) begin
    if (active_q && at_step(step_q, STEP_CN0)) begin
      cn0_q <= (noise_i == '0) ? '0 : db_value[15:0];
    end
  end

  // Multiply the peak row by R and the rotation bin by the peak's local sample
  logic signed [      10:0] row;
  logic signed [      20:0] row_product;
  // Only the product modulo 256 is used, because the rotation phase wraps
  // verilator lint_off UNUSEDSIGNAL
  logic signed [      16:0] phase_product;
  // verilator lint_on UNUSEDSIGNAL
  logic        [       7:0] phase_back_q;
  logic        [      32:0] base_low_q;
  logic        [TOA_W-33:0] base_high_q;
  toa_t                     toa_base_q;

  assign row = $signed(11'(first_row_i) + 11'(peak_i));

  ctr_mult #(
      .A_W    (11),
      .B_W    (10),
      .LATENCY(MULT_LATENCY)
  ) u_row (
      .clk_i(clk_i),
      .a_i  (row),
      .b_i  ($signed({1'b0, decim_i})),
      .p_o  (row_product)
  );

  ctr_mult #(
      .A_W    (9),
      .B_W    (8),
      .LATENCY(MULT_LATENCY)
  ) u_phase (
      .clk_i(clk_i),
      .a_i  ($signed({1'b0, bin_i})),
      .b_i  ($signed(8'(first_odd_i) + 8'(peak_i))),
      .p_o  (phase_product)
  );

  // Scale the bin and R by the preamble preamble_len
  logic        [       6:0] preamble_len;
  logic signed [      15:0] bin_product;
  logic signed [      17:0] span_product;
  logic signed [      15:0] bin_scaled_q;
  logic        [SPAN_W-1:0] span_q;

  assign preamble_len = ref_count_i[8:2];

  ctr_mult #(
      .A_W    (8),
      .B_W    (8),
      .LATENCY(MULT_LATENCY)
  ) u_bin_scale (
      .clk_i(clk_i),
      .a_i  ($signed(bin_i)),
      .b_i  ($signed({1'b0, preamble_len})),
      .p_o  (bin_product)
  );

  ctr_mult #(
      .A_W    (8),
      .B_W    (10),
      .LATENCY(MULT_LATENCY)
  ) u_span (
      .clk_i(clk_i),
      .a_i  ($signed({1'b0, preamble_len})),
      .b_i  ($signed({1'b0, decim_i})),
      .p_o  (span_product)
  );

  always_ff @(posedge clk_i) begin
    if (active_q && at_step(step_q, STEP_ARITH)) begin
      bin_scaled_q <= bin_product;
      span_q <= span_product;
      phase_back_q <= phase_product[7:0];
      base_low_q <= add_split(
          {1'b0, first_time_i[31-TOA_FRAC_W:0], TOA_FRAC_W'(0)}, 33'(row_product <<< TOA_FRAC_W)
      );
      base_high_q <= first_time_i[TIME_W-1:32-TOA_FRAC_W];
    end
    if (active_q && at_step(step_q, STEP_ARITH + 1)) begin
      toa_base_q <= {base_high_q + (TOA_W - 32)'(base_low_q[32]), base_low_q[31:0]};
    end
  end

  // Prepare the interpolation and the frequency
  logic        [  MAG_W-1:0] low_q;
  logic        [  MAG_W-1:0] spread_q;
  logic        [DIV_D_W-1:0] fall_q;
  logic                      fall_positive_q;
  logic                      right_higher_q;
  logic signed [ FREQ_W-1:0] freq_q;
  logic        [  ANGLE_W:0] vector_abs_q;
  logic        [ANGLE_W-1:0] angle_q;
  logic                      edge_q;
  logic signed [ANGLE_W-1:0] vector_signed;

  assign vector_signed = $signed(vector_angle_q);

  always_ff @(posedge clk_i) begin
    if (active_q && at_step(step_q, STEP_MAGNITUDES)) begin
      low_q <= (magnitude_q[0] < magnitude_q[2]) ? magnitude_q[0] : magnitude_q[2];
      spread_q <= (magnitude_q[2] >= magnitude_q[0]) ? magnitude_q[2] - magnitude_q[0] :
                                                       magnitude_q[0] - magnitude_q[2];
      right_higher_q <= magnitude_q[2] >= magnitude_q[0];
      edge_q <= peak_i == '0 || (OFFSET_W + 1)'(peak_i) + 1'b1 == offsets_i;
    end
    if (active_q && at_step(step_q, STEP_VECTORS)) begin
      freq_q <= (FREQ_W'(vector_signed) <<< 3) + (FREQ_W'(bin_scaled_q) <<< 12);
      vector_abs_q <= vector_signed[ANGLE_W-1] ? -(ANGLE_W + 1)'(vector_signed) :
                                                 (ANGLE_W + 1)'(vector_signed);
    end
  end

  always_ff @(posedge clk_i) begin
    if (active_q && at_step(step_q, STEP_FEED)) begin
      fall_positive_q <= magnitude_q[1] > low_q;
      fall_q <= DIV_D_W'(magnitude_q[1] - low_q);
    end
  end

  // Scale the spread by 32 R
  logic [MAG_W+10:0] spread_product;

  // The spread is ready a step before the vectors, so this multiplier takes
  // the extra stage that its fine digit split needs to meet the clock.
  ctr_mult #(
      .A_W    (MAG_W + 1),
      .B_W    (10),
      .LATENCY(MULT_LATENCY + 1)
  ) u_spread (
      .clk_i(clk_i),
      .a_i  ($signed({1'b0, spread_q})),
      .b_i  ($signed({1'b0, decim_i})),
      .p_o  (spread_product)
  );

  // Divide for the fraction, the frequency and the angle step
  logic [        32:0] numerator_low_q;
  logic [DIV_N_W-33:0] numerator_high_q;
  logic                div_valid_q;
  logic [ DIV_N_W-1:0] div_numerator_q;
  logic [ DIV_D_W-1:0] div_denominator_q;
  logic [  FREQ_W-1:0] freq_magnitude_q;
  logic [ DIV_N_W-1:0] freq_numerator_q;
  logic [   ANGLE_W:0] step_numerator_q;
  logic                div_valid_out;
  logic [ DIV_N_W-1:0] div_quotient;

  always_ff @(posedge clk_i) begin
    if (active_q && at_step(step_q, STEP_FEED)) begin
      freq_magnitude_q <= freq_q[FREQ_W-1] ? FREQ_W'(-freq_q) : FREQ_W'(freq_q);
    end
  end

  // Add the rounding halves of the frequency and the angle step
  always_ff @(posedge clk_i) begin
    if (active_q && at_step(step_q, STEP_DIVIDE)) begin
      freq_numerator_q <= (DIV_N_W'(freq_magnitude_q) << 12) + DIV_N_W'(span_q >> 1);
      step_numerator_q <= vector_abs_q + (ANGLE_W + 1)'({preamble_len, 1'b0});
    end
  end

  // Add the rounding half to the scaled spread in two parts
  logic [DIV_N_W-1:0] spread_scaled;

  assign spread_scaled = DIV_N_W'(spread_product) << 5;

  always_ff @(posedge clk_i) begin
    if (active_q && at_step(step_q, STEP_DIVIDE)) begin
      numerator_low_q  <= {1'b0, spread_scaled[31:0]} + 33'(fall_q >> 1);
      numerator_high_q <= spread_scaled[DIV_N_W-1:32];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      div_valid_q <= 1'b0;
      div_numerator_q <= '0;
      div_denominator_q <= '0;
    end else begin
      div_valid_q <= 1'b0;
      if (active_q && at_step(step_q, STEP_DIVIDE + 1)) begin
        div_valid_q <= 1'b1;
        div_numerator_q <= {
          numerator_high_q + (DIV_N_W - 32)'(numerator_low_q[32]), numerator_low_q[31:0]
        };
        div_denominator_q <= fall_q;
      end else if (active_q && at_step(step_q, STEP_DIVIDE + 2)) begin
        div_valid_q <= 1'b1;
        div_numerator_q <= freq_numerator_q;
        div_denominator_q <= DIV_D_W'(span_q);
      end else if (active_q && at_step(step_q, STEP_DIVIDE + 3)) begin
        div_valid_q <= 1'b1;
        div_numerator_q <= DIV_N_W'(step_numerator_q);
        div_denominator_q <= DIV_D_W'({preamble_len, 2'b00});
      end
    end
  end

  ctr_div #(
      .N_W  (DIV_N_W),
      .D_W  (DIV_D_W),
      .SPLIT(1'b1)
  ) u_div (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .valid_i      (div_valid_q),
      .numerator_i  (div_numerator_q),
      .denominator_i(div_denominator_q),
      .valid_o      (div_valid_out),
      .quotient_o   (div_quotient)
  );

  // Limit the fraction to half a step and sign it
  logic        [DIV_N_W-1:0] half_step;
  logic signed [       15:0] fraction_q;
  logic signed [       31:0] resid_q;
  logic        [       32:0] toa_low_q;
  logic        [ TOA_W-33:0] toa_high_q;
  toa_t                      toa_q;
  logic signed [ANGLE_W-1:0] angle_step_q;

  assign half_step = DIV_N_W'(decim_i) << 5;

  always_ff @(posedge clk_i) begin
    if (active_q && at_step(step_q, STEP_FRACTION)) begin
      if (edge_q || !fall_positive_q) begin
        fraction_q <= '0;
      end else if (div_quotient > half_step) begin
        fraction_q <= right_higher_q ? 16'(half_step) : -16'(half_step);
      end else begin
        fraction_q <= right_higher_q ? 16'(div_quotient) : -16'(div_quotient);
      end
    end
    if (active_q && at_step(step_q, STEP_FRACTION + 1)) begin
      resid_q <= freq_q[FREQ_W-1] ? -32'(div_quotient) : 32'(div_quotient);
      toa_low_q <= add_split({1'b0, toa_base_q[31:0]}, {1'b0, 32'(fraction_q)});
      toa_high_q <= toa_base_q[TOA_W-1:32] + {(TOA_W - 32) {fraction_q[15]}};
    end
    if (active_q && at_step(step_q, STEP_FRACTION + 2)) begin
      toa_q <= {toa_high_q + (TOA_W - 32)'(toa_low_q[32]), toa_low_q[31:0]};
      angle_step_q <= vector_signed[ANGLE_W-1] ? -ANGLE_W'(div_quotient) : ANGLE_W'(div_quotient);
    end
  end

  // Move the angle back to the first reference sample, one term a step
  always_ff @(posedge clk_i) begin
    if (active_q && at_step(step_q, STEP_VECTORS)) begin
      angle_q <= peak_angle_q - vector_angle_q;
    end
    if (active_q && at_step(step_q, STEP_FEED)) begin
      angle_q <= angle_q + {phase_back_q, 8'h00};
    end
    if (active_q && at_step(step_q, STEP_FRACTION + 3)) begin
      angle_q <= angle_q + angle_step_q;
    end
  end

  // Advance the angle from the integer offset to the time of arrival
  logic signed [47:0] slip_product;
  logic [ANGLE_W-1:0] final_angle_q;

  // The operands are ready one step before STEP_SLIP, so this multiplier takes
  // one more stage and its product is still taken at the same step.
  ctr_mult #(
      .A_W    (32),
      .B_W    (16),
      .LATENCY(MULT_LATENCY + 1)
  ) u_slip (
      .clk_i(clk_i),
      .a_i  (resid_q),
      .b_i  (fraction_q),
      .p_o  (slip_product)
  );


  always_ff @(posedge clk_i) begin
    if (active_q && at_step(step_q, STEP_SLIP + MULT_LATENCY)) begin
      final_angle_q <= angle_q + ANGLE_W'(slip_product >>> 22) + ANGLE_W'(slip_product[21]);
    end
  end

  assign done_o = active_q && at_step(step_q, STEP_LAST);
  assign edge_o = edge_q;
  assign toa_o = toa_q;
  assign resid_freq_o = resid_q;
  assign angle_o = final_angle_q;
  assign cn0_o = cn0_q;

  // Check the schedule against the unit latencies
  logic cordic_out_window;
  logic log2_out_window;
  logic div_out_window;
  logic magnitude_window;

  assign cordic_out_window = active_q && step_q >= STEP_W'(CORDIC_LATENCY) &&
                             step_q < STEP_W'(CORDIC_LATENCY + 4);
  assign log2_out_window = active_q && step_q >= STEP_W'(LOG2_LATENCY) &&
                           step_q < STEP_W'(LOG2_LATENCY + 5);
  assign div_out_window = active_q && (at_step(
      step_q, STEP_FRACTION
  ) || at_step(
      step_q, STEP_FRACTION + 1
  ) || at_step(
      step_q, STEP_FRACTION + 2
  ));
  assign magnitude_window = cordic_out_window && step_q != STEP_W'(CORDIC_LATENCY + 3);

  // The assertions sample rst_ni in their disable clause, which lint takes for a
  // synchronous use of the asynchronous reset. Waive that warning here only.
  // verilator lint_off SYNCASYNCNET
  `CTR_ASSERT(cordic_on_time_a, cordic_out_window |-> cordic_valid_out)
  `CTR_ASSERT(log2_on_time_a, log2_out_window |-> log2_valid_out)
  `CTR_ASSERT(div_on_time_a, div_out_window |-> div_valid_out)
  `CTR_ASSERT(magnitude_range_a, magnitude_window |-> cordic_magnitude[CORDIC_W:MAG_W] == '0)
  `CTR_ASSERT(cn0_range_a, active_q && at_step(step_q, STEP_CN0) |-> db_value[31:16] == '0)
  `CTR_ASSERT(db_range_a, active_q && at_step(step_q, STEP_CN0
                          ) |-> db_product[DELTA_W+15:31] == {(DELTA_W - 15) {db_product[31]}})
  `CTR_ASSERT(start_idle_a, start_i |-> !active_q)
  // verilator lint_on SYNCASYNCNET

endmodule
