// Acquisition engine model

`timescale 1ns / 1ps

module ctr_sched_tb_engine
  import ctr_pkg::*;
(
    input  logic        clk_i,
    input  logic        rst_ni,
    input  logic        hold_jobs_i,
    input  logic        hold_results_i,
    input  int          peak_count_i,
    input  logic [MAX_PEAKS-1:0][5:0] peak_rows_i,
    input  logic        job_valid_i,
    output logic        job_ready_o,
    input  acq_job_t    job_i,
    output logic        result_valid_o,
    input  logic        result_ready_i,
    output acq_result_t result_o,
    output logic        busy_o,
    output client_t     busy_client_o
);

  localparam int unsigned FILL = 1000;

  acq_job_t loaded[$];
  acq_job_t running;
  logic run;
  int remaining;
  int cycles;
  acq_result_t result;
  logic result_full;
  logic result_full_q;
  int loaded_q;
  logic busy_q;
  client_t client_q;

  // Cycles of a job, a fixed function of its parameters
  function automatic int job_cycles(input acq_job_t job);
    return (int'(MAP_ROWS) + 2 * int'(job.guard_rows)) * int'(MAP_BINS) + FILL +
        8 * int'(job.hypotheses);
  endfunction

  assign job_ready_o = !hold_jobs_i && loaded_q < 1;
  assign result_valid_o = result_full_q && !hold_results_i;
  assign busy_o = busy_q;
  assign busy_client_o = client_q;

  // Load one job while another runs, and run each for its cycles
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      loaded.delete();
      run = 1'b0;
      remaining = 0;
      result_full = 1'b0;
      result = '0;
      running = '0;
      result_full_q <= 1'b0;
      loaded_q <= 0;
      busy_q <= 1'b0;
      client_q <= '0;
      result_o <= '0;
    end else begin
      if (result_valid_o && result_ready_i) begin
        result_full = 1'b0;
      end
      if (job_valid_i && job_ready_o) begin
        loaded.push_back(job_i);
      end
      if (run) begin
        if (remaining > 1) begin
          remaining--;
        end else if (!result_full) begin
          result = '0;
          result.job = running;
          result.count = 4'(peak_count_i);
          for (int k = 0; k < MAX_PEAKS; k++) begin
            if (k < peak_count_i) begin
              result.peaks[k].row = peak_rows_i[k];
              result.peaks[k].bin = 8'(20 + 3 * k);
              result.peaks[k].hypothesis = 5'd8;
              result.peaks[k].value = 32'(1000 - k);
              result.peaks[k].noise = 32'd10;
            end
          end
          result.cycles = 20'(cycles);
          result_full = 1'b1;
          run = 1'b0;
        end
      end
      if (!run && loaded.size() != 0) begin
        running = loaded.pop_front();
        cycles = job_cycles(running);
        remaining = cycles;
        run = 1'b1;
      end
      result_full_q <= result_full;
      loaded_q <= loaded.size();
      busy_q <= run && !(remaining == 1 && result_full);
      client_q <= running.client;
      result_o <= result;
    end
  end

endmodule
