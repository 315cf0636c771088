// Start catch-up and start setting tests, included in ctr_tb

// Tracking bank constants of the start rules
localparam longint unsigned TRACK_LEAD = 64;
localparam longint unsigned TRACK_LEAD_STEP = 12_328;
localparam longint unsigned TRACK_MAX_PASSES = 255;
localparam longint unsigned START_UPDATE_MARGIN = 58;
localparam longint unsigned TRACK_OFFER_MARGIN = 32;

// The bank's present time is the last accepted sample, one less than the sample count
localparam longint unsigned COUNT_TO_NOW = 1;

// Ring and channel of the catch-up tests
localparam int unsigned CATCH_UP_CLIENT = 2;
localparam int unsigned CATCH_UP_CHANNEL = 9;
localparam int unsigned CATCH_UP_RING_LOG2 = 12;
localparam longint unsigned CATCH_UP_AHEAD = 2000;
localparam int unsigned TAIL_INTERVAL = 2000;
localparam longint unsigned CATCH_UP_LIMIT = 4_000_000;
localparam int unsigned DRAIN_QUIET = 5000;

// Bus of the catch-up tests
localparam int unsigned READY_PERIOD = 41;
localparam int unsigned W_READY_PHASE = 20;
localparam int unsigned STALL_RUN_MIN = 100;
localparam int unsigned STALL_RUN_MAX = 255;
localparam int unsigned B_LATENCY_MAX = 7;
localparam int unsigned READY_BOUND = 512;

// Ring and channels of the start setting test
localparam int unsigned LATCH_CLIENT = 1;
localparam int unsigned LATCH_WARM_CHANNEL = 3;
localparam int unsigned LATCH_COLD_CHANNEL = 4;
localparam longint unsigned LATCH_PERIODS_BACK = 5;
localparam longint unsigned LATCH_IDLE_LIMIT = 400_000;
localparam int unsigned LATCH_RECORD_CYCLES = 20_000;

bit tail_clearing = 1'b0;
bit tail_clearer_running = 1'b0;

function automatic longint signed_time(input longint unsigned value);
  logic [TIME_W-1:0] word;
  word = TIME_W'(value);
  return longint'($signed(word));
endfunction

function automatic longint unsigned time_sum(input longint unsigned base, input longint offset);
  return (base + longint'(offset)) % TIME_MODULUS;
endfunction

// Time of arrival of window k on a grid with zero centre frequency and rate
function automatic toa_t start_grid_toa(input longint unsigned start, input longint unsigned k,
                                        input longint unsigned burst_period);
  return toa_t'(((start + k * burst_period) % TIME_MODULUS) << TOA_FRAC_W);
endfunction

// First sample of window k
function automatic longint unsigned start_window(input longint unsigned start,
                                                 input longint unsigned k,
                                                 input longint unsigned burst_period,
                                                 input int unsigned offsets);
  return (start + k * burst_period + TIME_MODULUS - longint'(offsets / 2) * TEST_DECIM) %
      TIME_MODULUS;
endfunction

// Windows of a start at a sample time that cannot settle, each tested at its own epoch. A cold
// start offers its windows, which are tested on the snapshot start with OFFER_MARGIN.
function automatic int unsigned unsettled_windows(input longint unsigned start,
                                                  input longint unsigned burst_period,
                                                  input int unsigned offsets,
                                                  input longint unsigned taken,
                                                  input bit warm = 1'b1);
  longint unsigned settled_from;
  longint unsigned snapshot_lead;
  snapshot_lead = warm ? 0 : longint'(guard_rows(TEST_DECIM)) * TEST_DECIM + TRACK_OFFER_MARGIN;
  for (longint unsigned k = 0; k <= TRACK_MAX_PASSES; k++) begin
    settled_from = time_sum(taken, TRACK_LEAD + TRACK_LEAD_STEP * k + 20 * TEST_DECIM +
                                       snapshot_lead);
    if (signed_time(start_window(start, k, burst_period, offsets) - settled_from) >= 0) begin
      return int'(k);
    end
  end
  return int'(TRACK_MAX_PASSES);
endfunction

// Set up a channel with every register but START and CTRL
task automatic setup_start_channel(input int unsigned channel, input int unsigned client,
                                   input int unsigned burst_period, input int unsigned offsets);
  u_apb.write(owner_addr(channel), client, PROT_PRIV);
  u_apb.write(chan_addr(client, channel, CHAN_PREAMBLE_LO), TEST_PREAMBLE);
  u_apb.write(chan_addr(client, channel, CHAN_PREAMBLE_HI), 32'h0);
  u_apb.write(chan_addr(client, channel, CHAN_FORMAT), format_word(
              TEST_PREAMBLE_LEN, TEST_DECIM, offsets));
  u_apb.write(chan_addr(client, channel, CHAN_PERIOD), burst_period);
  u_apb.write(chan_addr(client, channel, CHAN_CENTRE_FREQ), 32'h0);
  u_apb.write(chan_addr(client, channel, CHAN_CENTRE_RATE), 32'h0);
  u_apb.write(chan_addr(client, channel, CHAN_ACQ), acq_word(1, 1, 0, 1, 3));
  u_apb.write(chan_addr(client, channel, CHAN_CFAR_THRESHOLD), 32'hFFFF);
  u_apb.write(chan_addr(client, channel, CHAN_LOCK), lock_word(UNREACHABLE_CN0, 15));
  u_apb.write(chan_addr(client, channel, CHAN_GAIN_TIME), 32'h0100);
  u_apb.write(chan_addr(client, channel, CHAN_GAIN_FREQ), 32'h0100);
  u_apb.write(chan_addr(client, channel, CHAN_GAIN_RATE), 32'h0100);
endtask

// Write START some periods behind the present sample count, as window 0 of the grid
task automatic write_start_behind(input int unsigned channel, input int unsigned client,
                                  input longint unsigned burst_period,
                                  input longint unsigned periods_back, input longint ahead,
                                  output longint unsigned start,
                                  output longint unsigned count_before);
  read_sample_count(count_before);
  start = time_sum(count_before, ahead - longint'(periods_back * burst_period));
  note($sformatf("sample count %0d, START %0d (%0d periods of %0d back, %0d ahead)",
                 count_before, start, periods_back, burst_period, ahead));
  u_apb.write(chan_addr(client, channel, CHAN_START_LO), start[31:0]);
  u_apb.write(chan_addr(client, channel, CHAN_START_HI), apb_data_t'(start[47:32]));
endtask

// Consume the ring at a fixed interval until told to stop
task automatic clear_tail_loop(input int unsigned client);
  apb_data_t head;
  tail_clearer_running = 1'b1;
  while (tail_clearing) begin
    repeat (TAIL_INTERVAL) @(posedge clk_i);
    if (!tail_clearing) break;
    read_value(client_addr(client, RING_HEAD), head);
    u_apb.write(client_addr(client, RING_TAIL), head);
  end
  tail_clearer_running = 1'b0;
endtask

// Wait until the ring has had no completed burst for a while
task automatic wait_ring_quiet(input int unsigned client);
  int unsigned seen;
  do begin
    seen = u_scoreboard.okay_count[client];
    repeat (DRAIN_QUIET) @(posedge clk_i);
  end while (seen != u_scoreboard.okay_count[client] || u_mem.outstanding[client] != 0);
endtask

// Check the miss records of windows that cannot settle against the period grid
task automatic check_unsettled_records(input int unsigned client, input int unsigned channel,
                                       input longint unsigned start,
                                       input longint unsigned burst_period,
                                       input lock_state_e lock, output int unsigned count,
                                       output int unsigned missing);
  record_t record;
  longint unsigned next;
  miss_reason_e reason;
  reason = (lock == LOCK_ACQUIRING) ? MISS_ACQUIRING : MISS_NOT_SETTLED;
  count = 0;
  missing = 0;
  next = 0;
  for (int k = 0; k < u_scoreboard.records[client].size(); k++) begin
    record = unpack_record(u_scoreboard.records[client][k]);
    if (int'(record.channel) != channel) continue;
    if (record.miss_reason != reason) continue;
    count++;

    // Count the windows missing before this one
    if (longint'(record.seq) != next) begin
      if (longint'(record.seq) > next) missing += int'(longint'(record.seq) - next);
      if (missing <= 8 || longint'(record.seq) < next) begin
        check(1'b0, $sformatf(
              "channel %0d record %0d has seq %0d, seq %0d expected", channel, count - 1,
              record.seq, next));
      end
    end
    next = longint'(record.seq) + 1;

    check(
        record.toa == start_grid_toa(start, record.seq, burst_period) && record.lock_state == lock,
        $sformatf(
        "channel %0d seq %0d: toa %h lock %0d, %h and %0d expected",
        channel,
        record.seq,
        record.toa,
        record.lock_state,
        start_grid_toa(
            start, record.seq, burst_period
        ),
        lock
        ));
    check(
        record.doppler == 0 && record.doppler_rate == 0 && record.carrier_phase == 0 &&
            record.cn0 == 0 && record.flags == 0 && record.misses == 0,
        $sformatf(
        "channel %0d seq %0d: Doppler %0d rate %0d phase %0d C/N0 %h flags %h misses %0d",
        channel,
        record.seq,
        record.doppler,
        record.doppler_rate,
        record.carrier_phase,
        record.cn0,
        record.flags,
        record.misses
        ));
  end
endtask

// A start far behind its START, with a slow bus, loses no record
task automatic test_start_catch_up(input longint unsigned periods_back, input bit long_stalls);
  localparam int unsigned OFFSETS = TEST_OFFSETS;
  longint unsigned burst_period;
  longint unsigned start;
  longint unsigned count_before;
  longint unsigned count_after;
  longint unsigned epoch;
  longint unsigned waited;
  int unsigned first_update;
  int unsigned found;
  int unsigned count;
  int unsigned missing;
  int unsigned unsettled;
  int unsigned predicted_first;
  int unsigned predicted_last;
  apb_data_t head;
  apb_data_t drops;
  nco_update_seen_t update;

  burst_period = REG_PERIOD_MAX;
  note($sformatf("client %0d with a 4,096-record ring cleared every %0d cycles", CATCH_UP_CLIENT,
                 TAIL_INTERVAL));
  configure_ring(CATCH_UP_CLIENT, CATCH_UP_RING_LOG2);
  if (long_stalls) begin
    note($sformatf("AWREADY and WREADY low for random runs of %0d to %0d cycles", STALL_RUN_MIN,
                   STALL_RUN_MAX));
    u_mem.set_stall_runs(STALL_RUN_MIN, STALL_RUN_MAX);
  end else begin
    note($sformatf("AWREADY high in one cycle of %0d, WREADY %0d cycles later", READY_PERIOD,
                   W_READY_PHASE));
    u_mem.set_ready_period(READY_PERIOD, 0, W_READY_PHASE);
  end
  u_mem.set_latency_range(CATCH_UP_CLIENT, 0, B_LATENCY_MAX);
  setup_start_channel(CATCH_UP_CHANNEL, CATCH_UP_CLIENT, burst_period, OFFSETS);
  start_stream();
  wait_for_sample(64);

  // Start the ring consumer, then the channel
  tail_clearing = 1'b1;
  fork
    clear_tail_loop(CATCH_UP_CLIENT);
  join_none
  first_update = nco_updates.size();
  write_start_behind(CATCH_UP_CHANNEL, CATCH_UP_CLIENT, burst_period, periods_back,
                     CATCH_UP_AHEAD, start, count_before);
  u_apb.write(chan_addr(CATCH_UP_CLIENT, CATCH_UP_CHANNEL, CHAN_CTRL), 32'h3);
  read_sample_count(count_after);
  note($sformatf("warm start taken between samples %0d and %0d", count_before, count_after));

  // Wait for the NCO update of the first window that is opened
  found = 0;
  waited = 0;
  while (found == 0 && waited < CATCH_UP_LIMIT) begin
    repeat (1000) @(posedge clk_i);
    waited += 1000;
    for (int k = first_update; k < nco_updates.size(); k++) begin
      if (int'(nco_updates[k].update.slot) == CATCH_UP_CHANNEL) begin
        update = nco_updates[k];
        found = 1;
        break;
      end
    end
    if (waited % 20_000 == 0 || found != 0) begin
      note($sformatf(
           "%0d cycles after the start: %0d records written, %0d bursts issued, update %0s",
           waited,
           u_scoreboard.okay_count[CATCH_UP_CLIENT],
           u_mem.aw_count[CATCH_UP_CLIENT],
           found ? "seen" : "not yet seen"
           ));
    end
  end
  check(found != 0, $sformatf("no NCO update of channel %0d within %0d cycles of the start",
                              CATCH_UP_CHANNEL, CATCH_UP_LIMIT));

  // Let the ring drain, then stop the consumer and the stream
  wait_ring_quiet(CATCH_UP_CLIENT);
  tail_clearing = 1'b0;
  while (tail_clearer_running) @(posedge clk_i);
  u_source.stop();
  note($sformatf(
       "longest AWREADY low %0d, WREADY low %0d, B latency %0d cycles",
       u_mem.longest_aw_stall,
       u_mem.longest_w_stall,
       u_mem.longest_b_latency
       ));
  check(u_mem.longest_aw_stall <= READY_BOUND && u_mem.longest_w_stall <= READY_BOUND &&
            u_mem.longest_b_latency <= B_LATENCY_MAX, "bus outside the specification's bound");
  if (long_stalls) begin
    check(u_mem.longest_aw_stall >= STALL_RUN_MIN && u_mem.longest_w_stall >= STALL_RUN_MIN,
          "no ready run reached the shortest stall");
  end

  // Count and check the records
  ring_counts(CATCH_UP_CLIENT, head, drops);
  check_unsettled_records(CATCH_UP_CLIENT, CATCH_UP_CHANNEL, start, burst_period, LOCK_PULL_IN,
                          count, missing);
  note($sformatf("%0d records of windows that cannot settle, %0d windows missing, DROP_COUNT %0d",
                 count, missing, drops));
  check(drops == 0, $sformatf("DROP_COUNT %0d with the ring far from full", drops));
  check(head == count && count == u_scoreboard.okay_count[CATCH_UP_CLIENT], $sformatf(
        "HEAD %0d, %0d records in the ring, %0d of them miss records of windows that cannot settle",
        head, u_scoreboard.okay_count[CATCH_UP_CLIENT], count));
  check(missing == 0, $sformatf("%0d windows have no record", missing));

  // Count the windows that start before their epoch plus settle(R), from either end of the start
  predicted_first = unsettled_windows(start, burst_period, OFFSETS, count_before - COUNT_TO_NOW);
  predicted_last = unsettled_windows(start, burst_period, OFFSETS, count_after - COUNT_TO_NOW);
  check(predicted_first == predicted_last && predicted_first < TRACK_MAX_PASSES, $sformatf(
        "%0d or %0d windows cannot settle, the stimulus must fix fewer than MAX_PASSES",
        predicted_first, predicted_last));
  check(count + missing == predicted_first, $sformatf(
        "%0d windows that cannot settle yield records, %0d expected", count + missing,
        predicted_first));

  // The opened window is the first whose start leaves settle(R) after its epoch
  if (found != 0) begin
    epoch = update.update.epoch;
    unsettled = 0;
    for (longint unsigned k = 0; k <= TRACK_MAX_PASSES; k++) begin
      if (signed_time(start_window(start, k, burst_period, OFFSETS) -
                      time_sum(epoch, 20 * TEST_DECIM)) >= 0) begin
        break;
      end
      unsettled++;
    end
    note($sformatf("window %0d opened with epoch %0d, update at sample %0d", unsettled, epoch,
                   update.now));
    check(unsettled < TRACK_MAX_PASSES, $sformatf(
          "%0d windows cannot settle, the test expects fewer than MAX_PASSES", unsettled));
    check(count + missing == unsettled, $sformatf(
          "%0d windows yield miss records, %0d start before the opened window's epoch + settle(R)",
          count + missing, unsettled));
    check(signed_time(epoch - time_sum(count_before - COUNT_TO_NOW,
                                       TRACK_LEAD + TRACK_LEAD_STEP * unsettled)) >= 0 &&
              signed_time(epoch - time_sum(count_after - COUNT_TO_NOW,
                                           TRACK_LEAD + TRACK_LEAD_STEP * unsettled)) <= 0,
          $sformatf(
          "epoch %0d is not the start's sample time (%0d to %0d) + LEAD + LEAD_STEP x %0d",
          epoch, count_before - COUNT_TO_NOW, count_after - COUNT_TO_NOW, unsettled));
    check(signed_time(epoch - update.now) >= longint'(START_UPDATE_MARGIN), $sformatf(
          "NCO update at sample %0d, %0d samples before its epoch %0d", update.now,
          signed_time(epoch - update.now), epoch));
  end
endtask

// Start and stop with CTRL written back to back
task automatic latch_start(input int unsigned channel, input apb_data_t first,
                           input apb_data_t second, output longint unsigned start,
                           output int unsigned unsettled);
  longint unsigned count_before;
  setup_start_channel(channel, LATCH_CLIENT, DEFAULT_PERIOD, TEST_OFFSETS);
  write_start_behind(channel, LATCH_CLIENT, DEFAULT_PERIOD, LATCH_PERIODS_BACK, 0, start,
                     count_before);

  // The windows up to the present cannot settle, and the moved epoch adds a few more
  unsettled = unsettled_windows(start, DEFAULT_PERIOD, TEST_OFFSETS, count_before - COUNT_TO_NOW,
                                first[1]);
  check(unsettled == unsettled_windows(start, DEFAULT_PERIOD, TEST_OFFSETS, count_before,
                                       first[1]) && unsettled > LATCH_PERIODS_BACK, $sformatf(
        "the stimulus must fix the windows that cannot settle, %0d", unsettled));
  note($sformatf("CTRL = %0d, then CTRL = %0d as the next access, windows 0 to %0d cannot settle",
                 first, second, unsettled - 1));
  u_apb.write(chan_addr(LATCH_CLIENT, channel, CHAN_CTRL), first);
  u_apb.write(chan_addr(LATCH_CLIENT, channel, CHAN_CTRL), second);
endtask

// Check the records of a start whose first opened window was aborted
task automatic check_latch_records(input int unsigned channel, input longint unsigned start,
                                   input lock_state_e lock, input int unsigned unsettled);
  record_t record;
  int unsigned count;
  int unsigned missing;
  int unsigned aborted;
  miss_reason_e reason;
  reason = (lock == LOCK_ACQUIRING) ? MISS_ACQUIRING : MISS_NOT_SETTLED;
  check_unsettled_records(LATCH_CLIENT, channel, start, DEFAULT_PERIOD, lock, count, missing);
  check(count == unsettled && missing == 0, $sformatf(
        "channel %0d: %0d records of lock state %0d and its miss reason, windows 0 to %0d expected",
        channel, count, lock, unsettled - 1));
  aborted = 0;
  for (int k = 0; k < u_scoreboard.records[LATCH_CLIENT].size(); k++) begin
    record = unpack_record(u_scoreboard.records[LATCH_CLIENT][k]);
    if (int'(record.channel) != channel) continue;
    if (record.seq == 0) begin
      note($sformatf("channel %0d window 0: toa %h lock %0d miss %0d", channel, record.toa,
                     record.lock_state, record.miss_reason));
      check(record.lock_state == lock && record.miss_reason == reason, $sformatf(
            "channel %0d window 0: lock state %0d miss reason %0d, %0d and %0d expected", channel,
            record.lock_state, record.miss_reason, lock, reason));
    end
    if (record.miss_reason == MISS_ABORTED) begin
      aborted++;
      check(record.seq == unsettled && record.lock_state == LOCK_ACQUIRING,
            $sformatf(
            "channel %0d aborted record seq %0d lock %0d", channel, record.seq, record.lock_state));
    end
  end
  check(aborted == 1, $sformatf("channel %0d: %0d aborted records, 1 expected", channel, aborted));
endtask

// A start takes enable and warm from one cycle, whatever CTRL holds later
task automatic test_start_warm_latch();
  longint unsigned start;
  int unsigned seen;
  int unsigned unsettled;
  int unsigned first_update;
  bit opened;
  apb_data_t head;
  apb_data_t drops;
  apb_data_t status;

  configure_ring(LATCH_CLIENT, 6);
  start_stream();
  wait_for_sample(64);

  note("warm start stopped by the next access");
  latch_start(LATCH_WARM_CHANNEL, 32'h3, 32'h0, start, unsettled);
  wait_channel_idle(LATCH_CLIENT, LATCH_WARM_CHANNEL, LATCH_IDLE_LIMIT);
  wait_ring_quiet(LATCH_CLIENT);
  check_latch_records(LATCH_WARM_CHANNEL, start, LOCK_PULL_IN, unsettled);

  note("cold start made warm by the next access");
  seen = u_scoreboard.okay_count[LATCH_CLIENT];
  first_update = nco_updates.size();
  latch_start(LATCH_COLD_CHANNEL, 32'h1, 32'h3, start, unsettled);

  // Read the lock state once the start has left the bank with its window's NCO update
  opened = 1'b0;
  repeat (LATCH_RECORD_CYCLES) begin
    for (int k = first_update; k < nco_updates.size(); k++) begin
      if (int'(nco_updates[k].update.slot) == LATCH_COLD_CHANNEL) opened = 1'b1;
    end
    if (opened && u_scoreboard.okay_count[LATCH_CLIENT] >= seen + unsettled) break;
    @(posedge clk_i);
  end
  check(opened, $sformatf("no NCO update of channel %0d within %0d cycles of its start",
                          LATCH_COLD_CHANNEL, LATCH_RECORD_CYCLES));
  repeat (8) @(posedge clk_i);
  read_value(chan_addr(LATCH_CLIENT, LATCH_COLD_CHANNEL, CHAN_STATUS), status);
  check(status[1:0] == LOCK_ACQUIRING, $sformatf(
        "channel %0d STATUS %h after a cold start, lock state 0 expected", LATCH_COLD_CHANNEL,
        status));
  u_apb.write(chan_addr(LATCH_CLIENT, LATCH_COLD_CHANNEL, CHAN_CTRL), 32'h0);
  wait_channel_idle(LATCH_CLIENT, LATCH_COLD_CHANNEL, LATCH_IDLE_LIMIT);
  wait_ring_quiet(LATCH_CLIENT);
  check_latch_records(LATCH_COLD_CHANNEL, start, LOCK_ACQUIRING, unsettled);

  u_source.stop();
  ring_counts(LATCH_CLIENT, head, drops);
  check(drops == 0, $sformatf("DROP_COUNT %0d", drops));
endtask
