// Acquisition load with every channel tracked, included in ctr_tb

localparam longint unsigned LOAD_WINDOW_DEFAULT = 2_812_500;
localparam int unsigned LOAD_CHANNELS_PER_CLIENT = NUM_CHANNELS / NUM_CLIENTS;
localparam int unsigned LOAD_SEARCH_LIMIT = 8;
localparam int unsigned LOAD_OFFSETS = 64;
localparam int unsigned LOAD_POLL_CYCLES = 2048;
localparam longint unsigned T4_LIMIT = 562_500;

// Share and T4 figures gathered as the run goes
real share_worst = 0.0;
string t4_seen[$];
int unsigned t4_scanned;
int unsigned results_listed = 0;
int unsigned t4_loaded = 0;
int unsigned t4_jobs = 0;
longint unsigned t4_worst = 0;
longint unsigned t4_sum = 0;

// Tracked channel on noise: a lock threshold of zero keeps every measured
// window in lock, and zero gains keep the window grid where it started. A
// CFAR factor of 1.0 gives every job peaks, so capture jobs hand off and
// searches are verified on the correlator.
function automatic chan_setup_t load_setup(input bit warm);
  return '{
      warm: warm,
      bursts: COMBINE_EN ? MAX_BURSTS : 1,
      hypotheses: MAX_HYPOTHESES,
      verify: MAX_VERIFY,
      offsets: LOAD_OFFSETS,
      cfar_threshold: 32'h1000,
      lock_threshold: 0,
      misses: 15,
      gain: 0
  };
endfunction

task automatic test_load();
  string weight_text;
  int unsigned weights[NUM_CLIENTS];
  int unsigned weight_sum;
  int unsigned windows;
  longint unsigned window_samples;
  longint unsigned cycle_samples;
  longint unsigned start;
  longint unsigned measure_from;
  longint unsigned measure_to;
  longint unsigned next_cycle[NUM_CLIENTS];
  int unsigned cycle_next[NUM_CLIENTS];
  longint unsigned enabled_at[NUM_CHANNELS];
  longint unsigned chan_start[NUM_CHANNELS];
  bit recycled[NUM_CHANNELS];
  apb_data_t status;
  apb_data_t head;
  apb_data_t drops;
  int unsigned searches_issued[NUM_CLIENTS];
  int unsigned last_note;
  int unsigned windows_done;
  longint unsigned cycles_start;

  // Run settings
  if (!$value$plusargs("LOAD_WEIGHTS=%s", weight_text)) weight_text = "1:1:1:1";
  if ($sscanf(weight_text, "%d:%d:%d:%d", weights[0], weights[1], weights[2], weights[3]) != 4) begin
    check(1'b0, $sformatf("bad +LOAD_WEIGHTS=%s", weight_text));
    return;
  end
  if (!$value$plusargs("LOAD_WINDOWS=%d", windows)) windows = 2;
  if (!$value$plusargs("LOAD_WINDOW_SAMPLES=%d", window_samples)) begin
    window_samples = LOAD_WINDOW_DEFAULT;
  end
  if (!$value$plusargs("LOAD_REACQUIRE_SAMPLES=%d", cycle_samples)) cycle_samples = 562_500;
  weight_sum = 0;
  foreach (weights[c]) weight_sum += weights[c];
  $display("load: weights %s, %0d windows of %0d samples (%0d cycles), period %0d samples", weight_text,
           windows, window_samples, window_samples * CYCLES_PER_SAMPLE, period);
  if (window_samples < LOAD_WINDOW_DEFAULT) begin
    $display("load: SHORTENED windows of %0d samples, %0.2f ms each, not the 100 ms of the target",
             window_samples, real'(window_samples) / 28_125.0);
  end
  check(probe_bound, "the engine probe is not bound, so engine cycles cannot be measured");

  // Rings, weights, quotas and channels
  for (int c = 0; c < NUM_CLIENTS; c++) begin
    configure_ring(c, 10);
    u_apb.write(weight_addr(c), weights[c], PROT_PRIV);
  end
  start = u_source.accepted + START_LEAD;
  for (int n = 0; n < NUM_CHANNELS; n++) begin
    int unsigned client;
    client = n / LOAD_CHANNELS_PER_CLIENT;
    chan_start[n] = start + longint'(n) * 1000;
    setup_channel(n, client, chan_start[n], load_setup(n % LOAD_CHANNELS_PER_CLIENT != 0));
    enabled_at[n] = u_source.accepted;
    recycled[n] = 1'b0;
  end
  for (int c = 0; c < NUM_CLIENTS; c++) begin
    u_apb.write(client_addr(c, SET_CMD), set_cmd_word(SET_OP_RETAIN, 0, c *
                LOAD_CHANNELS_PER_CLIENT));
  end
  start_stream();
  cycles_start = cycle;

  // Wait for every client's first capture job to fill its set
  for (int c = 0; c < NUM_CLIENTS; c++) begin
    wait_set_state(c, 0, SET_HELD, start + 16 * longint'(period), status);
  end
  acq_seen.delete();
  note("every set held, searches start");

  // Keep the searches queued, re-acquire one channel per client at a time,
  // consume the rings and take the results
  measure_from = u_source.accepted + 2 * longint'(period);
  measure_to = measure_from + longint'(windows) * window_samples;
  $display("load: measured samples %0d to %0d", measure_from, measure_to);
  for (int c = 0; c < NUM_CLIENTS; c++) begin
    next_cycle[c] = u_source.accepted + cycle_samples / NUM_CLIENTS * (c + 1);
    cycle_next[c] = 0;
    searches_issued[c] = 0;
  end
  last_note = 0;
  windows_done = 0;
  t4_scanned = 0;
  while (u_source.accepted < measure_to) begin
    // Report each window and each finished capture job as it completes
    while (windows_done < windows &&
           u_source.accepted >= measure_from + longint'(windows_done + 1) * window_samples) begin
      load_window(weights, weight_sum, windows_done, measure_from +
                  longint'(windows_done) * window_samples, window_samples);
      windows_done++;
    end
    load_t4_scan(measure_from, measure_to);
    load_list_results();

    for (int c = 0; c < NUM_CLIENTS; c++) begin
      int unsigned search_channel;
      search_channel = c * LOAD_CHANNELS_PER_CLIENT + LOAD_CHANNELS_PER_CLIENT - 1;
      read_value(client_addr(c, SET_STATUS), status);
      for (int k = int'(status[15:12]); k < LOAD_SEARCH_LIMIT; k++) begin
        u_apb.write(client_addr(c, SET_CMD), set_cmd_word(SET_OP_SEARCH, 0, search_channel));
        searches_issued[c]++;
      end
      poll_acq(c);
      read_value(client_addr(c, RING_HEAD), head);
      u_apb.write(client_addr(c, RING_TAIL), head);

      // Take the next channel of the client back to a cold start
      if (u_source.accepted >= next_cycle[c]) begin
        int unsigned channel;
        longint unsigned first;
        channel = c * LOAD_CHANNELS_PER_CLIENT + cycle_next[c];
        cycle_next[c] = (cycle_next[c] + 1) % (LOAD_CHANNELS_PER_CLIENT - 1);
        next_cycle[c] += cycle_samples;
        u_apb.write(chan_addr(c, channel, CHAN_CTRL), 32'h0);
        wait_channel_idle(c, channel, 64'd2_000_000);

        // Let the aborted window's record reach the ring before the
        // sequence numbers restart
        repeat (4096) @(posedge clk_i);
        first = u_source.accepted + START_LEAD;
        u_apb.write(chan_addr(c, channel, CHAN_START_LO), first[31:0]);
        u_apb.write(chan_addr(c, channel, CHAN_START_HI), apb_data_t'(first[47:32]));
        u_apb.write(chan_addr(c, channel, CHAN_CTRL), 32'h1);
        enabled_at[channel] = u_source.accepted;
        recycled[channel] = 1'b1;
        $display("load: channel %0d restarted cold, first window at sample %0d", channel, first);
      end
    end
    if (u_source.accepted / 281_250 != last_note) begin
      last_note = int'(u_source.accepted / 281_250);
      note($sformatf(
           "load: sample %0d, engine results %0d, records %0d %0d %0d %0d",
           u_source.accepted,
           engine_results.size(),
           u_scoreboard.okay_count[0],
           u_scoreboard.okay_count[1],
           u_scoreboard.okay_count[2],
           u_scoreboard.okay_count[3]
           ));
    end
    repeat (LOAD_POLL_CYCLES) @(posedge clk_i);
  end
  u_source.stop();
  repeat (DRAIN_CYCLES) @(posedge clk_i);
  for (int c = 0; c < NUM_CLIENTS; c++) poll_acq(c);

  while (windows_done < windows) begin
    load_window(weights, weight_sum, windows_done, measure_from +
                longint'(windows_done) * window_samples, window_samples);
    windows_done++;
  end
  load_t4_scan(measure_from, measure_to);
  load_list_results();
  $display("load: worst share error %.2f%% over %0d windows", 100.0 * share_worst, windows);
  check(t4_loaded != 0, "no capture job finished under load, so T4 was not measured");
  $display("load: T4 over %0d capture jobs under load: worst %.3f ms, mean %.3f ms (%0d jobs in all)",
           t4_loaded, real'(t4_worst) / 28_125.0, t4_loaded == 0 ? 0.0 : real'(t4_sum) / real'(
           t4_loaded) / 28_125.0, t4_jobs);
  load_records(chan_start, recycled);
  for (int c = 0; c < NUM_CLIENTS; c++) begin
    ring_counts(c, head, drops);
    check(drops == 0, $sformatf("client %0d dropped %0d records", c, drops));
    note($sformatf("load: client %0d issued %0d searches", c, searches_issued[c]));
  end
  $display("load: %0d cycles simulated from the first sample", cycle - cycles_start);
endtask

// Engine share of each client in one window, by the jobs finished in it
function automatic void load_window(input int unsigned weights[NUM_CLIENTS],
                                    input int unsigned weight_sum, input int unsigned window,
                                    input longint unsigned lo,
                                    input longint unsigned window_samples);
  longint unsigned busy[NUM_CLIENTS];
  longint unsigned total;
  longint unsigned hi;
  real share;
  real target;
  real error;

  hi = lo + window_samples;
  total = 0;
  for (int c = 0; c < NUM_CLIENTS; c++) busy[c] = 0;
  foreach (engine_results[k]) begin
    if (engine_results[k].sample >= lo && engine_results[k].sample < hi) begin
      busy[engine_results[k].result.job.client] += longint'(engine_results[k].result.cycles);
    end
  end
  foreach (busy[c]) total += busy[c];
  $display("load: window %0d samples %0d to %0d, engine busy %0d of %0d cycles (%.2f%%)", window,
           lo, hi, total, window_samples * CYCLES_PER_SAMPLE,
           100.0 * real'(total) / real'(window_samples * CYCLES_PER_SAMPLE));
  for (int c = 0; c < NUM_CLIENTS; c++) begin
    share  = total == 0 ? 0.0 : real'(busy[c]) / real'(total);
    target = real'(weights[c]) / real'(weight_sum);
    error  = (share - target) / target;
    if ((error < 0 ? -error : error) > share_worst) share_worst = error < 0 ? -error : error;
    $display("load: window %0d client %0d cycles %0d share %.4f target %.4f error %.2f%%", window,
             c, busy[c], share, target, 100.0 * error);
    check((error < 0 ? -error : error) <= 0.05, $sformatf(
          "window %0d client %0d share %.4f, target %.4f", window, c, share, target));
  end
endfunction

// List every engine result with its client, cost and sample, for the
// sliding-window shares worked out after the run
function automatic void load_list_results();
  while (results_listed < engine_results.size()) begin
    $display("load: result client %0d cycles %0d sample %0d",
             engine_results[results_listed].result.job.client,
             engine_results[results_listed].result.cycles, engine_results[results_listed].sample);
    results_listed++;
  end
endfunction

// Time from the last burst's close to the engine result, for every capture
// job. Searches repeat the client and last close of the job that filled their
// set, and two clients' channels can close in the same sample.
function automatic void load_t4_scan(input longint unsigned measure_from,
                                     input longint unsigned measure_to);
  longint unsigned wait_samples;
  string key;
  bit repeated;
  bit loaded;

  while (t4_scanned < engine_results.size()) begin
    engine_result_seen_t seen;
    seen = engine_results[t4_scanned];
    t4_scanned++;
    key = $sformatf("%0d/%0d", seen.result.job.client, seen.result.job.last_close);
    repeated = 1'b0;
    foreach (t4_seen[j]) begin
      if (t4_seen[j] == key) repeated = 1'b1;
    end
    if (repeated) continue;
    t4_seen.push_back(key);
    wait_samples = seen.sample - longint'(seen.result.job.last_close);
    loaded = seen.sample >= measure_from && seen.sample < measure_to;
    $display("load: capture job of client %0d channel %0d, %0d bursts, %0d hypotheses, last close %0d, result %0d, T4 %.3f ms%s",
             seen.result.job.client, seen.result.job.channel, seen.result.job.bursts,
             seen.result.job.hypotheses, seen.result.job.last_close, seen.sample,
             real'(wait_samples) / 28_125.0, loaded ? " under load" : "");
    check(wait_samples <= T4_LIMIT, $sformatf(
          "T4 of %.3f ms for the job of channel %0d", real'(wait_samples) / 28_125.0,
          seen.result.job.channel));
    if (loaded) begin
      t4_loaded++;
      t4_sum += wait_samples;
      if (wait_samples > t4_worst) t4_worst = wait_samples;
    end
    t4_jobs++;
  end
endfunction

// Every window of every channel yields its record, in order
function automatic void load_records(input longint unsigned chan_start[NUM_CHANNELS],
                                     input bit recycled[NUM_CHANNELS]);
  int unsigned count[NUM_CHANNELS];
  int unsigned missing;
  record_t record;

  foreach (count[n]) count[n] = 0;
  for (int c = 0; c < NUM_CLIENTS; c++) begin
    int unsigned reasons[8];
    foreach (reasons[r]) reasons[r] = 0;
    for (int k = 0; k < u_scoreboard.records[c].size(); k++) begin
      record = unpack_record(u_scoreboard.records[c][k]);
      if (record.channel < NUM_CHANNELS) count[record.channel]++;
      reasons[record.miss_reason]++;
    end

    // Show every miss reason, so that a late or lost measurement is visible
    $display("load: client %0d records %0d, measured %0d, acquiring %0d, low C/N0 %0d, edge %0d, aborted %0d, not settled %0d, other %0d",
             c, u_scoreboard.records[c].size(), reasons[MISS_NONE], reasons[MISS_ACQUIRING],
             reasons[MISS_LOW_CN0], reasons[MISS_EDGE], reasons[MISS_ABORTED],
             reasons[MISS_NOT_SETTLED], reasons[6] + reasons[7]);
    check(u_scoreboard.gaps[c] == 0, $sformatf(
          "client %0d rings miss %0d sequence numbers", c, u_scoreboard.gaps[c]));
  end
  missing = 0;
  for (int n = 0; n < NUM_CHANNELS; n++) begin
    if (!recycled[n] && n % LOAD_CHANNELS_PER_CLIENT != 0) begin
      longint unsigned closed;
      longint unsigned stop;
      longint unsigned possible;

      // A window ends 255 + offsets / 2 decimated samples after its preamble
      // start, and its record leaves within the filter delay after that
      stop = u_source.accepted;
      closed = 0;
      possible = 0;
      while (chan_start[n] + closed * period + (LOAD_OFFSETS / 2 + 255 + 64) * TEST_DECIM < stop) begin
        closed++;
      end
      while (chan_start[n] + possible * period + (LOAD_OFFSETS / 2 + 255) * TEST_DECIM < stop) begin
        possible++;
      end
      if (count[n] < closed || count[n] > possible) missing++;
      check(count[n] >= closed && count[n] <= possible, $sformatf(
            "channel %0d: %0d records for %0d to %0d closed windows", n, count[n], closed, possible));
    end
  end
  $display("load: windows without their record: %0d channels short, %0d sequence gaps", missing,
           u_scoreboard.gaps[0] + u_scoreboard.gaps[1] + u_scoreboard.gaps[2] +
               u_scoreboard.gaps[3]);
endfunction
