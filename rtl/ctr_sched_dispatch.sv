// Scheduler job queues and weighted dispatch

`include "ctr_assert.svh"

module ctr_sched_dispatch
  import ctr_pkg::*;
  import ctr_sched_pkg::*;
#(
    localparam int unsigned FIRST_ADDR_W = $clog2(NUM_STORES * MAX_BURSTS)
) (
    input  logic                                              clk_i,
    input  logic                                              rst_ni,
    input  chan_cfg_t      [NUM_CHANNELS-1:0]                 chan_cfg_i,
    input  client_t        [NUM_CHANNELS-1:0]                 chan_owner_i,
    input  generation_t    [NUM_CHANNELS-1:0]                 chan_generation_i,
    input  logic           [ NUM_CLIENTS-1:0][           3:0] client_weight_i,
    input  chan_job_t      [NUM_CHANNELS-1:0]                 jobs_i,
    input  store_t         [NUM_CHANNELS-1:0]                 chan_store_i,
    input  store_t         [    NUM_SETS-1:0]                 set_store_i,
    input  set_status_t    [    NUM_SETS-1:0]                 set_status_i,
    input  buffer_t        [    NUM_SETS-1:0][MAX_BURSTS-1:0] set_buffers_i,
    input  logic                                              queue_push_i,
    input  channel_t                                          queue_channel_i,
    input  client_t                                           queue_client_i,
    input  logic           [ NUM_CLIENTS-1:0]                 search_push_i,
    input  search_t                                           search_i,
    output logic                                              first_read_o,
    output logic           [FIRST_ADDR_W-1:0]                 first_addr_o,
    input  first_sample_t                                     first_data_i,
    output logic                                              last_read_o,
    output store_t                                            last_addr_o,
    input  logic                                              last_grant_i,
    input  last_snapshot_t                                    last_data_i,
    output logic                                              job_valid_o,
    input  logic                                              job_ready_i,
    output acq_job_t                                          job_o,
    output flight_t                                           flight_o,
    input  logic                                              charge_valid_i,
    input  client_t                                           charge_client_i,
    input  deficit_t                                          charge_i,
    output deficit_t       [ NUM_CLIENTS-1:0]                 deficit_o,
    output logic                                              set_valid_o,
    output channel_t                                          set_channel_o,
    output job_state_e                                        set_state_o,
    output logic                                              search_done_o,
    output set_index_t                                        search_done_set_o,
    output logic                                              free_valid_o,
    output free_request_t                                     free_o,
    input  logic                                              free_grant_i
);

  localparam int unsigned QUEUE_COUNT_W = $clog2(NUM_CHANNELS + 1);
  localparam int unsigned SEARCH_COUNT_W = $clog2(SEARCH_DEPTH + 1);
  localparam int unsigned BURST_W = $clog2(MAX_BURSTS);

  typedef enum logic [2:0] {
    STEP_IDLE,
    STEP_CHECK,
    STEP_FIRST,
    STEP_LAST,
    STEP_LAST_DATA,
    STEP_OFFER,
    STEP_FREE,
    STEP_DROP
  } step_e;

  step_e step_q;
  client_t last_client_q;
  client_t client_q;
  logic search_q;
  // The search's channel is kept in channel_q
  // verilator lint_off UNUSEDSIGNAL
  search_t search_entry_q;
  // verilator lint_on UNUSEDSIGNAL
  channel_t channel_q;
  store_t store_q;
  logic [BURST_W:0] read_count_q;
  first_sample_t [MAX_BURSTS-1:0] first_q;
  acq_job_t job_q;

  // Deficits, the pending charge and its correction
  // Add the halves side by side and pick the upper half by the lower carry,
  // so the carry does not ripple through the whole deficit
  localparam int unsigned HALF_W = DEFICIT_W / 2;

  function automatic deficit_t split_add(input deficit_t a, input deficit_t b);
    logic [HALF_W:0] low;
    logic [DEFICIT_W-HALF_W-1:0] high;
    logic [DEFICIT_W-HALF_W-1:0] high_carry;
    low = {1'b0, a[HALF_W-1:0]} + {1'b0, b[HALF_W-1:0]};
    high = a[DEFICIT_W-1:HALF_W] + b[DEFICIT_W-1:HALF_W];
    high_carry = a[DEFICIT_W-1:HALF_W] + b[DEFICIT_W-1:HALF_W] + 1'b1;
    return {low[HALF_W] ? high_carry : high, low[HALF_W-1:0]};
  endfunction

  deficit_t [NUM_CLIENTS-1:0] deficit_q;
  deficit_t [NUM_CLIENTS-1:0] deficit_step;
  deficit_t [NUM_CLIENTS-1:0] deficit_sum;
  logic [NUM_CLIENTS-1:0] deficit_clear;
  logic correction_valid_q;
  client_t correction_client_q;
  deficit_t correction_q;
  logic charge_valid_q;
  client_t charge_client_q;
  deficit_t charge_q;

  // Capture and search queues
  logic [NUM_CLIENTS-1:0] capture_push;
  logic [NUM_CLIENTS-1:0] capture_ready;
  logic [NUM_CLIENTS-1:0] capture_valid;
  logic [NUM_CLIENTS-1:0] capture_pop;
  channel_t [NUM_CLIENTS-1:0] capture_head;
  logic [NUM_CLIENTS-1:0][QUEUE_COUNT_W-1:0] capture_count;
  logic [NUM_CLIENTS-1:0] search_ready;
  logic [NUM_CLIENTS-1:0] search_valid;
  logic [NUM_CLIENTS-1:0] search_pop;
  search_t [NUM_CLIENTS-1:0] search_head;
  // Search occupancy is bounded by the per-client count of the set table
  // verilator lint_off UNUSEDSIGNAL
  logic [NUM_CLIENTS-1:0][SEARCH_COUNT_W-1:0] search_count;
  // verilator lint_on UNUSEDSIGNAL

  // Choice, taken from the state of the cycle before
  logic [NUM_CLIENTS-1:0] backlogged;
  // verilator lint_off UNUSEDSIGNAL
  chan_job_t [NUM_CLIENTS-1:0] capture_job;
  // verilator lint_on UNUSEDSIGNAL
  generation_t [NUM_CLIENTS-1:0] capture_generation;
  client_t [NUM_CLIENTS-1:0] capture_owner;
  generation_t [NUM_CLIENTS-1:0] search_generation;
  client_t [NUM_CLIENTS-1:0] search_owner;
  logic [NUM_CLIENTS-1:0] search_moved;
  logic [NUM_CLIENTS-1:0] capture_stale;
  logic [NUM_CLIENTS-1:0] search_stale;
  logic [NUM_CLIENTS-1:0] stale;
  logic [NUM_CLIENTS-1:0] eligible;
  logic [NUM_CLIENTS-1:0] backlogged_q;
  logic [NUM_CLIENTS-1:0] stale_q;
  logic [NUM_CLIENTS-1:0] stale_capture_q;
  logic [NUM_CLIENTS-1:0] eligible_q;
  logic settle_q;
  logic discard;
  logic serve;
  logic start;
  logic replenish;
  client_t pick;
  client_t stale_pick;
  client_t serve_pick;
  logic take_capture;
  logic handed;
  logic charge_apply;
  set_index_t set_index;
  // Dispatch reads the generation, client and buffers of the job only
  // verilator lint_off UNUSEDSIGNAL
  chan_job_t job;
  set_status_t set;
  // verilator lint_on UNUSEDSIGNAL
  // The job's channel as the tables hold it now
  generation_t generation;
  client_t owner;
  // verilator lint_off UNUSEDSIGNAL
  chan_cfg_t cfg;
  // verilator lint_on UNUSEDSIGNAL
  logic current;

  // Generation changes, and whether the job being built moved on
  generation_t [NUM_CHANNELS-1:0] generation_q;
  logic [NUM_CHANNELS-1:0] changed;
  logic entry_moved_q;
  logic moved;

  // See each generation change in the cycle in which it arrives
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      generation_q <= '0;
    end else begin
      generation_q <= chan_generation_i;
    end
  end

  for (genvar n = 0; n < NUM_CHANNELS; n++) begin : g_changed
    assign changed[n] = chan_generation_i[n] != generation_q[n];
  end

  // Queue finished collections and searches per client
  for (genvar c = 0; c < NUM_CLIENTS; c++) begin : g_queue
    assign capture_push[c] = queue_push_i && queue_client_i == client_t'(c);
    assign capture_pop[c]  = start && pick == client_t'(c) && take_capture;
    assign search_pop[c]   = start && pick == client_t'(c) && !take_capture;

    ctr_fifo #(
        .WIDTH($bits(channel_t)),
        .DEPTH(NUM_CHANNELS)
    ) u_captures (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .push_valid_i(capture_push[c]),
        .push_ready_o(capture_ready[c]),
        .push_data_i (queue_channel_i),
        .pop_valid_o (capture_valid[c]),
        .pop_ready_i (capture_pop[c]),
        .pop_data_o  (capture_head[c]),
        .count_o     (capture_count[c])
    );

    ctr_fifo #(
        .WIDTH($bits(search_t)),
        .DEPTH(SEARCH_DEPTH)
    ) u_searches (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .push_valid_i(search_push_i[c]),
        .push_ready_o(search_ready[c]),
        .push_data_i (search_i),
        .pop_valid_o (search_valid[c]),
        .pop_ready_i (search_pop[c]),
        .pop_data_o  (search_head[c]),
        .count_o     (search_count[c])
    );

    // Flag queued searches whose channel changed generation
    ctr_sched_moved #(
        .DEPTH(SEARCH_DEPTH)
    ) u_searches_moved (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .changed_i     (changed),
        .push_i        (search_push_i[c] && search_ready[c]),
        .push_channel_i(search_i.channel),
        .pop_i         (search_pop[c] && search_valid[c]),
        .head_moved_o  (search_moved[c])
    );

    // Find heads whose channel moved on, captures ahead of searches
    assign backlogged[c] = capture_valid[c] || search_valid[c];
    assign capture_job[c] = jobs_i[channel_entry(capture_head[c])];
    assign capture_generation[c] = chan_generation_i[channel_entry(capture_head[c])];
    assign capture_owner[c] = chan_owner_i[channel_entry(capture_head[c])];
    assign search_generation[c] = chan_generation_i[channel_entry(search_head[c].channel)];
    assign search_owner[c] = chan_owner_i[channel_entry(search_head[c].channel)];
    assign capture_stale[c] = capture_job[c].generation != capture_generation[c] ||
        capture_job[c].moved || capture_owner[c] != client_t'(c);
    assign search_stale[c] = search_head[c].generation != search_generation[c] ||
        search_moved[c] || search_owner[c] != client_t'(c);
    assign stale[c] = capture_valid[c] ? capture_stale[c] : (search_valid[c] && search_stale[c]);
    assign eligible[c] = backlogged[c] && !stale[c] && deficit_q[c] > 0;
  end

  // Register the heads' state for the choice. A pop or a deficit change
  // blocks the next cycle's choice, so the registered state is never stale.
  // A push is not blocked, so a discard pops the queue whose head was found
  // stale, and not a capture job that arrived behind a stale search.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      backlogged_q <= '0;
      stale_q <= '0;
      stale_capture_q <= '0;
      eligible_q <= '0;
      settle_q <= 1'b0;
    end else begin
      backlogged_q <= backlogged;
      stale_q <= stale;
      stale_capture_q <= capture_valid;
      eligible_q <= eligible;
      settle_q <= start || replenish || correction_valid_q || charge_valid_q;
    end
  end

  // Discard stale heads first, then serve the next client with credit
  always_comb begin
    stale_pick = '0;
    for (int c = NUM_CLIENTS - 1; c >= 0; c--) begin
      if (stale_q[c]) begin
        stale_pick = client_t'(c);
      end
    end
    serve_pick = last_client_q;
    for (int unsigned step = NUM_CLIENTS; step >= 1; step--) begin
      if (eligible_q[client_t'(last_client_q+client_t'(step))]) begin
        serve_pick = client_t'(last_client_q + client_t'(step));
      end
    end
  end

  assign discard = |stale_q;
  assign serve = job_ready_i && (|eligible_q) && !correction_valid_q && !charge_valid_q;
  assign start = step_q == STEP_IDLE && !settle_q && (discard || serve);
  assign pick = discard ? stale_pick : serve_pick;
  assign take_capture = discard ? stale_capture_q[stale_pick] : capture_valid[serve_pick];
  assign replenish = step_q == STEP_IDLE && !settle_q && !correction_valid_q && !charge_valid_q &&
      !discard && (|backlogged_q) && !(|eligible_q);
  assign handed = step_q == STEP_OFFER && job_ready_i;
  assign charge_apply = charge_valid_q &&
      !(correction_valid_q && correction_client_q == charge_client_q);

  // Pick each client's deficit change, at most one a cycle
  always_comb begin
    for (int unsigned c = 0; c < NUM_CLIENTS; c++) begin
      deficit_step[c]  = '0;
      deficit_clear[c] = 1'b0;
      if (correction_valid_q && correction_client_q == client_t'(c)) begin
        deficit_step[c] = correction_q;
      end else if (charge_apply && charge_client_q == client_t'(c)) begin
        deficit_step[c] = charge_q;
      end else if (replenish && backlogged_q[c]) begin
        deficit_step[c] = deficit_t'({client_weight_i[c], QUANTUM_LOG2'(0)});
      end else if (step_q == STEP_IDLE && !backlogged[c] && deficit_q[c] > 0) begin
        deficit_clear[c] = 1'b1;
      end
      deficit_sum[c] = split_add(deficit_q[c], deficit_step[c]);
    end
  end

  // Charge each job its estimate a cycle after hand-over and correct it by
  // the reported cycles when the result returns. The charge is kept negated,
  // so every change is an add.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      deficit_q <= '0;
      correction_valid_q <= 1'b0;
      correction_client_q <= '0;
      correction_q <= '0;
      charge_valid_q <= 1'b0;
      charge_client_q <= '0;
      charge_q <= '0;
    end else begin
      if (charge_valid_i) begin
        correction_valid_q  <= 1'b1;
        correction_client_q <= charge_client_i;
        correction_q        <= charge_i;
      end else begin
        correction_valid_q <= 1'b0;
      end

      if (handed) begin
        charge_valid_q  <= 1'b1;
        charge_client_q <= client_q;
        charge_q        <= -deficit_t'(job_estimate(job_q.guard_rows));
      end else if (charge_apply) begin
        charge_valid_q <= 1'b0;
      end

      for (int unsigned c = 0; c < NUM_CLIENTS; c++) begin
        if (deficit_clear[c]) begin
          deficit_q[c] <= '0;
        end else begin
          deficit_q[c] <= deficit_sum[c];
        end
      end
    end
  end

  assign set_index = {client_q, search_entry_q.set};
  assign set = set_status_i[set_index];
  assign job = jobs_i[channel_entry(channel_q)];
  assign generation = chan_generation_i[channel_entry(channel_q)];
  assign owner = chan_owner_i[channel_entry(channel_q)];
  assign cfg = chan_cfg_i[channel_entry(channel_q)];
  assign moved = search_q ? entry_moved_q : job.moved;
  assign current = !moved && (search_q ?
      (search_entry_q.generation == generation && owner == client_q && set.state == SET_HELD &&
       cfg.corr.decim == set.decim) :
      (job.generation == generation && owner == client_q));

  // Build the job from the kept snapshots
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_q <= STEP_IDLE;
      last_client_q <= client_t'(NUM_CLIENTS - 1);
      client_q <= '0;
      search_q <= 1'b0;
      search_entry_q <= '0;
      entry_moved_q <= 1'b0;
      channel_q <= '0;
      store_q <= '0;
      read_count_q <= '0;
      first_q <= '0;
      job_q <= '0;
    end else begin
      if (changed[channel_entry(channel_q)]) begin
        entry_moved_q <= 1'b1;
      end

      unique case (step_q)
        STEP_IDLE: begin
          if (start) begin
            if (!discard) begin
              last_client_q <= pick;
            end
            client_q <= pick;
            search_q <= !take_capture;
            // Clear the entry for a capture job. The search queue's storage is not
            // reset, and the entry's set is reported in SET_RESULT.
            search_entry_q <= take_capture ? '0 : search_head[pick];
            entry_moved_q <= !take_capture && search_moved[pick];
            channel_q <= take_capture ? capture_head[pick] : search_head[pick].channel;
            step_q <= STEP_CHECK;
          end
        end

        // Drop a job whose channel moved on
        STEP_CHECK: begin
          read_count_q <= '0;
          store_q <= search_q ? set_store_i[set_index] : chan_store_i[channel_entry(channel_q)];
          if (current) begin
            step_q <= STEP_FIRST;
          end else begin
            step_q <= search_q ? STEP_DROP : STEP_FREE;
          end
        end

        // Read one first sample time a cycle, the data a cycle later
        STEP_FIRST: begin
          read_count_q <= read_count_q + 1'b1;
          if (read_count_q != '0) begin
            first_q[read_count_q-1] <= (read_count_q <= (BURST_W + 1)'(job_o.bursts)) ?
                first_data_i : '0;
          end
          if (read_count_q == (BURST_W + 1)'(MAX_BURSTS)) begin
            step_q <= STEP_LAST;
          end
        end

        STEP_LAST: begin
          if (last_grant_i) begin
            step_q <= STEP_LAST_DATA;
          end
        end

        // Take preamble, rate centre and search settings from the search
        STEP_LAST_DATA: begin
          for (int unsigned k = 0; k < MAX_BURSTS; k++) begin
            job_q.first_time[k]  <= first_q[k].sample;
            job_q.grid_offset[k] <= first_q[k].grid_offset;
          end
          job_q.last_nco <= last_data_i.close.nco;
          job_q.last_close <= last_data_i.close.close_time;
          job_q.cfg <= last_data_i.close.window.cfg;
          job_q.guard_rows <= last_data_i.guard_rows;
          job_q.centre_freq <= last_data_i.centre_freq;
          job_q.centre_rate <= last_data_i.centre_rate;
          job_q.hypotheses <= cfg.hypotheses;
          job_q.cfar <= cfg.cfar;
          job_q.verify_count <= cfg.verify_count;
          if (search_q) begin
            job_q.cfg.preamble <= cfg.corr.preamble;
            job_q.cfg.preamble_len <= cfg.corr.preamble_len;
            job_q.centre_rate <= search_entry_q.rate;
          end
          step_q <= STEP_OFFER;
        end

        STEP_OFFER: begin
          if (job_ready_i) begin
            step_q <= STEP_IDLE;
          end
        end

        STEP_FREE: begin
          if (free_grant_i) begin
            step_q <= STEP_IDLE;
          end
        end

        STEP_DROP: begin
          step_q <= STEP_IDLE;
        end

        default: step_q <= STEP_IDLE;
      endcase

      // Fix the job's identity and buffers once it is current
      if (step_q == STEP_CHECK) begin
        job_q <= '0;
        job_q.channel <= channel_q;
        job_q.client <= client_q;
        job_q.generation <= search_q ? search_entry_q.generation : job.generation;
        job_q.bursts <= search_q ? set.bursts : job.bursts;
        for (int unsigned k = 0; k < MAX_BURSTS; k++) begin
          if (search_q) begin
            job_q.buffer[k] <= (3'(k) < set.bursts) ? set_buffers_i[set_index][k] : '0;
          end else begin
            job_q.buffer[k] <= (3'(k) < job.bursts) ? job.buffer[k] : '0;
          end
        end
      end
    end
  end

  assign first_read_o = step_q == STEP_FIRST && read_count_q < (BURST_W + 1)'(MAX_BURSTS);
  assign first_addr_o = {store_q, BURST_W'(read_count_q)};

  assign last_read_o = step_q == STEP_LAST;
  assign last_addr_o = store_q;

  assign job_valid_o = step_q == STEP_OFFER;
  assign job_o = job_q;
  assign flight_o.search = search_q;
  assign flight_o.set = set_index;
  assign flight_o.store = store_q;
  assign flight_o.channel = channel_q;
  assign flight_o.moved = moved || changed[channel_entry(channel_q)];
  assign deficit_o = deficit_q;

  // Mark a capture job running, or idle once a stale one is freed
  assign set_valid_o = !search_q && ((step_q == STEP_OFFER && job_ready_i) ||
                                     (step_q == STEP_FREE && free_grant_i));
  assign set_channel_o = channel_q;
  assign set_state_o = (step_q == STEP_OFFER) ? JOB_RUNNING : JOB_IDLE;

  assign search_done_o = step_q == STEP_DROP;
  assign search_done_set_o = set_index;

  assign free_valid_o = step_q == STEP_FREE;
  assign free_o.buffer = job.buffer;
  assign free_o.count = job.bursts;

  // Check the queues, the job and the deficits
  // verilator lint_off SYNCASYNCNET
  `CTR_ASSERT(CaptureQueueNeverFull, !queue_push_i || capture_ready[queue_client_i])
  `CTR_ASSERT(SearchQueueNeverFull, (search_push_i & ~search_ready) == '0)
  `CTR_ASSERT(DispatchQueuedJob, step_q != STEP_CHECK || search_q || job.state == JOB_QUEUED)
  `CTR_ASSERT(
      QueuesHoldEveryChannelOnce,
      32'(capture_count[0]) + 32'(capture_count[1]) + 32'(capture_count[2]) + 32'(capture_count[3]) <= NUM_CHANNELS)
  `CTR_ASSERT(ServeOnlyWithCredit, !(start && !discard) || deficit_q[pick] > 0)
  `CTR_ASSERT(
      DiscardOnlyStaleHead,
      !(start && discard) || (take_capture ? capture_valid[pick] && capture_stale[pick] : search_valid[pick] && search_stale[pick]))
  `CTR_ASSERT(OneChargeAtATime, !(handed && charge_valid_q))
  `CTR_ASSERT_HANDSHAKE(JobStable, job_valid_o, job_ready_i, job_o)
  `CTR_ASSERT_HANDSHAKE(FreeStable, free_valid_o, free_grant_i, free_o)
  // verilator lint_on SYNCASYNCNET

endmodule
