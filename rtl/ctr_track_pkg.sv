// Tracking bank types

package ctr_track_pkg;

  import ctr_pkg::*;

  // Constants of the predictor and record
  localparam int unsigned FS = 28_125_000;
  localparam int unsigned LEAD = 64;
  localparam logic [7:0] MAX_PASSES = 8'd255;
  localparam logic [7:0] HANDOFF_PASSES = 8'd64;
  localparam int unsigned LEAD_STEP = 12_328;
  localparam int unsigned OFFER_MARGIN = 32;
  localparam int unsigned THIRD = 21_845;
  localparam int unsigned C_DOPPLER = 109_863_281;
  localparam int unsigned C_RATE = 184_172_677;
  localparam int unsigned K_NUM_W = 57;

  // Held passes before a further window is tested anyway
  // Under the bus bound a record with 23 others ahead of it leaves its queue within
  // 197,183 cycles, and a held channel looks at the queue every 73 cycles from 47
  // cycles after its record. LEAD_STEP covers the held passes and the test,
  // 12,328 x 16 >= 2,702 x 73.
  localparam int unsigned HOLD_MAX = 2_701;
  localparam int unsigned HOLD_W = $clog2(HOLD_MAX + 1);

  // Cycles from a record until the stop of its channel, beyond the record's
  // longest stay in the DMA queue under the bus bound
  localparam int unsigned RECORD_WAIT = 197_185;

  // Epoch lead of a token, up to UPDATE_EPOCH plus LEAD_STEP for each tested pass
  localparam int unsigned EPOCH_LEAD_W = 22;

  // Widths of the state
  localparam int unsigned FREQ_W = 48;
  localparam int unsigned STEP_W = 33;
  localparam int unsigned SQUARE_W = 2 * STEP_W;

  // A period square is below 2^64, so the cube multiplier takes one bit less
  localparam int unsigned STEP_SQUARE_W = SQUARE_W - 1;

  // Rate correction before the shift right, with room for the rate gain shift
  localparam int unsigned RATE_CORR_W = 56;

  // Jerk product moved up by 10 bits before the jerk gain shift
  localparam int unsigned JERK_CORR_W = 51;

  typedef logic signed [FREQ_W-1:0] freq_t;

  // Digits of a ctr_mult operand, the top digit one bit wider
  function automatic int unsigned mult_digits(int unsigned width, int unsigned digit_w);
    return (width <= digit_w + 1) ? 1 : (width + digit_w - 2) / digit_w;
  endfunction

  // Shortest ctr_mult latency with 16x8 digit products registered in carry-save
  // form and 32-bit carry segments
  function automatic int unsigned mult_latency(int unsigned a_w, int unsigned b_w);
    int unsigned wide;
    int unsigned narrow;
    int unsigned parts;
    wide   = (a_w > b_w) ? a_w : b_w;
    narrow = (a_w > b_w) ? b_w : a_w;
    parts  = mult_digits(wide, 16) * mult_digits(narrow, 8);
    return 1 + $clog2(parts) + (a_w + b_w + 31) / 32;
  endfunction

  // Latency of ctr_track_add
  localparam int unsigned ADD_LATENCY = 2;

  // What a datapath token does
  typedef enum logic [1:0] {
    OP_RESULT  = 2'd0,
    OP_HANDOFF = 2'd1,
    OP_START   = 2'd2,
    OP_STOP    = 2'd3
  } track_op_e;

  // Channel state RAM entry
  typedef struct packed {
    toa_t               toa;
    freq_t              freq;
    logic signed [31:0] rate;
    logic signed [31:0] jerk;
    seq_t               seq;
    logic [7:0]         misses;
    logic [1:0]         hits;
    logic               win_handoff;
    logic               win_retuned;
    logic               win_unsettled;
    toa_t               handoff_toa;
    freq_t              handoff_freq;
    logic signed [31:0] handoff_rate;
    seq_t               handoff_seq;
  } track_state_t;

  // Token carried through the datapath
  typedef struct packed {
    // Identity
    track_op_e               op;
    logic                    first;
    logic [7:0]              pass;
    channel_t                channel;
    logic [EPOCH_LEAD_W-1:0] epoch_lead;
    logic                    held;
    logic                    closing;
    logic [HOLD_W-1:0]       holds;
    logic                    discard;
    logic                    warm;

    // Channel flags when taken
    logic        running;
    lock_state_e lock;
    generation_t generation;
    logic        pending;
    logic        cfg_pending;
    logic        accept;

    // Result or hand-off inputs
    corr_status_e       status;
    logic [15:0]        cn0;
    toa_t               toa_meas;
    logic signed [31:0] resid;
    logic [15:0]        angle;
    nco_latch_t         nco;
    sample_time_t       close_time;
    seq_t               window_seq;
    client_t            client;
    sample_time_t       handoff_time;
    logic signed [31:0] handoff_freq;
    logic signed [31:0] handoff_rate;
    generation_t        handoff_generation;
    sample_time_t       now;

    // State read from the RAM, corrected on a measurement
    track_state_t state;

    // Measurement
    toa_t                          time_diff;
    toa_t                          phase_diff;
    logic signed [31:0]            time_error;
    logic signed [32:0]            freq_sum;
    logic signed [31:0]            phase_dt;
    logic                          measured;
    miss_reason_e                  reason;
    lock_state_e                   lock_new;
    logic [7:0]                    misses_new;
    logic [1:0]                    hits_new;
    logic                          lost;
    logic                          restart;
    logic                          take_handoff;
    generation_t                   generation_new;
    logic signed [SQUARE_W-1:0]    period_square;
    toa_t                          time_corr;
    freq_t                         freq_corr;
    logic [2:0]                    rate_shift;
    logic [4:0]                    jerk_shift;
    logic signed [RATE_CORR_W-1:0] rate_corr;
    logic signed [JERK_CORR_W-1:0] jerk_corr;
    logic signed [31:0]            rate_limited;
    logic signed [31:0]            jerk_limited;
    logic signed [32:0]            rate_sum;
    logic signed [32:0]            jerk_sum;
    logic signed [FREQ_W:0]        freq_updated;
    logic signed [31:0]            record_rate;

    // Record fields
    logic [63:0]        doppler_product;
    logic [63:0]        doppler_round;
    logic signed [31:0] doppler;
    logic [63:0]        rate_product;
    logic signed [31:0] doppler_rate;
    logic [47:0]        phase_freq;
    logic [47:0]        phase_rate;
    logic [47:0]        phase_part;
    logic [47:0]        phase_sum;
    logic [47:0]        carrier_phase;

    // Propagation input
    toa_t               prop_toa;
    freq_t              prop_freq;
    logic signed [31:0] prop_rate;
    logic signed [31:0] prop_jerk;
    logic [31:0]        step;
    seq_t               open_seq;
    seq_t               handoff_next;
    logic               handoff_due;
    lock_state_e        lock_final;
    logic [15:0]        settle;
    logic [15:0]        handoff_margin;
    logic               offered;
    decim_t             decim;
    logic [5:0]         guard;
    logic [15:0]        guard_span;

    // Propagation
    toa_t                     toa_step;
    logic signed [32:0]       rate_added;
    logic signed [31:0]       rate_next;
    logic signed [33:0]       rate_twice;
    logic [STEP_SQUARE_W-1:0] step_square;
    logic signed [FREQ_W:0]   freq_advance;
    logic signed [FREQ_W+1:0] freq_advanced;
    freq_t                    freq_next;
    logic signed [51:0]       phase_linear;
    logic signed [51:0]       phase_cubic;
    logic signed [51:0]       phi;
    toa_t                     delay;
    toa_t                     toa_next;
    logic [17:0]              half_span;
    logic [23:0]              start_offset;
    sample_time_t             epoch;
    sample_time_t             earliest;
    sample_time_t             handoff_limit;
    toa_t                     outstanding_half;
    sample_time_t             start;
    logic signed [47:0]       epoch_dt;
    logic signed [31:0]       start_dt;
    logic                     beyond;
    logic                     reached;
    seq_t                     handoff_count;
    logic                     recirculate;
    logic                     handoff_done;
    freq_t                    epoch_slope;
    freq_t                    start_slope;
    freq_t                    epoch_freq;
    freq_t                    start_freq;
  } track_token_t;

endpackage
