// Scheduler snapshot captures

`include "ctr_assert.svh"

module ctr_sched_capture
  import ctr_pkg::*;
  import ctr_sched_pkg::*;
#(
    parameter bit COMBINE_EN = 1'b1,
    localparam int unsigned FIRST_ADDR_W = $clog2(NUM_STORES * MAX_BURSTS)
) (
    input  logic                                    clk_i,
    input  logic                                    rst_ni,
    input  sample_time_t                            now_i,
    input  chan_cfg_t      [NUM_CHANNELS-1:0]       chan_cfg_i,
    input  generation_t    [NUM_CHANNELS-1:0]       chan_generation_i,
    input  logic           [ NUM_CLIENTS-1:0][ 3:0] slot_quota_i,
    input  store_t         [NUM_CHANNELS-1:0]       chan_store_i,
    input  logic                                    acq_window_valid_i,
    input  acq_window_t                             acq_window_i,
    output logic                                    reserve_valid_o,
    output client_t                                 reserve_client_o,
    output logic           [             2:0]       reserve_count_o,
    input  logic                                    reserve_done_i,
    input  logic                                    reserve_granted_i,
    input  buffer_t        [  MAX_BURSTS-1:0]       reserve_buffers_i,
    output logic           [ NUM_CLIENTS-1:0][ 2:0] quota_hold_o,
    output logic                                    open_valid_o,
    input  logic                                    open_ready_i,
    output window_desc_t                            open_o,
    output logic                                    update_valid_o,
    output nco_update_t                             update_o,
    output logic                                    abort_valid_o,
    output slot_t                                   abort_slot_o,
    input  logic                                    snap_close_valid_i,
    output logic                                    snap_close_ready_o,
    input  close_event_t                            snap_close_i,
    output logic                                    queue_push_o,
    output channel_t                                queue_channel_o,
    output client_t                                 queue_client_o,
    output logic                                    first_write_o,
    output logic           [FIRST_ADDR_W-1:0]       first_addr_o,
    output first_sample_t                           first_data_o,
    output logic                                    last_write_o,
    output store_t                                  last_addr_o,
    output last_snapshot_t                          last_data_o,
    output chan_job_t      [NUM_CHANNELS-1:0]       jobs_o,
    input  logic           [             1:0]       set_valid_i,
    input  channel_t       [             1:0]       set_channel_i,
    input  job_state_e     [             1:0]       set_state_i,
    output logic                                    free_valid_o,
    output free_request_t                           free_o,
    input  logic                                    free_grant_i,
    output logic           [ NUM_CLIENTS-1:0][15:0] skips_o
);

  localparam int unsigned OFFER_DEPTH = NUM_CHANNELS;
  localparam int unsigned RATE_LATENCY = 4;
  localparam int unsigned LEAD_W = 16;
  localparam int unsigned PART_W = 16;
  localparam int unsigned GAP_LOW_W = 25;
  localparam int unsigned FREQ_HALF_W = 16;

  typedef enum logic [3:0] {
    STEP_IDLE,
    STEP_WINDOW,
    STEP_RESERVE,
    STEP_RESERVE_WAIT,
    STEP_PREPARE,
    STEP_LEAD,
    STEP_RESTART,
    STEP_RATE,
    STEP_FREQ,
    STEP_FREQ_HIGH,
    STEP_ISSUE,
    STEP_OPEN,
    STEP_CLOSE,
    STEP_FREE
  } step_e;

  // Control state
  step_e step_q;
  chan_job_t [NUM_CHANNELS-1:0] jobs_q;
  acq_window_t offer_q;
  close_event_t close_q;
  channel_t channel_q;
  logic retry_after_free_q;
  logic [1:0] rate_wait_q;
  channel_t sweep_q;

  // Capture arithmetic
  logic [5:0] guard_q;
  logic [13:0] settle_q;
  logic [1:0] burst_q;
  logic [LEAD_W-1:0] lead_q;
  logic signed [LEAD_W-1:0] delta_q;
  logic [TIME_W-PART_W-1:0] start_high_less_q;
  logic [PART_W-1:0] snapshot_low_q;
  logic snapshot_borrow_q;
  logic [PART_W-1:0] epoch_low_q;
  logic epoch_borrow_q;
  sample_time_t snapshot_start_q;
  sample_time_t epoch_q;
  sample_time_t last_start_q;
  logic [GAP_LOW_W-1:0] gap_low_q;
  logic gap_borrow_q;
  logic [TIME_W-GAP_LOW_W-1:0] gap_high_q;
  logic gap_far_q;
  logic freq_carry_q;
  logic signed [31:0] freq_q;
  acq_slot_t slot_q;

  // Acquisition slots, each held by one collection
  logic [NUM_ACQ_SLOTS-1:0] slot_busy_q;
  logic [NUM_ACQ_SLOTS-1:0] held_q;
  acq_window_t [NUM_ACQ_SLOTS-1:0] held_offer_q;
  client_t [NUM_ACQ_SLOTS-1:0] slot_client_q;
  sample_time_t [NUM_ACQ_SLOTS-1:0] slot_start_q;
  logic signed [NUM_ACQ_SLOTS-1:0][31:0] slot_freq_q;
  logic signed [NUM_ACQ_SLOTS-1:0][31:0] slot_rate_q;

  // Channels waiting for a collection, and their order
  logic [NUM_CHANNELS-1:0] wait_q;
  client_t [NUM_CHANNELS-1:0] wait_client_q;
  generation_t [NUM_CHANNELS-1:0] wait_generation_q;
  logic [NUM_CHANNELS-1:0][NUM_CHANNELS-1:0] older_q;
  logic [NUM_CHANNELS-1:0] waiting;
  generation_t [NUM_CHANNELS-1:0] generation_q;
  logic [NUM_CHANNELS-1:0] changed;
  logic blocked;
  logic wait_start;
  logic wait_clear;
  logic wait_update_q;
  channel_t wait_channel_q;
  client_t wait_update_client_q;
  generation_t wait_update_generation_q;

  // Skip counting
  logic [NUM_CLIENTS-1:0][15:0] skips_q;
  logic skip;
  logic overflow;
  logic skip_q;
  client_t skip_client_q;
  logic overflow_q;
  client_t overflow_client_q;

  // Channels that start waiting at a full offer queue
  channel_t overflow_channel_q;
  generation_t overflow_generation_q;
  logic overflow_insert;
  logic [NUM_CHANNELS-1:0] overflow_onehot_q;
  logic [NUM_CHANNELS-1:0] overflow_eligible;
  logic [NUM_CHANNELS-1:0] wait_onehot_q;

  // Offer queue
  logic offer_ready;
  logic offer_valid;
  logic offer_pop;
  logic [$clog2(OFFER_DEPTH+1)-1:0] offer_count;
  acq_window_t offer_head;
  logic offer_head_moved;
  logic offer_moved_q;
  logic [NUM_ACQ_SLOTS-1:0] held_moved_q;

  // Decoded fields
  channel_t offer_channel;
  client_t offer_client;
  // Each step reads only some fields of the channel's job
  // verilator lint_off UNUSEDSIGNAL
  chan_job_t offer_job;
  chan_job_t close_job;
  chan_job_t sweep_job;
  chan_job_t channel_job;
  chan_job_t set_job;
  // verilator lint_on UNUSEDSIGNAL
  decim_t ratio;
  logic [2:0] job_bursts;
  logic sweep_hit;
  logic abort_hit;
  logic abort_valid_q;
  slot_t abort_slot_q;
  generation_t sweep_generation;
  logic offer_waiting;
  generation_t offer_generation;
  logic [NUM_CHANNELS-1:0] older_than_offer;
  logic offer_current;
  logic close_kept;
  logic close_last;
  logic queue_push_q;
  channel_t queue_channel_q;
  client_t queue_client_q;
  logic offer_own_capture;
  logic offer_hold;
  logic [16:0] guard_product;
  // The low word of the rate product is below the frequency LSB and is dropped
  // verilator lint_off UNUSEDSIGNAL
  logic [47:0] rate_product;
  // verilator lint_on UNUSEDSIGNAL
  logic [FREQ_HALF_W:0] freq_low;
  logic [31-FREQ_HALF_W:0] freq_high;
  logic [NUM_CLIENTS-1:0][3:0] slots_in_use;
  logic free_slot_found;
  acq_slot_t free_slot;
  logic slot_available;
  acq_slot_t close_slot;
  channel_t close_channel;

  // Queue the offers
  ctr_fifo #(
      .WIDTH($bits(acq_window_t)),
      .DEPTH(OFFER_DEPTH)
  ) u_offers (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(acq_window_valid_i),
      .push_ready_o(offer_ready),
      .push_data_i (acq_window_i),
      .pop_valid_o (offer_valid),
      .pop_ready_i (offer_pop),
      .pop_data_o  (offer_head),
      .count_o     (offer_count)
  );

  // See each generation change in the cycle in which it arrives
  for (genvar n = 0; n < NUM_CHANNELS; n++) begin : g_changed
    assign changed[n] = chan_generation_i[n] != generation_q[n];
  end

  // Flag queued offers whose channel changed generation since they arrived
  ctr_sched_moved #(
      .DEPTH(OFFER_DEPTH)
  ) u_offers_moved (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .changed_i     (changed),
      .push_i        (acq_window_valid_i && offer_ready),
      .push_channel_i(acq_window_i.window.channel),
      .pop_i         (offer_pop && offer_valid),
      .head_moved_o  (offer_head_moved)
  );

  assign overflow = acq_window_valid_i && !offer_ready;

  // Decode the offer and the close
  assign offer_channel = offer_q.window.channel;
  assign offer_client = offer_q.window.client;
  assign offer_job = jobs_q[channel_entry(offer_channel)];
  assign ratio = offer_q.window.cfg.decim;
  assign job_bursts = COMBINE_EN ? chan_cfg_i[channel_entry(offer_channel)].bursts : 3'd1;
  assign close_slot = acq_slot_t'(close_q.window.slot - slot_t'(FIRST_ACQ_SLOT));
  assign close_channel = close_q.window.channel;
  assign close_job = jobs_q[channel_entry(close_channel)];
  assign channel_job = jobs_q[channel_entry(channel_q)];
  assign set_job = jobs_q[channel_entry(set_channel_i[0])];
  assign offer_waiting = waiting[channel_entry(offer_channel)];
  assign offer_generation = chan_generation_i[channel_entry(offer_channel)];
  assign offer_current = offer_q.window.generation == offer_generation && !offer_moved_q;
  assign close_kept = !close_q.aborted && !close_q.unsettled &&
      close_job.state == JOB_COLLECTING && close_job.generation == close_q.window.generation;
  assign close_last = 3'(close_q.window.burst) + 3'd1 == close_job.bursts;

  // Hold a current offer whose collection still has its own capture open
  assign offer_own_capture = offer_job.state == JOB_COLLECTING && offer_job.capturing &&
      offer_job.generation == offer_q.window.generation && !offer_job.moved;
  assign offer_hold = step_q == STEP_WINDOW && offer_current && offer_own_capture;

  // Find a collection left behind by a generation change
  assign sweep_job = jobs_q[channel_entry(sweep_q)];
  assign sweep_generation = chan_generation_i[channel_entry(sweep_q)];
  assign sweep_hit = sweep_job.state == JOB_COLLECTING && !sweep_job.capturing &&
      (sweep_job.generation != sweep_generation || sweep_job.moved);

  // Abort the armed snapshot window of a collection whose generation changed, so
  // its close returns at once and the sweep can free it. The cycle in which the
  // window opens is skipped, because the window capture ignores an abort there.
  assign abort_hit = sweep_job.state == JOB_COLLECTING && sweep_job.capturing &&
      (sweep_job.generation != sweep_generation || sweep_job.moved) &&
      !(step_q == STEP_OPEN && channel_q == sweep_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      abort_valid_q <= 1'b0;
      abort_slot_q  <= '0;
    end else begin
      abort_valid_q <= abort_hit;
      if (abort_hit) begin
        abort_slot_q <= slot_t'(FIRST_ACQ_SLOT) + slot_t'(sweep_job.slot);
      end
    end
  end

  assign abort_valid_o = abort_valid_q;
  assign abort_slot_o  = abort_slot_q;

  // Multiply the guard rows by the ratio
  ctr_mult #(
      .A_W    (7),
      .B_W    (10),
      .LATENCY(1)
  ) u_guard_mult (
      .clk_i(clk_i),
      .a_i  ({1'b0, guard_q}),
      .b_i  ({1'b0, ratio}),
      .p_o  (guard_product)
  );

  // Evaluate the rate over the lead from the window start
  ctr_mult #(
      .A_W    (32),
      .B_W    (LEAD_W),
      .LATENCY(RATE_LATENCY)
  ) u_rate_mult (
      .clk_i(clk_i),
      .a_i  (offer_q.centre_rate),
      .b_i  (delta_q),
      .p_o  (rate_product)
  );

  // Subtract the halves side by side and pick the upper half by the lower
  // borrow, so the borrow does not ripple through the whole gap
  localparam int unsigned GAP_HALF_W = GAP_LOW_W / 2;

  function automatic logic [GAP_LOW_W:0] split_subtract(input logic [GAP_LOW_W-1:0] a,
                                                        input logic [GAP_LOW_W-1:0] b);
    logic [GAP_HALF_W:0] low;
    logic [GAP_LOW_W-GAP_HALF_W:0] high;
    logic [GAP_LOW_W-GAP_HALF_W:0] high_borrow;
    low = {1'b0, a[GAP_HALF_W-1:0]} - {1'b0, b[GAP_HALF_W-1:0]};
    high = {1'b0, a[GAP_LOW_W-1:GAP_HALF_W]} - {1'b0, b[GAP_LOW_W-1:GAP_HALF_W]};
    high_borrow = {1'b0, a[GAP_LOW_W-1:GAP_HALF_W]} - {1'b0, b[GAP_LOW_W-1:GAP_HALF_W]} - 1'b1;
    return {low[GAP_HALF_W] ? high_borrow : high, low[GAP_HALF_W-1:0]};
  endfunction

  // Derive the snapshot start, epoch and snapshot gap of the offer
  // These registers load in every cycle, without a step decode, so that synthesis
  // cannot share their adders between steps. The offer, the guard rows and the
  // channel's job stay fixed while the offer is served, and each result settles
  // before the step that reads it (see the step list below).
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      guard_q <= '0;
      settle_q <= '0;
      lead_q <= '0;
      delta_q <= '0;
      start_high_less_q <= '0;
      snapshot_low_q <= '0;
      snapshot_borrow_q <= 1'b0;
      epoch_low_q <= '0;
      epoch_borrow_q <= 1'b0;
      snapshot_start_q <= '0;
      epoch_q <= '0;
      last_start_q <= '0;
      gap_low_q <= '0;
      gap_borrow_q <= 1'b0;
      gap_high_q <= '0;
      gap_far_q <= 1'b0;
    end else begin
      // Take the guard rows and 20 R of settling from the ratio
      guard_q <= guard_rows(ratio);
      settle_q <= 14'({ratio, 4'b0}) + 14'({ratio, 2'b0});

      // Lead the start by the guard and the settling time
      lead_q <= LEAD_W'(guard_product) + LEAD_W'(settle_q);
      delta_q <= -$signed(lead_q);

      // Subtract the low parts, and the borrow by a select of the start less one
      start_high_less_q <= offer_q.window.start[TIME_W-1:PART_W] - 1'b1;
      {snapshot_borrow_q, snapshot_low_q} <= {1'b0, offer_q.window.start[PART_W-1:0]} -
          (PART_W + 1)'(guard_product);
      {epoch_borrow_q, epoch_low_q} <= {1'b0, offer_q.window.start[PART_W-1:0]} -
          (PART_W + 1)'(lead_q);
      snapshot_start_q <= {
        snapshot_borrow_q ? start_high_less_q : offer_q.window.start[TIME_W-1:PART_W],
        snapshot_low_q
      };
      epoch_q <= {
        epoch_borrow_q ? start_high_less_q : offer_q.window.start[TIME_W-1:PART_W], epoch_low_q
      };

      // Compare the gap to the job's last kept snapshot with one second
      last_start_q <= offer_job.last_start;
      {gap_borrow_q, gap_low_q} <= split_subtract(
          offer_q.window.start[GAP_LOW_W-1:0], last_start_q[GAP_LOW_W-1:0]
      );
      gap_high_q <= offer_q.window.start[TIME_W-1:GAP_LOW_W] - last_start_q[TIME_W-1:GAP_LOW_W];
      gap_far_q <= gap_high_q != (TIME_W - GAP_LOW_W)'(gap_borrow_q) ||
          gap_low_q > GAP_LOW_W'(SNAPSHOT_GAP_MAX);
    end
  end

  // Add the rate term to the frequency in halves
  assign freq_low = (FREQ_HALF_W + 1)'(offer_q.centre_freq[FREQ_HALF_W-1:0]) +
      (FREQ_HALF_W + 1)'(rate_product[47:32]);
  assign freq_high = offer_q.centre_freq[31:FREQ_HALF_W] + {FREQ_HALF_W{rate_product[47]}} +
      FREQ_HALF_W'(freq_carry_q);

  // Count slots per client and find the lowest free one
  always_comb begin
    slots_in_use = '0;
    free_slot_found = 1'b0;
    free_slot = '0;
    for (int unsigned s = 0; s < NUM_ACQ_SLOTS; s++) begin
      if (slot_busy_q[s]) begin
        slots_in_use[slot_client_q[s]] = slots_in_use[slot_client_q[s]] + 1'b1;
      end
    end
    for (int s = NUM_ACQ_SLOTS - 1; s >= 0; s--) begin
      if (!slot_busy_q[s]) begin
        free_slot_found = 1'b1;
        free_slot = acq_slot_t'(s);
      end
    end
  end

  // Let the longest waiting channel of the client go first
  always_comb begin
    blocked = 1'b0;
    for (int unsigned n = 0; n < NUM_CHANNELS; n++) begin
      waiting[n] = wait_q[n] && wait_generation_q[n] == generation_q[n];
      older_than_offer[n] = older_q[n][channel_entry(offer_channel)];
    end
    for (int unsigned n = 0; n < NUM_CHANNELS; n++) begin
      if (channel_t'(n) != offer_channel && waiting[n] && wait_client_q[n] == offer_client &&
          (!offer_waiting || older_than_offer[n])) begin
        blocked = 1'b1;
      end
    end
  end

  assign slot_available = free_slot_found && !blocked &&
      slots_in_use[offer_client] < slot_quota_i[offer_client];

  // Step through one offer or close at a time
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_q <= STEP_IDLE;
      jobs_q <= '0;
      offer_q <= '0;
      close_q <= '0;
      channel_q <= '0;
      retry_after_free_q <= 1'b0;
      rate_wait_q <= '0;
      sweep_q <= '0;
      burst_q <= '0;
      freq_carry_q <= 1'b0;
      freq_q <= '0;
      slot_q <= '0;
      slot_busy_q <= '0;
      held_q <= '0;
      held_offer_q <= '0;
      offer_moved_q <= 1'b0;
      held_moved_q <= '0;
      slot_client_q <= '0;
      slot_start_q <= '0;
      slot_freq_q <= '0;
      slot_rate_q <= '0;
    end else begin
      sweep_q <= (sweep_q == channel_t'(NUM_CHANNELS - 1)) ? '0 : sweep_q + 1'b1;

      // Flag work whose channel changed generation, so that a generation that
      // wraps around after sixteen changes never revives it
      for (int unsigned n = 0; n < NUM_CHANNELS; n++) begin
        if (changed[n]) begin
          jobs_q[n].moved <= 1'b1;
        end
      end
      if (changed[channel_entry(offer_channel)]) begin
        offer_moved_q <= 1'b1;
      end
      for (int unsigned s = 0; s < NUM_ACQ_SLOTS; s++) begin
        if (changed[channel_entry(held_offer_q[s].window.channel)]) begin
          held_moved_q[s] <= 1'b1;
        end
      end

      unique case (step_q)
        STEP_IDLE: begin
          if (snap_close_valid_i) begin
            close_q <= snap_close_i;
            step_q  <= STEP_CLOSE;
          end else if (sweep_hit) begin
            channel_q <= sweep_q;
            retry_after_free_q <= 1'b0;
            step_q <= STEP_FREE;
          end else if (offer_valid) begin
            offer_q <= offer_head;
            offer_moved_q <= offer_head_moved;
            step_q <= STEP_WINDOW;
          end
        end

        // Decide what the offer does for its channel
        STEP_WINDOW: begin
          channel_q <= offer_channel;
          slot_q <= free_slot;
          step_q <= STEP_IDLE;
          if (offer_hold) begin
            held_q[offer_job.slot] <= 1'b1;
            held_offer_q[offer_job.slot] <= offer_q;
            held_moved_q[offer_job.slot] <= 1'b0;
          end
          if (offer_current) begin
            if (offer_job.state == JOB_IDLE) begin
              jobs_q[channel_entry(offer_channel)].moved <= 1'b0;
              if (slot_available) begin
                step_q <= STEP_RESERVE;
              end
            end else if (offer_job.state == JOB_COLLECTING && !offer_job.capturing) begin
              if (offer_job.generation == offer_q.window.generation && !offer_job.moved) begin
                step_q <= STEP_PREPARE;
              end else begin
                retry_after_free_q <= 1'b1;
                step_q <= STEP_FREE;
              end
            end
          end
        end

        STEP_RESERVE: begin
          step_q <= STEP_RESERVE_WAIT;
        end

        // Give the collection its buffers and its slot for all its windows
        STEP_RESERVE_WAIT: begin
          if (reserve_done_i) begin
            if (reserve_granted_i) begin
              jobs_q[channel_q].state <= JOB_COLLECTING;
              jobs_q[channel_q].generation <= offer_q.window.generation;
              jobs_q[channel_q].client <= offer_client;
              jobs_q[channel_q].slot <= slot_q;
              jobs_q[channel_q].bursts <= job_bursts;
              jobs_q[channel_q].burst <= '0;
              jobs_q[channel_q].buffer <= reserve_buffers_i;
              jobs_q[channel_q].capturing <= 1'b0;
              slot_busy_q[slot_q] <= 1'b1;
              slot_client_q[slot_q] <= offer_client;
              step_q <= STEP_PREPARE;
            end else begin
              step_q <= STEP_IDLE;
            end
          end
        end

        // Wait for the guard product and the lead
        STEP_PREPARE: begin
          step_q <= STEP_LEAD;
        end

        STEP_LEAD: begin
          step_q <= STEP_RESTART;
        end

        // Restart a collection whose snapshots drifted too far apart
        STEP_RESTART: begin
          burst_q <= offer_job.burst;
          if (offer_job.burst != '0 && gap_far_q) begin
            burst_q <= '0;
            jobs_q[channel_q].burst <= '0;
          end
          rate_wait_q <= '0;
          step_q <= STEP_RATE;
        end

        // Wait for the rate product, the snapshot start and the epoch
        STEP_RATE: begin
          rate_wait_q <= rate_wait_q + 1'b1;
          if (rate_wait_q == 2'(RATE_LATENCY - 1)) begin
            step_q <= STEP_FREQ;
          end
        end

        // Round the rate term down, low half first
        STEP_FREQ: begin
          {freq_carry_q, freq_q[FREQ_HALF_W-1:0]} <= freq_low;
          step_q <= STEP_FREQ_HIGH;
        end

        STEP_FREQ_HIGH: begin
          freq_q[31:FREQ_HALF_W] <= freq_high;
          step_q <= STEP_ISSUE;
        end

        // Retune the collection's slot unless its epoch has passed
        STEP_ISSUE: begin
          if (time_reached(now_i, epoch_q)) begin
            step_q <= STEP_IDLE;
          end else begin
            slot_start_q[offer_job.slot] <= offer_q.window.start;
            slot_freq_q[offer_job.slot] <= offer_q.centre_freq;
            slot_rate_q[offer_job.slot] <= offer_q.centre_rate;
            jobs_q[channel_q].capturing <= 1'b1;
            step_q <= STEP_OPEN;
          end
        end

        STEP_OPEN: begin
          if (open_ready_i) begin
            step_q <= STEP_IDLE;
          end
        end

        // Keep the snapshot, and release the slot after the last one
        STEP_CLOSE: begin
          jobs_q[close_channel].capturing <= 1'b0;
          if (close_kept) begin
            jobs_q[close_channel].last_start <= slot_start_q[close_slot];
            if (close_last) begin
              jobs_q[close_channel].state <= JOB_QUEUED;
              slot_busy_q[close_slot] <= 1'b0;
            end else begin
              jobs_q[close_channel].burst <= close_q.window.burst + 1'b1;
            end
          end
          step_q <= STEP_IDLE;

          // Decide the offer that waited for this close
          if (held_q[close_slot]) begin
            held_q[close_slot] <= 1'b0;
            offer_q <= held_offer_q[close_slot];
            offer_moved_q <= held_moved_q[close_slot];
            step_q <= STEP_WINDOW;
          end
        end

        STEP_FREE: begin
          if (free_grant_i) begin
            jobs_q[channel_q].state <= JOB_IDLE;
            slot_busy_q[channel_job.slot] <= 1'b0;
            step_q <= retry_after_free_q ? STEP_WINDOW : STEP_IDLE;
          end
        end

        default: step_q <= STEP_IDLE;
      endcase

      // Take state changes from dispatch and verification
      for (int unsigned port = 0; port < 2; port++) begin
        if (set_valid_i[port]) begin
          jobs_q[set_channel_i[port]].state <= set_state_i[port];
        end
      end
    end
  end

  // Order the waiting channels
  // A channel whose stale collection still has a capture open waits as well, so
  // it keeps its turn while the collection is aborted and freed.
  assign wait_start = !offer_waiting &&
      ((step_q == STEP_WINDOW && offer_current &&
        ((offer_job.state == JOB_IDLE && !slot_available) ||
         (offer_job.state == JOB_COLLECTING && offer_job.capturing &&
          (offer_job.generation != offer_q.window.generation || offer_job.moved)))) ||
       (step_q == STEP_RESERVE_WAIT && reserve_done_i && !reserve_granted_i));
  assign wait_clear = step_q == STEP_RESERVE_WAIT && reserve_done_i && reserve_granted_i;

  // Note every offer that meets a full queue, for its count and its wait
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      overflow_q <= 1'b0;
      overflow_client_q <= '0;
      overflow_channel_q <= '0;
      overflow_onehot_q <= '0;
      overflow_generation_q <= '0;
    end else begin
      overflow_q <= overflow;
      if (overflow) begin
        overflow_client_q  <= acq_window_i.window.client;
        overflow_channel_q <= channel_entry(acq_window_i.window.channel);
        for (int unsigned n = 0; n < NUM_CHANNELS; n++) begin
          overflow_onehot_q[n] <= acq_window_i.window.channel == channel_t'(n);
        end
        overflow_generation_q <= acq_window_i.window.generation;
      end
    end
  end

  // Let a skipped current offer of a channel without a live collection wait
  // Every channel is tested and the one-hot channel picks the result, so the
  // table writes below need no channel decode after the test. The generations
  // are those of the arrival cycle, and a change in the cycle after it ends the
  // new wait before it can be read.
  always_comb begin
    for (int unsigned n = 0; n < NUM_CHANNELS; n++) begin
      overflow_eligible[n] = generation_q[n] == overflow_generation_q &&
          (jobs_q[n].state == JOB_IDLE ||
           (jobs_q[n].state == JOB_COLLECTING &&
            (jobs_q[n].generation != overflow_generation_q || jobs_q[n].moved)));
    end
  end

  assign overflow_insert = overflow_q && (overflow_onehot_q & overflow_eligible & ~waiting &
      ~(wait_update_q ? wait_onehot_q : '0)) != '0;

  // Record a wait a cycle after it starts
  // The waiters and their order are read only in the window step and, for the
  // channel of the offer, in the reservation wait. Neither can follow the
  // cycle in which a wait starts, so the late update is never seen. It keeps
  // the slot decision off the enables of the waiter tables.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_update_q <= 1'b0;
      wait_channel_q <= '0;
      wait_onehot_q <= '0;
      wait_update_client_q <= '0;
      wait_update_generation_q <= '0;
    end else begin
      // Load the offer's fields in every cycle, because they are read only
      // after a wait started, and the offer stays in place until its decision
      wait_update_q  <= wait_start;
      wait_channel_q <= offer_channel;
      for (int unsigned n = 0; n < NUM_CHANNELS; n++) begin
        wait_onehot_q[n] <= offer_channel == channel_t'(n);
      end
      wait_update_client_q <= offer_client;
      wait_update_generation_q <= offer_q.window.generation;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q <= '0;
      generation_q <= '0;
      wait_client_q <= '0;
      wait_generation_q <= '0;
      older_q <= '0;
    end else begin
      // Compare waiters with the generations of the cycle before. This keeps the
      // generation inputs off the grant path, and a change is seen a cycle late.
      generation_q <= chan_generation_i;

      // End the wait of a channel whose generation changed, so that a 4-bit
      // generation that wraps around never revives an old wait
      for (int unsigned n = 0; n < NUM_CHANNELS; n++) begin
        if (wait_q[n] && wait_generation_q[n] != generation_q[n]) begin
          wait_q[n] <= 1'b0;
        end
      end

      // Put a channel behind every waiter, the decided one first
      for (int unsigned a = 0; a < NUM_CHANNELS; a++) begin
        if (wait_update_q && wait_onehot_q[a]) begin
          wait_q[a] <= 1'b1;
          wait_client_q[a] <= wait_update_client_q;
          wait_generation_q[a] <= wait_update_generation_q;
        end
        if (overflow_insert && overflow_onehot_q[a]) begin
          wait_q[a] <= 1'b1;
          wait_client_q[a] <= overflow_client_q;
          wait_generation_q[a] <= overflow_generation_q;
        end
        for (int unsigned b = 0; b < NUM_CHANNELS; b++) begin
          if (wait_update_q && wait_onehot_q[a]) begin
            older_q[a][b] <= 1'b0;
          end
          if (wait_update_q && wait_onehot_q[b]) begin
            older_q[a][b] <= 1'b1;
          end
          if (overflow_insert && overflow_onehot_q[a]) begin
            older_q[a][b] <= 1'b0;
          end
          if (overflow_insert && overflow_onehot_q[b]) begin
            older_q[a][b] <= 1'b1;
          end
        end
      end

      if (wait_clear) begin
        wait_q[channel_q] <= 1'b0;
      end
    end
  end

  assign offer_pop = step_q == STEP_IDLE && !snap_close_valid_i && !sweep_hit;
  assign snap_close_ready_o = step_q == STEP_IDLE;

  // Ask for all buffers of the job at once
  assign reserve_valid_o = step_q == STEP_RESERVE;
  assign reserve_client_o = offer_client;
  assign reserve_count_o = job_bursts;

  always_comb begin
    quota_hold_o = '0;
    if (step_q == STEP_RESERVE || (step_q == STEP_RESERVE_WAIT && !reserve_done_i)) begin
      quota_hold_o[offer_client] = job_bursts;
    end
  end

  // Drive the NCO update and the snapshot window
  assign update_valid_o = step_q == STEP_ISSUE && !time_reached(now_i, epoch_q);

  always_comb begin
    update_o = '0;
    update_o.slot = slot_t'(FIRST_ACQ_SLOT) + slot_t'(offer_job.slot);
    update_o.epoch = epoch_q;
    update_o.freq = freq_q;
    update_o.rate = offer_q.centre_rate;
    update_o.decim = ratio;
  end

  assign open_valid_o = step_q == STEP_OPEN;

  always_comb begin
    open_o = '0;
    open_o.slot = slot_t'(FIRST_ACQ_SLOT) + slot_t'(offer_job.slot);
    open_o.channel = channel_q;
    open_o.client = offer_job.client;
    open_o.generation = offer_job.generation;
    open_o.seq = offer_q.window.seq;
    open_o.kind = WIN_SNAPSHOT;
    open_o.buffer = offer_job.buffer[burst_q];
    open_o.burst = burst_q;
    open_o.start = snapshot_start_q;
    open_o.length = window_len_t'(SNAPSHOT_BASE_LEN) + window_len_t'({guard_q, 1'b0});
    open_o.cfg = offer_q.window.cfg;
    open_o.cfg.offsets = 7'(MAX_OFFSETS);
  end

  // Keep first sample times and the last snapshot in the channel's store
  assign first_write_o = step_q == STEP_CLOSE && close_kept;
  assign first_addr_o = {chan_store_i[channel_entry(close_channel)], close_q.window.burst};
  // Subtract the low bytes only, because the offset is below R and R is at most 256
  assign first_data_o.sample = close_q.first_time;
  assign first_data_o.grid_offset = grid_offset_t'(close_q.first_time) -
      grid_offset_t'(close_q.window.start);

  assign last_write_o = first_write_o && close_last;
  assign last_addr_o = chan_store_i[channel_entry(close_channel)];

  always_comb begin
    last_data_o.close = close_q;
    last_data_o.guard_rows = guard_rows(close_q.window.cfg.decim);
    last_data_o.centre_freq = slot_freq_q[close_slot];
    last_data_o.centre_rate = slot_rate_q[close_slot];
  end

  // Queue the job a cycle after its last close, off the close decode
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queue_push_q <= 1'b0;
      queue_channel_q <= '0;
      queue_client_q <= '0;
    end else begin
      queue_push_q <= last_write_o;
      queue_channel_q <= close_channel;
      queue_client_q <= close_job.client;
    end
  end

  assign queue_push_o = queue_push_q;
  assign queue_channel_o = queue_channel_q;
  assign queue_client_o = queue_client_q;

  // Free a cancelled collection
  assign free_valid_o = step_q == STEP_FREE;
  assign free_o.buffer = channel_job.buffer;
  assign free_o.count = channel_job.bursts;

  // Count skipped offers per client
  assign skip = (step_q == STEP_ISSUE && !update_valid_o) ||
      (step_q == STEP_RESERVE_WAIT && reserve_done_i && !reserve_granted_i) ||
      (step_q == STEP_WINDOW && offer_current &&
       ((offer_job.state == JOB_COLLECTING && offer_job.capturing &&
         (!offer_own_capture || held_q[offer_job.slot])) ||
        (offer_job.state == JOB_IDLE && !slot_available)));

  // Register the decision first, so the slot search stays off the counters
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      skip_q <= 1'b0;
      skip_client_q <= '0;
      skips_q <= '0;
    end else begin
      skip_q <= skip;
      if (skip) begin
        skip_client_q <= offer_client;
      end
      if (skip_q || overflow_q) begin
        for (int unsigned c = 0; c < NUM_CLIENTS; c++) begin
          skips_q[c] <= skips_q[c] + 16'(skip_q && skip_client_q == client_t'(c)) +
              16'(overflow_q && overflow_client_q == client_t'(c));
        end
      end
    end
  end

  assign skips_o = skips_q;
  assign jobs_o  = jobs_q;

`ifndef SYNTHESIS
  // Track how many grants each waiting channel may still let pass
  // A channel may be passed only by the channels of its client that waited
  // before it, and by a reservation already under way when it began waiting.
  logic [NUM_CHANNELS-1:0][4:0] ahead_q;
  logic [NUM_CHANNELS-1:0] decided_waiters_q;
  logic reserving;
  logic passed_early;
  logic passed_younger;
  logic [4:0] waiters_of_decision;
  logic [4:0] waiters_of_overflow;

  assign reserving = (step_q == STEP_WINDOW && offer_current && offer_job.state == JOB_IDLE &&
                      slot_available) || step_q == STEP_RESERVE || step_q == STEP_RESERVE_WAIT;

  always_comb begin
    passed_early = 1'b0;
    passed_younger = 1'b0;
    waiters_of_decision = '0;
    waiters_of_overflow = '0;
    for (int unsigned n = 0; n < NUM_CHANNELS; n++) begin
      if (wait_clear && channel_t'(n) != channel_q && waiting[n] &&
          wait_client_q[n] == offer_client && ahead_q[n] == '0) begin
        passed_early = 1'b1;
      end
      if (wait_clear && channel_t'(n) != channel_q && decided_waiters_q[n] && waiting[n] &&
          wait_client_q[n] == offer_client && (!offer_waiting || older_than_offer[n])) begin
        passed_younger = 1'b1;
      end
      if (waiting[n] && channel_t'(n) != wait_channel_q &&
          wait_client_q[n] == wait_update_client_q) begin
        waiters_of_decision = waiters_of_decision + 1'b1;
      end
      if (waiting[n] && channel_t'(n) != overflow_channel_q &&
          wait_client_q[n] == overflow_client_q) begin
        waiters_of_overflow = waiters_of_overflow + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ahead_q <= '0;
      decided_waiters_q <= '0;
    end else begin
      if (step_q == STEP_WINDOW) begin
        decided_waiters_q <= waiting;
      end
      for (int unsigned n = 0; n < NUM_CHANNELS; n++) begin
        if (wait_clear && channel_t'(n) != channel_q && waiting[n] &&
            wait_client_q[n] == offer_client && ahead_q[n] != '0) begin
          ahead_q[n] <= ahead_q[n] - 1'b1;
        end
      end
      if (wait_update_q) begin
        ahead_q[wait_channel_q] <= waiters_of_decision;
      end
      if (overflow_insert) begin
        ahead_q[overflow_channel_q] <= waiters_of_overflow +
            5'(wait_update_q && wait_channel_q != overflow_channel_q &&
               wait_update_client_q == overflow_client_q) +
            5'(reserving && offer_client == overflow_client_q &&
               offer_channel != overflow_channel_q);
      end
    end
  end
`endif

  // Check jobs, slots and the waiting order
  // verilator lint_off SYNCASYNCNET
  `CTR_ASSERT(ReserveForIdleChannel, !reserve_valid_o || channel_job.state == JOB_IDLE)
  `CTR_ASSERT(ReserveOnFreeSlot, !reserve_valid_o || !slot_busy_q[slot_q])
  `CTR_ASSERT(QueueFromCollecting, !last_write_o || close_job.state == JOB_COLLECTING)
  `CTR_ASSERT(CaptureOnHeldSlot, !update_valid_o || slot_busy_q[offer_job.slot])
  `CTR_ASSERT(
      SlotQuotaKept,
      !(step_q == STEP_RESERVE_WAIT && reserve_done_i && reserve_granted_i) || slots_in_use[offer_client] < slot_quota_i[offer_client])
  `CTR_ASSERT(CloseOnBusySlot, step_q != STEP_CLOSE || slot_busy_q[close_slot])
  `CTR_ASSERT(CloseOfAcqSlot,
              !snap_close_valid_i || snap_close_i.window.slot >= slot_t'(FIRST_ACQ_SLOT))
  `CTR_ASSERT(OneCapturePerJob, !update_valid_o || !channel_job.capturing)
  `CTR_ASSERT(HeldOnlyWhileCapturing, !offer_hold || slot_busy_q[offer_job.slot])
  `CTR_ASSERT(HeldOnBusySlot,
              step_q != STEP_CLOSE || !held_q[close_slot] || slot_busy_q[close_slot])
  `CTR_COVER(HeldOfferReplaced, offer_hold && held_q[offer_job.slot])
  `CTR_COVER(HeldOfferTaken, step_q == STEP_CLOSE && held_q[close_slot])
  `CTR_ASSERT(SetOnlyBusyJobs, !set_valid_i[0] || set_job.state inside {JOB_QUEUED, JOB_RUNNING})
  `CTR_ASSERT(GrantOnlyOldestWaiter, !passed_younger)
  `CTR_ASSERT(WaitPassedOnlyByEarlier, !passed_early)
  `CTR_ASSERT(WaitRecordedBeforeRead,
              wait_update_q |-> step_q != STEP_WINDOW && step_q != STEP_RESERVE_WAIT)
  `CTR_COVER(OfferQueueOverflow, overflow)
  `CTR_COVER(WaiterBlocksOffer, step_q == STEP_WINDOW && blocked && free_slot_found)
  `CTR_ASSERT(OfferCountBound, 32'(offer_count) <= OFFER_DEPTH)
  `CTR_ASSERT_HANDSHAKE(OpenStable, open_valid_o, open_ready_i, open_o)
  `CTR_ASSERT_HANDSHAKE(FreeStable, free_valid_o, free_grant_i, free_o)
  // verilator lint_on SYNCASYNCNET

endmodule
