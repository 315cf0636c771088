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

  // Split both addends into an unsigned low part and a signed high part
  logic [LOW_W-1:0] a_low;
  logic [LOW_W-1:0] b_low;
  logic signed [HIGH_W-1:0] a_high;
  logic signed [HIGH_W-1:0] b_high;

  assign a_low  = add_i ? a_i[LOW_W-1:0] : '0;
  assign b_low  = add_i ? b_i[LOW_W-1:0] : '0;
  assign a_high = add_i ? HIGH_W'(a_i >>> LOW_W) : '0;
  assign b_high = add_i ? HIGH_W'(b_i >>> LOW_W) : '0;

  // Add the low parts now and their carry into the high part a cycle later
  logic [LOW_W+1:0] low_sum;
  logic [LOW_W-1:0] low_q;
  logic [1:0] carry_q;
  logic signed [HIGH_W-1:0] high_q;

  assign low_sum = (LOW_W + 2)'(low_q) + (LOW_W + 2)'(a_low) + (LOW_W + 2)'(b_low);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      low_q   <= '0;
      carry_q <= '0;
      high_q  <= '0;
    end else if (clear_i) begin
      low_q   <= '0;
      carry_q <= '0;
      high_q  <= '0;
    end else begin
      low_q   <= low_sum[LOW_W-1:0];
      carry_q <= low_sum[LOW_W+1:LOW_W];
      high_q  <= high_q + a_high + b_high + HIGH_W'(carry_q);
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
