// Probe on the acquisition engine's job and result ports

bind ctr_acq_engine ctr_acq_probe u_acq_probe (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .job_valid_i   (job_valid_i),
    .job_ready_i   (job_ready_o),
    .job_i         (job_i),
    .result_valid_i(result_valid_o),
    .result_ready_i(result_ready_i),
    .result_i      (result_o)
);
