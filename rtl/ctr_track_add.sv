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

  // Add the low words, the upper half chosen by the carry of the lower half
  localparam int unsigned HALF_W = LOW_W / 2;

  logic [HALF_W:0] quarter;
  logic [HALF_W:0] half_zero;
  logic [HALF_W:0] half_one;

  assign quarter   = {1'b0, a_i[HALF_W-1:0]} + {1'b0, b_i[HALF_W-1:0]} + {{HALF_W{1'b0}}, carry_i};
  assign half_zero = {1'b0, a_i[LOW_W-1:HALF_W]} + {1'b0, b_i[LOW_W-1:HALF_W]};
  assign half_one  = {1'b0, a_i[LOW_W-1:HALF_W]} + {1'b0, b_i[LOW_W-1:HALF_W]} + 1'b1;

  always_ff @(posedge clk_i) begin
    low_q    <= {quarter[HALF_W] ? half_one : half_zero, quarter[HALF_W-1:0]};
    a_high_q <= a_i[WIDTH-1:LOW_W];
    b_high_q <= b_i[WIDTH-1:LOW_W];
  end

  // Add the high words with the carry
  always_ff @(posedge clk_i) begin
    sum_q <= {a_high_q + b_high_q + {{(HIGH_W - 1) {1'b0}}, low_q[LOW_W]}, low_q[LOW_W-1:0]};
  end

  assign sum_o = sum_q;

endmodule
