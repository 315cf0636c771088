// Probe on the scheduler's snapshot NCO updates

bind ctr_scheduler ctr_sched_probe u_sched_probe (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .update_valid_i(update_valid_o)
);
