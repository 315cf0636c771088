// Tracking bank probe

module ctr_track_probe
  import ctr_pkg::*;
  import ctr_tb_pkg::*;
(
    input logic         clk_i,
    input logic         rst_ni,
    input sample_time_t now_i,
    input logic         update_valid_i,
    input nco_update_t  update_i,
    input logic         handoff_valid_i,
    input logic         handoff_ready_i,
    input logic         handoff_ack_valid_i
);

  longint unsigned cycles;

  initial begin
    track_probe_bound = 1'b1;
    cycles = 0;
  end

  // Log every NCO update with the present time, and the hand-off handshakes
  always @(posedge clk_i) begin
    cycles <= cycles + 1;
    if (rst_ni && update_valid_i) begin
      nco_updates.push_back('{update: update_i, now: now_i, cycle: cycles});
    end
    if (rst_ni && handoff_valid_i && handoff_ready_i) begin
      handoffs_taken.push_back(cycles);
      handoff_times.push_back(now_i);
    end
    if (rst_ni && handoff_ack_valid_i) handoff_acks.push_back(cycles);
  end

endmodule
