// Tracking bank

`include "ctr_assert.svh"

module ctr_track
  import ctr_pkg::*;
  import ctr_track_pkg::*;
#(
    parameter bit CARRIER_PHASE_EN = 1'b1
) (
    input  logic                                              clk_i,
    input  logic                                              rst_ni,
    input  sample_time_t                                      now_i,
    input  chan_cfg_t    [NUM_CHANNELS-1:0]                   chan_cfg_i,
    input  client_t      [NUM_CHANNELS-1:0]                   chan_owner_i,
    input  logic         [            31:0]                   carrier_freq_i,
    input  logic         [NUM_CHANNELS-1:0]                   cfg_pending_i,
    output logic                                              cfg_epoch_valid_o,
    output channel_t                                          cfg_epoch_channel_o,
    output logic         [NUM_CHANNELS-1:0]                   chan_busy_o,
    output lock_state_e  [NUM_CHANNELS-1:0]                   chan_lock_o,
    output generation_t  [NUM_CHANNELS-1:0]                   chan_generation_o,
    input  logic                                              result_valid_i,
    output logic                                              result_ready_o,
    // Slot, buffer and window geometry of a result are not needed here.
    // verilator lint_off UNUSEDSIGNAL
    input  corr_result_t                                      result_i,
    input  logic                                              handoff_valid_i,
    output logic                                              handoff_ready_o,
    input  handoff_t                                          handoff_i,
    // verilator lint_on UNUSEDSIGNAL
    output logic                                              handoff_ack_valid_o,
    output handoff_ack_t                                      handoff_ack_o,
    output logic                                              open_valid_o,
    input  logic                                              open_ready_i,
    output window_desc_t                                      open_o,
    output logic                                              abort_valid_o,
    output slot_t                                             abort_slot_o,
    output logic                                              acq_window_valid_o,
    output acq_window_t                                       acq_window_o,
    output logic                                              update_valid_o,
    output nco_update_t                                       update_o,
    output logic                                              record_valid_o,
    output client_t                                           record_client_o,
    output record_t                                           record_o,
    output logic                                              lock_lost_valid_o,
    output channel_t                                          lock_lost_channel_o,
    input  logic         [ NUM_CLIENTS-1:0][NUM_CHANNELS-1:0] record_queued_i
);

  // Tokens, results and configuration words are read a few fields at a time.
  // verilator lint_off UNUSEDSIGNAL

  localparam int unsigned STATE_W = $bits(track_state_t);
  localparam int unsigned DESC_W = $bits(window_desc_t);
  localparam int unsigned CHAN_SPAN = 2 ** $bits(channel_t);
  localparam int unsigned CHAN_ADDR_W = $bits(channel_t);

  // Channel flags
  logic        [NUM_CHANNELS-1:0] running_q;
  logic        [NUM_CHANNELS-1:0] outstanding_q;
  logic        [NUM_CHANNELS-1:0] inflight_q;
  logic        [NUM_CHANNELS-1:0] pending_q;
  logic        [NUM_CHANNELS-1:0] starting_q;
  logic        [NUM_CHANNELS-1:0] stop_pending_q;
  logic        [NUM_CHANNELS-1:0] held_q;
  logic        [NUM_CHANNELS-1:0] queued_q;
  lock_state_e [NUM_CHANNELS-1:0] lock_q;
  generation_t [NUM_CHANNELS-1:0] generation_q;

  // Channel tables padded to every channel number
  logic        [   CHAN_SPAN-1:0] running_pad;
  logic        [   CHAN_SPAN-1:0] outstanding_pad;
  logic        [   CHAN_SPAN-1:0] inflight_pad;
  logic        [   CHAN_SPAN-1:0] pending_pad;
  logic        [   CHAN_SPAN-1:0] stop_pending_pad;
  logic        [   CHAN_SPAN-1:0] held_pad;
  logic        [   CHAN_SPAN-1:0] queued_pad;
  logic        [   CHAN_SPAN-1:0] cfg_pending_pad;
  lock_state_e [   CHAN_SPAN-1:0] lock_pad;
  generation_t [   CHAN_SPAN-1:0] generation_pad;
  chan_cfg_t   [   CHAN_SPAN-1:0] cfg_pad;
  client_t     [   CHAN_SPAN-1:0] owner_pad;

  assign running_pad = CHAN_SPAN'(running_q);
  assign outstanding_pad = CHAN_SPAN'(outstanding_q);
  assign inflight_pad = CHAN_SPAN'(inflight_q);
  assign pending_pad = CHAN_SPAN'(pending_q);
  assign stop_pending_pad = CHAN_SPAN'(stop_pending_q);
  assign held_pad = CHAN_SPAN'(held_q);
  assign queued_pad = CHAN_SPAN'(queued_q);
  assign cfg_pending_pad = CHAN_SPAN'(cfg_pending_i);
  assign lock_pad = $bits(lock_pad)'(lock_q);
  assign generation_pad = $bits(generation_pad)'(generation_q);
  assign cfg_pad = $bits(cfg_pad)'(chan_cfg_i);
  assign owner_pad = $bits(owner_pad)'(chan_owner_i);

  // Divide fs 2^32 by the carrier frequency
  logic               div_start;
  logic               div_valid;
  logic [K_NUM_W-1:0] div_quotient;
  logic               div_busy_q;
  logic               div_done_q;
  logic [       31:0] div_carrier_q;
  logic [       31:0] carrier_const_q;

  assign div_start = !div_busy_q && (!div_done_q || carrier_freq_i != div_carrier_q);

  ctr_track_div #(
      .N_W(K_NUM_W),
      .D_W(32)
  ) u_div (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .valid_i      (div_start),
      .numerator_i  (K_NUM_W'(FS) << 32),
      .denominator_i(carrier_freq_i),
      .valid_o      (div_valid),
      .quotient_o   (div_quotient)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      div_busy_q      <= 1'b0;
      div_done_q      <= 1'b0;
      div_carrier_q   <= '0;
      carrier_const_q <= '0;
    end else begin
      if (div_start) begin
        div_busy_q    <= 1'b1;
        div_carrier_q <= carrier_freq_i;
      end
      if (div_valid) begin
        div_busy_q <= 1'b0;
        div_done_q <= 1'b1;
        if (div_quotient > K_NUM_W'(32'h7fff_ffff)) begin
          carrier_const_q <= 32'h7fff_ffff;
        end else begin
          carrier_const_q <= div_quotient[31:0];
        end
      end
    end
  end

  // Datapath exit
  logic         out_valid;
  track_token_t out_token;
  logic         recirculate;
  logic         finish;

  assign recirculate = out_valid && out_token.recirculate;
  assign finish = out_valid && !out_token.recirculate;

  // Register the queued-record bit of each channel's owner
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queued_q <= '0;
    end else begin
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        queued_q[c] <= record_queued_i[chan_owner_i[c]][c];
      end
    end
  end

  // Count down from each channel's last record
  // A stop of a channel with a window outstanding waits while the record is
  // queued, but no longer than the count, by when under the bus bound the record
  // has left. A bus beyond the bound then costs at most a dropped record, never a
  // stop that waits for good.
  localparam int unsigned QUIET_W = $clog2(RECORD_WAIT + 1);

  logic [NUM_CHANNELS-1:0][QUIET_W-1:0] quiet_count_q;
  logic [NUM_CHANNELS-1:0]              quiet_q;
  logic [   CHAN_SPAN-1:0]              quiet_pad;

  assign quiet_pad = CHAN_SPAN'(quiet_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      quiet_count_q <= '0;
      quiet_q       <= '1;
    end else begin
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        if (record_valid_o && record_o.channel == channel_t'(c)) begin
          quiet_count_q[c] <= QUIET_W'(RECORD_WAIT);
          quiet_q[c]       <= 1'b0;
        end else if (quiet_count_q[c] != '0) begin
          quiet_count_q[c] <= quiet_count_q[c] - 1'b1;
          quiet_q[c]       <= quiet_count_q[c] == QUIET_W'(1);
        end
      end
    end
  end

  // Collect start and stop requests
  logic     [NUM_CHANNELS-1:0] start_request;
  logic     [NUM_CHANNELS-1:0] stop_request;
  channel_t                    start_channel;
  channel_t                    stop_channel;
  logic                        start_any;
  logic                        stop_any;

  always_comb begin
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      start_request[c] = chan_cfg_i[c].enable && !running_q[c] && !outstanding_q[c] &&
          !inflight_q[c] && !stop_pending_q[c];
      stop_request[c] = (!chan_cfg_i[c].enable || stop_pending_q[c]) && running_q[c] &&
          !inflight_q[c] && !(outstanding_q[c] && queued_q[c] && !quiet_q[c]);
    end
    start_any = |start_request;
    stop_any = |stop_request;
    start_channel = '0;
    stop_channel = '0;
    for (int c = NUM_CHANNELS - 1; c >= 0; c--) begin
      if (start_request[c]) begin
        start_channel = channel_t'(c);
      end
      if (stop_request[c]) begin
        stop_channel = channel_t'(c);
      end
    end
  end

  // Hold every input off in the first cycle after reset
  logic active_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  // Pick one input a cycle
  channel_t result_channel;
  channel_t handoff_channel;
  logic     take_result;
  logic     take_handoff;
  logic     handoff_discard;
  logic     take_stop;
  logic     take_start;
  logic     take_new;
  channel_t take_channel;

  assign result_channel = result_i.close.window.channel;
  assign handoff_channel = handoff_i.channel;
  assign take_result = active_q && !recirculate && result_valid_i && !inflight_pad[result_channel];
  assign handoff_discard = inflight_pad[handoff_channel];
  assign take_handoff = active_q && !recirculate && !take_result && handoff_valid_i &&
      (!inflight_pad[handoff_channel] || held_pad[handoff_channel]);
  assign take_stop = active_q && !recirculate && !take_result && !take_handoff && stop_any;
  assign take_start = active_q && !recirculate && !take_result && !take_handoff && !take_stop &&
      start_any;
  assign take_new = take_result || take_handoff || take_stop || take_start;
  assign result_ready_o = take_result;
  assign handoff_ready_o = take_handoff;

  always_comb begin
    if (take_result) begin
      take_channel = result_channel;
    end else if (take_handoff) begin
      take_channel = handoff_channel;
    end else if (take_stop) begin
      take_channel = stop_channel;
    end else begin
      take_channel = start_channel;
    end
  end

  // Register the chosen input before the channel state is read
  // The flags of a channel cannot change between the two cycles, because only
  // the exit of the channel's own token writes them and none is in flight.
  logic         skid_valid_q;
  track_token_t skid_q;
  track_token_t skid_token;
  channel_t     skid_channel;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      skid_valid_q <= 1'b0;
    end else begin
      skid_valid_q <= recirculate || take_new;
    end
  end

  // Hold a further window while the channel's last record is queued
  // At most HOLD_MAX passes are held for one window. When the holds end with a
  // stop pending, the next pass writes the record of the window found
  // unsettled and ends the catch-up.
  logic              hold_wait;
  logic              hold_close;
  logic [HOLD_W-1:0] hold_count;

  assign hold_count = out_token.held ? out_token.holds : '0;
  assign hold_wait = out_token.op != OP_HANDOFF && hold_count != HOLD_W'(HOLD_MAX) &&
      queued_pad[out_token.channel];
  assign hold_close = out_token.held && !hold_wait && stop_pending_pad[out_token.channel];

  // Load the token only when an input is taken, so that the wide input
  // multiplexer is not evaluated while the bank is idle
  always_ff @(posedge clk_i) begin
    if (recirculate) begin
      skid_q <= out_token;
      skid_q.first <= 1'b0;
      skid_q.held <= hold_wait || hold_close;
      skid_q.closing <= hold_close;
      skid_q.holds <= hold_count + HOLD_W'(hold_wait);
      if (!out_token.held) begin
        skid_q.pass <= out_token.pass + 8'd1;
        skid_q.epoch_lead <= out_token.epoch_lead + EPOCH_LEAD_W'(LEAD_STEP);
        skid_q.prop_toa <= out_token.toa_next;
        skid_q.prop_freq <= out_token.freq_next;
        skid_q.prop_rate <= out_token.rate_next;
      end
    end else if (take_new) begin
      skid_q            <= '0;
      skid_q.first      <= 1'b1;
      skid_q.channel    <= take_channel;
      skid_q.now        <= now_i;
      skid_q.epoch_lead <= take_start ? EPOCH_LEAD_W'(LEAD) : EPOCH_LEAD_W'(UPDATE_EPOCH);
      if (take_result) begin
        skid_q.op         <= OP_RESULT;
        skid_q.status     <= result_i.status;
        skid_q.cn0        <= result_i.cn0;
        skid_q.toa_meas   <= result_i.toa;
        skid_q.resid      <= result_i.resid_freq;
        skid_q.angle      <= result_i.angle;
        skid_q.nco        <= result_i.close.nco;
        skid_q.close_time <= result_i.close.close_time;
        skid_q.window_seq <= result_i.close.window.seq;
        skid_q.client     <= result_i.close.window.client;
      end else if (take_handoff) begin
        skid_q.op                 <= OP_HANDOFF;
        skid_q.discard            <= handoff_discard;
        skid_q.toa_meas           <= handoff_i.toa;
        skid_q.handoff_time       <= handoff_i.handoff_time;
        skid_q.handoff_freq       <= handoff_i.freq;
        skid_q.handoff_rate       <= handoff_i.rate;
        skid_q.handoff_generation <= handoff_i.generation;
      end else if (take_stop) begin
        skid_q.op <= OP_STOP;
      end else begin
        skid_q.op   <= OP_START;
        skid_q.warm <= cfg_pad[start_channel].warm;
      end
    end
  end

  assign skid_channel = skid_q.channel;
  assign cfg_epoch_valid_o = skid_valid_q && skid_q.first && skid_q.op == OP_RESULT;
  assign cfg_epoch_channel_o = skid_channel;

  always_comb begin
    skid_token = skid_q;
    if (skid_q.first) begin
      skid_token.running = running_pad[skid_channel];
      skid_token.lock = lock_pad[skid_channel];
      skid_token.generation = generation_pad[skid_channel];
      skid_token.pending = pending_pad[skid_channel];
      skid_token.cfg_pending = cfg_pending_pad[skid_channel];
      skid_token.accept = running_pad[skid_channel] && outstanding_pad[skid_channel] &&
          lock_pad[skid_channel] == LOCK_ACQUIRING && !pending_pad[skid_channel] &&
          generation_pad[skid_channel] == skid_q.handoff_generation && !skid_q.discard;
    end
  end

  // Channel state RAM, read from the skid register
  // The RAM has a word for every channel number, so that no read can pass its end.
  // The 32-word macros that hold it have these words anyway.
  logic                           state_we;
  logic         [CHAN_ADDR_W-1:0] state_waddr;
  track_state_t                   state_wdata;
  track_state_t                   state_rdata;
  logic         [    STATE_W-1:0] state_rdata_raw;

  ctr_ram_1r1w #(
      .WIDTH(STATE_W),
      .DEPTH(CHAN_SPAN)
  ) u_state_ram (
      .clk_i  (clk_i),
      .we_i   (state_we),
      .waddr_i(state_waddr),
      .wdata_i(state_wdata),
      .re_i   (skid_valid_q && skid_q.first),
      .raddr_i(skid_channel[CHAN_ADDR_W-1:0]),
      .rdata_o(state_rdata_raw)
  );

  assign state_rdata = track_state_t'(state_rdata_raw);

  // Entry register
  logic         entry_valid_q;
  track_token_t entry_q;
  track_token_t pipe_token;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_valid_q <= 1'b0;
    end else begin
      entry_valid_q <= skid_valid_q;
    end
  end

  // Load the entry only with a token, for the same reason as the skid register
  always_ff @(posedge clk_i) begin
    if (skid_valid_q) begin
      entry_q <= skid_token;
    end
  end

  always_comb begin
    pipe_token = entry_q;
    if (entry_q.first) begin
      pipe_token.state = state_rdata;
    end
  end

  // Datapath
  logic         record_valid;
  logic         update_valid;
  track_token_t record_token;

  ctr_track_update #(
      .CARRIER_PHASE_EN(CARRIER_PHASE_EN)
  ) u_update (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .chan_cfg_i (chan_cfg_i),
      .in_valid_i (entry_valid_q),
      .in_token_i (pipe_token),
      .out_valid_o(update_valid),
      .out_token_o(record_token)
  );

  // A result yields its record, and a recirculated start or result the record of
  // the window that could not settle
  logic record_first;
  logic record_skip;

  assign record_first = update_valid && record_token.first && record_token.op == OP_RESULT;
  assign record_skip = update_valid && !record_token.first &&
      (!record_token.held || record_token.closing) &&
      (record_token.op == OP_RESULT || record_token.op == OP_START);
  assign record_valid = record_first || record_skip;

  ctr_track_prop u_prop (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .chan_cfg_i     (chan_cfg_i),
      .carrier_const_i(carrier_const_q),
      .in_valid_i     (update_valid),
      .in_token_i     (record_token),
      .out_valid_o    (out_valid),
      .out_token_o    (out_token)
  );

  // Build the record
  record_t record_d;
  client_t record_client_d;

  always_comb begin
    track_token_t t;
    t = record_token;
    record_d = '0;
    record_client_d = t.client;
    record_d.channel = t.channel;
    record_d.seq = t.window_seq;
    record_d.cn0 = t.cn0;
    record_d.miss_reason = t.reason;
    record_d.doppler = t.doppler;
    record_d.toa = (t.measured || !t.running) ? t.toa_meas : t.state.toa;
    record_d.flags[FLAG_MEASURED] = t.measured;
    record_d.flags[FLAG_EDGE] = (t.status == CORR_EDGE);
    if (CARRIER_PHASE_EN && t.measured) begin
      record_d.flags[FLAG_PHASE_VALID] = 1'b1;
      record_d.carrier_phase = t.carrier_phase;
    end
    if (t.running) begin
      record_d.lock_state = t.lock_new;
      record_d.misses = t.misses_new;
      record_d.doppler_rate = t.doppler_rate;
      record_d.flags[FLAG_HANDOFF] = t.state.win_handoff;
      record_d.flags[FLAG_RETUNED] = t.state.win_retuned;
    end else begin
      record_d.lock_state = LOCK_ACQUIRING;
    end

    // Miss record of a window that could not settle
    if (!t.first) begin
      record_d = '0;
      record_client_d = owner_pad[t.channel];
      record_d.channel = t.channel;
      record_d.seq = t.open_seq;
      record_d.toa = t.prop_toa;
      record_d.lock_state = t.lock_final;
      record_d.miss_reason = (t.lock_final == LOCK_ACQUIRING) ? MISS_ACQUIRING : MISS_NOT_SETTLED;
      record_d.doppler = t.doppler;
      record_d.doppler_rate = t.doppler_rate;
      record_d.misses = t.lost ? '0 : t.misses_new;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      record_valid_o    <= 1'b0;
      lock_lost_valid_o <= 1'b0;
    end else begin
      record_valid_o    <= record_valid;
      lock_lost_valid_o <= record_first && record_token.running && record_token.lost;
    end
  end

  always_ff @(posedge clk_i) begin
    record_o            <= record_d;
    record_client_o     <= record_client_d;
    lock_lost_channel_o <= record_token.channel;
  end

  // Exit actions
  channel_t     exit_channel;
  logic         exit_open;
  logic         exit_acq;
  logic         handoff_accepted;
  logic         pending_after;
  window_desc_t exit_window;
  chan_cfg_t    exit_cfg;

  assign exit_channel = out_token.channel;
  assign exit_cfg = cfg_pad[exit_channel];
  assign exit_open = finish && !out_token.held &&
      ((out_token.op == OP_RESULT && out_token.running) || out_token.op == OP_START);
  assign handoff_accepted = out_token.accept && out_token.handoff_done;
  assign pending_after = (out_token.op == OP_RESULT) && out_token.pending &&
      !(out_token.take_handoff || out_token.restart);
  assign exit_acq = exit_open && out_token.lock_final == LOCK_ACQUIRING && !pending_after;

  always_comb begin
    exit_window = '0;
    exit_window.slot = exit_channel;
    exit_window.channel = exit_channel;
    exit_window.client = owner_pad[exit_channel];
    exit_window.generation = out_token.generation_new;
    exit_window.seq = out_token.open_seq;
    exit_window.kind = (out_token.lock_final == LOCK_ACQUIRING) ? WIN_EMPTY : WIN_TRACK;
    exit_window.buffer = buffer_t'(exit_channel);
    exit_window.start = out_token.start;
    exit_window.length = window_len_t'(exit_cfg.corr.offsets) + window_len_t'(255);
    exit_window.cfg = exit_cfg.corr;
  end

  // Write back the channel state
  always_comb begin
    state_we = 1'b0;
    state_waddr = exit_channel[CHAN_ADDR_W-1:0];
    state_wdata = out_token.state;
    if (exit_open) begin
      state_we = 1'b1;
      state_wdata.toa = out_token.toa_next;
      state_wdata.freq = out_token.freq_next;
      state_wdata.rate = out_token.rate_next;
      state_wdata.jerk = out_token.prop_jerk;
      state_wdata.win_handoff = out_token.take_handoff;
      state_wdata.win_retuned = out_token.cfg_pending;
      state_wdata.win_unsettled = !out_token.reached;
      state_wdata.seq = out_token.open_seq;
      if (out_token.op == OP_START) begin
        state_wdata.misses = '0;
        state_wdata.hits = '0;
        state_wdata.win_retuned = 1'b0;
        state_wdata.win_handoff = 1'b0;
      end else begin
        state_wdata.misses = out_token.lost ? '0 : out_token.misses_new;
        state_wdata.hits   = (out_token.lost || out_token.take_handoff) ? '0 : out_token.hits_new;
      end
    end else if (finish && out_token.op == OP_HANDOFF && handoff_accepted) begin
      state_we = 1'b1;
      state_wdata.handoff_toa = out_token.toa_next;
      state_wdata.handoff_freq = out_token.freq_next;
      state_wdata.handoff_rate = out_token.rate_next;
      state_wdata.handoff_seq = out_token.handoff_count;
    end
  end

  // Update the channel flags
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q      <= '0;
      outstanding_q  <= '0;
      inflight_q     <= '0;
      pending_q      <= '0;
      starting_q     <= '0;
      stop_pending_q <= '0;
      held_q         <= '0;
      lock_q         <= {NUM_CHANNELS{LOCK_ACQUIRING}};
      generation_q   <= '0;
    end else begin
      // Mark a catch-up on a held pass, beside which a hand-off is discarded
      if (recirculate) begin
        held_q[exit_channel] <= hold_wait;
      end

      if (take_new && !(take_handoff && handoff_discard)) begin
        inflight_q[take_channel] <= 1'b1;
        if (take_start) begin
          outstanding_q[take_channel] <= 1'b1;
          starting_q[take_channel] <= 1'b1;
        end
      end

      // Hold a disable until its stop has left
      // The enable is a level that a CTRL write of 0 and then 1 can drop for a
      // few cycles only, while the channel's token is still in the datapath.
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        if (!chan_cfg_i[c].enable && (running_q[c] || starting_q[c])) begin
          stop_pending_q[c] <= 1'b1;
        end
      end

      if (finish && !out_token.discard) begin
        inflight_q[exit_channel] <= 1'b0;
        held_q[exit_channel] <= 1'b0;

        // A held pass ends only as the last pass before a stop, and opens no window
        if (out_token.held) begin
          outstanding_q[exit_channel] <= 1'b0;
        end

        case (out_token.op)
          OP_RESULT: begin
            if (out_token.running) begin
              lock_q[exit_channel] <= out_token.lock_final;
              generation_q[exit_channel] <= out_token.generation_new;
              pending_q[exit_channel] <= pending_after;
            end else begin
              outstanding_q[exit_channel] <= 1'b0;
            end
          end
          OP_START: begin
            running_q[exit_channel] <= 1'b1;
            starting_q[exit_channel] <= 1'b0;
            lock_q[exit_channel] <= out_token.lock_final;
            generation_q[exit_channel] <= out_token.generation_new;
            pending_q[exit_channel] <= 1'b0;
          end
          OP_STOP: begin
            running_q[exit_channel] <= 1'b0;
            stop_pending_q[exit_channel] <= 1'b0;
            lock_q[exit_channel] <= LOCK_ACQUIRING;
            generation_q[exit_channel] <= out_token.generation_new;
            pending_q[exit_channel] <= 1'b0;
          end
          default: begin
            if (handoff_accepted) begin
              pending_q[exit_channel] <= 1'b1;
              generation_q[exit_channel] <= out_token.generation_new;
            end
          end
        endcase
      end
    end
  end

  assign chan_busy_o = outstanding_q;
  assign chan_lock_o = lock_q;
  assign chan_generation_o = generation_q;

  // Registered side outputs
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      update_valid_o      <= 1'b0;
      acq_window_valid_o  <= 1'b0;
      abort_valid_o       <= 1'b0;
      handoff_ack_valid_o <= 1'b0;
    end else begin
      update_valid_o      <= exit_open;
      acq_window_valid_o  <= exit_acq;
      abort_valid_o       <= finish && out_token.op == OP_STOP && outstanding_pad[exit_channel];
      handoff_ack_valid_o <= finish && out_token.op == OP_HANDOFF;
    end
  end

  always_ff @(posedge clk_i) begin
    update_o.slot <= exit_channel;
    update_o.epoch <= out_token.epoch;
    update_o.freq <= out_token.epoch_freq[47:16];
    update_o.rate <= out_token.rate_next;
    update_o.decim <= exit_cfg.corr.decim;
    acq_window_o.window <= exit_window;
    acq_window_o.centre_freq <= out_token.start_freq[47:16];
    acq_window_o.centre_rate <= out_token.rate_next;
    abort_slot_o <= exit_channel;
    handoff_ack_o.channel <= exit_channel;
    handoff_ack_o.accepted <= handoff_accepted;
    handoff_ack_o.seq <= handoff_accepted ? out_token.handoff_count : '0;
  end

  // Window queue
  logic fifo_push_ready;
  logic [DESC_W-1:0] fifo_pop_data;
  logic [$clog2(NUM_CHANNELS+1)-1:0] fifo_count;

  ctr_fifo #(
      .WIDTH(DESC_W),
      .DEPTH(NUM_CHANNELS)
  ) u_open_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(exit_open),
      .push_ready_o(fifo_push_ready),
      .push_data_i (exit_window),
      .pop_valid_o (open_valid_o),
      .pop_ready_i (open_ready_i),
      .pop_data_o  (fifo_pop_data),
      .count_o     (fifo_count)
  );

  assign open_o = window_desc_t'(fifo_pop_data);

  // verilator lint_on UNUSEDSIGNAL

  // Count the cycles that the head result waits
  // A hand-off search holds its channel's result for one datapath pass per
  // propagation, and recirculating tokens of the other channels can add a cycle
  // each. The update timing of the specification rests on this bound.
  localparam int unsigned PASS_CYCLES = 73;
  localparam int unsigned RESULT_HOLD_MAX = PASS_CYCLES * int'(HANDOFF_PASSES) + NUM_CHANNELS;

  // Bound the wait of a disable
  // A pending stop waits for the channel's own token, with at most one run of
  // held passes, then for at most one result and two hand-offs of the channel
  // already at the head of their streams, and every pass of these can wait for
  // one input of each other channel. A channel with a window outstanding then
  // waits for its last record to leave the queue or its count to run out.
  localparam int unsigned STOP_HOLD_MAX = (PASS_CYCLES + NUM_CHANNELS) *
      (int'(MAX_PASSES) + HOLD_MAX + 2 * int'(HANDOFF_PASSES) + 3) + RECORD_WAIT;

  // Keep the epoch of the last pass inside the token's lead field
  if (UPDATE_EPOCH + LEAD_STEP * int'(MAX_PASSES) >= 2 ** EPOCH_LEAD_W) begin : g_lead_check
    $error("ctr_track: the epoch lead of the last pass does not fit");
  end

  // Keep a tested window with its held passes inside one LEAD_STEP
  if (LEAD_STEP * 16 < (HOLD_MAX + 1) * PASS_CYCLES) begin : g_hold_check
    $error("ctr_track: LEAD_STEP does not cover the held passes of a window");
  end

`ifndef SYNTHESIS
  logic [15:0] result_wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      result_wait_q <= '0;
    end else if (result_valid_i && !result_ready_o) begin
      result_wait_q <= result_wait_q + 16'd1;
    end else begin
      result_wait_q <= '0;
    end
  end

  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_stop_wait
    logic [19:0] stop_wait_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        stop_wait_q <= '0;
      end else if (stop_pending_q[c]) begin
        stop_wait_q <= stop_wait_q + 20'd1;
      end else begin
        stop_wait_q <= '0;
      end
    end

    `CTR_ASSERT(stop_hold_a, 32'(stop_wait_q) <= STOP_HOLD_MAX)
  end
`endif

  // Invariants
  // The assertions sample rst_ni in their disable clause, which lint takes for a
  // synchronous use of the asynchronous reset.
  // verilator lint_off SYNCASYNCNET
  `CTR_ASSERT(open_room_a, exit_open |-> fifo_push_ready)
  `CTR_ASSERT(open_hold_a, open_valid_o && !open_ready_i |=> open_valid_o && $stable(open_o))
  `CTR_ASSERT(result_channel_a, result_valid_i |-> 32'(result_channel) < NUM_CHANNELS)
  `CTR_ASSERT(handoff_channel_a, handoff_valid_i |-> 32'(handoff_channel) < NUM_CHANNELS)
  `CTR_ASSERT(result_outstanding_a, take_result |-> outstanding_pad[result_channel])
  `CTR_ASSERT(entry_free_a,
              take_new && !(take_handoff && handoff_discard) |-> !inflight_pad[take_channel])
  `CTR_ASSERT(discard_held_a, take_handoff && handoff_discard |-> held_pad[handoff_channel])
  `CTR_ASSERT(exit_inflight_a, out_valid && !out_token.discard |-> inflight_pad[exit_channel])
  `CTR_ASSERT(discard_once_a, out_valid && out_token.discard |-> !out_token.recirculate)
  `CTR_ASSERT(held_inflight_a, (held_q & ~inflight_q) == '0)
  `CTR_ASSERT(exit_channel_a, out_valid |-> 32'(exit_channel) < NUM_CHANNELS)
  `CTR_ASSERT(queue_bound_a, 32'(fifo_count) <= NUM_CHANNELS)
  `CTR_ASSERT(result_hold_a, 32'(result_wait_q) <= RESULT_HOLD_MAX)
  `CTR_ASSERT(stop_start_a, take_start |-> !stop_pending_q[take_channel])
  `CTR_ASSERT(
      stop_quiet_a,
      take_stop |-> !outstanding_pad[take_channel] || !queued_pad[take_channel] || quiet_pad[take_channel])
  `CTR_ASSERT(stop_flags_a, (stop_pending_q & ~(running_q | starting_q)) == '0)
  `CTR_ASSERT(held_later_a,
              skid_valid_q && skid_q.held |-> !skid_q.first && skid_q.op != OP_HANDOFF)
  `CTR_ASSERT(held_end_a, finish && out_token.held |-> out_token.closing)
  `CTR_ASSERT(held_count_a, skid_valid_q && skid_q.held |-> 32'(skid_q.holds) <= HOLD_MAX)
  `CTR_ASSERT_KNOWN(record_valid_known_a, record_valid_o)
  `CTR_ASSERT_KNOWN(open_valid_known_a, open_valid_o)
  // verilator lint_on SYNCASYNCNET

endmodule
