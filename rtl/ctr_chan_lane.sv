// Channelizer lane of sixteen slots

`include "ctr_assert.svh"

module ctr_chan_lane
  import ctr_pkg::*;
#(
    parameter int unsigned LANE = 0,
    parameter bit CARRIER_PHASE_EN = 1'b1
) (
    input logic clk_i,
    input logic rst_ni,

    // Slot issue
    input logic               issue_valid_i,
    input logic         [3:0] issue_slot_i,
    input sample_time_t       issue_time_i,
    input iq_in_t             issue_sample_i,

    // Updates for this lane
    input logic              update_a_valid_i,
    input logic        [3:0] update_a_slot_i,
    input nco_update_t       update_a_i,
    input logic              update_b_valid_i,
    input logic        [3:0] update_b_slot_i,
    input nco_update_t       update_b_i,

    // Decimated samples
    output logic                             dec_valid_o,
    output dec_sample_t                      dec_o,
    output logic        [SLOTS_PER_LANE-1:0] settled_o
);

  localparam int unsigned MIX_W = 15;

  // NCO
  logic       [ 9:0] phase_index;
  logic              step_valid;
  logic       [ 3:0] step_slot;
  logic              step_flush;
  logic              step_decimate;
  decim_t            step_decim;
  nco_latch_t        step_latch;
  logic       [13:0] step_delay;
  logic              step_settled;
  logic       [ 4:0] step_fill;

  ctr_chan_nco #(
      .CARRIER_PHASE_EN(CARRIER_PHASE_EN)
  ) u_nco (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .issue_valid_i   (issue_valid_i),
      .issue_slot_i    (issue_slot_i),
      .issue_time_i    (issue_time_i),
      .update_a_valid_i(update_a_valid_i),
      .update_a_slot_i (update_a_slot_i),
      .update_a_i      (update_a_i),
      .update_b_valid_i(update_b_valid_i),
      .update_b_slot_i (update_b_slot_i),
      .update_b_i      (update_b_i),
      .phase_index_o   (phase_index),
      .step_valid_o    (step_valid),
      .step_slot_o     (step_slot),
      .step_flush_o    (step_flush),
      .step_decimate_o (step_decimate),
      .step_decim_o    (step_decim),
      .step_latch_o    (step_latch),
      .step_delay_o    (step_delay),
      .step_settled_o  (step_settled),
      .step_fill_o     (step_fill)
  );

  // Mixer, fed the sample one cycle after issue to meet the phase index
  iq_in_t                  mixer_sample_q;
  logic signed [MIX_W-1:0] mix_i;
  logic signed [MIX_W-1:0] mix_q;

  always_ff @(posedge clk_i) begin
    mixer_sample_q <= issue_sample_i;
  end

  ctr_chan_mixer #(
      .MIX_W(MIX_W)
  ) u_mixer (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .phase_index_i(phase_index),
      .sample_i     (mixer_sample_q),
      .mix_i_o      (mix_i),
      .mix_q_o      (mix_q)
  );

  // CIC, fed the step a cycle ahead of the mixer output to read its state early
  logic       history_valid;
  logic [3:0] history_slot;
  iq_t        history_sample;

  ctr_chan_cic #(
      .MIX_W(MIX_W)
  ) u_cic (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .valid_i     (step_valid),
      .slot_i      (step_slot),
      .flush_i     (step_flush),
      .decimate_i  (step_decimate),
      .decim_i     (step_decim),
      .mix_i_i     (mix_i),
      .mix_q_i     (mix_q),
      .out_valid_o (history_valid),
      .out_slot_o  (history_slot),
      .out_sample_o(history_sample)
  );

  // FIR and delivery
  ctr_chan_fir #(
      .LANE(LANE)
  ) u_fir (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .issue_valid_i   (issue_valid_i),
      .issue_slot_i    (issue_slot_i),
      .start_valid_i   (step_valid && step_decimate),
      .start_slot_i    (step_slot),
      .start_latch_i   (step_latch),
      .start_delay_i   (step_delay),
      .start_settled_i (step_settled),
      .start_fill_i    (step_fill),
      .flush_valid_i   (step_valid && step_flush),
      .flush_slot_i    (step_slot),
      .history_valid_i (history_valid),
      .history_slot_i  (history_slot),
      .history_sample_i(history_sample),
      .dec_valid_o     (dec_valid_o),
      .dec_o           (dec_o),
      .settled_o       (settled_o)
  );

  // Checks
  // The assertions sample rst_ni in their disable clause, which lint takes for a
  // synchronous use of the asynchronous reset. Waive that warning here only.
  // verilator lint_off SYNCASYNCNET
  `CTR_ASSERT(lane_history_follows_step, history_valid |-> !$isunknown(history_sample))
  `CTR_ASSERT(lane_issue_order, issue_valid_i && issue_slot_i != 4'd0 |-> $past(issue_valid_i)
                                && issue_slot_i == $past(issue_slot_i) + 4'd1)
  // verilator lint_on SYNCASYNCNET

endmodule
