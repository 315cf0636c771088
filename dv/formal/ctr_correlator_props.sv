// Correlator reservation of tracking jobs

module ctr_correlator_props (
    input logic       clk_i,
    input logic       rst_ni,
    input logic       trk_job_valid_i,
    input logic       trk_job_ready_o,
    input logic       ver_job_valid_i,
    input logic       ver_job_ready_o,
    input logic       take_tracking,
    input logic       take_verify,
    input logic       finish,
    input logic       job_verify_port_q,
    input logic [2:0] state_q
);

  localparam logic [2:0] IDLE = 3'd0;

  logic       trk_waiting;
  logic [1:0] finished_q;

  assign trk_waiting = trk_job_valid_i && !trk_job_ready_o;

  // Count the jobs that end while a tracking job waits
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      finished_q <= '0;
    end else if (!trk_waiting) begin
      finished_q <= '0;
    end else if (finish && finished_q != 2'd3) begin
      finished_q <= finished_q + 2'd1;
    end
  end

  // Proved forms, one expression each
  TrackingFirst :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(take_verify && trk_job_valid_i));
  OneJobStart :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(take_verify && take_tracking));
  IdleTakesTracking :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(trk_waiting && state_q == IDLE && ver_job_ready_o));
  TrackingBehindOneJob :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(trk_waiting && finish && finished_q != 2'd0));
  NoStartWhileWaiting :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(trk_waiting && (take_verify || take_tracking)));

`ifndef FORMAL
  // Simulation forms
  TrackingFirstSva :
  assert property (@(posedge clk_i) disable iff (!rst_ni) trk_job_valid_i |-> !take_verify);
  TrackingNextSva :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      trk_waiting && finish |=> !trk_job_valid_i || take_tracking);

  // Cover points
  TrackingWaitsBehindVerifyJob :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      trk_waiting && state_q != IDLE && job_verify_port_q);
  VerifyOfferedWhileTracking :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      ver_job_valid_i && trk_job_valid_i && state_q == IDLE);
`endif

endmodule
