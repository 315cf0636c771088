// Channelizer lane mixer

`include "ctr_assert.svh"

module ctr_chan_mixer
  import ctr_pkg::*;
#(
    parameter int unsigned MIX_W = 15
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic        [      9:0] phase_index_i,
    input  iq_in_t                  sample_i,
    output logic signed [MIX_W-1:0] mix_i_o,
    output logic signed [MIX_W-1:0] mix_q_o
);

  localparam int unsigned TABLE_W = 16;
  localparam int unsigned PRODUCT_W = IN_W + TABLE_W;
  localparam int unsigned SUM_W = PRODUCT_W + 1;
  localparam int unsigned MIX_SHIFT = 13;

  // Find table addresses and signs by quadrant (stage A)
  logic   [1:0] quadrant;
  logic   [8:0] offset;
  logic   [8:0] mirror;
  logic   [8:0] sin_addr_q;
  logic   [8:0] cos_addr_q;
  logic         sin_neg_q;
  logic         cos_neg_q;
  iq_in_t       sample_a_q;

  assign quadrant = phase_index_i[9:8];
  assign offset   = {1'b0, phase_index_i[7:0]};
  assign mirror   = 9'd256 - offset;

  always_ff @(posedge clk_i) begin
    sin_addr_q <= quadrant[0] ? mirror : offset;
    cos_addr_q <= quadrant[0] ? offset : mirror;
    sin_neg_q  <= quadrant[1];
    cos_neg_q  <= quadrant[0] ^ quadrant[1];
    sample_a_q <= sample_i;
  end

  // Look up magnitudes (stage B)
  logic   [TABLE_W-1:0] sin_value;
  logic   [TABLE_W-1:0] cos_value;
  logic   [TABLE_W-1:0] sin_mag_q;
  logic   [TABLE_W-1:0] cos_mag_q;
  logic                 sin_neg_b_q;
  logic                 cos_neg_b_q;
  iq_in_t               sample_b_q;

  ctr_sine_table u_sin_table (
      .addr_i (sin_addr_q),
      .value_o(sin_value)
  );

  ctr_sine_table u_cos_table (
      .addr_i (cos_addr_q),
      .value_o(cos_value)
  );

  always_ff @(posedge clk_i) begin
    sin_mag_q   <= sin_value;
    cos_mag_q   <= cos_value;
    sin_neg_b_q <= sin_neg_q;
    cos_neg_b_q <= cos_neg_q;
    sample_b_q  <= sample_a_q;
  end

  // Form four products (stage C)
  logic signed [PRODUCT_W-1:0] i_cos;
  logic signed [PRODUCT_W-1:0] q_sin;
  logic signed [PRODUCT_W-1:0] q_cos;
  logic signed [PRODUCT_W-1:0] i_sin;
  logic                        sin_neg_c_q;
  logic                        cos_neg_c_q;

  ctr_mult #(
      .A_W    (IN_W),
      .B_W    (TABLE_W),
      .LATENCY(1)
  ) u_mult_i_cos (
      .clk_i(clk_i),
      .a_i  (sample_b_q.i),
      .b_i  ($signed(cos_mag_q)),
      .p_o  (i_cos)
  );

  ctr_mult #(
      .A_W    (IN_W),
      .B_W    (TABLE_W),
      .LATENCY(1)
  ) u_mult_q_sin (
      .clk_i(clk_i),
      .a_i  (sample_b_q.q),
      .b_i  ($signed(sin_mag_q)),
      .p_o  (q_sin)
  );

  ctr_mult #(
      .A_W    (IN_W),
      .B_W    (TABLE_W),
      .LATENCY(1)
  ) u_mult_q_cos (
      .clk_i(clk_i),
      .a_i  (sample_b_q.q),
      .b_i  ($signed(cos_mag_q)),
      .p_o  (q_cos)
  );

  ctr_mult #(
      .A_W    (IN_W),
      .B_W    (TABLE_W),
      .LATENCY(1)
  ) u_mult_i_sin (
      .clk_i(clk_i),
      .a_i  (sample_b_q.i),
      .b_i  ($signed(sin_mag_q)),
      .p_o  (i_sin)
  );

  always_ff @(posedge clk_i) begin
    sin_neg_c_q <= sin_neg_b_q;
    cos_neg_c_q <= cos_neg_b_q;
  end

  // Combine with signs and round (stage D)
  logic signed [SUM_W-1:0] i_cos_term;
  logic signed [SUM_W-1:0] q_sin_term;
  logic signed [SUM_W-1:0] q_cos_term;
  logic signed [SUM_W-1:0] i_sin_term;
  logic signed [SUM_W-1:0] sum_i;
  logic signed [SUM_W-1:0] sum_q;

  assign i_cos_term = cos_neg_c_q ? -SUM_W'(i_cos) : SUM_W'(i_cos);
  assign q_cos_term = cos_neg_c_q ? -SUM_W'(q_cos) : SUM_W'(q_cos);
  assign q_sin_term = sin_neg_c_q ? -SUM_W'(q_sin) : SUM_W'(q_sin);
  assign i_sin_term = sin_neg_c_q ? -SUM_W'(i_sin) : SUM_W'(i_sin);
  assign sum_i = i_cos_term + q_sin_term + SUM_W'(1 << (MIX_SHIFT - 1));
  assign sum_q = q_cos_term - i_sin_term + SUM_W'(1 << (MIX_SHIFT - 1));

  always_ff @(posedge clk_i) begin
    mix_i_o <= MIX_W'(sum_i >>> MIX_SHIFT);
    mix_q_o <= MIX_W'(sum_q >>> MIX_SHIFT);
  end

  // Checks
  // The assertions sample rst_ni in their disable clause, which lint takes for a
  // synchronous use of the asynchronous reset. Waive that warning here only.
  // verilator lint_off SYNCASYNCNET
  logic signed [SUM_W-MIX_SHIFT-1:0] wide_i;
  logic signed [SUM_W-MIX_SHIFT-1:0] wide_q;

  assign wide_i = sum_i[SUM_W-1:MIX_SHIFT];
  assign wide_q = sum_q[SUM_W-1:MIX_SHIFT];

  `CTR_ASSERT(mixer_fits_i, !$isunknown(wide_i) |-> wide_i == (SUM_W - MIX_SHIFT)'(MIX_W'(wide_i)))
  `CTR_ASSERT(mixer_fits_q, !$isunknown(wide_q) |-> wide_q == (SUM_W - MIX_SHIFT)'(MIX_W'(wide_q)))
  // verilator lint_on SYNCASYNCNET

endmodule
