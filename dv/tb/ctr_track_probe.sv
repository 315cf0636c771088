// Tracking bank probe

module ctr_track_probe
  import ctr_pkg::*;
  import ctr_tb_pkg::*;
(
    input logic                            clk_i,
    input logic                            rst_ni,
    input sample_time_t                    now_i,
    input logic                            update_valid_i,
    input nco_update_t                     update_i,
    input logic                            handoff_valid_i,
    input logic                            handoff_ready_i,
    input logic [$clog2(NUM_CHANNELS)-1:0] handoff_channel_i,
    input logic                            handoff_ack_valid_i,
    input logic                            handoff_ack_accepted_i
);

  longint unsigned cycles;
  bit              handoff_waiting;

  initial begin
    track_probe_bound = 1'b1;
    cycles = 0;
    handoff_waiting = 1'b0;
  end

  // Log the first cycle of each hand-off at the bank's input
  always @(posedge clk_i) begin
    if (rst_ni && handoff_valid_i && !handoff_waiting) begin
      handoff_offers.push_back(cycles);
      handoff_channels.push_back(int'(handoff_channel_i));
    end
    handoff_waiting <= rst_ni && handoff_valid_i && !handoff_ready_i;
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
    if (rst_ni && handoff_ack_valid_i) begin
      handoff_acks.push_back(cycles);
      handoff_accepted.push_back(handoff_ack_accepted_i);
    end
  end

endmodule
