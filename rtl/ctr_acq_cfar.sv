// Acquisition CA-CFAR and local maximum

`include "ctr_assert.svh"

module ctr_acq_cfar
  import ctr_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Job start
    input logic      start_i,
    input cfar_cfg_t cfg_i,

    // Map cells
    input logic        cell_valid_i,
    input logic [ 5:0] cell_row_i,
    input logic [ 7:0] cell_bin_i,
    input logic [31:0] cell_value_i,
    input logic [ 4:0] cell_hypothesis_i,
    input logic        cell_blocked_i,

    // Detections
    output logic  det_valid_o,
    output peak_t det_o,
    output logic  busy_o
);

  localparam int unsigned CELL_W = 32;
  localparam int unsigned PREFIX_W = CELL_W + 8;
  localparam int unsigned SLOTS = 4;
  localparam int unsigned TAPS = 4;
  localparam int unsigned MAX_REF_LOG2 = 6;
  localparam int unsigned THRESHOLD_FRAC = 12;
  localparam int unsigned MULT_LATENCY = 4;
  localparam int unsigned PRODUCT_W = CELL_W + 1 + 17;
  localparam int unsigned COMPARE_W = CELL_W + 16;
  localparam int unsigned COMPARE_HALF = COMPARE_W / 2;
  localparam int unsigned LAST_PERIOD = MAP_ROWS;
  localparam int unsigned STAGES = 13;
  localparam int unsigned SIDE_W = 6;

  // Stage numbers of the scan pipeline
  localparam int unsigned S_TEST = 3;
  localparam int unsigned S_TAP = 4;
  localparam int unsigned S_MEAN = 8;
  localparam int unsigned S_PRODUCT = S_MEAN + MULT_LATENCY;
  localparam int unsigned S_COMPARE = S_PRODUCT + 1;

  // Tap order in the prefix copies
  localparam int unsigned TAP_LEFT_END = 0;
  localparam int unsigned TAP_LEFT_START = 1;
  localparam int unsigned TAP_RIGHT_START = 2;
  localparam int unsigned TAP_RIGHT_END = 3;

  // Latch the settings
  logic [ 2:0] ref_log2_q;
  logic [15:0] threshold_q;
  logic [ 7:0] tap_offset_q[TAPS];
  logic [ 2:0] ref_log2;
  logic [ 7:0] ref_count;

  assign ref_log2  = (cfg_i.ref_log2 > 3'(MAX_REF_LOG2)) ? 3'(MAX_REF_LOG2) : cfg_i.ref_log2;
  assign ref_count = 8'd1 << ref_log2;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ref_log2_q  <= '0;
      threshold_q <= '0;
      for (int t = 0; t < TAPS; t++) begin
        tap_offset_q[t] <= '0;
      end
    end else if (start_i) begin
      ref_log2_q <= ref_log2;
      threshold_q <= cfg_i.threshold;
      tap_offset_q[TAP_LEFT_END] <= -8'(cfg_i.guard);
      tap_offset_q[TAP_LEFT_START] <= -(8'(cfg_i.guard) + ref_count);
      tap_offset_q[TAP_RIGHT_START] <= 8'(cfg_i.guard) + 8'd1;
      tap_offset_q[TAP_RIGHT_END] <= 8'(cfg_i.guard) + 8'd1 + ref_count;
    end
  end

  // Write rows into a ring of four, keeping each row's bin 255
  logic [       7:0] row_cells_q;
  logic              row_zero_done;
  logic [CELL_W-1:0] edge_q        [SLOTS];
  logic [CELL_W-1:0] row_data      [SLOTS];
  logic [SIDE_W-1:0] side_data     [SLOTS];
  logic              scan_q;
  logic [       7:0] scan_bin_q;
  logic [       6:0] scan_period_q;

  assign row_zero_done = cell_valid_i && row_cells_q == 8'hFF && cell_row_i == '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      row_cells_q <= '0;
    end else if (cell_valid_i) begin
      row_cells_q <= row_cells_q + 8'd1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (cell_valid_i && cell_bin_i == 8'hFF) begin
      edge_q[cell_row_i[1:0]] <= cell_value_i;
    end
  end

  for (genvar s = 0; s < SLOTS; s++) begin : g_row
    ctr_ram_1r1w #(
        .WIDTH(CELL_W),
        .DEPTH(MAP_BINS)
    ) u_row (
        .clk_i  (clk_i),
        .we_i   (cell_valid_i && cell_row_i[1:0] == 2'(s)),
        .waddr_i(cell_bin_i),
        .wdata_i(cell_value_i),
        .re_i   (scan_q),
        .raddr_i(scan_bin_q),
        .rdata_o(row_data[s])
    );

    // Keep each cell's hypothesis and blocked flag beside it
    ctr_ram_1r1w #(
        .WIDTH(SIDE_W),
        .DEPTH(MAP_BINS)
    ) u_side (
        .clk_i  (clk_i),
        .we_i   (cell_valid_i && cell_row_i[1:0] == 2'(s)),
        .waddr_i(cell_bin_i),
        .wdata_i({cell_blocked_i, cell_hypothesis_i}),
        .re_i   (scan_q),
        .raddr_i(scan_bin_q),
        .rdata_o(side_data[s])
    );
  end

  // Scan one period per row once row 0 is complete
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scan_q <= 1'b0;
      scan_bin_q <= '0;
      scan_period_q <= '0;
    end else if (row_zero_done) begin
      scan_q <= 1'b1;
      scan_bin_q <= '0;
      scan_period_q <= '0;
    end else if (scan_q) begin
      scan_bin_q <= scan_bin_q + 8'd1;
      if (scan_bin_q == 8'hFF) begin
        scan_period_q <= scan_period_q + 7'd1;
        if (scan_period_q == 7'(LAST_PERIOD)) begin
          scan_q <= 1'b0;
        end
      end
    end
  end

  // Carry bin and period down the pipeline
  logic [STAGES-1:0] stage_valid_q;
  logic [       7:0] stage_bin_q   [STAGES];
  logic [       6:0] stage_period_q[STAGES];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_valid_q <= '0;
    end else begin
      stage_valid_q <= {stage_valid_q[STAGES-2:0], scan_q};
    end
  end

  always_ff @(posedge clk_i) begin
    if (scan_q) begin
      stage_bin_q[0] <= scan_bin_q;
      stage_period_q[0] <= scan_period_q;
    end
    for (int k = 1; k < STAGES; k++) begin
      if (stage_valid_q[k-1]) begin
        stage_bin_q[k] <= stage_bin_q[k-1];
        stage_period_q[k] <= stage_period_q[k-1];
      end
    end
  end

  // Pick the rows below, under test and above
  logic [       1:0] below_slot;
  logic [CELL_W-1:0] below_q       [3];
  logic [CELL_W-1:0] cut_q         [3];
  logic [CELL_W-1:0] above_q       [3];
  logic [CELL_W-1:0] below_first_q;
  logic [CELL_W-1:0] cut_first_q;
  logic [CELL_W-1:0] above_first_q;
  logic [SIDE_W-1:0] cut_side_q    [2];

  assign below_slot = stage_period_q[0][1:0];

  // Look one cycle ahead at the bin under test
  logic       first_ahead;
  logic       last_ahead;
  logic [1:0] edge_slot;

  assign first_ahead = stage_bin_q[S_TEST-2] == 8'd0;
  assign last_ahead  = stage_bin_q[S_TEST-2] == 8'hFF;
  assign edge_slot   = stage_period_q[S_TEST-2][1:0];

  // Shift the neighbours, taking bin 255 of each row before its bin 0 and bin 0
  // after its bin 255. The wrap is chosen here, a cycle early, to keep its wide
  // select out of the compares.
  logic [CELL_W-1:0] next_below_q;
  logic [CELL_W-1:0] next_cut_q;
  logic [CELL_W-1:0] next_above_q;

  always_ff @(posedge clk_i) begin
    if (stage_valid_q[0]) begin
      below_q[0] <= row_data[below_slot];
      cut_q[0] <= row_data[below_slot-2'd1];
      above_q[0] <= row_data[below_slot-2'd2];
      cut_side_q[0] <= side_data[below_slot-2'd1];
    end
    if (stage_valid_q[1]) begin
      cut_side_q[1] <= cut_side_q[0];
      below_q[1] <= below_q[0];
      cut_q[1] <= cut_q[0];
      above_q[1] <= above_q[0];
      below_q[2] <= first_ahead ? edge_q[edge_slot] : below_q[1];
      cut_q[2] <= first_ahead ? edge_q[edge_slot-2'd1] : cut_q[1];
      above_q[2] <= first_ahead ? edge_q[edge_slot-2'd2] : above_q[1];
      next_below_q <= last_ahead ? below_first_q : row_data[below_slot];
      next_cut_q <= last_ahead ? cut_first_q : row_data[below_slot-2'd1];
      next_above_q <= last_ahead ? above_first_q : row_data[below_slot-2'd2];
      if (stage_bin_q[1] == 8'd0) begin
        below_first_q <= below_q[0];
        cut_first_q   <= cut_q[0];
        above_first_q <= above_q[0];
      end
    end
  end

  localparam int unsigned PREFIX_LOW_W = PREFIX_W / 2;
  localparam int unsigned PREFIX_HIGH_W = PREFIX_W - PREFIX_LOW_W;
  localparam int unsigned NOISE_LOW_W = PREFIX_LOW_W + 3;

  // Accumulate the prefix sums of the row below
  logic [         7:0] test_bin;
  logic [         6:0] test_period;
  logic                prefix_valid;
  logic [PREFIX_W-1:0] prefix_base;
  logic [PREFIX_W-1:0] total_q      [2];

  assign test_bin = stage_bin_q[S_TEST-1];

  // Decode the first and last bin a stage early
  logic first_bin_q;
  logic last_bin_q;

  always_ff @(posedge clk_i) begin
    if (stage_valid_q[S_TEST-2]) begin
      first_bin_q <= stage_bin_q[S_TEST-2] == 8'd0;
      last_bin_q  <= stage_bin_q[S_TEST-2] == 8'hFF;
    end
  end
  assign test_period  = stage_period_q[S_TEST-1];
  assign prefix_valid = stage_valid_q[S_TEST-1];

  // Accumulate in two halves, the carry of the lower half entering the upper
  // one a cycle later, because a 40-bit add does not fit one cycle. The sum
  // before each cell is the upper half plus that pending carry.
  logic [PREFIX_LOW_W-1:0] prefix_low_q;
  logic [PREFIX_HIGH_W-1:0] prefix_high_q;
  logic prefix_carry_q;
  logic [PREFIX_LOW_W:0] low_sum;
  logic [PREFIX_HIGH_W-1:0] high_sum;
  logic [PREFIX_HIGH_W-1:0] high_whole;
  logic [PREFIX_W-1:0] cell_wide;
  logic total_pending_q;
  logic total_slot_q;

  assign cell_wide = PREFIX_W'(below_q[1]);
  assign high_whole = prefix_high_q + PREFIX_HIGH_W'(prefix_carry_q);
  assign low_sum = first_bin_q ? {1'b0, cell_wide[PREFIX_LOW_W-1:0]} :
      {1'b0, prefix_low_q} + {1'b0, cell_wide[PREFIX_LOW_W-1:0]};
  assign high_sum = first_bin_q ? cell_wide[PREFIX_W-1:PREFIX_LOW_W] :
      prefix_high_q + cell_wide[PREFIX_W-1:PREFIX_LOW_W] + PREFIX_HIGH_W'(prefix_carry_q);
  assign prefix_base = first_bin_q ? '0 : {high_whole, prefix_low_q};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prefix_low_q <= '0;
      prefix_high_q <= '0;
      prefix_carry_q <= 1'b0;
      total_pending_q <= 1'b0;
      total_slot_q <= 1'b0;
    end else begin
      if (prefix_valid) begin
        prefix_low_q   <= low_sum[PREFIX_LOW_W-1:0];
        prefix_carry_q <= low_sum[PREFIX_LOW_W];
        prefix_high_q  <= high_sum;
      end
      total_pending_q <= prefix_valid && last_bin_q;
      if (prefix_valid) begin
        total_slot_q <= test_period[0];
      end
    end
  end

  // Keep the row total a cycle after its last cell, once its carry is in
  always_ff @(posedge clk_i) begin
    if (total_pending_q) begin
      total_q[total_slot_q] <= {high_whole, prefix_low_q};
    end
  end

  // Read the four prefix taps of the row under test
  logic [         7:0] tap_addr_q   [TAPS];
  logic [PREFIX_W-1:0] tap_data     [TAPS];
  logic                wrap_left_q;
  logic                wrap_right_q;

  always_ff @(posedge clk_i) begin
    if (stage_valid_q[S_TEST-2]) begin
      for (int t = 0; t < TAPS; t++) begin
        tap_addr_q[t] <= stage_bin_q[S_TEST-2] + tap_offset_q[t];
      end
    end
  end

  for (genvar t = 0; t < TAPS; t++) begin : g_prefix
    ctr_ram_1r1w #(
        .WIDTH(PREFIX_W),
        .DEPTH(2 * MAP_BINS)
    ) u_prefix (
        .clk_i  (clk_i),
        .we_i   (prefix_valid),
        .waddr_i({test_period[0], test_bin}),
        .wdata_i(prefix_base),
        .re_i   (stage_valid_q[S_TEST-1]),
        .raddr_i({!test_period[0], tap_addr_q[t]}),
        .rdata_o(tap_data[t])
    );
  end

  always_ff @(posedge clk_i) begin
    if (stage_valid_q[S_TEST-1]) begin
      wrap_left_q  <= tap_addr_q[TAP_LEFT_END] < tap_addr_q[TAP_LEFT_START];
      wrap_right_q <= tap_addr_q[TAP_RIGHT_END] < tap_addr_q[TAP_RIGHT_START];
    end
  end

  // Register the taps, then sum both windows in halves, the upper half a cycle later
  logic [PREFIX_W-1:0] total_test;
  logic [PREFIX_W-1:0] tap_q[TAPS];
  logic [PREFIX_W-1:0] left_wrap_q;
  logic [PREFIX_W-1:0] right_wrap_q;
  logic [PREFIX_W-1:0] terms[6];
  logic [NOISE_LOW_W-1:0] noise_low;
  logic [PREFIX_HIGH_W-1:0] noise_high;
  logic [NOISE_LOW_W-1:0] noise_low_q;
  logic [PREFIX_HIGH_W-1:0] noise_high_q;
  logic [PREFIX_W-1:0] noise_sum_q;
  logic [CELL_W-1:0] mean_q;

  assign total_test = total_q[!stage_period_q[S_TAP-1][0]];

  // Subtract each window's start as its inverse plus one
  assign terms[0]   = tap_q[TAP_LEFT_END];
  assign terms[1]   = ~tap_q[TAP_LEFT_START];
  assign terms[2]   = tap_q[TAP_RIGHT_END];
  assign terms[3]   = ~tap_q[TAP_RIGHT_START];
  assign terms[4]   = left_wrap_q;
  assign terms[5]   = right_wrap_q;

  always_comb begin
    noise_low  = NOISE_LOW_W'(2);
    noise_high = '0;
    for (int k = 0; k < 6; k++) begin
      noise_low  = noise_low + NOISE_LOW_W'(terms[k][PREFIX_LOW_W-1:0]);
      noise_high = noise_high + terms[k][PREFIX_W-1:PREFIX_LOW_W];
    end
  end

  always_ff @(posedge clk_i) begin
    if (stage_valid_q[S_TAP-1]) begin
      for (int t = 0; t < TAPS; t++) begin
        tap_q[t] <= tap_data[t];
      end
      left_wrap_q  <= wrap_left_q ? total_test : '0;
      right_wrap_q <= wrap_right_q ? total_test : '0;
    end
    if (stage_valid_q[S_TAP]) begin
      noise_low_q  <= noise_low;
      noise_high_q <= noise_high;
    end
    if (stage_valid_q[S_TAP+1]) begin
      noise_sum_q <= {
        noise_high_q + PREFIX_HIGH_W'(noise_low_q[NOISE_LOW_W-1:PREFIX_LOW_W]),
        noise_low_q[PREFIX_LOW_W-1:0]
      };
    end
    if (stage_valid_q[S_MEAN-2]) begin
      mean_q <= CELL_W'(noise_sum_q >> (ref_log2_q + 3'd1));
    end
  end

  // Scale the mean by the threshold factor
  logic signed [PRODUCT_W-1:0] product;

  ctr_mult #(
      .A_W    (CELL_W + 1),
      .B_W    (17),
      .LATENCY(MULT_LATENCY)
  ) u_threshold (
      .clk_i(clk_i),
      .a_i  ($signed({1'b0, mean_q})),
      .b_i  ($signed({1'b0, threshold_q})),
      .p_o  (product)
  );

  // Compare with the eight neighbours, ties to the earlier cell
  logic [CELL_W-1:0] next_below;
  logic [CELL_W-1:0] next_cut;
  logic [CELL_W-1:0] next_above;
  logic [CELL_W-1:0] prev_below;
  logic [CELL_W-1:0] prev_cut;
  logic [CELL_W-1:0] prev_above;
  logic [CELL_W-1:0] test_value;
  logic [       7:0] greater_q;
  logic              first_row_q;
  logic              last_row_q;

  assign test_value = cut_q[1];
  assign next_below = next_below_q;
  assign next_cut   = next_cut_q;
  assign next_above = next_above_q;
  assign prev_below = below_q[2];
  assign prev_cut   = cut_q[2];
  assign prev_above = above_q[2];

  always_ff @(posedge clk_i) begin
    if (stage_valid_q[S_TEST-1]) begin
      greater_q[0] <= test_value > prev_above;
      greater_q[1] <= test_value > above_q[1];
      greater_q[2] <= test_value > next_above;
      greater_q[3] <= test_value > prev_cut;
      greater_q[4] <= test_value >= next_cut;
      greater_q[5] <= test_value >= prev_below;
      greater_q[6] <= test_value >= below_q[1];
      greater_q[7] <= test_value >= next_below;
      first_row_q  <= test_period == 7'd1;
      last_row_q   <= test_period == 7'(LAST_PERIOD);
    end
  end

  // Skip the missing row above row 0 and below row 63
  logic peak_q;

  always_ff @(posedge clk_i) begin
    if (stage_valid_q[S_TEST]) begin
      peak_q <= (first_row_q || &greater_q[2:0]) && greater_q[3] && greater_q[4] &&
                (last_row_q || &greater_q[7:5]);
    end
  end

  // Carry the cell and its flags to the threshold compare
  localparam int unsigned VALUE_DELAY = S_PRODUCT - S_TEST;
  localparam int unsigned PEAK_DELAY = S_PRODUCT - S_TEST - 2;
  localparam int unsigned MEAN_DELAY = S_PRODUCT - S_MEAN;

  logic [CELL_W-1:0] value_pipe_q[VALUE_DELAY];
  logic [SIDE_W-1:0] side_pipe_q [VALUE_DELAY];
  logic              peak_pipe_q [ PEAK_DELAY];
  logic [CELL_W-1:0] mean_pipe_q [ MEAN_DELAY];

  always_ff @(posedge clk_i) begin
    if (stage_valid_q[S_TEST-1]) begin
      value_pipe_q[0] <= test_value;
      side_pipe_q[0]  <= cut_side_q[1];
    end
    if (stage_valid_q[S_TEST+1]) begin
      peak_pipe_q[0] <= peak_q;
    end
    if (stage_valid_q[S_MEAN-1]) begin
      mean_pipe_q[0] <= mean_q;
    end
    for (int k = 1; k < VALUE_DELAY; k++) begin
      if (stage_valid_q[S_TEST-1+k]) begin
        value_pipe_q[k] <= value_pipe_q[k-1];
        side_pipe_q[k]  <= side_pipe_q[k-1];
      end
    end
    for (int k = 1; k < PEAK_DELAY; k++) begin
      if (stage_valid_q[S_TEST+1+k]) begin
        peak_pipe_q[k] <= peak_pipe_q[k-1];
      end
    end
    for (int k = 1; k < MEAN_DELAY; k++) begin
      if (stage_valid_q[S_MEAN-1+k]) begin
        mean_pipe_q[k] <= mean_pipe_q[k-1];
      end
    end
  end

  // Compare value x 4096 with mean x threshold, in two halves
  logic [COMPARE_W-1:0] scaled_value;
  logic [COMPARE_W-1:0] scaled_mean;
  logic                 high_greater_q;
  logic                 high_equal_q;
  logic                 low_greater_q;
  logic                 compare_peak_q;
  logic [   CELL_W-1:0] compare_value_q;
  logic [   CELL_W-1:0] compare_mean_q;
  logic [   SIDE_W-1:0] compare_side_q;

  assign scaled_value = COMPARE_W'({value_pipe_q[VALUE_DELAY-1], THRESHOLD_FRAC'(0)});
  assign scaled_mean  = COMPARE_W'(product);

  always_ff @(posedge clk_i) begin
    if (stage_valid_q[S_PRODUCT-1]) begin
      high_greater_q <= scaled_value[COMPARE_W-1:COMPARE_HALF] >
                        scaled_mean[COMPARE_W-1:COMPARE_HALF];
      high_equal_q <= scaled_value[COMPARE_W-1:COMPARE_HALF] ==
                      scaled_mean[COMPARE_W-1:COMPARE_HALF];
      low_greater_q <= scaled_value[COMPARE_HALF-1:0] > scaled_mean[COMPARE_HALF-1:0];
      compare_peak_q <= peak_pipe_q[PEAK_DELAY-1];
      compare_value_q <= value_pipe_q[VALUE_DELAY-1];
      compare_mean_q <= mean_pipe_q[MEAN_DELAY-1];
      compare_side_q <= side_pipe_q[VALUE_DELAY-1];
    end
  end

  // Report detections of rows 0 to 63
  logic test_valid;

  assign test_valid = stage_valid_q[S_COMPARE-1] && stage_period_q[S_COMPARE-1] != 7'd0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      det_valid_o <= 1'b0;
    end else begin
      det_valid_o <= test_valid && compare_peak_q && !compare_side_q[SIDE_W-1] &&
                     (high_greater_q || (high_equal_q && low_greater_q));
    end
  end

  always_ff @(posedge clk_i) begin
    if (stage_valid_q[S_COMPARE-1]) begin
      det_o.row <= 6'(stage_period_q[S_COMPARE-1] - 7'd1);
      det_o.bin <= stage_bin_q[S_COMPARE-1];
      det_o.hypothesis <= compare_side_q[4:0];
      det_o.value <= compare_value_q;
      det_o.noise <= compare_mean_q;
    end
  end

  assign busy_o = scan_q || |stage_valid_q || det_valid_o;

  // The assertions sample rst_ni in their disable clause, which lint takes
  // for a synchronous use of the asynchronous reset. Waive it here only.
  // verilator lint_off SYNCASYNCNET
  // Check that rows arrive whole and the pipeline drains
  `CTR_ASSERT(rows_continuous, cell_valid_i && row_cells_q != 8'hFF |=> cell_valid_i)
  `CTR_ASSERT(scan_after_row, row_zero_done |-> !scan_q)
  `CTR_ASSERT(start_idle, start_i |-> !busy_o)
  `CTR_ASSERT(
      product_fits,
      stage_valid_q[S_PRODUCT-1] && stage_period_q[S_PRODUCT-1] != 7'd0 |-> product[PRODUCT_W-1:COMPARE_W] == '0)
  // verilator lint_on SYNCASYNCNET

endmodule
