// Dispatch discard testbench

`timescale 1ns / 1ps

module ctr_sched_dispatch_tb;
  import ctr_pkg::*;
  import ctr_sched_pkg::*;

  localparam int unsigned FIRST_ADDR_W = $clog2(NUM_STORES * MAX_BURSTS);
  localparam int unsigned TIMEOUT_CYCLES = 2000;

  // Channels of the sequence
  localparam channel_t BUSY_CHANNEL = 5'd0;
  localparam channel_t SEARCH_CHANNEL = 5'd1;
  localparam channel_t CAPTURE_CHANNEL = 5'd2;
  localparam client_t BUSY_CLIENT = 2'd0;
  localparam client_t LATE_CLIENT = 2'd1;

  logic clk = 1'b0;
  logic rst_n;
  always #1 clk = !clk;

  chan_cfg_t [NUM_CHANNELS-1:0] chan_cfg;
  client_t [NUM_CHANNELS-1:0] chan_owner;
  generation_t [NUM_CHANNELS-1:0] chan_generation;
  logic [NUM_CLIENTS-1:0][3:0] client_weight;
  chan_job_t [NUM_CHANNELS-1:0] jobs;
  store_t [NUM_CHANNELS-1:0] chan_store;
  store_t [NUM_SETS-1:0] set_store;
  set_status_t [NUM_SETS-1:0] set_status;
  buffer_t [NUM_SETS-1:0][MAX_BURSTS-1:0] set_buffers;
  logic queue_push;
  channel_t queue_channel;
  client_t queue_client;
  logic [NUM_CLIENTS-1:0] search_push;
  search_t search;
  logic first_read;
  logic [FIRST_ADDR_W-1:0] first_addr;
  logic last_read;
  store_t last_addr;
  logic job_valid;
  logic job_ready;
  acq_job_t job;
  flight_t flight;
  deficit_t [NUM_CLIENTS-1:0] deficit;
  logic set_valid;
  channel_t set_channel;
  job_state_e set_state;
  logic search_done;
  set_index_t search_done_set;
  logic free_valid;
  free_request_t free_request;

  ctr_sched_dispatch u_dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .chan_cfg_i       (chan_cfg),
      .chan_owner_i     (chan_owner),
      .chan_generation_i(chan_generation),
      .client_weight_i  (client_weight),
      .jobs_i           (jobs),
      .chan_store_i     (chan_store),
      .set_store_i      (set_store),
      .set_status_i     (set_status),
      .set_buffers_i    (set_buffers),
      .queue_push_i     (queue_push),
      .queue_channel_i  (queue_channel),
      .queue_client_i   (queue_client),
      .search_push_i    (search_push),
      .search_i         (search),
      .first_read_o     (first_read),
      .first_addr_o     (first_addr),
      .first_data_i     ('0),
      .last_read_o      (last_read),
      .last_addr_o      (last_addr),
      .last_grant_i     (1'b1),
      .last_data_i      ('0),
      .job_valid_o      (job_valid),
      .job_ready_i      (job_ready),
      .job_o            (job),
      .flight_o         (flight),
      .charge_valid_i   (1'b0),
      .charge_client_i  ('0),
      .charge_i         ('0),
      .deficit_o        (deficit),
      .set_valid_o      (set_valid),
      .set_channel_o    (set_channel),
      .set_state_o      (set_state),
      .search_done_o    (search_done),
      .search_done_set_o(search_done_set),
      .free_valid_o     (free_valid),
      .free_o           (free_request),
      .free_grant_i     (1'b1)
  );

  // Bookkeeping
  int failures;
  int checks;
  longint cycle;

  always @(posedge clk) cycle <= cycle + 1;

  task automatic check(input bit condition, input string what);
    checks++;
    if (!condition) begin
      failures++;
      $error("discard_push: %s", what);
    end
  endtask

  // Log hand-overs and dropped searches in cycle order
  typedef struct {
    longint   at;
    channel_t channel;
    client_t  client;
    deficit_t deficit;
  } handed_t;

  handed_t handed_log[$];
  longint search_done_at;
  int searches_dropped;

  always @(posedge clk) begin
    if (rst_n && job_valid && job_ready) begin
      handed_log.push_back('{cycle, job.channel, job.client, deficit[job.client]});
      $display("discard_push: cycle %0d, channel %0d of client %0d handed over, deficit %0d",
               cycle, job.channel, job.client, deficit[job.client]);
    end
    if (rst_n && search_done) begin
      searches_dropped++;
      $display("discard_push: cycle %0d, search of set %0d dropped", cycle, search_done_set);
      if (search_done_at < 0) search_done_at = cycle;
    end
  end

  // Queue a capture job for one cycle
  task automatic push_capture(input channel_t channel, input client_t client);
    queue_push = 1'b1;
    queue_channel = channel;
    queue_client = client;
    @(negedge clk);
    queue_push = 1'b0;
  endtask

  // Queue a search of set 0 of client 1 for one cycle, with its channel's generation
  task automatic push_search(input channel_t channel);
    search_push[LATE_CLIENT] = 1'b1;
    search.set = set_id_t'(0);
    search.channel = channel;
    search.generation = chan_generation[channel];
    @(negedge clk);
    search_push = '0;
  endtask

  initial begin
    longint deadline;

    // Hold every table still apart from the search channel's generation
    chan_cfg = '0;
    chan_owner = '0;
    chan_generation = '0;
    jobs = '0;
    for (int c = 0; c < NUM_CHANNELS; c++) chan_generation[c] = generation_t'(1);
    chan_owner[SEARCH_CHANNEL]  = LATE_CLIENT;
    chan_owner[CAPTURE_CHANNEL] = LATE_CLIENT;
    for (int c = 0; c < 3; c++) begin
      jobs[c].state = JOB_QUEUED;
      jobs[c].generation = generation_t'(1);
      jobs[c].client = chan_owner[c];
      jobs[c].bursts = 3'd1;
    end
    client_weight = '{default: 4'd1};
    chan_store = '0;
    set_store = '0;
    set_status = '0;
    set_status[{LATE_CLIENT, set_id_t'(0)}].state = SET_HELD;
    set_status[{LATE_CLIENT, set_id_t'(0)}].channel = SEARCH_CHANNEL;
    set_status[{LATE_CLIENT, set_id_t'(0)}].bursts = 3'd1;
    set_buffers = '0;
    queue_push = 1'b0;
    queue_channel = '0;
    queue_client = '0;
    search_push = '0;
    search = '0;
    job_ready = 1'b0;
    failures = 0;
    checks = 0;
    cycle = 0;
    search_done_at = -1;
    searches_dropped = 0;

    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    repeat (3) @(negedge clk);

    // Keep dispatch busy offering a job of client 0. A job starts only while the
    // engine is ready, so ready is dropped once the job is being built.
    $display("discard_push: dispatch holds channel %0d of client %0d at the engine", BUSY_CHANNEL,
             BUSY_CLIENT);
    job_ready = 1'b1;
    push_capture(BUSY_CHANNEL, BUSY_CLIENT);
    deadline = cycle + TIMEOUT_CYCLES;
    while (cycle < deadline && !first_read) @(negedge clk);
    job_ready = 1'b0;
    while (cycle < deadline && !job_valid) @(negedge clk);
    check(job_valid && job.channel == BUSY_CHANNEL, "client 0's job is offered");

    // Queue a search of client 1 and move its channel on
    $display(
        "discard_push: queue a search of client %0d on channel %0d, then change its generation",
        LATE_CLIENT, SEARCH_CHANNEL);
    search_push[LATE_CLIENT] = 1'b1;
    search.set = set_id_t'(0);
    search.channel = SEARCH_CHANNEL;
    search.generation = generation_t'(1);
    @(negedge clk);
    search_push = '0;
    repeat (2) @(negedge clk);
    chan_generation[SEARCH_CHANNEL] = generation_t'(2);
    repeat (4) @(negedge clk);
    check(job_valid && u_dut.stale[LATE_CLIENT], "the search head is stale while dispatch is busy");

    // Hand over and queue client 1's capture job in the same cycle
    $display("discard_push: cycle %0d, hand over and queue channel %0d of client %0d together",
             cycle, CAPTURE_CHANNEL, LATE_CLIENT);
    job_ready = 1'b1;
    push_capture(CAPTURE_CHANNEL, LATE_CLIENT);

    deadline = cycle + TIMEOUT_CYCLES;
    while (cycle < deadline && handed_log.size() < 2) @(negedge clk);
    repeat (4) @(negedge clk);

    // Expect the stale search dropped first and the capture job served with credit
    check(handed_log.size() == 2, $sformatf("%0d jobs handed over, 2 expected", handed_log.size()));
    check(search_done_at >= 0, "the stale search was dropped");
    if (handed_log.size() == 2) begin
      check(handed_log[1].channel == CAPTURE_CHANNEL && handed_log[1].client == LATE_CLIENT,
            "the second job is client 1's capture job");
      check(search_done_at >= 0 && search_done_at < handed_log[1].at,
            "the stale search is dropped before the capture job runs");
      check(handed_log[1].deficit > 0, $sformatf(
            "client 1 had credit when its job was handed over (deficit %0d)", handed_log[1].deficit
            ));
    end
    check(u_dut.search_valid == '0 && u_dut.capture_valid == '0, "both queues are empty");

    // Queue a search behind another while the engine is busy, and change the
    // channel of the second one sixteen times, so that its generation reads as before
    $display("discard_push: queue searches on channels %0d and %0d while the engine is busy",
             CAPTURE_CHANNEL, SEARCH_CHANNEL);
    job_ready = 1'b0;
    handed_log.delete();
    searches_dropped = 0;
    push_search(CAPTURE_CHANNEL);
    push_search(SEARCH_CHANNEL);
    repeat (4) @(negedge clk);
    check(u_dut.search_count[LATE_CLIENT] == 2, "both searches wait in the queue");
    $display("discard_push: wrap the generation of channel %0d behind the queue head",
             SEARCH_CHANNEL);
    for (int k = 0; k < 16; k++) begin
      chan_generation[SEARCH_CHANNEL] = chan_generation[SEARCH_CHANNEL] + 1'b1;
      repeat (3) @(negedge clk);
    end
    check(u_dut.search_count[LATE_CLIENT] == 2, "the search behind the head is still queued");
    job_ready = 1'b1;
    deadline = cycle + TIMEOUT_CYCLES;
    while (cycle < deadline && (u_dut.search_valid != '0 || u_dut.step_q != 0)) @(negedge clk);
    repeat (4) @(negedge clk);
    check(handed_log.size() == 1 && handed_log[0].channel == CAPTURE_CHANNEL, $sformatf(
          "%0d searches handed over, only the one on channel %0d expected", handed_log.size(),
          CAPTURE_CHANNEL));
    check(searches_dropped == 1, $sformatf(
          "%0d searches dropped, the one on the wrapped channel expected", searches_dropped));

    $display("discard_push: %0d checks, %0d failures, %0d cycles", checks, failures, cycle);
    $display("discard_push: %0d passed, %0d failed", checks - failures, failures);
    if (failures != 0) begin
      $error("discard_push: FAIL");
    end else begin
      $display("discard_push: PASS");
    end
    $finish;
  end

endmodule
