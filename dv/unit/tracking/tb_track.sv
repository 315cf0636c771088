// Tracking bank unit testbench

`include "ctr_assert.svh"

module tb_track;
  import ctr_pkg::*;

  parameter bit COMBINE_EN = 1'b1;
  parameter bit CARRIER_PHASE_EN = 1'b1;

  localparam int unsigned TIMEOUT_CYCLES = 5_000_000;
  localparam int unsigned RECORD_LATENCY = 26;
  localparam int unsigned PASS_CYCLES = 73;
  localparam int unsigned ANSWER_CYCLES = 74;
  localparam int unsigned HOLD_MAX = 2_701;
  localparam int unsigned DEFAULT_SERVICE = 6;

  // A record written this long after its channel's previous one comes from a
  // window whose holds ran out, which only a bus beyond its bound allows
  localparam longint HOLD_RECORD_GAP = longint'(HOLD_MAX + 1) * longint'(PASS_CYCLES);

  // Stop bound, from the first low cycle of the enable
  localparam longint STOP_BOUND = 496_624;

  // Wait after a channel's last record that lets a stop go ahead with the bit high
  localparam longint RECORD_WAIT = 197_185;

  logic                            clk_i;
  logic                            rst_ni;

  // Bank ports
  sample_time_t                    now;
  chan_cfg_t    [NUM_CHANNELS-1:0] chan_cfg;
  client_t      [NUM_CHANNELS-1:0] chan_owner;
  logic         [            31:0] carrier_freq;
  logic         [NUM_CHANNELS-1:0] cfg_pending;
  logic                            cfg_epoch_valid;
  channel_t                        cfg_epoch_channel;
  logic         [NUM_CHANNELS-1:0] chan_busy;
  lock_state_e  [NUM_CHANNELS-1:0] chan_lock;
  generation_t  [NUM_CHANNELS-1:0] chan_generation;
  logic                            result_valid;
  logic                            result_ready;
  corr_result_t                    result;
  logic                            handoff_valid;
  logic                            handoff_ready;
  handoff_t                        handoff;
  logic                            handoff_ack_valid;
  handoff_ack_t                    handoff_ack;
  logic                            open_valid;
  logic                            open_ready;
  window_desc_t                    open;
  logic                            abort_valid;
  slot_t                           abort_slot;
  logic                            acq_window_valid;
  acq_window_t                     acq_window;
  logic                            update_valid;
  nco_update_t                     update;
  logic                            record_valid;
  client_t                         record_client;
  record_t                         record;
  logic                            lock_lost_valid;
  channel_t                        lock_lost_channel;
  logic         [ NUM_CLIENTS-1:0][NUM_CHANNELS-1:0] record_queued;

  ctr_track #(
      .CARRIER_PHASE_EN(CARRIER_PHASE_EN)
  ) u_dut (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .now_i              (now),
      .chan_cfg_i         (chan_cfg),
      .chan_owner_i       (chan_owner),
      .carrier_freq_i     (carrier_freq),
      .cfg_pending_i      (cfg_pending),
      .cfg_epoch_valid_o  (cfg_epoch_valid),
      .cfg_epoch_channel_o(cfg_epoch_channel),
      .chan_busy_o        (chan_busy),
      .chan_lock_o        (chan_lock),
      .chan_generation_o  (chan_generation),
      .result_valid_i     (result_valid),
      .result_ready_o     (result_ready),
      .result_i           (result),
      .handoff_valid_i    (handoff_valid),
      .handoff_ready_o    (handoff_ready),
      .handoff_i          (handoff),
      .handoff_ack_valid_o(handoff_ack_valid),
      .handoff_ack_o      (handoff_ack),
      .open_valid_o       (open_valid),
      .open_ready_i       (open_ready),
      .open_o             (open),
      .abort_valid_o      (abort_valid),
      .abort_slot_o       (abort_slot),
      .acq_window_valid_o (acq_window_valid),
      .acq_window_o       (acq_window),
      .update_valid_o     (update_valid),
      .update_o           (update),
      .record_valid_o     (record_valid),
      .record_client_o    (record_client),
      .record_o           (record),
      .lock_lost_valid_o  (lock_lost_valid),
      .lock_lost_channel_o(lock_lost_channel),
      .record_queued_i    (record_queued)
  );

  // Clock
  initial begin
    clk_i = 1'b0;
    forever #2 clk_i = !clk_i;
  end

  // Register model: CTRL at once, the rest through a shadow while busy
  chan_cfg_t [NUM_CHANNELS-1:0] shadow;
  client_t   [NUM_CHANNELS-1:0] shadow_owner;

  always @(posedge clk_i) begin
    if (rst_ni && cfg_epoch_valid && cfg_pending[cfg_epoch_channel]) begin
      chan_cfg[cfg_epoch_channel] <= shadow[cfg_epoch_channel];
      chan_cfg[cfg_epoch_channel].enable <= chan_cfg[cfg_epoch_channel].enable;
      chan_cfg[cfg_epoch_channel].warm <= chan_cfg[cfg_epoch_channel].warm;
      chan_owner[cfg_epoch_channel] <= shadow_owner[cfg_epoch_channel];
      cfg_pending[cfg_epoch_channel] <= 1'b0;
    end
  end

  // Expected outputs by stream and key
  string test_name;
  string expected[string][$];
  int    segment;
  logic  just_reset;
  int    checked;
  int    errors;
  int    dropped;

  task automatic load_expected(input string path);
    int    fd;
    string stream;
    int    seg;
    int    key;
    string value;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $fatal(1, "cannot open %s", path);
    end
    while ($fscanf(
        fd, "%s %d %d %s", stream, seg, key, value
    ) == 4) begin
      expected[$sformatf("%s:%0d", stream, key)].push_back($sformatf("%0d %s", seg, value));
    end
    $fclose(fd);
  endtask

  function automatic void check(input string stream, input int key, input string value);
    string name;
    string item;
    string want;
    int    seg;
    name = $sformatf("%s:%0d", stream, key);
    checked++;
    if (!expected.exists(name) || expected[name].size() == 0) begin
      errors++;
      $error("unexpected %s output %s", name, value);
      return;
    end
    item = expected[name].pop_front();
    void'($sscanf(item, "%d %s", seg, want));
    if (seg != segment || want != value) begin
      errors++;
      $error("%s mismatch\n  got  %s\n  want %s (segment %0d, now %0d)", name, value, want, seg,
             segment);
    end
  endfunction

  // Drop what a reset cut off
  function automatic void drop_segment();
    foreach (expected[name]) begin
      while (expected[name].size() > 0) begin
        string item;
        int    seg;
        string value;
        item = expected[name][0];
        void'($sscanf(item, "%d %s", seg, value));
        if (seg != segment) begin
          break;
        end
        void'(expected[name].pop_front());
        dropped++;
      end
    end
    segment++;
  endfunction

  // Output monitors
  always @(posedge clk_i) begin
    if (rst_ni) begin
      if (record_valid) begin
        check("rec", 32 * int'(record_client) + int'(record.channel), $sformatf("%h", record));
      end
      if (open_valid && open_ready) begin
        check("open", int'(open.channel), $sformatf("%h", open));
      end
      if (update_valid) begin
        check("upd", int'(update.slot), $sformatf("%h", update));
      end
      if (acq_window_valid) begin
        check("acqw", int'(acq_window.window.channel), $sformatf("%h", acq_window));
      end
      if (handoff_ack_valid) begin
        check("ack", int'(handoff_ack.channel), $sformatf("%h", handoff_ack));
      end
      if (lock_lost_valid) begin
        check("lost", int'(lock_lost_channel), $sformatf("%h", 8'(lock_lost_channel)));
      end
      if (abort_valid) begin
        check("abort", int'(abort_slot), $sformatf("%h", 8'(abort_slot)));
      end
    end
  end

  longint cycle;

  always @(posedge clk_i) begin
    cycle <= cycle + 1;
  end

  // Record queues of the DMA, one per client and served in order. The head record
  // leaves queue_service cycles after it reached the head, unless its queue is
  // frozen, and a record that meets a full queue is dropped.
  int                        queue_service  [NUM_CLIENTS];
  logic                      queue_frozen   [NUM_CLIENTS];
  longint                    queue_head_since[NUM_CLIENTS];
  int                        queue_channel  [NUM_CLIENTS][$];
  int                        queue_longest;
  int                        queue_drops;
  logic                      strict;
  int                        beside;
  int                        overruns;
  int                        overruns_allowed;
  longint                    last_record_cycle[NUM_CHANNELS];
  longint                    last_record_seq[NUM_CHANNELS];
  logic                      stop_timed[NUM_CHANNELS];
  int                        timed_beside;
  logic [RECORD_LATENCY-1:0] result_taken;

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      for (int k = 0; k < NUM_CLIENTS; k++) begin
        queue_channel[k].delete();
      end
      record_queued <= '0;
      result_taken  <= '0;
    end else begin
      logic [NUM_CLIENTS-1:0][NUM_CHANNELS-1:0] queued;
      result_taken <= {result_taken[RECORD_LATENCY-2:0], result_valid && result_ready};

      // Let each served head record leave
      for (int k = 0; k < NUM_CLIENTS; k++) begin
        if (!queue_frozen[k] && queue_channel[k].size() > 0 &&
            cycle >= queue_head_since[k] + longint'(queue_service[k])) begin
          void'(queue_channel[k].pop_front());
          queue_head_since[k] = cycle;
        end
      end

      // Check a new record against its channel's bit, then queue it
      if (record_valid) begin
        int   k;
        int   c;
        logic from_result;
        k = int'(record_client);
        c = int'(record.channel);
        from_result = result_taken[RECORD_LATENCY-1];
        if (record_queued[k][c]) begin
          beside++;
          if (!from_result && cycle - last_record_cycle[c] >= HOLD_RECORD_GAP) begin
            overruns++;
            $display("tracking %s: record %0d of channel %0d enters beside its earlier record, %0d cycles after it, as its holds ran out",
                     test_name, record.seq, c, cycle - last_record_cycle[c]);
          end else if (from_result && stop_timed[c]) begin
            timed_beside++;
            $display("tracking %s: aborted record %0d of channel %0d enters beside its earlier record, as its stop went ahead on RECORD_WAIT",
                     test_name, record.seq, c);
          end else if (!from_result || strict) begin
            errors++;
            $error("%s record %0d of channel %0d written while a record of the channel is queued for client %0d (%0d cycles after the last)",
                   from_result ? "result" : "catch-up", record.seq, c, k,
                   cycle - last_record_cycle[c]);
          end
        end
        last_record_cycle[c] = cycle;
        last_record_seq[c]   = longint'(record.seq);
        stop_timed[c]        = 1'b0;
        if (queue_channel[k].size() >= RECORD_QUEUE_DEPTH) begin
          queue_drops++;
          errors++;
          $error("record of channel %0d meets the full queue of client %0d", c, k);
        end else begin
          if (queue_channel[k].size() == 0) begin
            queue_head_since[k] = cycle;
          end
          queue_channel[k].push_back(c);
          if (queue_channel[k].size() > queue_longest) begin
            queue_longest = queue_channel[k].size();
          end
        end
      end

      // Show which channels have a record in each queue, from the next cycle
      queued = '0;
      for (int k = 0; k < NUM_CLIENTS; k++) begin
        for (int i = 0; i < queue_channel[k].size(); i++) begin
          queued[k][queue_channel[k][i]] = 1'b1;
        end
      end
      record_queued <= queued;
    end
  end

  // Bit of each channel in its owner's queue, newest cycle in bit 0
  logic   [127:0] owned_history[NUM_CHANNELS];
  longint         owned_fall   [NUM_CHANNELS];
  int             abort_count  [NUM_CHANNELS];
  int             abort_used   [NUM_CHANNELS];
  longint         abort_cycle  [NUM_CHANNELS];
  longint         stop_record  [NUM_CHANNELS];
  int             timed_stops;

  always @(posedge clk_i) begin
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      logic owned;
      owned = record_queued[chan_owner[c]][c];
      if (!rst_ni) begin
        owned_history[c] <= '0;
      end else begin
        owned_history[c] <= {owned_history[c][126:0], owned};
        if (owned_history[c][0] && !owned) begin
          owned_fall[c] <= cycle;
        end
      end
    end

    // Take a stop with a window outstanding only while the bit is low, or once
    // RECORD_WAIT cycles have passed since the channel's last record. The stop is
    // taken 74 cycles before its abort and the bank registers the bit, so check the
    // cycle before as well. No record of the channel leaves between the stop and its
    // abort, so the last record seen is the one before the stop.
    if (rst_ni && abort_valid) begin
      int     c;
      longint taken;
      c = int'(abort_slot);
      taken = cycle - longint'(ANSWER_CYCLES);

      // Count from the record's own cycle, so cycle R + RECORD_WAIT is the first one
      // that may take the stop
      if (owned_history[c][ANSWER_CYCLES-1] || owned_history[c][ANSWER_CYCLES]) begin
        if (taken - last_record_cycle[c] >= RECORD_WAIT) begin
          timed_stops++;
          stop_timed[c] = 1'b1;
          $display("tracking %s: stop of channel %0d taken with its record queued, %0d cycles after the record",
                   test_name, c, taken - last_record_cycle[c]);
        end else begin
          errors++;
          $error("stop of channel %0d taken at cycle %0d while a record of the channel is queued, %0d cycles after the record",
                 c, taken, taken - last_record_cycle[c]);
        end
      end
      stop_record[c] = last_record_cycle[c];
      abort_count[c]++;
      abort_cycle[c] <= cycle;
    end
  end

  // Time each stop from the first low cycle of a busy channel's enable to its
  // abort or generation change
  longint                           stop_since[NUM_CHANNELS];
  logic        [NUM_CHANNELS-1:0]   enable_seen;
  generation_t [NUM_CHANNELS-1:0]   generation_seen;
  longint                           generation_cycle[NUM_CHANNELS];
  longint                           longest_stop;

  always @(posedge clk_i) begin
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      if (rst_ni && chan_generation[c] != generation_seen[c]) begin
        generation_cycle[c] <= cycle;
      end
      if (!rst_ni) begin
        stop_since[c] <= -1;
      end else if (stop_since[c] < 0) begin
        if (enable_seen[c] && !chan_cfg[c].enable && chan_busy[c]) begin
          stop_since[c] <= cycle;
        end
      end else if ((abort_valid && int'(abort_slot) == c) ||
                   chan_generation[c] != generation_seen[c]) begin
        if (cycle - stop_since[c] > longest_stop) begin
          longest_stop <= cycle - stop_since[c];
        end
        stop_since[c] <= -1;
      end else if (cycle - stop_since[c] > STOP_BOUND) begin
        errors++;
        $error("stop of channel %0d not taken %0d cycles after the enable fell", c, STOP_BOUND);
        stop_since[c] <= -1;
      end
      enable_seen[c] <= chan_cfg[c].enable;
    end
    generation_seen <= chan_generation;
  end

  // Hand-off wait at the head of its stream, and its answer after it is taken
  logic   handoff_waiting;
  longint handoff_since;
  longint handoff_taken [NUM_CHANNELS];
  longint handoff_wait  [NUM_CHANNELS];
  longint handoff_answer[NUM_CHANNELS];

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      handoff_waiting <= 1'b0;
    end else begin
      if (handoff_valid && handoff_ready) begin
        handoff_waiting <= 1'b0;
        handoff_taken[handoff.channel] <= cycle;
        handoff_wait[handoff.channel] <= handoff_waiting ? cycle - handoff_since : 0;
      end else if (handoff_valid && !handoff_waiting) begin
        handoff_waiting <= 1'b1;
        handoff_since   <= cycle;
      end
      if (handoff_ack_valid) begin
        handoff_answer[handoff_ack.channel] <= cycle - handoff_taken[handoff_ack.channel];
      end
    end
  end

  // Present time advanced from the last 'now' command, one sample per 16 cycles
  longint now_cycle;
  logic   check_epochs;
  int     late_updates;

  // An update must leave before the frame of its epoch sample
  always @(posedge clk_i) begin
    if (rst_ni && check_epochs && update_valid) begin
      longint lead_samples;
      lead_samples = longint'($signed(update.epoch - now));
      if (cycle - now_cycle >= lead_samples * CYCLES_PER_SAMPLE) begin
        late_updates++;
        errors++;
        $error("update of slot %0d for epoch %0d leaves %0d cycles after time %0d", update.slot,
               update.epoch, cycle - now_cycle, now);
      end
    end
  end

  // Longest wait of a result at the head of its stream
  int wait_length;
  int longest_wait;

  always @(posedge clk_i) begin
    if (!rst_ni || !result_valid || result_ready) begin
      wait_length <= 0;
    end else begin
      wait_length <= wait_length + 1;
      if (wait_length + 1 > longest_wait) begin
        longest_wait <= wait_length + 1;
      end
    end
  end

  // A snapshot of an offered window updates OFFER_MARGIN after the bank's own
  // update, except for a window opened after MAX_PASSES that failed the test
  function automatic sample_time_t snapshot_epoch(input window_desc_t window);
    return window.start - sample_time_t'((guard_rows(window.cfg.decim) + 20) * window.cfg.decim);
  endfunction

  `CTR_ASSERT(snapshot_epoch_a,
              acq_window_valid |-> update_valid && update.slot == acq_window.window.slot &&
                  (time_reached(snapshot_epoch(acq_window.window),
                                update.epoch + sample_time_t'(ctr_track_pkg::OFFER_MARGIN)) ||
                   !$past(u_dut.out_token.reached)))

  // Longest run of results taken in consecutive cycles
  int run_length;
  int longest_run;

  always @(posedge clk_i) begin
    if (!rst_ni || !(result_valid && result_ready)) begin
      run_length <= 0;
    end else begin
      run_length <= run_length + 1;
      if (run_length + 1 > longest_run) begin
        longest_run <= run_length + 1;
      end
    end
  end

  // Nothing is taken or sent in reset
  always @(posedge clk_i) begin
    if (!rst_ni && (result_ready || handoff_ready || record_valid || update_valid || open_valid ||
                    cfg_epoch_valid)) begin
      errors++;
      $error("handshake or output active in reset");
    end
  end

  // Window queue backpressure
  always @(posedge clk_i) begin
    open_ready <= ($urandom_range(0, 3) != 0);
  end

  // Interface checks
  `CTR_ASSERT(result_hold_a, result_valid && !result_ready |=> result_valid && $stable(result))
  `CTR_ASSERT(handoff_hold_a, handoff_valid && !handoff_ready |=> handoff_valid && $stable(handoff))
  `CTR_ASSERT(update_slot_a, update_valid |-> 32'(update.slot) < NUM_CHANNELS)
  `CTR_ASSERT(epoch_known_a, !$isunknown(cfg_epoch_valid))
  `CTR_ASSERT(
      result_stall_a,
      result_valid && !result_ready |-> u_dut.inflight_q[result.close.window.channel] || u_dut.recirculate || !u_dut.active_q)
  `CTR_ASSERT(
      handoff_stall_a,
      handoff_valid && !handoff_ready |-> u_dut.inflight_q[handoff.channel] || result_valid || u_dut.recirculate || !u_dut.active_q)
  `CTR_ASSERT(record_latency_a, result_valid && result_ready |-> ##RECORD_LATENCY record_valid)
  `CTR_ASSERT(epoch_follows_a, result_valid && result_ready |=> cfg_epoch_valid)

  // Stimulus
  task automatic write_cfg(input string line);
    int unsigned c;
    chan_cfg_t cfg;
    logic [63:0] preamble;
    int unsigned enable, warm, preamble_len, decim, offsets, period, centre_freq, centre_rate;
    int unsigned lock_threshold, miss_limit, gain_time, gain_freq, gain_rate, owner, rate_shift;
    int unsigned gain_jerk, jerk_shift;
    logic [47:0] start;
    void'($sscanf(
        line,
        "cfg %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h",
        c,
        enable,
        warm,
        preamble,
        preamble_len,
        decim,
        offsets,
        period,
        start,
        centre_freq,
        centre_rate,
        lock_threshold,
        miss_limit,
        gain_time,
        gain_freq,
        gain_rate,
        owner,
        rate_shift,
        gain_jerk,
        jerk_shift
    ));
    cfg = '0;
    cfg.enable = enable[0];
    cfg.warm = warm[0];
    cfg.corr.preamble = preamble;
    cfg.corr.preamble_len = 7'(preamble_len);
    cfg.corr.decim = decim_t'(decim);
    cfg.corr.offsets = 7'(offsets);
    cfg.period = period;
    cfg.start = start;
    cfg.centre_freq = centre_freq;
    cfg.centre_rate = centre_rate;
    cfg.lock_threshold = 16'(lock_threshold);
    cfg.miss_limit = 4'(miss_limit);
    cfg.gain_time = 16'(gain_time);
    cfg.gain_freq = 16'(gain_freq);
    cfg.gain_rate = 16'(gain_rate);
    cfg.gain_rate_shift = 3'(rate_shift);
    cfg.gain_jerk = 8'(gain_jerk);
    cfg.gain_jerk_shift = 5'(jerk_shift);

    // Write after the epoch of a result taken just before, as the model orders them,
    // or in the first cycle after a reset
    if (just_reset) begin
      @(negedge clk_i);
      just_reset = 1'b0;
    end else begin
      repeat (2) @(negedge clk_i);
    end
    if (chan_busy[c]) begin
      shadow[c] = cfg;
      shadow_owner[c] = client_t'(owner);
      cfg_pending[c] = 1'b1;
      chan_cfg[c].enable = cfg.enable;
      chan_cfg[c].warm = cfg.warm;
    end else begin
      chan_cfg[c]   = cfg;
      chan_owner[c] = client_t'(owner);
    end
    @(posedge clk_i);
  endtask

  task automatic send_result(input string line);
    corr_result_t r;
    logic [$bits(window_desc_t)-1:0] window;
    logic [47:0] close_time, first_time, sample_time;
    logic [31:0] phase, cycles, freq, rate, resid;
    int unsigned status, angle, cn0;
    logic [53:0] toa;
    void'($sscanf(
        line,
        "result %h %h %h %h %h %h %h %h %h %h %h %h %h",
        window,
        close_time,
        first_time,
        sample_time,
        phase,
        cycles,
        freq,
        rate,
        status,
        toa,
        resid,
        angle,
        cn0
    ));
    r = '0;
    r.close.window = window_desc_t'(window);
    r.close.aborted = (status == 32'(CORR_ABORTED));
    r.close.unsettled = (status == 32'(CORR_UNSETTLED));
    r.close.first_time = first_time;
    r.close.close_time = close_time;
    r.close.nco.sample_time = sample_time;
    r.close.nco.phase = phase;
    r.close.nco.cycles = cycles;
    r.close.nco.freq = freq;
    r.close.nco.rate = rate;
    r.status = corr_status_e'(status);
    r.toa = toa;
    r.resid_freq = resid;
    r.angle = 16'(angle);
    r.cn0 = 16'(cn0);
    // Keep valid high into a following result, so results can go back to back
    if (!result_valid) begin
      @(negedge clk_i);
    end
    result = r;
    result_valid = 1'b1;
    @(posedge clk_i);
    while (!result_ready) begin
      @(posedge clk_i);
    end
    #1;
  endtask

  task automatic send_handoff(input string line);
    handoff_t h;
    int unsigned channel, generation, cn0;
    logic [47:0] handoff_time;
    logic [53:0] toa;
    logic [31:0] freq, rate;
    void'($sscanf(
        line,
        "handoff %h %h %h %h %h %h %h",
        channel,
        generation,
        handoff_time,
        toa,
        freq,
        rate,
        cn0
    ));
    h.channel = channel_t'(channel);
    h.generation = generation_t'(generation);
    h.handoff_time = handoff_time;
    h.toa = toa;
    h.freq = freq;
    h.rate = rate;
    h.cn0 = 16'(cn0);
    @(negedge clk_i);
    handoff = h;
    handoff_valid = 1'b1;
    @(posedge clk_i);
    while (!handoff_ready) begin
      @(posedge clk_i);
    end
    @(negedge clk_i);
    handoff_valid = 1'b0;
  endtask

  task automatic pulse_reset(input int cycles);
    @(negedge clk_i);
    rst_ni = 1'b0;
    chan_cfg = '0;
    cfg_pending = '0;
    drop_segment();

    // Offer a result and a hand-off that reset must refuse
    result_valid  = 1'b1;
    handoff_valid = 1'b1;
    repeat (cycles) @(negedge clk_i);
    result_valid  = 1'b0;
    handoff_valid = 1'b0;

    // Release between edges so that the next command lands in the first cycle
    @(posedge clk_i);
    #1 rst_ni = 1'b1;
    just_reset = 1'b1;
  endtask

  string folder;

  // Wait for the next abort of a channel
  task automatic abort_wait(input int c, input longint limit);
    longint since;
    since = cycle;
    while (abort_count[c] <= abort_used[c] && cycle - since <= limit) begin
      @(posedge clk_i);
      #1;
    end
    if (abort_count[c] <= abort_used[c]) begin
      errors++;
      $error("tracking %s: no abort of channel %0d within %0d cycles", test_name, c, limit);
    end else begin
      abort_used[c]++;
      $display("tracking %s: abort of channel %0d %0d cycles after the wait began", test_name, c,
               abort_cycle[c] - since);
    end
  endtask

  // Wait for a record of a channel with a given sequence number
  task automatic record_wait(input int c, input longint seq, input longint limit);
    longint since;
    since = cycle;
    while (last_record_seq[c] != seq && cycle - since <= limit) begin
      @(posedge clk_i);
      #1;
    end
    if (last_record_seq[c] != seq) begin
      errors++;
      $error("tracking %s: no record %0d of channel %0d within %0d cycles", test_name, seq, c,
             limit);
    end else begin
      $display("tracking %s: record %0d of channel %0d %0d cycles after the wait began",
               test_name, seq, c, last_record_cycle[c] - since);
    end
  endtask

  // Wait for a channel's generation to reach a value
  task automatic generation_wait(input int c, input int value, input longint limit);
    longint since;
    since = cycle;
    while (int'(chan_generation[c]) != value && cycle - since <= limit) begin
      @(posedge clk_i);
      #1;
    end
    if (int'(chan_generation[c]) != value) begin
      errors++;
      $error("tracking %s: generation of channel %0d is %0d, not %0d, %0d cycles on", test_name,
             c, chan_generation[c], value, limit);
    end else begin
      $display("tracking %s: generation %0d of channel %0d after %0d cycles", test_name, value, c,
               cycle - since);
    end
  endtask

  // Compare a value seen by the testbench with the test's expectation
  function automatic void expect_value(input string what, input longint seen,
                                       input longint least, input longint most);
    if (seen < least || seen > most) begin
      errors++;
      if (least == most) begin
        $error("tracking %s: %s is %0d, expected %0d", test_name, what, seen, least);
      end else begin
        $error("tracking %s: %s is %0d, expected %0d to %0d", test_name, what, seen, least, most);
      end
    end else begin
      $display("tracking %s: %s is %0d", test_name, what, seen);
    end
  endfunction

  initial begin
    int    fd;
    string line;
    string command;
    int unsigned value;
    if (!$value$plusargs("test=%s", test_name)) begin
      test_name = "warm_ramp";
    end
    if (!$value$plusargs("cases=%s", folder)) begin
      folder = "build/track/cases";
    end
    folder = {folder, CARRIER_PHASE_EN ? "/phase" : "/nophase"};
    segment = 0;
    checked = 0;
    errors = 0;
    dropped = 0;
    longest_run = 0;
    longest_wait = 0;
    late_updates = 0;
    queue_longest = 0;
    queue_drops = 0;
    strict = 1'b0;
    beside = 0;
    overruns = 0;
    overruns_allowed = 0;
    timed_stops = 0;
    timed_beside = 0;
    longest_stop = 0;
    for (int k = 0; k < NUM_CLIENTS; k++) begin
      queue_service[k] = DEFAULT_SERVICE;
      queue_frozen[k] = 1'b0;
      queue_head_since[k] = 0;
    end
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      last_record_cycle[c] = 0;
      last_record_seq[c] = -1;
      owned_fall[c] = -1;
      abort_count[c] = 0;
      abort_used[c] = 0;
      abort_cycle[c] = -1;
      stop_record[c] = -1;
      stop_timed[c] = 1'b0;
      generation_cycle[c] = -1;
      stop_since[c] = -1;
      handoff_taken[c] = -1;
      handoff_wait[c] = -1;
      handoff_answer[c] = -1;
    end
    check_epochs = 1'b0;
    cycle = 0;
    now_cycle = 0;
    just_reset = 1'b0;
    now = '0;
    chan_cfg = '0;
    chan_owner = '0;
    shadow = '0;
    shadow_owner = '0;
    cfg_pending = '0;
    carrier_freq = '0;
    result_valid = 1'b0;
    result = '0;
    handoff_valid = 1'b0;
    handoff = '0;
    rst_ni = 1'b1;
    load_expected({folder, "/", test_name, ".exp"});
    fd = $fopen({folder, "/", test_name, ".stim"}, "r");
    if (fd == 0) begin
      $fatal(1, "cannot open stimulus of %s", test_name);
    end
    $display("tracking %s: start, carrier phase %0d, cases in %s", test_name, CARRIER_PHASE_EN,
             folder);

    // Assert reset after time 0, because a simulator that starts rst_ni at a random 0
    // sees no falling edge and leaves the bank's random state up to the first clock
    #1 rst_ni = 1'b0;
    repeat (4) @(negedge clk_i);
    rst_ni = 1'b1;
    while ($fgets(
        line, fd
    ) > 0) begin
      void'($sscanf(line, "%s", command));
      if (command != "result" && result_valid) begin
        result_valid = 1'b0;
      end
      case (command)
        "cfg": write_cfg(line);
        "enable": begin
          int unsigned channel;
          void'($sscanf(line, "enable %h %h", channel, value));
          @(negedge clk_i);
          chan_cfg[channel].enable = value[0];
        end
        "carrier": begin
          void'($sscanf(line, "carrier %h", value));
          carrier_freq = value;
        end
        "now": begin
          logic [47:0] t;
          void'($sscanf(line, "now %h", t));
          now = t;
          now_cycle = cycle;
        end
        "epochs": begin
          void'($sscanf(line, "epochs %h", value));
          check_epochs = value[0];
          $display("tracking %s: update epochs checked against the cycle count %0d", test_name,
                   value);
        end
        "ctrl": begin
          int unsigned channel;
          int unsigned warm;
          void'($sscanf(line, "ctrl %h %h %h", channel, value, warm));
          @(negedge clk_i);
          chan_cfg[channel].enable = value[0];
          chan_cfg[channel].warm = warm[0];
        end
        "queue": begin
          int unsigned client;
          void'($sscanf(line, "queue %h %h", client, value));
          @(negedge clk_i);
          queue_service[client] = int'(value);
          $display("tracking %s: queue of client %0d holds its head record for %0d cycles",
                   test_name, client, value);
        end
        "freeze": begin
          void'($sscanf(line, "freeze %h", value));
          @(negedge clk_i);
          queue_frozen[value] = 1'b1;
          $display("tracking %s: queue of client %0d stalls", test_name, value);
        end
        "release": begin
          int unsigned client;
          void'($sscanf(line, "release %h %h", client, value));
          @(negedge clk_i);
          queue_frozen[client] = 1'b0;
          queue_service[client] = int'(value);
          queue_head_since[client] = cycle;
          $display("tracking %s: queue of client %0d, %0d records, goes on at %0d cycles a record",
                   test_name, client, queue_channel[client].size(), value);
        end
        "strict": begin
          void'($sscanf(line, "strict %h", value));
          strict = value[0];
          $display("tracking %s: no record may enter beside a queued record of its channel",
                   test_name);
        end
        "longest": begin
          void'($sscanf(line, "longest %h", value));
          expect_value("longest record queue", queue_longest, value, value);
        end
        "overruns": begin
          void'($sscanf(line, "overruns %h", value));
          expect_value("count of records whose holds ran out", overruns, value, value);
          overruns_allowed = int'(value);
        end
        "abortwait": begin
          int unsigned channel;
          void'($sscanf(line, "abortwait %h %h", channel, value));
          abort_wait(channel, value);
        end
        "abortlag": begin
          int unsigned channel;
          void'($sscanf(line, "abortlag %h %h", channel, value));
          expect_value($sformatf("lag of the abort of channel %0d after its record left", channel),
                       abort_cycle[channel] - owned_fall[channel], 1, value);
        end
        "stoptime": begin
          int unsigned channel;
          int unsigned least;
          longint      taken;
          void'($sscanf(line, "stoptime %h %h %h", channel, least, value));
          taken = abort_cycle[channel] - longint'(ANSWER_CYCLES);
          expect_value($sformatf("time from the last record of channel %0d to its stop",
                                 channel), taken - stop_record[channel], least, value);
          expect_value($sformatf("time from the stop of channel %0d to its generation change",
                                 channel), generation_cycle[channel] - taken, 1, ANSWER_CYCLES);
        end
        "timedstops": begin
          void'($sscanf(line, "timedstops %h", value));
          expect_value("count of stops taken on RECORD_WAIT with the bit high", timed_stops,
                       value, value);
        end
        "timedbeside": begin
          void'($sscanf(line, "timedbeside %h", value));
          expect_value("count of aborted records beside their channel's record", timed_beside,
                       value, value);
        end
        "recordwait": begin
          int unsigned channel;
          int unsigned seq;
          void'($sscanf(line, "recordwait %h %h %h", channel, seq, value));
          record_wait(channel, seq, value);
        end
        "generation": begin
          int unsigned channel;
          int unsigned generation;
          void'($sscanf(line, "generation %h %h %h", channel, generation, value));
          generation_wait(channel, generation, value);
        end
        "generationis": begin
          int unsigned channel;
          void'($sscanf(line, "generationis %h %h", channel, value));
          expect_value($sformatf("generation of channel %0d", channel), chan_generation[channel],
                       value, value);
        end
        "queued": begin
          int unsigned client;
          int unsigned channel;
          void'($sscanf(line, "queued %h %h %h", client, channel, value));
          expect_value($sformatf("queued bit of channel %0d for client %0d", channel, client),
                       record_queued[client][channel], value, value);
        end
        "busy": begin
          int unsigned channel;
          void'($sscanf(line, "busy %h %h", channel, value));
          expect_value($sformatf("busy flag of channel %0d", channel), chan_busy[channel], value,
                       value);
        end
        "handoffcheck": begin
          int unsigned channel;
          int unsigned least;
          int unsigned most;
          void'($sscanf(line, "handoffcheck %h %h %h %h", channel, least, most, value));
          $display("tracking %s: hand-off of channel %0d taken at cycle %0d", test_name, channel,
                   handoff_taken[channel]);
          expect_value($sformatf("wait of the hand-off of channel %0d", channel),
                       handoff_wait[channel], least, most);
          expect_value($sformatf("answer of the hand-off of channel %0d after it was taken",
                                 channel), handoff_answer[channel], value, value);
        end
        "wait": begin
          void'($sscanf(line, "wait %h", value));
          repeat (value) @(posedge clk_i);
        end
        "result": send_result(line);
        "handoff": send_handoff(line);
        "reset": begin
          void'($sscanf(line, "reset %h", value));
          $display("tracking %s: reset after %0d checks", test_name, checked);
          pulse_reset(int'(value));
        end
        "end": break;
        default: $fatal(1, "unknown command %s", command);
      endcase
    end
    $fclose(fd);
    repeat (2000) @(posedge clk_i);
    foreach (expected[name]) begin
      if (expected[name].size() != 0) begin
        errors += expected[name].size();
        $error("%s: %0d expected outputs missing, first %s", name, expected[name].size(),
               expected[name][0]);
      end
    end
    $display("tracking %s: %0d outputs checked, %0d dropped by reset, %0d errors", test_name,
             checked, dropped, errors);
    $display("tracking %s: longest run of results in consecutive cycles %0d", test_name,
             longest_run);
    $display("tracking %s: longest wait of a result %0d cycles, %0d late updates", test_name,
             longest_wait, late_updates);
    $display("tracking %s: longest record queue %0d, %0d records met a full queue", test_name,
             queue_longest, queue_drops);
    $display("tracking %s: %0d records entered beside a queued record of their channel, %0d after their holds ran out",
             test_name, beside, overruns);
    $display("tracking %s: longest stop %0d cycles, %0d stops on RECORD_WAIT", test_name,
             longest_stop, timed_stops);
    if (overruns > overruns_allowed) begin
      errors++;
      $error("tracking %s: %0d records after holds that ran out, which the test's queues never allow",
             test_name, overruns - overruns_allowed);
    end
    if (errors != 0) begin
      $error("tracking %s: outputs differ from the model", test_name);
    end
    $display("%s: %0d passed, %0d failed", test_name, checked - errors, errors);
    $finish;
  end

  initial begin
    repeat (TIMEOUT_CYCLES) @(posedge clk_i);
    $fatal(1, "tracking %s: time-out", test_name);
  end

endmodule
