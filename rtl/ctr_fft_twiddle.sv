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
  localparam int unsigned LATENCY = MULT_LATENCY + 3;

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

  // Register operands and twiddle, one copy for each multiplier
  // Each operand bit feeds dozens of partial-product gates, so the copies keep
  // the fan-out of one register to a single multiplier.
  logic signed [IN_W-1:0] re_q[2];
  logic signed [IN_W-1:0] im_q[2];
  logic signed [TWIDDLE_W-1:0] cos_q[2];
  logic signed [TWIDDLE_W-1:0] sin_q[2];

  always_ff @(posedge clk_i) begin
    for (int k = 0; k < 2; k++) begin
      re_q[k]  <= re_i;
      im_q[k]  <= im_i;
      cos_q[k] <= cos_value;
      sin_q[k] <= sin_value;
    end
  end

  // Multiply by the twiddle
  logic signed [PRODUCT_W-1:0] re_cos;
  logic signed [PRODUCT_W-1:0] im_sin;
  logic signed [PRODUCT_W-1:0] re_sin;
  logic signed [PRODUCT_W-1:0] im_cos;

  ctr_mult #(
      .A_W    (IN_W),
      .B_W    (TWIDDLE_W),
      .LATENCY(MULT_LATENCY)
  ) u_re_cos (
      .clk_i(clk_i),
      .a_i  (re_q[0]),
      .b_i  (cos_q[0]),
      .p_o  (re_cos)
  );

  ctr_mult #(
      .A_W    (IN_W),
      .B_W    (TWIDDLE_W),
      .LATENCY(MULT_LATENCY)
  ) u_im_sin (
      .clk_i(clk_i),
      .a_i  (im_q[0]),
      .b_i  (sin_q[0]),
      .p_o  (im_sin)
  );

  ctr_mult #(
      .A_W    (IN_W),
      .B_W    (TWIDDLE_W),
      .LATENCY(MULT_LATENCY)
  ) u_re_sin (
      .clk_i(clk_i),
      .a_i  (re_q[1]),
      .b_i  (sin_q[1]),
      .p_o  (re_sin)
  );

  ctr_mult #(
      .A_W    (IN_W),
      .B_W    (TWIDDLE_W),
      .LATENCY(MULT_LATENCY)
  ) u_im_cos (
      .clk_i(clk_i),
      .a_i  (im_q[1]),
      .b_i  (cos_q[1]),
      .p_o  (im_cos)
  );

  // Combine the products
  logic signed [SUM_W-1:0] sum_re_q;
  logic signed [SUM_W-1:0] sum_im_q;

  always_ff @(posedge clk_i) begin
    sum_re_q <= SUM_W'(re_cos) - SUM_W'(im_sin);
    sum_im_q <= SUM_W'(re_sin) + SUM_W'(im_cos);
  end

  // Round half up and drop the fraction
  logic signed [SUM_W-1:0] round_re;
  logic signed [SUM_W-1:0] round_im;

  assign round_re = (sum_re_q + SUM_W'(1 << (TWIDDLE_FRAC - 1))) >>> TWIDDLE_FRAC;
  assign round_im = (sum_im_q + SUM_W'(1 << (TWIDDLE_FRAC - 1))) >>> TWIDDLE_FRAC;

  always_ff @(posedge clk_i) begin
    re_o <= OUT_W'(round_re);
    im_o <= OUT_W'(round_im);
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

  // The assertions sample rst_ni in their disable clause, which lint takes
  // for a synchronous use of the asynchronous reset. Waive it here only.
  // verilator lint_off SYNCASYNCNET
  // Rotation keeps the magnitude, so the dropped bits are sign copies
  `CTR_ASSERT(round_re_fits, valid_q[LATENCY-2] |-> round_re == SUM_W'(OUT_W'(round_re)))
  `CTR_ASSERT(round_im_fits, valid_q[LATENCY-2] |-> round_im == SUM_W'(OUT_W'(round_im)))
  // verilator lint_on SYNCASYNCNET

endmodule
