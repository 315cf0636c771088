// Two-stage wide adder

module ctr_track_add #(
    parameter int unsigned WIDTH = 48
) (
    input  logic             clk_i,
    input  logic [WIDTH-1:0] a_i,
    input  logic [WIDTH-1:0] b_i,
    input  logic             carry_i,
    output logic [WIDTH-1:0] sum_o
);

  localparam int unsigned LOW_W = 32;
  localparam int unsigned HIGH_W = WIDTH - LOW_W;

  if (WIDTH <= LOW_W || WIDTH > 2 * LOW_W) begin : g_width_check
    $error("ctr_track_add: WIDTH %0d outside 33 to 64", WIDTH);
  end

  logic [LOW_W:0]    low_q;
  logic [HIGH_W-1:0] a_high_q;
  logic [HIGH_W-1:0] b_high_q;
  logic [WIDTH-1:0]  sum_q;

  // Add the low words with their carry out
  logic [LOW_W:0] low;

  ctr_track_sum #(
      .WIDTH(LOW_W + 1)
  ) u_low (
      .a_i    ({1'b0, a_i[LOW_W-1:0]}),
      .b_i    ({1'b0, b_i[LOW_W-1:0]}),
      .carry_i(carry_i),
      .sum_o  (low)
  );

  always_ff @(posedge clk_i) begin
    low_q    <= low;
    a_high_q <= a_i[WIDTH-1:LOW_W];
    b_high_q <= b_i[WIDTH-1:LOW_W];
  end

  // Add the high words with the carry
  logic [HIGH_W-1:0] high;

  ctr_track_sum #(
      .WIDTH(HIGH_W)
  ) u_high (
      .a_i    (a_high_q),
      .b_i    (b_high_q),
      .carry_i(low_q[LOW_W]),
      .sum_o  (high)
  );

  always_ff @(posedge clk_i) begin
    sum_q <= {high, low_q[LOW_W-1:0]};
  end

  assign sum_o = sum_q;

endmodule
