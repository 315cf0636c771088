// Restart storm and held hand-off tests, included in ctr_tb

// Slow bus of ctr_pacing_tests.sv, with the ready-stall bound and the faster
// client's ring of these tests
localparam int unsigned RESTART_READY_BOUND = 512;
localparam int unsigned RESTART_FAST_RING_LOG2 = 8;
localparam longint unsigned RESTART_WAIT_LIMIT = 2_000_000;

// Restart storm: 22 channels of the slow client, 2 tracking channels of the fast one
localparam int unsigned STORM_CLIENT = 1;
localparam int unsigned STORM_FAST_CLIENT = 3;
localparam int unsigned STORM_CHANNELS = 22;
localparam int unsigned STORM_FAST_CHANNELS = NUM_CHANNELS - STORM_CHANNELS;
localparam int unsigned STORM_MAX_STARTS = 5;
localparam int unsigned STORM_FAST_WINDOWS_MIN = 4;
localparam longint unsigned STORM_FIRST_DELAY = 2000;
localparam longint unsigned STORM_BEHIND_AHEAD = 20_000;
localparam longint unsigned STORM_CAPTURED_AHEAD = 4_000_000;
localparam longint unsigned STORM_PERIOD_FIRST = 20_000_000;
localparam longint unsigned STORM_PERIOD_STEP = 386_857;

// The NCO update of a window after a result leaves at least 14,266 cycles
// (891 whole samples) before its epoch, and that of a start at least 58 samples
localparam longint unsigned RESULT_UPDATE_MARGIN = 891;

// Held hand-off: the search channel of the slow client and the tracked channel of another
localparam int unsigned HELD_CLIENT = 2;
localparam int unsigned HELD_CHANNEL = 9;
localparam int unsigned OTHER_CLIENT = 0;
localparam int unsigned OTHER_CHANNEL = 4;
localparam longint unsigned HELD_PERIODS_BACK = 120;
localparam longint unsigned HELD_AHEAD = 2000;
localparam int unsigned HELD_VERIFY = 1;
localparam int unsigned HELD_CFAR = 32'h0800;

// Bounds of "Order of inputs": a hand-off waits at most 24,929 cycles and is
// answered 74 cycles after it is taken. Beside a catch-up held by this bus it
// waits at most for one pass that is not held and the tokens ahead of it,
// because a burst is chosen at least 1,541 cycles after the one before it, so
// the record of such a pass holds the next. The bound allows that twice.
localparam longint unsigned HANDOFF_WAIT_MAX = 24_929;
localparam longint unsigned HANDOFF_ANSWER_CYCLES = 74;
localparam longint unsigned HELD_TAKE_MAX = 2 * (73 + 24);

// An accepted hand-off searches for its window, 73 cycles for each further
// propagation, at most HANDOFF_PASSES in all
localparam longint unsigned HANDOFF_PASS_CYCLES = 73;
localparam longint unsigned HANDOFF_SEARCH_MAX = HANDOFF_ANSWER_CYCLES + HANDOFF_PASS_CYCLES * 63;

// Scheduler steps after a result: a verification of at most 2,048 + 8 cycles,
// tracking jobs ahead of it, and 4 cycles to form the hand-off
localparam longint unsigned VERIFY_STEP_CYCLES = 2056;
localparam longint unsigned TRACKING_AHEAD_CYCLES = 48 * 2052;
localparam longint unsigned HANDOFF_FORM_CYCLES = 4;

typedef struct {
  bit              behind;
  longint unsigned burst_period;
  int unsigned     decim;
  int unsigned     offsets;
  int              centre;
  longint unsigned start;
} storm_channel_t;

storm_channel_t storm_setting[STORM_CHANNELS];
bit storm_warm[STORM_CHANNELS][STORM_MAX_STARTS];
int unsigned storm_starts[STORM_CHANNELS];
longint unsigned storm_taken_first[STORM_MAX_STARTS];
longint unsigned storm_taken_last[STORM_MAX_STARTS];
int unsigned storm_confirmed;

// Settings of storm channel n, half of them with START far behind
function automatic storm_channel_t storm_channel(input int unsigned n, input longint unsigned count);
  int unsigned decims[7] = '{64, 96, 128, 160, 192, 224, 256};
  int unsigned offsets[6] = '{10, 16, 24, 32, 48, 64};
  int centres[6] = '{0, 1_500_000, -3_000_000, 6_108_397, -6_108_397, 700_001};
  storm_channel_t setting;
  longint unsigned periods_back;
  setting.behind = (n % 2 == 0);
  setting.burst_period = STORM_PERIOD_FIRST + longint'(n) * STORM_PERIOD_STEP;
  setting.decim = decims[n%7];
  setting.offsets = offsets[n%6];
  setting.centre = centres[(5*n)%6];
  periods_back = 3 + longint'((n / 2) % 6);
  if (setting.behind) begin
    setting.start = time_sum(count, longint'(STORM_BEHIND_AHEAD) -
                                        longint'(periods_back * setting.burst_period));
  end else begin
    setting.start = time_sum(count, longint'(STORM_CAPTURED_AHEAD) + 10_000 * longint'(n));
  end
  return setting;
endfunction

// Predicted state of window k of a start, with rate 0
function automatic grid_state_t storm_window(input storm_channel_t setting, input int unsigned k);
  grid_state_t state;
  longint factor;
  factor = carrier_factor(CARRIER_FREQ_RESET);
  state = '{toa: (setting.start % TIME_MODULUS) << TOA_FRAC_W,
            freq: longint'(setting.centre) <<< 16, rate: 0};
  for (int unsigned j = 0; j < k; j++) state = propagate_grid(state, setting.burst_period, factor);
  return state;
endfunction

// Windows of a start that cannot settle when the bank takes it at sample time taken
function automatic int unsigned storm_unsettled(input storm_channel_t setting, input bit warm,
                                                input longint unsigned taken);
  grid_state_t state;
  longint factor;
  longint unsigned snapshot_lead;
  longint unsigned window_start;
  longint unsigned settled_from;
  factor = carrier_factor(CARRIER_FREQ_RESET);
  snapshot_lead = warm ? 0 :
      longint'(guard_rows(decim_t'(setting.decim))) * setting.decim + TRACK_OFFER_MARGIN;
  state = storm_window(setting, 0);
  for (longint unsigned k = 0; k <= TRACK_MAX_PASSES; k++) begin
    if (k > 0) state = propagate_grid(state, setting.burst_period, factor);
    window_start = (((state.toa + 32) >> TOA_FRAC_W) + TIME_MODULUS -
                    longint'(setting.offsets / 2) * setting.decim) % TIME_MODULUS;
    settled_from = time_sum(taken, TRACK_LEAD + TRACK_LEAD_STEP * k + 20 * setting.decim +
                                       snapshot_lead);
    if (signed_time(window_start - settled_from) >= 0) return int'(k);
  end
  return int'(TRACK_MAX_PASSES);
endfunction

// Write every register of a storm channel but CTRL
task automatic storm_setup_channel(input int unsigned n);
  storm_channel_t setting;
  setting = storm_setting[n];
  u_apb.write(owner_addr(n), STORM_CLIENT, PROT_PRIV);
  u_apb.write(chan_addr(STORM_CLIENT, n, CHAN_PREAMBLE_LO), TEST_PREAMBLE);
  u_apb.write(chan_addr(STORM_CLIENT, n, CHAN_PREAMBLE_HI), 32'h0);
  u_apb.write(chan_addr(STORM_CLIENT, n, CHAN_FORMAT), format_word(
              TEST_PREAMBLE_LEN, setting.decim, setting.offsets));
  u_apb.write(chan_addr(STORM_CLIENT, n, CHAN_PERIOD), apb_data_t'(setting.burst_period));
  u_apb.write(chan_addr(STORM_CLIENT, n, CHAN_START_LO), setting.start[31:0]);
  u_apb.write(chan_addr(STORM_CLIENT, n, CHAN_START_HI), apb_data_t'(setting.start[47:32]));
  u_apb.write(chan_addr(STORM_CLIENT, n, CHAN_CENTRE_FREQ), apb_data_t'(setting.centre));
  u_apb.write(chan_addr(STORM_CLIENT, n, CHAN_CENTRE_RATE), 32'h0);
  u_apb.write(chan_addr(STORM_CLIENT, n, CHAN_ACQ), acq_word(1, 1, 0, 1, 3));
  u_apb.write(chan_addr(STORM_CLIENT, n, CHAN_CFAR_THRESHOLD), 32'hFFFF);
  u_apb.write(chan_addr(STORM_CLIENT, n, CHAN_LOCK), lock_word(UNREACHABLE_CN0, 15));
endtask

// Starts seen so far: window 0 updates of a captured channel, records of sequence 0 of a
// channel whose window 0 cannot settle
function automatic int unsigned storm_starts_seen(input int unsigned n);
  record_t record;
  int unsigned count;
  count = 0;
  if (storm_setting[n].behind) begin
    for (int k = 0; k < u_scoreboard.records[STORM_CLIENT].size(); k++) begin
      record = unpack_record(u_scoreboard.records[STORM_CLIENT][k]);
      if (int'(record.channel) == n && record.seq == 0) count++;
    end
  end else begin
    foreach (nco_updates[k]) if (int'(nco_updates[k].update.slot) == n) count++;
  end
  return count;
endfunction

// Updates of a storm channel logged from index first on
function automatic int unsigned storm_updates_since(input int unsigned n, input int first);
  int unsigned count;
  count = 0;
  for (int k = first; k < nco_updates.size(); k++) begin
    if (int'(nco_updates[k].update.slot) == n) count++;
  end
  return count;
endfunction

task automatic storm_check_drops(input string when);
  apb_data_t drops;
  read_value(client_addr(STORM_CLIENT, DROP_COUNT), drops);
  note($sformatf("%s: DROP_COUNT %0d, %0d records written, %0d bursts issued", when, drops,
                 u_scoreboard.okay_count[STORM_CLIENT], u_mem.aw_count[STORM_CLIENT]));
  check(drops == 0, $sformatf("%s: DROP_COUNT %0d with the ring far from full", when, drops));
endtask

// Stop and restart channels back to back within one stall of AWREADY
task automatic storm_round(input string name, input bit odd_only, input bit restart);
  longint unsigned first;
  int unsigned s;

  // Begin in the cycle after a ready pulse, so the next pulse is 512 cycles away
  do @(negedge clk_i); while (awready !== 1'b1);
  @(posedge clk_i);
  first = cycle;
  if (restart) begin
    s = 0;
    for (int n = 0; n < STORM_CHANNELS; n++) begin
      if (odd_only && storm_setting[n].behind) continue;
      s = storm_starts[n];
      storm_taken_first[s] = longint'(u_source.accepted) - 2;
    end
  end
  for (int n = 0; n < STORM_CHANNELS; n++) begin
    if (odd_only && storm_setting[n].behind) continue;
    u_apb.write(chan_addr(STORM_CLIENT, n, CHAN_CTRL), 32'h0);
    if (restart) begin
      s = storm_starts[n];
      storm_warm[n][s] = ((n / 2) + s) % 2 == 1;
      u_apb.write(chan_addr(STORM_CLIENT, n, CHAN_CTRL), storm_warm[n][s] ? 32'h3 : 32'h1);
      storm_starts[n]++;
    end
  end
  note($sformatf("%s: %0d CTRL writes in %0d cycles after an AWREADY pulse", name,
                 (restart ? 2 : 1) * (odd_only ? STORM_CHANNELS / 2 : STORM_CHANNELS),
                 cycle - first));
  check(cycle - first < PACING_READY_PERIOD - 1, $sformatf(
        "%s took %0d cycles, longer than one stall", name, cycle - first));
endtask

// Wait until every storm channel shows the starts written so far
task automatic storm_wait_starts(input string name);
  longint unsigned waited;
  bit seen;
  int unsigned last_start;
  waited = 0;
  forever begin
    seen = 1'b1;
    for (int n = 0; n < STORM_CHANNELS; n++) begin
      if (storm_starts_seen(n) < storm_starts[n]) seen = 1'b0;
    end
    if (seen || waited >= RESTART_WAIT_LIMIT) break;
    repeat (PACING_POLL_CYCLES) @(posedge clk_i);
    waited += PACING_POLL_CYCLES;
    if (waited % 50_000 == 0) begin
      note($sformatf("%s: %0d cycles, %0d records written", name, waited,
                     u_scoreboard.okay_count[STORM_CLIENT]));
    end
  end
  note($sformatf("%s: every start seen after %0d cycles", name, waited));
  check(seen, $sformatf("%s: not every start seen within %0d cycles", name, RESTART_WAIT_LIMIT));

  // Every start written so far was taken by now
  last_start = 0;
  for (int n = 0; n < STORM_CHANNELS; n++) begin
    if (storm_starts[n] > last_start) last_start = storm_starts[n];
  end
  for (int unsigned s = storm_confirmed; s < last_start; s++) begin
    storm_taken_last[s] = longint'(u_source.accepted);
  end
  storm_confirmed = last_start;
endtask

// Check the records of one storm channel, start by start
task automatic storm_check_channel(input int unsigned n, input int completed_start);
  storm_channel_t setting;
  grid_state_t state;
  record_t record;
  int unsigned runs;
  int unsigned expected_seq;
  int unsigned unsettled;
  int unsigned s;
  bit run_open;
  bit last_aborted[STORM_MAX_STARTS];
  int unsigned last_seq[STORM_MAX_STARTS];
  lock_state_e lock;
  miss_reason_e reason;

  setting = storm_setting[n];
  runs = 0;
  run_open = 1'b0;
  expected_seq = 0;
  for (int k = 0; k < u_scoreboard.records[STORM_CLIENT].size(); k++) begin
    record = unpack_record(u_scoreboard.records[STORM_CLIENT][k]);
    if (int'(record.channel) != n) continue;

    // A record of sequence 0 opens the next start
    if (record.seq == 0) begin
      runs++;
      run_open = 1'b1;
      expected_seq = 0;
    end
    if (!run_open || runs > storm_starts[n]) begin
      check(1'b0, $sformatf("channel %0d: record of seq %0d outside the %0d starts", n,
                            record.seq, storm_starts[n]));
      continue;
    end
    s = runs - 1;
    check(record.seq == expected_seq, $sformatf(
          "channel %0d start %0d: record of seq %0d, seq %0d expected", n, s, record.seq,
          expected_seq));
    expected_seq = record.seq + 1;
    last_seq[s] = record.seq;
    last_aborted[s] = (record.miss_reason == MISS_ABORTED);

    if (record.miss_reason == MISS_ABORTED) begin
      check(record.lock_state == LOCK_ACQUIRING && record.doppler_rate == 0 &&
                record.carrier_phase == 0 && record.flags == 0 && record.misses == 0,
            $sformatf(
            "channel %0d start %0d seq %0d aborted: lock %0d rate %0d phase %0d flags %h misses %0d",
            n, s, record.seq, record.lock_state, record.doppler_rate, record.carrier_phase,
            record.flags, record.misses));
    end else begin
      lock = storm_warm[n][s] ? LOCK_PULL_IN : LOCK_ACQUIRING;
      reason = storm_warm[n][s] ? MISS_NOT_SETTLED : MISS_ACQUIRING;
      state = storm_window(setting, record.seq);
      check(record.lock_state == lock && record.miss_reason == reason &&
                longint'(record.toa) == state.toa, $sformatf(
            "channel %0d start %0d seq %0d: lock %0d miss %0d toa %h, %0d, %0d and %h expected",
            n, s, record.seq, record.lock_state, record.miss_reason, record.toa, lock, reason,
            state.toa));
      check(record.doppler == record_doppler(state.freq) && record.doppler_rate == 0 &&
                record.carrier_phase == 0 && record.cn0 == 0 && record.flags == 0 &&
                record.misses == 0, $sformatf(
            "channel %0d start %0d seq %0d: Doppler %0d (%0d expected) rate %0d phase %0d C/N0 %h flags %h misses %0d",
            n, s, record.seq, record.doppler, record_doppler(state.freq), record.doppler_rate,
            record.carrier_phase, record.cn0, record.flags, record.misses));
    end
  end
  check(runs == storm_starts[n], $sformatf("channel %0d: records of %0d starts, %0d expected", n,
                                           runs, storm_starts[n]));

  // A start ends with the aborted record of the window it opened, or with a
  // window that cannot settle when the stop ended its catch-up
  for (int unsigned t = 0; t < runs && t < storm_starts[n]; t++) begin
    unsettled = storm_unsettled(setting, storm_warm[n][t], storm_taken_first[t]);
    check(unsettled == storm_unsettled(setting, storm_warm[n][t], storm_taken_last[t]) &&
              unsettled < TRACK_MAX_PASSES, $sformatf(
          "channel %0d start %0d: %0d or %0d windows cannot settle, the stimulus must fix fewer than MAX_PASSES",
          n, t, unsettled, storm_unsettled(setting, storm_warm[n][t], storm_taken_last[t])));
    if (last_aborted[t]) begin
      check(last_seq[t] == unsettled, $sformatf(
            "channel %0d start %0d: aborted window %0d, %0d windows cannot settle", n, t,
            last_seq[t], unsettled));
    end else begin
      check(last_seq[t] < unsettled && int'(t) != completed_start, $sformatf(
            "channel %0d start %0d ends at window %0d that cannot settle, %0d cannot settle%s", n,
            t, last_seq[t], unsettled,
            int'(t) == completed_start ? ", and this start was left to open its window" : ""));
    end
  end
endtask

// Check the windows, records and NCO updates of a tracking channel of the fast client
task automatic storm_check_fast(input int unsigned channel, input longint unsigned start,
                                input int unsigned windows);
  nco_update_seen_t seen[$];
  longint lead;
  foreach (nco_updates[k]) begin
    if (int'(nco_updates[k].update.slot) == channel) seen.push_back(nco_updates[k]);
  end
  check_channel_records(STORM_FAST_CLIENT, channel, start, windows, 15);
  check(seen.size() >= windows, $sformatf(
        "channel %0d: %0d NCO updates for %0d windows", channel, seen.size(), windows));
  foreach (seen[k]) begin
    lead = signed_time(longint'(seen[k].update.epoch) - longint'(seen[k].now));
    check(lead >= longint'(k == 0 ? START_UPDATE_MARGIN : RESULT_UPDATE_MARGIN), $sformatf(
          "channel %0d update %0d left %0d samples before its epoch", channel, k, lead));
    if (k >= 2) begin
      check(signed_time(longint'(seen[k].update.epoch) - longint'(seen[k-1].update.epoch)) ==
                longint'(period), $sformatf(
            "channel %0d: epochs %0d and %0d are %0d samples apart, PERIOD %0d expected", channel,
            k - 1, k, signed_time(longint'(seen[k].update.epoch) -
                                  longint'(seen[k-1].update.epoch)), period));
    end
  end
  if (seen.size() != 0) begin
    note($sformatf("channel %0d: %0d records, %0d NCO updates, last lead %0d samples", channel,
                   windows, seen.size(),
                   signed_time(longint'(seen[$].update.epoch) - longint'(seen[$].now))));
  end
endtask

// 22 channels of one client restarted within single stalls of a slow bus, beside a fast client
task automatic test_pacing_restart_storm();
  longint unsigned count;
  longint unsigned fast_start;
  longint unsigned target;
  longint unsigned waited;
  int unsigned fast_windows;
  int first_update;
  bit opened;
  apb_data_t head;
  apb_data_t drops;

  check(track_probe_bound, "the tracking bank probe is not bound");
  note($sformatf(
       "slow bus: ready in one cycle of %0d, B up to %0d cycles for client %0d, 0 for client %0d",
       PACING_READY_PERIOD, PACING_B_LATENCY_MAX, STORM_CLIENT, STORM_FAST_CLIENT));
  u_apb.write(MGMT_CARRIER_FREQ, CARRIER_FREQ_RESET, PROT_PRIV);
  u_apb.write(slot_quota_addr(STORM_CLIENT), 32'd0, PROT_PRIV);
  u_apb.write(slot_quota_addr(STORM_FAST_CLIENT), 32'd0, PROT_PRIV);
  configure_ring(STORM_CLIENT, PACING_RING_LOG2);
  configure_ring(STORM_FAST_CLIENT, RESTART_FAST_RING_LOG2);
  u_mem.set_ready_period(PACING_READY_PERIOD, PACING_AW_READY_PHASE, PACING_W_READY_PHASE);
  u_mem.set_latency_range(STORM_CLIENT, 0, PACING_B_LATENCY_MAX);
  u_mem.set_latency(STORM_FAST_CLIENT, 0);
  start_stream();
  wait_for_sample(64);

  // Fast client tracks two channels through the whole storm
  count = u_source.accepted;
  fast_start = count + START_LEAD;
  for (int n = STORM_CHANNELS; n < NUM_CHANNELS; n++) begin
    configure_channel(n, STORM_FAST_CLIENT, fast_start, 15);
  end

  // Storm channels, odd ones with window 0 far ahead, even ones with START 3 to 8 periods back
  count = u_source.accepted;
  for (int n = 0; n < STORM_CHANNELS; n++) begin
    storm_setting[n] = storm_channel(n, count);
    storm_starts[n] = 0;
    storm_setup_channel(n);
  end
  note($sformatf("%0d channels of client %0d set up at sample %0d, PERIOD %0d to %0d",
                 STORM_CHANNELS, STORM_CLIENT, count, storm_setting[0].burst_period,
                 storm_setting[STORM_CHANNELS-1].burst_period));
  tail_clearing = 1'b1;
  fork
    clear_tail_loop(STORM_CLIENT);
  join_none

  // First starts one after another, then restarts while the catch-ups hold
  storm_taken_first[0] = longint'(u_source.accepted) - 2;
  for (int n = 0; n < STORM_CHANNELS; n++) begin
    storm_warm[n][0] = (n / 2) % 2 == 1;
    u_apb.write(chan_addr(STORM_CLIENT, n, CHAN_CTRL), storm_warm[n][0] ? 32'h3 : 32'h1);
    storm_starts[n] = 1;
  end
  storm_taken_last[0] = longint'(u_source.accepted);
  storm_confirmed = 1;
  repeat (STORM_FIRST_DELAY) @(posedge clk_i);
  storm_round("round 1", 1'b0, 1'b1);
  storm_wait_starts("round 1");
  storm_check_drops("round 1");

  // Restart again in the middle of the catch-ups
  storm_round("round 2", 1'b0, 1'b1);
  storm_wait_starts("round 2");
  storm_check_drops("round 2");

  // Let every catch-up open its window and the ring drain. The captured
  // channels opened theirs before the starts were seen.
  note("round 2: wait for every catch-up to open a window");
  first_update = nco_updates.size();
  waited = 0;
  do begin
    opened = 1'b1;
    for (int n = 0; n < STORM_CHANNELS; n += 2) begin
      if (storm_updates_since(n, first_update) == 0) opened = 1'b0;
    end
    if (opened) break;
    repeat (PACING_POLL_CYCLES) @(posedge clk_i);
    waited += PACING_POLL_CYCLES;
  end while (waited < RESTART_WAIT_LIMIT);
  check(opened, $sformatf("not every channel opened a window within %0d cycles of round 2",
                          RESTART_WAIT_LIMIT));
  wait_ring_quiet(STORM_CLIENT);
  note($sformatf("round 2: every window opened, ring quiet after %0d cycles", waited));

  // Stop every outstanding window, then restart the captured channels again
  // while their aborted records are still queued
  storm_round("round 3", 1'b0, 1'b1);
  waited = 0;
  do begin
    opened = 1'b1;
    for (int n = 1; n < STORM_CHANNELS; n += 2) begin
      if (storm_starts_seen(n) < storm_starts[n]) opened = 1'b0;
    end
    if (opened) break;
    @(posedge clk_i);
    waited++;
  end while (waited < RESTART_WAIT_LIMIT);
  note($sformatf("round 3: captured channels restarted after %0d cycles, %0d records written",
                 waited, u_scoreboard.okay_count[STORM_CLIENT]));
  storm_round("round 4", 1'b1, 1'b1);
  storm_wait_starts("rounds 3 and 4");
  storm_check_drops("round 4");

  // Stop everything and let the ring drain
  storm_round("final stop", 1'b0, 1'b0);
  for (int n = 0; n < STORM_CHANNELS; n++) wait_channel_idle(STORM_CLIENT, n, RESTART_WAIT_LIMIT);
  wait_ring_quiet(STORM_CLIENT);
  storm_check_drops("final stop");

  // Stream the fast channels to just before a window and drain
  fast_windows = int'((u_source.accepted + STOP_MARGIN - fast_start) / period) + 1;
  if (fast_windows < STORM_FAST_WINDOWS_MIN) fast_windows = STORM_FAST_WINDOWS_MIN;
  target = fast_start + longint'(fast_windows) * period - STOP_MARGIN;
  note($sformatf("stream to sample %0d, %0d windows of the fast channels", target, fast_windows));
  wait_for_sample(target);
  u_source.stop();
  wait_ring_quiet(STORM_FAST_CLIENT);
  wait_ring_quiet(STORM_CLIENT);
  tail_clearing = 1'b0;
  while (tail_clearer_running) @(posedge clk_i);
  note($sformatf(
       "longest AWREADY low %0d, WREADY low %0d, B latency %0d cycles",
       u_mem.longest_aw_stall,
       u_mem.longest_w_stall,
       u_mem.longest_b_latency
       ));
  check(u_mem.longest_aw_stall <= RESTART_READY_BOUND &&
            u_mem.longest_w_stall <= RESTART_READY_BOUND &&
            u_mem.longest_b_latency <= PACING_B_LATENCY_MAX,
        "bus outside the specification's bound");

  note("records of every start of the storm channels");
  ring_counts(STORM_CLIENT, head, drops);
  check(drops == 0 && head == u_scoreboard.okay_count[STORM_CLIENT], $sformatf(
        "client %0d HEAD %0d DROP_COUNT %0d, %0d records seen", STORM_CLIENT, head, drops,
        u_scoreboard.okay_count[STORM_CLIENT]));
  for (int n = 0; n < STORM_CHANNELS; n++) storm_check_channel(n, 2);

  note("records and NCO updates of the fast client");
  ring_counts(STORM_FAST_CLIENT, head, drops);
  check(drops == 0 && head == STORM_FAST_CHANNELS * fast_windows, $sformatf(
        "client %0d HEAD %0d DROP_COUNT %0d, %0d and 0 expected", STORM_FAST_CLIENT, head, drops,
        STORM_FAST_CHANNELS * fast_windows));
  for (int n = STORM_CHANNELS; n < NUM_CHANNELS; n++) storm_check_fast(n, fast_start, fast_windows);
endtask

// Index of the last result of a client from index first on, or -1
function automatic int last_result_of(input int unsigned client, input int first);
  int found;
  found = -1;
  for (int k = first; k < acq_seen.size(); k++) if (acq_seen[k].client == client) found = k;
  return found;
endfunction

// Write the settings of a search channel but START and CTRL
task automatic held_setup_search(input int unsigned client, input int unsigned channel);
  u_apb.write(chan_addr(client, channel, CHAN_ACQ), acq_word(
              COMBINE_EN ? 2 : 1, 1, HELD_VERIFY, 1, 3));
  u_apb.write(chan_addr(client, channel, CHAN_CFAR_THRESHOLD), HELD_CFAR);
  u_apb.write(chan_addr(client, channel, CHAN_LOCK), lock_word(0, 15));
endtask

// A hand-off that meets a catch-up held by its slow ring, and a hand-off of another client after it
task automatic test_pacing_handoff_held();
  int unsigned bursts;
  int unsigned generation;
  int unsigned unsettled;
  int unsigned expected_seq;
  int unsigned aborted;
  int unsigned first_record;
  int unsigned results_before;
  int first_update;
  int first_result;
  int held_index;
  int other_index;
  int result_index;
  longint unsigned start;
  longint unsigned count_before;
  longint unsigned count_after;
  longint unsigned waited;
  longint unsigned other_queued;
  longint unsigned other_result_cycle;
  longint unsigned other_offer_cycle;
  longint unsigned catch_up_update_cycle;
  longint unsigned other_bound;
  longint unsigned answer;
  apb_data_t status;
  apb_data_t head;
  apb_data_t drops;
  apb_data_t value;
  chan_setup_t setup;
  record_t record;

  check(probe_bound && track_probe_bound, "the engine and tracking bank probes are not both bound");
  bursts = COMBINE_EN ? 2 : 1;

  note("fill set 0 of each client from a capture job of its channel");
  configure_ring(HELD_CLIENT, PACING_RING_LOG2);
  configure_ring(OTHER_CLIENT, RESTART_FAST_RING_LOG2);
  for (int c = 0; c < NUM_CLIENTS; c++) u_apb.write(slot_quota_addr(c), 32'd0, PROT_PRIV);
  u_apb.write(slot_quota_addr(HELD_CLIENT), 32'd4, PROT_PRIV);
  u_apb.write(slot_quota_addr(OTHER_CLIENT), 32'd4, PROT_PRIV);
  u_apb.write(owner_addr(HELD_CHANNEL), HELD_CLIENT, PROT_PRIV);
  u_apb.write(owner_addr(OTHER_CHANNEL), OTHER_CLIENT, PROT_PRIV);
  u_apb.write(client_addr(HELD_CLIENT, SET_CMD), set_cmd_word(SET_OP_RETAIN, 0, HELD_CHANNEL));
  u_apb.write(client_addr(OTHER_CLIENT, SET_CMD), set_cmd_word(SET_OP_RETAIN, 0, OTHER_CHANNEL));
  setup = cold_setup(bursts);
  setup.hypotheses = 1;
  start = u_source.accepted + START_LEAD;
  setup_channel(HELD_CHANNEL, HELD_CLIENT, start, setup);
  setup_channel(OTHER_CHANNEL, OTHER_CLIENT, start, setup);
  start_stream();
  wait_set_state(HELD_CLIENT, 0, SET_HELD, start + longint'(2 * bursts + 2) * period, status);
  wait_set_state(OTHER_CLIENT, 0, SET_HELD, start + longint'(2 * bursts + 2) * period, status);

  // Stop both channels and take away the slots, so that only the searches use the engine
  u_apb.write(chan_addr(HELD_CLIENT, HELD_CHANNEL, CHAN_CTRL), 32'h0);
  u_apb.write(chan_addr(OTHER_CLIENT, OTHER_CHANNEL, CHAN_CTRL), 32'h0);
  u_apb.write(slot_quota_addr(HELD_CLIENT), 32'd0, PROT_PRIV);
  u_apb.write(slot_quota_addr(OTHER_CLIENT), 32'd0, PROT_PRIV);
  wait_channel_idle(HELD_CLIENT, HELD_CHANNEL, RESTART_WAIT_LIMIT);
  wait_channel_idle(OTHER_CLIENT, OTHER_CHANNEL, RESTART_WAIT_LIMIT);
  wait_ring_quiet(HELD_CLIENT);
  wait_ring_quiet(OTHER_CLIENT);

  // Let the engine finish the jobs of the old generation and report them
  waited = 0;
  while (engine_results.size() < engine_jobs.size() && waited < RESTART_WAIT_LIMIT) begin
    repeat (PACING_POLL_CYCLES) @(posedge clk_i);
    waited += PACING_POLL_CYCLES;
  end
  check(engine_results.size() == engine_jobs.size(), $sformatf(
        "%0d engine jobs and %0d results after the stops", engine_jobs.size(),
        engine_results.size()));
  repeat (HANDOFF_WAIT_MAX) @(posedge clk_i);
  poll_acq(HELD_CLIENT);
  poll_acq(OTHER_CLIENT);

  // The other channel acquires again, with a search that verifies one peak at lock threshold 0
  held_setup_search(OTHER_CLIENT, OTHER_CHANNEL);
  start = u_source.accepted + START_LEAD;
  u_apb.write(chan_addr(OTHER_CLIENT, OTHER_CHANNEL, CHAN_START_LO), start[31:0]);
  u_apb.write(chan_addr(OTHER_CLIENT, OTHER_CHANNEL, CHAN_START_HI), apb_data_t'(start[47:32]));
  first_update = nco_updates.size();
  u_apb.write(chan_addr(OTHER_CLIENT, OTHER_CHANNEL, CHAN_CTRL), 32'h1);
  waited = 0;
  while (storm_updates_since(OTHER_CHANNEL, first_update) == 0 && waited < RESTART_WAIT_LIMIT) begin
    @(posedge clk_i);
    waited++;
  end
  check(waited < RESTART_WAIT_LIMIT, $sformatf("channel %0d opened no window after its restart",
                                              OTHER_CHANNEL));

  note($sformatf("slow bus for client %0d: ready in one cycle of %0d, B up to %0d cycles",
                 HELD_CLIENT, PACING_READY_PERIOD, PACING_B_LATENCY_MAX));
  u_mem.set_ready_period(PACING_READY_PERIOD, PACING_AW_READY_PHASE, PACING_W_READY_PHASE);
  u_mem.set_latency_range(HELD_CLIENT, 0, PACING_B_LATENCY_MAX);
  u_mem.set_latency(OTHER_CLIENT, 0);
  tail_clearing = 1'b1;
  fork
    clear_tail_loop(HELD_CLIENT);
  join_none

  // Queue the search, then start its channel cold with START far behind
  held_setup_search(HELD_CLIENT, HELD_CHANNEL);
  read_value(chan_addr(HELD_CLIENT, HELD_CHANNEL, CHAN_STATUS), status);
  generation = int'(status[7:4]);
  first_record = u_scoreboard.records[HELD_CLIENT].size();
  first_update = nco_updates.size();
  first_result = engine_results.size();
  results_before = acq_seen.size();
  write_start_behind(HELD_CHANNEL, HELD_CLIENT, period, HELD_PERIODS_BACK, HELD_AHEAD, start,
                     count_before);
  note($sformatf("search of set 0 on channel %0d at generation %0d, then a cold start",
                 HELD_CHANNEL, generation));
  u_apb.write(client_addr(HELD_CLIENT, SET_CMD), set_cmd_word(SET_OP_SEARCH, 0, HELD_CHANNEL));
  u_apb.write(chan_addr(HELD_CLIENT, HELD_CHANNEL, CHAN_CTRL), 32'h1);
  read_sample_count(count_after);
  unsettled = unsettled_windows(start, period, TEST_OFFSETS, count_before - COUNT_TO_NOW, 1'b0);
  check(unsettled == unsettled_windows(start, period, TEST_OFFSETS, count_after - COUNT_TO_NOW,
                                       1'b0) && unsettled < TRACK_MAX_PASSES, $sformatf(
        "the stimulus must fix the windows that cannot settle, %0d", unsettled));
  note($sformatf("start taken between samples %0d and %0d, windows 0 to %0d cannot settle",
                 count_before, count_after, unsettled - 1));

  // Wait for the hand-off of the search
  held_index = -1;
  waited = 0;
  while (held_index < 0 && waited < RESTART_WAIT_LIMIT) begin
    foreach (handoff_channels[k]) if (handoff_channels[k] == HELD_CHANNEL) held_index = k;
    if (held_index >= 0) break;
    repeat (16) @(posedge clk_i);
    waited += 16;
  end
  check(held_index >= 0, $sformatf("no hand-off of channel %0d within %0d cycles", HELD_CHANNEL,
                                   RESTART_WAIT_LIMIT));
  if (held_index < 0) return;
  read_value(chan_addr(HELD_CLIENT, HELD_CHANNEL, CHAN_STATUS), status);
  note($sformatf("hand-off of channel %0d reached the bank %0d cycles after the start, STATUS %h",
                 HELD_CHANNEL, waited, status));
  check(int'(status[7:4]) == generation && status[CHAN_BUSY], $sformatf(
        "channel %0d STATUS %h while its catch-up runs, generation %0d and busy expected",
        HELD_CHANNEL, status, generation));

  // Search of the other client, queued once the first hand-off has reached the bank
  other_queued = cycle;
  u_apb.write(client_addr(OTHER_CLIENT, SET_CMD), set_cmd_word(SET_OP_SEARCH, 0, OTHER_CHANNEL));
  other_index = -1;
  other_result_cycle = 0;
  other_offer_cycle = 0;
  waited = 0;
  while (other_index < 0 && waited < RESTART_WAIT_LIMIT) begin
    for (int k = first_result; k < engine_results.size(); k++) begin
      if (other_result_cycle == 0 &&
          int'(engine_results[k].result.job.channel) == OTHER_CHANNEL) begin
        other_result_cycle = cycle;
      end
    end
    for (int k = held_index + 1; k < handoff_channels.size(); k++) begin
      if (handoff_channels[k] == OTHER_CHANNEL) begin
        other_index = k;
        other_offer_cycle = cycle;
      end
    end
    @(posedge clk_i);
    waited++;
  end
  check(other_index >= 0, $sformatf("no hand-off of channel %0d within %0d cycles",
                                    OTHER_CHANNEL, RESTART_WAIT_LIMIT));
  repeat (HANDOFF_WAIT_MAX + HANDOFF_ANSWER_CYCLES) @(posedge clk_i);
  poll_acq(HELD_CLIENT);
  poll_acq(OTHER_CLIENT);

  // Let the catch-up open its window, then stop the channels and drain
  waited = 0;
  while (storm_updates_since(HELD_CHANNEL, first_update) == 0 && waited < RESTART_WAIT_LIMIT) begin
    repeat (PACING_POLL_CYCLES) @(posedge clk_i);
    waited += PACING_POLL_CYCLES;
    if (waited % 100_000 == 0) begin
      note($sformatf("catch-up: %0d cycles, %0d records written", waited,
                     u_scoreboard.okay_count[HELD_CLIENT]));
    end
  end
  check(waited < RESTART_WAIT_LIMIT, $sformatf("channel %0d opened no window", HELD_CHANNEL));
  catch_up_update_cycle = 0;
  for (int k = first_update; k < nco_updates.size(); k++) begin
    if (catch_up_update_cycle == 0 && int'(nco_updates[k].update.slot) == HELD_CHANNEL) begin
      catch_up_update_cycle = nco_updates[k].cycle;
    end
  end
  u_apb.write(chan_addr(HELD_CLIENT, HELD_CHANNEL, CHAN_CTRL), 32'h0);
  u_apb.write(chan_addr(OTHER_CLIENT, OTHER_CHANNEL, CHAN_CTRL), 32'h0);
  wait_channel_idle(HELD_CLIENT, HELD_CHANNEL, RESTART_WAIT_LIMIT);
  wait_channel_idle(OTHER_CLIENT, OTHER_CHANNEL, RESTART_WAIT_LIMIT);
  wait_ring_quiet(HELD_CLIENT);
  wait_ring_quiet(OTHER_CLIENT);
  tail_clearing = 1'b0;
  while (tail_clearer_running) @(posedge clk_i);
  u_source.stop();
  note($sformatf(
       "longest AWREADY low %0d, WREADY low %0d, B latency %0d cycles",
       u_mem.longest_aw_stall,
       u_mem.longest_w_stall,
       u_mem.longest_b_latency
       ));
  check(u_mem.longest_aw_stall <= RESTART_READY_BOUND &&
            u_mem.longest_w_stall <= RESTART_READY_BOUND &&
            u_mem.longest_b_latency <= PACING_B_LATENCY_MAX,
        "bus outside the specification's bound");

  note("the hand-off beside the held catch-up");
  check(handoffs_taken.size() == handoff_offers.size() &&
            handoff_acks.size() == handoff_offers.size(), $sformatf(
        "%0d hand-offs reached the bank, %0d were taken and %0d answered", handoff_offers.size(),
        handoffs_taken.size(), handoff_acks.size()));
  if (held_index < handoffs_taken.size() && held_index < handoff_acks.size()) begin
    note($sformatf(
         "channel %0d: hand-off at cycle %0d, taken %0d cycles later, answered %0d cycles after that, accepted %0d; the catch-up opened its window %0d cycles after the hand-off",
         HELD_CHANNEL, handoff_offers[held_index],
         handoffs_taken[held_index] - handoff_offers[held_index],
         handoff_acks[held_index] - handoffs_taken[held_index], handoff_accepted[held_index],
         longint'(catch_up_update_cycle) - longint'(handoff_offers[held_index])));
    check(catch_up_update_cycle > handoff_acks[held_index], $sformatf(
          "the catch-up of channel %0d ended before its hand-off was answered", HELD_CHANNEL));
    check(handoffs_taken[held_index] - handoff_offers[held_index] <= HANDOFF_WAIT_MAX, $sformatf(
          "the hand-off waited %0d cycles, at most %0d expected",
          handoffs_taken[held_index] - handoff_offers[held_index], HANDOFF_WAIT_MAX));
    check(handoffs_taken[held_index] - handoff_offers[held_index] <= HELD_TAKE_MAX, $sformatf(
          "the hand-off waited %0d cycles beside a held catch-up, at most %0d expected",
          handoffs_taken[held_index] - handoff_offers[held_index], HELD_TAKE_MAX));
    check(handoff_acks[held_index] - handoffs_taken[held_index] == HANDOFF_ANSWER_CYCLES,
          $sformatf("the hand-off was answered %0d cycles after it was taken, %0d expected",
                    handoff_acks[held_index] - handoffs_taken[held_index],
                    HANDOFF_ANSWER_CYCLES));
    check(!handoff_accepted[held_index], "the hand-off beside a held catch-up was accepted");
  end
  result_index = last_result_of(HELD_CLIENT, results_before);
  check(result_index >= 0, $sformatf("no report of the search on channel %0d", HELD_CHANNEL));
  for (int k = results_before; k < acq_seen.size(); k++) begin
    if (acq_seen[k].client != HELD_CLIENT) continue;
    check(k == result_index && acq_seen[k].channel == HELD_CHANNEL && acq_seen[k].search &&
              acq_seen[k].set == 0 && !acq_seen[k].found, $sformatf(
          "client %0d result: channel %0d search %0d set %0d found %0d, one search of set 0 on channel %0d not found expected",
          HELD_CLIENT, acq_seen[k].channel, acq_seen[k].search, acq_seen[k].set, acq_seen[k].found,
          HELD_CHANNEL));
  end
  read_value(client_addr(HELD_CLIENT, ACQ_HANDOFF_SEQ), value);
  check(value == 0, $sformatf("ACQ_HANDOFF_SEQ %0d after a hand-off that was not found", value));

  note("the later hand-off of the other client");
  if (other_index >= 0 && other_index < handoffs_taken.size() &&
      other_index < handoff_acks.size()) begin
    other_bound = HANDOFF_WAIT_MAX + HANDOFF_ANSWER_CYCLES +
        HELD_VERIFY * (VERIFY_STEP_CYCLES + TRACKING_AHEAD_CYCLES) + HANDOFF_FORM_CYCLES;
    note($sformatf(
         "channel %0d: search queued at cycle %0d, engine result %0d cycles later, hand-off %0d cycles after the result, taken %0d cycles later, answered %0d cycles after that, accepted %0d",
         OTHER_CHANNEL, other_queued, other_result_cycle - other_queued,
         longint'(other_offer_cycle) - longint'(other_result_cycle),
         handoffs_taken[other_index] - handoff_offers[other_index],
         handoff_acks[other_index] - handoffs_taken[other_index], handoff_accepted[other_index]));
    check(other_result_cycle != 0 && other_offer_cycle - other_result_cycle <= other_bound,
          $sformatf(
          "the hand-off of channel %0d came %0d cycles after its engine result, at most %0d expected",
          OTHER_CHANNEL, longint'(other_offer_cycle) - longint'(other_result_cycle), other_bound));
    answer = handoff_acks[other_index] - handoffs_taken[other_index];
    check(handoffs_taken[other_index] - handoff_offers[other_index] <= HANDOFF_WAIT_MAX &&
              answer >= HANDOFF_ANSWER_CYCLES && answer <= HANDOFF_SEARCH_MAX &&
              (answer - HANDOFF_ANSWER_CYCLES) % HANDOFF_PASS_CYCLES == 0, $sformatf(
          "the hand-off of channel %0d waited %0d cycles and was answered %0d cycles after it was taken, 74 + 73 k with k below 64 expected",
          OTHER_CHANNEL, handoffs_taken[other_index] - handoff_offers[other_index], answer));
    result_index = last_result_of(OTHER_CLIENT, results_before);
    check(result_index >= 0, $sformatf("no report of the search on channel %0d", OTHER_CHANNEL));
    if (result_index >= 0) begin
      check(acq_seen[result_index].channel == OTHER_CHANNEL && acq_seen[result_index].search &&
                acq_seen[result_index].found == handoff_accepted[other_index], $sformatf(
            "client %0d reported channel %0d search %0d found %0d, the bank answered accepted %0d",
            OTHER_CLIENT, acq_seen[result_index].channel, acq_seen[result_index].search,
            acq_seen[result_index].found, handoff_accepted[other_index]));
    end
  end

  note("records of the catch-up");
  ring_counts(HELD_CLIENT, head, drops);
  check(drops == 0 && head == u_scoreboard.okay_count[HELD_CLIENT], $sformatf(
        "client %0d HEAD %0d DROP_COUNT %0d, %0d records seen", HELD_CLIENT, head, drops,
        u_scoreboard.okay_count[HELD_CLIENT]));
  ring_counts(OTHER_CLIENT, head, drops);
  check(drops == 0, $sformatf("client %0d DROP_COUNT %0d", OTHER_CLIENT, drops));
  expected_seq = 0;
  aborted = 0;
  for (int k = first_record; k < u_scoreboard.records[HELD_CLIENT].size(); k++) begin
    record = unpack_record(u_scoreboard.records[HELD_CLIENT][k]);
    if (int'(record.channel) != HELD_CHANNEL) continue;
    check(record.seq == expected_seq, $sformatf("channel %0d record of seq %0d, seq %0d expected",
                                                HELD_CHANNEL, record.seq, expected_seq));
    expected_seq = record.seq + 1;
    if (record.miss_reason == MISS_ABORTED) begin
      aborted++;
      check(record.seq == unsettled && record.lock_state == LOCK_ACQUIRING, $sformatf(
            "aborted record of seq %0d lock %0d, seq %0d expected", record.seq, record.lock_state,
            unsettled));
      continue;
    end
    check(record.seq < unsettled && record.lock_state == LOCK_ACQUIRING &&
              record.miss_reason == MISS_ACQUIRING &&
              record.toa == start_grid_toa(start, record.seq, period) && record.doppler == 0 &&
              record.doppler_rate == 0 && record.flags == 0 && record.misses == 0, $sformatf(
          "channel %0d seq %0d: lock %0d miss %0d toa %h Doppler %0d rate %0d flags %h misses %0d",
          HELD_CHANNEL, record.seq, record.lock_state, record.miss_reason, record.toa,
          record.doppler, record.doppler_rate, record.flags, record.misses));
  end
  note($sformatf("channel %0d: %0d records after the search, %0d aborted", HELD_CHANNEL,
                 expected_seq, aborted));
  check(expected_seq == unsettled + 1 && aborted == 1, $sformatf(
        "channel %0d: %0d records, %0d of windows that cannot settle and one aborted expected",
        HELD_CHANNEL, expected_seq, unsettled));
endtask
