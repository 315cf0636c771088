// Scheduler job queues and dispatch

`include "ctr_assert.svh"

module ctr_sched_dispatch
  import ctr_pkg::*;
  import ctr_sched_pkg::*;
#(
    parameter bit COMBINE_EN = 1'b1,
    localparam int unsigned FIRST_ADDR_W = $clog2(NUM_CHANNELS * MAX_BURSTS)
) (
    input  logic                              clk_i,
    input  logic                              rst_ni,
    input  chan_cfg_t      [NUM_CHANNELS-1:0] chan_cfg_i,
    input  generation_t    [NUM_CHANNELS-1:0] chan_generation_i,
    input  chan_job_t      [NUM_CHANNELS-1:0] jobs_i,
    input  logic                              queue_push_i,
    input  channel_t                          queue_channel_i,
    input  client_t                           queue_client_i,
    output logic                              first_read_o,
    output logic           [FIRST_ADDR_W-1:0] first_addr_o,
    input  sample_time_t                      first_data_i,
    output logic                              last_read_o,
    output channel_t                          last_addr_o,
    input  logic                              last_grant_i,
    input  last_snapshot_t                    last_data_i,
    output logic                              job_valid_o,
    input  logic                              job_ready_i,
    output acq_job_t                          job_o,
    output logic                              set_valid_o,
    output channel_t                          set_channel_o,
    output job_state_e                        set_state_o,
    output logic                              free_valid_o,
    output free_request_t                     free_o,
    input  logic                              free_grant_i
);

  localparam int unsigned QUEUE_COUNT_W = $clog2(NUM_CHANNELS + 1);
  localparam int unsigned BURST_W = $clog2(MAX_BURSTS);

  typedef enum logic [2:0] {
    STEP_IDLE,
    STEP_CHECK,
    STEP_FIRST,
    STEP_LAST,
    STEP_LAST_DATA,
    STEP_OFFER,
    STEP_FREE
  } step_e;

  step_e step_q;
  client_t last_client_q;
  channel_t channel_q;
  logic [BURST_W:0] read_count_q;
  sample_time_t [MAX_BURSTS-1:0] first_q;
  acq_job_t job_q;

  logic [NUM_CLIENTS-1:0] queue_push;
  logic [NUM_CLIENTS-1:0] queue_ready;
  logic [NUM_CLIENTS-1:0] queue_valid;
  logic [NUM_CLIENTS-1:0] queue_pop;
  channel_t [NUM_CLIENTS-1:0] queue_head;
  logic [NUM_CLIENTS-1:0][QUEUE_COUNT_W-1:0] queue_count;

  client_t pick;
  logic start;
  // Dispatch reads the generation, client and buffers of the job only
  // verilator lint_off UNUSEDSIGNAL
  chan_job_t job;
  // verilator lint_on UNUSEDSIGNAL

  // Queue finished collections per client
  for (genvar c = 0; c < NUM_CLIENTS; c++) begin : g_queue
    assign queue_push[c] = queue_push_i && queue_client_i == client_t'(c);
    assign queue_pop[c]  = start && pick == client_t'(c);

    ctr_fifo #(
        .WIDTH($bits(channel_t)),
        .DEPTH(NUM_CHANNELS)
    ) u_queue (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .push_valid_i(queue_push[c]),
        .push_ready_o(queue_ready[c]),
        .push_data_i (queue_channel_i),
        .pop_valid_o (queue_valid[c]),
        .pop_ready_i (queue_pop[c]),
        .pop_data_o  (queue_head[c]),
        .count_o     (queue_count[c])
    );
  end

  // Serve the client after the one served last
  // The deficit counters of the weighted scheme replace this choice only, so
  // the rest of the dispatch stays as it is.
  always_comb begin
    pick = last_client_q;
    for (int unsigned step = NUM_CLIENTS; step >= 1; step--) begin
      if (queue_valid[client_t'(last_client_q+client_t'(step))]) begin
        pick = client_t'(last_client_q + client_t'(step));
      end
    end
  end

  assign start = step_q == STEP_IDLE && job_ready_i && (|queue_valid);
  assign job   = jobs_i[channel_q];

  // Build the job from the kept snapshots
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_q <= STEP_IDLE;
      last_client_q <= client_t'(NUM_CLIENTS - 1);
      channel_q <= '0;
      read_count_q <= '0;
      first_q <= '0;
      job_q <= '0;
    end else begin
      unique case (step_q)
        STEP_IDLE: begin
          if (start) begin
            last_client_q <= pick;
            channel_q <= queue_head[pick];
            step_q <= STEP_CHECK;
          end
        end

        // Drop a job whose channel moved on
        STEP_CHECK: begin
          read_count_q <= '0;
          step_q <= (job.generation == chan_generation_i[channel_q]) ? STEP_FIRST : STEP_FREE;
        end

        // Read one first sample time a cycle, the data a cycle later
        STEP_FIRST: begin
          read_count_q <= read_count_q + 1'b1;
          if (read_count_q != '0) begin
            first_q[read_count_q-1] <= (read_count_q <= (BURST_W + 1)'(job.bursts)) ?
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

        STEP_LAST_DATA: begin
          job_q <= '0;
          job_q.channel <= channel_q;
          job_q.client <= job.client;
          job_q.generation <= job.generation;
          job_q.bursts <= job.bursts;
          for (int unsigned k = 0; k < MAX_BURSTS; k++) begin
            job_q.buffer[k] <= (3'(k) < job.bursts) ? job.buffer[k] : '0;
          end
          job_q.first_time <= first_q;
          job_q.last_nco <= last_data_i.close.nco;
          job_q.last_close <= last_data_i.close.close_time;
          job_q.cfg <= last_data_i.close.window.cfg;
          job_q.guard_rows <= COMBINE_EN ? guard_rows(last_data_i.close.window.cfg.decim) : 6'd0;
          job_q.centre_freq <= last_data_i.centre_freq;
          job_q.centre_rate <= last_data_i.centre_rate;
          job_q.hypotheses <= chan_cfg_i[channel_q].hypotheses;
          job_q.cfar <= chan_cfg_i[channel_q].cfar;
          job_q.verify_count <= chan_cfg_i[channel_q].verify_count;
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

        default: step_q <= STEP_IDLE;
      endcase
    end
  end

  assign first_read_o = step_q == STEP_FIRST && read_count_q < (BURST_W + 1)'(MAX_BURSTS);
  assign first_addr_o = {channel_q, BURST_W'(read_count_q)};

  assign last_read_o = step_q == STEP_LAST;
  assign last_addr_o = channel_q;

  assign job_valid_o = step_q == STEP_OFFER;
  assign job_o = job_q;

  // Mark the job running, or idle once a stale one is freed
  assign set_valid_o = (step_q == STEP_OFFER && job_ready_i) ||
      (step_q == STEP_FREE && free_grant_i);
  assign set_channel_o = channel_q;
  assign set_state_o = (step_q == STEP_OFFER) ? JOB_RUNNING : JOB_IDLE;

  assign free_valid_o = step_q == STEP_FREE;
  assign free_o.buffer = job.buffer;
  assign free_o.count = job.bursts;

  // Check the queues and the job
  // verilator lint_off SYNCASYNCNET
  `CTR_ASSERT(QueueNeverFull, queue_push_i |-> queue_ready[queue_client_i])
  `CTR_ASSERT(DispatchQueuedJob, step_q == STEP_CHECK |-> job.state == JOB_QUEUED)
  `CTR_ASSERT(
      QueuesHoldEveryChannelOnce,
      32'(queue_count[0]) + 32'(queue_count[1]) + 32'(queue_count[2]) + 32'(queue_count[3]) <= NUM_CHANNELS)
  `CTR_ASSERT_HANDSHAKE(JobStable, job_valid_o, job_ready_i, job_o)
  `CTR_ASSERT_HANDSHAKE(FreeStable, free_valid_o, free_grant_i, free_o)
  // verilator lint_on SYNCASYNCNET

endmodule
