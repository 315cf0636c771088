// FFT delay-feedback butterfly

`include "ctr_assert.svh"

module ctr_fft_bf #(
    parameter int unsigned IN_W = 17,
    parameter int unsigned DELAY = 8,
    parameter bit ROTATE = 1'b0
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

  localparam int unsigned OUT_W = IN_W + 1;
  localparam int unsigned HALF_BIT = $clog2(DELAY);

  // Take the input as it is, or rotate the second element of each -j pair
  logic                    valid;
  logic signed [OUT_W-1:0] in_re;
  logic signed [OUT_W-1:0] in_im;
  logic                    carry;

  if (ROTATE) begin : g_rotate
    logic        [      3:0] in_position_q;
    logic                    rotate;
    logic                    valid_q;
    logic signed [OUT_W-1:0] in_re_q;
    logic signed [OUT_W-1:0] in_im_q;
    logic                    carry_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        in_position_q <= '0;
        valid_q <= 1'b0;
      end else begin
        valid_q <= valid_i;
        if (valid_i) begin
          in_position_q <= in_position_q + 4'd1;
        end
      end
    end

    assign rotate = in_position_q[HALF_BIT+1] && in_position_q[HALF_BIT];

    // Register -j x as (im, ~re) with a carry of one, because selecting the
    // rotation inside the butterfly adds a wide select ahead of its adders.
    always_ff @(posedge clk_i) begin
      if (valid_i) begin
        in_re_q <= rotate ? OUT_W'(im_i) : OUT_W'(re_i);
        in_im_q <= rotate ? ~OUT_W'(re_i) : OUT_W'(im_i);
        carry_q <= rotate;
      end
    end

    assign valid = valid_q;
    assign in_re = in_re_q;
    assign in_im = in_im_q;
    assign carry = carry_q;
  end else begin : g_plain
    assign valid = valid_i;
    assign in_re = OUT_W'(re_i);
    assign in_im = OUT_W'(im_i);
    assign carry = 1'b0;
  end

  // Count the frame position
  logic [3:0] position_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      position_q <= '0;
    end else if (valid) begin
      position_q <= position_q + 4'd1;
    end
  end

  // Mark the second element of a pair
  logic second;

  assign second = valid && position_q[HALF_BIT];

  // Hold the first elements and the differences
  logic signed [OUT_W-1:0] delay_re_q[DELAY];
  logic signed [OUT_W-1:0] delay_im_q[DELAY];
  logic signed [OUT_W-1:0] head_re;
  logic signed [OUT_W-1:0] head_im;
  logic signed [OUT_W-1:0] sum_re;
  logic signed [OUT_W-1:0] sum_im;
  logic signed [OUT_W-1:0] diff_re;
  logic signed [OUT_W-1:0] diff_im;

  assign head_re = delay_re_q[DELAY-1];
  assign head_im = delay_im_q[DELAY-1];

  // Add a + b + carry_in in a parallel-prefix network, the carry entering as
  // an extra low bit of both words
  // Written with plus operators, synthesis of the whole design folded the
  // output select into a ripple chain across the sum, which missed the clock.
  // The prefix network keeps the carry path at log2 of the width.
  typedef logic [OUT_W:0] wide_t;

  function automatic logic [OUT_W-1:0] add_prefix(logic [OUT_W-1:0] a, logic [OUT_W-1:0] b,
                                                  logic carry_in);
    wide_t x;
    wide_t y;
    wide_t generate_bits;
    wide_t propagate_bits;
    x = {a, carry_in};
    y = {b, carry_in};
    generate_bits = x & y;
    propagate_bits = x ^ y;
    for (int span = 1; span <= OUT_W; span = 2 * span) begin
      generate_bits = generate_bits | (propagate_bits & (generate_bits << span));
      propagate_bits = propagate_bits & ((propagate_bits << span) | ((wide_t'(1) << span) - wide_t'(1)));
    end
    return (a ^ b) ^ generate_bits[OUT_W-1:0];
  endfunction

  // Add the second element
  assign sum_re  = add_prefix(head_re, in_re, 1'b0);
  assign sum_im  = add_prefix(head_im, in_im, carry);
  assign diff_re = add_prefix(head_re, ~in_re, 1'b1);
  assign diff_im = add_prefix(head_im, ~in_im, !carry);

  // Delay the valid with the data
  logic [DELAY:0] valid_q;
  logic           shift;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[DELAY-1:0], valid};
    end
  end

  assign valid_o = valid_q[DELAY];

  // Shift only while an element of the last DELAY cycles is in the line. An
  // output then sees the same elements as with a free-running line, and the
  // idle line holds.
  assign shift   = valid || valid_q[DELAY-1:0] != '0;

  always_ff @(posedge clk_i) begin
    if (shift) begin
      delay_re_q[0] <= second ? diff_re : in_re;
      delay_im_q[0] <= second ? diff_im : in_im;
      for (int i = 1; i < DELAY; i++) begin
        delay_re_q[i] <= delay_re_q[i-1];
        delay_im_q[i] <= delay_im_q[i-1];
      end
    end
  end

  // Output sums, then the stored differences
  always_ff @(posedge clk_i) begin
    if (valid_q[DELAY-1]) begin
      re_o <= second ? sum_re : head_re;
      im_o <= second ? sum_im : head_im;
    end
  end

  // The assertions sample rst_ni in their disable clause, which lint takes
  // for a synchronous use of the asynchronous reset. Waive it here only.
  // verilator lint_off SYNCASYNCNET
  // Check that frames arrive whole
  `CTR_ASSERT(frame_whole, position_q != 4'd0 |-> valid)
  // verilator lint_on SYNCASYNCNET

endmodule
