// Cetara-NAV shared definitions

package ctr_pkg;

  // Block dimensions
  localparam int unsigned NUM_CHANNELS = 24;
  localparam int unsigned NUM_SLOTS = 32;
  localparam int unsigned NUM_LANES = 2;
  localparam int unsigned SLOTS_PER_LANE = 16;
  localparam int unsigned NUM_ACQ_SLOTS = NUM_SLOTS - NUM_CHANNELS;
  localparam int unsigned FIRST_ACQ_SLOT = NUM_CHANNELS;
  localparam int unsigned NUM_CLIENTS = 4;
  localparam int unsigned CYCLES_PER_SAMPLE = 16;

  // Time base
  localparam int unsigned TIME_W = 48;
  localparam int unsigned TOA_FRAC_W = 6;
  localparam int unsigned TOA_W = TIME_W + TOA_FRAC_W;
  localparam int unsigned UPDATE_EPOCH = 4096;
  localparam int unsigned PERIOD_MIN = 32768;
  localparam int unsigned PERIOD_MAX = 28_124_000;

  // Channelizer
  localparam int unsigned IN_W = 12;
  localparam int unsigned SAMPLE_W = 16;
  localparam int unsigned DECIM_W = 9;
  localparam int unsigned DECIM_MIN = 64;
  localparam int unsigned DECIM_MAX = 256;
  localparam int unsigned FIR_TAPS = 31;
  localparam int unsigned SAMPLES_PER_SYMBOL = 4;

  // Window memory
  localparam int unsigned NUM_BUFFERS = 88;
  localparam int unsigned NUM_TRACK_BUFFERS = NUM_CHANNELS;
  localparam int unsigned NUM_POOL_BUFFERS = NUM_BUFFERS - NUM_TRACK_BUFFERS;
  localparam int unsigned BUFFER_SAMPLES = 392;
  localparam int unsigned BUFFER_WORDS = BUFFER_SAMPLES / 2;
  localparam int unsigned WMEM_WORDS = NUM_BUFFERS * BUFFER_WORDS;
  localparam int unsigned WMEM_ADDR_W = 15;
  localparam int unsigned WMEM_DATA_W = 64;
  localparam int unsigned WINDOW_LEN_W = 9;

  // Correlation and search geometry
  localparam int unsigned MAX_OFFSETS = 64;
  localparam int unsigned MIN_OFFSETS = 10;
  localparam int unsigned PREAMBLE_SPAN = 256;
  localparam int unsigned PREAMBLE_MIN = 32;
  localparam int unsigned PREAMBLE_MAX = 64;
  localparam int unsigned SEGMENTS = 16;
  localparam int unsigned SEGMENT_LEN = 16;
  localparam int unsigned MAP_ROWS = 64;
  localparam int unsigned MAP_BINS = 256;
  localparam int unsigned MAX_GUARD_ROWS = 36;
  localparam int unsigned GUARD_SHIFT = 2250;
  localparam int unsigned MAX_BURSTS = 4;
  localparam int unsigned MAX_HYPOTHESES = 17;
  localparam int unsigned MAX_PEAKS = 8;
  localparam int unsigned MAX_VERIFY = 4;
  localparam int unsigned CFAR_REF_LOG2_MAX = 6;
  localparam int unsigned CORR_JOB_CYCLES = 2048;

  // DMA
  localparam int unsigned RECORD_BYTES = 32;
  localparam int unsigned RECORD_BEATS = 4;
  localparam int unsigned RECORD_QUEUE_DEPTH = 24;
  localparam int unsigned MAX_OUTSTANDING = 4;
  localparam int unsigned AXI_ADDR_W = 40;
  localparam int unsigned AXI_DATA_W = 64;
  localparam int unsigned AXI_ID_W = 2;
  localparam int unsigned RING_SIZE_LOG2_MIN = 4;
  localparam int unsigned RING_SIZE_LOG2_MAX = 16;

  // APB
  localparam int unsigned APB_ADDR_W = 16;
  localparam int unsigned APB_DATA_W = 32;
  localparam logic [31:0] BLOCK_ID = 32'h4354_4E31;

  // Identifiers
  typedef logic [TIME_W-1:0] sample_time_t;
  typedef logic [TOA_W-1:0] toa_t;
  typedef logic [4:0] channel_t;
  typedef logic [4:0] slot_t;
  typedef logic [6:0] buffer_t;
  typedef logic [1:0] client_t;
  typedef logic [3:0] generation_t;
  typedef logic [31:0] seq_t;
  typedef logic [DECIM_W-1:0] decim_t;
  typedef logic [WINDOW_LEN_W-1:0] window_len_t;
  typedef logic [WMEM_ADDR_W-1:0] wmem_addr_t;
  typedef logic [WMEM_DATA_W-1:0] wmem_data_t;
  typedef logic [7:0] grid_offset_t;

  // Lock state of a channel
  typedef enum logic [1:0] {
    LOCK_ACQUIRING = 2'd0,
    LOCK_PULL_IN   = 2'd1,
    LOCK_TRACKING  = 2'd2,
    LOCK_COASTING  = 2'd3
  } lock_state_e;

  // Why a record holds no measurement
  typedef enum logic [2:0] {
    MISS_NONE        = 3'd0,
    MISS_ACQUIRING   = 3'd1,
    MISS_LOW_CN0     = 3'd2,
    MISS_EDGE        = 3'd3,
    MISS_ABORTED     = 3'd4,
    MISS_NOT_SETTLED = 3'd5
  } miss_reason_e;

  // What a window does with its samples
  typedef enum logic [1:0] {
    WIN_TRACK    = 2'd0,
    WIN_EMPTY    = 2'd1,
    WIN_SNAPSHOT = 2'd2
  } window_kind_e;

  // Correlator outcome
  typedef enum logic [2:0] {
    CORR_OK        = 3'd0,
    CORR_EDGE      = 3'd1,
    CORR_EMPTY     = 3'd2,
    CORR_ABORTED   = 3'd3,
    CORR_UNSETTLED = 3'd4
  } corr_status_e;

  // Complex samples, I in the low half
  typedef struct packed {
    logic signed [IN_W-1:0] q;
    logic signed [IN_W-1:0] i;
  } iq_in_t;

  typedef struct packed {
    logic signed [SAMPLE_W-1:0] q;
    logic signed [SAMPLE_W-1:0] i;
  } iq_t;

  // NCO state that mixed input sample `sample_time`
  typedef struct packed {
    sample_time_t       sample_time;
    logic [31:0]        phase;
    logic [31:0]        cycles;
    logic signed [31:0] freq;
    logic signed [31:0] rate;
  } nco_latch_t;

  // Decimated slot output
  typedef struct packed {
    slot_t        slot;
    iq_t sample;
    sample_time_t stamp;
    nco_latch_t   nco;
  } dec_sample_t;

  // NCO retune, applied from input sample `epoch` on
  typedef struct packed {
    slot_t              slot;
    sample_time_t       epoch;
    logic signed [31:0] freq;
    logic signed [31:0] rate;
    decim_t             decim;
  } nco_update_t;

  // Per-window correlation settings, frozen when the window opens
  typedef struct packed {
    logic [63:0] preamble;
    logic [6:0]  preamble_len;
    decim_t      decim;
    logic [6:0]  offsets;
  } corr_cfg_t;

  // Window descriptor
  typedef struct packed {
    slot_t        slot;
    channel_t     channel;
    client_t      client;
    generation_t  generation;
    seq_t         seq;
    window_kind_e kind;
    buffer_t      buffer;
    logic [1:0]   burst;
    sample_time_t start;
    window_len_t  length;
    corr_cfg_t    cfg;
  } window_desc_t;

  // Window close event
  typedef struct packed {
    window_desc_t window;
    logic         aborted;
    logic         unsettled;
    sample_time_t first_time;
    sample_time_t close_time;
    nco_latch_t   nco;
  } close_event_t;

  // Correlator job: a tracking window or the verification of a peak
  typedef struct packed {
    close_event_t close;
    logic         verify;
    logic [7:0]   bin;
    logic [8:0]   first_row;
  } corr_job_t;

  // Correlator result
  typedef struct packed {
    close_event_t       close;
    logic               verify;
    logic [7:0]         bin;
    corr_status_e       status;
    logic [5:0]         peak_offset;
    toa_t               toa;
    logic signed [31:0] resid_freq;
    logic [15:0]        angle;
    logic [15:0]        cn0;
  } corr_result_t;

  // CFAR settings
  typedef struct packed {
    logic [2:0]  guard;
    logic [2:0]  ref_log2;
    logic [15:0] threshold;
  } cfar_cfg_t;

  // Acquisition job
  typedef struct packed {
    channel_t                      channel;
    client_t                       client;
    generation_t                   generation;
    logic [2:0]                    bursts;
    buffer_t [MAX_BURSTS-1:0]      buffer;
    sample_time_t [MAX_BURSTS-1:0] first_time;
    grid_offset_t [MAX_BURSTS-1:0] grid_offset;
    nco_latch_t                    last_nco;
    sample_time_t                  last_close;
    corr_cfg_t                     cfg;
    logic [5:0]                    guard_rows;
    logic signed [31:0]            centre_freq;
    logic signed [31:0]            centre_rate;
    logic [4:0]                    hypotheses;
    cfar_cfg_t                     cfar;
    logic [2:0]                    verify_count;
  } acq_job_t;

  // Detection
  typedef struct packed {
    logic [5:0]  row;
    logic [7:0]  bin;
    logic [4:0]  hypothesis;
    logic [31:0] value;
    logic [31:0] noise;
  } peak_t;

  // Engine result
  typedef struct packed {
    acq_job_t              job;
    logic [3:0]            count;
    peak_t [MAX_PEAKS-1:0] peaks;
    logic [19:0]           cycles;
  } acq_result_t;

  // Verified acquisition passed to the tracking bank
  typedef struct packed {
    channel_t           channel;
    generation_t        generation;
    sample_time_t       handoff_time;
    toa_t               toa;
    logic signed [31:0] freq;
    logic signed [31:0] rate;
    logic [15:0]        cn0;
  } handoff_t;

  // Tracking bank answer to a hand-off
  typedef struct packed {
    channel_t channel;
    logic     accepted;
    seq_t     seq;
  } handoff_ack_t;

  // Window of an acquiring channel, offered to the scheduler
  typedef struct packed {
    window_desc_t       window;
    logic signed [31:0] centre_freq;
    logic signed [31:0] centre_rate;
  } acq_window_t;

  // Acquisition outcome for the owning client's page
  typedef struct packed {
    client_t               client;
    channel_t              channel;
    generation_t           generation;
    logic                  found;
    seq_t                  handoff_seq;
    logic [15:0]           cn0;
    logic [3:0]            count;
    peak_t [MAX_PEAKS-1:0] peaks;
  } acq_report_t;

  // Measurement record, word 0 in the low 64 bits
  typedef struct packed {
    logic [15:0]        reserved;
    logic [7:0]         misses;
    logic [7:0]         flags;
    seq_t               seq;
    logic [15:0]        cn0;
    logic signed [47:0] carrier_phase;
    logic signed [31:0] doppler_rate;
    logic signed [31:0] doppler;
    miss_reason_e       miss_reason;
    lock_state_e        lock_state;
    channel_t           channel;
    toa_t               toa;
  } record_t;

  // Record flags
  localparam int unsigned FLAG_MEASURED = 0;
  localparam int unsigned FLAG_EDGE = 1;
  localparam int unsigned FLAG_PHASE_VALID = 2;
  localparam int unsigned FLAG_HANDOFF = 3;
  localparam int unsigned FLAG_RETUNED = 4;

  // Channel configuration as seen by the datapath
  typedef struct packed {
    logic               enable;
    logic               warm;
    corr_cfg_t          corr;
    logic [31:0]        period;
    sample_time_t       start;
    logic signed [31:0] centre_freq;
    logic signed [31:0] centre_rate;
    logic [2:0]         bursts;
    logic [4:0]         hypotheses;
    logic [2:0]         verify_count;
    cfar_cfg_t          cfar;
    logic [15:0]        lock_threshold;
    logic [3:0]         miss_limit;
    logic [15:0]        gain_time;
    logic [15:0]        gain_freq;
    logic [15:0]        gain_rate;
    logic [2:0]         gain_rate_shift;
    logic [7:0]         gain_jerk;
    logic [4:0]         gain_jerk_shift;
  } chan_cfg_t;

  // Ring settings from the management and client pages
  typedef struct packed {
    logic                  enable;
    logic [AXI_ADDR_W-1:0] base;
    logic [4:0]            size_log2;
    logic [31:0]           tail;
    logic [31:0]           irq_threshold;
  } ring_cfg_t;

  // Ring state reported by the DMA
  typedef struct packed {
    logic [31:0] head;
    logic [31:0] drops;
    logic [31:0] errors;
    logic        idle;
    logic        stopped;
  } ring_status_t;

  // Guard rows for a decimation ratio, the smallest g with (2g - 1) R >= 2 GUARD_SHIFT
  // The test passes for every g from the result on, so the result is the one g
  // that passes where g - 1 does not. Taking it as an OR of these one-hot terms
  // keeps synthesis from building a priority chain of 26 compares.
  function automatic logic [5:0] guard_rows(input decim_t decim);
    logic [5:0] rows;
    logic passes;
    logic passed_before;
    rows = '0;
    passed_before = 1'b0;
    for (int unsigned g = 10; g <= MAX_GUARD_ROWS; g++) begin
      passes = g == MAX_GUARD_ROWS || 2 * GUARD_SHIFT <= (2 * g - 1) * decim;
      rows = rows | ((passes && !passed_before) ? 6'(g) : 6'd0);
      passed_before = passes;
    end
    return rows;
  endfunction

  // Modular comparison of sample times: a at or after b
  function automatic logic time_reached(input sample_time_t a, input sample_time_t b);
    sample_time_t diff;
    diff = a - b;
    return !diff[TIME_W-1];
  endfunction

endpackage
