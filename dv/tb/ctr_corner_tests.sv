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
  @(posedge clk_i);
  force `CTR_SAMPLE_COUNT_PATH = TIME_W'(time_preset);
`ifdef CTR_SAMPLE_INDEX_PATH
  // The index of the next sample into the channelizer moves with the count
  force `CTR_SAMPLE_INDEX_PATH = TIME_W'(time_preset);
`endif
  @(posedge clk_i);
  release `CTR_SAMPLE_COUNT_PATH;
`ifdef CTR_SAMPLE_INDEX_PATH
  release `CTR_SAMPLE_INDEX_PATH;
`endif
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

  // Bursts go to every other window, because the next offer comes while the
  // snapshot is still open. A collection that restarted at the wrap would
  // report after window 4 instead of window 2.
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

// Every window of 24 aligned acquiring channels of one client is offered together
task automatic test_offer_queue_overflow();
  localparam int unsigned CLIENT = 0;
  localparam int unsigned WINDOWS = 6;
  longint unsigned start;
  apb_data_t head;
  apb_data_t drops;
  apb_data_t in_use;
  int unsigned bursts;

  bursts = COMBINE_EN ? MAX_BURSTS : 1;
  note($sformatf(
       "%0d cold channels of client %0d with aligned windows, %0d bursts a job",
       NUM_CHANNELS,
       CLIENT,
       bursts
       ));
  configure_ring(CLIENT, 8);
  give_all_slots(CLIENT);
  for (int c = 0; c < NUM_CLIENTS; c++) begin
    if (c != CLIENT) u_apb.write(buf_quota_addr(c), 32'd0, PROT_PRIV);
  end
  u_apb.write(buf_quota_addr(CLIENT), 32'd64, PROT_PRIV);
  start = u_source.accepted + START_LEAD;
  for (int n = 0; n < NUM_CHANNELS; n++) setup_channel(n, CLIENT, start, cold_setup(bursts));
  start_stream();
  stream_polling(start + longint'(WINDOWS) * period - STOP_MARGIN, 4'(1 << CLIENT));
  read_value(buf_in_use_addr(CLIENT), in_use, PROT_PRIV);
  note($sformatf("%0d results, %0d buffers in use", acq_seen.size(), in_use));

  note("one acquiring record per window of every channel, in order");
  ring_counts(CLIENT, head, drops);
  check(head == NUM_CHANNELS * WINDOWS && drops == 0, $sformatf(
        "HEAD %0d DROP_COUNT %0d, %0d and 0 expected", head, drops, NUM_CHANNELS * WINDOWS));
  for (int n = 0; n < NUM_CHANNELS; n++) check_channel_records(CLIENT, n, start, WINDOWS, 0);
  foreach (acq_seen[k]) begin
    check(!acq_seen[k].found && !acq_seen[k].search, $sformatf(
          "result %0d: channel %0d found %0d search %0d",
          k,
          acq_seen[k].channel,
          acq_seen[k].found,
          acq_seen[k].search
          ));
  end

  // One-burst jobs free their slots every window, so no channel may be left out
  if (!COMBINE_EN) begin
    for (int n = 0; n < NUM_CHANNELS; n++) begin
      check(results_of(CLIENT, n) >= 1, $sformatf(
            "channel %0d completed no job in %0d windows", n, WINDOWS));
    end
  end
endtask

// Tests of this file
task automatic run_corner_tests(input string name);
  case (name)
    "sample_count_wrap": test_sample_count_wrap();
    "offer_queue_overflow": test_offer_queue_overflow();
    default: check(1'b0, $sformatf("unknown test %s", name));
  endcase
endtask
