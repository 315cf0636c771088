// Scheduler definitions

package ctr_sched_pkg;

  import ctr_pkg::*;

  // Retained snapshot sets
  localparam int unsigned SETS_PER_CLIENT = 4;
  localparam int unsigned NUM_SETS = NUM_CLIENTS * SETS_PER_CLIENT;
  localparam int unsigned SEARCH_DEPTH = 8;

  // Snapshot stores, one per channel and one per set
  localparam int unsigned NUM_STORES = NUM_CHANNELS + NUM_SETS;
  localparam int unsigned STORE_W = $clog2(NUM_STORES);

  // Deficit round robin
  localparam int unsigned QUANTUM_LOG2 = 11;
  localparam int unsigned DEFICIT_W = 22;

  typedef logic [$clog2(NUM_ACQ_SLOTS)-1:0] acq_slot_t;
  typedef logic [$clog2(SETS_PER_CLIENT)-1:0] set_id_t;
  typedef logic [$clog2(NUM_SETS)-1:0] set_index_t;
  typedef logic [STORE_W-1:0] store_t;
  typedef logic [$clog2(SEARCH_DEPTH+1)-1:0] search_count_t;
  typedef logic signed [DEFICIT_W-1:0] deficit_t;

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
    acq_slot_t                slot;
    logic [2:0]               bursts;
    logic [1:0]               burst;
    buffer_t [MAX_BURSTS-1:0] buffer;
    logic                     capturing;
    logic                     moved;
    sample_time_t             last_start;
  } chan_job_t;

  // Last snapshot of a collection, kept for dispatch and verification
  typedef struct packed {
    close_event_t       close;
    logic [5:0]         guard_rows;
    logic signed [31:0] centre_freq;
    logic signed [31:0] centre_rate;
  } last_snapshot_t;

  // Buffers to return to the pool
  typedef struct packed {
    buffer_t [MAX_BURSTS-1:0] buffer;
    logic [2:0]               count;
  } free_request_t;

  // State of a retained set
  typedef enum logic [1:0] {
    SET_FREE      = 2'd0,
    SET_ARMED     = 2'd1,
    SET_HELD      = 2'd2,
    SET_RELEASING = 2'd3
  } set_state_e;

  // Set command from a client page
  typedef enum logic [1:0] {
    SET_OP_NONE    = 2'd0,
    SET_OP_RETAIN  = 2'd1,
    SET_OP_SEARCH  = 2'd2,
    SET_OP_RELEASE = 2'd3
  } set_op_e;

  typedef struct packed {
    set_op_e            op;
    client_t            client;
    set_id_t            set;
    channel_t           channel;
    logic signed [31:0] rate;
  } set_cmd_t;

  // Set state for the register checks
  typedef struct packed {
    set_state_e    state;
    channel_t      channel;
    logic [2:0]    bursts;
    decim_t        decim;
    search_count_t searches;
  } set_status_t;

  // Queued search over a retained set
  typedef struct packed {
    set_id_t            set;
    channel_t           channel;
    generation_t        generation;
    logic signed [31:0] rate;
  } search_t;

  // First sample of a kept snapshot and its distance from the asked start
  typedef struct packed {
    grid_offset_t grid_offset;
    sample_time_t sample;
  } first_sample_t;

  // Job inside the engine, in dispatch order
  typedef struct packed {
    logic       search;
    set_index_t set;
    store_t     store;
    channel_t   channel;
    logic       moved;
  } flight_t;

  // Rate step of one hypothesis, 50 Hz/s in rate-word LSBs
  localparam int unsigned RATE_STEP = 1_166_016;

  // Samples in one second, the longest gap between snapshots of a job
  localparam int unsigned SNAPSHOT_GAP_MAX = 28_125_000;

  // Snapshot length beyond the guard rows
  localparam int unsigned SNAPSHOT_BASE_LEN = MAX_OFFSETS + PREAMBLE_SPAN - 1;

  // Keep a channel number inside the 24-entry tables. Numbers from 24 up never
  // reach the scheduler, and the guard makes every table read provably in range.
  function automatic channel_t channel_entry(input channel_t channel);
    return (channel < channel_t'(NUM_CHANNELS)) ? channel : '0;
  endfunction

  // Engine cycles expected for a job, corrected by the reported cycles
  function automatic logic [19:0] job_estimate(input logic [5:0] guard);
    logic [8:0] rows;
    rows = 9'(MAP_ROWS) + {2'b0, guard, 1'b0};
    return {3'b0, rows, 8'b0};
  endfunction

endpackage
