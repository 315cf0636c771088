// Testbench register map and helpers

package ctr_tb_pkg;

  import ctr_pkg::*;

  typedef logic [APB_ADDR_W-1:0] apb_addr_t;
  typedef logic [APB_DATA_W-1:0] apb_data_t;

  // Protection values
  localparam logic [2:0] PROT_USER = 3'b000;
  localparam logic [2:0] PROT_PRIV = 3'b001;

  // Management page
  localparam apb_addr_t MGMT_ID = 16'h0000;
  localparam apb_addr_t MGMT_FEATURES = 16'h0004;
  localparam apb_addr_t MGMT_CARRIER_FREQ = 16'h0008;
  localparam apb_addr_t MGMT_INPUT_STATUS = 16'h000C;
  localparam apb_addr_t MGMT_IRQ_STATUS = 16'h0010;
  localparam apb_addr_t MGMT_IRQ_ENABLE = 16'h0014;
  localparam apb_addr_t MGMT_SAMPLE_COUNT_LO = 16'h0018;
  localparam apb_addr_t MGMT_SAMPLE_COUNT_HI = 16'h001C;
  localparam apb_addr_t MGMT_PPS_LO = 16'h0020;
  localparam apb_addr_t MGMT_PPS_HI = 16'h0024;

  localparam int unsigned CARRIER_FREQ_RESET = 32'd1_600_000_000;
  localparam int unsigned CARRIER_FREQ_MIN = 32'd1_500_000_000;
  localparam int unsigned CARRIER_FREQ_MAX = 32'd1_700_000_000;

  // Write rules of the register map
  localparam int unsigned REG_WEIGHT_MAX = 8;
  localparam int unsigned REG_BUF_QUOTA_TOTAL = 64;
  localparam int unsigned REG_BUF_QUOTA_COMBINE_MIN = 4;
  localparam int unsigned REG_SLOT_QUOTA_TOTAL = 8;
  localparam int unsigned REG_RING_LOG2_MIN = 4;
  localparam int unsigned REG_RING_LOG2_MAX = 16;
  localparam int unsigned REG_PREAMBLE_LEN_MIN = 32;
  localparam int unsigned REG_PREAMBLE_LEN_MAX = 64;
  localparam int unsigned REG_DECIM_MIN = 64;
  localparam int unsigned REG_DECIM_MAX = 256;
  localparam int unsigned REG_OFFSETS_MIN = 10;
  localparam int unsigned REG_OFFSETS_MAX = 64;
  localparam int unsigned REG_PERIOD_MIN = 32_768;
  localparam int unsigned REG_PERIOD_MAX = 28_124_000;
  localparam int unsigned REG_BURSTS_MAX = 4;
  localparam int unsigned REG_HYPOTHESES_MAX = 17;
  localparam int unsigned REG_VERIFY_MAX = 4;
  localparam int unsigned REG_GUARD_CELLS_MAX = 7;
  localparam int unsigned REG_REF_LOG2_MAX = 6;
  localparam int unsigned REG_MISSES_MAX = 15;

  // Management interrupt bits
  localparam int unsigned MGMT_IRQ_PPS = 0;
  localparam int unsigned MGMT_IRQ_HELD_OFF = 1;

  // Client interrupt bits
  localparam int unsigned IRQ_OCCUPANCY = 0;
  localparam int unsigned IRQ_TIMEOUT = 1;
  localparam int unsigned IRQ_DROP = 2;
  localparam int unsigned IRQ_BUS_ERROR = 3;
  localparam int unsigned IRQ_ACQ_RESULT = 4;
  localparam int unsigned IRQ_LOCK_LOST = 5;

  // Client ring status bits
  localparam int unsigned RING_ENABLED = 0;
  localparam int unsigned RING_IDLE = 1;
  localparam int unsigned RING_STOPPED = 2;
  localparam int unsigned RING_FULL = 3;

  // Channel status fields
  localparam int unsigned CHAN_BUSY = 8;

  // Client page offsets
  localparam apb_addr_t RING_HEAD = 16'h000;
  localparam apb_addr_t RING_TAIL = 16'h004;
  localparam apb_addr_t RING_CTRL = 16'h008;
  localparam apb_addr_t RING_STATUS = 16'h00C;
  localparam apb_addr_t CLIENT_IRQ_STATUS = 16'h010;
  localparam apb_addr_t CLIENT_IRQ_ENABLE = 16'h014;
  localparam apb_addr_t CLIENT_IRQ_THRESHOLD = 16'h018;
  localparam apb_addr_t CLIENT_IRQ_TIMEOUT = 16'h01C;
  localparam apb_addr_t DROP_COUNT = 16'h020;
  localparam apb_addr_t ERROR_COUNT = 16'h024;
  localparam apb_addr_t OFFER_SKIPS = 16'h028;
  localparam apb_addr_t ACQ_STATUS = 16'h040;
  localparam apb_addr_t ACQ_HANDOFF_SEQ = 16'h044;
  localparam apb_addr_t PEAK_POS = 16'h060;
  localparam apb_addr_t PEAK_VALUE = 16'h064;
  localparam apb_addr_t SET_CMD = 16'h100;
  localparam apb_addr_t SET_RATE = 16'h104;
  localparam apb_addr_t SET_RESULT = 16'h108;
  localparam apb_addr_t SET_STATUS = 16'h110;
  localparam int unsigned NUM_SETS = 4;

  // Channel window offsets
  localparam apb_addr_t CHAN_CTRL = 16'h00;
  localparam apb_addr_t CHAN_STATUS = 16'h04;
  localparam apb_addr_t CHAN_PREAMBLE_LO = 16'h08;
  localparam apb_addr_t CHAN_PREAMBLE_HI = 16'h0C;
  localparam apb_addr_t CHAN_FORMAT = 16'h10;
  localparam apb_addr_t CHAN_PERIOD = 16'h14;
  localparam apb_addr_t CHAN_START_LO = 16'h18;
  localparam apb_addr_t CHAN_START_HI = 16'h1C;
  localparam apb_addr_t CHAN_CENTRE_FREQ = 16'h20;
  localparam apb_addr_t CHAN_CENTRE_RATE = 16'h24;
  localparam apb_addr_t CHAN_ACQ = 16'h28;
  localparam apb_addr_t CHAN_CFAR_THRESHOLD = 16'h2C;
  localparam apb_addr_t CHAN_LOCK = 16'h30;
  localparam apb_addr_t CHAN_GAIN_TIME = 16'h34;
  localparam apb_addr_t CHAN_GAIN_FREQ = 16'h38;
  localparam apb_addr_t CHAN_GAIN_RATE = 16'h3C;

  // Management page addresses by index
  function automatic apb_addr_t weight_addr(input int unsigned client);
    return apb_addr_t'(32'h040 + 4 * client);
  endfunction

  function automatic apb_addr_t buf_quota_addr(input int unsigned client);
    return apb_addr_t'(32'h050 + 4 * client);
  endfunction

  function automatic apb_addr_t slot_quota_addr(input int unsigned client);
    return apb_addr_t'(32'h060 + 4 * client);
  endfunction

  function automatic apb_addr_t buf_in_use_addr(input int unsigned client);
    return apb_addr_t'(32'h070 + 4 * client);
  endfunction

  function automatic apb_addr_t ring_base_lo_addr(input int unsigned client);
    return apb_addr_t'(32'h100 + 16 * client);
  endfunction

  function automatic apb_addr_t ring_base_hi_addr(input int unsigned client);
    return apb_addr_t'(32'h104 + 16 * client);
  endfunction

  function automatic apb_addr_t ring_size_addr(input int unsigned client);
    return apb_addr_t'(32'h108 + 16 * client);
  endfunction

  function automatic apb_addr_t ring_state_addr(input int unsigned client);
    return apb_addr_t'(32'h10C + 16 * client);
  endfunction

  function automatic apb_addr_t owner_addr(input int unsigned channel);
    return apb_addr_t'(32'h200 + 4 * channel);
  endfunction

  // Client page addresses
  function automatic apb_addr_t client_addr(input int unsigned client, input apb_addr_t offset);
    return apb_addr_t'(32'h1000 * (client + 1) + 32'(offset));
  endfunction

  function automatic apb_addr_t chan_addr(input int unsigned client, input int unsigned channel,
                                          input apb_addr_t offset);
    return apb_addr_t'(32'h1000 * (client + 1) + 32'h400 + 32'h40 * channel + 32'(offset));
  endfunction

  // Channel register values
  function automatic apb_data_t format_word(input int unsigned preamble_len,
                                            input int unsigned decim, input int unsigned offsets);
    return apb_data_t'((offsets << 24) | (decim << 8) | preamble_len);
  endfunction

  function automatic apb_data_t acq_word(input int unsigned bursts, input int unsigned hypotheses,
                                         input int unsigned peaks, input int unsigned guard,
                                         input int unsigned ref_log2);
    return apb_data_t'((ref_log2 << 24) | (guard << 20) | (peaks << 16) | (hypotheses << 8) |
                       bursts);
  endfunction

  function automatic apb_data_t lock_word(input int unsigned threshold, input int unsigned misses);
    return apb_data_t'((misses << 16) | threshold);
  endfunction

  // Channel register reset values, by offset / 4
  localparam apb_data_t CHAN_RESET[16] = '{
      32'h0000_0000,
      32'h0000_0000,
      32'h0000_0000,
      32'h0000_0000,
      32'h4000_4020,
      32'd281_250,
      32'h0000_0000,
      32'h0000_0000,
      32'h0000_0000,
      32'h0000_0000,
      32'h0321_0101,
      32'h0000_6000,
      32'h0004_1E00,
      32'h0000_4000,
      32'h0000_4000,
      32'h8050_1000
  };

  // Expected feature word of a build
  function automatic apb_data_t features_word(input bit combine, input bit carrier_phase);
    apb_data_t word;
    word = '0;
    word[0] = combine;
    word[1] = carrier_phase;
    word[12:8] = 5'(NUM_CHANNELS);
    word[18:16] = 3'(NUM_CLIENTS);
    word[27:24] = 4'(NUM_ACQ_SLOTS);
    return word;
  endfunction

  // Record as four 64-bit words, word 0 first
  typedef logic [RECORD_BEATS-1:0][AXI_DATA_W-1:0] record_words_t;

  function automatic record_t unpack_record(input record_words_t words);
    return record_t'(words);
  endfunction

  // Engine jobs and results seen by the acquisition probe, with the input
  // sample count at the handshake
  typedef struct {
    acq_job_t        job;
    longint unsigned sample;
  } engine_job_seen_t;

  typedef struct {
    acq_result_t     result;
    longint unsigned sample;
  } engine_result_seen_t;

  engine_job_seen_t    engine_jobs    [$];
  engine_result_seen_t engine_results [$];
  longint unsigned     sample_now = 0;
  bit                  probe_bound = 1'b0;

  // NCO updates and hand-off handshakes seen by the tracking bank probe, in
  // the probe's own cycle count
  typedef struct {
    nco_update_t     update;
    sample_time_t    now;
    longint unsigned cycle;
  } nco_update_seen_t;

  nco_update_seen_t nco_updates      [$];
  longint unsigned  handoffs_taken   [$];
  sample_time_t     handoff_times    [$];
  longint unsigned  handoff_acks     [$];
  bit               track_probe_bound = 1'b0;

  // Cycle and channel of each hand-off when it first reaches the bank, and the
  // accepted bit of each acknowledgement
  longint unsigned  handoff_offers   [$];
  int unsigned      handoff_channels [$];
  bit               handoff_accepted [$];

  // Input sample count of every snapshot capture sent by the scheduler
  longint unsigned  snapshot_updates [$];
  bit               sched_probe_bound = 1'b0;

  // Retained-set command words
  localparam int unsigned SET_OP_RETAIN = 1;
  localparam int unsigned SET_OP_SEARCH = 2;
  localparam int unsigned SET_OP_RELEASE = 3;

  function automatic apb_data_t set_cmd_word(input int unsigned operation, input int unsigned set,
                                             input int unsigned channel);
    return apb_data_t'((channel << 8) | (set << 4) | operation);
  endfunction

  // Set states in SET_STATUS[1:0]
  localparam int unsigned SET_FREE = 0;
  localparam int unsigned SET_ARMED = 1;
  localparam int unsigned SET_HELD = 2;
  localparam int unsigned SET_RELEASING = 3;

endpackage
