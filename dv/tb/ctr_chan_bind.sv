// Probe on the channelizer's frames and tracking NCO updates

bind ctr_channelizer ctr_chan_probe u_chan_probe (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .frame_valid_i     (frame_valid_i),
    .frame_time_i      (frame_time_i),
    .trk_update_valid_i(trk_update_valid_i),
    .trk_update_i      (trk_update_i)
);
