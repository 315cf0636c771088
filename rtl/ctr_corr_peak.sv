// Correlator peak search, noise sum and phase vector

`include "ctr_assert.svh"

module ctr_corr_peak
  import ctr_pkg::*;
#(
    parameter int unsigned OFFSET_W = 6,
    parameter int unsigned SEG_W = SAMPLE_W + 5,
    parameter int unsigned SUM_W = SEG_W + 4,
    parameter int unsigned POWER_W = 2 * SUM_W - 2,
    parameter int unsigned NOISE_W = POWER_W + OFFSET_W,
    parameter int unsigned VECTOR_W = 2 * SEG_W + 8
) (
    input logic clk_i,
    input logic rst_ni,

    // Phase of the job
    input logic              job_start_i,
    input logic              refine_i,
    input logic [OFFSET_W:0] offset_count_i,

    // Segment sums
    input logic                       seg_valid_i,
    input logic        [OFFSET_W-1:0] seg_step_i,
    input logic        [         3:0] seg_index_i,
    input logic                       seg_last_i,
    input logic signed [   SEG_W-1:0] seg_i_i,
    input logic signed [   SEG_W-1:0] seg_q_i,

    // Scan outcome
    output logic                scan_done_o,
    output logic [OFFSET_W-1:0] peak_o,
    output logic [ POWER_W-1:0] peak_power_o,

    // Refine outcome
    output logic                       refine_done_o,
    output logic signed [   SUM_W-1:0] sum_i_o      [3],
    output logic signed [   SUM_W-1:0] sum_q_o      [3],
    output logic signed [VECTOR_W-1:0] vector_i_o,
    output logic signed [VECTOR_W-1:0] vector_q_o,
    output logic        [ NOISE_W-1:0] noise_o,
    output logic        [  OFFSET_W:0] noise_count_o
);

  // Every multiply takes a stage more than its digit split needs, so that a
  // copy of the operands, not the accumulator itself, drives the digit products.
  localparam int unsigned MULT_LATENCY = 6;
  localparam int unsigned PRODUCT_LATENCY = MULT_LATENCY + 1;
  localparam int unsigned OFFSETS = 2 ** OFFSET_W;
  localparam int unsigned NOISE_GAP = 5;
  localparam int unsigned RUN_W = SEG_W + 6;
  localparam int unsigned PRODUCT_W = SEG_W + RUN_W;
  localparam int unsigned POWER_HALF = POWER_W / 2;
  localparam int unsigned ADD_W = RUN_W;
  localparam int unsigned ADD_LOW_W = ADD_W / 2;

  // Add two running values, the upper half chosen by the lower carry
  // A plain add gives a ripple adder here that leaves too little slack in the
  // whole design.
  function automatic logic [ADD_W-1:0] add_split(logic [ADD_W-1:0] a, logic [ADD_W-1:0] b);
    logic [ADD_LOW_W:0] low;
    logic [ADD_W-ADD_LOW_W-1:0] high_zero;
    logic [ADD_W-ADD_LOW_W-1:0] high_one;
    low = {1'b0, a[ADD_LOW_W-1:0]} + {1'b0, b[ADD_LOW_W-1:0]};
    high_zero = a[ADD_W-1:ADD_LOW_W] + b[ADD_W-1:ADD_LOW_W];
    high_one = a[ADD_W-1:ADD_LOW_W] + b[ADD_W-1:ADD_LOW_W] + 1'b1;
    return {low[ADD_LOW_W] ? high_one : high_zero, low[ADD_LOW_W-1:0]};
  endfunction

  // Accumulate the coherent sum of an offset
  logic signed [   SUM_W-1:0] acc_i_q;
  logic signed [   SUM_W-1:0] acc_q_q;
  logic signed [   SUM_W-1:0] next_i;
  logic signed [   SUM_W-1:0] next_q;
  logic                       sum_valid_q;
  logic        [OFFSET_W-1:0] sum_step_q;
  logic                       sum_last_q;

  assign next_i = (seg_index_i == 4'd0) ? SUM_W'(seg_i_i) : SUM_W'(add_split(
      ADD_W'(acc_i_q), ADD_W'(seg_i_i)
  ));
  assign next_q = (seg_index_i == 4'd0) ? SUM_W'(seg_q_i) : SUM_W'(add_split(
      ADD_W'(acc_q_q), ADD_W'(seg_q_i)
  ));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sum_valid_q <= 1'b0;
    end else begin
      sum_valid_q <= seg_valid_i && seg_index_i == 4'd15;
    end
  end

  always_ff @(posedge clk_i) begin
    if (seg_valid_i) begin
      acc_i_q <= next_i;
      acc_q_q <= next_q;
      sum_step_q <= seg_step_i;
      sum_last_q <= seg_last_i;
    end
  end

  // Square the scan sums
  logic signed [ 2*SUM_W-1:0] square_i;
  logic signed [ 2*SUM_W-1:0] square_q;
  logic                       square_valid_q[MULT_LATENCY];
  logic        [OFFSET_W-1:0] square_step_q [MULT_LATENCY];
  logic                       square_last_q [MULT_LATENCY];

  ctr_mult #(
      .A_W    (SUM_W),
      .B_W    (SUM_W),
      .LATENCY(MULT_LATENCY)
  ) u_square_i (
      .clk_i(clk_i),
      .a_i  (acc_i_q),
      .b_i  (acc_i_q),
      .p_o  (square_i)
  );

  ctr_mult #(
      .A_W    (SUM_W),
      .B_W    (SUM_W),
      .LATENCY(MULT_LATENCY)
  ) u_square_q (
      .clk_i(clk_i),
      .a_i  (acc_q_q),
      .b_i  (acc_q_q),
      .p_o  (square_q)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned s = 0; s < MULT_LATENCY; s++) begin
        square_valid_q[s] <= 1'b0;
      end
    end else begin
      square_valid_q[0] <= sum_valid_q && !refine_i;
      for (int unsigned s = 1; s < MULT_LATENCY; s++) begin
        square_valid_q[s] <= square_valid_q[s-1];
      end
    end
  end

  // Hold every stage while no sum passes
  always_ff @(posedge clk_i) begin
    if (sum_valid_q) begin
      square_step_q[0] <= sum_step_q;
      square_last_q[0] <= sum_last_q;
    end
    for (int unsigned s = 1; s < MULT_LATENCY; s++) begin
      if (square_valid_q[s-1]) begin
        square_step_q[s] <= square_step_q[s-1];
        square_last_q[s] <= square_last_q[s-1];
      end
    end
  end

  // Add the squares in two halves, the low half first
  logic                          power_low_valid_q;
  logic [          OFFSET_W-1:0] power_low_step_q;
  logic                          power_low_last_q;
  logic [          POWER_HALF:0] power_low_q;
  logic [POWER_W-POWER_HALF-1:0] power_high_i_q;
  logic [POWER_W-POWER_HALF-1:0] power_high_q_q;
  logic                          power_valid_q;
  logic [          OFFSET_W-1:0] power_step_q;
  logic                          power_last_q;
  logic [           POWER_W-1:0] power_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      power_low_valid_q <= 1'b0;
      power_valid_q <= 1'b0;
    end else begin
      power_low_valid_q <= square_valid_q[MULT_LATENCY-1];
      power_valid_q <= power_low_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (square_valid_q[MULT_LATENCY-1]) begin
      power_low_step_q <= square_step_q[MULT_LATENCY-1];
      power_low_last_q <= square_last_q[MULT_LATENCY-1];
      power_low_q <= (POWER_HALF + 1)'(square_i[POWER_HALF-1:0]) +
                     (POWER_HALF + 1)'(square_q[POWER_HALF-1:0]);
      power_high_i_q <= square_i[POWER_W-1:POWER_HALF];
      power_high_q_q <= square_q[POWER_W-1:POWER_HALF];
    end
    if (power_low_valid_q) begin
      power_step_q <= power_low_step_q;
      power_last_q <= power_low_last_q;
      power_q <= {
        power_high_i_q + power_high_q_q + (POWER_W - POWER_HALF)'(power_low_q[POWER_HALF]),
        power_low_q[POWER_HALF-1:0]
      };
    end
  end

  // Compare the halves with the best power so far
  logic                compare_valid_q;
  logic [OFFSET_W-1:0] compare_step_q;
  logic                compare_last_q;
  logic [ POWER_W-1:0] compare_power_q;
  logic                high_greater_q;
  logic                high_equal_q;
  logic                low_greater_q;
  logic [ POWER_W-1:0] best_power_q;
  logic [OFFSET_W-1:0] best_step_q;
  logic                scan_done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      compare_valid_q <= 1'b0;
    end else begin
      compare_valid_q <= power_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (power_valid_q) begin
      compare_step_q <= power_step_q;
      compare_last_q <= power_last_q;
      compare_power_q <= power_q;
      high_greater_q <= power_q[POWER_W-1:POWER_HALF] > best_power_q[POWER_W-1:POWER_HALF];
      high_equal_q <= power_q[POWER_W-1:POWER_HALF] == best_power_q[POWER_W-1:POWER_HALF];
      low_greater_q <= power_q[POWER_HALF-1:0] > best_power_q[POWER_HALF-1:0];
    end
  end

  // Keep the largest power, the lowest offset on a tie
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      best_power_q <= '0;
      best_step_q  <= '0;
      scan_done_q  <= 1'b0;
    end else begin
      scan_done_q <= compare_valid_q && compare_last_q;
      if (compare_valid_q && (compare_step_q == '0 || high_greater_q ||
                              (high_equal_q && low_greater_q))) begin
        best_power_q <= compare_power_q;
        best_step_q  <= compare_step_q;
      end
    end
  end

  assign scan_done_o = scan_done_q;
  assign peak_o = best_step_q;
  assign peak_power_o = best_power_q;

  // Store every power for the noise sum
  logic                noise_active_q;
  logic [OFFSET_W-1:0] noise_addr_q;
  logic [ POWER_W-1:0] stored_power;

  ctr_ram_1r1w #(
      .WIDTH(POWER_W),
      .DEPTH(OFFSETS)
  ) u_powers (
      .clk_i  (clk_i),
      .we_i   (power_valid_q),
      .waddr_i(power_step_q),
      .wdata_i(power_q),
      .re_i   (noise_active_q),
      .raddr_i(noise_addr_q),
      .rdata_o(stored_power)
  );

  // Sum the powers away from the peak
  logic                       noise_read_q;
  logic                       noise_take_q;
  logic                       noise_last_q;
  logic        [         1:0] noise_settle_q;
  logic                       noise_done_q;
  logic        [  OFFSET_W:0] noise_count_q;
  logic        [OFFSET_W-1:0] distance;
  logic                       noise_take;
  logic signed [ NOISE_W-1:0] noise_sum;

  // Decide at the read whether the offset is far enough from the peak. The
  // peak is final before the first read, so the decision can lead the data.
  assign distance = (noise_addr_q > best_step_q) ? noise_addr_q - best_step_q :
                                                   best_step_q - noise_addr_q;
  assign noise_take = noise_take_q;

  ctr_corr_acc #(
      .IN_W (POWER_W + 1),
      .SUM_W(NOISE_W),
      .LOW_W(NOISE_W / 2)
  ) u_noise (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(job_start_i),
      .add_i  (noise_take),
      .a_i    ($signed({1'b0, stored_power})),
      .b_i    ('0),
      .sum_o  (noise_sum)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      noise_active_q <= 1'b0;
      noise_read_q   <= 1'b0;
      noise_addr_q   <= '0;
      noise_take_q   <= 1'b0;
      noise_last_q   <= 1'b0;
      noise_settle_q <= '0;
      noise_done_q   <= 1'b0;
      noise_count_q  <= '0;
    end else begin
      noise_read_q   <= noise_active_q;
      noise_take_q   <= noise_active_q && distance >= OFFSET_W'(NOISE_GAP);
      noise_last_q   <= (OFFSET_W + 1)'(noise_addr_q) + 1'b1 == offset_count_i;
      noise_settle_q <= {noise_settle_q[0], noise_read_q && noise_last_q};
      if (job_start_i) begin
        noise_done_q  <= 1'b0;
        noise_count_q <= '0;
      end else if (noise_settle_q[1]) begin
        noise_done_q <= 1'b1;
      end
      if (scan_done_q) begin
        noise_active_q <= 1'b1;
        noise_addr_q   <= '0;
      end else if (noise_active_q) begin
        noise_addr_q <= noise_addr_q + 1'b1;
        if ((OFFSET_W + 1)'(noise_addr_q) + 1'b1 == offset_count_i) begin
          noise_active_q <= 1'b0;
        end
      end
      if (noise_take) begin
        noise_count_q <= noise_count_q + 1'b1;
      end
    end
  end

  // Capture the neighbours' sums
  logic signed [SUM_W-1:0] refine_i_q    [3];
  logic signed [SUM_W-1:0] refine_q_q    [3];
  logic                    refine_last_q;
  logic                    sums_done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      refine_last_q <= 1'b0;
      sums_done_q   <= 1'b0;
    end else begin
      refine_last_q <= refine_i && seg_valid_i && seg_last_i;
      if (job_start_i) begin
        sums_done_q <= 1'b0;
      end else if (refine_last_q) begin
        sums_done_q <= 1'b1;
      end
    end
  end

  // Take each sum from the accumulator in the cycle after its last segment
  always_ff @(posedge clk_i) begin
    if (refine_i && sum_valid_q) begin
      refine_i_q[2'(sum_step_q)] <= acc_i_q;
      refine_q_q[2'(sum_step_q)] <= acc_q_q;
    end
  end

  assign sum_i_o = refine_i_q;
  assign sum_q_o = refine_q_q;

  // Run the distance-weighted sums over the peak's segments as they pass. The
  // weighted sum trails the plain one by a cycle, so each takes one add.
  logic                    peak_seg;
  logic                    peak_first;
  logic signed [SUM_W-1:0] prefix_i_q;
  logic signed [SUM_W-1:0] prefix_q_q;
  logic signed [RUN_W-1:0] run_i_q;
  logic signed [RUN_W-1:0] run_q_q;
  logic signed [SEG_W-1:0] held_i_q;
  logic signed [SEG_W-1:0] held_q_q;
  logic signed [  SEG_W:0] held_ni_q;

  assign peak_seg   = refine_i && seg_valid_i && seg_step_i == OFFSET_W'(1);
  assign peak_first = seg_index_i == 4'd0;

  always_ff @(posedge clk_i) begin
    if (peak_seg) begin
      prefix_i_q <= peak_first ? SUM_W'(seg_i_i) : SUM_W'(add_split(
          ADD_W'(prefix_i_q), ADD_W'(seg_i_i)
      ));
      prefix_q_q <= peak_first ? SUM_W'(seg_q_i) : SUM_W'(add_split(
          ADD_W'(prefix_q_q), ADD_W'(seg_q_i)
      ));
      run_i_q <= peak_first ? '0 : add_split(run_i_q, RUN_W'(prefix_i_q));
      run_q_q <= peak_first ? '0 : add_split(run_q_q, RUN_W'(prefix_q_q));
      held_i_q <= seg_i_i;
      held_q_q <= seg_q_i;
      held_ni_q <= -(SEG_W + 1)'(seg_i_i);
    end
  end

  // Multiply each segment by the conjugate of its weighted sum
  logic signed [PRODUCT_W-1:0] product_ii;
  logic signed [PRODUCT_W-1:0] product_qq;
  logic signed [PRODUCT_W-1:0] product_qi;
  logic signed [  PRODUCT_W:0] product_niq;
  logic                        product_valid_q[PRODUCT_LATENCY];
  logic                        product_last_q [PRODUCT_LATENCY];

  ctr_mult #(
      .A_W    (SEG_W),
      .B_W    (RUN_W),
      .LATENCY(MULT_LATENCY)
  ) u_product_ii (
      .clk_i(clk_i),
      .a_i  (held_i_q),
      .b_i  (run_i_q),
      .p_o  (product_ii)
  );

  ctr_mult #(
      .A_W    (SEG_W),
      .B_W    (RUN_W),
      .LATENCY(MULT_LATENCY)
  ) u_product_qq (
      .clk_i(clk_i),
      .a_i  (held_q_q),
      .b_i  (run_q_q),
      .p_o  (product_qq)
  );

  ctr_mult #(
      .A_W    (SEG_W),
      .B_W    (RUN_W),
      .LATENCY(MULT_LATENCY)
  ) u_product_qi (
      .clk_i(clk_i),
      .a_i  (held_q_q),
      .b_i  (run_i_q),
      .p_o  (product_qi)
  );

  ctr_mult #(
      .A_W    (SEG_W + 1),
      .B_W    (RUN_W),
      .LATENCY(MULT_LATENCY)
  ) u_product_niq (
      .clk_i(clk_i),
      .a_i  (held_ni_q),
      .b_i  (run_q_q),
      .p_o  (product_niq)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned s = 0; s < PRODUCT_LATENCY; s++) begin
        product_valid_q[s] <= 1'b0;
        product_last_q[s]  <= 1'b0;
      end
    end else begin
      product_valid_q[0] <= peak_seg;
      product_last_q[0]  <= peak_seg && seg_index_i == 4'd15;
      for (int unsigned s = 1; s < PRODUCT_LATENCY; s++) begin
        product_valid_q[s] <= product_valid_q[s-1];
        product_last_q[s]  <= product_last_q[s-1];
      end
    end
  end

  // Add the conjugate products into the vector
  logic                       product_add;
  logic signed [VECTOR_W-1:0] vector_i;
  logic signed [VECTOR_W-1:0] vector_q;
  logic        [         1:0] vector_settle_q;
  logic                       vector_done_q;

  assign product_add = product_valid_q[PRODUCT_LATENCY-1];

  ctr_corr_acc #(
      .IN_W (PRODUCT_W + 1),
      .SUM_W(VECTOR_W),
      .LOW_W(VECTOR_W / 2)
  ) u_vector_i (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(job_start_i),
      .add_i  (product_add),
      .a_i    ((PRODUCT_W + 1)'(product_ii)),
      .b_i    ((PRODUCT_W + 1)'(product_qq)),
      .sum_o  (vector_i)
  );

  ctr_corr_acc #(
      .IN_W (PRODUCT_W + 1),
      .SUM_W(VECTOR_W),
      .LOW_W(VECTOR_W / 2)
  ) u_vector_q (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(job_start_i),
      .add_i  (product_add),
      .a_i    ((PRODUCT_W + 1)'(product_qi)),
      .b_i    (product_niq),
      .sum_o  (vector_q)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      vector_settle_q <= '0;
      vector_done_q   <= 1'b0;
    end else begin
      vector_settle_q <= {vector_settle_q[0], product_add && product_last_q[PRODUCT_LATENCY-1]};
      if (job_start_i) begin
        vector_done_q <= 1'b0;
      end else if (vector_settle_q[1]) begin
        vector_done_q <= 1'b1;
      end
    end
  end

  assign vector_i_o = vector_i;
  assign vector_q_o = vector_q;
  assign noise_o = NOISE_W'(noise_sum);
  assign noise_count_o = noise_count_q;

  // Report once both the vector and the noise sum are complete
  logic refine_done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      refine_done_q <= 1'b0;
    end else begin
      refine_done_q <= vector_done_q && noise_done_q && sums_done_q && !job_start_i;
    end
  end

  assign refine_done_o = refine_done_q;

  // Check the phases
  logic squares_fit;

  assign squares_fit = square_i[2*SUM_W-1:POWER_W] == '0 && square_q[2*SUM_W-1:POWER_W] == '0;

  // The assertions sample rst_ni in their disable clause, which lint takes for a
  // synchronous use of the asynchronous reset. Waive that warning here only.
  // verilator lint_off SYNCASYNCNET
  `CTR_ASSERT(square_range_a, square_valid_q[MULT_LATENCY-1] |-> squares_fit)
  `CTR_ASSERT(power_spacing_a, power_valid_q |-> !compare_valid_q)
  `CTR_ASSERT(refine_step_a, refine_i && seg_valid_i |-> seg_step_i < OFFSET_W'(3))
  `CTR_ASSERT(noise_before_refine_a, refine_done_q |-> !noise_active_q && !product_add)
  `CTR_ASSERT(peak_in_order_a, peak_seg && !peak_first |-> $past(peak_seg))
  // verilator lint_on SYNCASYNCNET

endmodule
