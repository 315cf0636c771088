// Scheduler definitions

package ctr_sched_pkg;

  import ctr_pkg::*;

  // Job state of a channel
  typedef enum logic [2:0] {
    JOB_IDLE       = 3'd0,
    JOB_COLLECTING = 3'd1,
    JOB_QUEUED     = 3'd2,
    JOB_RUNNING    = 3'd3,
    JOB_VERIFYING  = 3'd4
  } job_state_e;

  // Job of one channel
  typedef struct packed {
    job_state_e               state;
    generation_t              generation;
    client_t                  client;
    logic [2:0]               bursts;
    logic [1:0]               burst;
    buffer_t [MAX_BURSTS-1:0] buffer;
    logic                     capturing;
    sample_time_t             last_start;
  } chan_job_t;

  // Last snapshot of a collection, kept for dispatch and verification
  typedef struct packed {
    close_event_t       close;
    logic signed [31:0] centre_freq;
    logic signed [31:0] centre_rate;
  } last_snapshot_t;

  // Buffers to return to the pool
  typedef struct packed {
    buffer_t [MAX_BURSTS-1:0] buffer;
    logic [2:0]               count;
  } free_request_t;

  // Rate step of one hypothesis, 50 Hz/s in rate-word LSBs
  localparam int unsigned RATE_STEP = 1_166_016;

  // Samples in one second, the longest gap between snapshots of a job
  localparam int unsigned SNAPSHOT_GAP_MAX = 28_125_000;

  // Snapshot length beyond the guard rows
  localparam int unsigned SNAPSHOT_BASE_LEN = MAX_OFFSETS + PREAMBLE_SPAN - 1;

endpackage
