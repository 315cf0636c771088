// Burst correlator

`include "ctr_assert.svh"

module ctr_correlator
  import ctr_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Jobs
    input  logic      trk_job_valid_i,
    output logic      trk_job_ready_o,
    input  corr_job_t trk_job_i,
    input  logic      ver_job_valid_i,
    output logic      ver_job_ready_o,
    input  corr_job_t ver_job_i,

    // Window memory read port
    output logic       rd_valid_o,
    input  logic       rd_ready_i,
    output wmem_addr_t rd_addr_o,
    input  logic       rd_data_valid_i,
    input  wmem_data_t rd_data_i,

    // Results
    output logic         trk_result_valid_o,
    input  logic         trk_result_ready_i,
    output corr_result_t trk_result_o,
    output logic         ver_result_valid_o,
    input  logic         ver_result_ready_i,
    output corr_result_t ver_result_o
);

  localparam int unsigned OFFSET_W = $clog2(MAX_OFFSETS);
  localparam int unsigned WORDS_W = 8;
  localparam int unsigned INDEX_W = WORDS_W + 1;
  localparam int unsigned SEG_W = SAMPLE_W + 5;
  localparam int unsigned SUM_W = SEG_W + 4;
  localparam int unsigned POWER_W = 2 * SUM_W - 2;
  localparam int unsigned NOISE_W = POWER_W + OFFSET_W;
  localparam int unsigned VECTOR_W = 2 * SEG_W + 8;

  typedef enum logic [2:0] {
    ST_IDLE   = 3'd0,
    ST_SETUP  = 3'd1,
    ST_LOAD   = 3'd2,
    ST_SCAN   = 3'd3,
    ST_REFINE = 3'd4,
    ST_POST   = 3'd5,
    ST_FINISH = 3'd6
  } state_e;

  state_e    state_q;
  logic      alive_q;
  corr_job_t job_q;
  logic      job_verify_port_q;

  // Take a tracking job first, a verification job only when none waits
  logic      take_tracking;
  logic      take_verify;

  assign trk_job_ready_o = alive_q && state_q == ST_IDLE;
  assign ver_job_ready_o = alive_q && state_q == ST_IDLE && !trk_job_valid_i;
  assign take_tracking = trk_job_valid_i && trk_job_ready_o;
  assign take_verify = ver_job_valid_i && ver_job_ready_o;

  // Settings of the job
  logic         [ OFFSET_W:0] offsets_q;
  logic         [        6:0] preamble_len_q;
  logic         [        8:0] ref_count_q;
  logic         [        7:0] bin_q;
  logic                       first_odd_q;
  wmem_addr_t                 base_addr;
  logic         [WORDS_W-1:0] words;
  corr_status_e               pass_status;
  logic                       pass;
  logic         [        6:0] offsets_limited;
  logic         [        6:0] preamble_len_limited;
  logic         [        9:0] last_sample;

  // Limit the offsets and the preamble length
  always_comb begin
    offsets_limited = job_q.close.window.cfg.offsets;
    if (offsets_limited == '0) begin
      offsets_limited = 7'd1;
    end else if (offsets_limited > 7'(MAX_OFFSETS)) begin
      offsets_limited = 7'(MAX_OFFSETS);
    end
    preamble_len_limited = job_q.close.window.cfg.preamble_len;
    if (preamble_len_limited == '0) begin
      preamble_len_limited = 7'd1;
    end else if (preamble_len_limited > 7'(PREAMBLE_MAX)) begin
      preamble_len_limited = 7'(PREAMBLE_MAX);
    end
  end

  // Find the words that hold the window samples
  wmem_addr_t buffer_base;

  if (BUFFER_WORDS != 196) begin : g_stride_check
    $error("ctr_correlator: the buffer stride assumes 196 words, not %0d", BUFFER_WORDS);
  end

  assign buffer_base = wmem_addr_t'(job_q.close.window.buffer);
  assign last_sample = 10'(job_q.first_row) + 10'(offsets_limited) + 10'd254;
  assign words = WORDS_W'((last_sample >> 1) - 10'(job_q.first_row[8:1]) + 10'd1);

  // Scale the buffer by its 196 words as 128 + 64 + 4
  assign base_addr = (buffer_base << 7) + (buffer_base << 6) + (buffer_base << 2) +
                     wmem_addr_t'(job_q.first_row[8:1]);

  // Latch the settings for the passes
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      offsets_q <= '0;
      preamble_len_q <= '0;
      ref_count_q <= '0;
      bin_q <= '0;
      first_odd_q <= 1'b0;
    end else if (state_q == ST_SETUP) begin
      offsets_q <= offsets_limited;
      preamble_len_q <= preamble_len_limited;
      ref_count_q <= {preamble_len_limited, 2'b00};
      bin_q <= job_q.verify ? job_q.bin : 8'd0;
      first_odd_q <= job_q.first_row[0];
    end
  end

  // Answer aborted, empty and unsettled windows without reads
  always_comb begin
    pass = 1'b1;
    pass_status = CORR_OK;
    if (job_q.close.aborted) begin
      pass_status = CORR_ABORTED;
    end else if (job_q.close.window.kind == WIN_EMPTY) begin
      pass_status = CORR_EMPTY;
    end else if (job_q.close.unsettled) begin
      pass_status = CORR_UNSETTLED;
    end else begin
      pass = 1'b0;
    end
  end

  // Load the window
  logic               load_start;
  logic               load_done;
  logic               pair_valid;
  logic [INDEX_W-1:0] pair_index;
  iq_t                pair_even;
  iq_t                pair_odd;

  assign load_start = state_q == ST_SETUP && !pass;

  ctr_corr_load #(
      .WORDS_W(WORDS_W)
  ) u_load (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .start_i        (load_start),
      .base_addr_i    (base_addr),
      .words_i        (words),
      .bin_i          (job_q.verify ? job_q.bin : 8'd0),
      .done_o         (load_done),
      .rd_valid_o     (rd_valid_o),
      .rd_ready_i     (rd_ready_i),
      .rd_addr_o      (rd_addr_o),
      .rd_data_valid_i(rd_data_valid_i),
      .rd_data_i      (rd_data_i),
      .pair_valid_o   (pair_valid),
      .pair_index_o   (pair_index),
      .pair_even_o    (pair_even),
      .pair_odd_o     (pair_odd)
  );

  // Form the segment sums of the scan and of the refine pass
  logic                       seq_start;
  logic signed [OFFSET_W+1:0] seq_first;
  logic        [  OFFSET_W:0] seq_count;
  logic                       seg_valid;
  logic        [OFFSET_W-1:0] seg_step;
  logic        [         3:0] seg_index;
  logic                       seg_last;
  logic signed [   SEG_W-1:0] seg_i;
  logic signed [   SEG_W-1:0] seg_q;
  logic                       scan_done;
  logic        [OFFSET_W-1:0] peak;

  assign seq_start = (state_q == ST_LOAD && load_done) || (state_q == ST_SCAN && scan_done);
  assign seq_first = (state_q == ST_SCAN) ? (OFFSET_W + 2)'(peak) - (OFFSET_W + 2)'(1) : '0;
  assign seq_count = (state_q == ST_SCAN) ? (OFFSET_W + 1)'(3) : offsets_q;

  ctr_corr_segments #(
      .INDEX_W (INDEX_W),
      .OFFSET_W(OFFSET_W),
      .SEG_W   (SEG_W)
  ) u_segments (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .pair_valid_i  (pair_valid),
      .pair_index_i  (pair_index),
      .pair_even_i   (pair_even),
      .pair_odd_i    (pair_odd),
      .first_odd_i   (first_odd_q),
      .preamble_i    (job_q.close.window.cfg.preamble),
      .preamble_len_i(preamble_len_q),
      .start_i       (seq_start),
      .first_offset_i(seq_first),
      .offset_count_i(seq_count),
      .offset_max_i  (OFFSET_W'(offsets_q - 1'b1)),
      .seg_valid_o   (seg_valid),
      .seg_step_o    (seg_step),
      .seg_index_o   (seg_index),
      .seg_last_o    (seg_last),
      .seg_i_o       (seg_i),
      .seg_q_o       (seg_q)
  );

  // Find the peak, sum the noise and form the segment phase vector
  logic                       refine_done;
  logic        [ POWER_W-1:0] peak_power;
  logic signed [   SUM_W-1:0] sum_i       [3];
  logic signed [   SUM_W-1:0] sum_q       [3];
  logic signed [VECTOR_W-1:0] vector_i;
  logic signed [VECTOR_W-1:0] vector_q;
  logic        [ NOISE_W-1:0] noise;
  logic        [  OFFSET_W:0] noise_count;

  ctr_corr_peak #(
      .OFFSET_W(OFFSET_W),
      .SEG_W   (SEG_W),
      .SUM_W   (SUM_W),
      .POWER_W (POWER_W),
      .NOISE_W (NOISE_W),
      .VECTOR_W(VECTOR_W)
  ) u_peak (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .job_start_i   (load_start),
      .refine_i      (state_q == ST_REFINE),
      .offset_count_i(offsets_q),
      .seg_valid_i   (seg_valid),
      .seg_step_i    (seg_step),
      .seg_index_i   (seg_index),
      .seg_last_i    (seg_last),
      .seg_i_i       (seg_i),
      .seg_q_i       (seg_q),
      .scan_done_o   (scan_done),
      .peak_o        (peak),
      .peak_power_o  (peak_power),
      .refine_done_o (refine_done),
      .sum_i_o       (sum_i),
      .sum_q_o       (sum_q),
      .vector_i_o    (vector_i),
      .vector_q_o    (vector_q),
      .noise_o       (noise),
      .noise_count_o (noise_count)
  );

  // Measure time, frequency, angle and C/N0 at the peak
  logic               post_start;
  logic               post_done;
  logic               post_edge;
  toa_t               post_toa;
  logic signed [31:0] post_resid_freq;
  logic        [15:0] post_angle;
  logic        [15:0] post_cn0;

  assign post_start = state_q == ST_REFINE && refine_done;

  ctr_corr_post #(
      .OFFSET_W(OFFSET_W),
      .SUM_W   (SUM_W),
      .POWER_W (POWER_W),
      .NOISE_W (NOISE_W),
      .VECTOR_W(VECTOR_W)
  ) u_post (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .start_i      (post_start),
      .sum_i_i      (sum_i),
      .sum_q_i      (sum_q),
      .vector_i_i   (vector_i),
      .vector_q_i   (vector_q),
      .peak_power_i (peak_power),
      .noise_i      (noise),
      .noise_count_i(noise_count),
      .peak_i       (peak),
      .offsets_i    (offsets_q),
      .ref_count_i  (ref_count_q),
      .decim_i      (job_q.close.window.cfg.decim),
      .bin_i        (bin_q),
      .first_odd_i  (first_odd_q),
      .first_row_i  (job_q.first_row),
      .first_time_i (job_q.close.first_time),
      .done_o       (post_done),
      .edge_o       (post_edge),
      .toa_o        (post_toa),
      .resid_freq_o (post_resid_freq),
      .angle_o      (post_angle),
      .cn0_o        (post_cn0)
  );

  // Assemble the result
  corr_result_t result_q;
  logic         out_free;

  assign out_free = job_verify_port_q ? (!ver_result_valid_o || ver_result_ready_i) :
                                        (!trk_result_valid_o || trk_result_ready_i);

  always_ff @(posedge clk_i) begin
    if (state_q == ST_SETUP) begin
      result_q <= '0;
      result_q.close <= job_q.close;
      result_q.verify <= job_q.verify;
      result_q.bin <= job_q.bin;
      result_q.status <= pass_status;
    end else if (state_q == ST_POST && post_done) begin
      result_q.status <= post_edge ? CORR_EDGE : CORR_OK;
      result_q.peak_offset <= peak;
      result_q.toa <= post_toa;
      result_q.resid_freq <= post_resid_freq;
      result_q.angle <= post_angle;
      result_q.cn0 <= post_cn0;
    end
  end

  // Step through the job
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= ST_IDLE;
      alive_q <= 1'b0;
      job_q <= '0;
      job_verify_port_q <= 1'b0;
    end else begin
      alive_q <= 1'b1;
      unique case (state_q)
        ST_IDLE: begin
          if (take_tracking) begin
            job_q <= trk_job_i;
            job_verify_port_q <= 1'b0;
            state_q <= ST_SETUP;
          end else if (take_verify) begin
            job_q <= ver_job_i;
            job_verify_port_q <= 1'b1;
            state_q <= ST_SETUP;
          end
        end
        ST_SETUP: state_q <= pass ? ST_FINISH : ST_LOAD;
        ST_LOAD: begin
          if (load_done) begin
            state_q <= ST_SCAN;
          end
        end
        ST_SCAN: begin
          if (scan_done) begin
            state_q <= ST_REFINE;
          end
        end
        ST_REFINE: begin
          if (refine_done) begin
            state_q <= ST_POST;
          end
        end
        ST_POST: begin
          if (post_done) begin
            state_q <= ST_FINISH;
          end
        end
        ST_FINISH: begin
          if (out_free) begin
            state_q <= ST_IDLE;
          end
        end
        default:  state_q <= ST_IDLE;
      endcase
    end
  end

  // Hold each result until its stream takes it
  logic         trk_valid_q;
  logic         ver_valid_q;
  corr_result_t trk_result_q;
  corr_result_t ver_result_q;
  logic         finish;

  assign finish = state_q == ST_FINISH && out_free;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      trk_valid_q <= 1'b0;
      ver_valid_q <= 1'b0;
    end else begin
      if (finish && !job_verify_port_q) begin
        trk_valid_q <= 1'b1;
      end else if (trk_result_ready_i) begin
        trk_valid_q <= 1'b0;
      end
      if (finish && job_verify_port_q) begin
        ver_valid_q <= 1'b1;
      end else if (ver_result_ready_i) begin
        ver_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (finish && !job_verify_port_q) begin
      trk_result_q <= result_q;
    end
    if (finish && job_verify_port_q) begin
      ver_result_q <= result_q;
    end
  end

  assign trk_result_valid_o = trk_valid_q;
  assign trk_result_o = trk_result_q;
  assign ver_result_valid_o = ver_valid_q;
  assign ver_result_o = ver_result_q;

`ifndef SYNTHESIS
  // Count the cycles of the job in progress for the budget check
  int unsigned job_cycles_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_cycles_q <= 0;
    end else if (take_tracking || take_verify) begin
      job_cycles_q <= 1;
    end else if (state_q != ST_IDLE && state_q != ST_FINISH) begin
      job_cycles_q <= job_cycles_q + 1;
    end
  end
`endif

  // Check the streams, the job order and the job budget
  // The assertions sample rst_ni in their disable clause, which lint takes for a
  // synchronous use of the asynchronous reset. Waive that warning here only.
  // verilator lint_off SYNCASYNCNET
  `CTR_ASSERT_HANDSHAKE(trk_result, trk_result_valid_o, trk_result_ready_i, trk_result_o)
  `CTR_ASSERT_HANDSHAKE(ver_result, ver_result_valid_o, ver_result_ready_i, ver_result_o)
  `CTR_ASSERT(tracking_first_a, ver_job_ready_o |-> !trk_job_valid_i)
  `CTR_ASSERT(one_job_a, !(take_tracking && take_verify))
  `CTR_ASSERT(no_read_when_passed_a, rd_valid_o |-> state_q == ST_LOAD)
  `CTR_ASSERT(job_budget_a, state_q == ST_FINISH |-> job_cycles_q <= CORR_JOB_CYCLES)
  `CTR_ASSERT_KNOWN(trk_ready_known_a, trk_job_ready_o)
  `CTR_ASSERT_KNOWN(ver_ready_known_a, ver_job_ready_o)
  `CTR_ASSERT_KNOWN(trk_result_valid_known_a, trk_result_valid_o)
  `CTR_ASSERT_KNOWN(ver_result_valid_known_a, ver_result_valid_o)
  // verilator lint_on SYNCASYNCNET

endmodule
