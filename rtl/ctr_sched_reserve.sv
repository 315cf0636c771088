// Correlator reservation checks

`include "ctr_assert.svh"

module ctr_sched_reserve
  import ctr_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic trk_job_valid_i,
    input logic trk_job_ready_i,
    input logic ver_job_valid_i,
    input logic ver_job_ready_i,
    input logic ver_result_valid_i,
    input logic ver_result_ready_i,
    output logic trk_wait_o,
    output logic [15:0] longest_wait_o
);

  localparam int unsigned WAIT_W = 16;

  // A tracking window also waits while the verification result is handed
  // over, so allow a few cycles beyond the correlator's job time.
  localparam int unsigned HANDOVER_CYCLES = 4;

  logic trk_valid_q;
  logic waiting_q;
  logic ver_valid_q;
  logic verify_busy_q;
  logic [1:0] verifies_q;
  logic [WAIT_W-1:0] verify_wait_q;
  logic [WAIT_W-1:0] wait_q;
  logic [WAIT_W-1:0] longest_q;
  logic trk_waiting;
  logic ver_start;
  logic ver_end;

  assign trk_waiting = trk_job_valid_i && !trk_job_ready_i;
  assign ver_start = ver_job_valid_i && ver_job_ready_i;
  assign ver_end = ver_result_valid_i && ver_result_ready_i;
  assign trk_wait_o = trk_job_valid_i;

  // Count the verification jobs and cycles a tracking window waits behind
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      trk_valid_q <= 1'b0;
      waiting_q <= 1'b0;
      ver_valid_q <= 1'b0;
      verify_busy_q <= 1'b0;
      verifies_q <= '0;
      verify_wait_q <= '0;
      wait_q <= '0;
      longest_q <= '0;
    end else begin
      trk_valid_q <= trk_job_valid_i;
      waiting_q   <= trk_waiting;
      ver_valid_q <= ver_job_valid_i;

      if (ver_start) begin
        verify_busy_q <= 1'b1;
      end else if (ver_end) begin
        verify_busy_q <= 1'b0;
      end

      if (!trk_waiting) begin
        verifies_q <= '0;
        verify_wait_q <= '0;
        wait_q <= '0;
      end else begin
        if (!waiting_q) begin
          verifies_q <= 2'(verify_busy_q);
        end else if (ver_start && verifies_q != 2'd3) begin
          verifies_q <= verifies_q + 1'b1;
        end
        if (verify_busy_q && verify_wait_q != '1) begin
          verify_wait_q <= verify_wait_q + 1'b1;
        end
        if (wait_q != '1) begin
          wait_q <= wait_q + 1'b1;
        end
      end

      if (wait_q > longest_q) begin
        longest_q <= wait_q;
      end
    end
  end

  assign longest_wait_o = longest_q;

  // Check the reservation, one expression each
  // verilator lint_off SYNCASYNCNET
  `CTR_ASSERT(NoVerifyWhileTrackingWaits, !(ver_start && trk_job_valid_i))
  `CTR_ASSERT(VerifyOfferedAfterClear, !(ver_job_valid_i && !ver_valid_q && trk_valid_q))
  `CTR_ASSERT(TrackingBehindOneVerify, verifies_q <= 2'd1)
  `CTR_ASSERT(TrackingVerifyWaitBound, 32'(verify_wait_q) <= CORR_JOB_CYCLES + HANDOVER_CYCLES)
  `CTR_ASSERT(VerifyResultAfterStart, !ver_end || verify_busy_q)
  `CTR_COVER(TrackingWaitsBehindVerify, trk_waiting && verify_busy_q)
  // verilator lint_on SYNCASYNCNET

endmodule
