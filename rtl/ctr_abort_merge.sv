// Window abort merge

`include "ctr_assert.svh"

module ctr_abort_merge
  import ctr_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Tracking bank abort
    input logic  trk_abort_valid_i,
    input slot_t trk_abort_slot_i,

    // Scheduler abort of an acquisition slot
    input logic  acq_abort_valid_i,
    input slot_t acq_abort_slot_i,

    // Scheduler open of an acquisition window
    input logic  acq_open_valid_i,
    input logic  acq_open_ready_i,
    input slot_t acq_open_slot_i,

    // Abort to the window capture
    output logic  abort_valid_o,
    output slot_t abort_slot_o
);

  // A scheduler abort that meets a tracking abort is held, one flag per
  // acquisition slot, and sent in the next cycle without a tracking abort,
  // lowest slot first. A held abort is dropped when the slot opens its next
  // window, because its old window has closed by then and a late abort would
  // hit the new one.
  localparam int unsigned ABORT_HOLD_MAX = NUM_CHANNELS + 2 * NUM_ACQ_SLOTS;

  typedef logic [$clog2(NUM_ACQ_SLOTS)-1:0] index_t;
  typedef logic [NUM_ACQ_SLOTS-1:0] acq_mask_t;

  acq_mask_t held_q;
  acq_mask_t requested;
  acq_mask_t requested_open;
  acq_mask_t wanted;
  acq_mask_t sent;
  index_t    abort_index;
  index_t    open_index;
  logic      open_fire;
  index_t    pick_kept;
  index_t    pick_open;
  index_t    pick_ready;
  logic      found_kept;
  logic      found_open;
  logic      found_ready;
  index_t    pick;
  logic      pick_valid;
  slot_t     slot_kept;
  slot_t     slot_ready;

  // Lowest set flag of a mask
  function automatic index_t lowest(input acq_mask_t mask);
    index_t index;
    index = '0;
    for (int s = NUM_ACQ_SLOTS - 1; s >= 0; s--) begin
      if (mask[s]) begin
        index = index_t'(s);
      end
    end
    return index;
  endfunction

  // Collect the wanted aborts
  assign abort_index = index_t'(acq_abort_slot_i - slot_t'(FIRST_ACQ_SLOT));
  assign open_index  = index_t'(acq_open_slot_i - slot_t'(FIRST_ACQ_SLOT));
  assign open_fire   = acq_open_valid_i && acq_open_ready_i;

  always_comb begin
    requested = held_q;
    if (acq_abort_valid_i) begin
      requested[abort_index] = 1'b1;
    end
    requested_open = requested;
    requested_open[open_index] = 1'b0;
    wanted = open_fire ? requested_open : requested;
  end

  // Pick the lowest wanted slot
  // The window capture's ready arrives last and leaves 151 ps to
  // abort_slot_o. Everything is therefore formed for both values of
  // acq_open_ready_i, which selects at the end.
  assign pick_kept   = lowest(requested);
  assign pick_open   = lowest(requested_open);
  assign found_kept  = requested != '0;
  assign found_open  = requested_open != '0;
  assign pick_ready  = acq_open_valid_i ? pick_open : pick_kept;
  assign found_ready = acq_open_valid_i ? found_open : found_kept;
  assign pick        = acq_open_ready_i ? pick_ready : pick_kept;
  assign pick_valid  = acq_open_ready_i ? found_ready : found_kept;

  // Hold what a tracking abort kept back
  always_comb begin
    sent = '0;
    if (!trk_abort_valid_i && pick_valid) begin
      sent[pick] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= '0;
    end else begin
      held_q <= wanted & ~sent;
    end
  end

  // Send the tracking abort first
  assign slot_kept = trk_abort_valid_i ? trk_abort_slot_i :
      slot_t'(FIRST_ACQ_SLOT) + slot_t'(pick_kept);
  assign slot_ready = trk_abort_valid_i ? trk_abort_slot_i :
      slot_t'(FIRST_ACQ_SLOT) + slot_t'(pick_ready);

  assign abort_valid_o = trk_abort_valid_i || pick_valid;
  assign abort_slot_o = acq_open_ready_i ? slot_ready : slot_kept;

  // Waive the reset warning of the assertions, whose disable clause samples the
  // asynchronous reset
  // verilator lint_off SYNCASYNCNET
  `CTR_ASSERT(TrackingAbortPasses,
              trk_abort_valid_i |-> abort_valid_o && abort_slot_o == trk_abort_slot_i)
  `CTR_ASSERT(SchedulerAbortsAcquisitionSlots,
              acq_abort_valid_i |-> acq_abort_slot_i >= slot_t'(FIRST_ACQ_SLOT))
  `CTR_ASSERT(SchedulerOpensAcquisitionSlots,
              acq_open_valid_i |-> acq_open_slot_i >= slot_t'(FIRST_ACQ_SLOT))
  for (genvar s = 0; s < NUM_ACQ_SLOTS; s++) begin : g_held_check
    `CTR_ASSERT(HeldAbortServed, held_q[s] |-> ##[0:ABORT_HOLD_MAX] !held_q[s])
  end
  // verilator lint_on SYNCASYNCNET

endmodule
