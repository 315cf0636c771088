// Carrier constant divider

`include "ctr_assert.svh"

module ctr_track_div #(
    parameter int unsigned N_W = 57,
    parameter int unsigned D_W = 32
) (
    input  logic           clk_i,
    input  logic           rst_ni,
    input  logic           valid_i,
    input  logic [N_W-1:0] numerator_i,
    input  logic [D_W-1:0] denominator_i,
    output logic           valid_o,
    output logic [N_W-1:0] quotient_o
);

  localparam int unsigned COUNT_W = $clog2(N_W);
  localparam int unsigned LOW_W = (D_W + 2) / 2;
  localparam int unsigned HIGH_W = D_W + 1 - LOW_W;
  localparam int unsigned LATENCY = 2 * N_W + 1;

  logic               busy_q;
  logic               high_q;
  logic [COUNT_W-1:0] count_q;
  logic [    D_W-1:0] remainder_q;
  logic [    N_W-1:0] dividend_q;
  logic [    N_W-1:0] quotient_q;
  logic [    D_W-1:0] divisor_q;
  logic [      D_W:0] shifted_q;
  logic [    LOW_W:0] low_q;
  logic               done_q;

  // Split the trial subtraction over two cycles
  logic [      D_W:0] shifted;
  logic [    LOW_W:0] low_diff;
  logic [   HIGH_W:0] high_diff;
  logic               fits;

  assign shifted = {remainder_q, dividend_q[N_W-1]};
  assign low_diff = {1'b0, shifted[LOW_W-1:0]} - {1'b0, divisor_q[LOW_W-1:0]};
  assign high_diff = {1'b0, shifted_q[D_W:LOW_W]} - (HIGH_W + 1)'(divisor_q[D_W-1:LOW_W]) -
      (HIGH_W + 1)'(low_q[LOW_W]);
  assign fits = !high_diff[HIGH_W];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q  <= 1'b0;
      high_q  <= 1'b0;
      count_q <= '0;
      done_q  <= 1'b0;
    end else begin
      done_q <= 1'b0;
      if (valid_i && !busy_q) begin
        busy_q  <= 1'b1;
        high_q  <= 1'b0;
        count_q <= COUNT_W'(N_W - 1);
      end else if (busy_q) begin
        high_q <= !high_q;
        if (high_q) begin
          count_q <= count_q - 1'b1;
          if (count_q == '0) begin
            busy_q <= 1'b0;
            done_q <= 1'b1;
          end
        end
      end
    end
  end

  // Take one quotient bit every second cycle, most significant first
  always_ff @(posedge clk_i) begin
    if (valid_i && !busy_q) begin
      remainder_q <= '0;
      dividend_q  <= numerator_i;
      quotient_q  <= '0;
      divisor_q   <= denominator_i;
    end else if (busy_q && !high_q) begin
      shifted_q <= shifted;
      low_q     <= low_diff;
    end else if (busy_q) begin
      remainder_q <= fits ? {high_diff[D_W-LOW_W-1:0], low_q[LOW_W-1:0]} : shifted_q[D_W-1:0];
      dividend_q  <= dividend_q << 1;
      quotient_q  <= {quotient_q[N_W-2:0], fits};
    end
  end

  assign valid_o = done_q;
  assign quotient_o = quotient_q;

  // The assertions sample rst_ni in their disable clause, which lint takes for a
  // synchronous use of the asynchronous reset.
  // verilator lint_off SYNCASYNCNET
  `CTR_ASSERT(start_idle_a, valid_i |-> !busy_q)
  // Time the latency from busy_q, because a start request that is high as reset
  // ends can be taken one cycle late.
  `CTR_ASSERT(latency_a, $rose(busy_q) |-> ##(LATENCY-1) valid_o)
  `CTR_ASSERT_KNOWN(valid_known_a, valid_o)
  // verilator lint_on SYNCASYNCNET

endmodule
