// Correlator unit testbench

`timescale 1ns / 1ps

`include "ctr_assert.svh"

module ctr_correlator_tb;
  import ctr_pkg::*;

  // Project build options, which the correlator does not use
  parameter bit COMBINE_EN = 1'b1;
  parameter bit CARRIER_PHASE_EN = 1'b1;

  `include "corr_vectors.svh"

  localparam int unsigned JOB_W = $bits(corr_job_t);
  localparam int unsigned ENTRY_W = 32 + 8 + JOB_W;
  localparam int unsigned RESULT_W = $bits(corr_result_t);
  localparam int unsigned READ_LATENCY = 2;
  localparam int unsigned TIMEOUT = 400000;

  logic clk_i;
  logic rst_ni;
  logic tb_rst_n;

  initial begin
    clk_i = 1'b0;
    forever #1 clk_i = !clk_i;
  end

  // Stimulus and expected results
  logic        [ ENTRY_W-1:0] trk_entries          [  TRK_JOBS];
  logic        [ ENTRY_W-1:0] ver_entries          [  VER_JOBS];
  logic        [RESULT_W-1:0] trk_expected         [  TRK_JOBS];
  logic        [RESULT_W-1:0] ver_expected         [  VER_JOBS];
  wmem_data_t                 memory               [WMEM_WORDS];

  int unsigned                read_ready_percent;
  int unsigned                result_ready_percent;
  int unsigned                reset_at;
  bit                         check_time;

  initial begin
    $readmemh({VECTOR_DIR, "/corr_mem.hex"}, memory);
    $readmemh({VECTOR_DIR, "/corr_trk_jobs.hex"}, trk_entries);
    $readmemh({VECTOR_DIR, "/corr_ver_jobs.hex"}, ver_entries);
    $readmemh({VECTOR_DIR, "/corr_trk_exp.hex"}, trk_expected);
    $readmemh({VECTOR_DIR, "/corr_ver_exp.hex"}, ver_expected);
    if (!$value$plusargs("READ_READY=%d", read_ready_percent)) begin
      read_ready_percent = 70;
    end
    if (!$value$plusargs("RESULT_READY=%d", result_ready_percent)) begin
      result_ready_percent = 80;
    end
    if (!$value$plusargs("RESET_AT=%d", reset_at)) begin
      reset_at = 0;
    end
    check_time = $test$plusargs("CHECK_TIME");
    $display("tb: %0d tracking and %0d verification jobs, read ready %0d%%, result ready %0d%%",
             TRK_JOBS, VER_JOBS, read_ready_percent, result_ready_percent);
  end

  // Device under test
  logic         trk_job_valid;
  logic         trk_job_ready;
  corr_job_t    trk_job;
  logic         ver_job_valid;
  logic         ver_job_ready;
  corr_job_t    ver_job;
  logic         rd_valid;
  logic         rd_ready;
  wmem_addr_t   rd_addr;
  logic         rd_data_valid;
  wmem_data_t   rd_data;
  logic         trk_result_valid;
  logic         trk_result_ready;
  corr_result_t trk_result;
  logic         ver_result_valid;
  logic         ver_result_ready;
  corr_result_t ver_result;

  ctr_correlator u_dut (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .trk_job_valid_i   (trk_job_valid),
      .trk_job_ready_o   (trk_job_ready),
      .trk_job_i         (trk_job),
      .ver_job_valid_i   (ver_job_valid),
      .ver_job_ready_o   (ver_job_ready),
      .ver_job_i         (ver_job),
      .rd_valid_o        (rd_valid),
      .rd_ready_i        (rd_ready),
      .rd_addr_o         (rd_addr),
      .rd_data_valid_i   (rd_data_valid),
      .rd_data_i         (rd_data),
      .trk_result_valid_o(trk_result_valid),
      .trk_result_ready_i(trk_result_ready),
      .trk_result_o      (trk_result),
      .ver_result_valid_o(ver_result_valid),
      .ver_result_ready_i(ver_result_ready),
      .ver_result_o      (ver_result)
  );

  // Count cycles from the first reset and from the latest one
  int unsigned cycle;
  int unsigned dut_cycle;

  always_ff @(posedge clk_i or negedge tb_rst_n) begin
    if (!tb_rst_n) begin
      cycle <= 0;
    end else begin
      cycle <= cycle + 1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dut_cycle <= 0;
    end else begin
      dut_cycle <= dut_cycle + 1;
    end
  end

  // Window memory model with random read backpressure
  logic        pipe_valid[READ_LATENCY];
  wmem_data_t  pipe_data [READ_LATENCY];
  int unsigned reads;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_ready <= 1'b0;
      for (int unsigned s = 0; s < READ_LATENCY; s++) begin
        pipe_valid[s] <= 1'b0;
      end
      reads <= 0;
    end else begin
      rd_ready <= $urandom_range(99) < read_ready_percent;
      pipe_valid[0] <= rd_valid && rd_ready;
      pipe_data[0] <= memory[rd_addr];
      for (int unsigned s = 1; s < READ_LATENCY; s++) begin
        pipe_valid[s] <= pipe_valid[s-1];
        pipe_data[s]  <= pipe_data[s-1];
      end
      if (rd_valid && rd_ready) begin
        reads <= reads + 1;
      end
    end
  end

  assign rd_data_valid = pipe_valid[READ_LATENCY-1];
  assign rd_data = pipe_data[READ_LATENCY-1];

  // Job drivers, each releasing its jobs in order at their release cycles
  int unsigned trk_next;
  int unsigned ver_next;

  assign trk_job_valid = tb_rst_n && trk_next < TRK_JOBS &&
                         cycle >= 32'(trk_entries[trk_next] >> (8 + JOB_W));
  assign trk_job = trk_next < TRK_JOBS ? corr_job_t'(trk_entries[trk_next][JOB_W-1:0]) : '0;
  assign ver_job_valid = tb_rst_n && ver_next < VER_JOBS &&
                         cycle >= 32'(ver_entries[ver_next] >> (8 + JOB_W));
  assign ver_job = ver_next < VER_JOBS ? corr_job_t'(ver_entries[ver_next][JOB_W-1:0]) : '0;

  // Job time without stalls, from the words read and the offsets
  function automatic int unsigned offsets_of(corr_job_t job);
    int unsigned offsets;
    offsets = 32'(job.close.window.cfg.offsets);
    return (offsets < 1) ? 1 : (offsets > 64) ? 64 : offsets;
  endfunction

  function automatic int unsigned job_time(int unsigned words, int unsigned offsets);
    if (words == 0) begin
      return 3;
    end
    return (offsets <= 53) ? words + 16 * offsets + 224 : words + 17 * offsets + 171;
  endfunction

  // Track the job in progress: its stream, start cycle and reads
  logic        job_busy;
  logic        job_verify;
  int unsigned job_index;
  int unsigned job_start;
  int unsigned job_reads;
  int unsigned job_words;
  int unsigned job_offsets;
  int unsigned max_cycles;
  int unsigned errors;
  int unsigned priority_cases;
  logic        trk_valid_prev;
  logic        trk_taken_prev;
  logic        ver_valid_prev;
  logic        ver_taken_prev;
  logic        trk_new;
  logic        ver_new;

  assign trk_new = trk_result_valid && (!trk_valid_prev || trk_taken_prev);
  assign ver_new = ver_result_valid && (!ver_valid_prev || ver_taken_prev);

  always_ff @(posedge clk_i or negedge tb_rst_n) begin
    if (!tb_rst_n) begin
      trk_next <= 0;
      ver_next <= 0;
      job_busy <= 1'b0;
      job_verify <= 1'b0;
      job_index <= 0;
      job_start <= 0;
      job_words <= 0;
      job_offsets <= 0;
      max_cycles <= 0;
      priority_cases <= 0;
      trk_valid_prev <= 1'b0;
      trk_taken_prev <= 1'b0;
      ver_valid_prev <= 1'b0;
      ver_taken_prev <= 1'b0;
    end else if (!rst_ni) begin
      job_busy <= 1'b0;
      trk_valid_prev <= 1'b0;
      trk_taken_prev <= 1'b0;
      ver_valid_prev <= 1'b0;
      ver_taken_prev <= 1'b0;
    end else begin
      trk_valid_prev <= trk_result_valid;
      trk_taken_prev <= trk_result_valid && trk_result_ready;
      ver_valid_prev <= ver_result_valid;
      ver_taken_prev <= ver_result_valid && ver_result_ready;

      // Close the finished job before taking the next one in the same cycle
      if (trk_new || ver_new) begin
        job_busy <= 1'b0;
        if (cycle - job_start > max_cycles) begin
          max_cycles <= cycle - job_start;
        end
        $display("tb: %s job %0d done in %0d cycles with %0d reads",
                 job_verify ? "verification" : "tracking", job_index, cycle - job_start,
                 reads - job_reads);
        if (check_time && cycle - job_start != job_time(job_words, job_offsets)) begin
          errors++;
          $error("tb: %s job %0d took %0d cycles, the specification gives %0d",
                 job_verify ? "verification" : "tracking", job_index, cycle - job_start, job_time(
                 job_words, job_offsets));
        end
      end

      if (trk_job_valid && trk_job_ready) begin
        if (ver_job_valid) begin
          priority_cases <= priority_cases + 1;
        end
        job_busy <= 1'b1;
        job_verify <= 1'b0;
        job_index <= trk_next;
        job_start <= cycle;
        job_words <= 32'(trk_entries[trk_next][JOB_W+:8]);
        job_offsets <= offsets_of(trk_job);
        trk_next <= trk_next + 1;
      end else if (ver_job_valid && ver_job_ready) begin
        job_busy <= 1'b1;
        job_verify <= 1'b1;
        job_index <= ver_next;
        job_start <= cycle;
        job_words <= 32'(ver_entries[ver_next][JOB_W+:8]);
        job_offsets <= offsets_of(ver_job);
        ver_next <= ver_next + 1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if ((trk_job_valid && trk_job_ready) || (ver_job_valid && ver_job_ready)) begin
      job_reads <= reads;
    end
  end

  // Check every result against the model's, field by field
  int unsigned trk_checked;
  int unsigned ver_checked;

  task automatic compare(input string stream, input int unsigned index, input corr_result_t actual,
                         input corr_result_t expected);
    if (actual !== expected) begin
      errors++;
      $error("tb: %s result %0d differs", stream, index);
      if (actual.close !== expected.close) $display("  close differs");
      if (actual.verify !== expected.verify || actual.bin !== expected.bin) begin
        $display("  verify/bin %0d/%0d, expected %0d/%0d", actual.verify, actual.bin,
                 expected.verify, expected.bin);
      end
      $display("  status      %0d, expected %0d", actual.status, expected.status);
      $display("  peak_offset %0d, expected %0d", actual.peak_offset, expected.peak_offset);
      $display("  toa         %0h, expected %0h", actual.toa, expected.toa);
      $display("  resid_freq  %0d, expected %0d", actual.resid_freq, expected.resid_freq);
      $display("  angle       %0d, expected %0d", actual.angle, expected.angle);
      $display("  cn0         %0d, expected %0d", actual.cn0, expected.cn0);
    end
  endtask

  int unsigned lost;

  always @(posedge clk_i or negedge tb_rst_n) begin
    if (!tb_rst_n) begin
      trk_result_ready <= 1'b0;
      ver_result_ready <= 1'b0;
      trk_checked <= 0;
      ver_checked <= 0;
      lost <= 0;
    end else if (!rst_ni) begin
      // Skip the results of jobs taken before the reset and never delivered
      if (trk_next != trk_checked || ver_next != ver_checked) begin
        $display("tb: reset drops %0d tracking and %0d verification results",
                 trk_next - trk_checked, ver_next - ver_checked);
      end
      lost <= lost + (trk_next - trk_checked) + (ver_next - ver_checked);
      trk_checked <= trk_next;
      ver_checked <= ver_next;
      if (trk_job_ready || ver_job_ready || trk_result_valid || ver_result_valid || rd_valid) begin
        errors++;
        $error("tb: a port is active in reset");
      end
    end else begin
      trk_result_ready <= $urandom_range(99) < result_ready_percent;
      ver_result_ready <= $urandom_range(99) < result_ready_percent;
      if (trk_result_valid && trk_result_ready) begin
        if (trk_checked >= TRK_JOBS) begin
          errors++;
          $error("tb: tracking result %0d was not expected", trk_checked);
        end else begin
          compare("tracking", trk_checked, trk_result, corr_result_t'(trk_expected[trk_checked]));
        end
        trk_checked <= trk_checked + 1;
      end
      if (ver_result_valid && ver_result_ready) begin
        if (ver_checked >= VER_JOBS) begin
          errors++;
          $error("tb: verification result %0d was not expected", ver_checked);
        end else begin
          compare("verification", ver_checked, ver_result,
                  corr_result_t'(ver_expected[ver_checked]));
        end
        ver_checked <= ver_checked + 1;
      end
    end
  end

  // Protocol, order and budget checks
  // The assertions sample rst_ni in their disable clause, which lint takes for a
  // synchronous use of the asynchronous reset. Waive that warning here only.
  // verilator lint_off SYNCASYNCNET
  `CTR_ASSERT(tracking_first_a, ver_job_valid && ver_job_ready |-> !trk_job_valid)
  `CTR_ASSERT(job_budget_a, job_busy |-> cycle - job_start <= CORR_JOB_CYCLES)
  `CTR_ASSERT(reads_while_busy_a, rd_valid |-> job_busy)
  `CTR_ASSERT(read_in_memory_a, rd_valid |-> 32'(rd_addr) < WMEM_WORDS)
  `CTR_ASSERT(one_result_a, !(trk_new && ver_new))
  `CTR_ASSERT(result_stream_a, trk_new || ver_new |-> job_busy && (ver_new == job_verify))
  `CTR_ASSERT(read_count_a, trk_new || ver_new |-> reads - job_reads == job_words)
  `CTR_ASSERT(ready_low_after_reset_a, dut_cycle == 0 |-> !trk_job_ready && !ver_job_ready)
  `CTR_ASSERT_HANDSHAKE(trk_job, trk_job_valid, trk_job_ready, trk_job)
  `CTR_ASSERT_HANDSHAKE(ver_job, ver_job_valid, ver_job_ready, ver_job)
  // verilator lint_on SYNCASYNCNET

  // Run until every result is in, then report
  initial begin
    errors   = 0;
    rst_ni   = 1'b0;
    tb_rst_n = 1'b0;
    repeat (5) @(posedge clk_i);
    @(negedge clk_i);
    rst_ni   = 1'b1;
    tb_rst_n = 1'b1;
    $display("tb: reset released");
    fork
      begin
        wait (trk_checked == TRK_JOBS && ver_checked == VER_JOBS);
        repeat (20) @(posedge clk_i);
      end
      begin
        // Reset the correlator alone in mid-traffic
        if (reset_at != 0) begin
          wait (cycle == reset_at);
          @(negedge clk_i);
          rst_ni = 1'b0;
          $display("tb: correlator reset at cycle %0d", cycle);
          repeat (4) @(posedge clk_i);
          @(negedge clk_i);
          rst_ni = 1'b1;
        end
        wait (1'b0);
      end
      begin
        repeat (TIMEOUT) @(posedge clk_i);
        errors++;
        $error("tb: timed out with %0d of %0d tracking and %0d of %0d verification results",
               trk_checked, TRK_JOBS, ver_checked, VER_JOBS);
      end
    join_any
    disable fork;
    if (priority_cases == 0) begin
      errors++;
      $error("tb: no tracking job was taken while a verification job waited");
    end
    $display(
        "tb: longest job %0d cycles, %0d tracking jobs taken ahead of a waiting verification job",
        max_cycles, priority_cases);
    if (reset_at != 0 && lost == 0) begin
      $display("tb: note: the reset at cycle %0d found no job in flight", reset_at);
    end
    if (errors == 0) begin
      $display("tb: %0d passed, 0 failed", TRK_JOBS + VER_JOBS - lost);
    end else begin
      $display("tb: %0d passed, %0d failed", TRK_JOBS + VER_JOBS - lost - errors, errors);
    end
    $finish;
  end

endmodule
