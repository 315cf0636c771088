// Scheduler tests, included in ctr_tb

localparam int unsigned ACQ_POLL_CYCLES = 2048;

// Acquisition results read from the client pages
typedef struct {
  longint unsigned sample;
  int unsigned     client;
  int unsigned     channel;
  int unsigned     generation;
  bit              found;
  bit              search;
  int unsigned     set;
} acq_seen_t;

acq_seen_t acq_seen[$];

// Channel settings beyond those of configure_channel
typedef struct {
  bit          warm;
  int unsigned bursts;
  int unsigned hypotheses;
  int unsigned verify;
  int unsigned offsets;
  int unsigned cfar_threshold;
  int unsigned lock_threshold;
  int unsigned misses;
  int unsigned gain;
} chan_setup_t;

function automatic chan_setup_t cold_setup(input int unsigned bursts);
  return '{
      warm: 1'b0,
      bursts: bursts,
      hypotheses: MAX_HYPOTHESES,
      verify: 0,
      offsets: TEST_OFFSETS,
      cfar_threshold: 32'hFFFF,
      lock_threshold: UNREACHABLE_CN0,
      misses: 15,
      gain: 32'h0100
  };
endfunction

task automatic setup_channel(input int unsigned channel, input int unsigned client,
                             input longint unsigned start, input chan_setup_t setup);
  u_apb.write(owner_addr(channel), client, PROT_PRIV);
  u_apb.write(chan_addr(client, channel, CHAN_PREAMBLE_LO), TEST_PREAMBLE);
  u_apb.write(chan_addr(client, channel, CHAN_PREAMBLE_HI), 32'h0);
  u_apb.write(chan_addr(client, channel, CHAN_FORMAT), format_word(
              TEST_PREAMBLE_LEN, TEST_DECIM, setup.offsets));
  u_apb.write(chan_addr(client, channel, CHAN_PERIOD), period);
  u_apb.write(chan_addr(client, channel, CHAN_START_LO), start[31:0]);
  u_apb.write(chan_addr(client, channel, CHAN_START_HI), apb_data_t'(start[47:32]));
  u_apb.write(chan_addr(client, channel, CHAN_CENTRE_FREQ), 32'h0);
  u_apb.write(chan_addr(client, channel, CHAN_CENTRE_RATE), 32'h0);
  u_apb.write(chan_addr(client, channel, CHAN_ACQ), acq_word(
              setup.bursts, setup.hypotheses, setup.verify, 1, 3));
  u_apb.write(chan_addr(client, channel, CHAN_CFAR_THRESHOLD), setup.cfar_threshold);
  u_apb.write(chan_addr(client, channel, CHAN_LOCK), lock_word(
              setup.lock_threshold, setup.misses));
  u_apb.write(chan_addr(client, channel, CHAN_GAIN_TIME), setup.gain);
  u_apb.write(chan_addr(client, channel, CHAN_GAIN_FREQ), setup.gain);
  u_apb.write(chan_addr(client, channel, CHAN_GAIN_RATE), setup.gain);
  u_apb.write(chan_addr(client, channel, CHAN_CTRL), {30'b0, setup.warm, 1'b1});
endtask

// Read one client's acquisition result, if a new one is there
task automatic poll_acq(input int unsigned client);
  apb_data_t status;
  apb_data_t set_result;
  acq_seen_t seen;
  read_value(client_addr(client, ACQ_STATUS), status);
  if (!status[0]) return;
  read_value(client_addr(client, SET_RESULT), set_result);
  seen.sample = u_source.accepted;
  seen.client = client;
  seen.channel = int'(status[6:2]);
  seen.generation = int'(status[11:8]);
  seen.found = status[1];
  seen.search = set_result[0];
  seen.set = int'(set_result[5:4]);
  acq_seen.push_back(seen);
  note($sformatf(
       "client %0d result: channel %0d generation %0d found %0d peaks %0d%s",
       client,
       seen.channel,
       seen.generation,
       seen.found,
       status[15:12],
       seen.search ? $sformatf(", search of set %0d", seen.set) : ""
       ));
endtask

function automatic int unsigned results_of(input int unsigned client, input int channel);
  int unsigned count;
  count = 0;
  foreach (acq_seen[k]) begin
    if (acq_seen[k].client == client && (channel < 0 || acq_seen[k].channel == channel)) count++;
  end
  return count;
endfunction

// Set quotas so that one client holds every acquisition slot
task automatic give_all_slots(input int unsigned client);
  for (int c = 0; c < NUM_CLIENTS; c++) begin
    if (c != client) u_apb.write(slot_quota_addr(c), 32'd0, PROT_PRIV);
  end
  u_apb.write(slot_quota_addr(client), NUM_ACQ_SLOTS, PROT_PRIV);
endtask

// Wait until a retained set reaches a state
task automatic wait_set_state(input int unsigned client, input int unsigned set,
                              input int unsigned state, input longint unsigned limit,
                              output apb_data_t status);
  apb_addr_t addr;
  addr = client_addr(client, apb_addr_t'(32'(SET_STATUS) + 4 * set));
  for (int polls = 1;; polls++) begin
    read_value(addr, status);
    if (int'(status[1:0]) == state || u_source.accepted >= limit) break;
    poll_acq(client);
    repeat (ACQ_POLL_CYCLES) @(posedge clk_i);
    if (polls % 64 == 0) begin
      note($sformatf("sample %0d, client %0d set %0d state %0d", u_source.accepted, client, set,
                     status[1:0]));
    end
  end
  check(int'(status[1:0]) == state, $sformatf(
        "client %0d set %0d in state %0d by sample %0d, state %0d expected",
        client,
        set,
        status[1:0],
        limit,
        state
        ));
endtask

// Engine cycles of one job at R = 64
function automatic longint unsigned job_cycles();
  int unsigned guard;
  guard = COMBINE_EN ? int'(guard_rows(decim_t'(TEST_DECIM))) : 0;
  return longint'((64 + 2 * guard) * 256);
endfunction

// Six channels of one client start cold on a 16-buffer quota
task automatic test_sched_cold_quota();
  localparam int unsigned CHANNELS = 6;
  localparam int unsigned QUOTA = 16;
  int unsigned bursts;
  int unsigned windows;
  longint unsigned start;
  longint unsigned target;
  apb_data_t in_use;
  int unsigned most_in_use;
  apb_data_t head;
  apb_data_t drops;
  record_t record;
  int unsigned per_channel[CHANNELS];
  bit all_reported;

  bursts  = COMBINE_EN ? MAX_BURSTS : 1;
  windows = COMBINE_EN ? 18 : 6;
  note($sformatf("%0d channels of client 0, %0d bursts a job, buffer quota %0d", CHANNELS, bursts,
                 QUOTA));
  configure_ring(0, 8);
  give_all_slots(0);
  u_apb.read_expect(buf_quota_addr(0), QUOTA, '1, PROT_PRIV);
  start = u_source.accepted + START_LEAD;
  for (int n = 0; n < CHANNELS; n++) setup_channel(n, 0, start, cold_setup(bursts));
  start_stream();

  // Poll buffers in use and results until the window of the last first result
  target = start + longint'(windows) * period - STOP_MARGIN;
  most_in_use = 0;
  all_reported = 1'b0;
  while (u_source.accepted < target) begin
    read_value(buf_in_use_addr(0), in_use, PROT_PRIV);
    check(in_use <= QUOTA, $sformatf("BUF_IN_USE[0] %0d above the quota %0d", in_use, QUOTA));
    if (in_use > most_in_use) most_in_use = in_use;
    poll_acq(0);
    if (!all_reported) begin
      all_reported = 1'b1;
      for (int n = 0; n < CHANNELS; n++) if (results_of(0, n) == 0) all_reported = 1'b0;
      if (all_reported) begin
        windows = int'((u_source.accepted - start) / period) + 1;
        if (start + longint'(windows) * period - STOP_MARGIN <= u_source.accepted) windows++;
        if (windows < 2) windows = 2;
        target = start + longint'(windows) * period - STOP_MARGIN;
        note($sformatf("every channel has a result at sample %0d, stopping after window %0d",
                       u_source.accepted, windows - 1));
      end
    end
    repeat (ACQ_POLL_CYCLES) @(posedge clk_i);
  end
  u_source.stop();
  repeat (DRAIN_CYCLES) @(posedge clk_i);
  poll_acq(0);
  note($sformatf("most buffers in use %0d, %0d results", most_in_use, acq_seen.size()));

  // Every channel completes a job
  for (int n = 0; n < CHANNELS; n++) begin
    check(results_of(0, n) >= 1, $sformatf("channel %0d completed no job in %0d windows", n, windows
          ));
  end
  foreach (acq_seen[k]) begin
    check(!acq_seen[k].found && !acq_seen[k].search && acq_seen[k].channel < CHANNELS, $sformatf(
          "result %0d: channel %0d found %0d search %0d",
          k,
          acq_seen[k].channel,
          acq_seen[k].found,
          acq_seen[k].search
          ));
  end
  if (COMBINE_EN) begin
    check(most_in_use == QUOTA, $sformatf(
          "the quota never filled (at most %0d buffers), so it was not tested", most_in_use));
  end

  // One acquiring record per window, on the predicted grid
  ring_counts(0, head, drops);
  check(head == CHANNELS * windows && drops == 0, $sformatf(
        "HEAD %0d DROP_COUNT %0d, %0d and 0 expected", head, drops, CHANNELS * windows));
  for (int n = 0; n < CHANNELS; n++) per_channel[n] = 0;
  for (int k = 0; k < u_scoreboard.records[0].size(); k++) begin
    record = unpack_record(u_scoreboard.records[0][k]);
    if (record.channel >= CHANNELS) begin
      check(1'b0, $sformatf("record of channel %0d", record.channel));
      continue;
    end
    check(record.seq == per_channel[record.channel], $sformatf(
          "channel %0d record %0d has seq %0d", record.channel, per_channel[record.channel],
          record.seq));
    check(record.lock_state == LOCK_ACQUIRING && record.miss_reason == MISS_ACQUIRING, $sformatf(
          "channel %0d seq %0d: lock %0d miss %0d",
          record.channel,
          record.seq,
          record.lock_state,
          record.miss_reason
          ));
    check(record.toa == toa_t'((start + longint'(record.seq) * period) << TOA_FRAC_W), $sformatf(
          "channel %0d seq %0d toa %h off the grid", record.channel, record.seq, record.toa));
    per_channel[record.channel]++;
  end
endtask

// A queued job whose channel moves to another client is discarded
task automatic test_sched_moved_job();
  localparam int unsigned OLD_CLIENT = 0;
  localparam int unsigned NEW_CLIENT = 1;
  localparam int unsigned MOVED = 5;
  int unsigned channels[5] = '{0, 1, 2, 3, MOVED};
  int unsigned bursts;
  longint unsigned start;
  longint unsigned limit;
  longint unsigned moved_at;
  apb_data_t in_use;
  apb_data_t status;
  int unsigned jobs_before;

  check(probe_bound, "the engine probe is not bound, so engine jobs cannot be seen");
  bursts = COMBINE_EN ? MAX_BURSTS : 1;
  note($sformatf("five jobs of client %0d finish together, channel %0d last", OLD_CLIENT, MOVED));
  u_apb.write(buf_quota_addr(3), 32'd8, PROT_PRIV);
  u_apb.write(buf_quota_addr(OLD_CLIENT), 32'd24, PROT_PRIV);
  give_all_slots(OLD_CLIENT);
  configure_ring(OLD_CLIENT, 8);
  configure_ring(NEW_CLIENT, 8);
  start = u_source.accepted + START_LEAD;
  foreach (channels[k]) setup_channel(channels[k], OLD_CLIENT, start, cold_setup(bursts));
  start_stream();

  // Move the channel while its job waits behind the others
  limit = start + longint'(2 * bursts + 1) * period;
  while (acq_seen.size() == 0 && u_source.accepted < limit) begin
    poll_acq(OLD_CLIENT);
    if (acq_seen.size() == 0) repeat (64) @(posedge clk_i);
  end
  check(acq_seen.size() != 0, "no result before the move");
  read_value(buf_in_use_addr(OLD_CLIENT), in_use, PROT_PRIV);
  note($sformatf("first result; client %0d holds %0d buffers; disable channel %0d", OLD_CLIENT,
                 in_use, MOVED));
  jobs_before = 0;
  foreach (engine_jobs[k]) if (engine_jobs[k].job.channel == MOVED) jobs_before++;
  check(jobs_before == 0, "the moved channel's job reached the engine before the move");
  u_apb.write(chan_addr(OLD_CLIENT, MOVED, CHAN_CTRL), 32'h0);
  wait_channel_idle(OLD_CLIENT, MOVED, 64'd1_000_000);
  u_apb.write(owner_addr(MOVED), NEW_CLIENT, PROT_PRIV);
  moved_at = u_source.accepted;
  note($sformatf("channel %0d moved to client %0d at sample %0d", MOVED, NEW_CLIENT, moved_at));

  // Let the other jobs finish, then stop every channel
  limit = u_source.accepted + longint'(period);
  while (u_source.accepted < limit) begin
    poll_acq(OLD_CLIENT);
    poll_acq(NEW_CLIENT);
    read_value(buf_in_use_addr(NEW_CLIENT), in_use, PROT_PRIV);
    check(in_use == 0, $sformatf("client %0d holds %0d buffers", NEW_CLIENT, in_use));
    repeat (ACQ_POLL_CYCLES) @(posedge clk_i);
  end
  foreach (channels[k]) begin
    if (channels[k] != MOVED) u_apb.write(chan_addr(OLD_CLIENT, channels[k], CHAN_CTRL), 32'h0);
  end
  foreach (channels[k]) begin
    if (channels[k] != MOVED) wait_channel_idle(OLD_CLIENT, channels[k], 64'd1_000_000);
  end
  repeat (4 * job_cycles()) @(posedge clk_i);
  poll_acq(OLD_CLIENT);
  poll_acq(NEW_CLIENT);
  u_source.stop();

  // The moved job never ran and its buffers went back to the old client
  foreach (engine_jobs[k]) begin
    check(engine_jobs[k].job.channel != MOVED, $sformatf(
          "engine took a job of channel %0d (client %0d) at sample %0d",
          MOVED,
          engine_jobs[k].job.client,
          engine_jobs[k].sample
          ));
    check(engine_jobs[k].job.client == OLD_CLIENT, $sformatf(
          "engine took a job of client %0d", engine_jobs[k].job.client));
  end
  check(results_of(OLD_CLIENT, MOVED) == 0, "a result was reported for the moved channel");
  check(results_of(NEW_CLIENT, -1) == 0, $sformatf(
        "client %0d got %0d results", NEW_CLIENT, results_of(NEW_CLIENT, -1)));
  for (int k = 0; k < 4; k++) begin
    check(results_of(OLD_CLIENT, channels[k]) >= 1, $sformatf(
          "channel %0d reported no result", channels[k]));
  end
  u_apb.read_expect(buf_in_use_addr(OLD_CLIENT), 32'd0, '1, PROT_PRIV);
  u_apb.read_expect(buf_in_use_addr(NEW_CLIENT), 32'd0, '1, PROT_PRIV);
  read_value(chan_addr(NEW_CLIENT, MOVED, CHAN_STATUS), status);
  check(!status[CHAN_BUSY], $sformatf("moved channel STATUS %h", status));
  u_apb.read_error(chan_addr(OLD_CLIENT, MOVED, CHAN_STATUS));
endtask

// A new capture job goes ahead of its own client's searches
task automatic test_sched_capture_first();
  localparam int unsigned CLIENT = 0;
  localparam int unsigned CHANNEL = 0;
  localparam int unsigned SEARCH_LIMIT = 8;
  int unsigned bursts;
  longint unsigned start;
  longint unsigned limit;
  apb_data_t status;
  sample_time_t set_close;
  int capture_index;
  int capture_job;
  int unsigned searches_issued;
  int unsigned overtaken;
  longint unsigned wait_samples;

  check(probe_bound, "the engine probe is not bound, so engine jobs cannot be seen");

  // Take two-burst jobs, because four would double the time to each capture result
  bursts = COMBINE_EN ? 2 : 1;
  configure_ring(CLIENT, 8);
  u_apb.write(client_addr(CLIENT, SET_CMD), set_cmd_word(SET_OP_RETAIN, 0, CHANNEL));
  u_apb.read_expect(client_addr(CLIENT, SET_STATUS), SET_ARMED | (CHANNEL << 2), 32'h7F);
  start = u_source.accepted + START_LEAD;
  setup_channel(CHANNEL, CLIENT, start, cold_setup(bursts));
  start_stream();

  note("wait for the first capture job to fill set 0");
  wait_set_state(CLIENT, 0, SET_HELD, start + longint'(2 * bursts + 2) * period, status);
  check(int'(status[6:2]) == CHANNEL && int'(status[10:8]) == bursts &&
            int'(status[24:16]) == TEST_DECIM, $sformatf("SET_STATUS[0] %h when held", status));
  check(engine_results.size() != 0, "set held without an engine result");
  set_close = engine_results.size() != 0 ? engine_results[0].result.job.last_close : '0;
  u_apb.read_expect(buf_in_use_addr(CLIENT), bursts, '1, PROT_PRIV);

  // Keep eight searches queued until the next capture job is back
  note("keep eight searches of set 0 queued");
  limit = u_source.accepted + longint'(2 * bursts + 2) * period;
  capture_index = -1;
  searches_issued = 0;
  while (capture_index < 0 && u_source.accepted < limit) begin
    read_value(client_addr(CLIENT, SET_STATUS), status);
    for (int k = int'(status[15:12]); k < SEARCH_LIMIT; k++) begin
      u_apb.write(client_addr(CLIENT, SET_CMD), set_cmd_word(SET_OP_SEARCH, 0, CHANNEL));
      searches_issued++;
    end
    poll_acq(CLIENT);
    foreach (engine_results[k]) begin
      if (k > 0 && engine_results[k].result.job.last_close != set_close) begin
        capture_index = k;
        break;
      end
    end
    repeat (ACQ_POLL_CYCLES) @(posedge clk_i);
  end
  u_apb.write_error(client_addr(CLIENT, SET_CMD), set_cmd_word(SET_OP_RELEASE, 0, CHANNEL));
  read_value(client_addr(CLIENT, SET_STATUS), status);
  note($sformatf("%0d searches issued, SET_STATUS[0] %h at the capture result", searches_issued,
                 status));
  check(capture_index > 0, "no second capture job came back");
  if (capture_index > 0) begin
    engine_result_seen_t capture;
    capture = engine_results[capture_index];

    // Count searches that the engine took after the capture job was queued
    capture_job = -1;
    foreach (engine_jobs[k]) begin
      if (engine_jobs[k].job.last_close == capture.result.job.last_close) capture_job = k;
    end
    overtaken = 0;
    if (capture_job >= 0) begin
      foreach (engine_jobs[k]) begin
        if (k < capture_job && engine_jobs[k].job.last_close == set_close &&
            time_reached(sample_time_t'(engine_jobs[k].sample), capture.result.job.last_close))
          overtaken++;
      end
    end
    wait_samples = capture.sample - longint'(capture.result.job.last_close);
    note($sformatf(
         "capture job: last close %0d, result at %0d (%0d samples), %0d searches started in between",
         capture.result.job.last_close,
         capture.sample,
         wait_samples,
         overtaken
         ));
    check(capture_job >= 0, "capture job not among the engine's jobs");
    check(overtaken <= 1, $sformatf(
          "%0d searches started after the capture job was queued, at most 1 expected", overtaken));
    check(int'(status[15:12]) >= 2, $sformatf(
          "only %0d searches left when the capture result came", status[15:12]));
    check(wait_samples * CYCLES_PER_SAMPLE <= 4 * (job_cycles() + 2048), $sformatf(
          "capture result %0d samples after its last close", wait_samples));
  end
  check(results_of(CLIENT, CHANNEL) >= 3, "fewer than three results reported");
  foreach (acq_seen[k]) begin
    if (k > 0 && acq_seen[k].search) begin
      check(acq_seen[k].set == 0 && acq_seen[k].channel == CHANNEL, $sformatf(
            "search result of set %0d channel %0d", acq_seen[k].set, acq_seen[k].channel));
    end
  end
  u_source.stop();
endtask

// Retained-set commands on another client's channel or set are refused
task automatic test_sched_set_fences();
  localparam int unsigned OWNER = 0;
  localparam int unsigned OTHER = 1;
  localparam int unsigned CHANNEL = 0;
  localparam int unsigned SLOW_CHANNEL = 1;
  localparam int unsigned OTHER_CHANNEL = 2;
  int unsigned bursts;
  longint unsigned start;
  apb_data_t status;
  apb_data_t held;
  apb_data_t sets_before[2][NUM_SETS];

  bursts = COMBINE_EN ? MAX_BURSTS : 1;
  u_apb.write(owner_addr(SLOW_CHANNEL), OWNER, PROT_PRIV);
  u_apb.write(owner_addr(OTHER_CHANNEL), OTHER, PROT_PRIV);
  u_apb.write(chan_addr(OWNER, SLOW_CHANNEL, CHAN_FORMAT), format_word(
              TEST_PREAMBLE_LEN, 2 * TEST_DECIM, TEST_OFFSETS));

  note("refused commands while no set is held");
  u_apb.write_error(client_addr(OWNER, SET_CMD), set_cmd_word(SET_OP_RETAIN, 0, OTHER_CHANNEL));
  u_apb.write_error(client_addr(OWNER, SET_CMD), set_cmd_word(SET_OP_RETAIN, 0, NUM_CHANNELS));
  u_apb.write_error(client_addr(OWNER, SET_CMD), set_cmd_word(SET_OP_RETAIN, 0, 31));
  u_apb.write_error(client_addr(OWNER, SET_CMD), set_cmd_word(0, 0, CHANNEL));
  u_apb.write_error(client_addr(OTHER, SET_CMD), set_cmd_word(SET_OP_RETAIN, 0, CHANNEL));
  u_apb.write_error(client_addr(OWNER, SET_CMD), set_cmd_word(SET_OP_SEARCH, 0, CHANNEL));
  u_apb.write_error(client_addr(OWNER, SET_CMD), set_cmd_word(SET_OP_RELEASE, 0, CHANNEL));
  for (int c = 0; c < 2; c++) begin
    for (int s = 0; s < NUM_SETS; s++) begin
      u_apb.read_expect(client_addr(c, apb_addr_t'(32'(SET_STATUS) + 4 * s)), 32'h0);
    end
  end

  note("retain, refuse a second arm, release and retain again");
  u_apb.write(client_addr(OWNER, SET_CMD), set_cmd_word(SET_OP_RETAIN, 0, CHANNEL));
  u_apb.read_expect(client_addr(OWNER, SET_STATUS), SET_ARMED | (CHANNEL << 2), 32'h7F);
  u_apb.write_error(client_addr(OWNER, SET_CMD), set_cmd_word(SET_OP_RETAIN, 1, CHANNEL));
  u_apb.write_error(client_addr(OWNER, SET_CMD), set_cmd_word(SET_OP_RETAIN, 0, SLOW_CHANNEL));
  u_apb.write_error(client_addr(OTHER, SET_CMD), set_cmd_word(SET_OP_RELEASE, 0, CHANNEL));
  u_apb.write_error(client_addr(OTHER, SET_CMD), set_cmd_word(SET_OP_RETAIN, 1, CHANNEL));
  u_apb.read_expect(client_addr(OWNER, SET_STATUS), SET_ARMED | (CHANNEL << 2), 32'h7F);
  u_apb.read_expect(client_addr(OTHER, SET_STATUS), 32'h0);
  u_apb.write(client_addr(OWNER, SET_CMD), set_cmd_word(SET_OP_RELEASE, 0, CHANNEL));
  u_apb.read_expect(client_addr(OWNER, SET_STATUS), 32'h0, 32'h3);
  u_apb.write(client_addr(OWNER, SET_CMD), set_cmd_word(SET_OP_RETAIN, 0, CHANNEL));

  note("hold set 0 from a capture job");
  configure_ring(OWNER, 8);
  start = u_source.accepted + START_LEAD;
  setup_channel(CHANNEL, OWNER, start, cold_setup(bursts));
  start_stream();
  wait_set_state(OWNER, 0, SET_HELD, start + longint'(2 * bursts + 2) * period, held);
  u_apb.write(chan_addr(OWNER, CHANNEL, CHAN_CTRL), 32'h0);
  wait_channel_idle(OWNER, CHANNEL, 64'd1_000_000);
  read_value(client_addr(OWNER, SET_STATUS), held);
  u_apb.read_expect(buf_in_use_addr(OWNER), bursts, '1, PROT_PRIV);
  for (int c = 0; c < 2; c++) begin
    for (int s = 0; s < NUM_SETS; s++) begin
      read_value(client_addr(c, apb_addr_t'(32'(SET_STATUS) + 4 * s)), sets_before[c][s]);
    end
  end

  note("refused commands on the held set");
  u_apb.write_error(client_addr(OWNER, SET_CMD), set_cmd_word(SET_OP_SEARCH, 0, OTHER_CHANNEL));
  u_apb.write_error(client_addr(OWNER, SET_CMD), set_cmd_word(SET_OP_SEARCH, 0, SLOW_CHANNEL));
  u_apb.write_error(client_addr(OWNER, SET_CMD), set_cmd_word(SET_OP_SEARCH, 0, NUM_CHANNELS));
  u_apb.write_error(client_addr(OWNER, SET_CMD), set_cmd_word(SET_OP_RETAIN, 0, CHANNEL));
  u_apb.write_error(client_addr(OTHER, SET_CMD), set_cmd_word(SET_OP_SEARCH, 0, OTHER_CHANNEL));
  u_apb.write_error(client_addr(OTHER, SET_CMD), set_cmd_word(SET_OP_SEARCH, 0, CHANNEL));
  u_apb.write_error(client_addr(OTHER, SET_CMD), set_cmd_word(SET_OP_RELEASE, 0, OTHER_CHANNEL));
  for (int c = 0; c < 2; c++) begin
    for (int s = 0; s < NUM_SETS; s++) begin
      u_apb.read_expect(client_addr(c, apb_addr_t'(32'(SET_STATUS) + 4 * s)), sets_before[c][s]);
    end
  end
  u_apb.read_expect(buf_in_use_addr(OWNER), bursts, '1, PROT_PRIV);
  u_apb.read_expect(buf_in_use_addr(OTHER), 32'd0, '1, PROT_PRIV);
  u_apb.read_expect(client_addr(OTHER, ACQ_STATUS), 32'h0);

  note("a search of the owner's channel is taken and blocks the release");
  u_apb.write(client_addr(OWNER, SET_CMD), set_cmd_word(SET_OP_SEARCH, 0, CHANNEL));
  read_value(client_addr(OWNER, SET_STATUS), status);
  check(int'(status[15:12]) == 1 && int'(status[1:0]) == SET_HELD, $sformatf(
        "SET_STATUS[0] %h after one search", status));
  u_apb.write_error(client_addr(OWNER, SET_CMD), set_cmd_word(SET_OP_RELEASE, 0, CHANNEL));
  wait_set_state(OWNER, 0, SET_HELD, u_source.accepted + 4096, status);
  do begin
    repeat (ACQ_POLL_CYCLES) @(posedge clk_i);
    read_value(client_addr(OWNER, SET_STATUS), status);
    poll_acq(OWNER);
  end while (status[15:12] != 0 && u_source.accepted < start + 64'd2_000_000);
  check(status[15:12] == 0, $sformatf("search never finished, SET_STATUS[0] %h", status));
  poll_acq(OWNER);
  check(acq_seen.size() != 0 && acq_seen[$].search && acq_seen[$].set == 0, "no search result");

  note("release the set, buffers return to the owner's pool");
  u_apb.write(client_addr(OWNER, SET_CMD), set_cmd_word(SET_OP_RELEASE, 0, CHANNEL));
  wait_set_state(OWNER, 0, SET_FREE, u_source.accepted + 4096, status);
  u_apb.read_expect(buf_in_use_addr(OWNER), 32'd0, '1, PROT_PRIV);
  u_apb.read_expect(buf_in_use_addr(OTHER), 32'd0, '1, PROT_PRIV);
  u_apb.read_expect(client_addr(OTHER, ACQ_STATUS), 32'h0);
  u_source.stop();
endtask

// Write a channel register at the edges of a field's range
task automatic channel_edges(input apb_addr_t offset, input apb_data_t accepted[$],
                             input apb_data_t refused[$]);
  apb_addr_t addr;
  addr = chan_addr(0, 9, offset);
  foreach (accepted[k]) begin
    u_apb.write(addr, accepted[k]);
    u_apb.read_expect(addr, accepted[k]);
  end
  foreach (refused[k]) begin
    u_apb.write_error(addr, refused[k]);
    u_apb.read_expect(addr, accepted[$]);
  end
endtask

// Same for a management register, whose ranges cover the whole word
task automatic mgmt_edges(input apb_addr_t addr, input apb_data_t accepted[$],
                          input apb_data_t refused[$]);
  foreach (accepted[k]) begin
    u_apb.write(addr, accepted[k], PROT_PRIV);
    u_apb.read_expect(addr, accepted[k], '1, PROT_PRIV);
  end
  foreach (refused[k]) begin
    u_apb.write_error(addr, refused[k], PROT_PRIV);
    u_apb.read_expect(addr, accepted[$], '1, PROT_PRIV);
  end
endtask

// Both edges of every ranged field
task automatic test_regs_limits();
  apb_data_t accepted[$];
  apb_data_t refused[$];

  note("FORMAT preamble length, decimation and offsets");
  accepted = '{
      format_word(REG_PREAMBLE_LEN_MAX, REG_DECIM_MAX, REG_OFFSETS_MAX),
      format_word(REG_PREAMBLE_LEN_MIN, REG_DECIM_MIN, REG_OFFSETS_MIN)
  };
  refused = '{
      format_word(REG_PREAMBLE_LEN_MIN - 1, REG_DECIM_MIN, REG_OFFSETS_MIN),
      format_word(REG_PREAMBLE_LEN_MAX + 1, REG_DECIM_MIN, REG_OFFSETS_MIN),
      format_word(REG_PREAMBLE_LEN_MIN, REG_DECIM_MIN - 1, REG_OFFSETS_MIN),
      format_word(REG_PREAMBLE_LEN_MIN, REG_DECIM_MAX + 1, REG_OFFSETS_MIN),
      format_word(REG_PREAMBLE_LEN_MIN, REG_DECIM_MIN, REG_OFFSETS_MIN - 1),
      format_word(REG_PREAMBLE_LEN_MIN, REG_DECIM_MIN, REG_OFFSETS_MAX + 1),
      format_word(REG_PREAMBLE_LEN_MIN, REG_DECIM_MIN, 1)
  };
  channel_edges(CHAN_FORMAT, accepted, refused);

  note("PERIOD from PERIOD_MIN to PERIOD_MAX");
  accepted = '{REG_PERIOD_MAX, REG_PERIOD_MIN};
  refused = '{REG_PERIOD_MIN - 1, 32'd0, REG_PERIOD_MAX + 1, 32'hFFFF_FFFF, 32'h8000_8000};
  channel_edges(CHAN_PERIOD, accepted, refused);

  note("ACQ bursts, hypotheses, peaks verified, guard and reference cells");
  accepted = '{
      acq_word(COMBINE_EN ? REG_BURSTS_MAX : 1, REG_HYPOTHESES_MAX, REG_VERIFY_MAX, REG_GUARD_CELLS_MAX,
               REG_REF_LOG2_MAX),
      acq_word(1, 1, 0, 0, 0)
  };
  refused = '{
      acq_word(0, 1, 0, 0, 0),
      acq_word(REG_BURSTS_MAX + 1, 1, 0, 0, 0),
      acq_word(1, 0, 0, 0, 0),
      acq_word(1, REG_HYPOTHESES_MAX + 1, 0, 0, 0),
      acq_word(1, 1, REG_VERIFY_MAX + 1, 0, 0),
      acq_word(1, 1, 0, 0, REG_REF_LOG2_MAX + 1)
  };
  if (!COMBINE_EN) refused.push_back(acq_word(2, 1, 0, 0, 0));
  channel_edges(CHAN_ACQ, accepted, refused);

  // A count of 16 misses does not fit the field, so only the low edge is refused
  note("LOCK misses");
  accepted = '{lock_word(32'hFFFF, REG_MISSES_MAX), lock_word(32'h0, 1)};
  refused = '{lock_word(32'h2800, 0)};
  channel_edges(CHAN_LOCK, accepted, refused);

  note("rate gain shift, jerk gain and jerk shift take every value");
  accepted = '{32'h0007_1234, 32'hFFF8_4321, 32'h8353_3A5E};
  refused.delete();
  channel_edges(CHAN_GAIN_RATE, accepted, refused);

  note("CARRIER_FREQ and WEIGHT");
  accepted = '{CARRIER_FREQ_MAX, CARRIER_FREQ_MIN};
  refused = '{CARRIER_FREQ_MIN - 1, CARRIER_FREQ_MAX + 1, 32'h0};
  mgmt_edges(MGMT_CARRIER_FREQ, accepted, refused);
  u_apb.write(MGMT_CARRIER_FREQ, CARRIER_FREQ_RESET, PROT_PRIV);
  accepted = '{REG_WEIGHT_MAX, 32'd1};
  refused = '{32'd0, REG_WEIGHT_MAX + 1, 32'h0000_0101, 32'h8000_0001};
  mgmt_edges(weight_addr(2), accepted, refused);

  note("BUF_QUOTA and SLOT_QUOTA of one client holding the whole pool");
  for (int c = 1; c < NUM_CLIENTS; c++) begin
    u_apb.write(buf_quota_addr(c), 32'd0, PROT_PRIV);
    u_apb.write(slot_quota_addr(c), 32'd0, PROT_PRIV);
  end
  if (COMBINE_EN) begin
    accepted = '{REG_BUF_QUOTA_TOTAL, 32'd0, REG_BUF_QUOTA_COMBINE_MIN};
    refused = '{REG_BUF_QUOTA_TOTAL + 1, REG_BUF_QUOTA_COMBINE_MIN - 1, 32'd1, 32'h0001_0004};
  end else begin
    accepted = '{REG_BUF_QUOTA_TOTAL, 32'd0, 32'd1};
    refused = '{REG_BUF_QUOTA_TOTAL + 1, 32'h0001_0001};
  end
  mgmt_edges(buf_quota_addr(0), accepted, refused);
  accepted = '{REG_SLOT_QUOTA_TOTAL, 32'd0};
  refused = '{REG_SLOT_QUOTA_TOTAL + 1, 32'h0001_0000};
  mgmt_edges(slot_quota_addr(0), accepted, refused);
  u_apb.write(buf_quota_addr(0), 32'd16, PROT_PRIV);
  u_apb.write(slot_quota_addr(0), 32'd2, PROT_PRIV);
  for (int c = 1; c < NUM_CLIENTS; c++) begin
    u_apb.write(buf_quota_addr(c), 32'd16, PROT_PRIV);
    u_apb.write(slot_quota_addr(c), 32'd2, PROT_PRIV);
  end

  note("RING_SIZE and IRQ_THRESHOLD of an idle ring");
  accepted = '{REG_RING_LOG2_MAX, REG_RING_LOG2_MIN};
  refused = '{REG_RING_LOG2_MIN - 1, REG_RING_LOG2_MAX + 1, 32'h0000_0024, 32'h0100_0004};
  mgmt_edges(ring_size_addr(1), accepted, refused);
  u_apb.write_error(client_addr(1, CLIENT_IRQ_THRESHOLD), 32'd0);
  u_apb.write_error(client_addr(1, CLIENT_IRQ_THRESHOLD), 32'd17);
  u_apb.write(client_addr(1, CLIENT_IRQ_THRESHOLD), 32'd16);
  u_apb.read_expect(client_addr(1, CLIENT_IRQ_THRESHOLD), 32'd16);
  u_apb.write(ring_size_addr(1), REG_RING_LOG2_MAX, PROT_PRIV);
  u_apb.write_error(client_addr(1, CLIENT_IRQ_THRESHOLD), 32'd65537);
  u_apb.write(client_addr(1, CLIENT_IRQ_THRESHOLD), 32'd65536);
  u_apb.read_expect(client_addr(1, CLIENT_IRQ_THRESHOLD), 32'd65536);

  note("a smaller ring clamps the threshold, a larger one leaves it");
  u_apb.write(ring_size_addr(1), 32'd5, PROT_PRIV);
  u_apb.read_expect(client_addr(1, CLIENT_IRQ_THRESHOLD), 32'd32);
  u_apb.write(client_addr(1, CLIENT_IRQ_THRESHOLD), 32'd20);
  u_apb.write(ring_size_addr(1), 32'd6, PROT_PRIV);
  u_apb.read_expect(client_addr(1, CLIENT_IRQ_THRESHOLD), 32'd20);
  u_apb.write(ring_size_addr(1), REG_RING_LOG2_MIN, PROT_PRIV);
  u_apb.read_expect(client_addr(1, CLIENT_IRQ_THRESHOLD), 32'd16);

  note("OWNER ignores the bits above the client");
  u_apb.write(owner_addr(9), 32'hFFFF_FFFD, PROT_PRIV);
  u_apb.read_expect(owner_addr(9), 32'd1, '1, PROT_PRIV);
  u_apb.write(owner_addr(9), 32'd0, PROT_PRIV);
endtask

// Engine cycles of one job at R = 64, with the pipeline fill
function automatic longint unsigned engine_job_cycles();
  int unsigned guard;
  if (!COMBINE_EN) return longint'(64 * 256 + 1024);
  guard = int'(guard_rows(decim_t'(TEST_DECIM)));
  return longint'((64 + 2 * guard) * 256 + 1280);
endfunction

// A collection takes consecutive windows of its channel at PERIOD_MIN
task automatic test_sched_consecutive_bursts();
  localparam int unsigned CLIENT = 2;
  localparam int unsigned CHANNEL = 7;
  localparam int unsigned WINDOWS = 6;
  // Poll interval and register reads between a report and its sight
  localparam longint unsigned POLL_SAMPLES = 256;
  int unsigned bursts;
  int unsigned guard;
  int unsigned expected_captures;
  int unsigned skips[NUM_CLIENTS];
  int unsigned offers;
  int job_index;
  int result_index;
  longint unsigned start;
  longint unsigned job_samples;
  longint unsigned limit;
  longint unsigned asked;
  longint unsigned offset;
  longint unsigned due;
  longint unsigned first_result;
  apb_data_t head;
  apb_data_t drops;
  apb_data_t status;
  acq_job_t job;

  check(probe_bound && track_probe_bound && sched_probe_bound,
        "the engine, tracking bank and scheduler probes are not all bound");
  bursts = COMBINE_EN ? MAX_BURSTS : 1;
  guard = int'(guard_rows(decim_t'(TEST_DECIM)));

  // The offer of window B is ignored while the first job is queued, and
  // window B + 1 starts the next collection. Window B + 2 is offered while
  // that snapshot is open and captured at its close when B is 4, and starts
  // a new collection when B is 1. So the captures are windows 0 to 3, 5 and
  // 6 with the combine, and 0, 2, 4 and 6 without it.
  expected_captures = COMBINE_EN ? 6 : 4;
  job_samples = engine_job_cycles() / CYCLES_PER_SAMPLE + TEST_DECIM + 32 * bursts + 32;
  note($sformatf("channel %0d of client %0d, %0d-burst jobs, period %0d samples", CHANNEL, CLIENT,
                 bursts, period));
  configure_ring(CLIENT, 8);
  start = u_source.accepted + START_LEAD;
  setup_channel(CHANNEL, CLIENT, start, cold_setup(bursts));
  start_stream();

  // Poll the results until the stream stops
  stream_polling(start + longint'(WINDOWS) * period - STOP_MARGIN, 4'(1 << CLIENT));
  first_result = 0;
  foreach (acq_seen[k]) begin
    if (first_result == 0 && acq_seen[k].client == CLIENT && acq_seen[k].channel == CHANNEL) begin
      first_result = acq_seen[k].sample;
    end
  end

  note("the first job completes within its windows and the job time");
  limit = start + longint'(bursts) * period + job_samples + POLL_SAMPLES;
  check(results_of(CLIENT, CHANNEL) != 0 && first_result <= limit, $sformatf(
        "first result of channel %0d at sample %0d, by %0d expected (%0d windows and %0d samples of job time)",
        CHANNEL, first_result, limit, bursts, job_samples));
  foreach (acq_seen[k]) begin
    check(acq_seen[k].client == CLIENT && acq_seen[k].channel == CHANNEL && !acq_seen[k].found &&
              !acq_seen[k].search, $sformatf(
          "result %0d: client %0d channel %0d found %0d search %0d", k, acq_seen[k].client,
          acq_seen[k].channel, acq_seen[k].found, acq_seen[k].search));
  end

  note("the first job's bursts are windows 0 to B - 1");
  job_index = -1;
  foreach (engine_jobs[k]) begin
    if (job_index < 0 && int'(engine_jobs[k].job.channel) == CHANNEL) job_index = k;
  end
  check(job_index >= 0, $sformatf("no engine job of channel %0d", CHANNEL));
  if (job_index >= 0) begin
    job = engine_jobs[job_index].job;
    check(int'(job.bursts) == bursts, $sformatf("job of %0d bursts, %0d expected", job.bursts,
                                                bursts));
    for (int k = 0; k < bursts; k++) begin
      asked = longint'(sample_time_t'(start + longint'(k) * period -
                                      longint'(TEST_OFFSETS / 2 + guard) * TEST_DECIM));
      offset = longint'(sample_time_t'(longint'(job.first_time[k]) - asked));
      note($sformatf("burst %0d: first sample %0d, snapshot of window %0d asked from %0d", k,
                     job.first_time[k], k, asked));
      check(offset < TEST_DECIM && longint'(job.grid_offset[k]) == offset, $sformatf(
            "burst %0d first sample %0d grid offset %0d, window %0d snapshot at %0d expected",
            k, job.first_time[k], job.grid_offset[k], k, asked));
    end

    // The report follows the engine result of an idle engine, with no verification
    result_index = -1;
    foreach (engine_results[k]) begin
      if (result_index < 0 && int'(engine_results[k].result.job.channel) == CHANNEL)
        result_index = k;
    end
    due = longint'(job.last_close) + job_samples;
    note($sformatf("last close %0d, report due by %0d, seen at %0d", job.last_close, due,
                   first_result));
    check(result_index >= 0 && first_result != 0 && first_result <= due + POLL_SAMPLES, $sformatf(
          "result of the first job seen at %0d, due by %0d after its last close %0d",
          first_result, due, job.last_close));
  end

  // Offers are counted by the acquiring windows' NCO updates
  note("no offer of the channel is skipped");
  offers = 0;
  foreach (nco_updates[k]) if (int'(nco_updates[k].update.slot) == CHANNEL) offers++;
  read_offer_skips(skips);
  note($sformatf("%0d offers, %0d captures, OFFER_SKIPS %0d %0d %0d %0d", offers,
                 snapshot_updates.size(), skips[0], skips[1], skips[2], skips[3]));
  for (int c = 0; c < NUM_CLIENTS; c++) begin
    check(skips[c] == 0, $sformatf("client %0d OFFER_SKIPS %0d, 0 expected", c, skips[c]));
  end
  check(snapshot_updates.size() == expected_captures, $sformatf(
        "%0d snapshot captures in %0d windows, %0d expected", snapshot_updates.size(), WINDOWS,
        expected_captures));

  note("one acquiring record per window");
  ring_counts(CLIENT, head, drops);
  check(head == WINDOWS && drops == 0, $sformatf("HEAD %0d DROP_COUNT %0d, %0d and 0 expected",
                                                 head, drops, WINDOWS));
  check_channel_records(CLIENT, CHANNEL, start, WINDOWS, 0);
  read_value(chan_addr(CLIENT, CHANNEL, CHAN_STATUS), status);
  check(status[1:0] == LOCK_ACQUIRING, $sformatf("channel %0d lock state %0d, acquiring expected",
                                                 CHANNEL, status[1:0]));
endtask

// Tests of the other included files
task automatic run_more_tests(input string name);
  case (name)
    "sched_cold_quota": test_sched_cold_quota();
    "sched_moved_job": test_sched_moved_job();
    "sched_capture_first": test_sched_capture_first();
    "sched_set_fences": test_sched_set_fences();
    "sched_consecutive_bursts": test_sched_consecutive_bursts();
    "regs_limits": test_regs_limits();
    "irq_timeout": test_irq_timeout();
    "irq_drop": test_irq_drop();
    "irq_bus_error": test_irq_bus_error();
    "irq_acq_result": test_irq_acq_result();
    "irq_lock_loss": test_irq_lock_loss();
    "irq_pps": test_irq_pps();
    "load": test_load();
    default: run_corner_tests(name);
  endcase
endtask
