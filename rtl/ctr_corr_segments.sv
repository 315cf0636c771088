// Correlator sample banks and segment sums

`include "ctr_assert.svh"

module ctr_corr_segments
  import ctr_pkg::*;
#(
    parameter int unsigned INDEX_W = 9,
    parameter int unsigned OFFSET_W = 6,
    parameter int unsigned SEG_W = SAMPLE_W + 5
) (
    input logic clk_i,
    input logic rst_ni,

    // Rotated sample pairs from the load
    input logic               pair_valid_i,
    input logic [INDEX_W-1:0] pair_index_i,
    input iq_t                pair_even_i,
    input iq_t                pair_odd_i,

    // Reference
    input logic        first_odd_i,
    input logic [63:0] preamble_i,
    input logic [ 6:0] preamble_len_i,

    // Offset sequence
    input logic                       start_i,
    input logic signed [OFFSET_W+1:0] first_offset_i,
    input logic        [  OFFSET_W:0] offset_count_i,
    input logic        [OFFSET_W-1:0] offset_max_i,

    // Segment sums
    output logic                       seg_valid_o,
    output logic        [OFFSET_W-1:0] seg_step_o,
    output logic        [         3:0] seg_index_o,
    output logic                       seg_last_o,
    output logic signed [   SEG_W-1:0] seg_i_o,
    output logic signed [   SEG_W-1:0] seg_q_o
);

  localparam int unsigned BANKS = SEGMENT_LEN;
  localparam int unsigned BANK_DEPTH = 20;
  localparam int unsigned BANK_ADDR_W = $clog2(BANK_DEPTH);
  localparam int unsigned TERM_W = SAMPLE_W + 1;
  localparam int unsigned LEVELS = 4;
  localparam int unsigned META_STAGES = LEVELS + 3;

  // Write each pair into two neighbouring banks
  logic [3:0] pair_bank;

  assign pair_bank = pair_index_i[3:0];

  // Step through the offsets, sixteen segments each
  logic                       seq_valid_q;
  logic        [OFFSET_W-1:0] seq_step_q;
  logic        [  OFFSET_W:0] seq_count_q;
  logic        [         3:0] seq_segment_q;
  logic signed [OFFSET_W+1:0] seq_first_q;
  logic        [OFFSET_W-1:0] seq_max_q;
  logic        [OFFSET_W-1:0] seq_offset_q;
  logic                       seq_last;

  assign seq_last = seq_segment_q == 4'd15 && (OFFSET_W + 1)'(seq_step_q) + 1'b1 == seq_count_q;

  // Clamp an offset into the scanned range
  function automatic logic [OFFSET_W-1:0] clamp(input logic signed [OFFSET_W+1:0] wanted,
                                                input logic [OFFSET_W-1:0] limit);
    if (wanted < 0) begin
      return '0;
    end
    if (wanted > $signed({2'b00, limit})) begin
      return limit;
    end
    return wanted[OFFSET_W-1:0];
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seq_valid_q <= 1'b0;
      seq_step_q <= '0;
      seq_count_q <= '0;
      seq_segment_q <= '0;
      seq_first_q <= '0;
      seq_max_q <= '0;
      seq_offset_q <= '0;
    end else if (start_i) begin
      seq_valid_q <= 1'b1;
      seq_step_q <= '0;
      seq_count_q <= offset_count_i;
      seq_segment_q <= '0;
      seq_first_q <= first_offset_i;
      seq_max_q <= offset_max_i;
      seq_offset_q <= clamp(first_offset_i, offset_max_i);
    end else if (seq_valid_q) begin
      seq_segment_q <= seq_segment_q + 1'b1;
      if (seq_segment_q == 4'd15) begin
        seq_step_q <= seq_step_q + 1'b1;
        seq_offset_q <= clamp(
            seq_first_q + $signed({2'b00, seq_step_q}) + $signed((OFFSET_W + 2)'(1)), seq_max_q
        );
      end
      if (seq_last) begin
        seq_valid_q <= 1'b0;
      end
    end
  end

  // Read sixteen consecutive samples, one from every bank
  logic [INDEX_W-1:0] read_base;
  logic [        3:0] read_shift_q;
  iq_t                bank_data    [BANKS];

  assign read_base = INDEX_W'(first_odd_i) + INDEX_W'(seq_offset_q) +
                     INDEX_W'({seq_segment_q, 4'b0000});

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    logic                   write_even;
    logic                   write_odd;
    logic [BANK_ADDR_W-1:0] read_addr;

    assign write_even = pair_valid_i && pair_bank == 4'(b);
    assign write_odd  = pair_valid_i && pair_bank + 4'd1 == 4'(b);
    // Banks below the start sample take it from the next row
    if (b == BANKS - 1) begin : g_top_bank
      assign read_addr = BANK_ADDR_W'(read_base >> 4);
    end else begin : g_low_bank
      assign read_addr = BANK_ADDR_W'(read_base >> 4) + BANK_ADDR_W'(read_base[3:0] > 4'(b));
    end

    ctr_ram_1r1w #(
        .WIDTH(2 * SAMPLE_W),
        .DEPTH(BANK_DEPTH)
    ) u_bank (
        .clk_i  (clk_i),
        .we_i   (write_even || write_odd),
        .waddr_i(BANK_ADDR_W'(pair_index_i >> 4)),
        .wdata_i(write_odd ? pair_odd_i : pair_even_i),
        .re_i   (seq_valid_q),
        .raddr_i(read_addr),
        .rdata_o(bank_data[b])
    );
  end

  always_ff @(posedge clk_i) begin
    if (seq_valid_q) begin
      read_shift_q <= read_base[3:0];
    end
  end

  // Carry the segment tags down the adder tree
  logic                meta_valid_q  [META_STAGES];
  logic [OFFSET_W-1:0] meta_step_q   [META_STAGES];
  logic [         3:0] meta_segment_q[META_STAGES];
  logic                meta_last_q   [META_STAGES];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned s = 0; s < META_STAGES; s++) begin
        meta_valid_q[s] <= 1'b0;
      end
    end else begin
      meta_valid_q[0] <= seq_valid_q;
      for (int unsigned s = 1; s < META_STAGES; s++) begin
        meta_valid_q[s] <= meta_valid_q[s-1];
      end
    end
  end

  // Hold every stage while no segment passes
  always_ff @(posedge clk_i) begin
    if (seq_valid_q) begin
      meta_step_q[0] <= seq_step_q;
      meta_segment_q[0] <= seq_segment_q;
      meta_last_q[0] <= seq_last;
    end
    for (int unsigned s = 1; s < META_STAGES; s++) begin
      if (meta_valid_q[s-1]) begin
        meta_step_q[s] <= meta_step_q[s-1];
        meta_segment_q[s] <= meta_segment_q[s-1];
        meta_last_q[s] <= meta_last_q[s-1];
      end
    end
  end

  // Put the samples in order
  iq_t samples_q[SEGMENT_LEN];

  always_ff @(posedge clk_i) begin
    if (meta_valid_q[0]) begin
      for (int unsigned j = 0; j < SEGMENT_LEN; j++) begin
        samples_q[j] <= bank_data[4'(j)+read_shift_q];
      end
    end
  end

  // Apply the reference, four samples per symbol
  logic signed [TERM_W-1:0] term_i_q[SEGMENT_LEN];
  logic signed [TERM_W-1:0] term_q_q[SEGMENT_LEN];

  for (genvar m = 0; m < SAMPLES_PER_SYMBOL; m++) begin : g_symbol
    logic [5:0] symbol;
    logic       active;
    logic       positive;

    assign symbol   = {meta_segment_q[1], 2'(m)};
    assign active   = 7'(symbol) < preamble_len_i;
    assign positive = preamble_i[symbol];

    for (genvar n = 0; n < SEGMENT_LEN / SAMPLES_PER_SYMBOL; n++) begin : g_sample
      localparam int unsigned J = SAMPLES_PER_SYMBOL * m + n;

      always_ff @(posedge clk_i) begin
        if (meta_valid_q[1]) begin
          if (!active) begin
            term_i_q[J] <= '0;
            term_q_q[J] <= '0;
          end else if (positive) begin
            term_i_q[J] <= TERM_W'(samples_q[J].i);
            term_q_q[J] <= TERM_W'(samples_q[J].q);
          end else begin
            term_i_q[J] <= -TERM_W'(samples_q[J].i);
            term_q_q[J] <= -TERM_W'(samples_q[J].q);
          end
        end
      end
    end
  end

  // Add the sixteen terms, one tree level a stage
  logic signed [SEG_W-1:0] tree_i_q[LEVELS][SEGMENT_LEN/2];
  logic signed [SEG_W-1:0] tree_q_q[LEVELS][SEGMENT_LEN/2];

  for (genvar k = 0; k < SEGMENT_LEN / 2; k++) begin : g_level0
    always_ff @(posedge clk_i) begin
      if (meta_valid_q[2]) begin
        tree_i_q[0][k] <= SEG_W'(term_i_q[2*k]) + SEG_W'(term_i_q[2*k+1]);
        tree_q_q[0][k] <= SEG_W'(term_q_q[2*k]) + SEG_W'(term_q_q[2*k+1]);
      end
    end
  end

  for (genvar l = 1; l < LEVELS; l++) begin : g_level
    for (genvar k = 0; k < (SEGMENT_LEN >> (l + 1)); k++) begin : g_add
      always_ff @(posedge clk_i) begin
        if (meta_valid_q[l+2]) begin
          tree_i_q[l][k] <= tree_i_q[l-1][2*k] + tree_i_q[l-1][2*k+1];
          tree_q_q[l][k] <= tree_q_q[l-1][2*k] + tree_q_q[l-1][2*k+1];
        end
      end
    end
  end

  assign seg_valid_o = meta_valid_q[META_STAGES-1];
  assign seg_step_o = meta_step_q[META_STAGES-1];
  assign seg_index_o = meta_segment_q[META_STAGES-1];
  assign seg_last_o = meta_last_q[META_STAGES-1];
  assign seg_i_o = tree_i_q[LEVELS-1][0];
  assign seg_q_o = tree_q_q[LEVELS-1][0];

  // Check the sequence
  // The assertions sample rst_ni in their disable clause, which lint takes for a
  // synchronous use of the asynchronous reset. Waive that warning here only.
  // verilator lint_off SYNCASYNCNET
  `CTR_ASSERT(start_idle_a, start_i |-> !seq_valid_q)
  `CTR_ASSERT(count_range_a, start_i |-> offset_count_i != '0)
  `CTR_ASSERT(read_in_bank_a, seq_valid_q |-> read_base < INDEX_W'(BANKS * BANK_DEPTH - BANKS + 1))
  // verilator lint_on SYNCASYNCNET

endmodule
