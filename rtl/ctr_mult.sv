// Pipelined signed multiplier

module ctr_mult #(
    parameter int unsigned A_W = 16,
    parameter int unsigned B_W = 16,
    parameter int unsigned LATENCY = 2
) (
    input  logic                      clk_i,
    input  logic signed [    A_W-1:0] a_i,
    input  logic signed [    B_W-1:0] b_i,
    output logic signed [A_W+B_W-1:0] p_o
);

  localparam int unsigned DIGIT_W = 16;
  localparam int unsigned P_W = A_W + B_W;
  localparam int unsigned A_DIGITS = (A_W + DIGIT_W - 1) / DIGIT_W;
  localparam int unsigned B_DIGITS = (B_W + DIGIT_W - 1) / DIGIT_W;
  localparam int unsigned PARTS = A_DIGITS * B_DIGITS;
  localparam int unsigned LEVELS = $clog2(PARTS);
  localparam int unsigned MIN_LATENCY = 1 + LEVELS;
  localparam int unsigned INPUT_STAGES = (LATENCY > MIN_LATENCY) ? LATENCY - MIN_LATENCY : 0;
  localparam int unsigned PART_W = (P_W < 2 * DIGIT_W + 2) ? P_W : 2 * DIGIT_W + 2;

  // Terms left at each level of the adder tree
  function automatic int unsigned level_terms(int unsigned level);
    return (PARTS + (1 << level) - 1) >> level;
  endfunction

  if (LATENCY < MIN_LATENCY) begin : g_latency_check
    $error(
        "ctr_mult: LATENCY %0d below the %0d stages a %0dx%0d product needs",
        LATENCY,
        MIN_LATENCY,
        A_W,
        B_W
    );
  end

  // Delay the operands by the spare stages
  logic signed [A_W-1:0] a_pipe[INPUT_STAGES+1];
  logic signed [B_W-1:0] b_pipe[INPUT_STAGES+1];

  assign a_pipe[0] = a_i;
  assign b_pipe[0] = b_i;

  for (genvar s = 0; s < INPUT_STAGES; s++) begin : g_input
    always_ff @(posedge clk_i) begin
      a_pipe[s+1] <= a_pipe[s];
      b_pipe[s+1] <= b_pipe[s];
    end
  end

  logic signed [A_W-1:0] a_op;
  logic signed [B_W-1:0] b_op;

  assign a_op = a_pipe[INPUT_STAGES];
  assign b_op = b_pipe[INPUT_STAGES];

  // Partial products and their adder tree
  logic signed [P_W-1:0] tree_q[LEVELS+1][PARTS];

  if (PARTS == 1) begin : g_single

    always_ff @(posedge clk_i) begin
      tree_q[0][0] <= a_op * b_op;
    end

  end else begin : g_split

    // Split into 16-bit digits, unsigned below the top digit
    logic signed [DIGIT_W:0] a_digit[A_DIGITS];
    logic signed [DIGIT_W:0] b_digit[B_DIGITS];

    for (genvar i = 0; i < A_DIGITS; i++) begin : g_a_digit
      if (i == A_DIGITS - 1) begin : g_top
        assign a_digit[i] = (DIGIT_W + 1)'($signed(a_op[A_W-1:DIGIT_W*i]));
      end else begin : g_low
        assign a_digit[i] = $signed({1'b0, a_op[DIGIT_W*i+:DIGIT_W]});
      end
    end

    for (genvar j = 0; j < B_DIGITS; j++) begin : g_b_digit
      if (j == B_DIGITS - 1) begin : g_top
        assign b_digit[j] = (DIGIT_W + 1)'($signed(b_op[B_W-1:DIGIT_W*j]));
      end else begin : g_low
        assign b_digit[j] = $signed({1'b0, b_op[DIGIT_W*j+:DIGIT_W]});
      end
    end

    for (genvar i = 0; i < A_DIGITS; i++) begin : g_row
      for (genvar j = 0; j < B_DIGITS; j++) begin : g_col
        logic signed [PART_W-1:0] part;

        assign part = a_digit[i] * b_digit[j];

        always_ff @(posedge clk_i) begin
          tree_q[0][i*B_DIGITS+j] <= P_W'(part) <<< (DIGIT_W * (i + j));
        end
      end
    end

    // Add pairs, one level a stage
    for (genvar l = 0; l < LEVELS; l++) begin : g_level
      for (genvar k = 0; k < level_terms(l + 1); k++) begin : g_term
        if (2 * k + 1 < level_terms(l)) begin : g_add
          always_ff @(posedge clk_i) begin
            tree_q[l+1][k] <= tree_q[l][2*k] + tree_q[l][2*k+1];
          end
        end else begin : g_pass
          always_ff @(posedge clk_i) begin
            tree_q[l+1][k] <= tree_q[l][2*k];
          end
        end
      end
    end

  end

  assign p_o = tree_q[LEVELS][0];

endmodule
