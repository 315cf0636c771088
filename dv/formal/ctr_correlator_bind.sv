// Correlator checker bound into the design

bind ctr_correlator ctr_correlator_props u_props (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .trk_job_valid_i  (trk_job_valid_i),
    .trk_job_ready_o  (trk_job_ready_o),
    .ver_job_valid_i  (ver_job_valid_i),
    .ver_job_ready_o  (ver_job_ready_o),
    .take_tracking    (take_tracking),
    .take_verify      (take_verify),
    .finish           (finish),
    .job_verify_port_q(job_verify_port_q),
    .state_q          (3'(state_q))
);
