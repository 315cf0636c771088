// Scheduler snapshot update probe

module ctr_sched_probe
  import ctr_tb_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic update_valid_i
);

  initial sched_probe_bound = 1'b1;

  // Log the sample count of every capture that the scheduler sends
  always @(posedge clk_i) begin
    if (rst_ni && update_valid_i) snapshot_updates.push_back(sample_now);
  end

endmodule
