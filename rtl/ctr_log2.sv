// Fixed-point log2

`include "ctr_assert.svh"

module ctr_log2 #(
    parameter int unsigned IN_W   = 64,
    parameter int unsigned FRAC_W = 8
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic                           valid_i,
    input  logic [               IN_W-1:0] x_i,
    output logic                           valid_o,
    output logic [$clog2(IN_W)+FRAC_W-1:0] log2_o
);

  localparam int unsigned EXP_W = $clog2(IN_W);
  localparam int unsigned INDEX_W = 8;
  localparam int unsigned LATENCY = 3;

  if (FRAC_W < 1 || FRAC_W > INDEX_W) begin : g_frac_check
    $error("ctr_log2: FRAC_W %0d outside 1 to %0d", FRAC_W, INDEX_W);
  end

  // Find the leading one
  logic [EXP_W-1:0] leading;
  logic             valid_a_q;
  logic             zero_a_q;
  logic [EXP_W-1:0] exponent_a_q;
  logic [ IN_W-1:0] x_a_q;

  always_comb begin
    leading = '0;
    for (int unsigned i = 0; i < IN_W; i++) begin
      if (x_i[i]) begin
        leading = EXP_W'(i);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_a_q <= 1'b0;
    end else begin
      valid_a_q <= valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      zero_a_q <= x_i == '0;
      exponent_a_q <= leading;
      x_a_q <= x_i;
    end
  end

  // Shift the leading one out and keep the next INDEX_W bits
  logic [  EXP_W-1:0] shift;
  logic [INDEX_W-1:0] index;
  logic               valid_b_q;
  logic               zero_b_q;
  logic [  EXP_W-1:0] exponent_b_q;
  logic [INDEX_W-1:0] index_b_q;

  assign shift = EXP_W'(IN_W - 1) - exponent_a_q;
  assign index = INDEX_W'(({x_a_q, INDEX_W'(0)} << shift) >> (IN_W - 1));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_b_q <= 1'b0;
    end else begin
      valid_b_q <= valid_a_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_a_q) begin
      zero_b_q <= zero_a_q;
      exponent_b_q <= exponent_a_q;
      index_b_q <= index;
    end
  end

  // Look up the fraction
  logic [FRAC_W-1:0] fraction;

  assign fraction = FRAC_W'(ctr_tables_pkg::log2_fraction(index_b_q) >> (INDEX_W - FRAC_W));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_o <= 1'b0;
    end else begin
      valid_o <= valid_b_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_b_q) begin
      log2_o <= zero_b_q ? '0 : {exponent_b_q, fraction};
    end
  end

  // Check latency
  // The assertions sample rst_ni in their disable clause, which lint takes for a
  // synchronous use of the asynchronous reset. Waive that warning here only.
  // verilator lint_off SYNCASYNCNET
  `CTR_ASSERT_KNOWN(valid_known_a, valid_o)
  `CTR_ASSERT(latency_a, valid_i |-> ##LATENCY valid_o)
  // verilator lint_on SYNCASYNCNET

endmodule
