// Correlator window load and rotation

`include "ctr_assert.svh"

module ctr_corr_load
  import ctr_pkg::*;
#(
    parameter int unsigned WORDS_W = 8
) (
    input logic clk_i,
    input logic rst_ni,

    // Job
    input  logic                     start_i,
    input  wmem_addr_t               base_addr_i,
    input  logic       [WORDS_W-1:0] words_i,
    input  logic       [        7:0] bin_i,
    output logic                     done_o,

    // Window memory read port
    output logic       rd_valid_o,
    input  logic       rd_ready_i,
    output wmem_addr_t rd_addr_o,
    input  logic       rd_data_valid_i,
    input  wmem_data_t rd_data_i,

    // Rotated sample pairs
    output logic             pair_valid_o,
    output logic [WORDS_W:0] pair_index_o,
    output iq_t              pair_even_o,
    output iq_t              pair_odd_o
);

  localparam int unsigned MULT_LATENCY = 2;
  localparam int unsigned PRODUCT_W = 2 * SAMPLE_W;
  localparam int unsigned SUM_W = PRODUCT_W;
  localparam int unsigned ROTATION_SHIFT = 14;
  localparam int unsigned PAIR_LATENCY = MULT_LATENCY + 2;

  logic                     active_q;
  logic       [WORDS_W-1:0] words_q;
  logic       [        6:0] phase_step_q;
  logic       [WORDS_W-1:0] issued_q;
  logic       [WORDS_W-1:0] returned_q;
  logic       [WORDS_W-1:0] written_q;
  wmem_addr_t               addr_q;
  logic       [        7:0] phase_q;
  logic       [        7:0] odd_phase_q;
  logic                     word_returned;

  // Issue the reads in address order
  assign rd_valid_o = active_q && issued_q != words_q;
  assign rd_addr_o = addr_q;
  assign word_returned = rd_data_valid_i && active_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      words_q <= '0;
      phase_step_q <= '0;
      issued_q <= '0;
      returned_q <= '0;
      written_q <= '0;
      addr_q <= '0;
      phase_q <= '0;
      odd_phase_q <= '0;
    end else begin
      if (start_i) begin
        active_q <= 1'b1;
        words_q <= words_i;
        phase_step_q <= bin_i[6:0];
        issued_q <= '0;
        returned_q <= '0;
        written_q <= '0;
        addr_q <= base_addr_i;
        phase_q <= '0;
        odd_phase_q <= bin_i;
      end else begin
        if (done_o) begin
          active_q <= 1'b0;
        end
        if (rd_valid_o && rd_ready_i) begin
          issued_q <= issued_q + 1'b1;
          addr_q   <= addr_q + 1'b1;
        end
        if (word_returned) begin
          returned_q <= returned_q + 1'b1;
          phase_q <= phase_q + {phase_step_q, 1'b0};
          odd_phase_q <= odd_phase_q + {phase_step_q, 1'b0};
        end
        if (pair_valid_o) begin
          written_q <= written_q + 1'b1;
        end
      end
    end
  end

  assign done_o = active_q && written_q == words_q;

  // Look up each quarter turn of both rotations of a word
  // The lookup takes two stages, four 64-entry tables and then the quarter,
  // because the whole 256-entry table does not fit one stage.
  localparam int unsigned QUARTERS = 4;

  logic                       look_valid_q;
  logic        [ WORDS_W-1:0] look_word_q;
  iq_t                        look_sample_q [2];
  logic        [         1:0] look_quarter_q[2];
  logic signed [SAMPLE_W-1:0] look_cos_q    [2] [QUARTERS];
  logic signed [SAMPLE_W-1:0] look_sin_q    [2] [QUARTERS];
  logic        [         7:0] look_phase    [2];

  assign look_phase[0] = phase_q;
  assign look_phase[1] = odd_phase_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      look_valid_q <= 1'b0;
    end else begin
      look_valid_q <= word_returned;
    end
  end

  // Hold every stage while no word passes
  always_ff @(posedge clk_i) begin
    if (word_returned) begin
      look_word_q <= returned_q;
      look_sample_q[0] <= rd_data_i[31:0];
      look_sample_q[1] <= rd_data_i[63:32];
      for (int unsigned h = 0; h < 2; h++) begin
        look_quarter_q[h] <= look_phase[h][7:6];
        for (int unsigned k = 0; k < QUARTERS; k++) begin
          look_cos_q[h][k] <= ctr_tables_pkg::rotation_cos({2'(k), look_phase[h][5:0]});
          look_sin_q[h][k] <= ctr_tables_pkg::rotation_sin({2'(k), look_phase[h][5:0]});
        end
      end
    end
  end

  // Pick the quarter
  logic                       take_valid_q;
  logic        [ WORDS_W-1:0] take_word_q;
  iq_t                        take_sample_q[2];
  logic signed [SAMPLE_W-1:0] take_cos_q   [2];
  logic signed [SAMPLE_W-1:0] take_sin_q   [2];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      take_valid_q <= 1'b0;
    end else begin
      take_valid_q <= look_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (look_valid_q) begin
      take_word_q   <= look_word_q;
      take_sample_q <= look_sample_q;
      for (int unsigned h = 0; h < 2; h++) begin
        take_cos_q[h] <= look_cos_q[h][look_quarter_q[h]];
        take_sin_q[h] <= look_sin_q[h][look_quarter_q[h]];
      end
    end
  end

  // Carry the word index alongside the products
  logic               pipe_valid_q[PAIR_LATENCY];
  logic [WORDS_W-1:0] pipe_word_q [PAIR_LATENCY];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned s = 0; s < PAIR_LATENCY; s++) begin
        pipe_valid_q[s] <= 1'b0;
      end
    end else begin
      pipe_valid_q[0] <= take_valid_q;
      for (int unsigned s = 1; s < PAIR_LATENCY; s++) begin
        pipe_valid_q[s] <= pipe_valid_q[s-1];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (take_valid_q) begin
      pipe_word_q[0] <= take_word_q;
    end
    for (int unsigned s = 1; s < PAIR_LATENCY; s++) begin
      if (pipe_valid_q[s-1]) begin
        pipe_word_q[s] <= pipe_word_q[s-1];
      end
    end
  end

  // Rotate each sample by minus its phase
  iq_t rotated[2];

  for (genvar h = 0; h < 2; h++) begin : g_half
    logic signed [PRODUCT_W-1:0] i_cos;
    logic signed [PRODUCT_W-1:0] q_sin;
    logic signed [PRODUCT_W-1:0] q_cos;
    logic signed [PRODUCT_W-1:0] i_sin;
    logic signed [    SUM_W-1:0] sum_i_q;
    logic signed [    SUM_W-1:0] sum_q_q;
    logic signed [    SUM_W-1:0] shifted_i;
    logic signed [    SUM_W-1:0] shifted_q;

    ctr_mult #(
        .A_W    (SAMPLE_W),
        .B_W    (SAMPLE_W),
        .LATENCY(MULT_LATENCY)
    ) u_i_cos (
        .clk_i(clk_i),
        .a_i  (take_sample_q[h].i),
        .b_i  (take_cos_q[h]),
        .p_o  (i_cos)
    );

    ctr_mult #(
        .A_W    (SAMPLE_W),
        .B_W    (SAMPLE_W),
        .LATENCY(MULT_LATENCY)
    ) u_q_sin (
        .clk_i(clk_i),
        .a_i  (take_sample_q[h].q),
        .b_i  (take_sin_q[h]),
        .p_o  (q_sin)
    );

    ctr_mult #(
        .A_W    (SAMPLE_W),
        .B_W    (SAMPLE_W),
        .LATENCY(MULT_LATENCY)
    ) u_q_cos (
        .clk_i(clk_i),
        .a_i  (take_sample_q[h].q),
        .b_i  (take_cos_q[h]),
        .p_o  (q_cos)
    );

    ctr_mult #(
        .A_W    (SAMPLE_W),
        .B_W    (SAMPLE_W),
        .LATENCY(MULT_LATENCY)
    ) u_i_sin (
        .clk_i(clk_i),
        .a_i  (take_sample_q[h].i),
        .b_i  (take_sin_q[h]),
        .p_o  (i_sin)
    );

    // Add the products with the rounding half
    always_ff @(posedge clk_i) begin
      if (pipe_valid_q[MULT_LATENCY-1]) begin
        sum_i_q <= SUM_W'(i_cos) + SUM_W'(q_sin) + SUM_W'(1 << (ROTATION_SHIFT - 1));
        sum_q_q <= SUM_W'(q_cos) - SUM_W'(i_sin) + SUM_W'(1 << (ROTATION_SHIFT - 1));
      end
    end

    // Shift and saturate to the sample width
    assign shifted_i = sum_i_q >>> ROTATION_SHIFT;
    assign shifted_q = sum_q_q >>> ROTATION_SHIFT;

    always_ff @(posedge clk_i) begin
      if (pipe_valid_q[MULT_LATENCY]) begin
        rotated[h].i <= saturate(shifted_i);
        rotated[h].q <= saturate(shifted_q);
      end
    end
  end

  function automatic logic signed [SAMPLE_W-1:0] saturate(input logic signed [SUM_W-1:0] value);
    if (value > SUM_W'(2 ** (SAMPLE_W - 1) - 1)) begin
      return {1'b0, {(SAMPLE_W - 1) {1'b1}}};
    end
    if (value < -SUM_W'(2 ** (SAMPLE_W - 1))) begin
      return {1'b1, {(SAMPLE_W - 1) {1'b0}}};
    end
    return value[SAMPLE_W-1:0];
  endfunction

  assign pair_valid_o = pipe_valid_q[PAIR_LATENCY-1];
  assign pair_index_o = {pipe_word_q[PAIR_LATENCY-1], 1'b0};
  assign pair_even_o  = rotated[0];
  assign pair_odd_o   = rotated[1];

  // Check the read stream
  // The assertions sample rst_ni in their disable clause, which lint takes for a
  // synchronous use of the asynchronous reset. Waive that warning here only.
  // verilator lint_off SYNCASYNCNET
  `CTR_ASSERT_HANDSHAKE(read_request, rd_valid_o, rd_ready_i, rd_addr_o)
  `CTR_ASSERT(read_return_expected_a, rd_data_valid_i |-> active_q && returned_q < issued_q)
  `CTR_ASSERT(start_idle_a, start_i |-> !active_q)
  `CTR_ASSERT_KNOWN(read_valid_known_a, rd_valid_o)
  // verilator lint_on SYNCASYNCNET

endmodule
