// Probe on the tracking bank's NCO update and hand-off ports

bind ctr_track ctr_track_probe u_track_probe (
    .clk_i                 (clk_i),
    .rst_ni                (rst_ni),
    .now_i                 (now_i),
    .update_valid_i        (update_valid_o),
    .update_i              (update_o),
    .handoff_valid_i       (handoff_valid_i),
    .handoff_ready_i       (handoff_ready_o),
    .handoff_channel_i     (handoff_i.channel),
    .handoff_ack_valid_i   (handoff_ack_valid_o),
    .handoff_ack_accepted_i(handoff_ack_o.accepted)
);
