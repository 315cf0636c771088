// Record pacing tests, included in ctr_tb

// Stop bound of the tracking bank under the bus bound
localparam longint unsigned TRACK_STOP_BOUND = 496_624;

// Record flag bits of the interface chapter
localparam int unsigned RECORD_FLAG_EDGE = 1;
localparam int unsigned RECORD_FLAG_PHASE_VALID = 2;
localparam int unsigned RECORD_FLAG_RETUNED = 4;

// Ring and bus of both tests
localparam int unsigned PACING_RING_LOG2 = 12;
localparam int unsigned PACING_READY_PERIOD = 513;
localparam int unsigned PACING_AW_READY_PHASE = 0;
localparam int unsigned PACING_W_READY_PHASE = 256;
localparam int unsigned PACING_B_LATENCY_MAX = 2047;
localparam int unsigned PACING_POLL_CYCLES = 1000;
localparam int unsigned PACING_NOTE_CYCLES = 20_000;

// The bus completes a burst at most once every 4 x 513 cycles and TAIL follows HEAD every
// 2,000 cycles, so the ring never holds more than four records
localparam int unsigned PACING_OCCUPANCY_MAX = 4;

// Stops that end held catch-ups
localparam int unsigned HELD_STOP_CLIENT = 3;
localparam longint unsigned HELD_STOP_PERIODS_BACK = 40;
localparam longint HELD_STOP_AHEAD = 20_000;
localparam int unsigned HELD_STOP_PERIOD_MIN = 20_000_000;
localparam int unsigned HELD_STOP_DELAY_MIN = 1400;
localparam int unsigned HELD_STOP_DELAY_MAX = 3200;
localparam int unsigned HELD_STOP_CENTRE_SPAN = 8_000_000;
localparam int unsigned HELD_STOP_RATE_SPAN = 1 << 24;

// Stops of tracking channels
localparam int unsigned TRACKING_STOP_CLIENT = 1;
localparam int unsigned TRACKING_STOP_OFFSETS = 10;
localparam int unsigned TRACKING_STOP_PERIOD = 32_768;
localparam longint TRACKING_STOP_AHEAD = 2200;
localparam int unsigned TRACKING_STOP_CN0 = 32'h1E00;
localparam int unsigned TRACKING_STOP_MISSES = 4;
localparam longint unsigned TRACKING_STOP_OPEN_LIMIT = 1_000_000;

// Allow twice the stop bound for the busy bit, because the specification bounds the stop but not
// the close of the aborted window after it
localparam longint unsigned TRACKING_STOP_IDLE_LIMIT = 2 * TRACK_STOP_BOUND;

// Settings and results of the pacing tests, by channel
int unsigned pacing_period[NUM_CHANNELS];
int unsigned pacing_decim[NUM_CHANNELS];
int unsigned pacing_offsets[NUM_CHANNELS];
int pacing_centre_freq[NUM_CHANNELS];
int pacing_centre_rate[NUM_CHANNELS];
bit pacing_warm[NUM_CHANNELS];
longint unsigned pacing_start[NUM_CHANNELS];
longint unsigned pacing_stop_cycle[NUM_CHANNELS];
longint unsigned pacing_idle_after[NUM_CHANNELS];
int unsigned pacing_record_count[NUM_CHANNELS];
int unsigned pacing_peak_occupancy;

// Predicted state of window k of a start on its grid of windows that cannot settle
function automatic grid_state_t predict_start_window(input longint unsigned start,
                                                     input int centre_freq, input int centre_rate,
                                                     input longint unsigned burst_period,
                                                     input bit acquiring,
                                                     input longint unsigned index);
  grid_state_t state;
  longint factor;
  factor = carrier_factor(CARRIER_FREQ_RESET);
  state.toa = (start % TIME_MODULUS) << TOA_FRAC_W;
  state.freq = longint'(centre_freq) <<< 16;
  state.rate = centre_rate;
  if (acquiring && state.freq > CENTRE_LIMIT) state.freq = CENTRE_LIMIT;
  if (acquiring && state.freq < -CENTRE_LIMIT) state.freq = -CENTRE_LIMIT;
  for (longint unsigned k = 0; k < index; k++) begin
    state = propagate_grid(state, burst_period, factor, acquiring);
  end
  return state;
endfunction

// Set up a channel with every register but START and CTRL
task automatic setup_pacing_channel(input int unsigned channel, input int unsigned client,
                                    input int unsigned burst_period, input int unsigned decim,
                                    input int unsigned offsets, input int centre_freq,
                                    input int centre_rate, input apb_data_t lock);
  u_apb.write(owner_addr(channel), client, PROT_PRIV);
  u_apb.write(chan_addr(client, channel, CHAN_PREAMBLE_LO), TEST_PREAMBLE);
  u_apb.write(chan_addr(client, channel, CHAN_PREAMBLE_HI), 32'h0);
  u_apb.write(chan_addr(client, channel, CHAN_FORMAT), format_word(
              TEST_PREAMBLE_LEN, decim, offsets));
  u_apb.write(chan_addr(client, channel, CHAN_PERIOD), burst_period);
  u_apb.write(chan_addr(client, channel, CHAN_CENTRE_FREQ), centre_freq);
  u_apb.write(chan_addr(client, channel, CHAN_CENTRE_RATE), centre_rate);
  u_apb.write(chan_addr(client, channel, CHAN_ACQ), acq_word(1, 1, 0, 1, 3));
  u_apb.write(chan_addr(client, channel, CHAN_CFAR_THRESHOLD), 32'hFFFF);
  u_apb.write(chan_addr(client, channel, CHAN_LOCK), lock);
  u_apb.write(chan_addr(client, channel, CHAN_GAIN_TIME), 32'h0100);
  u_apb.write(chan_addr(client, channel, CHAN_GAIN_FREQ), 32'h0100);
  u_apb.write(chan_addr(client, channel, CHAN_GAIN_RATE), 32'h0100);
endtask

// Slow write channel within the bus bound, and its ring consumed every 2,000 cycles
task automatic start_pacing_ring(input int unsigned client);
  note($sformatf(
       "client %0d owns every channel, 4,096-record ring, TAIL = HEAD every %0d cycles", client,
       TAIL_INTERVAL));
  configure_ring(client, PACING_RING_LOG2);
  note($sformatf(
       "AWREADY high in one cycle of %0d, WREADY %0d cycles later, B responses OKAY 0 to %0d cycles after the last beat",
       PACING_READY_PERIOD, PACING_W_READY_PHASE - PACING_AW_READY_PHASE, PACING_B_LATENCY_MAX));
  u_mem.set_ready_period(PACING_READY_PERIOD, PACING_AW_READY_PHASE, PACING_W_READY_PHASE);
  u_mem.set_latency_range(client, 0, PACING_B_LATENCY_MAX);
  start_stream();
  wait_for_sample(64);
  tail_clearing = 1'b1;
  fork
    pacing_tail_loop(client);
  join_none
endtask

// Consume the ring at a fixed interval and keep the highest occupancy seen before a TAIL write
task automatic pacing_tail_loop(input int unsigned client);
  apb_data_t head;
  apb_data_t tail;
  tail = 0;
  pacing_peak_occupancy = 0;
  tail_clearer_running = 1'b1;
  while (tail_clearing) begin
    repeat (TAIL_INTERVAL) @(posedge clk_i);
    if (!tail_clearing) break;
    read_value(client_addr(client, RING_HEAD), head);
    if (head - tail > pacing_peak_occupancy) pacing_peak_occupancy = head - tail;
    u_apb.write(client_addr(client, RING_TAIL), head);
    tail = head;
  end
  tail_clearer_running = 1'b0;
endtask

// Stop every channel with one CTRL write after another
task automatic stop_pacing_channels(input int unsigned client);
  note($sformatf("CTRL = 0 to channels 0 to 23: %0d records written, %0d bursts issued",
                 u_scoreboard.okay_count[client], u_mem.aw_count[client]));
  for (int n = 0; n < NUM_CHANNELS; n++) begin
    u_apb.write(chan_addr(client, n, CHAN_CTRL), 32'h0);
    pacing_stop_cycle[n] = cycle;
  end
endtask

// Poll STATUS until every channel is idle, and keep each channel's time from its stop
task automatic wait_pacing_idle(input int unsigned client, input longint unsigned limit);
  apb_data_t status;
  bit idle[NUM_CHANNELS];
  int unsigned busy;
  longint unsigned first_stop;
  longint unsigned next_note;
  first_stop = pacing_stop_cycle[0];
  next_note = cycle + PACING_NOTE_CYCLES;
  for (int n = 0; n < NUM_CHANNELS; n++) begin
    idle[n] = 1'b0;
    pacing_idle_after[n] = 0;
  end
  forever begin
    busy = 0;
    for (int n = 0; n < NUM_CHANNELS; n++) begin
      if (idle[n]) continue;
      read_value(chan_addr(client, n, CHAN_STATUS), status);
      if (!status[CHAN_BUSY]) begin
        idle[n] = 1'b1;
        pacing_idle_after[n] = cycle - pacing_stop_cycle[n];
      end else begin
        busy++;
      end
    end
    if (busy == 0 || cycle - first_stop > limit) break;
    if (cycle >= next_note) begin
      note($sformatf(
           "%0d cycles after the first stop: %0d channels busy, %0d records written, %0d bursts issued",
           cycle - first_stop, busy, u_scoreboard.okay_count[client], u_mem.aw_count[client]));
      next_note += PACING_NOTE_CYCLES;
    end
    repeat (PACING_POLL_CYCLES) @(posedge clk_i);
  end
  note($sformatf("%0d cycles after the first stop: %0d channels busy", cycle - first_stop, busy));
  for (int n = 0; n < NUM_CHANNELS; n++) begin
    check(idle[n], $sformatf("channel %0d still busy %0d cycles after its stop", n,
                             cycle - pacing_stop_cycle[n]));
  end
endtask

// Let the ring drain, stop the consumer and the stream, and check the bus bound
task automatic end_pacing_run(input int unsigned client);
  wait_ring_quiet(client);
  tail_clearing = 1'b0;
  while (tail_clearer_running) @(posedge clk_i);
  u_source.stop();
  note($sformatf(
       "longest AWREADY low %0d, WREADY low %0d, B latency %0d cycles, ring held at most %0d records",
       u_mem.longest_aw_stall, u_mem.longest_w_stall, u_mem.longest_b_latency,
       pacing_peak_occupancy));
  check(u_mem.longest_aw_stall <= READY_BOUND && u_mem.longest_w_stall <= READY_BOUND &&
            u_mem.longest_b_latency <= PACING_B_LATENCY_MAX,
        "bus outside the specification's bound");
  check(pacing_peak_occupancy <= PACING_OCCUPANCY_MAX, $sformatf(
        "ring held %0d records before a TAIL write, at most %0d expected", pacing_peak_occupancy,
        PACING_OCCUPANCY_MAX));
endtask

// Count each channel's records and check that their sequence numbers run from 0 in ring order
task automatic count_pacing_records(input int unsigned client, output int unsigned total);
  record_t record;
  total = 0;
  for (int n = 0; n < NUM_CHANNELS; n++) pacing_record_count[n] = 0;
  for (int k = 0; k < u_scoreboard.records[client].size(); k++) begin
    record = unpack_record(u_scoreboard.records[client][k]);
    if (int'(record.channel) >= NUM_CHANNELS) continue;
    check(record.seq == pacing_record_count[record.channel], $sformatf(
          "ring slot %0d: channel %0d seq %0d, seq %0d expected", k, record.channel, record.seq,
          pacing_record_count[record.channel]));
    pacing_record_count[record.channel]++;
    total++;
  end
endtask

function automatic string pacing_count_list();
  string text;
  text = "";
  for (int n = 0; n < NUM_CHANNELS; n++) begin
    text = {text, $sformatf("%s%0d", n == 0 ? "" : " ", pacing_record_count[n])};
  end
  return text;
endfunction

// Stops of 24 channels of one client while their catch-ups hold on a slow bus
task automatic test_pacing_stop_catch_up();
  localparam int unsigned CLIENT = HELD_STOP_CLIENT;
  longint unsigned count_before;
  longint unsigned count_after;
  int unsigned stop_delay;
  int unsigned first_update;
  int unsigned opened;
  int unsigned total;
  apb_data_t head;
  apb_data_t drops;
  record_t record;
  grid_state_t predicted;
  bit acquiring;
  miss_reason_e reason;

  // Draw the channels
  for (int n = 0; n < NUM_CHANNELS; n++) begin
    pacing_period[n] = $urandom_range(REG_PERIOD_MAX, HELD_STOP_PERIOD_MIN);
    pacing_decim[n] = $urandom_range(REG_DECIM_MAX, REG_DECIM_MIN);
    pacing_offsets[n] = $urandom_range(REG_OFFSETS_MAX, REG_OFFSETS_MIN);
    pacing_warm[n] = 1'($urandom_range(1, 0));

    // Mostly within the Doppler range and a little beyond, sometimes any word
    if ($urandom_range(7, 0) == 0) pacing_centre_freq[n] = int'($urandom());
    else pacing_centre_freq[n] = int'($urandom_range(2 * HELD_STOP_CENTRE_SPAN, 0)) -
        int'(HELD_STOP_CENTRE_SPAN);
    if ($urandom_range(7, 0) == 0) pacing_centre_rate[n] = int'($urandom());
    else pacing_centre_rate[n] = int'($urandom_range(2 * HELD_STOP_RATE_SPAN, 0)) -
        int'(HELD_STOP_RATE_SPAN);
  end
  stop_delay = $urandom_range(HELD_STOP_DELAY_MAX, HELD_STOP_DELAY_MIN);

  start_pacing_ring(CLIENT);
  for (int n = 0; n < NUM_CHANNELS; n++) begin
    note($sformatf(
         "channel %0d: PERIOD %0d, R %0d, %0d offsets, centre %0d, rate %0d, %0s start", n,
         pacing_period[n], pacing_decim[n], pacing_offsets[n], pacing_centre_freq[n],
         pacing_centre_rate[n], pacing_warm[n] ? "warm" : "cold"));
    setup_pacing_channel(n, CLIENT, pacing_period[n], pacing_decim[n], pacing_offsets[n],
                         pacing_centre_freq[n], pacing_centre_rate[n],
                         lock_word(UNREACHABLE_CN0, REG_MISSES_MAX));
  end

  // Put window 40 of every grid 20,000 samples ahead, so windows 0 to 40 cannot settle
  read_sample_count(count_before);
  for (int n = 0; n < NUM_CHANNELS; n++) begin
    pacing_start[n] = time_sum(count_before, HELD_STOP_AHEAD -
                               longint'(HELD_STOP_PERIODS_BACK * pacing_period[n]));
    u_apb.write(chan_addr(CLIENT, n, CHAN_START_LO), pacing_start[n][31:0]);
    u_apb.write(chan_addr(CLIENT, n, CHAN_START_HI), apb_data_t'(pacing_start[n][47:32]));
  end
  note($sformatf("START of every channel %0d periods before sample %0d", HELD_STOP_PERIODS_BACK,
                 count_before + HELD_STOP_AHEAD));

  // Start all channels, then stop them while their first records wait on the bus
  first_update = nco_updates.size();
  for (int n = 0; n < NUM_CHANNELS; n++) begin
    u_apb.write(chan_addr(CLIENT, n, CHAN_CTRL), pacing_warm[n] ? 32'h3 : 32'h1);
  end
  read_sample_count(count_after);
  note($sformatf("channels started by sample %0d, stopping %0d cycles later", count_after,
                 stop_delay));
  repeat (stop_delay) @(posedge clk_i);
  check(u_mem.aw_count[CLIENT] < NUM_CHANNELS, $sformatf(
        "%0d bursts issued before the stops, the stimulus must stop held catch-ups",
        u_mem.aw_count[CLIENT]));
  stop_pacing_channels(CLIENT);

  // Wait for the closing records
  wait_pacing_idle(CLIENT, TRACK_STOP_BOUND + PACING_NOTE_CYCLES);
  for (int n = 0; n < NUM_CHANNELS; n++) begin
    check(pacing_idle_after[n] <= TRACK_STOP_BOUND, $sformatf(
          "channel %0d busy for %0d cycles after its stop, the stop bound is %0d", n,
          pacing_idle_after[n], TRACK_STOP_BOUND));
  end
  end_pacing_run(CLIENT);

  // Count the records
  ring_counts(CLIENT, head, drops);
  count_pacing_records(CLIENT, total);
  note($sformatf("DROP_COUNT %0d, HEAD %0d, %0d records, by channel: %s", drops, head, total,
                 pacing_count_list()));
  check(drops == 0, $sformatf("DROP_COUNT %0d with the ring far from full", drops));
  check(head == total && total == u_scoreboard.okay_count[CLIENT], $sformatf(
        "HEAD %0d, %0d records in the ring, %0d of channels 0 to 23", head,
        u_scoreboard.okay_count[CLIENT], total));
  for (int n = 0; n < NUM_CHANNELS; n++) begin
    check(pacing_record_count[n] >= 1 && pacing_record_count[n] <= HELD_STOP_PERIODS_BACK + 1,
          $sformatf("channel %0d wrote %0d records, 1 to %0d windows cannot settle", n,
                    pacing_record_count[n], HELD_STOP_PERIODS_BACK + 1));
  end

  // Check every field of the miss records of windows that cannot settle, closing records included
  for (int k = 0; k < u_scoreboard.records[CLIENT].size(); k++) begin
    record = unpack_record(u_scoreboard.records[CLIENT][k]);
    if (int'(record.channel) >= NUM_CHANNELS) continue;
    acquiring = !pacing_warm[record.channel];
    reason = acquiring ? MISS_ACQUIRING : MISS_NOT_SETTLED;
    predicted = predict_start_window(pacing_start[record.channel],
                                     pacing_centre_freq[record.channel],
                                     pacing_centre_rate[record.channel],
                                     pacing_period[record.channel], acquiring,
                                     longint'(record.seq));
    check(record.toa == toa_t'(predicted.toa) &&
              int'(record.doppler) == record_doppler(predicted.freq) &&
              int'(record.doppler_rate) == record_rate(predicted.rate), $sformatf(
          "channel %0d seq %0d: toa %h Doppler %0d rate %0d, %h, %0d and %0d expected",
          record.channel, record.seq, record.toa, int'(record.doppler), int'(record.doppler_rate),
          toa_t'(predicted.toa), record_doppler(predicted.freq), record_rate(predicted.rate)));
    check(record.lock_state == (acquiring ? LOCK_ACQUIRING : LOCK_PULL_IN) &&
              record.miss_reason == reason, $sformatf(
          "channel %0d seq %0d: lock state %0d miss reason %0d after a %0s start", record.channel,
          record.seq, record.lock_state, record.miss_reason, acquiring ? "cold" : "warm"));
    check(record.carrier_phase == 0 && record.cn0 == 0 && record.flags == 0 &&
              record.misses == 0, $sformatf(
          "channel %0d seq %0d: phase %0d C/N0 %h flags %h misses %0d, all zero expected",
          record.channel, record.seq, record.carrier_phase, record.cn0, record.flags,
          record.misses));
  end

  // No window of these grids passes the settling test, so none is opened
  opened = 0;
  for (int k = first_update; k < nco_updates.size(); k++) begin
    if (int'(nco_updates[k].update.slot) < NUM_CHANNELS) opened++;
  end
  check(opened == 0, $sformatf("%0d NCO updates of tracking slots, no window opens", opened));
endtask

// Stops of 24 tracking channels of one client while their window 0 records wait on the bus
task automatic test_pacing_stop_tracking();
  localparam int unsigned CLIENT = TRACKING_STOP_CLIENT;
  longint unsigned count_before;
  longint unsigned start;
  longint unsigned waited;
  int unsigned first_update;
  int unsigned updates[NUM_CHANNELS];
  int unsigned ready;
  int unsigned total;
  int unsigned measured;
  apb_data_t head;
  apb_data_t drops;
  record_t record;
  bit hit;

  start_pacing_ring(CLIENT);
  for (int n = 0; n < NUM_CHANNELS; n++) begin
    setup_pacing_channel(n, CLIENT, TRACKING_STOP_PERIOD, TEST_DECIM, TRACKING_STOP_OFFSETS, 0,
                         0, lock_word(TRACKING_STOP_CN0, TRACKING_STOP_MISSES));
  end

  // One START for all, far enough ahead that window 0 of a warm start is captured
  read_sample_count(count_before);
  start = time_sum(count_before, TRACKING_STOP_AHEAD);
  for (int n = 0; n < NUM_CHANNELS; n++) begin
    u_apb.write(chan_addr(CLIENT, n, CHAN_START_LO), start[31:0]);
    u_apb.write(chan_addr(CLIENT, n, CHAN_START_HI), apb_data_t'(start[47:32]));
  end
  first_update = nco_updates.size();
  for (int n = 0; n < NUM_CHANNELS; n++) u_apb.write(chan_addr(CLIENT, n, CHAN_CTRL), 32'h3);
  note($sformatf("warm starts of channels 0 to 23 with START %0d, %0d samples after sample %0d",
                 start, TRACKING_STOP_AHEAD, count_before));

  // Wait until every channel has had the NCO updates of windows 0 and 1
  waited = 0;
  do begin
    repeat (PACING_POLL_CYCLES) @(posedge clk_i);
    waited += PACING_POLL_CYCLES;
    for (int n = 0; n < NUM_CHANNELS; n++) updates[n] = 0;
    for (int k = first_update; k < nco_updates.size(); k++) begin
      if (int'(nco_updates[k].update.slot) < NUM_CHANNELS) updates[nco_updates[k].update.slot]++;
    end
    ready = 0;
    for (int n = 0; n < NUM_CHANNELS; n++) if (updates[n] >= 2) ready++;
    if (waited % PACING_NOTE_CYCLES == 0) begin
      note($sformatf("sample %0d: %0d channels have opened window 1", u_source.accepted, ready));
    end
  end while (ready < NUM_CHANNELS && waited < TRACKING_STOP_OPEN_LIMIT);
  note($sformatf("sample %0d: %0d channels have opened window 1, %0d records written",
                 u_source.accepted, ready, u_scoreboard.okay_count[CLIENT]));
  check(ready == NUM_CHANNELS, $sformatf(
        "%0d channels opened window 1 within %0d cycles", ready, TRACKING_STOP_OPEN_LIMIT));
  check(u_mem.aw_count[CLIENT] < NUM_CHANNELS, $sformatf(
        "%0d bursts issued before the stops, the stimulus must stop channels with queued records",
        u_mem.aw_count[CLIENT]));
  stop_pacing_channels(CLIENT);

  // Wait for the aborted records
  wait_pacing_idle(CLIENT, TRACKING_STOP_IDLE_LIMIT);
  end_pacing_run(CLIENT);

  // Count the records
  ring_counts(CLIENT, head, drops);
  count_pacing_records(CLIENT, total);
  note($sformatf("DROP_COUNT %0d, HEAD %0d, %0d records, by channel: %s", drops, head, total,
                 pacing_count_list()));
  check(drops == 0, $sformatf("DROP_COUNT %0d with the ring far from full", drops));
  check(head == total && total == u_scoreboard.okay_count[CLIENT], $sformatf(
        "HEAD %0d, %0d records in the ring, %0d of channels 0 to 23", head,
        u_scoreboard.okay_count[CLIENT], total));
  for (int n = 0; n < NUM_CHANNELS; n++) begin
    check(pacing_record_count[n] == 2, $sformatf(
          "channel %0d wrote %0d records, windows 0 and 1 expected", n, pacing_record_count[n]));
  end

  // Check the records of window 0 from the rules of a miss or a measurement
  measured = 0;
  for (int k = 0; k < u_scoreboard.records[CLIENT].size(); k++) begin
    record = unpack_record(u_scoreboard.records[CLIENT][k]);
    if (int'(record.channel) >= NUM_CHANNELS || record.seq != 0) continue;
    hit = record.miss_reason == MISS_NONE;
    if (hit) measured++;
    check(record.lock_state == LOCK_PULL_IN &&
              record.miss_reason inside {MISS_NONE, MISS_LOW_CN0, MISS_EDGE}, $sformatf(
          "channel %0d window 0: lock state %0d miss reason %0d", record.channel,
          record.lock_state, record.miss_reason));
    check(record.flags[FLAG_MEASURED] == hit &&
              record.flags[RECORD_FLAG_EDGE] == (record.miss_reason == MISS_EDGE) &&
              record.flags[RECORD_FLAG_PHASE_VALID] == (hit && CARRIER_PHASE_EN) &&
              !record.flags[FLAG_HANDOFF] && !record.flags[RECORD_FLAG_RETUNED] &&
              record.misses == (hit ? 0 : 1), $sformatf(
          "channel %0d window 0: miss reason %0d flags %h misses %0d", record.channel,
          record.miss_reason, record.flags, record.misses));
    check((record.cn0 >= TRACKING_STOP_CN0) == hit || record.miss_reason == MISS_EDGE,
          $sformatf("channel %0d window 0: C/N0 %h and miss reason %0d", record.channel,
                    record.cn0, record.miss_reason));
    if (!hit) begin
      check(record.toa == start_grid_toa(start, 0, TRACKING_STOP_PERIOD) &&
                record.doppler == 0 && record.doppler_rate == 0 && record.carrier_phase == 0,
            $sformatf(
            "channel %0d window 0 missed: toa %h Doppler %0d rate %0d phase %0d, %h and zeros expected",
            record.channel, record.toa, record.doppler, record.doppler_rate,
            record.carrier_phase, start_grid_toa(start, 0, TRACKING_STOP_PERIOD)));
    end
  end
  note($sformatf("%0d of the records of window 0 measured", measured));

  // Window 1 is aborted before its sample 0, so its result carries no measurement and no NCO latch
  for (int k = 0; k < u_scoreboard.records[CLIENT].size(); k++) begin
    record = unpack_record(u_scoreboard.records[CLIENT][k]);
    if (int'(record.channel) >= NUM_CHANNELS || record.seq != 1) continue;
    check(record.lock_state == LOCK_ACQUIRING && record.miss_reason == MISS_ABORTED &&
              record.toa == 0 && record.doppler == 0 && record.doppler_rate == 0 &&
              record.carrier_phase == 0 && record.cn0 == 0 && record.flags == 0 &&
              record.misses == 0, $sformatf(
          "channel %0d aborted window 1: lock %0d miss %0d toa %h Doppler %0d rate %0d phase %0d C/N0 %h flags %h misses %0d",
          record.channel, record.lock_state, record.miss_reason, record.toa, record.doppler,
          record.doppler_rate, record.carrier_phase, record.cn0, record.flags, record.misses));
  end

  // Windows 0 and 1 alone are opened
  for (int n = 0; n < NUM_CHANNELS; n++) updates[n] = 0;
  for (int k = first_update; k < nco_updates.size(); k++) begin
    if (int'(nco_updates[k].update.slot) < NUM_CHANNELS) updates[nco_updates[k].update.slot]++;
  end
  for (int n = 0; n < NUM_CHANNELS; n++) begin
    check(updates[n] == 2, $sformatf("channel %0d: %0d NCO updates, windows 0 and 1 expected", n,
                                     updates[n]));
  end
endtask
