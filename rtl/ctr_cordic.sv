// Vectoring CORDIC

`include "ctr_assert.svh"

module ctr_cordic #(
    parameter int unsigned IN_W = 32,
    parameter int unsigned ANGLE_W = 16
) (
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic                      valid_i,
    input  logic signed [   IN_W-1:0] x_i,
    input  logic signed [   IN_W-1:0] y_i,
    output logic                      valid_o,
    output logic        [ANGLE_W-1:0] angle_o,
    output logic        [     IN_W:0] magnitude_o
);

  localparam int unsigned GUARD_W = 4;
  localparam int unsigned Z_W = ANGLE_W + GUARD_W;
  localparam int unsigned XY_W = IN_W + 2;
  localparam int unsigned ITERATIONS = ANGLE_W + 2;
  localparam int unsigned LATENCY = 2 * ITERATIONS + 2;
  localparam int unsigned LOW_W = XY_W / 2;
  localparam int unsigned HIGH_W = XY_W - LOW_W;

  if (ANGLE_W < 4 || ANGLE_W > 27) begin : g_angle_check
    $error("ctr_cordic: ANGLE_W %0d outside 4 to 27", ANGLE_W);
  end

  // Arctangent step of an iteration in 2^-Z_W turns, rounded half up
  function automatic logic [Z_W-1:0] atan_step(input logic [4:0] index);
    logic [63:0] turns;
    turns = 64'(ctr_tables_pkg::atan_turns(index));
    return Z_W'((turns + (64'd1 << (31 - Z_W))) >> (32 - Z_W));
  endfunction

  logic                   valid_q[ITERATIONS+1];
  logic signed [XY_W-1:0] x_q    [ITERATIONS+1];
  logic signed [XY_W-1:0] y_q    [ITERATIONS+1];
  logic        [ Z_W-1:0] z_q    [ITERATIONS+1];

  // Fold the left half plane over by half a turn
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q[0] <= 1'b0;
    end else begin
      valid_q[0] <= valid_i;
    end
  end

  // Hold every stage while no vector passes
  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      if (x_i[IN_W-1]) begin
        x_q[0] <= -XY_W'(x_i);
        y_q[0] <= -XY_W'(y_i);
        z_q[0] <= Z_W'(1) << (Z_W - 1);
      end else begin
        x_q[0] <= XY_W'(x_i);
        y_q[0] <= XY_W'(y_i);
        z_q[0] <= '0;
      end
    end
  end

  // Rotate towards the x axis, one iteration in two stages
  // The next direction is the sign of the full sum, so each iteration adds
  // its lower halves in one stage and its upper halves in the next.
  for (genvar k = 0; k < ITERATIONS; k++) begin : g_iteration
    localparam logic [Z_W-1:0] STEP = atan_step(5'(k));

    logic              clockwise;
    logic [  XY_W-1:0] x_operand;
    logic [  XY_W-1:0] y_operand;
    logic [   LOW_W:0] x_low;
    logic [   LOW_W:0] y_low;
    logic              half_valid_q;
    logic [   LOW_W:0] x_low_q;
    logic [   LOW_W:0] y_low_q;
    logic [HIGH_W-1:0] x_high_q;
    logic [HIGH_W-1:0] y_high_q;
    logic [HIGH_W-1:0] x_addend_q;
    logic [HIGH_W-1:0] y_addend_q;
    logic [   Z_W-1:0] z_half_q;

    // Subtract by adding the complement and a carry
    assign clockwise = !y_q[k][XY_W-1];
    assign x_operand = clockwise ? XY_W'(y_q[k] >>> k) : ~XY_W'(y_q[k] >>> k);
    assign y_operand = clockwise ? ~XY_W'(x_q[k] >>> k) : XY_W'(x_q[k] >>> k);
    assign x_low = {1'b0, x_q[k][LOW_W-1:0]} + {1'b0, x_operand[LOW_W-1:0]} +
                   (LOW_W + 1)'(!clockwise);
    assign y_low = {1'b0, y_q[k][LOW_W-1:0]} + {1'b0, y_operand[LOW_W-1:0]} +
                   (LOW_W + 1)'(clockwise);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        half_valid_q <= 1'b0;
        valid_q[k+1] <= 1'b0;
      end else begin
        half_valid_q <= valid_q[k];
        valid_q[k+1] <= half_valid_q;
      end
    end

    // Add the lower halves and step the angle
    always_ff @(posedge clk_i) begin
      if (valid_q[k]) begin
        x_low_q    <= x_low;
        y_low_q    <= y_low;
        x_high_q   <= x_q[k][XY_W-1:LOW_W];
        y_high_q   <= y_q[k][XY_W-1:LOW_W];
        x_addend_q <= x_operand[XY_W-1:LOW_W];
        y_addend_q <= y_operand[XY_W-1:LOW_W];
        z_half_q   <= clockwise ? z_q[k] + STEP : z_q[k] - STEP;
      end
    end

    // Add the upper halves with the carry
    always_ff @(posedge clk_i) begin
      if (half_valid_q) begin
        x_q[k+1] <= {x_high_q + x_addend_q + HIGH_W'(x_low_q[LOW_W]), x_low_q[LOW_W-1:0]};
        y_q[k+1] <= {y_high_q + y_addend_q + HIGH_W'(y_low_q[LOW_W]), y_low_q[LOW_W-1:0]};
        z_q[k+1] <= z_half_q;
      end
    end
  end

  // Round the angle to ANGLE_W bits
  logic [ANGLE_W-1:0] angle_rounded;

  assign angle_rounded = ANGLE_W'((z_q[ITERATIONS] + Z_W'(1 << (GUARD_W - 1))) >> GUARD_W);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_o <= 1'b0;
    end else begin
      valid_o <= valid_q[ITERATIONS];
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_q[ITERATIONS]) begin
      angle_o <= angle_rounded;
      magnitude_o <= x_q[ITERATIONS][IN_W:0];
    end
  end

  // Check latency and magnitude sign
  // The assertions sample rst_ni in their disable clause, which lint takes for a
  // synchronous use of the asynchronous reset. Waive that warning here only.
  // verilator lint_off SYNCASYNCNET
  `CTR_ASSERT_KNOWN(valid_known_a, valid_o)
  `CTR_ASSERT(latency_a, valid_i |-> ##LATENCY valid_o)
  `CTR_ASSERT(magnitude_sign_a, valid_q[ITERATIONS] |-> !x_q[ITERATIONS][XY_W-1])
  // verilator lint_on SYNCASYNCNET

endmodule
