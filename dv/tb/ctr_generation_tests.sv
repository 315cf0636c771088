// Generation wrap tests, included in ctr_tb

// Channel of the case generation_control, and the channels queued ahead of it
localparam int unsigned WRAP_CLIENT = 1;
localparam int unsigned WRAP_CHANNEL = 9;
localparam int unsigned WRAP_AHEAD_COUNT = 4;
localparam int unsigned WRAP_AHEAD[WRAP_AHEAD_COUNT] = '{5, 6, 7, 8};

// Eight restarts change the 4-bit generation sixteen times
localparam int unsigned WRAP_RESTARTS = 8;
localparam int unsigned WRAP_SETTLE_CYCLES = 200;
localparam int unsigned WRAP_POLL_CYCLES = 16;
localparam longint unsigned WRAP_WAIT_LIMIT = 20_000;

// The case's script sets up and enables its channel before this sample
localparam longint unsigned WRAP_SETUP_END = 64;

// A snapshot close reaches the scheduler within 4,672 cycles of its close_time
localparam longint unsigned WRAP_CLOSE_SAMPLES = 300;
localparam longint unsigned WRAP_STOP_MARGIN = 1024;

// Shortest verification job on the correlator (64 offsets)
localparam longint unsigned VERIFY_JOB_CYCLES_MIN = 1419;

bit case_stream_stop = 1'b0;
bit case_stream_running = 1'b0;

// Play a case's samples in the background, with its script lines before setup_end
task automatic case_stream(input string dir, input longint unsigned setup_end);
  script_line_t script[$];
  script_line_t entry;
  string line;
  int file;
  int pps_cycle;
  bit ended;
  int unsigned drain;
  int unsigned next;

  u_source.load({dir, "/samples.hex"});
  file = $fopen({dir, "/script.txt"}, "r");
  if (file == 0) begin
    check(1'b0, $sformatf("case stream: cannot open %s/script.txt", dir));
    return;
  end
  while ($fgets(
      line, file
  ) > 0) begin
    if ($sscanf(line, "%d %s", entry.index, entry.command) != 2) continue;
    entry.line = line;
    if (entry.index < setup_end) script.push_back(entry);
  end
  $fclose(file);
  if (u_source.samples.size() == 0 || script.size() == 0) begin
    check(1'b0, $sformatf("case stream: %0d samples and %0d setup lines in %s",
                          u_source.samples.size(), script.size(), dir));
    return;
  end
  note($sformatf("case stream: %0d samples, %0d setup lines from %s", u_source.samples.size(),
                 script.size(), dir));

  case_stream_running = 1'b1;
  next = 0;
  ended = 1'b0;
  for (int unsigned i = 0; i < u_source.samples.size() && !case_stream_stop; i++) begin
    pps_cycle = -1;
    while (next < script.size() && script[next].index == longint'(i)) begin
      run_command(script[next], pps_cycle, ended, drain);
      next++;
    end
    u_source.send(u_source.samples[i], pps_cycle);
  end
  case_stream_running = 1'b0;
endtask

// Stop the case stream at its next sample
task automatic stop_case_stream();
  case_stream_stop = 1'b1;
  while (case_stream_running) @(posedge clk_i);
  case_stream_stop = 1'b0;
endtask

// Stream the case to a sample, polling one client's results, then drain
task automatic case_stream_to(input longint unsigned target, input int unsigned client);
  longint unsigned next_note;
  next_note = u_source.accepted + 8192;
  while (u_source.accepted < target && case_stream_running) begin
    poll_acq(client);
    repeat (ACQ_POLL_CYCLES) @(posedge clk_i);
    if (u_source.accepted >= next_note) begin
      note($sformatf("sample %0d, client %0d records %0d", u_source.accepted, client,
                     u_scoreboard.okay_count[client]));
      next_note += 8192;
    end
  end
  check(u_source.accepted >= target, $sformatf(
        "case stream ended at sample %0d, before sample %0d", u_source.accepted, target));
  stop_case_stream();
  note("stream stopped, draining");
  repeat (DRAIN_CYCLES) @(posedge clk_i);
  poll_acq(client);
endtask

// Start the case stream and let its script enable the channel
task automatic wrap_begin(output bit ready);
  string dir;
  ready = 1'b0;
  check(probe_bound && track_probe_bound,
        "the engine and tracking bank probes are not both bound, so jobs cannot be seen");
  if (!$value$plusargs("STREAM=%s", dir)) begin
    check(1'b0, "no case stream given (+STREAM=DIR)");
    return;
  end
  fork
    case_stream(dir, WRAP_SETUP_END);
  join_none
  @(posedge clk_i);
  if (!case_stream_running) return;
  while (u_source.accepted < WRAP_SETUP_END && case_stream_running) @(posedge clk_i);
  ready = case_stream_running;
endtask

// Read a channel's settings back from its registers
task automatic read_wrap_setting(input int unsigned channel, output longint unsigned start,
                                 output int unsigned decim, output int unsigned offsets,
                                 output int unsigned chan_period);
  apb_data_t low;
  apb_data_t high;
  apb_data_t format;
  apb_data_t value;
  read_value(chan_addr(WRAP_CLIENT, channel, CHAN_START_LO), low);
  read_value(chan_addr(WRAP_CLIENT, channel, CHAN_START_HI), high);
  read_value(chan_addr(WRAP_CLIENT, channel, CHAN_FORMAT), format);
  read_value(chan_addr(WRAP_CLIENT, channel, CHAN_PERIOD), value);
  start = {16'h0, high[15:0], low};
  decim = int'(format[16:8]);
  offsets = int'(format[30:24]);
  chan_period = int'(value);
endtask

// Find the first engine job and result of a channel
function automatic int engine_job_of(input int unsigned channel);
  foreach (engine_jobs[k]) if (int'(engine_jobs[k].job.channel) == channel) return k;
  return -1;
endfunction

function automatic int engine_result_of(input int unsigned channel);
  foreach (engine_results[k]) begin
    if (int'(engine_results[k].result.job.channel) == channel) return k;
  end
  return -1;
endfunction

// Count a channel's records of aborted windows
function automatic int unsigned aborted_records(input int unsigned client,
                                                input int unsigned channel);
  record_t record;
  int unsigned count;
  count = 0;
  for (int k = 0; k < u_scoreboard.records[client].size(); k++) begin
    record = unpack_record(u_scoreboard.records[client][k]);
    if (int'(record.channel) == channel && record.miss_reason == MISS_ABORTED) count++;
  end
  return count;
endfunction

// Disable and enable a channel, then read its generation
task automatic restart_channel(input int unsigned client, input int unsigned channel,
                               input int unsigned generation);
  apb_data_t status;
  longint unsigned waited;
  int unsigned aborted;

  aborted = aborted_records(client, channel);
  u_apb.write(chan_addr(client, channel, CHAN_CTRL), 32'h0);

  // Wait for the record of the aborted window, on the bus as well, so the
  // scoreboard restarts the sequence after it
  waited = 0;
  do begin
    repeat (WRAP_POLL_CYCLES) @(posedge clk_i);
    waited += WRAP_POLL_CYCLES;
    read_value(chan_addr(client, channel, CHAN_STATUS), status);
  end while (status[CHAN_BUSY] && waited < WRAP_WAIT_LIMIT);
  check(!status[CHAN_BUSY], $sformatf("channel %0d busy %0d cycles after CTRL = 0", channel,
                                      waited));
  while (aborted_records(client, channel) == aborted && waited < WRAP_WAIT_LIMIT) begin
    @(posedge clk_i);
    waited++;
  end
  check(aborted_records(client, channel) == aborted + 1, $sformatf(
        "channel %0d: no aborted record %0d cycles after CTRL = 0", channel, waited));

  u_apb.write(chan_addr(client, channel, CHAN_CTRL), 32'h1);
  repeat (WRAP_SETTLE_CYCLES) @(posedge clk_i);
  read_value(chan_addr(client, channel, CHAN_STATUS), status);
  check(status[CHAN_BUSY] && int'(status[7:4]) == generation, $sformatf(
        "channel %0d STATUS %h after the restart, busy and generation %0d expected", channel,
        status, generation));
endtask

// Restart a channel eight times, sixteen generation changes
task automatic wrap_generation(input int unsigned client, input int unsigned channel,
                               input int unsigned generation);
  longint unsigned first;
  first = cycle;
  note($sformatf("restart channel %0d %0d times from generation %0d", channel, WRAP_RESTARTS,
                 generation));
  for (int round = 1; round <= WRAP_RESTARTS; round++) begin
    restart_channel(client, channel, (generation + 2 * round) % 16);
    poll_acq(client);
  end
  note($sformatf("%0d restarts took %0d cycles", WRAP_RESTARTS, cycle - first));
endtask

// Check that every record of a restarted channel is acquiring, up to window 2 of the last start
task automatic check_wrap_records(input int unsigned client, input int unsigned channel,
                                  input int unsigned starts);
  record_t record;
  int unsigned runs;
  int unsigned last_seq;
  runs = 0;
  last_seq = 0;
  for (int k = 0; k < u_scoreboard.records[client].size(); k++) begin
    record = unpack_record(u_scoreboard.records[client][k]);
    if (int'(record.channel) != channel) continue;
    if (record.seq == 0) runs++;
    check(record.lock_state == LOCK_ACQUIRING && !record.flags[FLAG_HANDOFF], $sformatf(
          "channel %0d start %0d seq %0d: lock state %0d flags %h, acquiring expected", channel,
          runs, record.seq, record.lock_state, record.flags));
    last_seq = int'(record.seq);
  end
  note($sformatf("channel %0d: %0d starts in the records, the last up to seq %0d", channel, runs,
                 last_seq));
  check(runs == starts, $sformatf("channel %0d records show %0d starts, %0d expected", channel,
                                  runs, starts));
  check(last_seq >= 2, $sformatf("channel %0d: the last start ends at seq %0d, before window 2",
                                 channel, last_seq));
endtask

// Copy the case's channel to another channel, rows earlier and without verification
task automatic copy_wrap_channel(input int unsigned channel, input longint unsigned start,
                                 input int unsigned decim, input int unsigned rows_early);
  apb_data_t value;
  longint unsigned early_start;
  early_start = start - longint'(rows_early * decim);
  u_apb.write(owner_addr(channel), WRAP_CLIENT, PROT_PRIV);
  for (int offset = int'(CHAN_PREAMBLE_LO); offset <= int'(CHAN_GAIN_RATE); offset += 4) begin
    read_value(chan_addr(WRAP_CLIENT, WRAP_CHANNEL, apb_addr_t'(offset)), value);
    case (apb_addr_t'(offset))
      CHAN_START_LO: value = early_start[31:0];
      CHAN_START_HI: value = apb_data_t'(early_start[47:32]);
      CHAN_ACQ: value[18:16] = 3'd0;
      default: ;
    endcase
    u_apb.write(chan_addr(WRAP_CLIENT, channel, apb_addr_t'(offset)), value);
  end
  u_apb.write(chan_addr(WRAP_CLIENT, channel, CHAN_CTRL), 32'h1);
endtask

// A running job survives no wrap of its channel's generation
task automatic test_generation_running();
  bit ready;
  longint unsigned start;
  int unsigned decim;
  int unsigned offsets;
  int unsigned chan_period;
  int unsigned generation;
  int unsigned skips[NUM_CLIENTS];
  int job_index;
  int result_index;
  longint unsigned result_cycle;
  longint unsigned waited;
  longint unsigned target;
  apb_data_t status;
  apb_data_t acq_status;
  apb_data_t head;
  apb_data_t drops;

  wrap_begin(ready);
  if (!ready) return;
  read_wrap_setting(WRAP_CHANNEL, start, decim, offsets, chan_period);
  read_value(chan_addr(WRAP_CLIENT, WRAP_CHANNEL, CHAN_STATUS), status);
  generation = int'(status[7:4]);
  note($sformatf("channel %0d started cold, START %0d, R %0d, %0d offsets, generation %0d",
                 WRAP_CHANNEL, start, decim, offsets, generation));
  check(status[CHAN_BUSY] && status[1:0] == LOCK_ACQUIRING, $sformatf(
        "channel %0d STATUS %h after the start", WRAP_CHANNEL, status));

  note("wait for the job of window 0 to reach the engine");
  job_index = -1;
  while (job_index < 0 && u_source.accepted < start + chan_period && case_stream_running) begin
    @(posedge clk_i);
    job_index = engine_job_of(WRAP_CHANNEL);
  end
  check(job_index >= 0, $sformatf("no engine job of channel %0d by sample %0d", WRAP_CHANNEL,
                                  u_source.accepted));
  if (job_index < 0) begin
    stop_case_stream();
    return;
  end
  check(int'(engine_jobs[job_index].job.generation) == generation, $sformatf(
        "engine job of generation %0d, %0d expected", engine_jobs[job_index].job.generation,
        generation));
  note($sformatf("job in the engine at sample %0d", engine_jobs[job_index].sample));

  wrap_generation(WRAP_CLIENT, WRAP_CHANNEL, generation);
  check(engine_result_of(WRAP_CHANNEL) < 0,
        "the job's result came before the last restart, so the job did not run through them");
  read_value(chan_addr(WRAP_CLIENT, WRAP_CHANNEL, CHAN_STATUS), status);
  check(int'(status[7:4]) == generation, $sformatf(
        "generation %0d after sixteen changes, %0d expected", status[7:4], generation));

  note("the result is reported not found and without verification");
  waited = 0;
  result_index = engine_result_of(WRAP_CHANNEL);
  while (result_index < 0 && waited < 4 * job_cycles()) begin
    @(posedge clk_i);
    waited++;
    result_index = engine_result_of(WRAP_CHANNEL);
  end
  check(result_index >= 0, "the engine returned no result for the job");
  result_cycle = cycle;
  do begin
    repeat (4) @(posedge clk_i);
    read_value(client_addr(WRAP_CLIENT, ACQ_STATUS), acq_status);
  end while (!acq_status[0] && cycle - result_cycle < WRAP_WAIT_LIMIT);
  note($sformatf("ACQ_STATUS %h read %0d cycles after the engine result", acq_status,
                 cycle - result_cycle));
  check(acq_status[0] && cycle - result_cycle < VERIFY_JOB_CYCLES_MIN, $sformatf(
        "report %0d cycles after the engine result, a verification takes at least %0d",
        cycle - result_cycle, VERIFY_JOB_CYCLES_MIN));
  check(!acq_status[1] && int'(acq_status[6:2]) == WRAP_CHANNEL &&
            int'(acq_status[11:8]) == generation && acq_status[31:16] == 0, $sformatf(
        "ACQ_STATUS %h, not found for channel %0d generation %0d with C/N0 0 expected",
        acq_status, WRAP_CHANNEL, generation));
  if (result_index >= 0) begin
    check(acq_status[15:12] == engine_results[result_index].result.count &&
              acq_status[15:12] != 0, $sformatf(
          "ACQ_STATUS peak count %0d, the engine found %0d", acq_status[15:12],
          engine_results[result_index].result.count));
  end
  u_apb.read_expect(client_addr(WRAP_CLIENT, ACQ_HANDOFF_SEQ), 32'h0);
  u_apb.read_expect(buf_in_use_addr(WRAP_CLIENT), 32'h0, '1, PROT_PRIV);

  note("run to the record of window 2 of the last start");
  target = start + 2 * longint'(chan_period) + longint'((offsets + 272) * decim) +
      WRAP_STOP_MARGIN;
  case_stream_to(target, WRAP_CLIENT);
  check(handoffs_taken.size() == 0, $sformatf("%0d hand-offs reached the tracking bank",
                                              handoffs_taken.size()));
  read_value(chan_addr(WRAP_CLIENT, WRAP_CHANNEL, CHAN_STATUS), status);
  check(status[1:0] == LOCK_ACQUIRING && int'(status[7:4]) == generation, $sformatf(
        "channel %0d STATUS %h at the end, acquiring with generation %0d expected", WRAP_CHANNEL,
        status, generation));
  check_wrap_records(WRAP_CLIENT, WRAP_CHANNEL, WRAP_RESTARTS + 1);
  read_offer_skips(skips);
  check(skips[WRAP_CLIENT] == 0, $sformatf("OFFER_SKIPS %0d, the restarted offers are ignored",
                                           skips[WRAP_CLIENT]));
  check(results_of(WRAP_CLIENT, -1) == 0, $sformatf("%0d further results reported",
                                                  results_of(WRAP_CLIENT, -1)));
  ring_counts(WRAP_CLIENT, head, drops);
  check(drops == 0, $sformatf("DROP_COUNT %0d", drops));
endtask

// A job queued behind another survives no wrap of its channel's generation
task automatic test_generation_queued();
  bit ready;
  longint unsigned start;
  longint unsigned queued;
  longint unsigned limit;
  longint unsigned target;
  int unsigned decim;
  int unsigned offsets;
  int unsigned chan_period;
  int unsigned generation;
  int unsigned skips[NUM_CLIENTS];
  apb_data_t status;
  apb_data_t in_use;
  apb_data_t head;
  apb_data_t drops;
  int unsigned last_ahead;

  wrap_begin(ready);
  if (!ready) return;
  last_ahead = WRAP_AHEAD[WRAP_AHEAD_COUNT-1];
  read_wrap_setting(WRAP_CHANNEL, start, decim, offsets, chan_period);
  read_value(chan_addr(WRAP_CLIENT, WRAP_CHANNEL, CHAN_STATUS), status);
  generation = int'(status[7:4]);
  give_all_slots(WRAP_CLIENT);

  // Queue four jobs ahead of the channel's, 4 to 1 rows earlier. The engine loads
  // the next job while it runs one, so the channel's job stays behind the head
  // of the queue until the second job ends.
  note($sformatf("channels %0d to %0d start cold %0d to 1 rows before channel %0d", WRAP_AHEAD[0],
                 last_ahead, WRAP_AHEAD_COUNT, WRAP_CHANNEL));
  for (int k = 0; k < WRAP_AHEAD_COUNT; k++) begin
    copy_wrap_channel(WRAP_AHEAD[k], start, decim, WRAP_AHEAD_COUNT - k);
  end

  // A snapshot closes at most (336 + G) R samples after its window's start
  queued = start + longint'((336 + guard_rows(decim_t'(decim))) * decim) + WRAP_CLOSE_SAMPLES;
  note($sformatf("wait to sample %0d, by which every job has joined the queue", queued));
  while (u_source.accepted < queued && case_stream_running) @(posedge clk_i);
  read_value(buf_in_use_addr(WRAP_CLIENT), in_use, PROT_PRIV);
  check(in_use == WRAP_AHEAD_COUNT + 1, $sformatf("BUF_IN_USE %0d with %0d one-burst jobs", in_use,
                                                  WRAP_AHEAD_COUNT + 1));
  check(engine_job_of(WRAP_AHEAD[0]) >= 0 && engine_job_of(last_ahead) < 0 &&
            engine_job_of(WRAP_CHANNEL) < 0, $sformatf(
        "the engine has not taken channel %0d's job first, or has taken channel %0d's", WRAP_AHEAD[0],
        last_ahead));

  wrap_generation(WRAP_CLIENT, WRAP_CHANNEL, generation);
  check(engine_job_of(last_ahead) < 0 && engine_job_of(WRAP_CHANNEL) < 0, $sformatf(
        "channel %0d's job left the queue before the last restart, so %0d's was not behind it",
        last_ahead, WRAP_CHANNEL));
  read_value(chan_addr(WRAP_CLIENT, WRAP_CHANNEL, CHAN_STATUS), status);
  check(int'(status[7:4]) == generation, $sformatf(
        "generation %0d after sixteen changes, %0d expected", status[7:4], generation));

  note($sformatf("the job is discarded once channel %0d's job has gone", last_ahead));
  limit = start + longint'(chan_period);
  while (results_of(WRAP_CLIENT, last_ahead) == 0 && u_source.accepted < limit &&
         case_stream_running) begin
    poll_acq(WRAP_CLIENT);
    repeat (ACQ_POLL_CYCLES / 8) @(posedge clk_i);
  end
  check(results_of(WRAP_CLIENT, last_ahead) != 0, $sformatf(
        "no result of channel %0d by sample %0d", last_ahead, u_source.accepted));
  read_value(buf_in_use_addr(WRAP_CLIENT), in_use, PROT_PRIV);
  check(in_use == 0, $sformatf("BUF_IN_USE %0d after the last job ahead reported", in_use));

  note("run to the record of window 2 of the last start");
  target = start + 2 * longint'(chan_period) + longint'((offsets + 272) * decim) +
      WRAP_STOP_MARGIN;
  case_stream_to(target, WRAP_CLIENT);
  foreach (engine_jobs[k]) begin
    note($sformatf("engine job %0d: channel %0d generation %0d at sample %0d", k,
                   engine_jobs[k].job.channel, engine_jobs[k].job.generation,
                   engine_jobs[k].sample));
  end
  check(engine_job_of(WRAP_CHANNEL) < 0, $sformatf(
        "the engine took a job of channel %0d at sample %0d", WRAP_CHANNEL,
        engine_job_of(WRAP_CHANNEL) >= 0 ? engine_jobs[engine_job_of(WRAP_CHANNEL)].sample : 0));
  check(results_of(WRAP_CLIENT, WRAP_CHANNEL) == 0, $sformatf(
        "%0d results of channel %0d reported", results_of(WRAP_CLIENT, WRAP_CHANNEL),
        WRAP_CHANNEL));
  for (int k = 0; k < WRAP_AHEAD_COUNT; k++) begin
    check(results_of(WRAP_CLIENT, WRAP_AHEAD[k]) == 1, $sformatf(
          "%0d results of channel %0d, one expected", results_of(WRAP_CLIENT, WRAP_AHEAD[k]),
          WRAP_AHEAD[k]));
  end
  foreach (acq_seen[k]) begin
    check(!acq_seen[k].found, $sformatf("channel %0d found", acq_seen[k].channel));
  end
  check(handoffs_taken.size() == 0, $sformatf("%0d hand-offs reached the tracking bank",
                                              handoffs_taken.size()));
  read_value(chan_addr(WRAP_CLIENT, WRAP_CHANNEL, CHAN_STATUS), status);
  check(status[1:0] == LOCK_ACQUIRING && int'(status[7:4]) == generation, $sformatf(
        "channel %0d STATUS %h at the end, acquiring with generation %0d expected", WRAP_CHANNEL,
        status, generation));
  check_wrap_records(WRAP_CLIENT, WRAP_CHANNEL, WRAP_RESTARTS + 1);
  read_offer_skips(skips);
  check(skips[WRAP_CLIENT] == 0, $sformatf("OFFER_SKIPS %0d, the restarted offers are ignored",
                                           skips[WRAP_CLIENT]));
  ring_counts(WRAP_CLIENT, head, drops);
  check(drops == 0, $sformatf("DROP_COUNT %0d", drops));
endtask
