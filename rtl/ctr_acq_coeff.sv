// Acquisition combine coefficients

`include "ctr_assert.svh"

module ctr_acq_coeff
  import ctr_pkg::*;
#(
    parameter int unsigned ROW_STEP_W  = 21,
    parameter int unsigned ROW_START_W = 30
) (
    input logic        clk_i,
    input logic        rst_ni,
    input logic [31:0] carrier_freq_i,

    // Job accepted by the loader
    input logic                          start_i,
    input sample_time_t [MAX_BURSTS-1:0] first_time_i,
    input grid_offset_t [MAX_BURSTS-1:0] grid_offset_i,
    input logic         [           2:0] bursts_i,
    input decim_t                        decim_i,
    input logic         [           5:0] guard_rows_i,
    input logic         [           4:0] hypotheses_i,
    input logic signed  [          31:0] centre_freq_i,

    // Coefficients, held until the next start
    output logic                          valid_o,
    output logic        [            2:0] bursts_o,
    output logic        [            5:0] guard_o,
    output logic        [            4:0] hypotheses_o,
    output logic        [ ROW_STEP_W-1:0] row_step_o  [MAX_BURSTS],
    output logic signed [ROW_START_W-1:0] row_start_o [MAX_BURSTS],
    output logic        [            2:0] select_o    [MAX_BURSTS][MAX_HYPOTHESES],
    output logic signed [            8:0] bin_low_o,
    output logic signed [            8:0] bin_high_o
);

  localparam int unsigned SPAN_W = 27;
  localparam int unsigned RATE_STEP_W = 24;
  localparam int unsigned ACC_W = 30;
  localparam int unsigned QUOTIENT_W = 24;
  localparam int unsigned DEN_W = 25;
  localparam int unsigned NUM_W = 40;
  localparam int unsigned INVERSE_W = 19;
  localparam int unsigned GRID_W = 9;
  localparam int unsigned A_W = 33;
  localparam int unsigned B_W = 28;
  localparam int unsigned MULT_LATENCY = 5;
  localparam int unsigned PRODUCT_DELAY = MULT_LATENCY + 1;
  localparam int unsigned DIVIDE_CYCLES = 2 * QUOTIENT_W;
  localparam int unsigned SHIFT_MAX = 3;
  localparam int unsigned STEP_W = 7;

  // Constants of the shift formulas
  localparam logic [NUM_W-1:0] RATE_NUMERATOR = NUM_W'(64'd28_125_000 << 15);
  localparam logic [NUM_W-1:0] INVERSE_NUMERATOR = NUM_W'(64'd1 << 24);
  localparam logic signed [A_W-1:0] RATE_WORD = A_W'(1_166_016);
  localparam logic signed [A_W-1:0] DOPPLER_LIMIT = A_W'(12_216_795);
  localparam logic signed [ROW_START_W-1:0] ROW_HALF = ROW_START_W'(1 << 15);

  // Schedule of the multiplier, whose operands are registered, and the dividers
  localparam int unsigned S_INVERSE = 1;
  localparam int unsigned S_SQUARE = 2;
  localparam int unsigned S_RATE_DECIM = 3;
  localparam int unsigned S_CENTRE = 4;
  localparam int unsigned S_CARRIER = S_SQUARE + PRODUCT_DELAY + 1;
  localparam int unsigned S_LIMIT = S_CARRIER + 1;
  localparam int unsigned S_RATE = S_LIMIT + 1;
  localparam int unsigned S_DIVIDE = S_CARRIER + PRODUCT_DELAY + 1;
  localparam int unsigned S_GRID = S_INVERSE + DIVIDE_CYCLES + 2;
  localparam int unsigned S_ROW = S_DIVIDE + DIVIDE_CYCLES + 2;
  localparam int unsigned S_RANGE = S_LIMIT + PRODUCT_DELAY + 1;
  localparam int unsigned S_HYPOTHESIS = S_RATE + MAX_BURSTS + PRODUCT_DELAY;
  localparam int unsigned S_DONE = S_ROW + MAX_BURSTS + PRODUCT_DELAY;

  // Latch the job and step through the schedule
  logic                          busy_q;
  logic         [    STEP_W-1:0] step_q;
  logic         [           2:0] bursts_q;
  logic         [           5:0] guard_q;
  logic         [           4:0] hypotheses_q;
  logic         [           8:0] decim_q;
  logic signed  [          31:0] centre_q;
  logic         [          31:0] carrier_q;
  sample_time_t [MAX_BURSTS-1:0] first_time_q;
  grid_offset_t [MAX_BURSTS-1:0] grid_offset_q;
  logic         [           1:0] last_q;
  decim_t                        decim;

  assign decim = (decim_i < decim_t'(DECIM_MIN)) ? decim_t'(DECIM_MIN) :
                 (decim_i > decim_t'(DECIM_MAX)) ? decim_t'(DECIM_MAX) : decim_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= 1'b0;
      valid_o <= 1'b0;
      step_q <= '0;
      bursts_q <= 3'd1;
      guard_q <= '0;
      hypotheses_q <= 5'd1;
      decim_q <= 9'(DECIM_MIN);
      centre_q <= '0;
      carrier_q <= '0;
      first_time_q <= '0;
      grid_offset_q <= '0;
      last_q <= '0;
    end else if (start_i) begin
      busy_q <= 1'b1;
      valid_o <= 1'b0;
      step_q <= '0;
      bursts_q <= bursts_i;
      guard_q <= (guard_rows_i > 6'(MAX_GUARD_ROWS)) ? 6'(MAX_GUARD_ROWS) : guard_rows_i;
      hypotheses_q <= (hypotheses_i == '0) ? 5'd1 :
                      (hypotheses_i > 5'(MAX_HYPOTHESES)) ? 5'(MAX_HYPOTHESES) : hypotheses_i;
      decim_q <= decim;
      centre_q <= centre_freq_i;
      carrier_q <= carrier_freq_i;
      first_time_q <= first_time_i;
      grid_offset_q <= grid_offset_i;
      last_q <= 2'(bursts_i - 3'd1);
    end else if (busy_q) begin
      step_q <= step_q + STEP_W'(1);
      if (step_q == STEP_W'(S_DONE)) begin
        busy_q  <= 1'b0;
        valid_o <= 1'b1;
      end
    end
  end

  assign bursts_o = bursts_q;
  assign guard_o = guard_q;
  assign hypotheses_o = hypotheses_q;

  // Select the last burst's time and grid offset
  sample_time_t last_time_q;
  grid_offset_t last_grid_q;

  always_ff @(posedge clk_i) begin
    if (busy_q && step_q == STEP_W'(0)) begin
      last_time_q <= first_time_q[last_q];
      last_grid_q <= grid_offset_q[last_q];
    end
  end

  // Take each burst's span to the last one in two halves, then limit it
  logic        [      24:0] span_low_q [MAX_BURSTS];
  logic        [      23:0] span_high_q[MAX_BURSTS];
  logic        [SPAN_W-1:0] span_q     [MAX_BURSTS];
  logic signed [GRID_W-1:0] grid_diff_q[MAX_BURSTS];
  logic signed [GRID_W-1:0] grid_last;
  logic signed [GRID_W-1:0] grid_own   [MAX_BURSTS];

  assign grid_last = $signed({1'b0, last_grid_q});

  for (genvar k = 0; k < MAX_BURSTS; k++) begin : g_span
    assign grid_own[k] = $signed({1'b0, grid_offset_q[k]});

    always_ff @(posedge clk_i) begin
      if (busy_q && step_q == STEP_W'(1)) begin
        span_low_q[k]  <= {1'b0, last_time_q[23:0]} - {1'b0, first_time_q[k][23:0]};
        grid_diff_q[k] <= (3'(k) >= bursts_q) ? '0 : grid_last - grid_own[k];
      end
      if (busy_q && step_q == STEP_W'(2)) begin
        span_high_q[k] <= last_time_q[47:24] - first_time_q[k][47:24] - 24'(span_low_q[k][24]);
      end
      if (busy_q && step_q == STEP_W'(3)) begin
        if (3'(k) >= bursts_q) begin
          span_q[k] <= '0;
        end else if (span_high_q[k][23:SPAN_W-24] != '0) begin
          span_q[k] <= '1;
        end else begin
          span_q[k] <= {span_high_q[k][SPAN_W-25:0], span_low_q[k][23:0]};
        end
      end
    end
  end

  // Feed the shared multiplier from the schedule
  logic signed [        A_W-1:0] mult_a;
  logic signed [        B_W-1:0] mult_b;
  logic signed [        A_W-1:0] mult_a_q;
  logic signed [        B_W-1:0] mult_b_q;
  logic signed [    A_W+B_W-1:0] product;
  logic        [  INVERSE_W-1:0] inverse_q;
  logic        [           17:0] square_q;
  logic        [           29:0] rate_decim_q;
  logic        [      DEN_W-1:0] den_q;
  logic signed [           41:0] centre_decim_q;
  logic        [           32:0] limit_decim_q;
  logic        [RATE_STEP_W-1:0] rate_step_q    [MAX_BURSTS];
  logic        [ QUOTIENT_W-1:0] quotient_q;

  always_comb begin
    mult_a = '0;
    mult_b = '0;
    if (step_q == STEP_W'(S_SQUARE)) begin
      mult_a = A_W'(decim_q);
      mult_b = B_W'(decim_q);
    end
    if (step_q == STEP_W'(S_RATE_DECIM)) begin
      mult_a = RATE_WORD;
      mult_b = B_W'(decim_q);
    end
    for (int k = 0; k < MAX_BURSTS; k++) begin
      if (step_q == STEP_W'(S_RATE + k)) begin
        mult_a = A_W'(rate_decim_q);
        mult_b = B_W'(span_q[k]);
      end
      if (step_q == STEP_W'(S_ROW + k)) begin
        mult_a = A_W'(quotient_q);
        mult_b = B_W'(span_q[k]);
      end
      if (step_q == STEP_W'(S_GRID + k)) begin
        mult_a = A_W'(grid_diff_q[k]);
        mult_b = B_W'(inverse_q);
      end
    end
    if (step_q == STEP_W'(S_CENTRE)) begin
      mult_a = A_W'(centre_q);
      mult_b = B_W'(decim_q);
    end
    if (step_q == STEP_W'(S_CARRIER)) begin
      mult_a = A_W'(carrier_q);
      mult_b = B_W'(square_q);
    end
    if (step_q == STEP_W'(S_LIMIT)) begin
      mult_a = DOPPLER_LIMIT;
      mult_b = B_W'(decim_q);
    end
  end

  // Register the operands, because the step decode and the operand select
  // take most of a cycle ahead of the first partial-product level.
  always_ff @(posedge clk_i) begin
    mult_a_q <= mult_a;
    mult_b_q <= mult_b;
  end

  ctr_mult #(
      .A_W    (A_W),
      .B_W    (B_W),
      .LATENCY(MULT_LATENCY)
  ) u_mult (
      .clk_i(clk_i),
      .a_i  (mult_a_q),
      .b_i  (mult_b_q),
      .p_o  (product)
  );

  // Capture the products as they leave the multiplier
  always_ff @(posedge clk_i) begin
    if (busy_q) begin
      if (step_q == STEP_W'(S_SQUARE + PRODUCT_DELAY)) begin
        square_q <= 18'(product);
      end
      if (step_q == STEP_W'(S_RATE_DECIM + PRODUCT_DELAY)) begin
        rate_decim_q <= 30'(product);
      end
      for (int k = 0; k < MAX_BURSTS; k++) begin
        if (step_q == STEP_W'(S_RATE + k + PRODUCT_DELAY)) begin
          rate_step_q[k] <= RATE_STEP_W'(product >>> 32);
        end
        if (step_q == STEP_W'(S_ROW + k + PRODUCT_DELAY)) begin
          row_step_o[k] <= ROW_STEP_W'(product >>> 31);
        end
        if (step_q == STEP_W'(S_GRID + k + PRODUCT_DELAY)) begin
          row_start_o[k] <= ROW_START_W'(product >>> 8) + ROW_HALF;
        end
      end
      if (step_q == STEP_W'(S_CENTRE + PRODUCT_DELAY)) begin
        centre_decim_q <= 42'(product);
      end
      if (step_q == STEP_W'(S_CARRIER + PRODUCT_DELAY)) begin
        den_q <= DEN_W'(product >>> 24);
      end
      if (step_q == STEP_W'(S_LIMIT + PRODUCT_DELAY)) begin
        limit_decim_q <= 33'(product);
      end
    end
  end

  // Divide the rate constant by R^2 fc, and 2^24 by R, two cycles a bit
  logic [DEN_W-1:0] divide_den[2];
  logic [NUM_W-1:0] divide_num[2];
  logic [QUOTIENT_W-1:0] divide_quotient[2];
  logic divide_start[2];
  logic divide_busy[2];

  assign divide_den[0]   = den_q;
  assign divide_num[0]   = RATE_NUMERATOR;
  assign divide_start[0] = busy_q && step_q == STEP_W'(S_DIVIDE);
  assign divide_den[1]   = DEN_W'(decim_q);
  assign divide_num[1]   = INVERSE_NUMERATOR;
  assign divide_start[1] = busy_q && step_q == STEP_W'(S_INVERSE);

  for (genvar d = 0; d < 2; d++) begin : g_divide
    localparam int unsigned LOW_W = DEN_W / 2;
    localparam int unsigned HIGH_W = DEN_W + 1 - LOW_W;

    logic [       DEN_W:0] shifted;
    logic [       LOW_W:0] low_diff_q;
    logic [      HIGH_W:0] high_diff;
    logic [       DEN_W:0] shifted_q;
    logic [     DEN_W-1:0] remainder_q;
    logic [QUOTIENT_W-1:0] result_q;
    logic [QUOTIENT_W-1:0] bits_q;
    logic [     DEN_W-1:0] den_latch_q;
    logic [           5:0] count_q;
    logic                  half_q;
    logic                  saturate_q;
    logic                  fits;
    logic [          15:0] num_high;

    // The quotient fits 24 bits exactly when the numerator's top 16 bits are below the divisor
    assign num_high = divide_num[d][NUM_W-1:QUOTIENT_W];
    assign fits = divide_den[d][DEN_W-1:16] != '0 || num_high < divide_den[d][15:0];

    assign shifted = {remainder_q, bits_q[QUOTIENT_W-1]};
    assign high_diff = {1'b0, shifted_q[DEN_W:LOW_W]} - {1'b0, 1'b0, den_latch_q[DEN_W-1:LOW_W]} -
        (HIGH_W + 1)'(low_diff_q[LOW_W]);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        divide_busy[d] <= 1'b0;
        count_q <= '0;
        half_q <= 1'b0;
      end else if (divide_start[d]) begin
        divide_busy[d] <= 1'b1;
        count_q <= '0;
        half_q <= 1'b0;
      end else if (divide_busy[d]) begin
        half_q <= !half_q;
        if (half_q) begin
          count_q <= count_q + 6'd1;
          if (count_q == 6'(QUOTIENT_W - 1)) begin
            divide_busy[d] <= 1'b0;
          end
        end
      end
    end

    // Subtract the low half first, then the high half with its borrow
    always_ff @(posedge clk_i) begin
      if (divide_start[d]) begin
        remainder_q <= DEN_W'(num_high);
        bits_q <= divide_num[d][QUOTIENT_W-1:0];
        den_latch_q <= divide_den[d];
        saturate_q <= !fits;
        result_q <= '0;
      end else if (divide_busy[d] && !half_q) begin
        shifted_q <= shifted;
        low_diff_q <= {1'b0, shifted[LOW_W-1:0]} - {1'b0, den_latch_q[LOW_W-1:0]};
        bits_q <= bits_q << 1;
      end else if (divide_busy[d]) begin
        result_q <= {result_q[QUOTIENT_W-2:0], !high_diff[HIGH_W]};
        if (!high_diff[HIGH_W]) begin
          remainder_q <= DEN_W'({high_diff[HIGH_W-1:0], low_diff_q[LOW_W-1:0]});
        end else begin
          remainder_q <= DEN_W'(shifted_q);
        end
      end
    end

    assign divide_quotient[d] = saturate_q ? '1 : result_q;
  end

  always_ff @(posedge clk_i) begin
    if (busy_q && step_q == STEP_W'(S_ROW - 1)) begin
      quotient_q <= divide_quotient[0];
    end
    if (busy_q && step_q == STEP_W'(S_GRID - 1)) begin
      inverse_q <= INVERSE_W'(divide_quotient[1]);
    end
  end

  // Find the bins inside the Doppler limit, adding the low 25 bits first
  logic               high_borrow;
  logic               low_carry;
  logic               high_borrow_q;
  logic               low_carry_q;
  logic signed [17:0] high_sum;
  logic signed [17:0] low_sum;
  logic signed [42:0] twice_centre;
  logic signed [42:0] limit_wide;

  assign twice_centre = {centre_decim_q, 1'b0};
  assign limit_wide = 43'(limit_decim_q);
  assign high_borrow = limit_wide[24:0] < twice_centre[24:0];
  assign low_carry = limit_wide[24:0] > ~twice_centre[24:0];
  assign high_sum = limit_wide[42:25] - twice_centre[42:25] - 18'(high_borrow_q);
  assign low_sum = limit_wide[42:25] + twice_centre[42:25] + 18'(low_carry_q);

  always_ff @(posedge clk_i) begin
    if (busy_q && step_q == STEP_W'(S_RANGE)) begin
      high_borrow_q <= high_borrow;
      low_carry_q   <= low_carry;
    end
    if (busy_q && step_q == STEP_W'(S_RANGE + 1)) begin
      bin_high_o <= (high_sum > 18'sd128) ? 9'sd128 : (high_sum < -18'sd129) ? -9'sd129 :
                    9'(high_sum);
      bin_low_o <= (low_sum > 18'sd129) ? -9'sd129 : (low_sum < -18'sd128) ? 9'sd128 : -9'(low_sum);
    end
  end

  // Step the bin shift of each hypothesis by an accumulator
  logic [4:0] hypothesis;
  logic       hypothesis_step;

  assign hypothesis = 5'(step_q - STEP_W'(S_HYPOTHESIS + 1));
  assign hypothesis_step = busy_q && step_q > STEP_W'(S_HYPOTHESIS) &&
      step_q <= STEP_W'(S_HYPOTHESIS + MAX_HYPOTHESES);

  for (genvar k = 0; k < MAX_BURSTS; k++) begin : g_hypothesis
    logic signed [ACC_W-1:0] acc_q;
    logic signed [ACC_W-1:0] rounded;
    logic signed [      5:0] shift;

    assign rounded = acc_q + ACC_W'(1 << 23);
    assign shift   = -6'(rounded >>> 24);

    always_ff @(posedge clk_i) begin
      if (busy_q && step_q == STEP_W'(S_HYPOTHESIS)) begin
        acc_q <= -(ACC_W'(rate_step_q[k]) <<< 3);
      end else if (hypothesis_step) begin
        acc_q <= acc_q + ACC_W'(rate_step_q[k]);
      end
    end

    always_ff @(posedge clk_i) begin
      if (hypothesis_step) begin
        select_o[k][hypothesis] <= (shift > 6'sd3) ? 3'(2 * SHIFT_MAX) :
                                   (shift < -6'sd3) ? 3'd0 : 3'(shift + 6'sd3);
      end
    end
  end

  // The assertions sample rst_ni in their disable clause, which lint takes
  // for a synchronous use of the asynchronous reset. Waive it here only.
  // verilator lint_off SYNCASYNCNET
  // Check the divider timing and the settings
  `CTR_ASSERT(quotient_on_time, busy_q && step_q == STEP_W'(S_ROW - 1) |-> !divide_busy[0])
  `CTR_ASSERT(inverse_on_time, busy_q && step_q == STEP_W'(S_GRID - 1) |-> !divide_busy[1])
  `CTR_ASSERT(inverse_fits, busy_q && step_q == STEP_W'(S_GRID) |-> 32'(inverse_q) <= 32'h4_0000)
  `CTR_ASSERT(start_when_idle, start_i |-> !busy_q)
  `CTR_ASSERT(bursts_range, start_i |-> bursts_i >= 3'd1 && bursts_i <= 3'(MAX_BURSTS))
  // verilator lint_on SYNCASYNCNET

endmodule
