// Correlator reservation proof harness

module ctr_correlator_formal
  import ctr_pkg::*;
#(
    parameter int unsigned JOB_BOUND = 8
) (
    input logic       clk_i,
    input logic       rst_ni,
    input logic       trk_job_valid_i,
    input corr_job_t  trk_job_i,
    input logic       ver_job_valid_i,
    input corr_job_t  ver_job_i,
    input logic       rd_ready_i,
    input logic       rd_data_valid_i,
    input wmem_data_t rd_data_i,
    input logic       trk_result_ready_i,
    input logic       ver_result_ready_i
);

  localparam int unsigned COUNT_W = 8;

  logic         trk_job_ready;
  logic         ver_job_ready;
  logic         rd_valid;
  wmem_addr_t   rd_addr;
  logic         trk_result_valid;
  corr_result_t trk_result;
  logic         ver_result_valid;
  corr_result_t ver_result;

  ctr_correlator u_corr (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .trk_job_valid_i   (trk_job_valid_i),
      .trk_job_ready_o   (trk_job_ready),
      .trk_job_i         (trk_job_i),
      .ver_job_valid_i   (ver_job_valid_i),
      .ver_job_ready_o   (ver_job_ready),
      .ver_job_i         (ver_job_i),
      .rd_valid_o        (rd_valid),
      .rd_ready_i        (rd_ready_i),
      .rd_addr_o         (rd_addr),
      .rd_data_valid_i   (rd_data_valid_i),
      .rd_data_i         (rd_data_i),
      .trk_result_valid_o(trk_result_valid),
      .trk_result_ready_i(trk_result_ready_i),
      .trk_result_o      (trk_result),
      .ver_result_valid_o(ver_result_valid),
      .ver_result_ready_i(ver_result_ready_i),
      .ver_result_o      (ver_result)
  );

  // Start in reset
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  StartInReset :
  assume property (@(posedge clk_i) !first_q || !rst_ni);

  // Hold a tracking job until it is taken
  logic trk_waiting_q;
  logic trk_waiting;

  assign trk_waiting = trk_job_valid_i && !trk_job_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      trk_waiting_q <= 1'b0;
    end else begin
      trk_waiting_q <= trk_waiting;
    end
  end

  TrackingHeld :
  assume property (@(posedge clk_i) disable iff (!rst_ni) !trk_waiting_q || trk_job_valid_i);

  // Bound every job, whose datapath is cut, to JOB_BOUND cycles
  logic [COUNT_W-1:0] busy_q;
  logic [COUNT_W-1:0] wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= '0;
      wait_q <= '0;
    end else begin
      busy_q <= (u_corr.state_q == 3'd0) ? '0 : busy_q + 1'b1;
      wait_q <= trk_waiting ? wait_q + 1'b1 : '0;
    end
  end

  JobBounded :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
      u_corr.state_q == 3'd0 || 32'(busy_q) < JOB_BOUND);

  // A tracking job waits at most one job
  TrackingWaitBound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(wait_q) <= JOB_BOUND);

  // Reach the cases
  CoverWaitBehindVerify :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      trk_waiting && u_corr.job_verify_port_q && u_corr.state_q != 3'd0);
  CoverLongWait :
  cover property (@(posedge clk_i) disable iff (!rst_ni) 32'(wait_q) == JOB_BOUND);
  CoverVerifyHeldOff :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      ver_job_valid_i && trk_job_valid_i && u_corr.state_q == 3'd0);

endmodule
