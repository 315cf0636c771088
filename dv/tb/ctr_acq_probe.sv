// Acquisition engine probe

module ctr_acq_probe
  import ctr_pkg::*;
  import ctr_tb_pkg::*;
(
    input logic        clk_i,
    input logic        rst_ni,
    input logic        job_valid_i,
    input logic        job_ready_i,
    input acq_job_t    job_i,
    input logic        result_valid_i,
    input logic        result_ready_i,
    input acq_result_t result_i
);

  initial probe_bound = 1'b1;

  // Log every accepted job and every taken result
  always @(posedge clk_i) begin
    if (rst_ni && job_valid_i && job_ready_i) begin
      engine_jobs.push_back('{job: job_i, sample: sample_now});
    end
    if (rst_ni && result_valid_i && result_ready_i) begin
      engine_results.push_back('{result: result_i, sample: sample_now});
    end
  end

endmodule
