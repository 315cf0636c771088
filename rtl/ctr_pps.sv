// PPS latch

`include "ctr_assert.svh"

module ctr_pps
  import ctr_pkg::*;
(
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic               pps_i,
    input  sample_time_t       sample_count_i,
    output sample_time_t       count_o,
    output logic         [3:0] phase_o,
    output logic               latched_o
);

  localparam int unsigned SYNC_STAGES = 2;

  typedef struct packed {
    sample_time_t count;
    logic [3:0]   phase;
  } stamp_t;

  logic pps_sync;
  logic pps_last_q;
  logic armed_q;
  logic [1:0] wake_q;
  logic rise;
  logic count_bit_q;
  logic [3:0] cycles_q;
  logic [3:0] cycles_now;
  stamp_t [SYNC_STAGES-1:0] delay_q;
  stamp_t latch_q;
  logic latched_q;

  ctr_sync #(
      .WIDTH(1)
  ) u_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (pps_i),
      .q_o   (pps_sync)
  );

  // Arm only after the synchronizer has seen the input low out of reset
  // A PPS that is already high when reset ends would otherwise look like an
  // edge two cycles later.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wake_q <= '0;
      armed_q <= 1'b0;
      pps_last_q <= 1'b0;
    end else begin
      if (wake_q != 2'(SYNC_STAGES)) begin
        wake_q <= wake_q + 1'b1;
      end
      if (wake_q == 2'(SYNC_STAGES) && !pps_sync) begin
        armed_q <= 1'b1;
      end
      pps_last_q <= pps_sync;
    end
  end

  assign rise = armed_q && pps_sync && !pps_last_q;

  // Count cycles since the sample counter last advanced
  // The counter advances on accepted transfers, which need not line up with
  // the frame, so the fraction is counted from the counter itself.
  assign cycles_now = (sample_count_i[0] != count_bit_q) ? 4'd0 :
      (cycles_q == 4'd15) ? 4'd15 : cycles_q + 4'd1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_bit_q <= 1'b0;
      cycles_q <= '0;
    end else begin
      count_bit_q <= sample_count_i[0];
      cycles_q <= cycles_now;
    end
  end

  // Delay the time base by the synchronizer stages
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      delay_q <= '0;
    end else begin
      delay_q[0] <= '{count: sample_count_i, phase: cycles_now};
      for (int unsigned s = 1; s < SYNC_STAGES; s++) begin
        delay_q[s] <= delay_q[s-1];
      end
    end
  end

  // Latch at the synchronized edge
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      latch_q   <= '0;
      latched_q <= 1'b0;
    end else begin
      latched_q <= rise;
      if (rise) begin
        latch_q <= delay_q[SYNC_STAGES-1];
      end
    end
  end

  assign count_o   = latch_q.count;
  assign phase_o   = latch_q.phase;
  assign latched_o = latched_q;

  // Check the edge detector
  // verilator lint_off SYNCASYNCNET
  `CTR_ASSERT(OneLatchPerEdge, latched_q |-> !rise)
  // verilator lint_on SYNCASYNCNET

endmodule
