// Streaming 16-point FFT

`include "ctr_assert.svh"

module ctr_fft16 #(
    parameter int unsigned IN_W = 17
) (
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  logic                   valid_i,
    input  logic signed [IN_W-1:0] re_i,
    input  logic signed [IN_W-1:0] im_i,
    output logic                   valid_o,
    output logic signed [IN_W+4:0] re_o,
    output logic signed [IN_W+4:0] im_o
);

  // Run the first butterfly pair
  logic                   bf0_valid;
  logic signed [  IN_W:0] bf0_re;
  logic signed [  IN_W:0] bf0_im;
  logic                   bf1_valid;
  logic signed [IN_W+1:0] bf1_re;
  logic signed [IN_W+1:0] bf1_im;

  ctr_fft_bf #(
      .IN_W  (IN_W),
      .DELAY (8),
      .ROTATE(1'b0)
  ) u_bf0 (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(valid_i),
      .re_i   (re_i),
      .im_i   (im_i),
      .valid_o(bf0_valid),
      .re_o   (bf0_re),
      .im_o   (bf0_im)
  );

  ctr_fft_bf #(
      .IN_W  (IN_W + 1),
      .DELAY (4),
      .ROTATE(1'b1)
  ) u_bf1 (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(bf0_valid),
      .re_i   (bf0_re),
      .im_i   (bf0_im),
      .valid_o(bf1_valid),
      .re_o   (bf1_re),
      .im_o   (bf1_im)
  );

  // Rotate between the pairs
  logic                   tw_valid;
  logic signed [IN_W+2:0] tw_re;
  logic signed [IN_W+2:0] tw_im;

  ctr_fft_twiddle #(
      .IN_W(IN_W + 2)
  ) u_twiddle (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(bf1_valid),
      .re_i   (bf1_re),
      .im_i   (bf1_im),
      .valid_o(tw_valid),
      .re_o   (tw_re),
      .im_o   (tw_im)
  );

  // The assertions sample rst_ni in their disable clause, which lint takes
  // for a synchronous use of the asynchronous reset. Waive it here only.
  // verilator lint_off SYNCASYNCNET
  // Run the second butterfly pair
  logic                   bf2_valid;
  logic signed [IN_W+3:0] bf2_re;
  logic signed [IN_W+3:0] bf2_im;

  ctr_fft_bf #(
      .IN_W  (IN_W + 3),
      .DELAY (2),
      .ROTATE(1'b0)
  ) u_bf2 (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(tw_valid),
      .re_i   (tw_re),
      .im_i   (tw_im),
      .valid_o(bf2_valid),
      .re_o   (bf2_re),
      .im_o   (bf2_im)
  );

  ctr_fft_bf #(
      .IN_W  (IN_W + 4),
      .DELAY (1),
      .ROTATE(1'b1)
  ) u_bf3 (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(bf2_valid),
      .re_i   (bf2_re),
      .im_i   (bf2_im),
      .valid_o(valid_o),
      .re_o   (re_o),
      .im_o   (im_o)
  );

  `CTR_ASSERT_KNOWN(valid_known, valid_o)
  // verilator lint_on SYNCASYNCNET

endmodule
