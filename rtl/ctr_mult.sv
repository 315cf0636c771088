// Pipelined signed multiplier

module ctr_mult #(
    parameter int unsigned A_W           = 16,
    parameter int unsigned B_W           = 16,
    parameter int unsigned LATENCY       = 2,
    parameter bit          SPLIT_PRODUCT = 1'b0
) (
    input  logic                      clk_i,
    input  logic signed [    A_W-1:0] a_i,
    input  logic signed [    B_W-1:0] b_i,
    output logic signed [A_W+B_W-1:0] p_o
);

  // Digits of an operand, the top digit one bit wider to hold the sign
  function automatic int unsigned digits(int unsigned width, int unsigned digit_w);
    return (width <= digit_w + 1) ? 1 : (width + digit_w - 2) / digit_w;
  endfunction

  localparam int unsigned P_W = A_W + B_W;
  localparam bit SWAP = B_W > A_W;
  localparam int unsigned X_W = SWAP ? B_W : A_W;
  localparam int unsigned Y_W = SWAP ? A_W : B_W;
  localparam int unsigned X_DIGIT_W = 16;
  localparam int unsigned WORD_W = 32;

  // Use 16x8 digit products and 32-bit carry segments when the latency allows.
  // With less latency the multiplier falls back to 16x16 digits and full-width
  // adds, which miss 450 MHz, so a caller should pass at least FINE_LATENCY.
  localparam int unsigned FINE_PARTS = digits(X_W, X_DIGIT_W) * digits(Y_W, 8);
  localparam int unsigned FINE_SEGMENTS = (P_W + WORD_W - 1) / WORD_W;
  localparam int unsigned FINE_LATENCY = int'(SPLIT_PRODUCT) + $clog2(FINE_PARTS) + FINE_SEGMENTS;
  localparam bit FINE = LATENCY >= FINE_LATENCY;

  localparam int unsigned Y_DIGIT_W = FINE ? 8 : 16;
  localparam int unsigned X_DIGITS = digits(X_W, X_DIGIT_W);
  localparam int unsigned Y_DIGITS = digits(Y_W, Y_DIGIT_W);
  localparam int unsigned PARTS = X_DIGITS * Y_DIGITS;
  localparam int unsigned LEVELS = $clog2(PARTS);
  localparam int unsigned SEGMENTS = FINE ? FINE_SEGMENTS : 1;
  localparam int unsigned SEGMENT_W = FINE ? WORD_W : P_W;
  localparam int unsigned FIELD_W = SEGMENT_W + 2;
  // An operand of one digit keeps its own width, so a narrow one adds no
  // rows of copied sign bits
  localparam int unsigned X_BITS = (X_DIGITS == 1) ? X_W : X_DIGIT_W + 1;
  localparam int unsigned Y_BITS = (Y_DIGITS == 1) ? Y_W : Y_DIGIT_W + 1;
  localparam int unsigned ROW_W = X_BITS + Y_BITS;
  localparam int unsigned ROWS = Y_BITS + 1;
  localparam int unsigned PART_W = (P_W < ROW_W) ? P_W : ROW_W;
  localparam int unsigned TOP_W = P_W - SEGMENT_W * (SEGMENTS - 1);
  localparam int unsigned MIN_LATENCY = 1 + int'(SPLIT_PRODUCT) + LEVELS + SEGMENTS - 1;
  localparam int unsigned INPUT_STAGES = (LATENCY > MIN_LATENCY) ? LATENCY - MIN_LATENCY : 0;

  // A tree node keeps 32-bit segments, each with two carry bits for the one above
  typedef logic [SEGMENTS-1:0][FIELD_W-1:0] node_t;

  typedef logic [ROW_W-1:0] row_t;

  // Baugh-Wooley constant row, which removes the bias of the inverted sign terms
  localparam row_t CORRECTION = (row_t'(1) << (X_BITS - 1)) + (row_t'(1) << (Y_BITS - 1)) -
      (row_t'(1) << (ROW_W - 1));

  // Rows left after each carry-save level of a digit product
  function automatic int unsigned csa_rows(int unsigned level);
    int unsigned rows;
    rows = ROWS;
    for (int unsigned l = 0; l < level; l++) begin
      rows = rows - rows / 3;
    end
    return rows;
  endfunction

  function automatic int unsigned csa_levels();
    int unsigned levels;
    levels = 0;
    for (int unsigned l = 0; l < ROWS; l++) begin
      if (csa_rows(l) > 2) begin
        levels = l + 1;
      end
    end
    return levels;
  endfunction

  localparam int unsigned CSA_LEVELS = csa_levels();

  // Add the two carry-save rows in a parallel-prefix network
  // A plus operator here, or a carry select built from plus operators, was
  // merged by synthesis into one ripple adder across the row, which took half
  // the cycle in the whole design. The prefix network keeps the carry path at
  // log2 of the width.
  function automatic row_t add_rows(row_t a, row_t b);
    row_t generate_bits;
    row_t propagate_bits;
    generate_bits  = a & b;
    propagate_bits = a ^ b;
    for (int span = 1; span < ROW_W; span = 2 * span) begin
      generate_bits = generate_bits | (propagate_bits & (generate_bits << span));
      propagate_bits = propagate_bits & ((propagate_bits << span) | ((row_t'(1) << span) - row_t'(1)));
    end
    return (a ^ b) ^ {generate_bits[ROW_W-2:0], 1'b0};
  endfunction

  // Terms left at each level of the adder tree
  function automatic int unsigned level_terms(int unsigned level);
    return (PARTS + (1 << level) - 1) >> level;
  endfunction

  // Add two fields in a parallel-prefix network, for the reason given above
  function automatic logic [FIELD_W-1:0] add_fields(logic [FIELD_W-1:0] a, logic [FIELD_W-1:0] b);
    logic [FIELD_W-1:0] generate_bits;
    logic [FIELD_W-1:0] propagate_bits;
    generate_bits  = a & b;
    propagate_bits = a ^ b;
    for (int span = 1; span < FIELD_W; span = 2 * span) begin
      generate_bits = generate_bits | (propagate_bits & (generate_bits << span));
      propagate_bits = propagate_bits & ((propagate_bits << span) | ((FIELD_W'(1) << span) - FIELD_W'(1)));
    end
    return (a ^ b) ^ {generate_bits[FIELD_W-2:0], 1'b0};
  endfunction

  // Add two nodes, each segment taking the carries of the one below
  // The carries are summed first and merged in carry-save form, so each
  // segment needs one prefix add.
  function automatic node_t add_nodes(node_t a, node_t b);
    node_t sum;
    logic [FIELD_W-1:0] x;
    logic [FIELD_W-1:0] y;
    logic [FIELD_W-1:0] z;
    for (int k = 0; k < SEGMENTS; k++) begin
      x = FIELD_W'(a[k][SEGMENT_W-1:0]);
      y = FIELD_W'(b[k][SEGMENT_W-1:0]);
      z = '0;
      if (k > 0) begin
        z = FIELD_W'(a[k-1][FIELD_W-1:SEGMENT_W]) + FIELD_W'(b[k-1][FIELD_W-1:SEGMENT_W]);
      end
      sum[k] = add_fields(x ^ y ^ z, ((x & y) | (x & z) | (y & z)) << 1);
    end
    return sum;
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

  // Order the operands wide first
  logic signed [X_W-1:0] x_in;
  logic signed [Y_W-1:0] y_in;

  if (SWAP) begin : g_swap
    assign x_in = b_i;
    assign y_in = a_i;
  end else begin : g_keep
    assign x_in = a_i;
    assign y_in = b_i;
  end

  // Delay the operands by the spare stages
  logic signed [X_W-1:0] x_pipe[INPUT_STAGES+1];
  logic signed [Y_W-1:0] y_pipe[INPUT_STAGES+1];

  assign x_pipe[0] = x_in;
  assign y_pipe[0] = y_in;

  for (genvar s = 0; s < INPUT_STAGES; s++) begin : g_input
    always_ff @(posedge clk_i) begin
      x_pipe[s+1] <= x_pipe[s];
      y_pipe[s+1] <= y_pipe[s];
    end
  end

  logic signed [X_W-1:0] x_op;
  logic signed [Y_W-1:0] y_op;

  assign x_op = x_pipe[INPUT_STAGES];
  assign y_op = y_pipe[INPUT_STAGES];

  // Split into digits, unsigned below the top digit
  logic signed [X_BITS-1:0] x_digit[X_DIGITS];
  logic signed [Y_BITS-1:0] y_digit[Y_DIGITS];

  for (genvar i = 0; i < X_DIGITS; i++) begin : g_x_digit
    if (i == X_DIGITS - 1) begin : g_top
      assign x_digit[i] = X_BITS'($signed(x_op[X_W-1:X_DIGIT_W*i]));
    end else begin : g_low
      assign x_digit[i] = $signed({1'b0, x_op[X_DIGIT_W*i+:X_DIGIT_W]});
    end
  end

  for (genvar j = 0; j < Y_DIGITS; j++) begin : g_y_digit
    if (j == Y_DIGITS - 1) begin : g_top
      assign y_digit[j] = Y_BITS'($signed(y_op[Y_W-1:Y_DIGIT_W*j]));
    end else begin : g_low
      assign y_digit[j] = $signed({1'b0, y_op[Y_DIGIT_W*j+:Y_DIGIT_W]});
    end
  end

  // Register the digit products in segments
  // Each product is summed from its Baugh-Wooley rows in carry-save form and
  // one prefix add. A plain product operator gives a ripple adder that misses
  // the clock even for a 17x9 digit product.
  node_t tree_q[LEVELS+1][PARTS];

  // Narrow operands leave top bits of the rows unused, which synthesis removes
  // verilator lint_off UNUSEDSIGNAL
  for (genvar i = 0; i < X_DIGITS; i++) begin : g_row
    for (genvar j = 0; j < Y_DIGITS; j++) begin : g_col
      // Split the rows for lint, which otherwise takes the levels for a loop
      row_t                           csa     [CSA_LEVELS+1][ROWS]  /* verilator split_var */;
      row_t                           part;
      logic  [               P_W-1:0] shifted;
      logic  [SEGMENTS*SEGMENT_W-1:0] padded;
      node_t                          node;

      // Form the rows, the sign row and column inverted
      for (genvar r = 0; r < Y_BITS; r++) begin : g_pp
        localparam logic [X_BITS-1:0] SIGN_BIT = (X_BITS)'(1) << (X_BITS - 1);
        localparam logic [X_BITS-1:0] INVERT = (r == Y_BITS - 1) ? ~SIGN_BIT : SIGN_BIT;
        logic [X_BITS-1:0] bits;

        assign bits = (x_digit[i] & {X_BITS{y_digit[j][r]}}) ^ INVERT;
        assign csa[0][r] = row_t'(bits) << r;
      end

      assign csa[0][Y_BITS] = CORRECTION;

      // Compress three rows into two, level by level
      for (genvar l = 0; l < CSA_LEVELS; l++) begin : g_csa
        localparam int unsigned GROUPS = csa_rows(l) / 3;
        localparam int unsigned LEFT = csa_rows(l) % 3;

        for (genvar g = 0; g < GROUPS; g++) begin : g_group
          row_t a;
          row_t b;
          row_t c;

          assign a = csa[l][3*g];
          assign b = csa[l][3*g+1];
          assign c = csa[l][3*g+2];
          assign csa[l+1][2*g] = a ^ b ^ c;
          assign csa[l+1][2*g+1] = ((a & b) | (a & c) | (b & c)) << 1;
        end

        for (genvar k = 0; k < LEFT; k++) begin : g_keep
          assign csa[l+1][2*GROUPS+k] = csa[l][3*GROUPS+k];
        end
      end

      // Register the two carry-save rows before their add when asked, which
      // costs a stage of latency and keeps the compression and the add apart
      row_t sum_row;
      row_t carry_row;

      if (SPLIT_PRODUCT) begin : g_split
        always_ff @(posedge clk_i) begin
          sum_row   <= csa[CSA_LEVELS][0];
          carry_row <= csa[CSA_LEVELS][1];
        end
      end else begin : g_direct
        assign sum_row   = csa[CSA_LEVELS][0];
        assign carry_row = csa[CSA_LEVELS][1];
      end

      assign part    = add_rows(sum_row, carry_row);
      assign shifted = P_W'($signed(part[PART_W-1:0])) << (X_DIGIT_W * i + Y_DIGIT_W * j);
      assign padded  = (SEGMENTS * SEGMENT_W)'(shifted);

      for (genvar k = 0; k < SEGMENTS; k++) begin : g_segment
        assign node[k] = FIELD_W'(padded[SEGMENT_W*k+:SEGMENT_W]);
      end

      always_ff @(posedge clk_i) begin
        tree_q[0][i*Y_DIGITS+j] <= node;
      end
    end
  end
  // verilator lint_on UNUSEDSIGNAL

  // Add pairs, one level a stage
  for (genvar l = 0; l < LEVELS; l++) begin : g_level
    for (genvar t = 0; t < level_terms(l + 1); t++) begin : g_term
      if (2 * t + 1 < level_terms(l)) begin : g_add
        node_t sum;

        assign sum = add_nodes(tree_q[l][2*t], tree_q[l][2*t+1]);

        always_ff @(posedge clk_i) begin
          tree_q[l+1][t] <= sum;
        end
      end else begin : g_pass
        always_ff @(posedge clk_i) begin
          tree_q[l+1][t] <= tree_q[l][2*t];
        end
      end
    end
  end

  // Ripple the segment carries upward, one segment a stage
  node_t carry_q[SEGMENTS];

  assign carry_q[0] = tree_q[LEVELS][0];

  for (genvar r = 1; r < SEGMENTS; r++) begin : g_carry
    node_t carry;

    always_comb begin
      carry = carry_q[r-1];
      carry[r-1] = FIELD_W'(carry_q[r-1][r-1][SEGMENT_W-1:0]);
      carry[r] = add_fields(carry_q[r-1][r], FIELD_W'(carry_q[r-1][r-1][FIELD_W-1:SEGMENT_W]));
    end

    always_ff @(posedge clk_i) begin
      carry_q[r] <= carry;
    end
  end

  // Join the segments
  for (genvar k = 0; k + 1 < SEGMENTS; k++) begin : g_join
    assign p_o[SEGMENT_W*k+:SEGMENT_W] = carry_q[SEGMENTS-1][k][SEGMENT_W-1:0];
  end

  assign p_o[P_W-1:SEGMENT_W*(SEGMENTS-1)] = carry_q[SEGMENTS-1][SEGMENTS-1][TOP_W-1:0];

endmodule
