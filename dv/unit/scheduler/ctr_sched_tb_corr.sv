// Burst correlator model

`timescale 1ns / 1ps

module ctr_sched_tb_corr
  import ctr_pkg::*;
(
    input  logic                clk_i,
    input  logic                rst_ni,
    input  int                  job_cycles_i,
    input  logic         [15:0] verify_cn0_i,
    input  logic                hold_verify_i,
    input  logic                trk_job_valid_i,
    output logic                trk_job_ready_o,
    input  corr_job_t           trk_job_i,
    input  logic [MAX_PEAKS-1:0][5:0] peak_rows_i,
    input  logic                ver_job_valid_i,
    output logic                ver_job_ready_o,
    input  corr_job_t           ver_job_i,
    output logic                ver_result_valid_o,
    input  logic                ver_result_ready_i,
    output corr_result_t        ver_result_o,
    output int                  verify_jobs_o,
    output int                  tracking_jobs_o,
    output int                  window_errors_o
);

  // Guard rows of a ratio, the smallest G with 2 G R >= 4,500 + R
  function automatic int guard_of(input int ratio);
    int rows;
    rows = 1;
    while (rows < int'(MAX_GUARD_ROWS) && 2 * rows * ratio < 4500 + ratio) rows++;
    return rows;
  endfunction

  // Verification window centred on the peak row, limited to the snapshot. The engine
  // model places peak k in bin 20 + 3 k.
  function automatic int expected_first_row(input corr_job_t job);
    int guard;
    int row;
    int first;
    guard = guard_of(int'(job.close.window.cfg.decim));
    row = int'(peak_rows_i[(int'(job.bin) - 20) / 3]);
    first = guard + row - 32;
    if (first < 0) first = 0;
    if (first > 2 * guard) first = 2 * guard;
    return first;
  endfunction

  logic busy;
  logic verifying;
  logic result_full;
  logic busy_q;
  logic result_full_q;
  int remaining;
  corr_job_t job;
  corr_result_t result;

  // Tracking windows first, a verification only when none waits
  assign trk_job_ready_o = !busy_q;
  assign ver_job_ready_o = !busy_q && !result_full_q && !trk_job_valid_i;
  assign ver_result_valid_o = result_full_q && !hold_verify_i;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy = 1'b0;
      verifying = 1'b0;
      result_full = 1'b0;
      remaining = 0;
      result = '0;
      busy_q <= 1'b0;
      result_full_q <= 1'b0;
      ver_result_o <= '0;
      verify_jobs_o   = 0;
      tracking_jobs_o = 0;
      window_errors_o = 0;
    end else begin
      if (ver_result_valid_o && ver_result_ready_i) begin
        result_full = 1'b0;
      end
      if (busy) begin
        remaining--;
        if (remaining == 0) begin
          busy = 1'b0;
          if (verifying) begin
            result = '0;
            result.close = job.close;
            result.verify = 1'b1;
            result.bin = job.bin;
            result.status = CORR_OK;
            result.toa = {job.close.first_time + 48'(100), 6'd17};
            result.resid_freq = 32'sd300;
            result.cn0 = verify_cn0_i;
            result_full = 1'b1;
          end
        end
      end else if (trk_job_valid_i && trk_job_ready_o) begin
        job = trk_job_i;
        busy = 1'b1;
        verifying = 1'b0;
        remaining = job_cycles_i;
        tracking_jobs_o++;
      end else if (ver_job_valid_i && ver_job_ready_o) begin
        job = ver_job_i;
        busy = 1'b1;
        verifying = 1'b1;
        if (int'(job.first_row) != expected_first_row(job) ||
            job.close.window.cfg.offsets != 7'(MAX_OFFSETS)) begin
          window_errors_o++;
          $error("verification of bin %0d at R = %0d: first row %0d and %0d offsets, expected %0d",
                 job.bin, job.close.window.cfg.decim, job.first_row, job.close.window.cfg.offsets,
                 expected_first_row(job));
        end
        remaining = job_cycles_i;
        verify_jobs_o++;
      end
      busy_q <= busy;
      result_full_q <= result_full;
      ver_result_o <= result;
    end
  end

endmodule
