// Scheduler peak verification and hand-off

`include "ctr_assert.svh"

module ctr_sched_verify
  import ctr_pkg::*;
  import ctr_sched_pkg::*;
(
    input  logic                              clk_i,
    input  logic                              rst_ni,
    input  sample_time_t                      now_i,
    input  chan_cfg_t      [NUM_CHANNELS-1:0] chan_cfg_i,
    input  client_t        [NUM_CHANNELS-1:0] chan_owner_i,
    input  generation_t    [NUM_CHANNELS-1:0] chan_generation_i,
    input  logic                              flight_push_i,
    input  flight_t                           flight_i,
    input  logic                              eng_result_valid_i,
    output logic                              eng_result_ready_o,
    input  acq_result_t                       eng_result_i,
    output logic                              last_read_o,
    output store_t                            last_addr_o,
    input  logic                              last_grant_i,
    input  last_snapshot_t                    last_data_i,
    input  logic                              trk_wait_i,
    output logic                              ver_job_valid_o,
    input  logic                              ver_job_ready_i,
    output corr_job_t                         ver_job_o,
    input  logic                              ver_result_valid_i,
    output logic                              ver_result_ready_o,
    input  corr_result_t                      ver_result_i,
    output logic                              handoff_valid_o,
    input  logic                              handoff_ready_i,
    output handoff_t                          handoff_o,
    input  logic                              handoff_ack_valid_i,
    input  handoff_ack_t                      handoff_ack_i,
    output logic                              acq_report_valid_o,
    output acq_report_t                       acq_report_o,
    output logic                              acq_report_search_o,
    output set_id_t                           acq_report_set_o,
    output client_t                           retain_client_o,
    output channel_t                          retain_channel_o,
    input  logic                              retain_hit_i,
    output logic                              retain_valid_o,
    output buffer_t        [  MAX_BURSTS-1:0] retain_buffers_o,
    output logic           [             2:0] retain_bursts_o,
    output decim_t                            retain_decim_o,
    output logic                              search_done_o,
    output set_index_t                        search_done_set_o,
    output logic                              set_valid_o,
    output channel_t                          set_channel_o,
    output job_state_e                        set_state_o,
    output logic                              free_valid_o,
    output free_request_t                     free_o,
    input  logic                              free_grant_i
);

  localparam int unsigned STEP_W = 22;
  localparam int unsigned HYPOTHESIS_W = 6;
  localparam int unsigned RATE_LATENCY = 2;
  localparam int unsigned FLIGHT_DEPTH = 4;
  localparam int unsigned QUEUE_DEPTH = 2;
  localparam int unsigned HELD_W = $clog2(FLIGHT_DEPTH + QUEUE_DEPTH + 1);
  localparam int unsigned LEAD_W = 16;
  localparam int unsigned HALF_W = TIME_W / 2;
  localparam int unsigned ROW_W = 6;
  localparam int unsigned WINDOW_ROW_W = 8;
  localparam int unsigned FIRST_ROW_W = 9;
  localparam logic [HYPOTHESIS_W-1:0] CENTRE_HYPOTHESIS = HYPOTHESIS_W'(8);

  typedef enum logic [3:0] {
    STEP_IDLE,
    STEP_LAST,
    STEP_LAST_DATA,
    STEP_CHECK,
    STEP_HOLD,
    STEP_JOB,
    STEP_WAIT,
    STEP_RATE,
    STEP_PREPARE,
    STEP_HANDOFF,
    STEP_ACK,
    STEP_REPORT,
    STEP_END,
    STEP_FREE
  } step_e;

  // Result waiting for verification, with the kind and store of its job
  typedef struct packed {
    flight_t     flight;
    acq_result_t result;
  } entry_t;

  step_e step_q;
  close_event_t close_q;
  logic [2:0] peak_q;
  logic [2:0] peak_total_q;
  logic [1:0] rate_wait_q;
  handoff_t handoff_q;
  logic found_q;
  seq_t seq_q;
  logic [15:0] cn0_q;
  logic [LEAD_W-1:0] lead_q;
  logic [5:0] margin_q;
  sample_time_t due_q;
  logic due_carry_q;
  sample_time_t now_q;
  logic [15:0] freq_low_q;
  logic freq_carry_q;
  logic [15:0] freq_high_q;
  logic signed [31:0] centre_rate_q;
  logic reached;
  logic reached_q;
  logic [ROW_W-1:0] row_q;
  logic signed [WINDOW_ROW_W-1:0] centre_q;
  logic signed [WINDOW_ROW_W-1:0] excess_q;

  // Verification reads few fields of the job, the result and the kept snapshot
  // verilator lint_off UNUSEDSIGNAL
  acq_job_t job;
  acq_result_t result;
  last_snapshot_t snapshot;
  corr_result_t verified;
  flight_t flight;
  logic [$clog2(FLIGHT_DEPTH+1)-1:0] flight_count;
  logic [$clog2(QUEUE_DEPTH+1)-1:0] queue_count;
  // verilator lint_on UNUSEDSIGNAL
  logic flight_valid;
  logic flight_ready;
  flight_t flight_head;
  logic accept;
  logic queue_ready;
  logic entry_valid;
  entry_t entry;
  logic take;
  channel_t channel;
  generation_t generation;
  client_t owner;
  logic [15:0] lock_threshold;
  logic current;

  // Jobs of each channel from hand-over to release, and how many of the oldest
  // moved on
  generation_t [NUM_CHANNELS-1:0] generation_q;
  logic [NUM_CHANNELS-1:0] changed;
  logic [NUM_CHANNELS-1:0][HELD_W-1:0] held_q;
  logic [NUM_CHANNELS-1:0][HELD_W-1:0] held_d;
  logic [NUM_CHANNELS-1:0][HELD_W-1:0] moved_count_q;
  logic [NUM_CHANNELS-1:0][HELD_W-1:0] moved_count_d;
  logic [NUM_CHANNELS-1:0] moved_q;
  logic head_moved;
  logic enter;
  logic leave;
  logic passed;
  logic signed [HYPOTHESIS_W-1:0] hypothesis_offset;
  logic signed [HYPOTHESIS_W+STEP_W-1:0] rate_offset;
  logic signed [WINDOW_ROW_W-1:0] row_from_middle;
  logic signed [WINDOW_ROW_W-1:0] guard;
  logic [FIRST_ROW_W-1:0] first_row;
  // verilator lint_off UNUSEDSIGNAL
  logic [FIRST_ROW_W-1:0] peak_row;
  logic peak_inside;
  // verilator lint_on UNUSEDSIGNAL

  // Remember the store and kind of each job in the engine
  ctr_fifo #(
      .WIDTH($bits(flight_t)),
      .DEPTH(FLIGHT_DEPTH)
  ) u_flight (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(flight_push_i),
      .push_ready_o(flight_ready),
      .push_data_i (flight_i),
      .pop_valid_o (flight_valid),
      .pop_ready_i (accept),
      .pop_data_o  (flight_head),
      .count_o     (flight_count)
  );

  // Take every result at once while the queue has room
  assign eng_result_ready_o = queue_ready && flight_valid;
  assign accept = eng_result_valid_i && eng_result_ready_o;

  ctr_fifo #(
      .WIDTH($bits(entry_t)),
      .DEPTH(QUEUE_DEPTH)
  ) u_results (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(accept),
      .push_ready_o(queue_ready),
      .push_data_i ({flight_head, eng_result_i}),
      .pop_valid_o (entry_valid),
      .pop_ready_i (take),
      .pop_data_o  (entry),
      .count_o     (queue_count)
  );

  assign flight = entry.flight;
  assign result = entry.result;
  assign snapshot = last_data_i;
  assign job = result.job;
  assign channel = job.channel;
  assign generation = chan_generation_i[channel_entry(channel)];
  assign owner = chan_owner_i[channel_entry(channel)];
  assign lock_threshold = chan_cfg_i[channel_entry(channel)].lock_threshold;
  assign head_moved = moved_q[channel_entry(channel)];
  assign current = job.generation == generation && owner == job.client && !head_moved;
  assign passed = ver_result_i.status == CORR_OK && ver_result_i.cn0 >= lock_threshold;

  // Count each channel's jobs from hand-over to release, in engine order.
  // A generation change marks all of them moved, and the head of the queue is
  // the oldest of its channel, so it moved on while any of them is marked.
  assign enter = flight_push_i;
  assign leave = take;

  for (genvar n = 0; n < NUM_CHANNELS; n++) begin : g_changed
    assign changed[n] = chan_generation_i[n] != generation_q[n];
  end

  always_comb begin
    for (int unsigned n = 0; n < NUM_CHANNELS; n++) begin
      held_d[n] = held_q[n] + HELD_W'(enter && flight_i.channel == channel_t'(n)) -
          HELD_W'(leave && flight.channel == channel_t'(n));
      moved_count_d[n] = moved_count_q[n] +
          HELD_W'(enter && flight_i.moved && flight_i.channel == channel_t'(n)) -
          HELD_W'(leave && flight.channel == channel_t'(n) && moved_count_q[n] != '0);
      if (changed[n]) begin
        moved_count_d[n] = held_d[n];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      generation_q <= '0;
      held_q <= '0;
      moved_count_q <= '0;
      moved_q <= '0;
    end else begin
      generation_q <= chan_generation_i;
      held_q <= held_d;
      moved_count_q <= moved_count_d;
      for (int unsigned n = 0; n < NUM_CHANNELS; n++) begin
        moved_q[n] <= moved_count_d[n] != '0;
      end
    end
  end

  // Offset the rate centre by the hypothesis
  assign hypothesis_offset = $signed(
      {1'b0, result.peaks[peak_q].hypothesis}
  ) - $signed(
      CENTRE_HYPOTHESIS
  );

  ctr_mult #(
      .A_W    (HYPOTHESIS_W),
      .B_W    (STEP_W),
      .LATENCY(RATE_LATENCY)
  ) u_rate_mult (
      .clk_i(clk_i),
      .a_i  (hypothesis_offset),
      .b_i  (STEP_W'(RATE_STEP)),
      .p_o  (rate_offset)
  );

  // Compare with the due time
  assign reached = time_reached(now_q, due_q);

  // Check peaks in strength order until one passes
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_q <= STEP_IDLE;
      close_q <= '0;
      peak_q <= '0;
      peak_total_q <= '0;
      rate_wait_q <= '0;
      verified <= '0;
      handoff_q <= '0;
      found_q <= 1'b0;
      seq_q <= '0;
      cn0_q <= '0;
      lead_q <= '0;
      margin_q <= '0;
      due_q <= '0;
      due_carry_q <= 1'b0;
      now_q <= '0;
      freq_low_q <= '0;
      freq_carry_q <= 1'b0;
      freq_high_q <= '0;
      centre_rate_q <= '0;
      reached_q <= 1'b0;
      row_q <= '0;
      centre_q <= '0;
      excess_q <= '0;
    end else begin
      // Compare with the time of the cycle before. It moves once in 16 cycles,
      // so the stamp is the same as with the present time.
      now_q <= now_i;
      reached_q <= reached;

      // Add the residual frequency in halves and take the rate centre off the
      // queue's read port. Both load in every cycle and settle during the rate
      // wait, because the verified result and the job stay in place from then on.
      {freq_carry_q, freq_low_q} <= 17'(verified.close.nco.freq[15:0]) +
          17'(verified.resid_freq[15:0]);
      freq_high_q <= verified.close.nco.freq[31:16] + verified.resid_freq[31:16] +
          16'(freq_carry_q);
      centre_rate_q <= job.centre_rate;

      unique case (step_q)
        STEP_IDLE: begin
          if (entry_valid) begin
            peak_q <= '0;
            peak_total_q <= (4'(job.verify_count) <= result.count) ?
                job.verify_count : 3'(result.count);
            found_q <= 1'b0;
            seq_q <= '0;
            cn0_q <= '0;
            step_q <= STEP_LAST;
          end
        end

        // Work out the due time of a hand-off in input samples
        STEP_LAST: begin
          lead_q   <= LEAD_W'(result.cycles[19:4]) + LEAD_W'(job.cfg.decim);
          margin_q <= {1'b0, job.verify_count, 2'b0} + 6'(job.bursts) + 6'd1;
          if (last_grant_i) begin
            step_q <= STEP_LAST_DATA;
          end
        end

        // Verify with the preamble the job searched for
        STEP_LAST_DATA: begin
          lead_q <= lead_q + LEAD_W'({margin_q, 5'b0});
          close_q <= snapshot.close;
          close_q.window.cfg <= job.cfg;
          step_q <= STEP_CHECK;
        end

        // Add the lead to the last close, low half first
        STEP_CHECK: begin
          row_q <= result.peaks[peak_q].row;
          {due_carry_q, due_q[HALF_W-1:0]} <=
              (HALF_W + 1)'(job.last_close[HALF_W-1:0]) + (HALF_W + 1)'(lead_q);
          if (!current || peak_q == peak_total_q) begin
            step_q <= STEP_REPORT;
          end else begin
            step_q <= STEP_HOLD;
          end
        end

        // Offer a verification only while no tracking window waits
        STEP_HOLD: begin
          due_q[TIME_W-1:HALF_W] <= job.last_close[TIME_W-1:HALF_W] + HALF_W'(due_carry_q);
          centre_q <= guard + row_from_middle;
          excess_q <= row_from_middle + ~guard;
          if (!trk_wait_i) begin
            step_q <= STEP_JOB;
          end
        end

        STEP_JOB: begin
          if (ver_job_ready_i) begin
            step_q <= STEP_WAIT;
          end
        end

        STEP_WAIT: begin
          if (ver_result_valid_i) begin
            verified <= ver_result_i;
            rate_wait_q <= '0;
            if (passed) begin
              step_q <= STEP_RATE;
            end else begin
              peak_q <= peak_q + 1'b1;
              step_q <= STEP_CHECK;
            end
          end
        end

        STEP_RATE: begin
          rate_wait_q <= rate_wait_q + 1'b1;
          if (rate_wait_q == 2'(RATE_LATENCY - 1)) begin
            step_q <= STEP_PREPARE;
          end
        end

        // Form the hand-off from the verified peak
        STEP_PREPARE: begin
          handoff_q.channel <= channel;
          handoff_q.generation <= job.generation;
          handoff_q.handoff_time <= reached_q ? now_i : due_q;
          handoff_q.toa <= verified.toa;
          handoff_q.freq <= {freq_high_q, freq_low_q};
          handoff_q.rate <= centre_rate_q + 32'(rate_offset);
          handoff_q.cn0 <= verified.cn0;
          step_q <= current ? STEP_HANDOFF : STEP_REPORT;
        end

        STEP_HANDOFF: begin
          if (handoff_ready_i) begin
            step_q <= STEP_ACK;
          end
        end

        STEP_ACK: begin
          if (handoff_ack_valid_i && handoff_ack_i.channel == channel) begin
            found_q <= handoff_ack_i.accepted;
            seq_q   <= handoff_ack_i.accepted ? handoff_ack_i.seq : '0;
            cn0_q   <= handoff_ack_i.accepted ? verified.cn0 : '0;
            step_q  <= STEP_REPORT;
          end
        end

        STEP_REPORT: begin
          step_q <= STEP_END;
        end

        // Keep the buffers in an armed set, or free them
        STEP_END: begin
          step_q <= (flight.search || retain_hit_i) ? STEP_IDLE : STEP_FREE;
        end

        STEP_FREE: begin
          if (free_grant_i) begin
            step_q <= STEP_IDLE;
          end
        end

        default: step_q <= STEP_IDLE;
      endcase
    end
  end

  assign last_read_o = step_q == STEP_LAST;
  assign last_addr_o = flight.store;

  // Centre the verification window on the peak row, inside the snapshot
  assign row_from_middle = $signed(
      {{(WINDOW_ROW_W - ROW_W + 1) {~row_q[ROW_W-1]}}, row_q[ROW_W-2:0]}
  );
  assign guard = $signed({2'b0, job.guard_rows});

  // The window passes the snapshot end when the row lies more than G past the middle.
  // The excess is held one lower (row - 32 - G - 1), so its sign alone decides.
  always_comb begin
    if (!excess_q[WINDOW_ROW_W-1]) begin
      first_row = FIRST_ROW_W'({job.guard_rows, 1'b0});
    end else if (centre_q[WINDOW_ROW_W-1]) begin
      first_row = '0;
    end else begin
      first_row = FIRST_ROW_W'(centre_q);
    end
  end

  assign peak_row = FIRST_ROW_W'(job.guard_rows) + FIRST_ROW_W'(row_q);
  assign peak_inside = peak_row > first_row && peak_row < first_row + FIRST_ROW_W'(MAX_OFFSETS - 1);

  // Verify on the last snapshot of the job
  assign ver_job_valid_o = step_q == STEP_JOB;

  always_comb begin
    ver_job_o = '0;
    ver_job_o.close = close_q;
    ver_job_o.verify = 1'b1;
    ver_job_o.bin = result.peaks[peak_q].bin;
    ver_job_o.first_row = first_row;
  end

  assign ver_result_ready_o = step_q == STEP_WAIT;

  assign handoff_valid_o = step_q == STEP_HANDOFF;
  assign handoff_o = handoff_q;

  // Report the outcome to the client
  assign acq_report_valid_o = step_q == STEP_REPORT;
  assign acq_report_search_o = flight.search;
  assign acq_report_set_o = set_id_t'(flight.set);

  always_comb begin
    acq_report_o = '0;
    acq_report_o.client = job.client;
    acq_report_o.channel = channel;
    acq_report_o.generation = job.generation;
    acq_report_o.found = found_q;
    acq_report_o.handoff_seq = seq_q;
    acq_report_o.cn0 = cn0_q;
    acq_report_o.count = result.count;
    acq_report_o.peaks = result.peaks;
  end

  // Retain or release the buffers and take the result
  assign retain_client_o = job.client;
  assign retain_channel_o = channel;
  assign retain_valid_o = step_q == STEP_END && !flight.search && retain_hit_i;
  assign retain_buffers_o = job.buffer;
  assign retain_bursts_o = job.bursts;
  assign retain_decim_o = job.cfg.decim;

  assign search_done_o = step_q == STEP_END && flight.search;
  assign search_done_set_o = flight.set;

  assign free_valid_o = step_q == STEP_FREE;
  assign free_o.buffer = job.buffer;
  assign free_o.count = job.bursts;

  assign take = (step_q == STEP_END && (flight.search || retain_hit_i)) ||
      (step_q == STEP_FREE && free_grant_i);

  assign set_valid_o = !flight.search && ((step_q == STEP_IDLE && entry_valid) || take);
  assign set_channel_o = channel;
  assign set_state_o = (step_q == STEP_IDLE) ? JOB_VERIFYING : JOB_IDLE;

  // Check the streams
  // verilator lint_off SYNCASYNCNET
  `CTR_ASSERT(EntryHeld, step_q == STEP_IDLE || entry_valid)
  `CTR_ASSERT(ResultHasFlight, !eng_result_valid_i || flight_valid)
  `CTR_ASSERT(HandoffNotBeforeDue, !handoff_valid_o || time_reached(handoff_o.handoff_time, due_q))
  `CTR_ASSERT(FlightRoom, !flight_push_i || flight_ready)
  `CTR_ASSERT(LeaveHeldJob, !leave || held_q[channel_entry(flight.channel)] != '0)
  `CTR_ASSERT(LeaveOwnChannel, !entry_valid || flight.channel == channel)
  `CTR_ASSERT(PeakInList, step_q != STEP_JOB || 4'(peak_q) < result.count)
  `CTR_ASSERT(
      WindowInSnapshot,
      !ver_job_valid_o || 32'(first_row) + MAX_OFFSETS + PREAMBLE_SPAN - 1 <= BUFFER_SAMPLES)
  `CTR_ASSERT(WindowHoldsPeak, !ver_job_valid_o || job.guard_rows == '0 || peak_inside)
  `CTR_ASSERT_HANDSHAKE(VerifyJobStable, ver_job_valid_o, ver_job_ready_i, ver_job_o)
  `CTR_ASSERT_HANDSHAKE(HandoffStable, handoff_valid_o, handoff_ready_i, handoff_o)
  `CTR_ASSERT_HANDSHAKE(FreeStable, free_valid_o, free_grant_i, free_o)
  // verilator lint_on SYNCASYNCNET

endmodule
