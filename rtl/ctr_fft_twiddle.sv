// FFT twiddle rotation

`include "ctr_assert.svh"

module ctr_fft_twiddle #(
    parameter int unsigned IN_W = 19
) (
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  logic                   valid_i,
    input  logic signed [IN_W-1:0] re_i,
    input  logic signed [IN_W-1:0] im_i,
    output logic                   valid_o,
    output logic signed [  IN_W:0] re_o,
    output logic signed [  IN_W:0] im_o
);

  localparam int unsigned TWIDDLE_W = 16;
  localparam int unsigned TWIDDLE_FRAC = 14;
  localparam int unsigned MULT_LATENCY = 4;
  localparam int unsigned PRODUCT_W = IN_W + TWIDDLE_W;
  localparam int unsigned SUM_W = PRODUCT_W + 1;
  localparam int unsigned OUT_W = IN_W + 1;
  localparam int unsigned LATENCY = MULT_LATENCY + 4;
  localparam int unsigned LOW_W = 16;
  localparam int unsigned HIGH_W = IN_W - LOW_W;
  localparam int unsigned LOW_PRODUCT_W = LOW_W + 1 + TWIDDLE_W;
  localparam int unsigned HIGH_PRODUCT_W = HIGH_W + TWIDDLE_W;

  // Count the frame position
  logic [3:0] position_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      position_q <= '0;
    end else if (valid_i) begin
      position_q <= position_q + 4'd1;
    end
  end

  // Look up W16^e with e = p[1:0] * (p[3] + 2 p[2])
  logic [3:0] exponent;
  logic signed [TWIDDLE_W-1:0] cos_value;
  logic signed [TWIDDLE_W-1:0] sin_value;

  assign exponent = {2'b00, position_q[1:0]} * {2'b00, position_q[2], position_q[3]};

  always_comb begin
    unique case (exponent)
      4'd1: begin
        cos_value = 16'sd15137;
        sin_value = -16'sd6270;
      end
      4'd2: begin
        cos_value = 16'sd11585;
        sin_value = -16'sd11585;
      end
      4'd3: begin
        cos_value = 16'sd6270;
        sin_value = -16'sd15137;
      end
      4'd4: begin
        cos_value = 16'sd0;
        sin_value = -16'sd16384;
      end
      4'd6: begin
        cos_value = -16'sd11585;
        sin_value = -16'sd11585;
      end
      4'd9: begin
        cos_value = -16'sd15137;
        sin_value = 16'sd6270;
      end
      default: begin
        cos_value = 16'sd16384;
        sin_value = 16'sd0;
      end
    endcase
  end

  // Delay the valid with the data
  logic [LATENCY-1:0] valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[LATENCY-2:0], valid_i};
    end
  end

  assign valid_o = valid_q[LATENCY-1];

  // Register operands and twiddle, with the negated twiddle for the products
  // that are subtracted. Each multiplier then has a twiddle register of its
  // own, which synthesis cannot merge with another.
  logic signed [     IN_W-1:0] re_q;
  logic signed [     IN_W-1:0] im_q;
  logic signed [TWIDDLE_W-1:0] cos_q;
  logic signed [TWIDDLE_W-1:0] sin_q;
  logic signed [TWIDDLE_W-1:0] minus_cos_q;
  logic signed [TWIDDLE_W-1:0] minus_sin_q;

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      re_q <= re_i;
      im_q <= im_i;
      cos_q <= cos_value;
      sin_q <= sin_value;
      minus_cos_q <= -cos_value;
      minus_sin_q <= -sin_value;
    end
  end

  // Multiply the low 16 bits and the high bits of each operand apart, so that
  // a twiddle bit drives a single digit row and the first multiplier stage
  // stays inside the clock.
  logic signed [LOW_W:0] re_low;
  logic signed [LOW_W:0] im_low;
  logic signed [HIGH_W-1:0] re_high;
  logic signed [HIGH_W-1:0] im_high;

  assign re_low  = $signed({1'b0, re_q[LOW_W-1:0]});
  assign im_low  = $signed({1'b0, im_q[LOW_W-1:0]});
  assign re_high = re_q[IN_W-1:LOW_W];
  assign im_high = im_q[IN_W-1:LOW_W];

  logic signed [LOW_PRODUCT_W-1:0] low_product[4];
  logic signed [HIGH_PRODUCT_W-1:0] high_product[4];
  logic signed [LOW_W:0] low_operand[4];
  logic signed [HIGH_W-1:0] high_operand[4];
  logic signed [TWIDDLE_W-1:0] twiddle[4];

  // Products re cos, -im sin, re sin and -im cos
  assign low_operand[0] = re_low;
  assign low_operand[1] = im_low;
  assign low_operand[2] = re_low;
  assign low_operand[3] = im_low;
  assign high_operand[0] = re_high;
  assign high_operand[1] = im_high;
  assign high_operand[2] = re_high;
  assign high_operand[3] = im_high;
  assign twiddle[0] = cos_q;
  assign twiddle[1] = minus_sin_q;
  assign twiddle[2] = sin_q;
  assign twiddle[3] = minus_cos_q;

  for (genvar k = 0; k < 4; k++) begin : g_product
    ctr_mult #(
        .A_W    (LOW_W + 1),
        .B_W    (TWIDDLE_W),
        .LATENCY(MULT_LATENCY)
    ) u_low (
        .clk_i(clk_i),
        .a_i  (low_operand[k]),
        .b_i  (twiddle[k]),
        .p_o  (low_product[k])
    );

    ctr_mult #(
        .A_W    (HIGH_W),
        .B_W    (TWIDDLE_W),
        .LATENCY(MULT_LATENCY)
    ) u_high (
        .clk_i(clk_i),
        .a_i  (high_operand[k]),
        .b_i  (twiddle[k]),
        .p_o  (high_product[k])
    );
  end

  // Combine the products, the halves first
  logic signed [LOW_PRODUCT_W:0] low_re_q;
  logic signed [LOW_PRODUCT_W:0] low_im_q;
  logic signed [HIGH_PRODUCT_W:0] high_re_q;
  logic signed [HIGH_PRODUCT_W:0] high_im_q;
  logic signed [SUM_W-1:0] sum_re_q;
  logic signed [SUM_W-1:0] sum_im_q;

  always_ff @(posedge clk_i) begin
    if (valid_q[MULT_LATENCY]) begin
      low_re_q  <= (LOW_PRODUCT_W + 1)'(low_product[0]) + (LOW_PRODUCT_W + 1)'(low_product[1]);
      low_im_q  <= (LOW_PRODUCT_W + 1)'(low_product[2]) - (LOW_PRODUCT_W + 1)'(low_product[3]);
      high_re_q <= (HIGH_PRODUCT_W + 1)'(high_product[0]) + (HIGH_PRODUCT_W + 1)'(high_product[1]);
      high_im_q <= (HIGH_PRODUCT_W + 1)'(high_product[2]) - (HIGH_PRODUCT_W + 1)'(high_product[3]);
    end
    if (valid_q[MULT_LATENCY+1]) begin
      sum_re_q <= (SUM_W'(high_re_q) <<< LOW_W) + SUM_W'(low_re_q);
      sum_im_q <= (SUM_W'(high_im_q) <<< LOW_W) + SUM_W'(low_im_q);
    end
  end

  // Round half up and drop the fraction
  logic signed [SUM_W-1:0] round_re;
  logic signed [SUM_W-1:0] round_im;

  assign round_re = (sum_re_q + SUM_W'(1 << (TWIDDLE_FRAC - 1))) >>> TWIDDLE_FRAC;
  assign round_im = (sum_im_q + SUM_W'(1 << (TWIDDLE_FRAC - 1))) >>> TWIDDLE_FRAC;

  always_ff @(posedge clk_i) begin
    if (valid_q[MULT_LATENCY+2]) begin
      re_o <= OUT_W'(round_re);
      im_o <= OUT_W'(round_im);
    end
  end

  // The assertions sample rst_ni in their disable clause, which lint takes
  // for a synchronous use of the asynchronous reset. Waive it here only.
  // verilator lint_off SYNCASYNCNET
  // Rotation keeps the magnitude, so the dropped bits are sign copies
  `CTR_ASSERT(round_re_fits, valid_q[LATENCY-2] |-> round_re == SUM_W'(OUT_W'(round_re)))
  `CTR_ASSERT(round_im_fits, valid_q[LATENCY-2] |-> round_im == SUM_W'(OUT_W'(round_im)))
  // verilator lint_on SYNCASYNCNET

endmodule
