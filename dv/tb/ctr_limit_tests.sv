// Collections at PERIOD_MAX and across the sample time wrap, included in ctr_tb

// Sample rate and the record scale factors of the tracking bank
localparam longint unsigned INPUT_RATE = 28_125_000;
localparam longint C_DOPPLER = 109_863_281;
localparam longint C_RATE = 184_172_677;

// Centre frequency and rate at -40 kHz and -400 Hz/s, rounded towards zero
localparam int CENTRE_FREQ_LOW = -32'sd6_108_397;
localparam int CENTRE_RATE_LOW = -32'sd9_328_131;

// Predicted state of an acquiring channel's window grid
typedef struct {
  longint unsigned toa;
  longint          freq;
  longint          rate;
} grid_state_t;

function automatic longint carrier_factor(input longint unsigned carrier);
  longint unsigned factor;
  factor = (INPUT_RATE << 32) / carrier;
  return (factor > 64'h7FFF_FFFF) ? 64'sh7FFF_FFFF : longint'(factor);
endfunction

function automatic longint saturate(input logic signed [127:0] value, input int unsigned width);
  logic signed [127:0] high;
  logic signed [127:0] low;
  high = (128'sd1 <<< (width - 1)) - 1;
  low  = -(128'sd1 <<< (width - 1));
  if (value > high) return longint'(high);
  if (value < low) return longint'(low);
  return longint'(value);
endfunction

// Limit of an acquiring search centre, 40 kHz as a 48-bit frequency word
localparam longint CENTRE_LIMIT = longint'((64'd40_000 << 48) / INPUT_RATE);

// Move the grid on by one step as the predictor does, with no jerk
function automatic grid_state_t propagate_grid(input grid_state_t state, input longint unsigned step,
                                               input longint factor, input bit acquiring = 1'b1);
  logic signed [127:0] freq;
  logic signed [127:0] rate;
  logic signed [127:0] span;
  logic signed [127:0] advance;
  logic signed [127:0] delay;
  logic signed [127:0] toa;
  grid_state_t next;
  freq = state.freq;
  rate = state.rate;
  span = step;
  toa = state.toa;
  advance = ((freq * span) >>> 32) + ((rate * span * span) >>> 49);
  delay = (advance * factor) >>> 42;
  toa = toa + 64 * span - delay;
  next.toa = longint'(toa) & ((64'd1 << TOA_W) - 1);
  next.freq = saturate(freq + ((2 * rate * span) >>> 17), 48);

  // Hold the acquiring centre within 40 kHz
  if (acquiring && next.freq > CENTRE_LIMIT) next.freq = CENTRE_LIMIT;
  if (acquiring && next.freq < -CENTRE_LIMIT) next.freq = -CENTRE_LIMIT;
  next.rate = state.rate;
  return next;
endfunction

function automatic longint unsigned grid_window_start(input grid_state_t state);
  return ((state.toa + 32) >> 6) - longint'(TEST_OFFSETS / 2) * TEST_DECIM;
endfunction

function automatic int record_doppler(input longint freq);
  logic signed [127:0] word;
  logic signed [127:0] scaled;
  word = freq >>> 16;
  scaled = word * C_DOPPLER + (128'sd1 <<< 23);
  return int'(saturate(scaled >>> 24, 32));
endfunction

function automatic int record_rate(input longint rate);
  logic signed [127:0] word;
  logic signed [127:0] scaled;
  word = rate;
  scaled = word * C_RATE + (128'sd1 <<< 31);
  return int'(scaled >>> 32);
endfunction

// Stream to a sample time, polling one client's acquisition results
task automatic stream_to_time(input longint unsigned target, input int unsigned client);
  longint unsigned next_note;
  next_note = u_source.accepted + 8192;
  while (u_source.accepted < accepted_at(target)) begin
    poll_acq(client);
    repeat (ACQ_POLL_CYCLES) @(posedge clk_i);
    if (u_source.accepted >= next_note) begin
      note($sformatf("time %0d, %0d captures, %0d records", design_time(u_source.accepted),
                     snapshot_updates.size(), u_scoreboard.okay_count[client]));
      next_note += 8192;
    end
  end
endtask

// Stop the stream and move the sample time forward to a later value
task automatic jump_sample_time(input longint unsigned target);
  longint unsigned now;
  longint unsigned value;
  u_source.stop();
  repeat (256) @(posedge clk_i);
  now = design_time(u_source.accepted);
  check(target > now, $sformatf("jump to %0d from %0d does not move forward", target, now));
  note($sformatf("jump the sample time from %0d to %0d", now, target));
  time_preset_accepted = u_source.accepted;
  time_preset = target;
  preset_sample_time(TIME_W'(target));
  read_sample_count(value);
  check(value == target, $sformatf("sample count %0d after the jump to %0d", value, target));
  start_stream();
endtask

// Check the bursts of a channel's first job against consecutive windows
task automatic check_first_job(input int unsigned channel, input longint unsigned snapshot_starts[],
                               input int unsigned bursts);
  int job_index;
  int unsigned captures;
  longint unsigned offset;
  acq_job_t job;

  job_index = -1;
  foreach (engine_jobs[k]) begin
    if (job_index < 0 && int'(engine_jobs[k].job.channel) == channel) job_index = k;
  end
  check(job_index >= 0, $sformatf("no engine job of channel %0d", channel));
  if (job_index < 0) return;
  job = engine_jobs[job_index].job;

  // Count the captures sent before the job, one per burst if none restarted
  captures = 0;
  foreach (snapshot_updates[k]) begin
    if (snapshot_updates[k] <= engine_jobs[job_index].sample) captures++;
  end
  note($sformatf("first job of channel %0d: %0d bursts after %0d captures", channel, job.bursts,
                 captures));
  check(int'(job.bursts) == bursts && captures == bursts, $sformatf(
        "job of %0d bursts after %0d captures, %0d of each expected", job.bursts, captures,
        bursts));

  for (int k = 0; k < bursts; k++) begin
    offset = longint'(sample_time_t'(longint'(job.first_time[k]) - snapshot_starts[k]));
    note($sformatf("burst %0d: first sample %0d, snapshot of window %0d from %0d", k,
                   job.first_time[k], k, snapshot_starts[k]));
    check(offset < TEST_DECIM && longint'(job.grid_offset[k]) == offset, $sformatf(
          "burst %0d first sample %0d grid offset %0d, window %0d snapshot at %0d expected", k,
          job.first_time[k], job.grid_offset[k], k, snapshot_starts[k]));
  end
endtask

// A four-burst collection at PERIOD_MAX and the lowest centre
task automatic test_period_max_collection();
`ifdef CTR_SAMPLE_COUNT_PATH
  localparam int unsigned CLIENT = 1;
  localparam int unsigned CHANNEL = 5;
  // Stream a window until its snapshot, its record and the next NCO update
  // of its channel are done, then jump to a little before the next snapshot
  // epoch. The snapshot closes (319 + G) R after the window start.
  localparam longint unsigned STREAM_PAST_WINDOW = 32768;
  localparam longint unsigned JUMP_LEAD = 2048;
  localparam longint unsigned RESULT_CYCLES = 400_000;
  int unsigned bursts;
  int unsigned guard;
  int unsigned skips[NUM_CLIENTS];
  int unsigned seen;
  int last_update;
  longint unsigned start;
  longint unsigned waited;
  longint unsigned window_starts[];
  longint unsigned snapshot_starts[];
  longint factor;
  grid_state_t grid[];
  apb_data_t value;
  apb_data_t head;
  apb_data_t drops;
  record_t record;

  check(probe_bound && track_probe_bound && sched_probe_bound,
        "the engine, tracking bank and scheduler probes are not all bound");
  if (!COMBINE_EN) begin
    check(1'b0, "a multi-burst collection needs the ramp combine");
    return;
  end
  bursts = MAX_BURSTS;
  guard = int'(guard_rows(decim_t'(TEST_DECIM)));
  factor = carrier_factor(CARRIER_FREQ_MIN);

  note("carrier at its lowest, ring of the client");
  u_apb.write(MGMT_CARRIER_FREQ, CARRIER_FREQ_MIN, PROT_PRIV);
  repeat (300) @(posedge clk_i);
  configure_ring(CLIENT, 8);

  // Predict the grid of the acquiring windows from the spec's propagation
  start = u_source.accepted + START_LEAD;
  grid = new[bursts];
  window_starts = new[bursts];
  snapshot_starts = new[bursts];
  grid[0] = '{toa: start << TOA_FRAC_W, freq: longint'(CENTRE_FREQ_LOW) <<< 16,
              rate: longint'(CENTRE_RATE_LOW)};
  for (int k = 1; k < bursts; k++) grid[k] = propagate_grid(grid[k-1], REG_PERIOD_MAX, factor);
  for (int k = 0; k < bursts; k++) begin
    window_starts[k] = grid_window_start(grid[k]);
    snapshot_starts[k] = window_starts[k] - longint'(guard) * TEST_DECIM;
    if (k > 0) begin
      note($sformatf("window %0d starts at %0d, %0d samples after window %0d", k, window_starts[k],
                     window_starts[k] - window_starts[k-1], k - 1));
    end
  end

  note($sformatf("channel %0d of client %0d, PERIOD_MAX, %0d bursts, centre %0d rate %0d", CHANNEL,
                 CLIENT, bursts, CENTRE_FREQ_LOW, CENTRE_RATE_LOW));
  u_apb.write(owner_addr(CHANNEL), CLIENT, PROT_PRIV);
  u_apb.write(chan_addr(CLIENT, CHANNEL, CHAN_PREAMBLE_LO), TEST_PREAMBLE);
  u_apb.write(chan_addr(CLIENT, CHANNEL, CHAN_PREAMBLE_HI), 32'h0);
  u_apb.write(chan_addr(CLIENT, CHANNEL, CHAN_FORMAT), format_word(
              TEST_PREAMBLE_LEN, TEST_DECIM, TEST_OFFSETS));
  u_apb.write(chan_addr(CLIENT, CHANNEL, CHAN_PERIOD), REG_PERIOD_MAX);

  // One above the limit is refused and leaves PERIOD_MAX in place
  u_apb.write_error(chan_addr(CLIENT, CHANNEL, CHAN_PERIOD), REG_PERIOD_MAX + 1);
  u_apb.read_expect(chan_addr(CLIENT, CHANNEL, CHAN_PERIOD), REG_PERIOD_MAX);

  u_apb.write(chan_addr(CLIENT, CHANNEL, CHAN_START_LO), start[31:0]);
  u_apb.write(chan_addr(CLIENT, CHANNEL, CHAN_START_HI), apb_data_t'(start[47:32]));
  u_apb.write(chan_addr(CLIENT, CHANNEL, CHAN_CENTRE_FREQ), CENTRE_FREQ_LOW);
  u_apb.write(chan_addr(CLIENT, CHANNEL, CHAN_CENTRE_RATE), CENTRE_RATE_LOW);
  u_apb.write(chan_addr(CLIENT, CHANNEL, CHAN_ACQ), acq_word(bursts, 1, 0, 1, 3));
  u_apb.write(chan_addr(CLIENT, CHANNEL, CHAN_CFAR_THRESHOLD), 32'hFFFF);
  u_apb.write(chan_addr(CLIENT, CHANNEL, CHAN_LOCK), lock_word(UNREACHABLE_CN0, 15));
  u_apb.write(chan_addr(CLIENT, CHANNEL, CHAN_CTRL), 32'h1);
  start_stream();

  // Stream each window, then jump over the idle rest of the period
  for (int k = 0; k < bursts; k++) begin
    stream_to_time(window_starts[k] + STREAM_PAST_WINDOW, CLIENT);
    note($sformatf("window %0d done, %0d captures, %0d records", k, snapshot_updates.size(),
                   u_scoreboard.okay_count[CLIENT]));
    if (k + 1 == bursts) break;

    // Jump only when the window is closed and no update waits for its epoch
    check(u_scoreboard.okay_count[CLIENT] == k + 1, $sformatf(
          "%0d records before the jump after window %0d, %0d expected",
          u_scoreboard.okay_count[CLIENT], k, k + 1));
    check(snapshot_updates.size() == k + 2, $sformatf(
          "%0d captures sent after window %0d, the capture of window %0d expected as well",
          snapshot_updates.size(), k, k + 1));
    last_update = -1;
    foreach (nco_updates[n]) begin
      if (int'(nco_updates[n].update.slot) == CHANNEL) last_update = n;
    end
    check(last_update >= 0 && time_reached(
          sample_time_t'(design_time(u_source.accepted)), nco_updates[last_update].update.epoch),
          $sformatf("the NCO update of channel %0d for window %0d has not reached its epoch",
                    CHANNEL, k + 1));
    jump_sample_time(snapshot_starts[k+1] - 20 * TEST_DECIM - JUMP_LEAD);
  end
  u_source.stop();

  note("wait for the result of the job");
  waited = 0;
  while (results_of(CLIENT, CHANNEL) == 0 && waited < RESULT_CYCLES) begin
    poll_acq(CLIENT);
    repeat (ACQ_POLL_CYCLES) @(posedge clk_i);
    waited += ACQ_POLL_CYCLES;
  end
  repeat (DRAIN_CYCLES) @(posedge clk_i);
  poll_acq(CLIENT);

  note("the collection completes on consecutive windows");
  check(results_of(CLIENT, CHANNEL) >= 1, $sformatf(
        "no acquisition result of channel %0d at PERIOD_MAX", CHANNEL));
  foreach (acq_seen[k]) begin
    check(acq_seen[k].client == CLIENT && acq_seen[k].channel == CHANNEL && !acq_seen[k].found,
          $sformatf("result %0d: client %0d channel %0d found %0d", k, acq_seen[k].client,
                    acq_seen[k].channel, acq_seen[k].found));
  end
  check_first_job(CHANNEL, snapshot_starts, bursts);
  read_offer_skips(skips);
  for (int c = 0; c < NUM_CLIENTS; c++) begin
    check(skips[c] == 0, $sformatf("client %0d OFFER_SKIPS %0d, 0 expected", c, skips[c]));
  end

  note("one record per window with its sequence number");
  ring_counts(CLIENT, head, drops);
  check(head == bursts && drops == 0, $sformatf("HEAD %0d DROP_COUNT %0d, %0d and 0 expected",
                                                head, drops, bursts));
  seen = 0;
  for (int k = 0; k < u_scoreboard.records[CLIENT].size(); k++) begin
    record = unpack_record(u_scoreboard.records[CLIENT][k]);
    if (int'(record.channel) != CHANNEL) continue;
    if (seen >= bursts) begin
      check(1'b0, $sformatf("record of seq %0d after %0d windows", record.seq, bursts));
      break;
    end
    check(record.seq == seen && longint'(record.toa) == grid[seen].toa, $sformatf(
          "record %0d: seq %0d toa %0d, toa %0d expected", seen, record.seq, record.toa,
          grid[seen].toa));
    check(record.lock_state == LOCK_ACQUIRING && record.miss_reason == MISS_ACQUIRING &&
              !record.flags[FLAG_MEASURED], $sformatf(
          "record %0d: lock %0d miss %0d flags %h, acquiring expected", seen, record.lock_state,
          record.miss_reason, record.flags));
    check(record.doppler == record_doppler(grid[seen].freq) &&
              record.doppler_rate == record_rate(grid[seen].rate), $sformatf(
          "record %0d: Doppler %0d rate %0d, %0d and %0d expected", seen, record.doppler,
          record.doppler_rate, record_doppler(grid[seen].freq), record_rate(grid[seen].rate)));
    seen++;
  end
  check(seen == bursts, $sformatf("%0d records of channel %0d, %0d expected", seen, CHANNEL,
                                  bursts));
  read_value(chan_addr(CLIENT, CHANNEL, CHAN_STATUS), value);
  check(value[1:0] == LOCK_ACQUIRING, $sformatf("channel %0d lock state %0d, acquiring expected",
                                                CHANNEL, value[1:0]));
`else
  check(1'b0, "the jumps at PERIOD_MAX need CTR_SAMPLE_COUNT_PATH, the counter's hierarchical name");
`endif
endtask

// A four-burst collection whose captures straddle the 48-bit wrap
task automatic test_collection_wrap();
`ifdef CTR_SAMPLE_COUNT_PATH
  localparam int unsigned CLIENT = 2;
  localparam int unsigned CHANNEL = 11;
  // Windows 0 and 1 lie before the wrap and the rest after it. The wrap
  // falls after the snapshot of window 1 closes and before the capture
  // epoch of window 2.
  localparam int unsigned WRAP_WINDOW = 2;
  localparam longint unsigned WRAP_LEAD = 8192;
  localparam longint unsigned PRESET_RUN = 2048;
  int unsigned bursts;
  int unsigned windows;
  int unsigned guard;
  int unsigned skips[NUM_CLIENTS];
  longint unsigned start_sample;
  longint unsigned start;
  longint unsigned value;
  longint unsigned snapshot_starts[];
  apb_data_t status;
  apb_data_t head;
  apb_data_t drops;
  chan_setup_t setup;

  check(probe_bound && sched_probe_bound, "the engine and scheduler probes are not both bound");
  if (!COMBINE_EN) begin
    check(1'b0, "a multi-burst collection needs the ramp combine");
    return;
  end
  bursts = MAX_BURSTS;
  windows = bursts + 1;
  guard = int'(guard_rows(decim_t'(TEST_DECIM)));

  // Preset so that window WRAP_WINDOW starts WRAP_LEAD samples after the wrap
  start_sample = u_source.accepted + PRESET_RUN + START_LEAD;
  time_preset_accepted = u_source.accepted;
  time_preset = TIME_MODULUS + WRAP_LEAD - WRAP_WINDOW * longint'(period) - START_LEAD - PRESET_RUN;
  note($sformatf("preset the sample counter to %h", time_preset));
  preset_sample_time(TIME_W'(time_preset));
  read_sample_count(value);
  check(value == time_preset, $sformatf("sample count %h after the preset", value));
  start_stream();
  wait_for_sample(time_preset_accepted + PRESET_RUN);

  start = design_time(start_sample);
  snapshot_starts = new[bursts];
  for (int k = 0; k < bursts; k++) begin
    snapshot_starts[k] = (start + longint'(k) * period -
                          longint'(TEST_OFFSETS / 2 + guard) * TEST_DECIM) % TIME_MODULUS;
  end
  note($sformatf("channel %0d of client %0d, %0d bursts, first window at %h", CHANNEL, CLIENT,
                 bursts, start));
  configure_ring(CLIENT, 8);
  setup = cold_setup(bursts);
  setup.hypotheses = 1;
  setup_channel(CHANNEL, CLIENT, start, setup);
  stream_polling(start_sample + longint'(windows) * period - STOP_MARGIN, 4'(1 << CLIENT));

  note("sample counter after the wrap");
  read_sample_count(value);
  check(value == design_time(u_source.accepted) && value < time_preset, $sformatf(
        "sample count %h, %h expected", value, design_time(u_source.accepted)));

  note("the collection completes across the wrap");
  check(results_of(CLIENT, CHANNEL) >= 1, $sformatf(
        "no acquisition result of channel %0d with its bursts across the wrap", CHANNEL));
  foreach (acq_seen[k]) begin
    check(acq_seen[k].client == CLIENT && acq_seen[k].channel == CHANNEL && !acq_seen[k].found,
          $sformatf("result %0d: client %0d channel %0d found %0d", k, acq_seen[k].client,
                    acq_seen[k].channel, acq_seen[k].found));
  end
  check(snapshot_starts[WRAP_WINDOW] < snapshot_starts[WRAP_WINDOW-1], $sformatf(
        "snapshots of windows %0d and %0d do not straddle the wrap", WRAP_WINDOW - 1, WRAP_WINDOW));
  check_first_job(CHANNEL, snapshot_starts, bursts);
  read_offer_skips(skips);
  for (int c = 0; c < NUM_CLIENTS; c++) begin
    check(skips[c] == 0, $sformatf("client %0d OFFER_SKIPS %0d, 0 expected", c, skips[c]));
  end

  note("records of every window in order across the wrap");
  ring_counts(CLIENT, head, drops);
  check(head == windows && drops == 0, $sformatf("HEAD %0d DROP_COUNT %0d, %0d and 0 expected",
                                                 head, drops, windows));
  check_channel_records(CLIENT, CHANNEL, start, windows, 0);
  read_value(chan_addr(CLIENT, CHANNEL, CHAN_STATUS), status);
  check(status[1:0] == LOCK_ACQUIRING, $sformatf("channel %0d lock state %0d, acquiring expected",
                                                 CHANNEL, status[1:0]));
`else
  check(1'b0, "the wrap collection needs CTR_SAMPLE_COUNT_PATH, the counter's hierarchical name");
`endif
endtask

// Tests of this file
task automatic run_limit_tests(input string name);
  case (name)
    "period_max_collection": test_period_max_collection();
    "collection_wrap": test_collection_wrap();
    default: check(1'b0, $sformatf("unknown test %s", name));
  endcase
endtask
