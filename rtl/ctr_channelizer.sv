// Slot channelizer

`include "ctr_assert.svh"

module ctr_channelizer
  import ctr_pkg::*;
#(
    parameter bit CARRIER_PHASE_EN = 1'b1
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic         [          3:0] frame_phase_i,
    input  logic                         frame_valid_i,
    input  iq_in_t                       frame_sample_i,
    input  sample_time_t                 frame_time_i,
    input  logic                         trk_update_valid_i,
    input  nco_update_t                  trk_update_i,
    input  logic                         acq_update_valid_i,
    input  nco_update_t                  acq_update_i,
    output logic         [NUM_LANES-1:0] dec_valid_o,
    output dec_sample_t  [NUM_LANES-1:0] dec_o,
    output logic         [NUM_SLOTS-1:0] slot_settled_o
);

  // Latch the frame and issue its slots, one a cycle
  logic               issue_valid_q;
  logic         [3:0] issue_slot_q;
  sample_time_t       issue_time_q;
  iq_in_t             issue_sample_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_valid_q <= 1'b0;
      issue_slot_q  <= '0;
    end else if (frame_valid_i) begin
      issue_valid_q <= 1'b1;
      issue_slot_q  <= '0;
    end else if (issue_valid_q) begin
      issue_valid_q <= (issue_slot_q != 4'(SLOTS_PER_LANE - 1));
      issue_slot_q  <= issue_slot_q + 4'd1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (frame_valid_i) begin
      issue_time_q   <= frame_time_i;
      issue_sample_q <= frame_sample_i;
    end
  end

  // Register updates and clamp the decimation
  function automatic nco_update_t clamp_decim(nco_update_t update);
    nco_update_t clamped;
    clamped = update;
    if (update.decim < decim_t'(DECIM_MIN)) begin
      clamped.decim = decim_t'(DECIM_MIN);
    end else if (update.decim > decim_t'(DECIM_MAX)) begin
      clamped.decim = decim_t'(DECIM_MAX);
    end
    return clamped;
  endfunction

  logic        trk_valid_q;
  nco_update_t trk_q;
  logic        acq_valid_q;
  nco_update_t acq_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      trk_valid_q <= 1'b0;
      acq_valid_q <= 1'b0;
    end else begin
      trk_valid_q <= trk_update_valid_i;
      acq_valid_q <= acq_update_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (trk_update_valid_i) begin
      trk_q <= clamp_decim(trk_update_i);
    end
    if (acq_update_valid_i) begin
      acq_q <= clamp_decim(acq_update_i);
    end
  end

  // Lanes
  logic [NUM_LANES-1:0][SLOTS_PER_LANE-1:0] lane_settled;

  for (genvar l = 0; l < NUM_LANES; l++) begin : g_lane
    ctr_chan_lane #(
        .LANE            (l),
        .CARRIER_PHASE_EN(CARRIER_PHASE_EN)
    ) u_lane (
        .clk_i           (clk_i),
        .rst_ni          (rst_ni),
        .issue_valid_i   (issue_valid_q),
        .issue_slot_i    (issue_slot_q),
        .issue_time_i    (issue_time_q),
        .issue_sample_i  (issue_sample_q),
        .update_a_valid_i(trk_valid_q && (trk_q.slot[4] == 1'(l))),
        .update_a_slot_i (trk_q.slot[3:0]),
        .update_a_i      (trk_q),
        .update_b_valid_i(acq_valid_q && (acq_q.slot[4] == 1'(l))),
        .update_b_slot_i (acq_q.slot[3:0]),
        .update_b_i      (acq_q),
        .dec_valid_o     (dec_valid_o[l]),
        .dec_o           (dec_o[l]),
        .settled_o       (lane_settled[l])
    );
  end

  assign slot_settled_o = lane_settled;

  // Checks
  // The assertions sample rst_ni in their disable clause, which lint takes for a
  // synchronous use of the asynchronous reset. Waive that warning here only.
  // verilator lint_off SYNCASYNCNET
  `CTR_ASSERT(chan_frame_phase, frame_valid_i |-> frame_phase_i == 4'd0)
  `CTR_ASSERT(chan_frame_spacing, frame_valid_i |-> !issue_valid_q || issue_slot_q == 4'd15)
  `CTR_ASSERT(chan_trk_slots, trk_update_valid_i |-> trk_update_i.slot < slot_t'(NUM_CHANNELS))
  `CTR_ASSERT(chan_acq_slots, acq_update_valid_i |-> acq_update_i.slot >= slot_t'(FIRST_ACQ_SLOT))
  `CTR_ASSERT_KNOWN(chan_dec_valid_known, dec_valid_o)
  // verilator lint_on SYNCASYNCNET

endmodule
