// Sample counter wrap and offer queue tests, included in ctr_tb

localparam longint unsigned TIME_MODULUS = 64'h1_0000_0000_0000;

// Sample time of the design, kept by the testbench after a preset
longint unsigned time_preset = 0;
longint unsigned time_preset_accepted = 0;

function automatic longint unsigned design_time(input longint unsigned accepted);
  return (time_preset + accepted - time_preset_accepted) % TIME_MODULUS;
endfunction

function automatic toa_t grid_toa(input longint unsigned start, input int unsigned seq);
  return toa_t'(((start + longint'(seq) * period) % TIME_MODULUS) << TOA_FRAC_W);
endfunction

// Stream with progress notes, polling acquisition results of some clients
task automatic stream_polling(input longint unsigned target, input bit [NUM_CLIENTS-1:0] clients);
  longint unsigned next_note;
  next_note = u_source.accepted + 4096;
  while (u_source.accepted < target) begin
    for (int c = 0; c < NUM_CLIENTS; c++) begin
      if (clients[c]) poll_acq(c);
    end
    repeat (ACQ_POLL_CYCLES) @(posedge clk_i);
    if (u_source.accepted >= next_note) begin
      note($sformatf(
           "sample %0d (time %h), records %0d %0d %0d %0d",
           u_source.accepted,
           design_time(
               u_source.accepted
           ),
           u_scoreboard.okay_count[0],
           u_scoreboard.okay_count[1],
           u_scoreboard.okay_count[2],
           u_scoreboard.okay_count[3]
           ));
      next_note += 4096;
    end
  end
  u_source.stop();
  note("stream stopped, draining");
  repeat (DRAIN_CYCLES) @(posedge clk_i);
  for (int c = 0; c < NUM_CLIENTS; c++) begin
    if (clients[c]) poll_acq(c);
  end
endtask

// Records of one channel, one per window on the grid
task automatic check_channel_records(input int unsigned client, input int unsigned channel,
                                     input longint unsigned start, input int unsigned windows,
                                     input int unsigned misses_to_loss);
  int unsigned seen;
  record_t record;
  seen = 0;
  for (int k = 0; k < u_scoreboard.records[client].size(); k++) begin
    record = unpack_record(u_scoreboard.records[client][k]);
    if (int'(record.channel) != channel) continue;
    check(record.seq == seen, $sformatf(
          "channel %0d record %0d has seq %0d", channel, seen, record.seq));
    check(record.toa == grid_toa(start, seen), $sformatf(
          "channel %0d seq %0d toa %h, %h expected",
          channel,
          record.seq,
          record.toa,
          grid_toa(
              start, seen
          )
          ));
    check(record.doppler == 0 && record.doppler_rate == 0 && !record.flags[FLAG_MEASURED],
          $sformatf(
          "channel %0d seq %0d: Doppler %0d rate %0d flags %h",
          channel,
          record.seq,
          record.doppler,
          record.doppler_rate,
          record.flags
          ));
    if (misses_to_loss == 0 || seen >= misses_to_loss) begin
      check(record.lock_state == LOCK_ACQUIRING && record.miss_reason == MISS_ACQUIRING, $sformatf(
            "channel %0d seq %0d: lock %0d miss %0d, acquiring expected",
            channel,
            record.seq,
            record.lock_state,
            record.miss_reason
            ));
    end else begin
      check(
          int'(record.misses) == seen + 1 &&
                record.miss_reason inside {MISS_LOW_CN0, MISS_EDGE, MISS_NOT_SETTLED},
          $sformatf(
          "channel %0d seq %0d: misses %0d reason %0d",
          channel,
          record.seq,
          record.misses,
          record.miss_reason
          ));
      check((record.lock_state == LOCK_ACQUIRING) == (seen + 1 == misses_to_loss), $sformatf(
            "channel %0d seq %0d: lock state %0d after %0d misses",
            channel,
            record.seq,
            record.lock_state,
            seen + 1
            ));
    end
    seen++;
  end
  check(seen == windows, $sformatf(
        "channel %0d has %0d records, one per window (%0d) expected", channel, seen, windows));
endtask

// Windows, records and acquisition across the wrap of the 48-bit sample time
task automatic test_sample_count_wrap();
`ifdef CTR_SAMPLE_COUNT_PATH
  localparam int unsigned WINDOWS = 6;
  localparam int unsigned WRAP_WINDOW = 2;
  localparam longint unsigned WRAP_INSIDE = 4096;
  localparam longint unsigned PRESET_RUN = 2048;
  localparam int unsigned LOSS_MISSES = 2;
  localparam int unsigned WARM_CHANNEL = 4;
  localparam int unsigned COLD_CHANNEL = 9;
  localparam int unsigned COAST_CHANNEL = 14;
  longint unsigned start_sample;
  longint unsigned start;
  longint unsigned expected;
  longint unsigned value;
  longint unsigned latched;
  apb_data_t low;
  apb_data_t high;
  apb_data_t head;
  apb_data_t drops;
  int unsigned bursts;
  int unsigned results;
  chan_setup_t cold;

  // Preset so that the wrap falls inside the window of sequence WRAP_WINDOW
  start_sample = u_source.accepted + PRESET_RUN + START_LEAD;
  time_preset_accepted = u_source.accepted;
  time_preset = TIME_MODULUS - WRAP_INSIDE - WRAP_WINDOW * longint'(period) - START_LEAD -
      PRESET_RUN;
  note($sformatf("preset the sample counter to %h", time_preset));
  preset_sample_time(TIME_W'(time_preset));
  read_sample_count(value);
  check(value == time_preset, $sformatf("sample count %h after the preset", value));

  // Stream before any channel starts, so that every sample time held in the
  // design comes from the preset count and none from before it
  start_stream();
  wait_for_sample(time_preset_accepted + PRESET_RUN);

  // Warm channel losing lock, cold channel with short jobs, warm channel missing
  start  = design_time(start_sample);
  bursts = COMBINE_EN ? 2 : 1;
  note($sformatf(
       "first window at %h, window %0d starts %0d samples before the wrap",
       start,
       WRAP_WINDOW,
       WRAP_INSIDE
       ));
  for (int c = 0; c < 3; c++) configure_ring(c, 4);
  configure_channel(WARM_CHANNEL, 0, start, LOSS_MISSES);
  cold = cold_setup(bursts);
  cold.hypotheses = 1;
  setup_channel(COLD_CHANNEL, 1, start, cold);
  configure_channel(COAST_CHANNEL, 2, start, 15);
  stream_polling(start_sample + longint'(WINDOWS) * period - STOP_MARGIN, 4'b0011);

  note("sample counter after the wrap");
  read_sample_count(value);
  expected = design_time(u_source.accepted);
  check(value == expected && value < time_preset, $sformatf(
        "sample count %h, %h expected", value, expected));

  note("records of every window in order across the wrap");
  for (int c = 0; c < 3; c++) begin
    ring_counts(c, head, drops);
    check(head == WINDOWS && drops == 0, $sformatf(
          "client %0d HEAD %0d DROP_COUNT %0d, %0d and 0 expected", c, head, drops, WINDOWS));
  end
  check_channel_records(0, WARM_CHANNEL, start, WINDOWS, LOSS_MISSES);
  check_channel_records(1, COLD_CHANNEL, start, WINDOWS, 0);
  check_channel_records(2, COAST_CHANNEL, start, WINDOWS, 15);

  // The first job takes windows 0 and 1, so it ends before the wrap, and
  // its result comes before window 4
  results = results_of(1, COLD_CHANNEL);
  note($sformatf("channel %0d reported %0d results", COLD_CHANNEL, results));
  check(results >= 1, $sformatf(
        "no acquisition result of channel %0d with %0d-burst jobs in %0d windows",
        COLD_CHANNEL,
        bursts,
        WINDOWS
        ));
  foreach (acq_seen[k]) begin
    if (acq_seen[k].client != 1) continue;
    check(acq_seen[k].sample < start_sample + 4 * longint'(period), $sformatf(
          "first result of channel %0d at sample %0d, after window 4 started",
          COLD_CHANNEL,
          acq_seen[k].sample
          ));
    break;
  end
  foreach (acq_seen[k]) begin
    check(!acq_seen[k].found, $sformatf("result %0d found a peak in noise", k));
  end

  note("PPS latch after the wrap");
  start_stream();
  wait_for_sample(u_source.accepted + 64);
  u_source.pulse_pps(0);
  repeat (64) @(posedge clk_i);
  u_apb.read(MGMT_PPS_LO, low, PROT_PRIV);
  u_apb.read(MGMT_PPS_HI, high, PROT_PRIV);
  latched  = {16'h0, high[15:0], low};
  expected = design_time(u_source.pps_rise_accepted);
  check(latched + 1 >= expected && latched <= expected + 1, $sformatf(
        "PPS latched %h, %h expected within one sample", latched, expected));
  u_source.stop();
`else
  check(1'b0, "sample counter wrap needs CTR_SAMPLE_COUNT_PATH, the counter's hierarchical name");
`endif
endtask

// Read OFFER_SKIPS of every client
task automatic read_offer_skips(output int unsigned skips[NUM_CLIENTS]);
  apb_data_t value;
  for (int c = 0; c < NUM_CLIENTS; c++) begin
    read_value(client_addr(c, OFFER_SKIPS), value);
    check(value[31:16] == 0, $sformatf("client %0d OFFER_SKIPS %h has upper bits set", c, value));
    skips[c] = int'(value[15:0]);
  end
endtask

// Aligned acquiring channels of two clients, one of them without slots
task automatic test_offer_queue_overflow();
  localparam int unsigned CLIENT = 0;
  localparam int unsigned BLOCKED = 1;
  localparam int unsigned BLOCKED_CHANNELS = 4;
  localparam int unsigned WINDOWS = 6;
  localparam int unsigned BURSTS = 1;
  int unsigned channels;
  int unsigned client_of[NUM_CHANNELS];
  int unsigned offers[NUM_CHANNELS];
  int unsigned ignorable[NUM_CHANNELS];
  int first_window[NUM_CHANNELS];
  int unsigned skips[NUM_CLIENTS];
  int unsigned first_skips[NUM_CLIENTS];
  int unsigned client_offers;
  int unsigned client_ignorable;
  int unsigned captures;
  int unsigned first_captures;
  int unsigned guard;
  int unsigned waited;
  int unsigned bound;
  longint unsigned start;
  longint unsigned grid;
  longint unsigned job_start;
  apb_data_t head;
  apb_data_t drops;
  apb_data_t in_use;
  chan_setup_t setup;

  check(probe_bound && track_probe_bound && sched_probe_bound,
        "the engine, tracking bank and scheduler probes are not all bound");
  channels = NUM_CHANNELS - BLOCKED_CHANNELS;
  guard = int'(guard_rows(decim_t'(TEST_DECIM)));
  note($sformatf(
       "%0d cold channels of client %0d with all slots and %0d of client %0d with none, aligned windows, one-burst jobs",
       channels, CLIENT, BLOCKED_CHANNELS, BLOCKED));
  configure_ring(CLIENT, 8);
  configure_ring(BLOCKED, 8);
  give_all_slots(CLIENT);
  for (int c = 0; c < NUM_CLIENTS; c++) begin
    if (c != CLIENT) u_apb.write(buf_quota_addr(c), 32'd0, PROT_PRIV);
  end
  u_apb.write(buf_quota_addr(CLIENT), 32'd64, PROT_PRIV);
  read_offer_skips(skips);
  for (int c = 0; c < NUM_CLIENTS; c++) begin
    check(skips[c] == 0, $sformatf("client %0d OFFER_SKIPS %0d before any offer", c, skips[c]));
  end

  // One-burst jobs of one hypothesis end long before a channel's next offer
  // but one, so no offer of a channel with a job in the engine is ignored
  setup = cold_setup(BURSTS);
  setup.hypotheses = 1;
  start = u_source.accepted + START_LEAD;
  for (int n = 0; n < NUM_CHANNELS; n++) begin
    client_of[n] = n < channels ? CLIENT : BLOCKED;
    setup_channel(n, client_of[n], start, setup);
  end
  start_stream();

  // Every first offer is decided before the first window starts, and none can
  // be ignored, so each is either a capture or a skip
  wait_for_sample(start);
  read_offer_skips(first_skips);
  first_captures = snapshot_updates.size();
  note($sformatf("after the first offers: OFFER_SKIPS %0d %0d %0d %0d, %0d captures",
                 first_skips[0], first_skips[1], first_skips[2], first_skips[3], first_captures));
  check(first_captures == NUM_ACQ_SLOTS, $sformatf(
        "%0d captures of the first offers, one per slot (%0d) expected", first_captures,
        NUM_ACQ_SLOTS));
  check(first_skips[CLIENT] + first_captures == channels, $sformatf(
        "client %0d: %0d skips and %0d captures of %0d first offers", CLIENT,
        first_skips[CLIENT], first_captures, channels));
  check(first_skips[BLOCKED] == BLOCKED_CHANNELS, $sformatf(
        "client %0d skipped %0d first offers, %0d expected", BLOCKED, first_skips[BLOCKED],
        BLOCKED_CHANNELS));

  stream_polling(start + longint'(WINDOWS) * period - STOP_MARGIN, 4'(1 << CLIENT));
  read_value(buf_in_use_addr(CLIENT), in_use, PROT_PRIV);
  note($sformatf("%0d results, %0d buffers in use", acq_seen.size(), in_use));

  note("one acquiring record per window of every channel, in order");
  ring_counts(CLIENT, head, drops);
  check(head == channels * WINDOWS && drops == 0, $sformatf(
        "client %0d HEAD %0d DROP_COUNT %0d, %0d and 0 expected", CLIENT, head, drops,
        channels * WINDOWS));
  ring_counts(BLOCKED, head, drops);
  check(head == BLOCKED_CHANNELS * WINDOWS && drops == 0, $sformatf(
        "client %0d HEAD %0d DROP_COUNT %0d, %0d and 0 expected", BLOCKED, head, drops,
        BLOCKED_CHANNELS * WINDOWS));
  for (int n = 0; n < NUM_CHANNELS; n++) begin
    check_channel_records(client_of[n], n, start, WINDOWS, 0);
  end
  foreach (acq_seen[k]) begin
    check(!acq_seen[k].found && !acq_seen[k].search && acq_seen[k].client == CLIENT, $sformatf(
          "result %0d: client %0d channel %0d found %0d search %0d",
          k,
          acq_seen[k].client,
          acq_seen[k].channel,
          acq_seen[k].found,
          acq_seen[k].search
          ));
  end

  // An acquiring window leaves the tracking bank with its NCO update, so the
  // updates count the offers. An offer that came while the channel's job was
  // between its first snapshot sample and its result may have been ignored,
  // either at once or when it was held to the snapshot's close.
  note("skipped offers of each client");
  for (int n = 0; n < NUM_CHANNELS; n++) begin
    offers[n] = 0;
    ignorable[n] = 0;
  end
  foreach (nco_updates[k]) begin
    offers[nco_updates[k].update.slot]++;
    foreach (engine_results[r]) begin
      if (int'(engine_results[r].result.job.channel) == int'(nco_updates[k].update.slot) &&
          time_reached(nco_updates[k].now, engine_results[r].result.job.first_time[0]) &&
          !time_reached(nco_updates[k].now, sample_time_t'(engine_results[r].sample + 32))) begin
        ignorable[nco_updates[k].update.slot]++;
      end
    end
  end
  for (int n = 0; n < NUM_CHANNELS; n++) begin
    check(offers[n] == WINDOWS + 1, $sformatf(
          "channel %0d made %0d offers, one per window and one for the window after the last (%0d) expected",
          n, offers[n], WINDOWS + 1));
  end
  read_offer_skips(skips);
  captures = snapshot_updates.size();
  client_offers = 0;
  client_ignorable = 0;
  for (int n = 0; n < channels; n++) begin
    client_offers += offers[n];
    client_ignorable += ignorable[n];
  end
  note($sformatf(
       "OFFER_SKIPS %0d %0d %0d %0d; client %0d made %0d offers, %0d captures, %0d offers may be ignored",
       skips[0], skips[1], skips[2], skips[3], CLIENT, client_offers, captures, client_ignorable));
  check(skips[BLOCKED] == BLOCKED_CHANNELS * (WINDOWS + 1), $sformatf(
        "client %0d OFFER_SKIPS %0d, every offer of its channels (%0d) expected", BLOCKED,
        skips[BLOCKED], BLOCKED_CHANNELS * (WINDOWS + 1)));
  check(skips[CLIENT] + captures <= client_offers &&
            skips[CLIENT] + captures + client_ignorable >= client_offers, $sformatf(
        "client %0d OFFER_SKIPS %0d, %0d offers less %0d captures less at most %0d ignored expected",
        CLIENT, skips[CLIENT], client_offers, captures, client_ignorable));
  for (int c = 0; c < NUM_CLIENTS; c++) begin
    if (c != CLIENT && c != BLOCKED) begin
      check(skips[c] == 0, $sformatf("client %0d without channels OFFER_SKIPS %0d", c, skips[c]));
    end
  end

  // The first eight channels take the slots at their first offers, and the
  // others wait in enable order, so channel n has n - 8 channels ahead
  note("waiting bound of the channels that waited from the first window");
  check(period >= (TEST_OFFSETS + 292 + guard) * TEST_DECIM + 4128 &&
            period >= (356 + 2 * guard) * TEST_DECIM + 302, $sformatf(
        "PERIOD %0d is below the shortest period of the waiting bound", period));
  for (int n = 0; n < NUM_CHANNELS; n++) first_window[n] = -1;
  grid = start - longint'(TEST_OFFSETS / 2 + guard) * TEST_DECIM;
  foreach (engine_jobs[k]) begin
    job_start = longint'(engine_jobs[k].job.first_time[0]);
    if (first_window[engine_jobs[k].job.channel] < 0) begin
      first_window[engine_jobs[k].job.channel] = int'((job_start - grid + period / 2) / period);
    end
  end
  for (int n = 0; n < channels; n++) begin
    if (n < NUM_ACQ_SLOTS) begin
      check(first_window[n] == 0, $sformatf(
            "channel %0d first collected window %0d, 0 expected", n, first_window[n]));
      continue;
    end
    waited = n - NUM_ACQ_SLOTS;
    bound = (waited + 1) + (waited / NUM_ACQ_SLOTS + 1) * (BURSTS + 1);
    note($sformatf("channel %0d: %0d ahead, first collected window %0d, bound %0d", n, waited,
                   first_window[n], bound));
    if (first_window[n] >= 0) begin
      check(first_window[n] <= int'(bound), $sformatf(
            "channel %0d started collecting at window %0d, after its bound %0d", n,
            first_window[n], bound));
    end else begin
      check(bound >= WINDOWS, $sformatf(
            "channel %0d never collected, but its bound is window %0d", n, bound));
    end
  end

  // One-burst jobs free their slots every other window, so every channel
  // completes a job
  for (int n = 0; n < channels; n++) begin
    check(results_of(CLIENT, n) >= 1, $sformatf(
          "channel %0d completed no job in %0d windows", n, WINDOWS));
  end
endtask

// Input sample count at which the design reaches a sample time
function automatic longint unsigned accepted_at(input longint unsigned time_value);
  return time_preset_accepted + ((time_value - time_preset) % TIME_MODULUS);
endfunction

// Every NCO update of the tracking bank must come before the frame of its epoch
function automatic int unsigned late_updates(output longint slack_min);
  int unsigned late;
  longint slack;
  late = 0;
  slack_min = longint'(TIME_MODULUS);
  foreach (nco_updates[k]) begin
    slack = longint'(signed'(48'(nco_updates[k].update.epoch - nco_updates[k].now)));
    if (slack < slack_min) slack_min = slack;
    if (time_reached(nco_updates[k].now, nco_updates[k].update.epoch)) begin
      late++;
      if (late <= 8) begin
        check(1'b0, $sformatf(
              "slot %0d update for epoch %h sent at %h, %0d samples late",
              nco_updates[k].update.slot,
              nco_updates[k].update.epoch,
              nco_updates[k].now,
              -slack
              ));
      end
    end
  end
  return late;
endfunction

// A retained-set hand-off 0.3 s old lands while 24 windows close together
task automatic test_long_handoff_search();
`ifdef CTR_SAMPLE_COUNT_PATH
  localparam int unsigned CLIENT = 0;
  localparam int unsigned SEARCH_CHANNEL = 0;
  localparam int unsigned OFFSETS = 64;
  localparam int unsigned HOLD_WINDOW = 2;
  localparam int unsigned WINDOWS = 5;
  localparam longint unsigned SETUP_LEAD = 512;
  // Hand-off target ahead of the close, and the time of one verification.
  // The later the hand-off, the longer it holds the results of the window.
  localparam longint unsigned HANDOFF_LEAD = 60;
  localparam longint unsigned VERIFY_SAMPLES = 130;
  // Set close to the held window's preamble start: with the guard rows and
  // the spread of the peak row this gives 255 or 256 propagations
  localparam longint unsigned SET_AGE = 8_323_750;
  // Samples from a tracking window's close to its update epoch, and the
  // longest hold of a hand-off search (73 cycles for each of the 64
  // propagations and 24 for other channels' tokens)
  localparam longint unsigned TRACK_EPOCH = 4096;
  localparam longint unsigned HANDOFF_HOLD_CYCLES = 4696;
  int unsigned bursts;
  longint unsigned start;
  longint unsigned set_close;
  longint unsigned job_samples;
  longint unsigned close_time;
  longint unsigned target;
  longint unsigned issued;
  longint unsigned first_update_cycle;
  longint slack_min;
  longint held_slack;
  longint slack;
  int unsigned late;
  int unsigned records_before;
  int unsigned results_before;
  int unsigned per_channel[NUM_CHANNELS];
  apb_data_t status;
  apb_data_t handoff_seq;
  apb_data_t head;
  apb_data_t drops;
  chan_setup_t search;
  chan_setup_t tracked;
  record_t record;
  bit handoff_record;

  check(probe_bound && track_probe_bound, "the engine and tracking bank probes are not bound");
  bursts = COMBINE_EN ? 2 : 1;

  note("fill set 0 from a capture job of channel 0");
  configure_ring(CLIENT, 12);
  give_all_slots(CLIENT);
  u_apb.write(client_addr(CLIENT, SET_CMD), set_cmd_word(SET_OP_RETAIN, 0, SEARCH_CHANNEL));
  search = cold_setup(bursts);
  search.hypotheses = 1;
  search.offsets = OFFSETS;
  start = u_source.accepted + START_LEAD;
  setup_channel(SEARCH_CHANNEL, CLIENT, start, search);
  start_stream();
  wait_set_state(CLIENT, 0, SET_HELD, start + longint'(2 * bursts + 2) * period, status);
  u_apb.write(chan_addr(CLIENT, SEARCH_CHANNEL, CHAN_CTRL), 32'h0);
  wait_channel_idle(CLIENT, SEARCH_CHANNEL, 64'd1_000_000);
  poll_acq(CLIENT);
  check(engine_jobs.size() != 0 && engine_results.size() != 0, "set held without an engine job");
  if (engine_jobs.size() == 0 || engine_results.size() == 0) return;
  set_close = longint'(engine_results[0].result.job.last_close);
  job_samples = engine_results[0].sample - engine_jobs[0].sample;
  note($sformatf("set 0 held, last close %0d, engine job %0d samples", set_close, job_samples));

  // Stand in for 0.3 s of idle stream by moving the sample counter on
  note("move the sample time on by about 0.3 s");
  u_source.stop();
  repeat (256) @(posedge clk_i);
  time_preset_accepted = u_source.accepted;
  start = set_close + SET_AGE - HOLD_WINDOW * longint'(period);
  time_preset = (start - START_LEAD - SETUP_LEAD) % TIME_MODULUS;
  preset_sample_time(TIME_W'(time_preset));
  start_stream();
  wait_for_sample(time_preset_accepted + SETUP_LEAD / 2);

  // Channel 0 acquires without captures, the other 23 track 64-offset windows
  note($sformatf("24 channels with aligned 64-offset windows from %0d", start));
  records_before = u_scoreboard.records[CLIENT].size();
  results_before = acq_seen.size();
  nco_updates.delete();
  u_apb.write(slot_quota_addr(CLIENT), 32'd0, PROT_PRIV);
  search.verify = REG_VERIFY_MAX;
  search.cfar_threshold = 32'h0800;
  search.lock_threshold = 0;
  setup_channel(SEARCH_CHANNEL, CLIENT, start, search);
  tracked = cold_setup(1);
  tracked.warm = 1'b1;
  tracked.hypotheses = 1;
  tracked.offsets = OFFSETS;
  for (int n = 1; n < NUM_CHANNELS; n++) setup_channel(n, CLIENT, start, tracked);
  check(design_time(u_source.accepted) + START_LEAD - SETUP_LEAD / 2 <= start, $sformatf(
        "set-up ended at %0d, too late for the first window at %0d",
        design_time(u_source.accepted), start));

  // Close time of the held window from the epochs of the window before it
  note("wait for the updates of the window before the held one");
  while (nco_updates.size() < (HOLD_WINDOW + 1) * NUM_CHANNELS &&
         u_source.accepted < accepted_at(start + HOLD_WINDOW * longint'(period))) begin
    repeat (POLL_CYCLES) @(posedge clk_i);
  end
  check(nco_updates.size() >= (HOLD_WINDOW + 1) * NUM_CHANNELS, $sformatf(
        "%0d NCO updates before window %0d", nco_updates.size(), HOLD_WINDOW));
  close_time = longint'(nco_updates[$].update.epoch) - TRACK_EPOCH + longint'(period);
  target = close_time - HANDOFF_LEAD - VERIFY_SAMPLES - job_samples;
  note($sformatf("window %0d closes at %0d, search at %0d", HOLD_WINDOW, close_time, target));
  wait_for_sample(accepted_at(target));
  issued = design_time(u_source.accepted);
  u_apb.write(client_addr(CLIENT, SET_CMD), set_cmd_word(SET_OP_SEARCH, 0, SEARCH_CHANNEL));
  first_update_cycle = 0;
  stream_polling(accepted_at(start + longint'(WINDOWS) * period - STOP_MARGIN), 4'(1 << CLIENT));

  // The peak lies about 255 periods before its window, beyond HANDOFF_PASSES
  note("hand-off of the search is refused");
  check(handoffs_taken.size() == 1 && handoff_acks.size() == 1, $sformatf(
        "%0d hand-offs and %0d acknowledgements, 1 each expected", handoffs_taken.size(),
        handoff_acks.size()));
  check(acq_seen.size() == results_before + 1 && acq_seen[$].search &&
            acq_seen[$].channel == SEARCH_CHANNEL, $sformatf(
        "%0d results after the set was held, one search of set 0 expected",
        acq_seen.size() - results_before));
  check(acq_seen.size() != 0 && !acq_seen[$].found, "a hand-off 255 periods old was accepted");
  read_value(client_addr(CLIENT, ACQ_HANDOFF_SEQ), handoff_seq);
  check(handoff_seq == 0, $sformatf("ACQ_HANDOFF_SEQ %0d after a refused hand-off", handoff_seq));
  if (handoffs_taken.size() != 0 && handoff_acks.size() != 0) begin
    foreach (nco_updates[k]) begin
      if (first_update_cycle == 0 &&
          nco_updates[k].update.epoch == sample_time_t'(close_time + TRACK_EPOCH)) begin
        first_update_cycle = nco_updates[k].cycle;
      end
    end
    note($sformatf(
         "search issued at %0d, hand-off taken at %0d, %0d samples before window %0d closed and %0d cycles before its first update, answered %0d cycles later",
         issued, handoff_times[0], longint'(close_time) - longint'(handoff_times[0]), HOLD_WINDOW,
         longint'(first_update_cycle) - longint'(handoffs_taken[0]),
         handoff_acks[0] - handoffs_taken[0]));
    check(first_update_cycle > handoffs_taken[0], $sformatf(
          "the hand-off came after the results of window %0d, so it held none of them",
          HOLD_WINDOW));
    check(handoff_acks[0] - handoffs_taken[0] <= HANDOFF_HOLD_CYCLES, $sformatf(
          "the hand-off search took %0d cycles, at most %0d expected",
          handoff_acks[0] - handoffs_taken[0], HANDOFF_HOLD_CYCLES));
  end

  note("every NCO update before its epoch");
  late = late_updates(slack_min);
  held_slack = longint'(TIME_MODULUS);
  foreach (nco_updates[k]) begin
    if (nco_updates[k].update.epoch == sample_time_t'(close_time + TRACK_EPOCH)) begin
      slack = longint'(signed'(48'(nco_updates[k].update.epoch - nco_updates[k].now)));
      if (slack < held_slack) held_slack = slack;
    end
  end
  note($sformatf(
       "%0d updates, %0d late, least margin %0d samples, %0d after the windows that closed at %0d",
       nco_updates.size(), late, slack_min, held_slack, close_time));
  check(late == 0, $sformatf("%0d NCO updates after their epochs", late));
  check(nco_updates.size() >= WINDOWS * NUM_CHANNELS, $sformatf(
        "%0d NCO updates for %0d windows of 24 channels", nco_updates.size(), WINDOWS));

  note("one record per window of every channel");
  ring_counts(CLIENT, head, drops);
  check(drops == 0, $sformatf("DROP_COUNT %0d", drops));
  for (int n = 0; n < NUM_CHANNELS; n++) per_channel[n] = 0;
  handoff_record = 1'b0;
  for (int k = records_before; k < u_scoreboard.records[CLIENT].size(); k++) begin
    record = unpack_record(u_scoreboard.records[CLIENT][k]);
    check(record.seq == per_channel[record.channel], $sformatf(
          "channel %0d record %0d has seq %0d", record.channel, per_channel[record.channel],
          record.seq));
    if (record.channel == SEARCH_CHANNEL &&
        (record.flags[FLAG_HANDOFF] || record.lock_state != LOCK_ACQUIRING)) begin
      handoff_record = 1'b1;
    end
    per_channel[record.channel]++;
  end
  for (int n = 0; n < NUM_CHANNELS; n++) begin
    check(per_channel[n] == WINDOWS, $sformatf(
          "channel %0d has %0d records, %0d expected", n, per_channel[n], WINDOWS));
  end
  check(!handoff_record, $sformatf(
        "channel %0d left acquisition after the refused hand-off", SEARCH_CHANNEL));
`else
  check(1'b0, "the long hand-off search needs CTR_SAMPLE_COUNT_PATH, the counter's hierarchical name");
`endif
endtask

// Tests of this file
task automatic run_corner_tests(input string name);
  case (name)
    "sample_count_wrap": test_sample_count_wrap();
    "offer_queue_overflow": test_offer_queue_overflow();
    "long_handoff_search": test_long_handoff_search();
    default: run_limit_tests(name);
  endcase
endtask
