// Scheduler unit tests

localparam logic [15:0] SET_CMD = 16'h100;
localparam logic [15:0] SET_RATE = 16'h104;
localparam logic [15:0] SET_RESULT = 16'h108;
localparam logic [15:0] SET_STATUS = 16'h110;
localparam logic [15:0] PEAK_POS = 16'h060;
localparam logic [15:0] BUF_QUOTA = 16'h050;
localparam logic [15:0] SLOT_QUOTA = 16'h060;
localparam logic [15:0] WEIGHT = 16'h040;
localparam logic [15:0] OFFER_SKIPS = 16'h028;
// At R = 100 the 23 guard rows clamp the window at both ends, and the snapshot of
// 365 samples needs a period above 36,500 input samples
localparam int EDGE_RATIOS[2] = '{64, 100};
localparam int EDGE_PERIODS[2] = '{PERIOD, 40_000};

function automatic set_status_t set_of(input int client, input int set);
  return set_status[{client_t'(client), set_id_t'(set)}];
endfunction

task automatic wait_until_held(input int client, input int set, input longint limit);
  longint deadline;
  deadline = cycle + limit;
  while (cycle < deadline && set_of(client, set).state != SET_HELD) @(posedge clk);
  check(set_of(client, set).state == SET_HELD, $sformatf(
        "set %0d of client %0d never held", set, client));
endtask

task automatic wait_job_state(input int channel, input job_state_e state, input longint limit);
  longint deadline;
  deadline = cycle + limit;
  while (cycle < deadline && u_dut.jobs[channel].state != state) @(posedge clk);
  check(u_dut.jobs[channel].state == state, $sformatf(
        "channel %0d never reached job state %s", channel, state.name()));
endtask

task automatic wait_buffers_free(input int client, input longint limit);
  longint deadline;
  deadline = cycle + limit;
  while (cycle < deadline && buf_in_use[client] != '0) @(posedge clk);
  check(buf_in_use[client] == '0, $sformatf(
        "client %0d still holds %0d buffers", client, buf_in_use[client]));
endtask

// Retain a set, search it with another channel's preamble, release it
task automatic test_retain();
  logic [31:0] value;
  int searches_before;
  longint mark;

  // Read every peak word before the first result
  $display("retain: peak registers after reset");
  for (int k = 0; k < 2 * MAX_PEAKS; k++) begin
    read(page(0) + PEAK_POS + 16'(4 * k), 1'b0, value);
    check(value == '0, $sformatf("peak word %0d reads 0x%08h after reset", k, value));
  end

  $display("retain: arm set 0 of client 0 on channel 0");
  write_ok(page(0) + SET_CMD, set_command(SET_OP_RETAIN, 0, 0), 1'b0);
  read(page(0) + SET_STATUS, 1'b0, value);
  check(value[1:0] == 2'(SET_ARMED) && value[6:2] == 5'd0, "armed set status");
  write_refused(page(0) + SET_CMD, set_command(SET_OP_RETAIN, 0, 0), 1'b0,
                "retain of an armed set");
  write_refused(page(0) + SET_CMD, set_command(SET_OP_RETAIN, 1, 0), 1'b0,
                "second set armed on one channel");

  start_channel(1, 0, BURSTS, in_future(OFFER_LEAD), 1'b0, 1, PERIOD, 1'b0);
  start_channel(0, 0, BURSTS, in_future(2 * OFFER_LEAD), 1'b0, 1);
  wait_until_held(0, 0, 64'd20_000_000);
  stop_channel(0, 0);
  wait_cycles(1_500_000);
  check(int'(buf_in_use[0]) == BURSTS, $sformatf(
        "held set keeps %0d buffers, %0d in use", BURSTS, buf_in_use[0]));
  read(page(0) + SET_STATUS, 1'b0, value);
  check(value[1:0] == 2'(SET_HELD) && value[10:8] == 3'(BURSTS) && value[24:16] == 9'(RATIO),
        $sformatf("held set status 0x%08h", value));

  $display("retain: search the set with channel 1's preamble");
  @(negedge clk);
  hold_jobs = 1'b1;
  write_ok(page(0) + SET_RATE, 32'd12345, 1'b0);
  mark = cycle;
  write_ok(page(0) + SET_CMD, set_command(SET_OP_SEARCH, 0, 1), 1'b0);
  write_refused(page(0) + SET_CMD, set_command(SET_OP_RELEASE, 0, 0), 1'b0,
                "release with a search pending");
  read(page(0) + SET_STATUS, 1'b0, value);
  check(value[15:12] == 4'd1, "one search counted");
  searches_before = reports_log.size();
  @(negedge clk);
  hold_jobs = 1'b0;
  wait_cycles(400_000);
  check(set_of(0, 0).searches == '0, "search finished");
  begin
    int found;
    found = 0;
    foreach (jobs_log[k]) begin
      if (jobs_log[k].at > mark && jobs_log[k].search) begin
        found++;
        check(
            jobs_log[k].channel == 5'd1 && jobs_log[k].preamble[31:0] == 32'h5A5A_0001 &&
                jobs_log[k].rate == 32'sd12345 && jobs_log[k].buffer0 == u_dut.set_buffers[0][0],
            "search job takes the search's channel, preamble, rate and the set's buffers");
      end
    end
    check(found == 1, $sformatf("%0d search jobs dispatched", found));
  end
  check(
      reports_log.size() == searches_before + 1 && reports_log[$].search &&
          reports_log[$].set == '0 && reports_log[$].channel == 5'd1,
      "search reported");
  read(page(0) + SET_RESULT, 1'b0, value);
  check(value[0] && value[5:4] == 2'd0, "SET_RESULT names the set");

  $display("retain: release the set");
  write_ok(page(0) + SET_CMD, set_command(SET_OP_RELEASE, 0, 0), 1'b0);
  wait_buffers_free(0, 1000);
  check(set_of(0, 0).state == SET_FREE, "released set is free");
  write_refused(page(0) + SET_CMD, set_command(SET_OP_RELEASE, 0, 0), 1'b0,
                "release of a free set");
  write_refused(page(0) + SET_CMD, set_command(SET_OP_SEARCH, 0, 1), 1'b0, "search of a free set");
endtask

// Refuse requests on another client's channels, sets and quotas
task automatic test_fences();
  logic [31:0] value;

  $display("fences: set commands");
  start_channel(2, 1, BURSTS, in_future(OFFER_LEAD), 1'b0, 1, PERIOD, 1'b0);
  start_channel(3, 2, BURSTS, in_future(OFFER_LEAD), 1'b0, 1, PERIOD, 1'b0);
  start_channel(4, 1, BURSTS, in_future(OFFER_LEAD), 1'b0, 1, PERIOD, 1'b0, 128);
  write_refused(page(0) + SET_CMD, set_command(SET_OP_RETAIN, 0, 2), 1'b0,
                "retain on another client's channel");
  write_refused(page(0) + SET_CMD, set_command(SET_OP_RETAIN, 0, 30), 1'b0, "retain on channel 30");
  write_refused(page(0) + SET_CMD, set_command(SET_OP_NONE, 0, 0), 1'b0, "empty set command");
  write_ok(page(1) + SET_CMD, set_command(SET_OP_RETAIN, 0, 2), 1'b0);
  write_refused(page(0) + SET_CMD, set_command(SET_OP_RELEASE, 0, 2), 1'b0,
                "release of another client's set through one's own page");
  read(page(0) + SET_STATUS, 1'b0, value);
  check(value[1:0] == 2'(SET_FREE), "client 0's set 0 untouched");
  read(page(1) + SET_STATUS, 1'b0, value);
  check(value[1:0] == 2'(SET_ARMED), "client 1's set 0 armed");
  write_refused(chan_base(0, 2) + 16'h00, 32'd1, 1'b0, "channel window of another client");

  $display("fences: searches of a held set");
  write_ok(chan_base(1, 2) + 16'h00, 32'd1, 1'b0);
  wait_until_held(1, 0, 64'd20_000_000);
  stop_channel(2, 1);
  write_refused(page(1) + SET_CMD, set_command(SET_OP_SEARCH, 0, 3), 1'b0,
                "search with another client's channel");
  write_refused(page(1) + SET_CMD, set_command(SET_OP_SEARCH, 0, 4), 1'b0,
                "search with another decimation ratio");
  write_refused(page(0) + SET_CMD, set_command(SET_OP_SEARCH, 0, 2), 1'b0,
                "search of a free set of one's own");
  write_ok(page(1) + SET_CMD, set_command(SET_OP_SEARCH, 0, 2), 1'b0);

  $display("fences: quotas");
  write_refused(BUF_QUOTA, 32'd12, 1'b0, "unprivileged quota write");
  write_refused(BUF_QUOTA, 32'd20, 1'b1, "buffer quotas summing past 64");
  if (COMBINE_EN) begin
    write_refused(BUF_QUOTA, 32'd2, 1'b1, "non-zero buffer quota below 4");
  end
  check(buf_in_use[1] != '0, "client 1 holds buffers");
  write_refused(BUF_QUOTA + 16'd4, 32'd0, 1'b1, "buffer quota below the buffers in use");
  write_refused(SLOT_QUOTA, 32'd3, 1'b1, "slot quotas summing past 8");
  write_refused(WEIGHT, 32'd9, 1'b1, "weight 9");
  write_refused(WEIGHT, 32'd0, 1'b1, "weight 0");
  read(BUF_QUOTA, 1'b1, value);
  check(value == 32'd16, "refused writes leave the buffer quota");
  read(SLOT_QUOTA, 1'b1, value);
  check(value == 32'd2, "refused writes leave the slot quota");
  write_ok(BUF_QUOTA, 32'd8, 1'b1);
  write_ok(BUF_QUOTA + 16'd8, 32'd24, 1'b1);
  write_ok(BUF_QUOTA, 32'd0, 1'b1);

  wait_cycles(400_000);
  write_ok(page(1) + SET_CMD, set_command(SET_OP_RELEASE, 0, 0), 1'b0);
  wait_buffers_free(1, 1000);
endtask

// Six channels of one client acquire cold with a quota of 16 buffers
task automatic test_cold_start();
  $display("cold_start: six channels of client 0 with 16 buffers and 2 slots");
  for (int c = 0; c < 6; c++) begin
    start_channel(c, 0, BURSTS, in_future(OFFER_LEAD + 2812 * c), 1'b0, 1);
  end
  wait_cycles(64'(24 * PERIOD * CYCLES_PER_SAMPLE));
  for (int c = 0; c < 6; c++) begin
    check(reports_for(0, c) >= 1, $sformatf("channel %0d completed %0d jobs", c, reports_for(0, c)
          ));
    $display("cold_start: channel %0d completed %0d jobs", c, reports_for(0, c));
  end
  check(stale_jobs == 0, "no stale job reached the engine");
  for (int c = 0; c < 6; c++) stop_channel(c, 0);
  wait_buffers_free(0, 64'(4 * PERIOD * CYCLES_PER_SAMPLE));
endtask

// A queued job of a channel that moves to another client is discarded
task automatic test_moved();
  generation_t old_generation;
  longint moved_at;

  $display("moved: queue a job of channel 5 for client 0");
  @(negedge clk);
  hold_jobs = 1'b1;
  start_channel(5, 0, BURSTS, in_future(OFFER_LEAD), 1'b0, 1);
  wait_job_state(5, JOB_QUEUED, 64'(8 * PERIOD * CYCLES_PER_SAMPLE));
  old_generation = chan_generation[5];
  check(int'(buf_in_use[0]) == BURSTS, "queued job holds its buffers");

  $display("moved: move channel 5 to client 1");
  stop_channel(5, 0);
  moved_at = cycle;
  write_ok(16'h200 + 16'd20, 32'd1, 1'b1);
  wait_buffers_free(0, 1000);
  start_channel(5, 1, BURSTS, in_future(OFFER_LEAD), 1'b0, 1);
  @(negedge clk);
  hold_jobs = 1'b0;
  wait_cycles(64'(8 * PERIOD * CYCLES_PER_SAMPLE));
  foreach (jobs_log[k]) begin
    if (jobs_log[k].at > moved_at && jobs_log[k].channel == 5'd5) begin
      check(jobs_log[k].client == 2'd1, "job of the moved channel charged to the new owner");
    end
  end
  check(reports_for(0, 5) == 0, "no report for the old owner");
  check(reports_for(1, 5) >= 1, "the new owner completes a job");
  check(stale_jobs == 0, "no stale job reached the engine");
  stop_channel(5, 1);
  wait_buffers_free(1, 64'(4 * PERIOD * CYCLES_PER_SAMPLE));
endtask

// A new configuration at each stage of a job discards the job
task automatic test_stages();
  job_state_e stages[4] = '{JOB_COLLECTING, JOB_QUEUED, JOB_RUNNING, JOB_VERIFYING};
  foreach (stages[k]) begin
    generation_t old_generation;
    longint changed_at;
    int handoffs_before;

    $display("stages: new configuration while %s", stages[k].name());
    @(negedge clk);
    verify_cn0 = 16'(HIGH_CN0);
    hold_jobs = stages[k] == JOB_QUEUED;
    hold_results = stages[k] == JOB_RUNNING;
    hold_verify = stages[k] == JOB_VERIFYING;
    handoffs_before = u_track.accepted_handoffs;
    start_channel(3, 0, BURSTS, in_future(OFFER_LEAD), 1'b0, 2);
    wait_job_state(3, stages[k], 64'(8 * PERIOD * CYCLES_PER_SAMPLE));
    if (stages[k] == JOB_VERIFYING) begin
      while (u_dut.u_verify.step_q != u_dut.u_verify.STEP_WAIT) @(posedge clk);
    end
    old_generation = chan_generation[3];
    write_ok(chan_base(0, 3) + 16'h20, 32'h0001_0000, 1'b0);
    while (chan_generation[3] == old_generation) @(posedge clk);
    changed_at = cycle;
    @(negedge clk);
    verify_cn0 = 16'(LOW_CN0);
    hold_jobs = 1'b0;
    hold_results = 1'b0;
    wait_cycles(10);
    @(negedge clk);
    hold_verify = 1'b0;
    wait_cycles(64'(2 * PERIOD * CYCLES_PER_SAMPLE));
    foreach (jobs_log[k2]) begin
      if (jobs_log[k2].at > changed_at && jobs_log[k2].channel == 5'd3) begin
        check(jobs_log[k2].generation != old_generation, "no job of the old generation runs");
      end
    end
    foreach (reports_log[k2]) begin
      if (reports_log[k2].generation == old_generation && reports_log[k2].channel == 5'd3) begin
        check(!reports_log[k2].found, "a job of the old generation finds nothing");
      end
    end
    check(u_track.accepted_handoffs == handoffs_before, "no hand-off of the old generation");
    check(stale_jobs == 0, "no stale job reached the engine");
    stop_channel(3, 0);
    wait_buffers_free(0, 64'(4 * PERIOD * CYCLES_PER_SAMPLE));
    wait_cycles(1000);
  end
endtask

// A new capture job overtakes its client's queued searches
task automatic test_overtake();
  longint released;
  int first;

  $display("overtake: retain a set and queue 8 searches");
  write_ok(page(0) + SET_CMD, set_command(SET_OP_RETAIN, 0, 0), 1'b0);
  start_channel(0, 0, BURSTS, in_future(OFFER_LEAD), 1'b0, 1);
  wait_until_held(0, 0, 64'd20_000_000);
  stop_channel(0, 0);
  wait_cycles(1_500_000);
  @(negedge clk);
  hold_jobs = 1'b1;
  for (int k = 0; k < SEARCH_DEPTH; k++) begin
    write_ok(page(0) + SET_RATE, 32'(100 * k), 1'b0);
    write_ok(page(0) + SET_CMD, set_command(SET_OP_SEARCH, 0, 0), 1'b0);
  end
  write_refused(page(0) + SET_CMD, set_command(SET_OP_SEARCH, 0, 0), 1'b0, "ninth queued search");

  $display("overtake: queue a capture job of channel 1");
  start_channel(1, 0, BURSTS, in_future(OFFER_LEAD), 1'b0, 1);
  wait_job_state(1, JOB_QUEUED, 64'(8 * PERIOD * CYCLES_PER_SAMPLE));
  released = cycle;
  @(negedge clk);
  hold_jobs = 1'b0;
  stop_channel(1, 0);
  wait_cycles(64'(SEARCH_DEPTH + 2) * 40_000);
  first = -1;
  foreach (jobs_log[k]) begin
    if (jobs_log[k].at > released && first < 0) first = k;
  end
  check(first >= 0 && !jobs_log[first].search && jobs_log[first].channel == 5'd1,
        "the capture job runs before the searches");
  check(set_of(0, 0).searches == '0, "all searches ran");
  write_ok(page(0) + SET_CMD, set_command(SET_OP_RELEASE, 0, 0), 1'b0);
  wait_buffers_free(0, 64'(4 * PERIOD * CYCLES_PER_SAMPLE));
endtask

// Channels searching for absent satellites share the client's slots
task automatic test_slots();
  int counts[3];
  $display("slots: three channels of client 0 on two slots, windows 0.1 ms apart");
  @(negedge clk);
  peak_count = 0;
  for (int c = 0; c < 3; c++) begin
    start_channel(c, 0, BURSTS, in_future(OFFER_LEAD + 2812 * c), 1'b0, 1);
  end
  wait_cycles(64'(24 * PERIOD * CYCLES_PER_SAMPLE));
  for (int c = 0; c < 3; c++) begin
    counts[c] = reports_for(0, c);
    $display("slots: channel %0d completed %0d jobs", c, counts[c]);
    check(counts[c] >= 2, $sformatf("channel %0d completed only %0d jobs", c, counts[c]));
  end
  for (int c = 0; c < 3; c++) stop_channel(c, 0);
  wait_buffers_free(0, 64'(4 * PERIOD * CYCLES_PER_SAMPLE));
endtask

// An uncontended acquisition hands off at its due time
task automatic test_handoff();
  int accepted;
  longint deadline;
  $display("handoff: channel 3 of client 1 acquires alone with peaks that verify");
  @(negedge clk);
  peak_count = 4;
  verify_cn0 = 16'(HIGH_CN0);
  accepted   = u_track.accepted_handoffs;
  start_channel(3, 1, BURSTS, in_future(OFFER_LEAD), 1'b0, 2);
  deadline = cycle + longint'((BURSTS + 4) * PERIOD * CYCLES_PER_SAMPLE);
  while (u_track.accepted_handoffs == accepted && cycle < deadline) @(posedge clk);
  $display("handoff: %0d accepted, %0d stamped with the due time, %0d with the present time",
           u_track.accepted_handoffs - accepted, handoffs_at_due, handoffs_late);
  check(u_track.accepted_handoffs == accepted + 1, "the tracking bank accepted one hand-off");
  check(handoffs_at_due == 1 && handoffs_late == 0,
        "the uncontended hand-off carries its due time");
  stop_channel(3, 1);
  wait_buffers_free(1, 64'(4 * PERIOD * CYCLES_PER_SAMPLE));
endtask

// Peaks on the edge rows are verified with their neighbours and hand off
task automatic test_edge_rows();
  int accepted;
  int verified;
  longint window;
  longint deadline;
  foreach (EDGE_RATIOS[r]) begin
    $display("edge_rows: peaks on rows 63, 0, 62 and 1 at R = %0d, none verifies",
             EDGE_RATIOS[r]);
    @(negedge clk);
    peak_rows = {6'd40, 6'd58, 6'd5, 6'd32, 6'd1, 6'd62, 6'd0, 6'd63};
    peak_count = 4;
    verify_cn0 = 16'(LOW_CN0);
    verified = verify_jobs;
    window = longint'(EDGE_PERIODS[r]) * CYCLES_PER_SAMPLE;
    start_channel(7, 2, BURSTS, in_future(OFFER_LEAD), 1'b0, 4, EDGE_PERIODS[r], 1'b1,
                  EDGE_RATIOS[r]);
    deadline = cycle + (2 * BURSTS + 4) * window;
    while (reports_for(2, 7) < 2 * r + 1 && cycle < deadline) @(posedge clk);
    check(reports_for(2, 7) == 2 * r + 1, "the job of the edge rows was reported");
    check(verify_jobs - verified == 4, $sformatf(
          "%0d verification jobs for four peaks", verify_jobs - verified));

    $display("edge_rows: the row 63 peak verifies and hands off at R = %0d", EDGE_RATIOS[r]);
    @(negedge clk);
    verify_cn0 = 16'(HIGH_CN0);
    accepted = u_track.accepted_handoffs;
    deadline = cycle + (BURSTS + 4) * window;
    while (u_track.accepted_handoffs == accepted && cycle < deadline) @(posedge clk);
    check(u_track.accepted_handoffs == accepted + 1, "the tracking bank accepted the hand-off");
    deadline = cycle + 4 * window;
    while (reports_for(2, 7) < 2 * r + 2 && cycle < deadline) @(posedge clk);
    stop_channel(7, 2);
    wait_buffers_free(2, 4 * window);
  end
  $display("edge_rows: %0d verification windows checked, %0d wrong", verify_jobs, window_errors);
  check(verify_jobs == 10, "every verification window was checked");
endtask

// Every channel of one client offers aligned windows behind a burst of stale
// offers, so the offer queue overflows, and each channel must still start a
// collection within the wait bound while each skip is counted
task automatic test_offer_skips();
  localparam int CLIENT = 0;
  localparam int STALE_CLIENT = 3;
  localparam int STALE_OFFERS = 64;
  localparam int SETTLE_CYCLES = 2_000;
  localparam int AHEAD = NUM_CHANNELS - 1;
  localparam int BOUND = AHEAD + 1 + (AHEAD / NUM_ACQ_SLOTS + 1) * (BURSTS + 1);
  longint first;
  longint deadline;
  logic [31:0] value;
  int started;
  int expected;
  int skips[NUM_CLIENTS];

  $display("offer_skips: %0d channels of client %0d with aligned windows, all slots, 64 buffers",
           NUM_CHANNELS, CLIENT);
  for (int c = 0; c < NUM_CLIENTS; c++) begin
    if (c != CLIENT) begin
      write_ok(SLOT_QUOTA + 16'(4 * c), 32'd0, 1'b1);
      write_ok(BUF_QUOTA + 16'(4 * c), 32'd0, 1'b1);
    end
  end
  write_ok(SLOT_QUOTA + 16'(4 * CLIENT), 32'(NUM_ACQ_SLOTS), 1'b1);
  write_ok(BUF_QUOTA + 16'(4 * CLIENT), 32'd64, 1'b1);
  @(negedge clk);
  peak_count = 2;
  verify_cn0 = 16'(LOW_CN0);
  first = in_future(4 * OFFER_LEAD);
  for (int n = 0; n < NUM_CHANNELS; n++) start_channel(n, CLIENT, BURSTS, first, 1'b0, 1);

  // Queue stale offers just ahead of the first aligned offers
  while (longint'(now) < first - longint'(OFFER_LEAD) - 1) @(posedge clk);
  @(negedge clk);
  $display("offer_skips: %0d stale offers of client %0d ahead of the first window",
           STALE_OFFERS, STALE_CLIENT);
  for (int k = 0; k < STALE_OFFERS; k++) begin
    acq_window_t stale;
    stale = '0;
    stale.window.channel = channel_t'(NUM_CHANNELS - 1);
    stale.window.client = client_t'(STALE_CLIENT);
    stale.window.generation = chan_generation[NUM_CHANNELS-1] - 1'b1;
    stale.window.start = sample_time_t'(first);
    stale.window.cfg = chan_cfg[NUM_CHANNELS-1].corr;
    u_track.offers.push_back(stale);
  end

  // Wait until every channel has captured, or the bound has passed for all
  deadline = cycle + longint'(BOUND + 2) * PERIOD * CYCLES_PER_SAMPLE;
  started = 0;
  while (started < NUM_CHANNELS && cycle < deadline) begin
    wait_cycles(PERIOD * CYCLES_PER_SAMPLE / 4);
    started = 0;
    foreach (first_capture[n]) if (first_capture[n] >= 0) started++;
  end
  $display("offer_skips: queue overflowed in %0d cycles", overflow_cycles);
  check(overflow_cycles > 0, "the offer queue never overflowed");
  for (int n = 0; n < NUM_CHANNELS; n++) begin
    $display("offer_skips: channel %0d first offer %0d, first capture at offer %0d", n,
             first_offer[n], first_capture[n]);
    check(first_capture[n] >= 0 && first_capture[n] - first_offer[n] <= BOUND, $sformatf(
          "channel %0d captured at offer %0d, bound %0d windows", n, first_capture[n], BOUND));
  end

  // Read the counts once the last offers are decided, between two windows
  while (longint'(now) % PERIOD != (first - longint'(OFFER_LEAD)) % PERIOD) @(posedge clk);
  wait_cycles(SETTLE_CYCLES);
  for (int c = 0; c < NUM_CLIENTS; c++) begin
    read(page(c) + OFFER_SKIPS, 1'b0, value);
    skips[c] = int'(value[15:0]);
    check(value[31:16] == '0, "OFFER_SKIPS upper half reads 0");
  end
  for (int c = 0; c < NUM_CLIENTS; c++) begin
    expected = offers_current[c] - offers_ignored[c] - captures_sent[c];
    $display("offer_skips: client %0d offers %0d, stale %0d, ignored %0d, captures %0d", c,
             offers_current[c], offers_stale[c], offers_ignored[c], captures_sent[c]);
    $display("offer_skips: client %0d OFFER_SKIPS %0d, expected %0d give or take %0d", c, skips[c],
             expected, offers_unsure[c]);
    if (c == STALE_CLIENT) begin
      check(skips[c] >= 1 && skips[c] <= offers_stale[c], $sformatf(
            "client %0d counted %0d skips of %0d stale offers", c, skips[c], offers_stale[c]));
    end else begin
      check(skips[c] >= expected - offers_unsure[c] && skips[c] <= expected + offers_unsure[c],
            $sformatf("client %0d counted %0d skips, %0d to %0d expected", c, skips[c],
                      expected - offers_unsure[c], expected + offers_unsure[c]));
    end
  end
endtask

// All clients saturate the engine through retained sets while every
// channel's window reaches the correlator
task automatic test_saturation(input int weights[NUM_CLIENTS], input int windows,
                               input longint window_cycles, input real tolerance,
                               input bit share_check);
  longint busy[NUM_CLIENTS];
  longint total;
  int weight_sum;
  real worst_error;

  weight_sum = 0;
  foreach (weights[c]) begin
    write_ok(WEIGHT + 16'(4 * c), 32'(weights[c]), 1'b1);
    weight_sum += weights[c];
  end
  @(negedge clk);
  peak_count = 4;
  verify_cn0 = 16'(LOW_CN0);
  $display("saturation: weights %0d:%0d:%0d:%0d, %0d windows of %0d cycles", weights[0],
           weights[1], weights[2], weights[3], windows, window_cycles);
  begin
    longint first;
    first = in_future(4 * OFFER_LEAD);
    for (int n = 0; n < NUM_CHANNELS; n++) begin
      start_channel(n, n / 6, BURSTS, first, n % 6 != 0, 4);
    end
  end
  for (int c = 0; c < NUM_CLIENTS; c++) begin
    write_ok(page(c) + SET_CMD, set_command(SET_OP_RETAIN, 0, 6 * c), 1'b0);
  end
  for (int c = 0; c < NUM_CLIENTS; c++) wait_until_held(c, 0, 64'd40_000_000);

  // Keep every client's search queue topped up
  fork
    forever begin
      for (int c = 0; c < NUM_CLIENTS; c++) begin
        if (set_of(c, 0).searches < 6) begin
          write_ok(page(c) + SET_RATE, 32'($urandom_range(0, 20000)), 1'b0);
          write_ok(page(c) + SET_CMD, set_command(SET_OP_SEARCH, 0, 6 * c), 1'b0);
        end
      end
      wait_cycles(500);
    end
  join_none
  wait_cycles(400_000);

  worst_error = 0.0;
  for (int w = 0; w < windows; w++) begin
    longint idle[NUM_CLIENTS];
    foreach (busy[c]) begin
      busy[c] = 0;
      idle[c] = 0;
    end
    @(negedge clk);
    u_track.worst_finish = 0;
    for (longint k = 0; k < window_cycles; k++) begin
      @(posedge clk);
      if (engine_busy) busy[engine_client]++;
      for (int c = 0; c < NUM_CLIENTS; c++) begin
        if (!u_dut.u_dispatch.backlogged[c]) idle[c]++;
      end
    end
    total = 0;
    foreach (busy[c]) total += busy[c];
    $display("saturation: window %0d engine busy %0d of %0d cycles (%.2f%%)", w, total,
             window_cycles, 100.0 * real'(total) / real'(window_cycles));
    foreach (idle[c]) begin
      check(idle[c] == 0, $sformatf(
            "window %0d client %0d had no queued job for %0d cycles", w, c, idle[c]));
    end
    for (int c = 0; c < NUM_CLIENTS; c++) begin
      real share;
      real target;
      real error;
      share  = real'(busy[c]) / real'(total);
      target = real'(weights[c]) / real'(weight_sum);
      error  = (share - target) / target;
      if (error < 0.0) error = -error;
      if (error > worst_error) worst_error = error;
      $display("saturation: window %0d client %0d cycles %0d share %.4f target %.4f error %.2f%%",
               w, c, busy[c], share, target, 100.0 * error);
      if (share_check) begin
        check(error <= tolerance, $sformatf(
              "window %0d client %0d share %.4f target %.4f", w, c, share, target));
      end
    end
    $display("saturation: window %0d worst tracking finish %0d cycles after close, budget %0d", w,
             u_track.worst_finish, TRACKING_BUDGET);
    check(u_track.worst_finish <= longint'(EPOCH_CYCLES), $sformatf(
          "tracking window finished %0d cycles after close, past its update epoch",
          u_track.worst_finish
          ));
    check(u_track.worst_finish <= longint'(TRACKING_BUDGET), $sformatf(
          "tracking window finished %0d cycles after close", u_track.worst_finish));
    check(u_dut.u_reserve.longest_q <= 16'(TRACKING_BUDGET), "tracking wait bound");
  end
  disable fork;
  $display("saturation: worst share error %.2f%% over %0d windows, %0d verification jobs",
           100.0 * worst_error, windows, verify_jobs);
endtask

// Check that the first collection of a channel took consecutive windows
task automatic check_consecutive(input int channel, input string name);
  open_entry_t taken[$];
  foreach (opens_log[k]) if (opens_log[k].channel == channel_t'(channel)) taken.push_back(opens_log[k]);
  check(taken.size() >= BURSTS, $sformatf(
        "%s: channel %0d opened %0d snapshots, %0d expected", name, channel, taken.size(), BURSTS));
  for (int k = 0; k < BURSTS && k < taken.size(); k++) begin
    $display("%s: channel %0d burst %0d from window %0d at %0d", name, channel, taken[k].burst,
             taken[k].seq, taken[k].start);
    check(int'(taken[k].burst) == k && taken[k].seq == taken[0].seq + seq_t'(k), $sformatf(
          "%s: channel %0d snapshot %0d is burst %0d of window %0d, burst %0d of window %0d expected",
          name, channel, k, taken[k].burst, taken[k].seq, k, taken[0].seq + seq_t'(k)));
  end
endtask

function automatic acq_window_t next_offer(input int channel);
  acq_window_t offer;
  offer = '0;
  offer.window.slot = slot_t'(channel);
  offer.window.channel = channel_t'(channel);
  offer.window.client = chan_owner[channel];
  offer.window.generation = u_track.generation[channel];
  offer.window.seq = seq_t'(u_track.seq[channel]);
  offer.window.kind = WIN_EMPTY;
  offer.window.buffer = buffer_t'(channel);
  offer.window.start = sample_time_t'(u_track.start[channel]);
  offer.window.length = window_len_t'(chan_cfg[channel].corr.offsets + 255);
  offer.window.cfg = chan_cfg[channel].corr;
  offer.centre_freq = chan_cfg[channel].centre_freq;
  offer.centre_rate = chan_cfg[channel].centre_rate;
  return offer;
endfunction

// Offer each window as the one before it closes, as the tracking bank does, so
// that the next offer meets the open snapshot of the window before
task automatic test_consecutive();
  localparam int CHANNELS = 2;
  logic [31:0] value;

  $display("consecutive: %0d channels, %0d bursts, offers as each window closes", CHANNELS,
           BURSTS);
  @(negedge clk);
  offer_lead = PERIOD;
  for (int c = 0; c < CHANNELS; c++) begin
    start_channel(c, 0, BURSTS, in_future(OFFER_LEAD + 2812 * c), 1'b0, 1);
  end
  for (int c = 0; c < CHANNELS; c++) begin
    longint deadline;
    deadline = cycle + longint'(BURSTS + 4) * PERIOD * CYCLES_PER_SAMPLE;
    while (cycle < deadline && reports_for(0, c) == 0) @(posedge clk);
    check_consecutive(c, "consecutive");
  end
  $display("consecutive: %0d offers held, %0d released", holds, held_releases);
  check(holds >= CHANNELS * BURSTS, $sformatf("%0d offers held, at least %0d expected", holds,
                                              CHANNELS * BURSTS));
  read(page(0) + OFFER_SKIPS, 1'b0, value);
  check(value == '0, $sformatf("OFFER_SKIPS reads %0d", value));
  for (int c = 0; c < CHANNELS; c++) stop_channel(c, 0);
  wait_buffers_free(0, 64'(4 * PERIOD * CYCLES_PER_SAMPLE));
  check(held_releases == holds, "every held offer was decided");
endtask

// A period of 0.75 s, where a collection that took every other window restarted
// for ever. The sample time jumps over the idle part of each period.
task automatic test_long_period();
  localparam int LONG_PERIOD = 21_093_750;
  logic [31:0] value;
  longint deadline;

  $display("long_period: one channel, %0d bursts, period %0d samples", BURSTS, LONG_PERIOD);
  @(negedge clk);
  offer_lead = LONG_PERIOD;
  start_channel(0, 0, BURSTS, in_future(2000), 1'b0, 1, LONG_PERIOD);
  for (int k = 0; k < BURSTS; k++) begin
    open_entry_t opened;
    deadline = cycle + 2_000_000;
    while (cycle < deadline && opens_log.size() <= k) @(posedge clk);
    if (opens_log.size() <= k) begin
      check(1'b0, $sformatf("long_period: no snapshot of burst %0d", k));
      break;
    end
    opened = opens_log[k];
    $display("long_period: burst %0d opened at %0d for window %0d, sample time jumps to %0d",
             opened.burst, opened.at, opened.seq, longint'(opened.start) - 16);
    jump_to(longint'(opened.start) - 16);
  end
  deadline = cycle + 4_000_000;
  while (cycle < deadline && reports_for(0, 0) == 0) @(posedge clk);
  check(reports_for(0, 0) == 1, "the collection finished and was reported");
  check_consecutive(0, "long_period");
  read(page(0) + OFFER_SKIPS, 1'b0, value);
  check(value == '0, $sformatf("OFFER_SKIPS reads %0d", value));
  stop_channel(0, 0);
  wait_buffers_free(0, 64'd1_000_000);
endtask

// An offer and a snapshot close in one cycle, a full queue meeting a generation
// change, and a waiting channel that waits again after a generation change
task automatic test_queue_corners();
  logic [31:0] value;
  logic [31:0] skips_before;
  int slot;
  int opens_before;
  int holds_before;
  longint deadline;
  acq_window_t offer;

  $display("queue_corners: an offer of channel 0 in the cycle of its snapshot close");
  start_channel(0, 0, BURSTS, in_future(OFFER_LEAD), 1'b0, 1);
  deadline = cycle + 64'(2 * PERIOD * CYCLES_PER_SAMPLE);
  while (cycle < deadline && opens_log.size() == 0) @(posedge clk);
  slot = -1;
  for (int s = 0; s < NUM_ACQ_SLOTS; s++) if (u_track.armed[s]) slot = s;
  check(slot >= 0, "channel 0 has an armed snapshot");
  if (slot >= 0) begin
    // The model closes the snapshot at the first edge that reads close_at, one
    // edge after the sample time reaches it
    read(page(0) + OFFER_SKIPS, 1'b0, skips_before);
    while (longint'(now) != u_track.close_at[slot] || cycle % CYCLES_PER_SAMPLE != 0) begin
      @(negedge clk);
    end
    offer = next_offer(0);
    u_track.offered[0] = 1'b1;
    u_track.offers.push_back(offer);
    opens_before = opens_log.size();
    holds_before = holds;
    @(negedge clk);
    check(acq_window_valid && snap_close_valid && acq_window.window.channel == 5'd0, $sformatf(
          "offer and snapshot close arrive in one cycle (offer %0d, close %0d, sample %0d, close at %0d)",
          acq_window_valid, snap_close_valid, now, u_track.close_at[slot]));
    wait_cycles(200);
    check(holds == holds_before, "the offer was not held");
    if (BURSTS > 1) begin
      check(opens_log.size() == opens_before + 1 && opens_log[$].burst == 2'd1 &&
                opens_log[$].seq == offer.window.seq,
            "the offer captured burst 1 after the close");
    end else begin
      check(opens_log.size() == opens_before, "the offer was ignored behind the queued job");
    end
    read(page(0) + OFFER_SKIPS, 1'b0, value);
    check(value == skips_before, "the offer was not skipped");
  end
  stop_channel(0, 0);
  wait_buffers_free(0, 64'(4 * PERIOD * CYCLES_PER_SAMPLE));

  $display("queue_corners: a full queue meets a generation change of channel 5");
  start_channel(5, 1, BURSTS, in_future(20 * PERIOD), 1'b0, 1);
  start_channel(6, 1, BURSTS, in_future(20 * PERIOD), 1'b0, 1);
  wait_cycles(100);
  read(page(1) + OFFER_SKIPS, 1'b0, skips_before);
  @(negedge clk);
  for (int k = 0; k < 60; k++) begin
    acq_window_t stale;
    stale = '0;
    stale.window.channel = channel_t'(NUM_CHANNELS - 1);
    stale.window.client = client_t'(3);
    stale.window.generation = chan_generation[NUM_CHANNELS-1] - 1'b1;
    stale.window.cfg = chan_cfg[0].corr;
    u_track.offers.push_back(stale);
    if (k == 8) u_track.offers.push_back(next_offer(6));
  end
  u_track.offers.push_back(next_offer(5));
  deadline = cycle + 200;
  begin
    bit seen6;
    bit seen5;
    seen6 = 1'b0;
    seen5 = 1'b0;
    while (cycle < deadline && !seen5) begin
      @(negedge clk);
      if (acq_window_valid && acq_window.window.channel == 5'd6 && !seen6) begin
        seen6 = 1'b1;
        check(!u_dut.u_capture.overflow, "channel 6's offer entered the queue");
        u_track.generation[6]++;
      end
      if (acq_window_valid && acq_window.window.channel == 5'd5) begin
        seen5 = 1'b1;
        check(u_dut.u_capture.overflow, "channel 5's offer met a full queue");
        u_track.generation[5]++;
      end
    end
    check(seen5 && seen6, "both offers reached the scheduler");
  end
  wait_cycles(300);
  check(!u_dut.u_capture.wait_q[5] && !u_dut.u_capture.waiting[5],
        "channel 5 does not wait after its generation changed");
  check(!u_dut.u_capture.wait_q[6] && u_dut.jobs[6].state == JOB_IDLE,
        "channel 6's queued offer of an old generation was ignored");
  read(page(1) + OFFER_SKIPS, 1'b0, value);
  check(value == skips_before + 1, $sformatf(
        "client 1 counted %0d skips, the overflowed offer only expected", value - skips_before));
  stop_channel(5, 1);
  stop_channel(6, 1);

  $display("queue_corners: channel 9 waits again behind channel 10 after a generation change");
  write_ok(SLOT_QUOTA + 16'(4 * 2), 32'd1, 1'b1);
  for (int c = 8; c <= 10; c++) begin
    start_channel(c, 2, BURSTS, in_future(2 * OFFER_LEAD + 2812 * (c - 8)), 1'b0, 1);
  end
  deadline = cycle + 64'(3 * PERIOD * CYCLES_PER_SAMPLE);
  while (cycle < deadline && !(u_dut.u_capture.waiting[9] && u_dut.u_capture.waiting[10])) begin
    @(posedge clk);
  end
  check(u_dut.u_capture.waiting[9] && u_dut.u_capture.waiting[10], "channels 9 and 10 wait");
  check(u_dut.jobs[8].state == JOB_COLLECTING, "channel 8 collects");
  @(negedge clk);
  u_track.generation[9]++;
  wait_cycles(4);
  check(!u_dut.u_capture.wait_q[9], "channel 9's wait ended with its generation");
  opens_before = opens_log.size();
  deadline = cycle + 64'((BURSTS + 3) * PERIOD * CYCLES_PER_SAMPLE);
  while (cycle < deadline && !(u_dut.u_capture.waiting[9])) @(posedge clk);
  check(u_dut.u_capture.waiting[9] && u_dut.u_capture.older_q[10][9],
        "channel 9 waits again, behind channel 10");
  begin
    int next_channel;
    next_channel = -1;
    while (cycle < deadline && next_channel < 0) begin
      @(posedge clk);
      for (int k = opens_before; k < opens_log.size(); k++) begin
        if (opens_log[k].burst == 2'd0 && opens_log[k].channel != 5'd8 && next_channel < 0) begin
          next_channel = int'(opens_log[k].channel);
        end
      end
    end
    check(next_channel == 10, $sformatf("channel %0d collected next, channel 10 expected",
                                        next_channel));
  end
  for (int c = 8; c <= 10; c++) stop_channel(c, 2);
  wait_buffers_free(2, 64'(4 * PERIOD * CYCLES_PER_SAMPLE));
endtask

// Change a channel's generation sixteen times, so that it reads as before
task automatic wrap_generation(input int channel, input int client);
  generation_t start_generation;
  generation_t previous;
  start_generation = chan_generation[channel];
  for (int k = 0; k < 8; k++) begin
    previous = chan_generation[channel];
    write_ok(chan_base(client, channel) + 16'h00, 32'(0), 1'b0);
    while (chan_busy[channel] || chan_generation[channel] == previous) @(posedge clk);
    previous = chan_generation[channel];
    write_ok(chan_base(client, channel) + 16'h00, 32'(1), 1'b0);
    while (chan_generation[channel] == previous) @(posedge clk);
    wait_cycles(200);
  end
  check(chan_generation[channel] == start_generation, $sformatf(
        "channel %0d generation %0d after sixteen changes, started at %0d",
        channel, chan_generation[channel], start_generation));
endtask

// Find the first report of a channel after a cycle
function automatic int report_after(input int channel, input longint after);
  foreach (reports_log[k]) begin
    if (reports_log[k].channel == channel_t'(channel) && reports_log[k].at > after) return k;
  end
  return -1;
endfunction

// Work of a channel whose generation wrapped around is discarded
task automatic test_wrap();
  longint marked;
  longint released;
  int verified_before;
  int handoffs_before;
  int found;

  $display("wrap: queue jobs of channels 4 and 5, channel 5 behind channel 4");
  @(negedge clk);
  verify_cn0 = 16'(HIGH_CN0);
  hold_jobs = 1'b1;
  hold_results = 1'b1;
  start_channel(4, 0, BURSTS, in_future(OFFER_LEAD), 1'b0, 2);
  wait_job_state(4, JOB_QUEUED, 64'(8 * PERIOD * CYCLES_PER_SAMPLE));
  start_channel(5, 0, BURSTS, in_future(OFFER_LEAD), 1'b0, 2);
  wait_job_state(5, JOB_QUEUED, 64'(8 * PERIOD * CYCLES_PER_SAMPLE));
  check(u_dut.u_dispatch.capture_head[0] == 5'd4, "channel 4 heads the queue of client 0");

  $display("wrap: wrap the generation of channel 5 while it waits behind channel 4");
  marked = cycle;
  wrap_generation(5, 0);
  @(negedge clk);
  hold_jobs = 1'b0;
  wait_job_state(4, JOB_RUNNING, 10_000);

  $display("wrap: wrap the generation of channel 4 while its job runs");
  wrap_generation(4, 0);
  verified_before = verify_jobs;
  handoffs_before = u_track.accepted_handoffs;
  released = cycle;
  @(negedge clk);
  hold_results = 1'b0;
  wait_cycles(150_000);
  foreach (jobs_log[k]) begin
    if (jobs_log[k].at > marked && jobs_log[k].channel == 5'd5) begin
      check(1'b0, $sformatf("job of channel 5 reached the engine at cycle %0d after its wrap",
                            jobs_log[k].at));
    end
  end
  check(report_after(5, marked) < 0, "no report of the discarded job of channel 5");
  found = report_after(4, released);
  check(found >= 0 && !reports_log[found].found, "running job of channel 4 reported not found");
  check(verify_jobs == verified_before, $sformatf(
        "%0d verifications after the wrap", verify_jobs - verified_before));
  check(u_track.accepted_handoffs == handoffs_before, "no hand-off after the wrap");
  stop_channel(4, 0);
  stop_channel(5, 0);
  wait_buffers_free(0, 64'(4 * PERIOD * CYCLES_PER_SAMPLE));

  $display("wrap: hold the verification of channel 6 with the result of channel 7 queued");
  @(negedge clk);
  hold_jobs = 1'b1;
  hold_verify = 1'b1;
  start_channel(6, 0, BURSTS, in_future(OFFER_LEAD), 1'b0, 2);
  wait_job_state(6, JOB_QUEUED, 64'(8 * PERIOD * CYCLES_PER_SAMPLE));
  start_channel(7, 0, BURSTS, in_future(OFFER_LEAD), 1'b0, 2);
  wait_job_state(7, JOB_QUEUED, 64'(8 * PERIOD * CYCLES_PER_SAMPLE));
  @(negedge clk);
  hold_jobs = 1'b0;
  wait_job_state(6, JOB_VERIFYING, 200_000);
  marked = cycle + 200_000;
  while (cycle < marked && u_dut.u_verify.queue_count != 2) @(posedge clk);
  check(u_dut.u_verify.queue_count == 2, "result of channel 7 waits in the verification queue");

  $display("wrap: wrap the generation of channel 7 while its result is queued");
  wrap_generation(7, 0);
  handoffs_before = u_track.accepted_handoffs;
  released = cycle;
  @(negedge clk);
  hold_verify = 1'b0;
  wait_cycles(50_000);
  found = report_after(6, released);
  check(found >= 0 && reports_log[found].found, "current job of channel 6 hands off");
  found = report_after(7, released);
  check(found >= 0 && !reports_log[found].found, "queued result of channel 7 reported not found");
  check(u_track.accepted_handoffs == handoffs_before + 1, $sformatf(
        "%0d hand-offs after the wrap, expected 1", u_track.accepted_handoffs - handoffs_before));
  @(negedge clk);
  verify_cn0 = 16'(LOW_CN0);
  stop_channel(6, 0);
  stop_channel(7, 0);
  wait_buffers_free(0, 64'(4 * PERIOD * CYCLES_PER_SAMPLE));
endtask

task automatic run_test(input string name);
  int weights[NUM_CLIENTS];
  int windows;
  longint window_cycles;
  string weight_text;
  if (!$value$plusargs("WINDOWS=%d", windows)) windows = 2;
  if (!$value$plusargs("WINDOW_CYCLES=%d", window_cycles)) window_cycles = WINDOW_CYCLES;
  weights = '{1, 2, 3, 4};
  if ($value$plusargs("WEIGHTS=%s", weight_text)) begin
    void'($sscanf(weight_text, "%d:%d:%d:%d", weights[0], weights[1], weights[2], weights[3]));
  end
  // A 10 ms window holds about 12 jobs of the lightest client at 1:2:3:4, and the
  // scheduler's lag of about 1.2 jobs is 10% of that, so the short run allows 15%.
  case (name)
    "retain": test_retain();
    "fences": test_fences();
    "cold_start": test_cold_start();
    "moved": test_moved();
    "stages": test_stages();
    "overtake": test_overtake();
    "slots": test_slots();
    "handoff": test_handoff();
    "edge_rows": test_edge_rows();
    "offer_skips": test_offer_skips();
    "consecutive": test_consecutive();
    "long_period": test_long_period();
    "queue_corners": test_queue_corners();
    "wrap": test_wrap();
    "reserve": test_saturation(weights, 1, 64'd4_500_000, 0.15, 1'b1);
    "fairness": test_saturation(weights, windows, window_cycles, 0.05, 1'b1);
    default: begin
      failures++;
      $error("unknown test %s", name);
    end
  endcase
endtask
