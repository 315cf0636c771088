// Scheduler unit testbench

`timescale 1ns / 1ps

module ctr_sched_tb
  import ctr_pkg::*;
  import ctr_sched_pkg::*;
#(
    parameter bit COMBINE_EN = 1'b1,
    parameter bit CARRIER_PHASE_EN = 1'b1
);

  localparam int unsigned RATIO = 64;
  localparam int unsigned PERIOD = 36_000;
  localparam int unsigned OFFER_LEAD = 8_192;
  localparam int unsigned CORR_CYCLES = CORR_JOB_CYCLES;
  localparam int unsigned LOW_CN0 = 16'h0A00;
  localparam int unsigned HIGH_CN0 = 16'h3000;
  localparam int unsigned WINDOW_CYCLES = 45_000_000;
  // The correlator model idles one cycle between jobs, and a window that closes
  // with 23 others waits behind them and at most one verification job.
  localparam int unsigned CORR_GAP = 1;
  localparam int unsigned TRACKING_BUDGET = 25 * (CORR_JOB_CYCLES + CORR_GAP);
  localparam int unsigned EPOCH_CYCLES = UPDATE_EPOCH * CYCLES_PER_SAMPLE;
  localparam int unsigned BURSTS = COMBINE_EN ? MAX_BURSTS : 1;

  logic clk;
  logic rst_n;
  longint cycle;
  sample_time_t now;

  // Offer lead of the tracking bank model, and a jump of the sample time that
  // lets a test skip the idle part of a long period
  int offer_lead;
  longint time_offset;

  // Registers
  logic psel;
  logic penable;
  logic pwrite;
  logic [APB_ADDR_W-1:0] paddr;
  logic [APB_DATA_W-1:0] pwdata;
  logic [2:0] pprot;
  logic [APB_DATA_W-1:0] prdata;
  logic pready;
  logic pslverr;
  chan_cfg_t [NUM_CHANNELS-1:0] chan_cfg;
  client_t [NUM_CHANNELS-1:0] chan_owner;
  logic [NUM_CHANNELS-1:0] cfg_pending;
  logic [NUM_CLIENTS-1:0][3:0] client_weight;
  logic [NUM_CLIENTS-1:0][6:0] buf_quota;
  logic [NUM_CLIENTS-1:0][6:0] buf_in_use;
  logic [NUM_CLIENTS-1:0][3:0] slot_quota;
  logic [NUM_CLIENTS-1:0][2:0] quota_hold;
  logic [NUM_CLIENTS-1:0][15:0] offer_skips;
  logic set_cmd_valid;
  set_cmd_t set_cmd;
  set_status_t [NUM_SETS-1:0] set_status;
  logic [NUM_CLIENTS-1:0] search_full;
  ring_cfg_t [NUM_CLIENTS-1:0] ring_cfg;
  ring_status_t [NUM_CLIENTS-1:0] ring_status;
  logic [NUM_CLIENTS-1:0] irq_client;
  logic irq_mgmt;
  logic [31:0] carrier_freq;

  // Tracking bank
  logic cfg_epoch_valid;
  channel_t cfg_epoch_channel;
  logic [NUM_CHANNELS-1:0] chan_busy;
  lock_state_e [NUM_CHANNELS-1:0] chan_lock;
  generation_t [NUM_CHANNELS-1:0] chan_generation;
  logic acq_window_valid;
  acq_window_t acq_window;
  logic handoff_valid;
  logic handoff_ready;
  handoff_t handoff;
  logic handoff_ack_valid;
  handoff_ack_t handoff_ack;

  // Pool, capture, engine and correlator
  logic reserve_valid;
  client_t reserve_client;
  logic [2:0] reserve_count;
  logic reserve_done;
  logic reserve_granted;
  buffer_t [MAX_BURSTS-1:0] reserve_buffers;
  logic free_valid;
  buffer_t free_buffer;
  logic open_valid;
  logic open_ready;
  window_desc_t open;
  logic update_valid;
  nco_update_t update;
  logic snap_close_valid;
  logic snap_close_ready;
  close_event_t snap_close;
  logic job_valid;
  logic job_ready;
  acq_job_t job;
  logic eng_result_valid;
  logic eng_result_ready;
  acq_result_t eng_result;
  logic trk_job_valid;
  logic trk_job_ready;
  corr_job_t trk_job;
  logic ver_job_valid;
  logic ver_job_ready;
  corr_job_t ver_job;
  logic ver_result_valid;
  logic ver_result_ready;
  corr_result_t ver_result;
  logic acq_report_valid;
  acq_report_t acq_report;
  logic acq_report_search;
  set_id_t acq_report_set;
  logic engine_busy;
  client_t engine_client;
  int verify_jobs;
  int tracking_jobs;

  // Model controls
  logic hold_jobs;
  logic hold_results;
  logic hold_verify;
  int peak_count;
  logic [MAX_PEAKS-1:0][5:0] peak_rows;
  int window_errors;
  logic [15:0] verify_cn0;

  ctr_scheduler #(
      .COMBINE_EN(COMBINE_EN)
  ) u_dut (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .now_i              (now),
      .chan_cfg_i         (chan_cfg),
      .chan_owner_i       (chan_owner),
      .chan_generation_i  (chan_generation),
      .chan_lock_i        (chan_lock),
      .client_weight_i    (client_weight),
      .slot_quota_i       (slot_quota),
      .set_cmd_valid_i    (set_cmd_valid),
      .set_cmd_i          (set_cmd),
      .set_status_o       (set_status),
      .search_full_o      (search_full),
      .quota_hold_o       (quota_hold),
      .acq_window_valid_i (acq_window_valid),
      .acq_window_i       (acq_window),
      .reserve_valid_o    (reserve_valid),
      .reserve_client_o   (reserve_client),
      .reserve_count_o    (reserve_count),
      .reserve_done_i     (reserve_done),
      .reserve_granted_i  (reserve_granted),
      .reserve_buffers_i  (reserve_buffers),
      .free_valid_o       (free_valid),
      .free_buffer_o      (free_buffer),
      .open_valid_o       (open_valid),
      .open_ready_i       (open_ready),
      .open_o             (open),
      .update_valid_o     (update_valid),
      .update_o           (update),
      .slot_settled_i     ('1),
      .snap_close_valid_i (snap_close_valid),
      .snap_close_ready_o (snap_close_ready),
      .snap_close_i       (snap_close),
      .job_valid_o        (job_valid),
      .job_ready_i        (job_ready),
      .job_o              (job),
      .eng_result_valid_i (eng_result_valid),
      .eng_result_ready_o (eng_result_ready),
      .eng_result_i       (eng_result),
      .trk_job_valid_i    (trk_job_valid),
      .trk_job_ready_i    (trk_job_ready),
      .ver_job_valid_o    (ver_job_valid),
      .ver_job_ready_i    (ver_job_ready),
      .ver_job_o          (ver_job),
      .ver_result_valid_i (ver_result_valid),
      .ver_result_ready_o (ver_result_ready),
      .ver_result_i       (ver_result),
      .handoff_valid_o    (handoff_valid),
      .handoff_ready_i    (handoff_ready),
      .handoff_o          (handoff),
      .handoff_ack_valid_i(handoff_ack_valid),
      .handoff_ack_i      (handoff_ack),
      .acq_report_valid_o (acq_report_valid),
      .acq_report_o       (acq_report),
      .acq_report_search_o(acq_report_search),
      .acq_report_set_o   (acq_report_set),
      .offer_skips_o      (offer_skips)
  );

  ctr_regs #(
      .COMBINE_EN      (COMBINE_EN),
      .CARRIER_PHASE_EN(CARRIER_PHASE_EN)
  ) u_regs (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .psel_i             (psel),
      .penable_i          (penable),
      .pwrite_i           (pwrite),
      .paddr_i            (paddr),
      .pwdata_i           (pwdata),
      .pstrb_i            (4'hF),
      .pprot_i            (pprot),
      .prdata_o           (prdata),
      .pready_o           (pready),
      .pslverr_o          (pslverr),
      .pps_i              (1'b0),
      .sample_count_i     (now),
      .frame_phase_i      (4'd0),
      .input_stall_i      (1'b0),
      .chan_cfg_o         (chan_cfg),
      .chan_owner_o       (chan_owner),
      .cfg_pending_o      (cfg_pending),
      .carrier_freq_o     (carrier_freq),
      .client_weight_o    (client_weight),
      .buf_quota_o        (buf_quota),
      .slot_quota_o       (slot_quota),
      .buf_in_use_i       (buf_in_use),
      .quota_hold_i       (quota_hold),
      .set_cmd_valid_o    (set_cmd_valid),
      .set_cmd_o          (set_cmd),
      .set_status_i       (set_status),
      .search_full_i      (search_full),
      .cfg_epoch_valid_i  (cfg_epoch_valid),
      .cfg_epoch_channel_i(cfg_epoch_channel),
      .chan_busy_i        (chan_busy),
      .chan_lock_i        (chan_lock),
      .chan_generation_i  (chan_generation),
      .lock_lost_valid_i  (1'b0),
      .lock_lost_channel_i('0),
      .ring_cfg_o         (ring_cfg),
      .ring_status_i      (ring_status),
      .acq_report_valid_i (acq_report_valid),
      .acq_report_i       (acq_report),
      .acq_report_search_i(acq_report_search),
      .acq_report_set_i   (acq_report_set),
      .irq_client_o       (irq_client),
      .irq_mgmt_o         (irq_mgmt),
      .offer_skips_i      (offer_skips)
  );

  ctr_sched_tb_pool u_pool (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .quota_i          (buf_quota),
      .in_use_o         (buf_in_use),
      .reserve_valid_i  (reserve_valid),
      .reserve_client_i (reserve_client),
      .reserve_count_i  (reserve_count),
      .reserve_done_o   (reserve_done),
      .reserve_granted_o(reserve_granted),
      .reserve_buffers_o(reserve_buffers),
      .free_valid_i     (free_valid),
      .free_buffer_i    (free_buffer)
  );

  ctr_sched_tb_engine u_engine (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .hold_jobs_i   (hold_jobs),
      .hold_results_i(hold_results),
      .peak_count_i  (peak_count),
      .peak_rows_i   (peak_rows),
      .job_valid_i   (job_valid),
      .job_ready_o   (job_ready),
      .job_i         (job),
      .result_valid_o(eng_result_valid),
      .result_ready_i(eng_result_ready),
      .result_o      (eng_result),
      .busy_o        (engine_busy),
      .busy_client_o (engine_client)
  );

  ctr_sched_tb_corr u_corr (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .job_cycles_i      (CORR_CYCLES),
      .verify_cn0_i      (verify_cn0),
      .hold_verify_i     (hold_verify),
      .trk_job_valid_i   (trk_job_valid),
      .trk_job_ready_o   (trk_job_ready),
      .trk_job_i         (trk_job),
      .peak_rows_i       (peak_rows),
      .ver_job_valid_i   (ver_job_valid),
      .ver_job_ready_o   (ver_job_ready),
      .ver_job_i         (ver_job),
      .ver_result_valid_o(ver_result_valid),
      .ver_result_ready_i(ver_result_ready),
      .ver_result_o      (ver_result),
      .verify_jobs_o     (verify_jobs),
      .tracking_jobs_o   (tracking_jobs),
      .window_errors_o   (window_errors)
  );

  ctr_sched_tb_track u_track (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .now_i              (now),
      .cycle_i            (cycle),
      .offer_lead_i       (offer_lead),
      .corr_cycles_i      (CORR_CYCLES),
      .chan_cfg_i         (chan_cfg),
      .chan_owner_i       (chan_owner),
      .cfg_pending_i      (cfg_pending),
      .cfg_epoch_valid_o  (cfg_epoch_valid),
      .cfg_epoch_channel_o(cfg_epoch_channel),
      .chan_busy_o        (chan_busy),
      .chan_lock_o        (chan_lock),
      .chan_generation_o  (chan_generation),
      .acq_window_valid_o (acq_window_valid),
      .acq_window_o       (acq_window),
      .handoff_valid_i    (handoff_valid),
      .handoff_ready_o    (handoff_ready),
      .handoff_i          (handoff),
      .handoff_ack_valid_o(handoff_ack_valid),
      .handoff_ack_o      (handoff_ack),
      .trk_job_valid_o    (trk_job_valid),
      .trk_job_ready_i    (trk_job_ready),
      .trk_job_o          (trk_job),
      .update_valid_i     (update_valid),
      .update_i           (update),
      .open_valid_i       (open_valid),
      .open_ready_o       (open_ready),
      .open_i             (open),
      .snap_close_valid_o (snap_close_valid),
      .snap_close_ready_i (snap_close_ready),
      .snap_close_o       (snap_close)
  );

  // Rings stay idle and empty
  always_comb begin
    for (int c = 0; c < NUM_CLIENTS; c++) begin
      ring_status[c] = '0;
      ring_status[c].idle = 1'b1;
    end
  end

  // Clock, cycle count and sample time
  initial clk = 1'b0;
  always #1 clk = !clk;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle <= 0;
      now   <= '0;
    end else begin
      cycle <= cycle + 1;
      now   <= sample_time_t'((cycle + 1) / CYCLES_PER_SAMPLE + time_offset);
    end
  end

  // Move the sample time on to just before a sample, at a frame boundary
  task automatic jump_to(input longint sample);
    while (cycle % CYCLES_PER_SAMPLE != CYCLES_PER_SAMPLE - 1) @(posedge clk);
    @(negedge clk);
    if (sample > longint'(now) + 1) time_offset += sample - longint'(now) - 1;
  endtask

  // Log every opened snapshot window
  typedef struct {
    longint       at;
    channel_t     channel;
    seq_t         seq;
    logic [1:0]   burst;
    sample_time_t start;
  } open_entry_t;

  open_entry_t opens_log[$];

  always @(posedge clk) begin
    if (rst_n && open_valid && open_ready) begin
      open_entry_t entry;
      entry.at = cycle;
      entry.channel = open.channel;
      entry.seq = open.seq;
      entry.burst = open.burst;
      entry.start = open.start;
      opens_log.push_back(entry);
    end
  end

  // Count offers held for an open capture, and their release at its close
  int holds;
  int held_releases;
  logic [NUM_ACQ_SLOTS-1:0] held_seen;

  always @(posedge clk) begin
    if (!rst_n) begin
      holds = 0;
      held_releases = 0;
    end else begin
      for (int s = 0; s < NUM_ACQ_SLOTS; s++) begin
        if (u_dut.u_capture.held_q[s] && !held_seen[s]) holds++;
        if (!u_dut.u_capture.held_q[s] && held_seen[s]) held_releases++;
      end
    end
    held_seen <= u_dut.u_capture.held_q;
  end

  // Bookkeeping
  int failures;
  int checks;
  string test_name;

  task automatic check(input bit condition, input string what);
    checks++;
    if (!condition) begin
      failures++;
      $error("%s: %s", test_name, what);
    end
  endtask

  // Logs of engine jobs and reports
  typedef struct {
    longint             at;
    channel_t           channel;
    client_t            client;
    generation_t        generation;
    logic               search;
    logic               stale;
    logic [63:0]        preamble;
    logic signed [31:0] rate;
    buffer_t            buffer0;
  } job_entry_t;

  typedef struct {
    longint      at;
    client_t     client;
    channel_t    channel;
    generation_t generation;
    logic        found;
    logic        search;
    set_id_t     set;
  } report_entry_t;

  // A generation change during the few cycles between the dispatch check and
  // the hand-over is caught at verification, so only older changes count here.
  localparam longint DISPATCH_CYCLES = 16;

  longint changed_at[NUM_CHANNELS];
  generation_t [NUM_CHANNELS-1:0] generation_seen;
  client_t [NUM_CHANNELS-1:0] chan_owner_seen;

  always @(posedge clk) begin
    for (int n = 0; n < NUM_CHANNELS; n++) begin
      if (chan_generation[n] != generation_seen[n] || chan_owner[n] != chan_owner_seen[n]) begin
        changed_at[n] = cycle;
      end
    end
    generation_seen <= chan_generation;
    chan_owner_seen <= chan_owner;
  end

  job_entry_t jobs_log[$];
  report_entry_t reports_log[$];
  int stale_jobs;
  int quota_violations;

  always @(posedge clk) begin
    if (rst_n) begin
      if (job_valid && job_ready) begin
        job_entry_t entry;
        entry.at = cycle;
        entry.channel = job.channel;
        entry.client = job.client;
        entry.generation = job.generation;
        entry.search = u_dut.flight.search;
        entry.stale = (job.generation != chan_generation[job.channel] ||
                       chan_owner[job.channel] != job.client) &&
            cycle - changed_at[job.channel] > DISPATCH_CYCLES;
        entry.preamble = job.cfg.preamble;
        entry.rate = job.centre_rate;
        entry.buffer0 = job.buffer[0];
        if (entry.stale) begin
          stale_jobs++;
          $display(
              "monitor: cycle %0d job of channel %0d client %0d generation %0d, channel at %0d",
              cycle, job.channel, job.client, job.generation, chan_generation[job.channel]);
        end
        jobs_log.push_back(entry);
      end
      if (acq_report_valid) begin
        report_entry_t entry;
        entry.at = cycle;
        entry.client = acq_report.client;
        entry.channel = acq_report.channel;
        entry.generation = acq_report.generation;
        entry.found = acq_report.found;
        entry.search = acq_report_search;
        entry.set = acq_report_set;
        reports_log.push_back(entry);
      end
      for (int c = 0; c < NUM_CLIENTS; c++) begin
        if (buf_in_use[c] > buf_quota[c]) quota_violations++;
      end
    end
  end

  // Count offers, captures and ignored offers at the ports
  // An offer is ignored while its channel's job waits for the engine or its
  // report. An offer within UNSURE_CYCLES of a report of its channel, before
  // or after, may be ignored or not, because the scheduler decides it a few
  // hundred cycles after it arrives and frees the job's buffers after the report.
  localparam longint UNSURE_CYCLES = 1_000;

  int offers_current[NUM_CLIENTS];
  int offers_stale[NUM_CLIENTS];
  int offers_ignored[NUM_CLIENTS];
  int offers_unsure[NUM_CLIENTS];
  int captures_sent[NUM_CLIENTS];
  int offer_count[NUM_CHANNELS];
  int first_offer[NUM_CHANNELS];
  int first_capture[NUM_CHANNELS];
  bit job_pending[NUM_CHANNELS];
  longint last_offer_at[NUM_CHANNELS];
  longint last_report_at[NUM_CHANNELS];
  int overflow_cycles;

  always @(posedge clk) begin
    if (!rst_n) begin
      foreach (offers_current[c]) begin
        offers_current[c] = 0;
        offers_stale[c]   = 0;
        offers_ignored[c] = 0;
        offers_unsure[c]  = 0;
        captures_sent[c]  = 0;
      end
      foreach (offer_count[n]) begin
        offer_count[n] = 0;
        first_offer[n] = -1;
        first_capture[n] = -1;
        job_pending[n] = 1'b0;
        last_offer_at[n] = -UNSURE_CYCLES;
        last_report_at[n] = -UNSURE_CYCLES;
      end
      overflow_cycles = 0;
    end else begin
      if (acq_window_valid) begin
        channel_t n;
        client_t  c;
        n = acq_window.window.channel;
        c = acq_window.window.client;
        if (acq_window.window.generation == chan_generation[n]) begin
          offers_current[c]++;
          if (job_pending[n]) offers_ignored[c]++;
          if (cycle - last_report_at[n] < UNSURE_CYCLES) offers_unsure[c]++;
          if (first_offer[n] < 0) first_offer[n] = offer_count[n];
          offer_count[n]++;
          last_offer_at[n] = cycle;
        end else begin
          offers_stale[c]++;
        end
      end
      if (open_valid && open_ready) begin
        captures_sent[open.client]++;
        if (first_capture[open.channel] < 0) begin
          first_capture[open.channel] = offer_count[open.channel] - 1;
        end
      end
      if (snap_close_valid && snap_close_ready && !snap_close.aborted && !snap_close.unsettled &&
          3'(snap_close.window.burst) + 3'd1 ==
          (COMBINE_EN ? chan_cfg[snap_close.window.channel].bursts : 3'd1)) begin
        job_pending[snap_close.window.channel] = 1'b1;
      end
      if (acq_report_valid && !acq_report_search) begin
        job_pending[acq_report.channel] = 1'b0;
        last_report_at[acq_report.channel] = cycle;
        if (cycle - last_offer_at[acq_report.channel] < UNSURE_CYCLES) begin
          offers_unsure[acq_report.client]++;
        end
      end
      if (u_dut.u_capture.overflow) overflow_cycles++;
    end
  end

  // Check each job's grid offsets and each hand-off's time stamp
  sample_time_t due_times[NUM_CHANNELS][$];
  sample_time_t last_now;
  int handoffs_at_due;
  int handoffs_late;

  function automatic sample_time_t due_time(input acq_result_t result);
    return result.job.last_close + sample_time_t'(result.cycles >> 4) +
        sample_time_t'(result.job.cfg.decim) + sample_time_t'(32 * int'(result.job.bursts)) +
        sample_time_t'(128 * int'(result.job.verify_count)) + sample_time_t'(32);
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      foreach (due_times[n]) due_times[n].delete();
    end else begin
      if (job_valid && job_ready) begin
        for (int k = 0; k < MAX_BURSTS; k++) begin
          grid_offset_t expected;
          expected = (k < int'(job.bursts)) ?
              grid_offset_t'(job.first_time[k] - u_track.snap_start[job.buffer[k]]) : '0;
          check(job.grid_offset[k] == expected, $sformatf(
                "job of channel %0d burst %0d grid offset %0d, expected %0d",
                job.channel,
                k,
                job.grid_offset[k],
                expected
                ));
        end
      end
      if (eng_result_valid && eng_result_ready) begin
        due_times[eng_result.job.channel].push_back(due_time(eng_result));
      end
      if (handoff_valid && handoff_ready) begin
        sample_time_t due;
        bit reached;
        due = (due_times[handoff.channel].size() != 0) ? due_times[handoff.channel][0] : '0;
        reached = time_reached(last_now, due);
        check(
            due_times[handoff.channel].size() != 0 &&
              handoff.handoff_time == (reached ? last_now : due),
            $sformatf(
            "hand-off of channel %0d stamped %0d, due %0d, time %0d",
            handoff.channel,
            handoff.handoff_time,
            due,
            last_now
            ));
        if (reached) begin
          handoffs_late++;
        end else begin
          handoffs_at_due++;
        end
      end
      if (acq_report_valid && due_times[acq_report.channel].size() != 0) begin
        void'(due_times[acq_report.channel].pop_front());
      end
      last_now <= now;
    end
  end

  // APB accesses
  task automatic apb(input bit write, input logic [15:0] addr, input logic [31:0] data,
                     input bit privileged, output logic [31:0] rdata, output bit error);
    @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = addr;
    pwdata = data;
    pprot = {2'b00, privileged};
    @(negedge clk);
    penable = 1'b1;
    @(posedge clk);
    while (pready !== 1'b1) @(posedge clk);
    rdata = prdata;
    error = pslverr;
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
  endtask

  task automatic write_ok(input logic [15:0] addr, input logic [31:0] data, input bit privileged);
    logic [31:0] rdata;
    bit error;
    apb(1'b1, addr, data, privileged, rdata, error);
    check(!error, $sformatf("write 0x%04h = 0x%08h refused", addr, data));
  endtask

  task automatic write_refused(input logic [15:0] addr, input logic [31:0] data,
                               input bit privileged, input string what);
    logic [31:0] rdata;
    bit error;
    apb(1'b1, addr, data, privileged, rdata, error);
    check(error, $sformatf("%s was not refused", what));
  endtask

  task automatic read(input logic [15:0] addr, input bit privileged, output logic [31:0] rdata);
    bit error;
    apb(1'b0, addr, '0, privileged, rdata, error);
    check(!error, $sformatf("read 0x%04h refused", addr));
  endtask

  function automatic logic [15:0] page(input int client);
    return 16'(32'h1000 * (client + 1));
  endfunction

  function automatic logic [15:0] chan_base(input int client, input int channel);
    return page(client) + 16'h400 + 16'(64 * channel);
  endfunction

  // Give a channel to a client and start it
  task automatic start_channel(input int channel, input int client, input int bursts,
                               input longint first, input bit warm, input int verify,
                               input int period = PERIOD, input bit enable = 1'b1,
                               input int ratio = RATIO);
    logic [15:0] base;
    base = chan_base(client, channel);
    write_ok(16'h200 + 16'(4 * channel), 32'(client), 1'b1);
    write_ok(base + 16'h08, 32'h5A5A_0000 | 32'(channel), 1'b0);
    write_ok(base + 16'h10, 32'(32) | (32'(ratio) << 8) | (32'(64) << 24), 1'b0);
    write_ok(base + 16'h14, 32'(period), 1'b0);
    write_ok(base + 16'h18, first[31:0], 1'b0);
    write_ok(base + 16'h1C, 32'(first[47:32]), 1'b0);
    write_ok(base + 16'h24, 32'(1000 * channel), 1'b0);
    write_ok(base + 16'h28,
             32'(bursts) | (32'(17) << 8) | (32'(verify) << 16) | (32'(2) << 20) | (32'(3) << 24),
             1'b0);
    write_ok(base + 16'h30, 32'h1E00 | (32'(4) << 16), 1'b0);
    write_ok(base + 16'h00, 32'(enable) | (32'(warm) << 1), 1'b0);
  endtask

  task automatic stop_channel(input int channel, input int client);
    write_ok(chan_base(client, channel) + 16'h00, 32'(0), 1'b0);
    wait (!chan_busy[channel]);
  endtask

  // Set commands from a client page
  function automatic logic [31:0] set_command(input set_op_e op, input int set, input int channel);
    return 32'(op) | (32'(set) << 4) | (32'(channel) << 8);
  endfunction

  task automatic wait_cycles(input longint count);
    repeat (count) @(posedge clk);
  endtask

  function automatic longint in_future(input longint samples);
    return longint'(now) + samples;
  endfunction

  function automatic int reports_for(input int client, input int channel);
    int count;
    count = 0;
    foreach (reports_log[k]) begin
      if (reports_log[k].client == client_t'(client) && reports_log[k].channel == channel_t'(channel))
        count++;
    end
    return count;
  endfunction

  function automatic int buffers_held();
    int total;
    total = 0;
    for (int c = 0; c < NUM_CLIENTS; c++) total += int'(buf_in_use[c]);
    return total;
  endfunction

  task automatic wait_idle_scheduler(input longint limit);
    longint deadline;
    deadline = cycle + limit;
    while (cycle < deadline && (buffers_held() != 0 || u_dut.u_dispatch.step_q != 0)) begin
      @(posedge clk);
    end
  endtask

  `include "ctr_sched_tb_tests.svh"

  initial begin
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pprot = '0;
    offer_lead = OFFER_LEAD;
    time_offset = 0;
    hold_jobs = 1'b0;
    hold_results = 1'b0;
    hold_verify = 1'b0;
    peak_count = 2;
    for (int k = 0; k < MAX_PEAKS; k++) peak_rows[k] = 6'(10 + k);
    verify_cn0 = 16'(LOW_CN0);
    failures = 0;
    checks = 0;
    stale_jobs = 0;
    quota_violations = 0;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "retain";
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    repeat (5) @(posedge clk);
    $display("ctr_sched_tb: test %s, combine %0d", test_name, COMBINE_EN);
    run_test(test_name);
    check(u_pool.errors == 0, "buffer pool model saw an error");
    check(u_track.errors == 0, "tracking bank model saw an error");
    check(quota_violations == 0, "buffers in use exceeded a quota");
    check(window_errors == 0, "a verification window was not centred on its peak row");
    $display("ctr_sched_tb: %0d hand-offs stamped with their due time, %0d with the present time",
             handoffs_at_due, handoffs_late);
    $display("ctr_sched_tb: %s %0d checks, %0d failures, %0d cycles", test_name, checks, failures,
             cycle);
    $display("ctr_sched_tb: %0d passed, %0d failed", checks - failures, failures);
    if (failures != 0) begin
      $error("ctr_sched_tb: FAIL");
    end else begin
      $display("ctr_sched_tb: PASS");
    end
    $finish;
  end

endmodule
