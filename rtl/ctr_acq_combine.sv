// Acquisition ramp-trajectory combine

`include "ctr_assert.svh"

module ctr_acq_combine
  import ctr_pkg::*;
#(
    parameter int unsigned ROW_W = 8,
    parameter int unsigned ROW_STEP_W = 21,
    parameter int unsigned ROW_START_W = 30
) (
    input logic clk_i,
    input logic rst_ni,

    // Job start with its coefficients
    input logic                          start_i,
    input logic        [            2:0] bursts_i,
    input logic        [            5:0] guard_i,
    input logic        [            4:0] hypotheses_i,
    input logic        [ ROW_STEP_W-1:0] row_step_i  [MAX_BURSTS],
    input logic signed [ROW_START_W-1:0] row_start_i [MAX_BURSTS],
    input logic        [            2:0] select_i    [MAX_BURSTS][MAX_HYPOTHESES],
    input logic signed [            8:0] bin_low_i,
    input logic signed [            8:0] bin_high_i,

    // Map cells of every burst, in lock step
    input logic             map_valid_i,
    input logic [ROW_W-1:0] map_row_i,
    input logic [      7:0] map_bin_i,
    input logic [     31:0] map_value_i[MAX_BURSTS],

    // Combined cells of rows 0 to 63
    output logic        cell_valid_o,
    output logic [ 5:0] cell_row_o,
    output logic [ 7:0] cell_bin_o,
    output logic [31:0] cell_value_o,
    output logic [ 4:0] cell_hypothesis_o,
    output logic        cell_blocked_o,
    output logic        busy_o
);

  localparam int unsigned CELL_W = 32;
  localparam int unsigned SLICE_W = 8;
  localparam int unsigned SLICES = CELL_W / SLICE_W;
  localparam int unsigned ACC_W = 30;
  localparam int unsigned SHIFT_W = 14;
  localparam int unsigned SLOT_W = 7;
  localparam int unsigned WINDOW = 8;
  localparam int unsigned RING_ROWS = 2 * MAX_GUARD_ROWS + 4;
  localparam int unsigned CENTRE_HYPOTHESIS = 8;
  localparam int unsigned TREE_LEVELS = $clog2(MAX_HYPOTHESES);

  // Stage numbers from the bin counter to the output
  localparam int unsigned P_SHIFT = 1;
  localparam int unsigned P_OFFSET = 2;
  localparam int unsigned P_SLOT = 3;
  localparam int unsigned P_WINDOW = P_SLOT + 2;
  localparam int unsigned P_TERM = P_WINDOW + 1;
  localparam int unsigned P_COMPRESS = P_TERM + 1;
  localparam int unsigned P_TOTAL = P_COMPRESS + 1;
  localparam int unsigned P_OUT = P_TOTAL + TREE_LEVELS + 1;

  // Entries left at each level of the maximum tree
  function automatic int unsigned level_count(int unsigned level);
    return (MAX_HYPOTHESES + (1 << level) - 1) >> level;
  endfunction

  // Hypothesis of each leaf, the rate centre first, then alternately below and above
  function automatic logic [4:0] leaf_hypothesis(int unsigned leaf);
    int unsigned step;
    step = (leaf + 1) >> 1;
    return (leaf % 2 == 1) ? 5'(CENTRE_HYPOTHESIS - step) : 5'(CENTRE_HYPOTHESIS + step);
  endfunction

  // Latch the coefficients
  logic        [           5:0] guard_q;
  logic        [           4:0] hypotheses_q;
  logic signed [     ACC_W-1:0] step_q       [MAX_BURSTS];
  logic signed [     ACC_W-1:0] upper_start_q[MAX_BURSTS];
  logic signed [     ACC_W-1:0] lower_start_q[MAX_BURSTS];
  logic        [           2:0] select_q     [MAX_BURSTS] [MAX_HYPOTHESES];
  logic signed [           8:0] bin_low_q;
  logic signed [           8:0] bin_high_q;
  logic        [MAX_BURSTS-1:0] enabled_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      guard_q <= '0;
      hypotheses_q <= 5'd1;
      bin_low_q <= '0;
      bin_high_q <= '0;
      enabled_q <= '0;
    end else if (start_i) begin
      guard_q <= guard_i;
      hypotheses_q <= hypotheses_i;
      bin_low_q <= bin_low_i;
      bin_high_q <= bin_high_i;
      for (int k = 0; k < MAX_BURSTS; k++) begin
        enabled_q[k] <= 3'(k) < bursts_i;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      for (int k = 0; k < MAX_BURSTS; k++) begin
        step_q[k] <= ACC_W'(row_step_i[k]);
        upper_start_q[k] <= ACC_W'(row_start_i[k]);
        lower_start_q[k] <= ACC_W'(row_start_i[k]) - (ACC_W'(row_step_i[k]) <<< 7);
        for (int h = 0; h < MAX_HYPOTHESES; h++) begin
          select_q[k][h] <= select_i[k][h];
        end
      end
    end
  end

  // Start once map row 2G is complete, then scan rows 0 to 63
  logic [7:0] row_cells_q;
  logic       trigger;
  logic       scan_q;
  logic [5:0] row_q;
  logic [7:0] bin_q;

  assign trigger = map_valid_i && row_cells_q == 8'hFF && map_row_i == ROW_W'({guard_q, 1'b0});

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      row_cells_q <= '0;
      scan_q <= 1'b0;
      row_q <= '0;
      bin_q <= '0;
    end else begin
      if (start_i) begin
        row_cells_q <= '0;
      end else if (map_valid_i) begin
        row_cells_q <= row_cells_q + 8'd1;
      end
      if (trigger) begin
        scan_q <= 1'b1;
        row_q  <= '0;
        bin_q  <= '0;
      end else if (scan_q) begin
        bin_q <= bin_q + 8'd1;
        if (bin_q == 8'hFF) begin
          row_q <= row_q + 6'd1;
          if (row_q == 6'(MAP_ROWS - 1)) begin
            scan_q <= 1'b0;
          end
        end
      end
    end
  end

  // Step the row shift of each burst along the signed bins, from its grid term
  logic signed [ACC_W-1:0] acc_q[MAX_BURSTS];

  always_ff @(posedge clk_i) begin
    if (trigger || scan_q) begin
      for (int k = 0; k < MAX_BURSTS; k++) begin
        if (trigger || bin_q == 8'hFF) begin
          acc_q[k] <= upper_start_q[k];
        end else if (bin_q == 8'h7F) begin
          acc_q[k] <= lower_start_q[k];
        end else begin
          acc_q[k] <= acc_q[k] + step_q[k];
        end
      end
    end
  end

  // Carry row, bin and valid down the pipeline
  logic [P_OUT-1:0] valid_q;
  logic [      5:0] row_pipe_q[P_OUT];
  logic [      7:0] bin_pipe_q[P_OUT];

  assign valid_q[0] = scan_q;
  assign row_pipe_q[0] = row_q;
  assign bin_pipe_q[0] = bin_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q[P_OUT-1:1] <= '0;
    end else begin
      valid_q[P_OUT-1:1] <= valid_q[P_OUT-2:0];
    end
  end

  always_ff @(posedge clk_i) begin
    for (int p = 1; p < P_OUT; p++) begin
      if (valid_q[p-1]) begin
        row_pipe_q[p] <= row_pipe_q[p-1];
        bin_pipe_q[p] <= bin_pipe_q[p-1];
      end
    end
  end

  // Take the row shift, already offset by half a row
  logic signed [SHIFT_W-1:0] shift_q[MAX_BURSTS];

  always_ff @(posedge clk_i) begin
    if (valid_q[P_SHIFT-1]) begin
      for (int k = 0; k < MAX_BURSTS; k++) begin
        shift_q[k] <= SHIFT_W'(acc_q[k] >>> 16);
      end
    end
  end

  // Leave out shifts beyond the guard rows, and bins outside the Doppler limit
  logic signed [   SHIFT_W-1:0] offset_q   [      MAX_BURSTS];
  logic        [MAX_BURSTS-1:0] outside_q;
  logic                         blocked_q  [P_OFFSET:P_OUT-1];
  logic signed [           8:0] bin_signed;

  assign bin_signed = 9'($signed(bin_pipe_q[P_SHIFT]));

  always_ff @(posedge clk_i) begin
    if (valid_q[P_OFFSET-1]) begin
      for (int k = 0; k < MAX_BURSTS; k++) begin
        offset_q[k] <= shift_q[k] + SHIFT_W'(guard_q);
        outside_q[k] <= shift_q[k] > $signed(
            SHIFT_W'(guard_q)
        ) || shift_q[k] < -$signed(
            SHIFT_W'(guard_q)
        );
      end
      blocked_q[P_OFFSET] <= bin_signed < bin_low_q || bin_signed > bin_high_q;
    end
    for (int p = P_OFFSET + 1; p < P_OUT; p++) begin
      if (valid_q[p-1]) begin
        blocked_q[p] <= blocked_q[p-1];
      end
    end
  end

  // Find each burst's ring slot and read its window of bins b - 3 to b + 4
  logic [    SLOT_W-1:0] slot_q       [    MAX_BURSTS];
  logic [MAX_BURSTS-1:0] partial_q    [P_SLOT:P_OUT-1];
  logic [           7:0] read_start_q;
  logic [           7:0] source_row   [    MAX_BURSTS];
  logic [    CELL_W-1:0] window       [    MAX_BURSTS] [WINDOW];

  always_comb begin
    for (int k = 0; k < MAX_BURSTS; k++) begin
      source_row[k] = outside_q[k] ? 8'(row_pipe_q[P_OFFSET]) :
                      8'(row_pipe_q[P_OFFSET]) + 8'(offset_q[k]);
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_q[P_SLOT-1]) begin
      for (int k = 0; k < MAX_BURSTS; k++) begin
        slot_q[k] <= (source_row[k] >= 8'(RING_ROWS)) ? SLOT_W'(source_row[k] - 8'(RING_ROWS)) :
                     SLOT_W'(source_row[k]);
      end
      partial_q[P_SLOT] <= outside_q & enabled_q;
      read_start_q <= bin_pipe_q[P_OFFSET] - 8'd3;
    end
    for (int p = P_SLOT + 1; p < P_OUT; p++) begin
      if (valid_q[p-1]) begin
        partial_q[p] <= partial_q[p-1];
      end
    end
  end

  ctr_acq_rings #(
      .BURSTS(MAX_BURSTS),
      .ROW_W (ROW_W),
      .SLOT_W(SLOT_W),
      .WINDOW(WINDOW)
  ) u_rings (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .enable_i     (enabled_q),
      .write_i      (map_valid_i),
      .write_row_i  (map_row_i),
      .write_bin_i  (map_bin_i),
      .write_value_i(map_value_i),
      .read_i       (valid_q[P_SLOT]),
      .read_slot_i  (slot_q),
      .read_start_i (read_start_q),
      .window_o     (window)
  );

  // Pick each hypothesis's cell of every burst that contributes
  logic [CELL_W-1:0] term_q[MAX_BURSTS][MAX_HYPOTHESES];
  logic [MAX_BURSTS-1:0] use_burst;

  assign use_burst = enabled_q & ~partial_q[P_WINDOW];

  always_ff @(posedge clk_i) begin
    if (valid_q[P_TERM-1]) begin
      for (int k = 0; k < MAX_BURSTS; k++) begin
        for (int leaf = 0; leaf < MAX_HYPOTHESES; leaf++) begin
          term_q[k][leaf] <= use_burst[k] ? window[k][select_q[k][leaf_hypothesis(leaf)]] : '0;
        end
      end
    end
  end

  // Compress the four bursts and add the two rows in slices
  // No carry crosses a slice here, and the next stage only passes the
  // slice carries up, so that no stage holds a carry chain across the word
  // whatever adder synthesis builds. Like the total, the rows wrap at 2^32.
  logic [ CELL_W-1:0] partial_sum  [MAX_HYPOTHESES];
  logic [ CELL_W-1:0] partial_carry[MAX_HYPOTHESES];
  logic [ CELL_W-1:0] sum_row      [MAX_HYPOTHESES];
  logic [ CELL_W-1:0] carry_row    [MAX_HYPOTHESES];
  logic [  SLICE_W:0] slice_sum    [MAX_HYPOTHESES] [SLICES];
  logic [SLICE_W-1:0] slice_q      [MAX_HYPOTHESES] [SLICES];
  logic [ SLICES-2:0] slice_carry_q[MAX_HYPOTHESES];

  always_comb begin
    for (int leaf = 0; leaf < MAX_HYPOTHESES; leaf++) begin
      partial_sum[leaf] = term_q[0][leaf] ^ term_q[1][leaf] ^ term_q[2][leaf];
      partial_carry[leaf] = ((term_q[0][leaf] & term_q[1][leaf]) |
                             (term_q[0][leaf] & term_q[2][leaf]) |
                             (term_q[1][leaf] & term_q[2][leaf])) << 1;
      sum_row[leaf] = partial_sum[leaf] ^ partial_carry[leaf] ^ term_q[3][leaf];
      carry_row[leaf] = ((partial_sum[leaf] & partial_carry[leaf]) |
                         (partial_sum[leaf] & term_q[3][leaf]) |
                         (partial_carry[leaf] & term_q[3][leaf])) << 1;
      for (int s = 0; s < SLICES; s++) begin
        slice_sum[leaf][s] = (SLICE_W + 1)'(sum_row[leaf][s*SLICE_W+:SLICE_W]) +
            (SLICE_W + 1)'(carry_row[leaf][s*SLICE_W+:SLICE_W]);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_q[P_COMPRESS-1]) begin
      for (int leaf = 0; leaf < MAX_HYPOTHESES; leaf++) begin
        for (int s = 0; s < SLICES; s++) begin
          slice_q[leaf][s] <= slice_sum[leaf][s][SLICE_W-1:0];
        end
        for (int s = 0; s < SLICES - 1; s++) begin
          slice_carry_q[leaf][s] <= slice_sum[leaf][s][SLICE_W];
        end
      end
    end
  end

  // Pass each slice carry up through the slices that are all ones
  logic [SLICES-1:0] carry_in[MAX_HYPOTHESES];
  logic [  CELL_W-1:0] total   [MAX_HYPOTHESES];

  always_comb begin
    for (int leaf = 0; leaf < MAX_HYPOTHESES; leaf++) begin
      carry_in[leaf][0] = 1'b0;
      for (int s = 1; s < SLICES; s++) begin
        carry_in[leaf][s] = slice_carry_q[leaf][s-1] ||
            (&slice_q[leaf][s-1] && carry_in[leaf][s-1]);
      end
      for (int s = 0; s < SLICES; s++) begin
        total[leaf][s*SLICE_W+:SLICE_W] = slice_q[leaf][s] + SLICE_W'(carry_in[leaf][s]);
      end
    end
  end

  // Keep the largest sum, an equal one only when it is nearer the rate centre
  logic [CELL_W-1:0] tree_value_q[TREE_LEVELS+1][MAX_HYPOTHESES];
  logic [       4:0] tree_hyp_q  [TREE_LEVELS+1][MAX_HYPOTHESES];

  always_ff @(posedge clk_i) begin
    if (valid_q[P_TOTAL-1]) begin
      for (int leaf = 0; leaf < MAX_HYPOTHESES; leaf++) begin
        tree_value_q[0][leaf] <= (5'(leaf) < hypotheses_q) ? total[leaf] : '0;
        tree_hyp_q[0][leaf]   <= leaf_hypothesis(leaf);
      end
    end
    for (int l = 0; l < TREE_LEVELS; l++) begin
      if (valid_q[P_TOTAL+l]) begin
        for (int i = 0; i < MAX_HYPOTHESES; i++) begin
          if (2 * i + 1 < level_count(l)) begin
            if (tree_value_q[l][2*i+1] > tree_value_q[l][2*i]) begin
              tree_value_q[l+1][i] <= tree_value_q[l][2*i+1];
              tree_hyp_q[l+1][i]   <= tree_hyp_q[l][2*i+1];
            end else begin
              tree_value_q[l+1][i] <= tree_value_q[l][2*i];
              tree_hyp_q[l+1][i]   <= tree_hyp_q[l][2*i];
            end
          end else if (2 * i < level_count(l)) begin
            tree_value_q[l+1][i] <= tree_value_q[l][2*i];
            tree_hyp_q[l+1][i]   <= tree_hyp_q[l][2*i];
          end else begin
            tree_value_q[l+1][i] <= '0;
            tree_hyp_q[l+1][i]   <= '0;
          end
        end
      end
    end
  end

  // Deliver the combined cell
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cell_valid_o <= 1'b0;
    end else begin
      cell_valid_o <= valid_q[P_OUT-1];
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_q[P_OUT-1]) begin
      cell_row_o        <= row_pipe_q[P_OUT-1];
      cell_bin_o        <= bin_pipe_q[P_OUT-1];
      cell_value_o      <= tree_value_q[TREE_LEVELS][0];
      cell_hypothesis_o <= tree_hyp_q[TREE_LEVELS][0];
      cell_blocked_o    <= blocked_q[P_OUT-1] || partial_q[P_OUT-1] != '0;
    end
  end

  assign busy_o = scan_q || valid_q != '0 || cell_valid_o;

  // The assertions sample rst_ni in their disable clause, which lint takes
  // for a synchronous use of the asynchronous reset. Waive it here only.
  // verilator lint_off SYNCASYNCNET
  // Check the scan against the map rows, and the sums against overflow and the terms
  `CTR_ASSERT(start_idle, start_i |-> !busy_o)
  `CTR_ASSERT(trigger_once, trigger |-> !scan_q)
  `CTR_ASSERT(rows_continuous, map_valid_i && row_cells_q != 8'hFF |=> map_valid_i)
  for (genvar leaf = 0; leaf < MAX_HYPOTHESES; leaf++) begin : g_fits
    `CTR_ASSERT(pair_fits,
                valid_q[P_TERM] && 5'(leaf) < hypotheses_q |->
                ((CELL_W + 1)'(term_q[0][leaf]) + (CELL_W + 1)'(term_q[1][leaf])) >> CELL_W == 0 &&
                ((CELL_W + 1)'(term_q[2][leaf]) + (CELL_W + 1)'(term_q[3][leaf])) >> CELL_W == 0)
    `CTR_ASSERT(total_fits,
                valid_q[P_TERM] && 5'(leaf) < hypotheses_q |->
                ((CELL_W + 2)'(term_q[0][leaf]) + (CELL_W + 2)'(term_q[1][leaf]) +
                 (CELL_W + 2)'(term_q[2][leaf]) + (CELL_W + 2)'(term_q[3][leaf])) >> CELL_W == 0)
`ifndef SYNTHESIS
    // Keep the terms' total for the check of the next stage
    logic [CELL_W-1:0] term_total_q;

    always_ff @(posedge clk_i) begin
      if (valid_q[P_TERM]) begin
        term_total_q <= term_q[0][leaf] + term_q[1][leaf] + term_q[2][leaf] + term_q[3][leaf];
      end
    end

    `CTR_ASSERT(total_exact, valid_q[P_COMPRESS] |-> total[leaf] == term_total_q)
`endif
  end
  // verilator lint_on SYNCASYNCNET

endmodule
