// Window capture, window memory and buffer pool unit testbench

`timescale 1ns / 1ps

module ctr_window_tb;
  import ctr_pkg::*;

  parameter bit COMBINE_EN = 1'b1;
  parameter bit CARRIER_PHASE_EN = 1'b1;

  localparam longint unsigned TIME_MASK = (64'd1 << TIME_W) - 1;
  localparam longint unsigned GROUP_DELAY = 150;
  localparam int unsigned READ_LATENCY = 2;
  localparam int unsigned RESERVE_LATENCY = 5;
  localparam int unsigned MAX_COUNT = COMBINE_EN ? MAX_BURSTS : 1;

  logic clk;
  logic rst_n;

  // Design ports
  logic trk_open_valid;
  logic trk_open_ready;
  window_desc_t trk_open;
  logic acq_open_valid;
  logic acq_open_ready;
  window_desc_t acq_open;
  logic abort_valid;
  slot_t abort_slot;
  logic [NUM_SLOTS-1:0] slot_settled;
  logic [NUM_LANES-1:0] dec_valid;
  dec_sample_t [NUM_LANES-1:0] dec;
  logic wr_valid;
  logic wr_ready;
  wmem_addr_t wr_addr;
  wmem_data_t wr_data;
  logic trk_close_valid;
  logic trk_close_ready;
  close_event_t trk_close;
  logic snap_close_valid;
  logic snap_close_ready;
  close_event_t snap_close;
  logic corr_rd_valid;
  logic corr_rd_ready;
  wmem_addr_t corr_rd_addr;
  logic corr_rd_data_valid;
  wmem_data_t corr_rd_data;
  logic eng_rd_valid;
  logic eng_rd_ready;
  wmem_addr_t eng_rd_addr;
  logic eng_rd_data_valid;
  wmem_data_t eng_rd_data;
  logic [NUM_CLIENTS-1:0][6:0] quota;
  logic [NUM_CLIENTS-1:0][6:0] in_use;
  logic reserve_valid;
  client_t reserve_client;
  logic [2:0] reserve_count;
  logic reserve_done;
  logic reserve_granted;
  buffer_t [MAX_BURSTS-1:0] reserve_buffers;
  logic free_valid;
  buffer_t free_buffer;

  ctr_wcapture u_wcapture (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .trk_open_valid_i  (trk_open_valid),
      .trk_open_ready_o  (trk_open_ready),
      .trk_open_i        (trk_open),
      .acq_open_valid_i  (acq_open_valid),
      .acq_open_ready_o  (acq_open_ready),
      .acq_open_i        (acq_open),
      .abort_valid_i     (abort_valid),
      .abort_slot_i      (abort_slot),
      .slot_settled_i    (slot_settled),
      .dec_valid_i       (dec_valid),
      .dec_i             (dec),
      .wr_valid_o        (wr_valid),
      .wr_ready_i        (wr_ready),
      .wr_addr_o         (wr_addr),
      .wr_data_o         (wr_data),
      .trk_close_valid_o (trk_close_valid),
      .trk_close_ready_i (trk_close_ready),
      .trk_close_o       (trk_close),
      .snap_close_valid_o(snap_close_valid),
      .snap_close_ready_i(snap_close_ready),
      .snap_close_o      (snap_close)
  );

  ctr_wmem u_wmem (
      .clk_i               (clk),
      .rst_ni              (rst_n),
      .wr_valid_i          (wr_valid),
      .wr_ready_o          (wr_ready),
      .wr_addr_i           (wr_addr),
      .wr_data_i           (wr_data),
      .corr_rd_valid_i     (corr_rd_valid),
      .corr_rd_ready_o     (corr_rd_ready),
      .corr_rd_addr_i      (corr_rd_addr),
      .corr_rd_data_valid_o(corr_rd_data_valid),
      .corr_rd_data_o      (corr_rd_data),
      .eng_rd_valid_i      (eng_rd_valid),
      .eng_rd_ready_o      (eng_rd_ready),
      .eng_rd_addr_i       (eng_rd_addr),
      .eng_rd_data_valid_o (eng_rd_data_valid),
      .eng_rd_data_o       (eng_rd_data)
  );

  ctr_bufpool #(
      .COMBINE_EN(COMBINE_EN)
  ) u_bufpool (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .quota_i          (quota),
      .in_use_o         (in_use),
      .reserve_valid_i  (reserve_valid),
      .reserve_client_i (reserve_client),
      .reserve_count_i  (reserve_count),
      .reserve_done_o   (reserve_done),
      .reserve_granted_o(reserve_granted),
      .reserve_buffers_o(reserve_buffers),
      .free_valid_i     (free_valid),
      .free_buffer_i    (free_buffer)
  );

  // Clock
  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // Stop a run that hangs
  initial begin
    wait (cycle == 4_000_000);
    $error("watchdog: test still running after %0d cycles", cycle);
    $finish;
  end

  // Results
  int unsigned checks;
  int unsigned failures;
  longint unsigned cycle;

  function automatic void check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      failures++;
      $error("check failed at cycle %0d: %s", cycle, what);
    end
  endfunction

  // Modular time
  function automatic longint unsigned wrap(input longint unsigned value);
    return value & TIME_MASK;
  endfunction

  function automatic bit reached(input longint unsigned a, input longint unsigned b);
    return ((wrap(a - b) >> (TIME_W - 1)) & 1) == 0;
  endfunction

  function automatic bit key_before(input longint unsigned time_a, input int slot_a,
                                    input longint unsigned time_b, input int slot_b);
    if (time_a == time_b) begin
      return slot_a < slot_b;
    end
    return !reached(time_a, time_b);
  endfunction

  // Channelizer stand-in

  longint unsigned now_time;
  int unsigned decim[NUM_SLOTS];
  int unsigned decim_phase[NUM_SLOTS];
  dec_sample_t lane_queue[NUM_LANES][$];
  longint unsigned lane_due[NUM_LANES][$];
  int unsigned lane_skew_max;
  int unsigned lane_stall_percent;
  int unsigned stream_gap_percent;
  bit stream_run;
  int unsigned frame_phase;

  function automatic dec_sample_t make_output(input int slot, input longint unsigned sample_time);
    dec_sample_t out;
    out.slot = slot_t'(slot);
    out.sample.i = 16'($urandom);
    out.sample.q = 16'($urandom);
    out.stamp = sample_time_t'(wrap(sample_time - GROUP_DELAY));
    out.nco.sample_time = sample_time_t'(sample_time);
    out.nco.phase = $urandom;
    out.nco.cycles = $urandom;
    out.nco.freq = $urandom;
    out.nco.rate = $urandom;
    return out;
  endfunction

  // Emit the outputs of one input sample, each lane in its own random order
  task automatic emit_frame();
    int slots[NUM_LANES][$];
    longint unsigned due;
    now_time = wrap(now_time + 1);
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      if ((now_time + decim_phase[slot]) % decim[slot] == 0) begin
        slots[slot/SLOTS_PER_LANE].push_back(slot);
      end
    end
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      slots[lane].shuffle();
      due = cycle + $urandom_range(0, lane_skew_max);
      for (int k = 0; k < slots[lane].size(); k++) begin
        lane_queue[lane].push_back(make_output(slots[lane][k], now_time));
        lane_due[lane].push_back(due);
      end
    end
  endtask

  always @(negedge clk) begin
    if (!rst_n) begin
      dec_valid <= '0;
    end else begin
      if (frame_phase == 0 && stream_run && $urandom_range(0, 99) >= stream_gap_percent) begin
        emit_frame();
      end
      frame_phase = (frame_phase + 1) % CYCLES_PER_SAMPLE;
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        if (lane_queue[lane].size() != 0 && lane_due[lane][0] <= cycle && $urandom_range(
                0, 99
            ) >= lane_stall_percent) begin
          dec_valid[lane] <= 1'b1;
          dec[lane] <= lane_queue[lane].pop_front();
          void'(lane_due[lane].pop_front());
        end else begin
          dec_valid[lane] <= 1'b0;
          dec[lane] <= 'x;
        end
      end
    end
  end

  // Capture model

  typedef struct {
    bit armed;
    bit closing;
    window_desc_t desc;
    int unsigned count;
    close_event_t close;
  } model_slot_t;

  typedef struct {
    wmem_addr_t addr;
    wmem_data_t data;
  } word_t;

  model_slot_t model[NUM_SLOTS];
  int unsigned stable_words[NUM_BUFFERS];
  longint unsigned lane_time[NUM_LANES];
  word_t expected_writes[NUM_LANES][$];
  wmem_data_t image[int];
  bit active;
  int unsigned trk_delivered;
  int unsigned snap_delivered;
  int unsigned equal_time_pairs;
  int unsigned snap_equal_pairs;
  int unsigned aborted_delivered;
  int unsigned unsettled_delivered;
  int unsigned empty_delivered;
  longint unsigned last_trk_time;
  int last_trk_slot;
  bit last_trk_valid;
  longint unsigned last_snap_time;
  int last_snap_slot;
  bit last_snap_valid;

  function automatic int unsigned buffer_base(input buffer_t buffer);
    return int'(buffer) * BUFFER_WORDS;
  endfunction

  function automatic bit slot_free(input int slot);
    return !model[slot].armed && !model[slot].closing;
  endfunction

  function automatic void model_close(input int slot, input bit aborted,
                                      input longint unsigned close_time);
    model[slot].armed = 1'b0;
    model[slot].closing = 1'b1;
    model[slot].close.window = model[slot].desc;
    model[slot].close.aborted = aborted;
    model[slot].close.close_time = sample_time_t'(close_time);
  endfunction

  function automatic void model_reset();
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      model[slot].armed   = 1'b0;
      model[slot].closing = 1'b0;
      model[slot].count   = 0;
    end
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      lane_time[lane] = 0;
      expected_writes[lane].delete();
    end
    last_trk_valid  = 1'b0;
    last_snap_valid = 1'b0;
  endfunction

  function automatic void model_abort(input int slot);
    if (model[slot].armed) begin
      model_close(slot, 1'b1, lane_time[slot/SLOTS_PER_LANE]);
    end
  endfunction

  function automatic void model_open(input window_desc_t desc);
    int slot = int'(desc.slot);
    model[slot].armed = 1'b1;
    stable_words[desc.buffer] = 0;
    model[slot].desc = desc;
    model[slot].count = 0;
    model[slot].close = '0;
  endfunction

  function automatic void model_sample(input int lane, input dec_sample_t sample,
                                       input bit settled);
    int slot = int'(sample.slot);
    int unsigned k;
    int unsigned addr;
    lane_time[lane] = sample.nco.sample_time;
    if (!model[slot].armed) begin
      return;
    end
    if (model[slot].count == 0 && !reached(sample.stamp, model[slot].desc.start)) begin
      return;
    end
    k = model[slot].count;
    if (k == 0) begin
      model[slot].close.first_time = sample.stamp;
      model[slot].close.nco = sample.nco;
      model[slot].close.unsettled = !settled;
    end
    if (model[slot].desc.kind != WIN_EMPTY) begin
      addr = buffer_base(model[slot].desc.buffer) + k / 2;
      if (k % 2 == 0) begin
        image[addr] = {32'h0, sample.sample};
      end else begin
        image[addr][63:32] = sample.sample;
      end
      if (k % 2 == 1 || k + 1 == model[slot].desc.length) begin
        expected_writes[lane].push_back('{wmem_addr_t'(addr), image[addr]});
      end
    end
    model[slot].count = k + 1;
    if (k + 1 == model[slot].desc.length) begin
      model_close(slot, 1'b0, sample.nco.sample_time);
    end
  endfunction

  // Check a delivered close against the model and the order rule
  function automatic void model_deliver(input close_event_t event_seen, input bit snapshot);
    int slot = int'(event_seen.window.slot);
    longint unsigned seen_time = event_seen.close_time;
    check(model[slot].closing, $sformatf("close of slot %0d without a closed window", slot));
    check(
        event_seen == model[slot].close, $sformatf(
        "close event of slot %0d differs: seen %p expected %p", slot, event_seen, model[slot].close
        ));
    for (int other = 0; other < NUM_SLOTS; other++) begin
      if (other != slot && model[other].closing && ((other >= FIRST_ACQ_SLOT) == snapshot)) begin
        check(!key_before(model[other].close.close_time, other, seen_time, slot), $sformatf(
              "slot %0d left before slot %0d", slot, other));
      end
    end
    if (snapshot) begin
      if (last_snap_valid) begin
        check(key_before(last_snap_time, last_snap_slot, seen_time, slot), "snapshot close order");
        if (last_snap_time == seen_time) begin
          snap_equal_pairs++;
        end
      end
      last_snap_valid = 1'b1;
      last_snap_time  = seen_time;
      last_snap_slot  = slot;
      snap_delivered++;
    end else begin
      if (last_trk_valid) begin
        check(key_before(last_trk_time, last_trk_slot, seen_time, slot), "tracking close order");
        if (last_trk_time == seen_time) begin
          equal_time_pairs++;
        end
      end
      last_trk_valid = 1'b1;
      last_trk_time  = seen_time;
      last_trk_slot  = slot;
      trk_delivered++;
    end
    if (event_seen.aborted) begin
      aborted_delivered++;
    end
    if (event_seen.unsettled) begin
      unsettled_delivered++;
    end
    if (event_seen.window.kind == WIN_EMPTY) begin
      empty_delivered++;
    end
    model[slot].closing = 1'b0;
  endfunction

  // Correlator and engine readers

  word_t corr_jobs[$];
  word_t corr_returns[$];
  longint unsigned corr_due[$];
  word_t eng_jobs[$];
  word_t eng_returns[$];
  longint unsigned eng_due[$];
  int unsigned corr_words;
  int unsigned eng_words;
  int unsigned contention_cycles;
  int unsigned reader_idle_percent;
  int unsigned reads_pending[NUM_BUFFERS];
  bit corr_fired;
  bit eng_fired;
  int unsigned snapshots_running;

  // Queue the words of a closed window for reading
  task automatic queue_window_read(input close_event_t event_seen, input bit engine);
    int unsigned base = buffer_base(event_seen.window.buffer);
    int unsigned words = (int'(event_seen.window.length) + 1) / 2;
    for (int unsigned word = 0; word < words; word++) begin
      word_t entry;
      entry.addr = wmem_addr_t'(base + word);
      entry.data = image[base+word];
      reads_pending[event_seen.window.buffer]++;
      if (engine) begin
        eng_jobs.push_back(entry);
      end else begin
        corr_jobs.push_back(entry);
      end
    end
  endtask

  always @(negedge clk) begin
    if (!rst_n) begin
      corr_rd_valid <= 1'b0;
      eng_rd_valid  <= 1'b0;
    end else begin
      if (!corr_rd_valid || corr_fired) begin
        if (corr_jobs.size() != 0 && $urandom_range(0, 99) >= reader_idle_percent) begin
          corr_rd_valid <= 1'b1;
          corr_rd_addr  <= corr_jobs[0].addr;
        end else begin
          corr_rd_valid <= 1'b0;
        end
      end
      if (!eng_rd_valid || eng_fired) begin
        if (eng_jobs.size() != 0 && $urandom_range(0, 99) >= reader_idle_percent) begin
          eng_rd_valid <= 1'b1;
          eng_rd_addr  <= eng_jobs[0].addr;
        end else begin
          eng_rd_valid <= 1'b0;
        end
      end
    end
  end

  // Pool model

  bit pool_free[NUM_POOL_BUFFERS];
  client_t pool_owner[NUM_POOL_BUFFERS];
  int unsigned pool_in_use[NUM_CLIENTS];
  bit pending_valid;
  longint unsigned pending_cycle;
  client_t pending_client;
  int unsigned pending_count;
  bit pending_snapshot[NUM_POOL_BUFFERS];
  bit pending_granted;
  buffer_t pending_buffers[MAX_BURSTS];
  int unsigned grants;
  int unsigned refusals;

  function automatic void pool_reset();
    for (int index = 0; index < NUM_POOL_BUFFERS; index++) begin
      pool_free[index]  = 1'b1;
      pool_owner[index] = '0;
    end
    for (int client = 0; client < NUM_CLIENTS; client++) begin
      pool_in_use[client] = 0;
    end
    pending_valid = 1'b0;
  endfunction

  // Run the pool model for the cycle ending at this edge
  function automatic void pool_cycle();
    int found;
    for (int client = 0; client < NUM_CLIENTS; client++) begin
      check(in_use[client] == 7'(pool_in_use[client]), $sformatf(
            "in_use of client %0d is %0d, expected %0d", client, in_use[client], pool_in_use[client]
            ));
    end
    if (pending_valid && cycle == pending_cycle + 1) begin
      pending_snapshot = pool_free;
    end
    if (pending_valid && cycle == pending_cycle + 4) begin
      found = 0;
      for (int k = 0; k < MAX_BURSTS; k++) begin
        pending_buffers[k] = '0;
      end
      for (int index = 0; index < NUM_POOL_BUFFERS && found < int'(pending_count); index++) begin
        if (pending_snapshot[index]) begin
          pending_buffers[found] = buffer_t'(NUM_TRACK_BUFFERS + index);
          found++;
        end
      end
      pending_granted = pending_count >= 1 && pending_count <= MAX_COUNT &&
          found == int'(pending_count) &&
          pool_in_use[pending_client] + pending_count <= int'(quota[pending_client]);
      if (pending_granted) begin
        for (int k = 0; k < int'(pending_count); k++) begin
          pool_free[int'(pending_buffers[k])-NUM_TRACK_BUFFERS]  = 1'b0;
          pool_owner[int'(pending_buffers[k])-NUM_TRACK_BUFFERS] = pending_client;
        end
        pool_in_use[pending_client] += pending_count;
      end else begin
        for (int k = 0; k < MAX_BURSTS; k++) begin
          pending_buffers[k] = '0;
        end
      end
    end
    if (pending_valid && cycle == pending_cycle + RESERVE_LATENCY) begin
      check(reserve_done, "reserve_done at the fixed latency");
      check(reserve_granted == pending_granted, $sformatf(
            "reservation of %0d for client %0d: granted %0b, expected %0b",
            pending_count,
            pending_client,
            reserve_granted,
            pending_granted
            ));
      for (int k = 0; k < MAX_BURSTS; k++) begin
        check(reserve_buffers[k] == pending_buffers[k], $sformatf(
              "reserved buffer %0d is %0d, expected %0d", k, reserve_buffers[k], pending_buffers[k]
              ));
      end
      if (pending_granted) begin
        grants++;
      end else begin
        refusals++;
      end
      pending_valid = 1'b0;
    end else begin
      check(!reserve_done, "reserve_done only at the fixed latency");
    end
    if (reserve_valid) begin
      pending_valid  = 1'b1;
      pending_cycle  = cycle;
      pending_client = reserve_client;
      pending_count  = reserve_count;
    end
    if (free_valid) begin
      int index = int'(free_buffer) - NUM_TRACK_BUFFERS;
      if (!pool_free[index]) begin
        pool_free[index] = 1'b1;
        pool_in_use[pool_owner[index]]--;
      end
    end
  endfunction

  // Per-cycle checks and model steps

  always @(posedge clk) begin
    cycle++;
    if (!rst_n) begin
      check(!trk_open_ready && !acq_open_ready && !wr_ready && !corr_rd_ready && !eng_rd_ready,
            "no ready in reset");
      check(
          !trk_close_valid && !snap_close_valid && !wr_valid && !reserve_done &&
            !corr_rd_data_valid && !eng_rd_data_valid,
          "no valid in reset");
      active = 1'b0;
      model_reset();
      pool_reset();
      corr_returns.delete();
      corr_due.delete();
      eng_returns.delete();
      eng_due.delete();
      for (int buffer = 0; buffer < NUM_BUFFERS; buffer++) begin
        reads_pending[buffer] = 0;
      end
    end else begin
      // Check port priority
      check(wr_ready == active, "capture ready");
      check(corr_rd_ready == (active && !wr_valid), "correlator ready follows priority");
      check(eng_rd_ready == (active && !wr_valid && !corr_rd_valid),
            "engine ready follows priority");
      if (wr_valid && corr_rd_valid && eng_rd_valid) begin
        contention_cycles++;
      end

      // Check the capture writes in lane order
      if (wr_valid && wr_ready) begin
        automatic bit matched = 1'b0;
        for (int lane = 0; lane < NUM_LANES && !matched; lane++) begin
          if (expected_writes[lane].size() != 0 && expected_writes[lane][0].addr == wr_addr &&
              expected_writes[lane][0].data == wr_data) begin
            void'(expected_writes[lane].pop_front());
            matched = 1'b1;
          end
        end
        check(matched, $sformatf("unexpected capture write %h to %0d", wr_data, wr_addr));
      end

      // Check read returns at the fixed latency
      if (corr_due.size() != 0 && corr_due[0] == cycle) begin
        check(corr_rd_data_valid, "correlator data at the fixed latency");
        check(corr_rd_data == corr_returns[0].data, $sformatf(
              "correlator read of %0d: %h, expected %h",
              corr_returns[0].addr,
              corr_rd_data,
              corr_returns[0].data
              ));
        reads_pending[int'(corr_returns[0].addr)/BUFFER_WORDS]--;
        void'(corr_due.pop_front());
        void'(corr_returns.pop_front());
        corr_words++;
      end else begin
        check(!corr_rd_data_valid, "no correlator data without a read");
      end
      if (eng_due.size() != 0 && eng_due[0] == cycle) begin
        check(eng_rd_data_valid, "engine data at the fixed latency");
        check(eng_rd_data == eng_returns[0].data, $sformatf(
              "engine read of %0d: %h, expected %h",
              eng_returns[0].addr,
              eng_rd_data,
              eng_returns[0].data
              ));
        reads_pending[int'(eng_returns[0].addr)/BUFFER_WORDS]--;
        void'(eng_due.pop_front());
        void'(eng_returns.pop_front());
        eng_words++;
      end else begin
        check(!eng_rd_data_valid, "no engine data without a read");
      end
      corr_fired = corr_rd_valid && corr_rd_ready;
      eng_fired  = eng_rd_valid && eng_rd_ready;
      if (corr_rd_valid && corr_rd_ready) begin
        corr_returns.push_back(corr_jobs.pop_front());
        corr_due.push_back(cycle + READ_LATENCY);
      end
      if (eng_rd_valid && eng_rd_ready) begin
        eng_returns.push_back(eng_jobs.pop_front());
        eng_due.push_back(cycle + READ_LATENCY);
      end

      // Check open readiness, then step the capture model
      if (trk_open_valid) begin
        check(trk_open_ready == (active && trk_open.slot < NUM_CHANNELS && slot_free(
              int'(trk_open.slot))), "tracking open ready");
      end
      if (acq_open_valid) begin
        check(acq_open_ready == (active && acq_open.slot >= FIRST_ACQ_SLOT && slot_free(
              int'(acq_open.slot))), "snapshot open ready");
      end
      if (abort_valid) begin
        model_abort(int'(abort_slot));
      end
      if (trk_open_valid && trk_open_ready) begin
        model_open(trk_open);
      end
      if (acq_open_valid && acq_open_ready) begin
        model_open(acq_open);
      end
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        if (dec_valid[lane]) begin
          model_sample(lane, dec[lane], slot_settled[dec[lane].slot]);
        end
      end

      // Check delivered closes
      if (trk_close_valid && trk_close_ready) begin
        model_deliver(trk_close, 1'b0);
        if (!trk_close.aborted && trk_close.window.kind == WIN_TRACK) begin
          queue_window_read(trk_close, 1'b0);
          stable_words[trk_close.window.buffer] = (int'(trk_close.window.length) + 1) / 2;
        end
      end
      if (snap_close_valid && snap_close_ready) begin
        model_deliver(snap_close, 1'b1);
        if (!snap_close.aborted) begin
          queue_window_read(snap_close, 1'b1);
          stable_words[snap_close.window.buffer] = (int'(snap_close.window.length) + 1) / 2;
        end
      end

      pool_cycle();
      active = 1'b1;
    end
  end

  // Drivers

  int unsigned close_ready_percent;

  always @(negedge clk) begin
    trk_close_ready  <= ($urandom_range(0, 99) < close_ready_percent);
    snap_close_ready <= ($urandom_range(0, 99) < close_ready_percent);
  end

  function automatic window_desc_t make_desc(input int slot, input window_kind_e kind,
                                             input buffer_t buffer, input int start_offset,
                                             input int unsigned length);
    window_desc_t desc;
    desc = '0;
    desc.slot = slot_t'(slot);
    desc.channel = channel_t'(slot < NUM_CHANNELS ? slot : $urandom_range(0, NUM_CHANNELS - 1));
    desc.client = client_t'($urandom);
    desc.generation = generation_t'($urandom);
    desc.seq = $urandom;
    desc.kind = kind;
    desc.buffer = buffer;
    desc.burst = 2'($urandom);
    desc.start = sample_time_t'(wrap(now_time - GROUP_DELAY + longint'(start_offset)));
    desc.length = window_len_t'(length);
    desc.cfg.preamble = {$urandom, $urandom};
    desc.cfg.preamble_len = 7'($urandom);
    desc.cfg.decim = decim_t'(decim[slot]);
    desc.cfg.offsets = 7'($urandom);
    return desc;
  endfunction

  semaphore trk_open_lock = new(1);
  semaphore acq_open_lock = new(1);
  semaphore pool_lock = new(1);

  task automatic open_window(input window_desc_t desc);
    if (desc.slot < NUM_CHANNELS) begin
      trk_open_lock.get(1);
      @(negedge clk);
      trk_open_valid <= 1'b1;
      trk_open <= desc;
      do begin
        @(posedge clk);
      end while (!(trk_open_valid && trk_open_ready));
      @(negedge clk);
      trk_open_valid <= 1'b0;
      trk_open_lock.put(1);
    end else begin
      acq_open_lock.get(1);
      @(negedge clk);
      acq_open_valid <= 1'b1;
      acq_open <= desc;
      do begin
        @(posedge clk);
      end while (!(acq_open_valid && acq_open_ready));
      @(negedge clk);
      acq_open_valid <= 1'b0;
      acq_open_lock.put(1);
    end
  endtask

  task automatic abort(input int slot);
    @(negedge clk);
    abort_valid <= 1'b1;
    abort_slot  <= slot_t'(slot);
    @(negedge clk);
    abort_valid <= 1'b0;
  endtask

  task automatic reserve(input client_t client, input int unsigned count, output bit granted,
                         output buffer_t buffers[MAX_BURSTS]);
    pool_lock.get(1);
    @(negedge clk);
    reserve_valid  <= 1'b1;
    reserve_client <= client;
    reserve_count  <= 3'(count);
    @(negedge clk);
    reserve_valid <= 1'b0;
    do begin
      @(posedge clk);
    end while (!reserve_done);
    granted = reserve_granted;
    for (int k = 0; k < MAX_BURSTS; k++) begin
      buffers[k] = reserve_buffers[k];
    end
    @(negedge clk);
    pool_lock.put(1);
  endtask

  task automatic free(input buffer_t buffer);
    @(negedge clk);
    free_valid  <= 1'b1;
    free_buffer <= buffer;
    @(negedge clk);
    free_valid <= 1'b0;
  endtask

  task automatic wait_samples(input int unsigned samples);
    longint unsigned target = wrap(now_time + samples);
    while (!reached(
        now_time, target
    )) begin
      @(posedge clk);
    end
  endtask

  task automatic wait_idle(input string phase);
    int unsigned guard = 0;
    bit busy;
    do begin
      @(posedge clk);
      guard++;
      busy = 1'b0;
      for (int slot = 0; slot < NUM_SLOTS; slot++) begin
        busy |= model[slot].armed || model[slot].closing;
      end
      busy |= corr_jobs.size() != 0 || eng_jobs.size() != 0 || corr_due.size() != 0 ||
          eng_due.size() != 0;
    end while (busy && guard < 600_000);
    check(!busy, {phase, ": every window closed, delivered and read back"});
    check(expected_writes[0].size() == 0 && expected_writes[1].size() == 0, $sformatf(
          "%s: every expected capture write seen, %0d and %0d left, first %p %p",
          phase,
          expected_writes[0].size(),
          expected_writes[1].size(),
          expected_writes[0],
          expected_writes[1]
          ));
  endtask

  // Open a window on every listed slot
  task automatic phase_windows(input int slots[$], input window_kind_e kind, input int start_offset,
                               input int unsigned length);
    foreach (slots[k]) begin
      open_window(make_desc(slots[k], kind, buffer_t'(slots[k]), start_offset, length));
    end
  endtask

  // Reserve a snapshot buffer, capture into it, read it back and free it
  task automatic snapshot(input int slot, input client_t client, input int start_offset,
                          input int unsigned length);
    bit granted;
    buffer_t buffers[MAX_BURSTS];
    snapshots_running++;
    reserve(client, 1, granted, buffers);
    check(granted, $sformatf("snapshot buffer for client %0d", client));
    if (granted) begin
      open_window(make_desc(slot, WIN_SNAPSHOT, buffers[0], start_offset, length));
      while (model[slot].armed || model[slot].closing || reads_pending[buffers[0]] != 0) begin
        @(posedge clk);
      end
      free(buffers[0]);
    end
    snapshots_running--;
  endtask

  // Tests

  task automatic set_decimation(input int slot, input int unsigned ratio, input int unsigned phase);
    decim[slot] = ratio;
    decim_phase[slot] = phase;
  endtask

  task automatic test_basic();
    int slots[$] = '{0, 5, 15, 16, 20, 23};
    $display("[%0d] basic windows on both lanes", cycle);
    phase_windows(slots, WIN_TRACK, 40, 9);
    wait_idle("basic");
    phase_windows(slots, WIN_TRACK, -200, 24);
    wait_idle("basic start in the past");
  endtask

  task automatic test_same_sample();
    int slots[$] = '{3, 18, 9, 21};
    int unsigned pairs_before = equal_time_pairs;
    $display("[%0d] closes in the same input sample on both lanes", cycle);
    foreach (slots[k]) begin
      set_decimation(slots[k], 64, 7);
    end
    lane_skew_max = 40;
    for (int round = 0; round < 3; round++) begin
      phase_windows(slots, WIN_TRACK, 100, 6 + round);
      wait_idle("same sample");
    end
    check(equal_time_pairs >= pairs_before + 9, "equal close times delivered in channel order");
    lane_skew_max = 12;
  endtask

  task automatic test_abort();
    $display("[%0d] aborts", cycle);
    open_window(make_desc(7, WIN_TRACK, 7, 0, 30));
    open_window(make_desc(17, WIN_TRACK, 17, 5000, 30));
    open_window(make_desc(2, WIN_TRACK, 2, 0, 8));
    wait_samples(5 * 64);
    abort(7);
    abort(17);
    abort(11);
    wait_idle("abort");
    open_window(make_desc(8, WIN_TRACK, 8, 0, 4));
    abort(8);
    wait_idle("abort right after open");
    fork
      open_window(make_desc(10, WIN_TRACK, 10, 0, 4));
      abort(10);
    join
    wait_idle("abort in the cycle of the open");
    check(model[10].close.aborted == 1'b0, "abort in the cycle of the open is ignored");
    check(aborted_delivered >= 3, "aborted closes delivered");
  endtask

  task automatic test_empty();
    $display("[%0d] empty windows", cycle);
    open_window(make_desc(9, WIN_EMPTY, 9, 0, 13));
    open_window(make_desc(19, WIN_EMPTY, 19, 0, 12));
    open_window(make_desc(1, WIN_TRACK, 1, 0, 13));
    wait_idle("empty");
    check(empty_delivered >= 2, "empty windows delivered");
  endtask

  task automatic test_unsettled();
    $display("[%0d] unsettled windows", cycle);
    slot_settled[4] = 1'b0;
    open_window(make_desc(4, WIN_TRACK, 4, 0, 6));
    wait_samples(2 * decim[4] + 16);
    slot_settled[4] = 1'b1;
    wait_idle("unsettled");
    check(unsettled_delivered >= 1, "unsettled window delivered");
  endtask

  task automatic test_snapshots();
    $display("[%0d] snapshot windows", cycle);
    for (int slot = FIRST_ACQ_SLOT; slot < NUM_SLOTS; slot++) begin
      set_decimation(slot, (slot % 2) ? 64 : 128, 3);
    end
    fork
      snapshot(24, 0, 50, 10);
      snapshot(25, 1, 50, 11);
      snapshot(26, 2, 50, 10);
      snapshot(27, 3, 50, 11);
      snapshot(31, 1, 50, 11);
    join
    wait_idle("snapshot");
    check(snap_equal_pairs >= 3, "equal snapshot close times delivered in slot order");
  endtask

  task automatic test_long_window();
    int slots[$] = '{12, 22};
    $display("[%0d] full-length windows", cycle);
    set_decimation(12, 64, 0);
    set_decimation(22, 64, 32);
    set_decimation(30, 64, 16);
    phase_windows(slots, WIN_TRACK, 0, BUFFER_SAMPLES);
    open_window(make_desc(30, WIN_SNAPSHOT, buffer_t'(NUM_BUFFERS - 1), 0, BUFFER_SAMPLES - 1));
    wait_idle("full length");
  endtask

  // Every slot decimates in the same input sample while both readers stream
  task automatic test_worst_case();
    int unsigned contention_start = contention_cycles;
    int source = -1;
    $display("[%0d] all slots capturing in the same input sample under reads", cycle);
    for (int buffer = NUM_BUFFERS - 1; buffer >= 2 * SLOTS_PER_LANE && source < 0; buffer--) begin
      if (stable_words[buffer] >= 100) begin
        source = buffer;
      end
    end
    check(source >= 0, "a stable buffer to read");
    if (source >= 0) begin
      for (int round = 0; round < 25; round++) begin
        for (int word = 0; word < int'(stable_words[source]); word++) begin
          word_t entry;
          entry.addr = wmem_addr_t'(buffer_base(buffer_t'(source)) + word);
          entry.data = image[buffer_base(buffer_t'(source))+word];
          corr_jobs.push_back(entry);
          eng_jobs.push_back(entry);
          reads_pending[source] += 2;
        end
      end
    end
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      set_decimation(slot, DECIM_MIN, 0);
    end
    reader_idle_percent = 0;
    fork
      for (int slot = 0; slot < NUM_CHANNELS; slot++) begin
        open_window(make_desc(slot, WIN_TRACK, buffer_t'(slot), 64, 41));
      end
      for (int slot = FIRST_ACQ_SLOT; slot < NUM_SLOTS; slot++) begin
        fork
          automatic int fork_slot = slot;
          snapshot(fork_slot, client_t'(slot % NUM_CLIENTS), 64, 40);
        join_none
      end
    join
    wait (snapshots_running == 0);
    wait_idle("worst case");
    reader_idle_percent = 10;
    check(contention_cycles > contention_start + 10, "capture writes meet both readers");
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      set_decimation(slot, 64 + 16 * (slot % 4), slot);
    end
  endtask

  task automatic test_pool();
    bit granted;
    buffer_t buffers[MAX_BURSTS];
    int unsigned before_grants = grants;
    int unsigned before_refusals = refusals;
    $display("[%0d] buffer pool quotas", cycle);
    quota = '{7'd16, 7'd16, 7'd4, 7'd8};
    @(negedge clk);

    // Fill a quota, then go past it
    reserve(1, MAX_COUNT == 1 ? 1 : 3, granted, buffers);
    reserve(1, MAX_COUNT == 1 ? 1 : 2, granted, buffers);
    reserve(1, 1, granted, buffers);
    reserve(1, 1, granted, buffers);
    reserve(1, 1, granted, buffers);

    // Free a buffer of client 1 and take it again
    free(buffer_t'(NUM_TRACK_BUFFERS + 1));
    reserve(1, 1, granted, buffers);
    check(!granted || buffers[0] == buffer_t'(NUM_TRACK_BUFFERS + 1), "freed buffer is lowest");

    // Counts outside the build's range
    reserve(2, 0, granted, buffers);
    reserve(2, MAX_COUNT + 1, granted, buffers);
    reserve(2, 7, granted, buffers);

    // Exhaust the pool across clients
    quota = '{7'd64, 7'd64, 7'd64, 7'd64};
    for (int round = 0; round < 24; round++) begin
      reserve(client_t'(round % NUM_CLIENTS), MAX_COUNT, granted, buffers);
    end

    // Free while a request is in flight, at every offset of the pipeline
    for (int offset = 0; offset < 6; offset++) begin
      int index = $urandom_range(0, NUM_POOL_BUFFERS - 1);
      fork
        reserve(client_t'(offset % NUM_CLIENTS), 1, granted, buffers);
        begin
          repeat (offset) @(negedge clk);
          if (!pool_free[index]) begin
            free_valid  <= 1'b1;
            free_buffer <= buffer_t'(NUM_TRACK_BUFFERS + index);
            @(negedge clk);
            free_valid <= 1'b0;
          end
        end
      join
    end

    // Lower a quota to the buffers in use while a request is in flight
    quota[3] = 7'(pool_in_use[3] + 1);
    fork
      reserve(3, 1, granted, buffers);
      begin
        repeat (2) @(negedge clk);
        quota[3] = 7'(pool_in_use[3]);
      end
    join

    // Release everything, crediting each owner
    for (int index = 0; index < NUM_POOL_BUFFERS; index++) begin
      if (!pool_free[index]) begin
        free(buffer_t'(NUM_TRACK_BUFFERS + index));
      end
    end
    repeat (2) @(negedge clk);
    for (int client = 0; client < NUM_CLIENTS; client++) begin
      check(pool_in_use[client] == 0, "every buffer returned");
    end
    check(grants > before_grants && refusals > before_refusals, "grants and refusals seen");
    quota = '{7'd16, 7'd16, 7'd16, 7'd16};
  endtask

  // Random windows, aborts and backpressure on every slot
  task automatic test_random(input int unsigned samples);
    longint unsigned stop = wrap(now_time + samples);
    $display("[%0d] random traffic for %0d samples", cycle, samples);
    close_ready_percent = 60;
    reader_idle_percent = 20;
    fork
      begin
        while (!reached(
            now_time, stop
        )) begin
          int slot = $urandom_range(0, NUM_CHANNELS - 1);
          @(negedge clk);
          if (slot_free(slot) && reads_pending[slot] == 0 && $urandom_range(0, 3) == 0) begin
            window_kind_e kind = ($urandom_range(0, 4) == 0) ? WIN_EMPTY : WIN_TRACK;
            open_window(
                make_desc(
                slot, kind, buffer_t'(slot), $urandom_range(0, 300) - 100, $urandom_range(1, 20)));
          end
          if ($urandom_range(0, 999) == 0) begin
            abort($urandom_range(0, NUM_SLOTS - 1));
          end
        end
      end
      begin
        while (!reached(
            now_time, stop
        )) begin
          int slot = $urandom_range(FIRST_ACQ_SLOT, NUM_SLOTS - 1);
          @(negedge clk);
          if (slot_free(slot)) begin
            fork
              automatic int fork_slot = slot;
              snapshot(fork_slot, client_t'($urandom), $urandom_range(0, 200), $urandom_range(1, 16
                       ));
            join_none
            repeat (8) @(negedge clk);
          end
        end
      end
    join
    close_ready_percent = 100;
    while (snapshots_running != 0) begin
      @(posedge clk);
    end
    wait_idle("random");
  endtask

  task automatic apply_reset(input int unsigned cycles);
    @(negedge clk);
    rst_n <= 1'b0;
    repeat (cycles) @(negedge clk);
    rst_n <= 1'b1;
  endtask

  // Reset with windows open, closes queued and reads in flight
  task automatic test_reset();
    int slots[$] = '{0, 6, 13, 16, 19, 23};
    bit granted;
    buffer_t buffers[MAX_BURSTS];
    $display("[%0d] reset in mid-traffic", cycle);
    close_ready_percent = 0;
    phase_windows(slots, WIN_TRACK, 0, 4);
    open_window(make_desc(28, WIN_SNAPSHOT, 60, 0, 30));
    reserve(2, 1, granted, buffers);
    wait_samples(3 * 64);
    corr_jobs.delete();
    eng_jobs.delete();
    apply_reset(3);
    close_ready_percent = 100;

    // Access the open and pool ports in the first cycle after reset
    trk_open_valid <= 1'b1;
    trk_open <= make_desc(6, WIN_TRACK, 6, 0, 5);
    reserve_valid <= 1'b1;
    reserve_client <= 2;
    reserve_count <= 1;
    @(negedge clk);
    reserve_valid <= 1'b0;
    do begin
      @(posedge clk);
    end while (!(trk_open_valid && trk_open_ready));
    @(negedge clk);
    trk_open_valid <= 1'b0;
    while (!reserve_done) begin
      @(negedge clk);
    end
    check(reserve_granted && reserve_buffers[0] == buffer_t'(NUM_TRACK_BUFFERS),
          "pool empty after reset");
    free(reserve_buffers[0]);
    wait_idle("after reset");
  endtask

  initial begin
    rst_n = 1'b0;
    trk_open_valid = 1'b0;
    acq_open_valid = 1'b0;
    trk_open = '0;
    acq_open = '0;
    abort_valid = 1'b0;
    abort_slot = '0;
    slot_settled = '1;
    reserve_valid = 1'b0;
    reserve_client = '0;
    reserve_count = '0;
    free_valid = 1'b0;
    free_buffer = '0;
    quota = '{7'd16, 7'd16, 7'd16, 7'd16};
    close_ready_percent = 100;
    reader_idle_percent = 10;
    lane_skew_max = 12;
    lane_stall_percent = 10;
    stream_gap_percent = 5;
    stream_run = 1'b1;
    frame_phase = 0;
    cycle = 0;
    now_time = wrap(-64'd3000);
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      set_decimation(slot, 64 + 16 * (slot % 4), slot);
    end
    model_reset();
    pool_reset();
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    test_basic();
    test_same_sample();
    test_abort();
    test_empty();
    test_unsettled();
    test_snapshots();
    test_pool();
    test_long_window();
    test_worst_case();
    test_random(20000);
    test_reset();
    test_random(5000);

    check(contention_cycles > 0, "all three memory ports requested in one cycle");
    $display(
        "[%0d] closes: %0d tracking, %0d snapshot, %0d aborted, %0d empty; words read: %0d correlator, %0d engine; %0d contention cycles; %0d grants, %0d refusals",
        cycle, trk_delivered, snap_delivered, aborted_delivered, empty_delivered, corr_words,
        eng_words, contention_cycles, grants, refusals);
    $display("%0d passed, %0d failed", checks - failures, failures);
    if (failures != 0) begin
      $error("window unit test failed");
    end
    $finish;
  end

endmodule
