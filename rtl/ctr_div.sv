// Non-restoring unsigned divider

`include "ctr_assert.svh"

module ctr_div #(
    parameter int unsigned N_W = 32,
    parameter int unsigned D_W = 32,
    // Two stages per quotient bit, for a user that cannot fit the remainder add in one
    parameter bit SPLIT = 1'b0
) (
    input  logic           clk_i,
    input  logic           rst_ni,
    input  logic           valid_i,
    input  logic [N_W-1:0] numerator_i,
    input  logic [D_W-1:0] denominator_i,
    output logic           valid_o,
    output logic [N_W-1:0] quotient_o
);

  localparam int unsigned REM_W = D_W + 2;
  localparam int unsigned LATENCY = SPLIT ? 2 * N_W : N_W;
  localparam int unsigned LOW_W = REM_W / 2;
  localparam int unsigned HIGH_W = REM_W - LOW_W;

  logic                    valid_q    [N_W+1];
  logic signed [REM_W-1:0] remainder_q[N_W+1];
  logic        [  N_W-1:0] dividend_q [N_W+1];
  logic        [  N_W-1:0] quotient_q [N_W+1];
  logic        [  D_W-1:0] divisor_q  [N_W+1];
  logic                    zero_q     [N_W+1];

  assign valid_q[0] = valid_i;
  assign remainder_q[0] = '0;
  assign dividend_q[0] = numerator_i;
  assign quotient_q[0] = '0;
  assign divisor_q[0] = denominator_i;
  assign zero_q[0] = denominator_i == '0;

  // Take one quotient bit a stage (two when split), most significant first
  for (genvar k = 0; k < N_W; k++) begin : g_stage
    logic signed [REM_W-1:0] shifted;
    logic signed [REM_W-1:0] divisor;
    logic signed [REM_W-1:0] next_remainder;

    assign shifted = {remainder_q[k][REM_W-2:0], dividend_q[k][N_W-1]};
    assign divisor = $signed(REM_W'(divisor_q[k]));

    // Subtract after a non-negative remainder, add back after a negative one.
    // A zero divisor lets the remainder outgrow its width, so its quotient bits are forced.
    if (!SPLIT) begin : g_whole
      assign next_remainder = remainder_q[k][REM_W-1] ? shifted + divisor : shifted - divisor;

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          valid_q[k+1] <= 1'b0;
        end else begin
          valid_q[k+1] <= valid_q[k];
        end
      end

      // Hold the stage while no division passes
      always_ff @(posedge clk_i) begin
        if (valid_q[k]) begin
          remainder_q[k+1] <= next_remainder;
          dividend_q[k+1]  <= dividend_q[k] << 1;
          quotient_q[k+1]  <= {quotient_q[k][N_W-2:0], zero_q[k] || !next_remainder[REM_W-1]};
          divisor_q[k+1]   <= divisor_q[k];
          zero_q[k+1]      <= zero_q[k];
        end
      end
    end else begin : g_split
      logic [ REM_W-1:0] operand;
      logic [   LOW_W:0] low;
      logic              half_valid_q;
      logic [   LOW_W:0] low_q;
      logic [HIGH_W-1:0] high_q;
      logic [HIGH_W-1:0] addend_q;
      logic [   N_W-1:0] half_dividend_q;
      logic [   N_W-2:0] half_quotient_q;
      logic [   D_W-1:0] half_divisor_q;
      logic              half_zero_q;

      // Add the lower halves in the first stage and the upper halves in the second
      assign operand = remainder_q[k][REM_W-1] ? divisor : ~divisor;
      assign low = {1'b0, shifted[LOW_W-1:0]} + {1'b0, operand[LOW_W-1:0]} +
                   (LOW_W + 1)'(!remainder_q[k][REM_W-1]);
      assign next_remainder = {high_q + addend_q + HIGH_W'(low_q[LOW_W]), low_q[LOW_W-1:0]};

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          half_valid_q <= 1'b0;
          valid_q[k+1] <= 1'b0;
        end else begin
          half_valid_q <= valid_q[k];
          valid_q[k+1] <= half_valid_q;
        end
      end

      // Hold each half while no division passes
      always_ff @(posedge clk_i) begin
        if (valid_q[k]) begin
          low_q           <= low;
          high_q          <= shifted[REM_W-1:LOW_W];
          addend_q        <= operand[REM_W-1:LOW_W];
          half_dividend_q <= dividend_q[k] << 1;
          half_quotient_q <= quotient_q[k][N_W-2:0];
          half_divisor_q  <= divisor_q[k];
          half_zero_q     <= zero_q[k];
        end
      end

      always_ff @(posedge clk_i) begin
        if (half_valid_q) begin
          remainder_q[k+1] <= next_remainder;
          dividend_q[k+1]  <= half_dividend_q;
          quotient_q[k+1]  <= {half_quotient_q, half_zero_q || !next_remainder[REM_W-1]};
          divisor_q[k+1]   <= half_divisor_q;
          zero_q[k+1]      <= half_zero_q;
        end
      end
    end
  end

  assign valid_o = valid_q[N_W];
  assign quotient_o = quotient_q[N_W];

  // Check latency
  // The assertions sample rst_ni in their disable clause, which lint takes for a
  // synchronous use of the asynchronous reset. Waive that warning here only.
  // verilator lint_off SYNCASYNCNET
  `CTR_ASSERT_KNOWN(valid_known_a, valid_o)
  `CTR_ASSERT(latency_a, valid_i |-> ##LATENCY valid_o)
  // verilator lint_on SYNCASYNCNET

endmodule
