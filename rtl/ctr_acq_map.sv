// Acquisition map pipeline

`include "ctr_assert.svh"

module ctr_acq_map
  import ctr_pkg::*;
#(
    parameter int unsigned ROW_W = 8
) (
    input logic clk_i,
    input logic rst_ni,

    // Job start
    input logic                    start_i,
    input logic [       ROW_W-1:0] rows_i,
    input logic [             8:0] first_sample_i,
    input logic [PREAMBLE_MAX-1:0] preamble_i,
    input logic [             6:0] preamble_len_i,

    // Snapshot copy read port, one cycle latency
    output logic             snap_re_o,
    output logic       [7:0] snap_addr_o,
    input  wmem_data_t       snap_data_i,

    // Map cells
    output logic             cell_valid_o,
    output logic [ROW_W-1:0] cell_row_o,
    output logic [      7:0] cell_bin_o,
    output logic [     31:0] cell_value_o
);

  localparam int unsigned WIPE_W = SAMPLE_W + 1;
  localparam int unsigned FFT1_W = WIPE_W + 5;
  localparam int unsigned SEG_W = 18;
  localparam int unsigned FFT2_W = SEG_W + 5;
  localparam int unsigned BIN_W = 16;
  localparam int unsigned SEG_SHIFT = 3;
  localparam int unsigned BIN_SHIFT = 6;
  localparam int unsigned CELL_W = 32;
  localparam int unsigned MULT_LATENCY = 2;
  localparam int unsigned COUNT_W = ROW_W + 8;
  // Count samples and step the snapshot index
  logic                    active_q;
  logic [     COUNT_W-1:0] count_q;
  logic [     COUNT_W-1:0] last_count_q;
  logic [             8:0] index_q;
  logic [             8:0] row_base_q;
  logic [PREAMBLE_MAX-1:0] preamble_q;
  logic [             6:0] preamble_len_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      count_q <= '0;
      last_count_q <= '0;
      index_q <= '0;
      row_base_q <= '0;
      preamble_q <= '0;
      preamble_len_q <= '0;
    end else if (start_i) begin
      active_q <= 1'b1;
      count_q <= '0;
      last_count_q <= {rows_i - ROW_W'(1), 8'hFF};
      index_q <= first_sample_i;
      row_base_q <= first_sample_i;
      preamble_q <= preamble_i;
      preamble_len_q <= preamble_len_i;
    end else if (active_q) begin
      count_q <= count_q + COUNT_W'(1);
      if (count_q == last_count_q) begin
        active_q <= 1'b0;
      end
      if (count_q[7:0] == 8'hFF) begin
        index_q <= row_base_q + 9'd1;
        row_base_q <= row_base_q + 9'd1;
      end else begin
        index_q <= index_q + 9'd1;
      end
    end
  end

  assign snap_re_o   = active_q;
  assign snap_addr_o = index_q[8:1];

  // Look up the reference symbol
  logic [5:0] symbol;
  logic       read_valid_q;
  logic       read_odd_q;
  logic       ref_zero_q;
  logic       ref_plus_q;

  assign symbol = count_q[7:2];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_valid_q <= 1'b0;
    end else begin
      read_valid_q <= active_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (active_q) begin
      read_odd_q <= index_q[0];
      ref_zero_q <= {1'b0, symbol} >= preamble_len_q;
      ref_plus_q <= preamble_q[symbol];
    end
  end

  // Wipe with the reference
  iq_t                      sample;
  logic                     wipe_valid_q;
  logic signed [WIPE_W-1:0] wipe_re_q;
  logic signed [WIPE_W-1:0] wipe_im_q;

  assign sample = read_odd_q ? snap_data_i[63:32] : snap_data_i[31:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wipe_valid_q <= 1'b0;
    end else begin
      wipe_valid_q <= read_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (read_valid_q) begin
      if (ref_zero_q) begin
        wipe_re_q <= '0;
        wipe_im_q <= '0;
      end else if (ref_plus_q) begin
        wipe_re_q <= WIPE_W'(sample.i);
        wipe_im_q <= WIPE_W'(sample.q);
      end else begin
        wipe_re_q <= -WIPE_W'(sample.i);
        wipe_im_q <= -WIPE_W'(sample.q);
      end
    end
  end

  // Transform each segment
  logic                     fft1_valid;
  logic signed [FFT1_W-1:0] fft1_re;
  logic signed [FFT1_W-1:0] fft1_im;

  ctr_fft16 #(
      .IN_W(WIPE_W)
  ) u_fft_segment (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(wipe_valid_q),
      .re_i   (wipe_re_q),
      .im_i   (wipe_im_q),
      .valid_o(fft1_valid),
      .re_o   (fft1_re),
      .im_o   (fft1_im)
  );

  // Scale the segment outputs
  logic signed [FFT1_W-1:0] seg_round_re;
  logic signed [FFT1_W-1:0] seg_round_im;
  logic                     seg_valid_q;
  logic signed [ SEG_W-1:0] seg_re_q;
  logic signed [ SEG_W-1:0] seg_im_q;

  assign seg_round_re = (fft1_re + FFT1_W'(1 << (SEG_SHIFT - 1))) >>> SEG_SHIFT;
  assign seg_round_im = (fft1_im + FFT1_W'(1 << (SEG_SHIFT - 1))) >>> SEG_SHIFT;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seg_valid_q <= 1'b0;
    end else begin
      seg_valid_q <= fft1_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (fft1_valid) begin
      seg_re_q <= SEG_W'(seg_round_re);
      seg_im_q <= SEG_W'(seg_round_im);
    end
  end

  // Write the corner turn by segment, read it by coarse offset
  logic [        7:0] turn_write_q;
  logic               turn_write_bank_q;
  logic               turn_row_done;
  logic               turn_read_q;
  logic [        7:0] turn_read_count_q;
  logic               turn_read_bank_q;
  logic               turn_data_valid_q;
  logic [2*SEG_W-1:0] turn_data;

  assign turn_row_done = seg_valid_q && turn_write_q == 8'hFF;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      turn_write_q <= '0;
      turn_write_bank_q <= 1'b0;
      turn_read_q <= 1'b0;
      turn_read_count_q <= '0;
      turn_read_bank_q <= 1'b0;
      turn_data_valid_q <= 1'b0;
    end else begin
      if (seg_valid_q) begin
        turn_write_q <= turn_write_q + 8'd1;
        if (turn_row_done) begin
          turn_write_bank_q <= !turn_write_bank_q;
        end
      end
      if (turn_row_done) begin
        turn_read_q <= 1'b1;
        turn_read_count_q <= '0;
        turn_read_bank_q <= turn_write_bank_q;
      end else if (turn_read_q) begin
        turn_read_count_q <= turn_read_count_q + 8'd1;
        if (turn_read_count_q == 8'hFF) begin
          turn_read_q <= 1'b0;
        end
      end
      turn_data_valid_q <= turn_read_q;
    end
  end

  ctr_ram_1r1w #(
      .WIDTH(2 * SEG_W),
      .DEPTH(2 * MAP_BINS)
  ) u_turn (
      .clk_i  (clk_i),
      .we_i   (seg_valid_q),
      .waddr_i({turn_write_bank_q, turn_write_q[3:0], turn_write_q[7:4]}),
      .wdata_i({seg_im_q, seg_re_q}),
      .re_i   (turn_read_q),
      .raddr_i({turn_read_bank_q, turn_read_count_q}),
      .rdata_o(turn_data)
  );

  // Transform across the segments
  logic                     fft2_valid;
  logic signed [FFT2_W-1:0] fft2_re;
  logic signed [FFT2_W-1:0] fft2_im;

  ctr_fft16 #(
      .IN_W(SEG_W)
  ) u_fft_cross (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(turn_data_valid_q),
      .re_i   (turn_data[SEG_W-1:0]),
      .im_i   (turn_data[2*SEG_W-1:SEG_W]),
      .valid_o(fft2_valid),
      .re_o   (fft2_re),
      .im_o   (fft2_im)
  );

  // Scale the bin outputs
  logic signed [FFT2_W-1:0] bin_round_re;
  logic signed [FFT2_W-1:0] bin_round_im;
  logic                     bin_valid_q;
  logic signed [ BIN_W-1:0] bin_re_q;
  logic signed [ BIN_W-1:0] bin_im_q;

  assign bin_round_re = (fft2_re + FFT2_W'(1 << (BIN_SHIFT - 1))) >>> BIN_SHIFT;
  assign bin_round_im = (fft2_im + FFT2_W'(1 << (BIN_SHIFT - 1))) >>> BIN_SHIFT;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bin_valid_q <= 1'b0;
    end else begin
      bin_valid_q <= fft2_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (fft2_valid) begin
      bin_re_q <= BIN_W'(bin_round_re);
      bin_im_q <= BIN_W'(bin_round_im);
    end
  end

  // Square the components
  logic signed [2*BIN_W-1:0] re_square;
  logic signed [2*BIN_W-1:0] im_square;

  ctr_mult #(
      .A_W    (BIN_W),
      .B_W    (BIN_W),
      .LATENCY(MULT_LATENCY)
  ) u_re_square (
      .clk_i(clk_i),
      .a_i  (bin_re_q),
      .b_i  (bin_re_q),
      .p_o  (re_square)
  );

  ctr_mult #(
      .A_W    (BIN_W),
      .B_W    (BIN_W),
      .LATENCY(MULT_LATENCY)
  ) u_im_square (
      .clk_i(clk_i),
      .a_i  (bin_im_q),
      .b_i  (bin_im_q),
      .p_o  (im_square)
  );

  logic [MULT_LATENCY-1:0] square_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      square_valid_q <= '0;
    end else begin
      square_valid_q <= {square_valid_q[MULT_LATENCY-2:0], bin_valid_q};
    end
  end

  // Add the squares and place the cell in its row and bin
  logic [COUNT_W-1:0] cell_count_q;
  logic [3:0] coarse;
  logic [3:0] fine;

  assign coarse = {cell_count_q[4], cell_count_q[5], cell_count_q[6], cell_count_q[7]};
  assign fine   = {cell_count_q[0], cell_count_q[1], cell_count_q[2], cell_count_q[3]};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cell_count_q <= '0;
      cell_valid_o <= 1'b0;
      cell_row_o   <= '0;
      cell_bin_o   <= '0;
    end else begin
      cell_valid_o <= square_valid_q[MULT_LATENCY-1];
      if (start_i) begin
        cell_count_q <= '0;
      end else if (square_valid_q[MULT_LATENCY-1]) begin
        cell_count_q <= cell_count_q + COUNT_W'(1);
        cell_row_o   <= cell_count_q[COUNT_W-1:8];
        cell_bin_o   <= {coarse - {3'b000, fine[3]}, fine};
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (square_valid_q[MULT_LATENCY-1]) begin
      cell_value_o <= CELL_W'(re_square) + CELL_W'(im_square);
    end
  end

  // The assertions sample rst_ni in their disable clause, which lint takes
  // for a synchronous use of the asynchronous reset. Waive it here only.
  // verilator lint_off SYNCASYNCNET
  // Check that scaled values fit
  `CTR_ASSERT(
      segment_fits,
      fft1_valid |-> seg_round_re == FFT1_W'(SEG_W'(seg_round_re)) && seg_round_im == FFT1_W'(SEG_W'(seg_round_im)))
  `CTR_ASSERT(
      bin_fits,
      fft2_valid |-> bin_round_re == FFT2_W'(BIN_W'(bin_round_re)) && bin_round_im == FFT2_W'(BIN_W'(bin_round_im)))

  // Check that a job starts with the pipeline empty
  `CTR_ASSERT(start_idle,
              start_i |-> !active_q && !square_valid_q[MULT_LATENCY-1] && turn_write_q == '0)
  `CTR_ASSERT(
      rows_fit,
      start_i |-> rows_i != '0 && 32'(first_sample_i) + 32'(rows_i) + MAP_BINS - 1 <= BUFFER_SAMPLES)
  // verilator lint_on SYNCASYNCNET

endmodule
