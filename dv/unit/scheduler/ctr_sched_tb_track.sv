// Tracking bank and window capture model

`timescale 1ns / 1ps

module ctr_sched_tb_track
  import ctr_pkg::*;
(
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  sample_time_t                    now_i,
    input  longint                          cycle_i,
    input  int                              offer_lead_i,
    input  int                              corr_cycles_i,
    input  chan_cfg_t    [NUM_CHANNELS-1:0] chan_cfg_i,
    input  client_t      [NUM_CHANNELS-1:0] chan_owner_i,
    input  logic         [NUM_CHANNELS-1:0] cfg_pending_i,
    output logic                            cfg_epoch_valid_o,
    output channel_t                        cfg_epoch_channel_o,
    output logic         [NUM_CHANNELS-1:0] chan_busy_o,
    output lock_state_e  [NUM_CHANNELS-1:0] chan_lock_o,
    output generation_t  [NUM_CHANNELS-1:0] chan_generation_o,
    output logic                            acq_window_valid_o,
    output acq_window_t                     acq_window_o,
    input  logic                            handoff_valid_i,
    output logic                            handoff_ready_o,
    input  handoff_t                        handoff_i,
    output logic                            handoff_ack_valid_o,
    output handoff_ack_t                    handoff_ack_o,
    output logic                            trk_job_valid_o,
    input  logic                            trk_job_ready_i,
    output corr_job_t                       trk_job_o,
    input  logic                            update_valid_i,
    input  nco_update_t                     update_i,
    input  logic                            open_valid_i,
    output logic                            open_ready_o,
    input  window_desc_t                    open_i,
    output logic                            snap_close_valid_o,
    input  logic                            snap_close_ready_i,
    output close_event_t                    snap_close_o
);

  localparam int unsigned SETTLE_RATIOS = 20;

  typedef struct {
    corr_job_t job;
    longint    closed;
  } pending_t;

  // Channel state
  bit running[NUM_CHANNELS];
  generation_t generation[NUM_CHANNELS];
  lock_state_e lock[NUM_CHANNELS];
  longint start[NUM_CHANNELS];
  int seq[NUM_CHANNELS];
  bit offered[NUM_CHANNELS];

  // Snapshot slots
  bit armed[NUM_ACQ_SLOTS];
  bit delivered[NUM_ACQ_SLOTS];
  window_desc_t desc[NUM_ACQ_SLOTS];
  longint close_at[NUM_ACQ_SLOTS];
  bit tuned[NUM_ACQ_SLOTS];
  nco_update_t tune[NUM_ACQ_SLOTS];
  logic [NUM_ACQ_SLOTS-1:0] armed_q;

  // Queues towards the scheduler and correlator
  acq_window_t offers[$];
  channel_t epochs[$];
  pending_t tracking[$];
  close_event_t snaps[$];

  sample_time_t last_now;

  // Results for the testbench
  int errors;
  int stale_handoffs;
  int accepted_handoffs;
  int tracking_windows;
  longint worst_finish;
  int offers_made[NUM_CHANNELS];
  int snapshot_closes;
  sample_time_t snap_start[NUM_BUFFERS];

  assign handoff_ready_o = 1'b1;
  assign open_ready_o = open_i.slot >= slot_t'(FIRST_ACQ_SLOT) &&
      !armed_q[open_i.slot-slot_t'(FIRST_ACQ_SLOT)];

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      foreach (running[c]) begin
        running[c] = 1'b0;
        generation[c] = '0;
        lock[c] = LOCK_ACQUIRING;
        start[c] = 0;
        seq[c] = 0;
        offered[c] = 1'b0;
        offers_made[c] = 0;
      end
      foreach (armed[s]) begin
        armed[s] = 1'b0;
        delivered[s] = 1'b0;
        tuned[s] = 1'b0;
      end
      offers.delete();
      epochs.delete();
      tracking.delete();
      snaps.delete();
      errors = 0;
      stale_handoffs = 0;
      accepted_handoffs = 0;
      tracking_windows = 0;
      worst_finish = 0;
      snapshot_closes = 0;
      last_now = '1;
      cfg_epoch_valid_o <= 1'b0;
      cfg_epoch_channel_o <= '0;
      chan_busy_o <= '0;
      chan_lock_o <= '0;
      chan_generation_o <= '0;
      acq_window_valid_o <= 1'b0;
      acq_window_o <= '0;
      handoff_ack_valid_o <= 1'b0;
      handoff_ack_o <= '0;
      trk_job_valid_o <= 1'b0;
      trk_job_o <= '0;
      snap_close_valid_o <= 1'b0;
      snap_close_o <= '0;
      armed_q <= '0;
    end else begin
      longint now;
      bit tick;
      now  = longint'(now_i);
      tick = now_i != last_now;

      // Take the handshakes of the last cycle
      if (trk_job_valid_o && trk_job_ready_i) begin
        pending_t done;
        longint   finish;
        done   = tracking.pop_front();
        finish = cycle_i - done.closed + longint'(corr_cycles_i);
        if (finish > worst_finish) worst_finish = finish;
        tracking_windows++;
      end
      if (snap_close_valid_o && snap_close_ready_i) begin
        close_event_t gone;
        gone = snaps.pop_front();
        armed[gone.window.slot-slot_t'(FIRST_ACQ_SLOT)] = 1'b0;
        delivered[gone.window.slot-slot_t'(FIRST_ACQ_SLOT)] = 1'b0;
      end

      // Start and stop channels
      for (int c = 0; c < NUM_CHANNELS && tick; c++) begin
        if (chan_cfg_i[c].enable && !running[c]) begin
          running[c] = 1'b1;
          generation[c]++;
          lock[c]  = chan_cfg_i[c].warm ? LOCK_PULL_IN : LOCK_ACQUIRING;
          start[c] = longint'(chan_cfg_i[c].start);
          while (start[c] < now + longint'(offer_lead_i) + 64) begin
            start[c] += longint'(chan_cfg_i[c].period);
          end
          seq[c] = 0;
          offered[c] = 1'b0;
        end else if (!chan_cfg_i[c].enable && running[c]) begin
          running[c] = 1'b0;
          generation[c]++;
          lock[c] = LOCK_ACQUIRING;
        end
      end

      // Offer acquiring windows and close every window, once per sample
      for (int c = 0; c < NUM_CHANNELS && tick; c++) begin
        if (running[c]) begin
          longint span;
          span = longint'(chan_cfg_i[c].corr.offsets + 255) * longint'(chan_cfg_i[c].corr.decim);
          if (!offered[c] && now >= start[c] - longint'(offer_lead_i)) begin
            offered[c] = 1'b1;
            if (lock[c] == LOCK_ACQUIRING) begin
              acq_window_t offer;
              offer = '0;
              offer.window.slot = slot_t'(c);
              offer.window.channel = channel_t'(c);
              offer.window.client = chan_owner_i[c];
              offer.window.generation = generation[c];
              offer.window.seq = seq_t'(seq[c]);
              offer.window.kind = WIN_EMPTY;
              offer.window.buffer = buffer_t'(c);
              offer.window.start = sample_time_t'(start[c]);
              offer.window.length = window_len_t'(chan_cfg_i[c].corr.offsets + 255);
              offer.window.cfg = chan_cfg_i[c].corr;
              offer.centre_freq = chan_cfg_i[c].centre_freq;
              offer.centre_rate = chan_cfg_i[c].centre_rate;
              offers.push_back(offer);
              offers_made[c]++;
            end
          end
          if (now >= start[c] + span) begin
            pending_t window;
            window.job = '0;
            window.job.close.window.slot = slot_t'(c);
            window.job.close.window.channel = channel_t'(c);
            window.job.close.window.client = chan_owner_i[c];
            window.job.close.window.generation = generation[c];
            window.job.close.window.seq = seq_t'(seq[c]);
            window.job.close.window.kind = (lock[c] == LOCK_ACQUIRING) ? WIN_EMPTY : WIN_TRACK;
            window.job.close.window.start = sample_time_t'(start[c]);
            window.job.close.close_time = now_i;
            window.closed = cycle_i;
            tracking.push_back(window);
            epochs.push_back(channel_t'(c));
            if (cfg_pending_i[c]) begin
              generation[c]++;
            end
            start[c] += longint'(chan_cfg_i[c].period);
            seq[c]++;
            offered[c] = 1'b0;
          end
        end
      end

      // Answer a hand-off
      handoff_ack_valid_o <= 1'b0;
      if (handoff_valid_i) begin
        handoff_ack_t ack;
        ack = '0;
        ack.channel = handoff_i.channel;
        if (running[handoff_i.channel] && lock[handoff_i.channel] == LOCK_ACQUIRING &&
            generation[handoff_i.channel] == handoff_i.generation) begin
          ack.accepted = 1'b1;
          ack.seq = seq_t'(seq[handoff_i.channel] + 2);
          generation[handoff_i.channel]++;
          lock[handoff_i.channel] = LOCK_PULL_IN;
          accepted_handoffs++;
        end else begin
          stale_handoffs++;
        end
        handoff_ack_valid_o <= 1'b1;
        handoff_ack_o <= ack;
      end

      // Capture snapshots on the acquisition slots
      if (update_valid_i) begin
        int s;
        s = int'(update_i.slot) - int'(FIRST_ACQ_SLOT);
        if (s < 0) begin
          $error("track model: scheduler retuned tracking slot %0d", update_i.slot);
          errors++;
        end else begin
          if (armed[s]) begin
            $error("track model: slot %0d retuned during a capture", update_i.slot);
            errors++;
          end
          if (longint'(update_i.epoch) <= now) begin
            $error("track model: update epoch %0d already passed at %0d", update_i.epoch, now);
            errors++;
          end
          tuned[s] = 1'b1;
          tune[s]  = update_i;
        end
      end
      if (open_valid_i && open_ready_o) begin
        int s;
        s = int'(open_i.slot) - int'(FIRST_ACQ_SLOT);
        if (!tuned[s] || longint'(tune[s].epoch) + SETTLE_RATIOS * longint'(open_i.cfg.decim) >
            longint'(open_i.start)) begin
          $error("track model: snapshot on slot %0d opens before its slot settles", open_i.slot);
          errors++;
        end
        if (open_i.kind != WIN_SNAPSHOT || open_i.buffer < buffer_t'(NUM_TRACK_BUFFERS)) begin
          $error("track model: bad snapshot descriptor");
          errors++;
        end
        armed[s] = 1'b1;
        delivered[s] = 1'b0;
        desc[s] = open_i;
        snap_start[open_i.buffer] = open_i.start;
        close_at[s] = longint'(open_i.start) + longint'(open_i.length) * longint'(open_i.cfg.decim);
      end
      for (int s = 0; s < NUM_ACQ_SLOTS && tick; s++) begin
        if (armed[s] && !delivered[s] && now >= close_at[s]) begin
          close_event_t snap;
          snap = '0;
          snap.window = desc[s];
          // Deliver the first sample up to R - 1 samples after the asked start,
          // as a slot does whose decimation phase differs
          snap.first_time = desc[s].start +
              sample_time_t'((snapshot_closes * 37) % int'(desc[s].cfg.decim));
          snap.close_time = now_i;
          snap.nco.sample_time = desc[s].start;
          snap.nco.freq = tune[s].freq;
          snap.nco.rate = tune[s].rate;
          snaps.push_back(snap);
          delivered[s] = 1'b1;
          snapshot_closes++;
        end
      end

      last_now = now_i;

      // Drive the outputs for the next cycle
      acq_window_valid_o <= offers.size() != 0;
      acq_window_o <= (offers.size() != 0) ? offers.pop_front() : '0;
      cfg_epoch_valid_o <= epochs.size() != 0;
      cfg_epoch_channel_o <= (epochs.size() != 0) ? epochs.pop_front() : '0;
      trk_job_valid_o <= tracking.size() != 0;
      trk_job_o <= (tracking.size() != 0) ? tracking[0].job : '0;
      snap_close_valid_o <= snaps.size() != 0;
      snap_close_o <= (snaps.size() != 0) ? snaps[0] : '0;
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        chan_busy_o[c] <= running[c];
        chan_lock_o[c] <= lock[c];
        chan_generation_o[c] <= generation[c];
      end
      for (int s = 0; s < NUM_ACQ_SLOTS; s++) begin
        armed_q[s] <= armed[s];
      end
    end
  end

endmodule
