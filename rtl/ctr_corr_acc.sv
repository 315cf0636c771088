// Correlator split accumulator

`include "ctr_assert.svh"

module ctr_corr_acc #(
    parameter int unsigned IN_W  = 44,
    parameter int unsigned SUM_W = 44,
    parameter int unsigned LOW_W = 22
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic                    clear_i,
    input  logic                    add_i,
    input  logic signed [ IN_W-1:0] a_i,
    input  logic signed [ IN_W-1:0] b_i,
    output logic signed [SUM_W-1:0] sum_o
);

  localparam int unsigned HIGH_W = SUM_W - LOW_W;
  localparam int unsigned ADD_W = (LOW_W + 2 > HIGH_W) ? LOW_W + 2 : HIGH_W;
  localparam int unsigned ADD_LOW_W = ADD_W / 2;

  typedef logic [ADD_W-1:0] term_t;

  // Add two terms, the upper half chosen by the lower carry
  function automatic term_t add_split(term_t a, term_t b);
    logic [ADD_LOW_W:0] low;
    logic [ADD_W-ADD_LOW_W-1:0] high_zero;
    logic [ADD_W-ADD_LOW_W-1:0] high_one;
    low = {1'b0, a[ADD_LOW_W-1:0]} + {1'b0, b[ADD_LOW_W-1:0]};
    high_zero = a[ADD_W-1:ADD_LOW_W] + b[ADD_W-1:ADD_LOW_W];
    high_one = a[ADD_W-1:ADD_LOW_W] + b[ADD_W-1:ADD_LOW_W] + 1'b1;
    return {low[ADD_LOW_W] ? high_one : high_zero, low[ADD_LOW_W-1:0]};
  endfunction

  // Reduce three terms to a sum and a carry term
  function automatic term_t [1:0] compress(term_t a, term_t b, term_t c);
    return {(a & b) | (a & c) | (b & c), a ^ b ^ c};
  endfunction

  // Split both addends into an unsigned low part and a signed high part
  term_t a_low;
  term_t b_low;
  term_t a_high;
  term_t b_high;

  assign a_low  = ADD_W'(a_i[LOW_W-1:0]);
  assign b_low  = ADD_W'(b_i[LOW_W-1:0]);
  assign a_high = ADD_W'(HIGH_W'(a_i >>> LOW_W));
  assign b_high = ADD_W'(HIGH_W'(b_i >>> LOW_W));

  // Add the low parts now and their carry into the high part a cycle later.
  // Both sums are formed in every cycle and add_i picks one at the registers,
  // so its wide fanout runs beside the adders.
  logic [LOW_W-1:0] low_q;
  logic [1:0] carry_q;
  logic signed [HIGH_W-1:0] high_q;
  term_t [1:0] low_terms;
  term_t low_sum;
  term_t [1:0] high_terms;
  term_t [1:0] high_carried;
  logic [HIGH_W-1:0] high_sum;
  logic [HIGH_W-1:0] high_kept;

  assign low_terms = compress(ADD_W'(low_q), a_low, b_low);
  assign low_sum = add_split(low_terms[0], low_terms[1] << 1);
  assign high_terms = compress(ADD_W'(high_q), a_high, b_high);
  assign high_carried = compress(high_terms[0], high_terms[1] << 1, ADD_W'(carry_q));
  assign high_sum = HIGH_W'(add_split(high_carried[0], high_carried[1] << 1));
  assign high_kept = HIGH_W'(add_split(ADD_W'(high_q), ADD_W'(carry_q)));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      low_q   <= '0;
      carry_q <= '0;
      high_q  <= '0;
    end else if (clear_i) begin
      low_q   <= '0;
      carry_q <= '0;
      high_q  <= '0;
    end else if (add_i) begin
      low_q   <= low_sum[LOW_W-1:0];
      carry_q <= low_sum[LOW_W+1:LOW_W];
      high_q  <= high_sum;
    end else if (carry_q != '0) begin
      carry_q <= '0;
      high_q  <= high_kept;
    end
  end

  // The sum is whole in the second cycle after the last add, once the carry is in
  assign sum_o = {high_q, low_q};

  // Check the clear
  // The assertions sample rst_ni in their disable clause, which lint takes for a
  // synchronous use of the asynchronous reset. Waive that warning here only.
  // verilator lint_off SYNCASYNCNET
  `CTR_ASSERT(clear_alone_a, clear_i |-> !add_i)
  // verilator lint_on SYNCASYNCNET

endmodule
