#!/usr/bin/env python3
"""Write stimulus and expected outputs of the tracking bank unit tests."""

import argparse
import copy
import os
import random

import track_model as tm

FC = 1_616_000_000
CN0_GOOD = 45 * 256
PASS_CYCLES = 73
RECORD_TO_CHECK = 47
RECORD_LATENCY = PASS_CYCLES - RECORD_TO_CHECK

# Cycles that a check of the testbench's timing may lie away from this model's
# estimate, so that the tests never rest on a single cycle
TIMING_MARGIN = 20

# Stop bound of the specification, from the first low cycle of the enable
STOP_BOUND = 496_624

# Longest wait of a hand-off behind a catch-up that is not held, and the
# recirculation of other channels' tokens ahead of any input
HANDOFF_WAIT = (tm.MAX_PASSES + 2) * (PASS_CYCLES + 24)
ORDER_WAIT = 24
ANSWER_CYCLES = PASS_CYCLES + 1

# Wait after a channel's last record that lets its stop go ahead with the record
# still queued
RECORD_WAIT = 197_185

# Cycles by which a stop may follow the first cycle that allows it, as its
# enable and the queued bit are registered
REGISTER_SLACK = 2


class Truth:
    """Burst arrival times and Doppler of one satellite."""

    def __init__(self, t0, period, doppler_hz, rate_hz_s):
        self.t0 = t0
        self.period = period
        self.doppler_hz = doppler_hz
        self.rate_hz_s = rate_hz_s
        self.toas = [float(t0)]

    def doppler_at(self, t):
        return self.doppler_hz + self.rate_hz_s * (t - self.t0) / tm.FS

    def word_at(self, t):
        return self.doppler_at(t) * 2**32 / tm.FS

    def burst_near(self, t):
        while self.toas[-1] < t + self.period:
            last = self.toas[-1]
            mid = last + self.period / 2
            self.toas.append(last + self.period * (1 - self.doppler_at(mid) / FC))
        return min(self.toas, key=lambda x: abs(x - t))


class Scenario:
    def __init__(self, name, seed, carrier_phase):
        self.name = name
        self.rng = random.Random(seed)
        self.bank = tm.Bank(carrier_phase)
        self.stim = []
        self.exp = []
        self.segment = 0
        self.now = 1000
        self.active = [tm.Config() for _ in range(tm.NUM_CHANNELS)]
        self.shadow = [None] * tm.NUM_CHANNELS
        self.window = [None] * tm.NUM_CHANNELS
        self.update = [None] * tm.NUM_CHANNELS
        self.truth = [None] * tm.NUM_CHANNELS
        self.acq_windows = []
        self.records = []
        self.acks = []
        self.lost = []

    # Output bookkeeping
    def emit(self, outputs):
        for stream, key, values in outputs:
            if stream == "rec":
                key = 32 * values.get("client", 0) + values["channel"]
                self.records.append(values)
            elif stream == "ack":
                self.acks.append(values)
            elif stream == "lost":
                self.lost.append(key)
            elif stream == "open":
                self.window[key] = values
            elif stream == "upd":
                self.update[key] = values
            elif stream == "acqw":
                self.acq_windows.append(values)
            self.exp.append("{} {} {} {}".format(stream, self.segment, key,
                                                  tm.encode(stream, values)))

    # Register model: CTRL at once, the rest shadowed while busy
    def write_cfg(self, c, cfg, wait=400):
        ch = self.bank.ch[c]
        self.stim.append("cfg {:x} {:x} {:x} {:x} {:x} {:x} {:x} {:x} {:x} {:x} {:x} {:x} {:x} {:x} "
                         "{:x} {:x} {:x} {:x} {:x} {:x}".format(
                             c, cfg.enable, cfg.warm, cfg.preamble, cfg.preamble_len, cfg.decim,
                             cfg.offsets, cfg.period, cfg.start, tm.mask(cfg.centre_freq, 32),
                             tm.mask(cfg.centre_rate, 32), cfg.lock_threshold, cfg.miss_limit,
                             cfg.gain_time, cfg.gain_freq, cfg.gain_rate, cfg.owner,
                             cfg.gain_rate_shift, cfg.gain_jerk, cfg.gain_jerk_shift))
        old = self.active[c]
        if ch.outstanding:
            self.shadow[c] = cfg
            self.active[c] = old.copy(enable=cfg.enable, warm=cfg.warm)
        else:
            self.shadow[c] = None
            self.active[c] = cfg
        self.settle_enable(c)
        self.wait(wait)

    def settle_enable(self, c):
        ch = self.bank.ch[c]
        cfg = self.active[c]
        if cfg.enable and not ch.running and not ch.outstanding:
            out, _ = self.bank.start(c, cfg, self.now)
            self.emit(out)
        elif not cfg.enable and ch.running:
            self.emit(self.bank.stop(c))

    # CTRL enable alone, written at once
    def ctrl(self, c, enable, wait=0):
        self.stim.append("enable {:x} {:x}".format(c, enable))
        self.active[c] = self.active[c].copy(enable=enable)
        self.settle_enable(c)
        if wait:
            self.wait(wait)

    # CTRL enable and warm together, written at once
    def ctrl_word(self, c, enable, warm, wait=0):
        self.stim.append("ctrl {:x} {:x} {:x}".format(c, enable, warm))
        self.active[c] = self.active[c].copy(enable=enable, warm=warm)
        self.settle_enable(c)
        if wait:
            self.wait(wait)

    # Record queues of the DMA, one per client, each holding its head record for the
    # given number of cycles before it leaves. Without a command a record leaves 6
    # cycles after it reaches the head, as one burst at full bus speed.
    def queue(self, client, cycles):
        assert cycles > 0
        self.stim.append("queue {:x} {:x}".format(client, cycles))

    # Keep every record in the client's queue until release, as a stalled bus does
    def freeze(self, client):
        self.stim.append("freeze {:x}".format(client))

    def release(self, client, cycles):
        self.stim.append("release {:x} {:x}".format(client, cycles))

    # Also flag a correlator result's record that enters beside its channel's record
    def strict(self):
        self.stim.append("strict 1")

    # Checks of the testbench's monitors, each at the point of the stimulus it stands in
    def longest(self, records):
        self.stim.append("longest {:x}".format(records))

    def overruns(self, records):
        self.stim.append("overruns {:x}".format(records))

    def abort_wait(self, c, cycles):
        self.stim.append("abortwait {:x} {:x}".format(c, cycles))

    def abort_lag(self, c, cycles):
        self.stim.append("abortlag {:x} {:x}".format(c, cycles))

    def stop_time(self, c, least, most):
        self.stim.append("stoptime {:x} {:x} {:x}".format(c, least, most))

    def timed_stops(self, count):
        self.stim.append("timedstops {:x}".format(count))

    def timed_beside(self, count):
        self.stim.append("timedbeside {:x}".format(count))

    def record_wait(self, c, seq, cycles):
        self.stim.append("recordwait {:x} {:x} {:x}".format(c, seq, cycles))

    def generation_wait(self, c, cycles):
        self.stim.append("generation {:x} {:x} {:x}".format(c, self.bank.ch[c].generation, cycles))

    def queued(self, client, c, value):
        self.stim.append("queued {:x} {:x} {:x}".format(client, c, value))

    def generation_is(self, c, generation):
        self.stim.append("generationis {:x} {:x}".format(c, generation))

    def busy(self, c, value):
        self.stim.append("busy {:x} {:x}".format(c, value))

    def handoff_timing(self, c, least_wait, most_wait, answer):
        self.stim.append("handoffcheck {:x} {:x} {:x} {:x}".format(c, least_wait, most_wait,
                                                                   answer))

    def wait(self, cycles):
        self.stim.append("wait {:x}".format(cycles))

    def set_now(self, now):
        self.now = now
        self.stim.append("now {:x}".format(now))

    def carrier(self, fc):
        self.bank.set_carrier(fc)
        self.stim.append("carrier {:x}".format(fc))
        self.wait(200)

    # Correlator result for the channel's outstanding window
    def result(self, c, status=tm.CORR_OK, cn0=CN0_GOOD, toa_noise=6, freq_noise=3, wait=300,
               toa_shift=0, resid=None, close_time=None, close_shift=0):
        window = self.window[c]
        update = self.update[c]
        decim = window["decim"]
        start = window["start"]
        if close_time is None:
            close_time = tm.mask(start + (window["length"] + 20) * decim + close_shift, 48)
        sample_time = tm.mask(start + 17 * decim + 1, 48)
        dt = tm.wrap(sample_time - update["epoch"], 48)
        nco_freq = tm.wrap(update["freq"] + ((tm.wrap(update["rate"], 32) * dt) >> 32), 32)
        res = dict(window=window, close_time=close_time, nco_sample_time=sample_time,
                   nco_phase=self.rng.getrandbits(32), nco_cycles=self.rng.getrandbits(32),
                   nco_freq=nco_freq, nco_rate=tm.wrap(update["rate"], 32), status=status,
                   toa=0, resid=0, angle=0, cn0=0)
        truth = self.truth[c]
        if status in (tm.CORR_OK, tm.CORR_EDGE) and truth is not None:
            centre = start + (window["offsets"] >> 1) * decim
            burst = truth.burst_near(centre) + toa_shift
            res["toa"] = tm.mask(int(round(burst * 64)) + self.rng.randint(-toa_noise, toa_noise),
                                 54)
            res["resid"] = tm.wrap(int(round(truth.word_at(burst))) - nco_freq
                                   + self.rng.randint(-freq_noise, freq_noise), 32)
            res["angle"] = self.rng.getrandbits(16)
            res["cn0"] = cn0
        elif status == tm.CORR_OK:
            res["toa"] = tm.mask((start + 8 * decim) * 64 + self.rng.randint(0, 63), 54)
            res["resid"] = self.rng.randint(-500, 500)
            res["angle"] = self.rng.getrandbits(16)
            res["cn0"] = cn0
        if resid is not None:
            res["resid"] = tm.wrap(resid, 32)
        self.stim.append("result {} {:x} {:x} {:x} {:x} {:x} {:x} {:x} {:x} {:x} {:x} {:x} "
                         "{:x}".format(tm.encode("open", window), close_time, start, sample_time,
                                       res["nco_phase"], res["nco_cycles"],
                                       tm.mask(res["nco_freq"], 32), tm.mask(res["nco_rate"], 32),
                                       status, res["toa"], tm.mask(res["resid"], 32),
                                       res["angle"], res["cn0"]))
        cfg_pending = self.shadow[c] is not None
        if cfg_pending:
            self.active[c] = self.shadow[c].copy(enable=self.active[c].enable,
                                                 warm=self.active[c].warm)
            self.shadow[c] = None
        out, _ = self.bank.result(res, self.active[c], cfg_pending)
        for item in out:
            if item[0] == "rec":
                item[2].setdefault("client", window["client"])
        self.emit(out)
        if not self.bank.ch[c].running:
            self.window[c] = None
            self.settle_enable(c)
        if wait:
            self.wait(wait)
        return res

    def handoff(self, c, generation, handoff_time, toa, freq, rate, wait=3000, held=False):
        self.stim.append("handoff {:x} {:x} {:x} {:x} {:x} {:x} {:x}".format(
            c, generation, handoff_time, toa, tm.mask(freq, 32), tm.mask(rate, 32), CN0_GOOD))
        self.emit(self.bank.handoff(dict(channel=c, generation=generation,
                                         handoff_time=handoff_time, toa=toa, freq=freq,
                                         rate=rate), self.active[c], held=held))
        self.wait(wait)

    def reset(self, cycles=5):
        self.stim.append("reset {:x}".format(cycles))
        self.segment += 1
        self.bank.reset()
        self.bank.set_carrier(self.fc)
        self.active = [tm.Config() for _ in range(tm.NUM_CHANNELS)]
        self.shadow = [None] * tm.NUM_CHANNELS
        self.window = [None] * tm.NUM_CHANNELS

    def write(self, folder):
        self.stim.append("end")
        with open(os.path.join(folder, self.name + ".stim"), "w") as handle:
            handle.write("\n".join(self.stim) + "\n")
        with open(os.path.join(folder, self.name + ".exp"), "w") as handle:
            handle.write("\n".join(self.exp) + ("\n" if self.exp else ""))


# Cycles from a close to the last result of its group reaching the head of
# the result stream, from the update timing budget
RESULT_BUDGET = 51_189


def rate_word(hz_per_s):
    return int(round(hz_per_s * 2**64 / tm.FS**2))


def freq_word(hz):
    return int(round(hz * 2**32 / tm.FS))


def jerk_eighth(gain_rate, shift):
    """Jerk gain and shift nearest to 1/8 of the rate correction."""
    jerk_shift = 31
    while jerk_shift > 0 and round(gain_rate * 2.0**(shift + jerk_shift - 15)) > 255:
        jerk_shift -= 1
    return min(255, round(gain_rate * 2.0**(shift + jerk_shift - 15))), jerk_shift


def loop_gains(period, pole):
    """Register gains that put the three poles of the predictor at one value."""
    freq = 1 - pole**3
    rate = 1.5 * (1 - pole)**2 * (1 + pole)
    jerk = (1 - pole)**3
    for shift in range(8):
        gain_rate = round(rate * 2**(34 - shift) / period)
        if gain_rate <= 65_535:
            break
    jerk_shift = 31
    while jerk_shift > 0 and round(jerk * 2**(22 + jerk_shift) / period) > 255:
        jerk_shift -= 1
    return dict(gain_freq=min(round(65_536 * freq), 65_535), gain_rate=gain_rate,
                gain_rate_shift=shift, gain_jerk=round(jerk * 2**(22 + jerk_shift) / period),
                gain_jerk_shift=jerk_shift)


# Settling of a frequency step to 1/16 and of a rate step to 1/4, by pole
SETTLE = {0.0: (3, 3), 0.5: (8, 7), 0.75: (10, 18), 0.9: (25, 62)}


def tracking_cfg(period, start, doppler_hz, rate_hz_s, warm=1, **kwargs):
    cfg = tm.Config(enable=1, warm=warm, preamble=0x9a3c_55f0_0ff0_c3a5, preamble_len=48,
                    decim=64, offsets=16, period=period, start=start,
                    centre_freq=freq_word(doppler_hz), centre_rate=rate_word(rate_hz_s),
                    lock_threshold=35 * 256, miss_limit=3, gain_time=32768, gain_freq=32768,
                    gain_rate=int(0.1 * 4 * 2**32 / period), owner=1)
    cfg = cfg.copy(**kwargs)
    if "gain_jerk" not in kwargs:
        cfg.gain_jerk, cfg.gain_jerk_shift = jerk_eighth(cfg.gain_rate, cfg.gain_rate_shift)
    return cfg


def start_scenario(name, seed, carrier_phase):
    sc = Scenario(name, seed, carrier_phase)
    sc.fc = FC
    sc.carrier(FC)
    sc.set_now(1000)
    return sc


def test_warm_ramp(seed, carrier_phase):
    """Warm start, pull-in and tracking of a Doppler ramp."""
    sc = start_scenario("warm_ramp", seed, carrier_phase)
    period = 60_000
    truth = Truth(40_000, period, 21_500.0, -310.0)
    sc.truth[3] = truth
    sc.write_cfg(3, tracking_cfg(period, 40_000, 21_480.0, 0.0, owner=2))
    for _ in range(40):
        sc.result(3)
    errors = [abs(tm.wrap(r["doppler"], 32) / 1000 - truth.doppler_at(r["toa"] / 64))
              for r in sc.records[-10:]]
    assert max(errors) < 5.0, errors
    assert sc.records[-1]["lock_state"] == tm.TRACKING

    # Saturate the time and phase differences
    sc.result(3, toa_shift=3e9, wait=20_000)
    sc.result(3, toa_shift=-3e9, wait=20_000)
    return sc


def test_skip(seed, carrier_phase):
    """A period shorter than window, epoch and settling skips periods."""
    sc = start_scenario("skip", seed, carrier_phase)
    period = 20_000
    sc.truth[4] = Truth(30_000, period, -5_000.0, 50.0)
    sc.write_cfg(4, tracking_cfg(period, 30_000, -5_000.0, 50.0, owner=0, gain_rate=2000))
    seqs = []

    # Close early, so that the second window meets its moved epoch exactly
    # Window, epoch and settling span 24,000 samples here.
    early = 2 * (period - 12_000) - tm.LEAD_STEP
    for _ in range(8):
        sc.result(4, close_shift=early)
        seqs.append(sc.window[4]["seq"])

    # Every second window cannot settle and yields a miss record of its own
    assert seqs == list(range(2, 18, 2)), seqs
    mine = [r for r in sc.records if r["channel"] == 4]
    assert [r["seq"] for r in mine] == list(range(len(mine))), [r["seq"] for r in mine]
    assert all(r["miss_reason"] == tm.MISS_NOT_SETTLED for r in mine if r["seq"] % 2)

    # A hand-off due at the window after an unsettled one is taken there
    # Zero Doppler keeps the grid on whole samples, so the hand-off window
    # settles exactly at its limit
    truth = Truth(31_000, period, 0.0, 0.0)
    sc.truth[14] = truth
    sc.write_cfg(14, tracking_cfg(period, 31_000, 0.0, 0.0, warm=0, owner=2,
                                  gain_rate=2000))
    for _ in range(3):
        sc.result(14, status=tm.CORR_EMPTY, close_shift=early)
    outstanding = sc.window[14]
    burst = truth.burst_near(outstanding["start"] - period + 8 * 64)
    handoff_time = tm.mask(outstanding["start"] + period - tm.EPOCH - tm.settle(64) + 1, 48)
    sc.handoff(14, sc.bank.ch[14].generation, handoff_time, int(round(burst * 64)), 0, 0)
    target = sc.acks[-1]["seq"]
    assert sc.acks[-1]["accepted"] == 1 and target == outstanding["seq"] + 2, sc.acks[-1]
    sc.result(14, status=tm.CORR_EMPTY, close_shift=early)
    assert sc.window[14]["seq"] == target and sc.window[14]["kind"] == tm.WIN_TRACK
    assert not sc.bank.ch[14].pending
    for _ in range(3):
        sc.result(14, close_shift=early)
    mine = channel_records(sc, 14)
    assert [r["seq"] for r in mine] == list(range(len(mine)))
    assert any(r["flags"] & tm.FLAG_HANDOFF for r in mine)

    # A carrier far below the band saturates the carrier constant
    sc.carrier(1_000_000)
    for _ in range(2):
        sc.result(4, close_shift=early)
    return sc


def test_loss(seed, carrier_phase):
    """Misses, coasting, loss of lock and the re-acquisition grid."""
    sc = start_scenario("loss", seed, carrier_phase)
    period = 50_000
    sc.truth[5] = Truth(25_000, period, 35_000.0, 380.0)
    sc.write_cfg(5, tracking_cfg(period, 25_000, 35_010.0, 380.0, owner=3, miss_limit=3))
    for _ in range(8):
        sc.result(5)
    sc.result(5, status=tm.CORR_EDGE)
    sc.result(5)
    sc.result(5, cn0=20 * 256)
    sc.result(5, status=tm.CORR_UNSETTLED)
    sc.result(5, status=tm.CORR_EDGE)
    assert sc.lost == [5], sc.lost
    for _ in range(6):
        sc.result(5, status=tm.CORR_EMPTY)
    assert len(sc.acq_windows) >= 6
    # The grid follows the last prediction, so the burst stays inside the window
    for acq in sc.acq_windows[-6:]:
        window = acq["window"]
        burst = sc.truth[5].burst_near(window["start"] + 8 * 64)
        assert window["start"] <= burst <= window["start"] + 16 * 64, (window["start"], burst)
    return sc


def test_handoff(seed, carrier_phase):
    """Cold start, hand-offs with and without a generation match, pull-in."""
    sc = start_scenario("handoff", seed, carrier_phase)
    period = 50_000
    truth = Truth(30_000, period, -12_000.0, 150.0)
    sc.truth[7] = truth
    cfg = tracking_cfg(period, 30_000, -12_300.0, 0.0, warm=0, owner=1)
    sc.write_cfg(7, cfg)
    sc.truth[8] = Truth(33_000, period, 9_000.0, 0.0)
    sc.write_cfg(8, tracking_cfg(period, 33_000, 9_000.0, 0.0, warm=1, owner=1))
    for _ in range(3):
        sc.result(7, status=tm.CORR_EMPTY)
        sc.result(8)

    # Stale generation, then a channel that is not acquiring
    generation = sc.bank.ch[7].generation
    last = sc.window[7]
    burst = truth.burst_near(last["start"] - period + 8 * 64)
    sc.handoff(7, (generation + 1) & 15, last["start"], int(burst * 64),
               freq_word(truth.doppler_at(burst)), rate_word(150.0))
    sc.handoff(8, sc.bank.ch[8].generation, last["start"], int(burst * 64), 0, 0)
    assert [a["accepted"] for a in sc.acks] == [0, 0]

    # Matching hand-off from a burst two windows back
    burst = truth.burst_near(last["start"] - 2 * period + 8 * 64)
    handoff_time = tm.mask(int(burst) + 3 * period // 2, 48)
    sc.handoff(7, generation, handoff_time, int(round(burst * 64)),
               freq_word(truth.doppler_at(burst)), rate_word(150.0))
    assert sc.acks[-1]["accepted"] == 1
    target = sc.acks[-1]["seq"]
    sc.handoff(7, sc.bank.ch[7].generation, handoff_time, int(burst * 64), 0, 0)
    assert sc.acks[-1]["accepted"] == 0
    while sc.window[7]["seq"] < target:
        sc.result(7, status=tm.CORR_EMPTY)
    assert sc.window[7]["kind"] == tm.WIN_TRACK
    for _ in range(8):
        sc.result(7)
    assert sc.records[-1]["lock_state"] == tm.TRACKING

    # An acknowledged hand-off dropped by a configuration epoch
    truth = Truth(36_000, period, 3_000.0, 0.0)
    sc.truth[12] = truth
    cfg = tracking_cfg(period, 36_000, 3_200.0, 0.0, warm=0, owner=2)
    sc.write_cfg(12, cfg)
    for _ in range(2):
        sc.result(12, status=tm.CORR_EMPTY)
    last = sc.window[12]
    burst = truth.burst_near(last["start"] - period + 8 * 64)
    sc.handoff(12, sc.bank.ch[12].generation, tm.mask(int(burst) + period // 2, 48),
               int(round(burst * 64)), freq_word(3_000.0), 0)
    assert sc.acks[-1]["accepted"] == 1
    sc.write_cfg(12, cfg.copy(centre_freq=freq_word(3_100.0)))
    for _ in range(3):
        sc.result(12, status=tm.CORR_EMPTY)
    assert not sc.bank.ch[12].pending and sc.window[12]["kind"] == tm.WIN_EMPTY

    # A hand-off for a channel that is not enabled
    sc.handoff(13, 0, 0, 0, 0, 0)
    assert sc.acks[-1]["accepted"] == 0
    return sc


def test_cfg_epoch(seed, carrier_phase):
    """Configuration epochs of a tracking and of an acquiring channel."""
    sc = start_scenario("cfg_epoch", seed, carrier_phase)
    period = 50_000
    sc.truth[2] = Truth(20_000, period, 1_000.0, -100.0)
    cfg = tracking_cfg(period, 20_000, 1_000.0, -100.0, owner=0)
    sc.write_cfg(2, cfg)
    cfg_acq = tracking_cfg(period, 26_000, 4_000.0, 0.0, warm=0, owner=2)
    sc.write_cfg(11, cfg_acq)
    for _ in range(4):
        sc.result(2)
        sc.result(11, status=tm.CORR_EMPTY)
    generation = sc.bank.ch[2].generation
    sc.write_cfg(2, cfg.copy(decim=72, offsets=24, gain_time=16384, period=52_000,
                             lock_threshold=30 * 256))
    sc.write_cfg(11, cfg_acq.copy(centre_freq=freq_word(-3_000.0), centre_rate=rate_word(60.0)))
    sc.result(2)
    assert sc.bank.ch[2].generation == (generation + 1) & 15
    assert sc.update[2]["decim"] == 72
    sc.result(11, status=tm.CORR_EMPTY)
    for _ in range(3):
        sc.result(2)
        sc.result(11, status=tm.CORR_EMPTY)
    assert any(r["flags"] & tm.FLAG_RETUNED for r in sc.records)
    return sc


def test_disable(seed, carrier_phase):
    """Disable with abort, a result after disable, and re-enable."""
    sc = start_scenario("disable", seed, carrier_phase)
    period = 50_000
    sc.truth[9] = Truth(21_000, period, -30_000.0, -200.0)
    cfg = tracking_cfg(period, 21_000, -30_000.0, -200.0, owner=3)
    sc.write_cfg(9, cfg)
    sc.truth[10] = Truth(24_000, period, 2_000.0, 0.0)
    cfg10 = tracking_cfg(period, 24_000, 2_000.0, 0.0, owner=0, warm=0)
    sc.write_cfg(10, cfg10)
    for _ in range(4):
        sc.result(9)
        sc.result(10, status=tm.CORR_EMPTY)

    # Abort the armed window and enable again before its record
    sc.write_cfg(9, cfg.copy(enable=0))
    sc.set_now(600_000)
    sc.write_cfg(9, cfg.copy(enable=1, start=700_000))
    assert sc.bank.ch[9].outstanding and not sc.bank.ch[9].running
    sc.truth[9] = Truth(700_000, period, -30_000.0, -200.0)
    sc.result(9, status=tm.CORR_ABORTED)
    assert sc.bank.ch[9].running
    for _ in range(3):
        sc.result(9)

    # Window closed before the disable: its record and nothing else
    sc.write_cfg(10, cfg10.copy(enable=0))
    sc.result(10, status=tm.CORR_OK)
    assert not sc.bank.ch[10].outstanding
    return sc


def test_disable_pulse(seed, carrier_phase):
    """Enable dropped for six cycles and for one cycle while the start is still in
    the datapath, and dropped for good."""
    sc = start_scenario("disable_pulse", seed, carrier_phase)
    period = 50_000
    start = sc.now + 200_000

    # Disable and enable again: one abort, then a restart after the aborted record
    for c, low in [(0, 6), (1, 0)]:
        sc.truth[c] = Truth(start, period, 1_500.0 * (c + 1), 0.0)
        cfg = tracking_cfg(period, start, 1_500.0 * (c + 1), 0.0, owner=c)
        sc.write_cfg(c, cfg, wait=20)
        generation = sc.bank.ch[c].generation
        sc.ctrl(c, 0, wait=low)
        sc.ctrl(c, 1, wait=400)
        assert sc.bank.ch[c].outstanding and not sc.bank.ch[c].running
        sc.result(c, status=tm.CORR_ABORTED)
        assert sc.records[-1]["miss_reason"] == tm.MISS_ABORTED
        assert sc.bank.ch[c].generation == (generation + 2) & 15
        assert sc.window[c]["seq"] == 0
        for _ in range(3):
            sc.result(c)
        assert [r["seq"] for r in channel_records(sc, c)] == [0, 0, 1, 2]

    # Disable that stays
    sc.truth[2] = Truth(start, period, -2_000.0, 0.0)
    sc.write_cfg(2, tracking_cfg(period, start, -2_000.0, 0.0, owner=2), wait=20)
    sc.ctrl(2, 0, wait=400)
    sc.result(2, status=tm.CORR_ABORTED)
    assert not sc.bank.ch[2].outstanding and not sc.bank.ch[2].running
    return sc


def test_centre_limit(seed, carrier_phase):
    """Acquiring search centres that ramp into the 40 kHz limit from either side."""
    sc = start_scenario("centre_limit", seed, carrier_phase)
    period = 200_000
    for c, sign in [(4, 1), (5, -1)]:
        cfg = tracking_cfg(period, 30_000 + 1_000 * c, sign * 39_990.0, sign * 400.0, warm=0,
                           owner=c % 4)
        sc.write_cfg(c, cfg)
    for _ in range(8):
        for c in (4, 5):
            sc.result(c, status=tm.CORR_EMPTY)
    assert sc.bank.ch[4].freq == tm.CENTRE_LIMIT
    assert sc.bank.ch[5].freq == -tm.CENTRE_LIMIT
    return sc


def test_back_to_back(seed, carrier_phase):
    """All 24 channels with results back to back."""
    sc = start_scenario("back_to_back", seed, carrier_phase)
    period = 60_000
    for c in range(tm.NUM_CHANNELS):
        t0 = 30_000 + 500 * c
        sc.truth[c] = Truth(t0, period, -38_000.0 + 3_300.0 * c, -400.0 + 35.0 * c)
        sc.write_cfg(c, tracking_cfg(period, t0, -38_000.0 + 3_300.0 * c, -400.0 + 35.0 * c,
                                     owner=c % 4, warm=int(c % 3 != 0)), wait=0)
    sc.wait(200)
    for _ in range(5):
        for c in range(tm.NUM_CHANNELS):
            status = tm.CORR_OK if sc.window[c]["kind"] == tm.WIN_TRACK else tm.CORR_EMPTY
            sc.result(c, status=status, wait=0)
        sc.wait(400)
    return sc


def test_reset(seed, carrier_phase):
    """Reset in mid-traffic and a start in the first cycle after it."""
    sc = start_scenario("reset", seed, carrier_phase)
    period = 60_000
    for c in range(0, tm.NUM_CHANNELS, 3):
        sc.truth[c] = Truth(30_000 + c, period, 1_000.0 * c, 10.0 * c)
        sc.write_cfg(c, tracking_cfg(period, 30_000 + c, 1_000.0 * c, 10.0 * c, owner=1),
                     wait=0)
    sc.wait(200)
    for c in range(0, tm.NUM_CHANNELS, 3):
        sc.result(c, wait=0)
    sc.wait(7)
    sc.reset()
    sc.truth[6] = Truth(80_000, period, 500.0, 0.0)
    sc.write_cfg(6, tracking_cfg(period, 80_000, 500.0, 0.0, owner=2))
    for _ in range(4):
        sc.result(6)
    return sc



class StepTruth(Truth):
    """A Doppler that jumps by a fixed step at one sample time."""

    def __init__(self, t0, period, doppler_hz, step_time, step_hz):
        self.step_time = step_time
        self.step_hz = step_hz
        super().__init__(t0, period, doppler_hz, 0.0)

    def doppler_at(self, t):
        return self.doppler_hz + (self.step_hz if t >= self.step_time else 0.0)


class RateStepTruth(Truth):
    """A Doppler rate that starts at the burst of one window."""

    def __init__(self, t0, period, doppler_hz, step_window, rate_hz_s):
        super().__init__(t0, period, doppler_hz, 0.0)
        self.step_rate = rate_hz_s
        self.step_time = float("inf")
        self.step_time = self.burst_near(t0 + step_window * period)

    def doppler_at(self, t):
        return self.doppler_hz + self.step_rate * max(0.0, t - self.step_time) / tm.FS


def lead(cfg):
    """Samples from the enable to the earliest first window that can settle."""
    guard = 0 if cfg.warm else tm.guard_rows(cfg.decim) * cfg.decim + tm.OFFER_MARGIN
    return (20 + (cfg.offsets >> 1)) * cfg.decim + guard + tm.LEAD


def channel_records(sc, c):
    return [r for r in sc.records if r["channel"] == c]


def test_first_window(seed, carrier_phase):
    """START one sample below the lead, exactly at it, and far behind the enable."""
    sc = start_scenario("first_window", seed, carrier_phase)
    period = 50_000
    now = 200_000
    sc.set_now(now)
    # An acquiring window must also settle for the guard rows of its snapshot
    cases = []
    for c, warm, offset in [(0, 1, -1), (1, 1, 0), (2, 0, -1), (3, 0, 0)]:
        probe = tracking_cfg(period, 0, 0.0, 0.0, warm=warm)
        cases.append((c, tm.mask(now + lead(probe) + offset, 48), warm))
    for c, start, warm in cases:
        sc.truth[c] = Truth(start, period, 2_000.0 * c, 0.0)
        sc.write_cfg(c, tracking_cfg(period, start, 2_000.0 * c, 0.0, warm=warm, owner=c),
                     wait=0)
    sc.wait(400)

    # A window below the lead is not opened but still gives record 0
    for c, start, warm in cases:
        first = channel_records(sc, c)
        opened = sc.window[c]["seq"]
        if start == tm.mask(now + lead(tracking_cfg(period, 0, 0.0, 0.0, warm=warm)) - 1, 48):
            assert opened == 1 and len(first) == 1, (c, opened, first)
            reason = tm.MISS_NOT_SETTLED if warm else tm.MISS_ACQUIRING
            assert first[0]["seq"] == 0 and first[0]["miss_reason"] == reason
            assert first[0]["toa"] == start << 6
        else:
            assert opened == 0 and not first, (c, opened, first)

    # Later windows go on with contiguous sequence numbers
    for _ in range(4):
        for c, _, warm in cases:
            sc.result(c, status=tm.CORR_OK if warm else tm.CORR_EMPTY, wait=0)
        sc.wait(300)
    for c, _, _ in cases:
        seqs = [r["seq"] for r in channel_records(sc, c)]
        assert seqs == list(range(len(seqs))), (c, seqs)

    # A start far behind the enable yields MAX_PASSES records before its window
    sc.set_now(tm.mask(now + 300 * period, 48))
    sc.truth[5] = Truth(now, period, -1_500.0, 0.0)
    sc.write_cfg(5, tracking_cfg(period, now, -1_500.0, 0.0, owner=2), wait=25_000)
    first = channel_records(sc, 5)
    assert len(first) == tm.MAX_PASSES and sc.window[5]["seq"] == tm.MAX_PASSES
    assert [r["seq"] for r in first] == list(range(tm.MAX_PASSES))
    sc.result(5, status=tm.CORR_UNSETTLED)
    sc.result(5)
    seqs = [r["seq"] for r in channel_records(sc, 5)]
    assert seqs == list(range(len(seqs))), seqs
    return sc


def test_rate_shift(seed, carrier_phase):
    """A frequency step at the shortest period, removed with the rate gain shift."""
    sc = start_scenario("rate_shift", seed, carrier_phase)
    period = 32_768
    doppler = 12_000.0
    step_hz = 60.0
    step_count = 12
    truth = StepTruth(50_000, period, doppler, 50_000 + (step_count - 0.5) * period, step_hz)
    sc.truth[6] = truth
    sc.write_cfg(6, tracking_cfg(period, 50_000, doppler, 0.0, owner=1, gain_freq=65_535,
                                 gain_rate=0x8000, gain_rate_shift=4))
    residuals = []
    for _ in range(step_count + 12):
        res = sc.result(6, wait=200)
        residuals.append(tm.wrap(res["resid"], 32))
    assert all(r["flags"] & tm.FLAG_MEASURED for r in channel_records(sc, 6))

    # The first window after the step sees it in full, and from the fourth on
    # every residual stays below a sixteenth of it
    size = freq_word(step_hz)
    after = residuals[step_count:]
    assert abs(after[0] - size) < size // 16, after
    assert all(abs(r) < size // 16 for r in after[3:]), after
    print("tracking model: rate_shift residuals after the step {}".format(after[:8]))

    # The largest gains at the largest shift reach the limits of the rate and jerk
    sc.write_cfg(6, tracking_cfg(period, 50_000, doppler, 0.0, owner=1, gain_freq=65_535,
                                 gain_rate=0xffff, gain_rate_shift=7))
    for _ in range(3):
        sc.result(6, wait=200)
    return sc


def step_channels(sc, period, pole, freq_channel, rate_channel, step_window, step_hz, rate_hz_s):
    """A frequency step on one channel and a rate step on another, with pole-placed gains."""
    gains = loop_gains(period, pole)
    settle_freq, settle_rate = SETTLE[pole]
    doppler = 9_000.0
    sc.truth[freq_channel] = StepTruth(50_000, period, doppler,
                                       50_000 + (step_window - 0.5) * period, step_hz)
    sc.truth[rate_channel] = RateStepTruth(52_000, period, -doppler, step_window, rate_hz_s)
    sc.write_cfg(freq_channel, tracking_cfg(period, 50_000, doppler, 0.0, owner=1, **gains),
                 wait=0)
    sc.write_cfg(rate_channel, tracking_cfg(period, 52_000, -doppler, 0.0, owner=2, **gains))
    freq_resid = []
    rate_resid = []
    for _ in range(step_window + max(settle_freq, settle_rate) + 12):
        freq_resid.append(tm.wrap(sc.result(freq_channel, wait=0)["resid"], 32))
        rate_resid.append(tm.wrap(sc.result(rate_channel, wait=200)["resid"], 32))
    for c in (freq_channel, rate_channel):
        assert all(r["flags"] & tm.FLAG_MEASURED for r in channel_records(sc, c))

    # The window after the step sees it in full, and the residuals settle as specified
    size = freq_word(step_hz)
    after = freq_resid[step_window:]
    assert abs(after[0] - size) < size // 16, after
    assert all(abs(r) < size // 16 for r in after[settle_freq:]), after
    drift = rate_hz_s * period / tm.FS * 2**32 / tm.FS
    ramp = rate_resid[step_window:]
    assert all(abs(r) < drift / 4 for r in ramp[settle_rate:]), (drift, ramp)
    print("tracking model: pole {} at period {}: frequency step residuals {}, rate step "
          "residuals {} (drift {:.0f} words a period)".format(
              pole, period, after[:settle_freq + 1], ramp[:settle_rate + 1], drift))


def test_step_short(seed, carrier_phase):
    """Frequency and rate steps at the shortest period with the gains of pole 0.5."""
    sc = start_scenario("step_short", seed, carrier_phase)
    step_channels(sc, 32_768, 0.5, 6, 7, 12, 60.0, 400.0)
    return sc


def test_step_long(seed, carrier_phase):
    """Frequency and rate steps at the longest period with the gains of pole 0."""
    sc = start_scenario("step_long", seed, carrier_phase)
    step_channels(sc, 2**31 - 1, 0.0, 3, 4, 4, 60.0, 0.2)
    return sc


def test_saturate(seed, carrier_phase):
    """Residuals of a large step drive every predictor word to its limits and back."""
    sc = start_scenario("saturate", seed, carrier_phase)
    tm.LIMITED.clear()
    period = 2**32 - 1
    wild = dict(gain_freq=65_535, gain_rate=65_535, gain_rate_shift=7, gain_jerk=255,
                gain_jerk_shift=0)
    sc.write_cfg(9, tracking_cfg(period, 40_000, 13_000.0, 0.0, owner=3, **wild))
    step = freq_word(10_000.0)
    for resid in [step] * 4 + [-step] * 6 + [step] * 2:
        sc.result(9, resid=resid)

    # At the shortest period the propagated rate reaches both limits too
    sc.write_cfg(10, tracking_cfg(32_768, 41_000, -13_000.0, 0.0, owner=0, **wild))
    for resid in [step] * 3 + [-step] * 5:
        sc.result(10, resid=resid)
    words = ["cr", "cj", "W", "J", "F", "F'", "W'"]
    missing = [w + side for w in words for side in "+-" if not tm.LIMITED.get(w + side)]
    assert not missing, (missing, tm.LIMITED)
    print("tracking model: saturate limited {}".format(sorted(tm.LIMITED.items())))
    return sc


def test_noise(seed, carrier_phase):
    """A channel at low C/N0 whose measurements include false peaks with large residuals."""
    sc = start_scenario("noise", seed, carrier_phase)
    tm.LIMITED.clear()
    rng = random.Random(seed * 31 + 5)
    period = 32_768
    sc.truth[11] = Truth(45_000, period, 25_000.0, -120.0)
    sc.write_cfg(11, tracking_cfg(period, 45_000, 25_000.0, -120.0, owner=1,
                                  lock_threshold=12 * 256, miss_limit=0,
                                  **loop_gains(period, 0.9)))
    for _ in range(300):
        pick = rng.random()
        if pick < 0.01:
            resid = rng.choice([-(1 << 31), (1 << 31) - 1])
        elif pick < 0.06:
            resid = rng.randint(-(1 << 21), 1 << 21)
        else:
            resid = None
        sc.result(11, cn0=14 * 256, toa_noise=16 * 64, freq_noise=1 << 14, resid=resid,
                  wait=120)
    assert all(r["flags"] & tm.FLAG_MEASURED for r in channel_records(sc, 11))
    assert tm.LIMITED.get("cr+") and tm.LIMITED.get("cr-"), tm.LIMITED
    print("tracking model: noise limited {}".format(sorted(tm.LIMITED.items())))
    return sc


def random_cfg(rng, c, start):
    """Channel settings with a period that sometimes forces skipped periods."""
    decim = rng.choice([64, 64, 80, 128, 256])
    offsets = rng.choice([8, 16, 32, 64])
    busy = (offsets + 275) * decim + tm.EPOCH + 20 * decim
    period = busy + rng.randint(-busy // 4, 60_000)
    doppler = rng.uniform(-39_000.0, 39_000.0)
    rate = rng.uniform(-400.0, 400.0)
    cfg = tracking_cfg(period, start, doppler + rng.uniform(-20.0, 20.0), rate,
                       warm=rng.randint(0, 1), owner=c % 4, decim=decim, offsets=offsets,
                       miss_limit=rng.randint(1, 5),
                       gain_rate=min(65_535, int(0.1 * 4 * 2**32 / period)))
    return cfg, Truth(start, period, doppler, rate)


def test_random(seed, carrier_phase):
    """Random traffic on all channels: results, misses, retunes, stops and hand-offs."""
    sc = start_scenario("random", seed, carrier_phase)
    rng = random.Random(seed * 7919 + 17)
    cfgs = [None] * tm.NUM_CHANNELS
    for c in range(tm.NUM_CHANNELS):
        cfgs[c], sc.truth[c] = random_cfg(rng, c, 40_000 + 1_000 * c)
        sc.write_cfg(c, cfgs[c], wait=0)
    sc.wait(200)
    for _ in range(1200):
        c = rng.randrange(tm.NUM_CHANNELS)
        ch = sc.bank.ch[c]
        action = rng.random()
        if not ch.outstanding:
            if action < 0.3:
                sc.set_now(tm.mask(sc.now + rng.randint(0, 50_000), 48))
                cfgs[c], sc.truth[c] = random_cfg(rng, c, tm.mask(sc.now + 60_000, 48))
                sc.write_cfg(c, cfgs[c], wait=150)
            continue
        if action < 0.02 and ch.running:
            sc.write_cfg(c, cfgs[c].copy(enable=0), wait=150)
            continue
        if action < 0.06 and ch.running:
            cfgs[c] = cfgs[c].copy(gain_time=rng.randint(0, 65_535),
                                   gain_freq=rng.randint(0, 65_535),
                                   lock_threshold=rng.randint(30, 40) * 256,
                                   centre_freq=freq_word(rng.uniform(-39_000.0, 39_000.0)),
                                   offsets=rng.choice([8, 16, 32]))
            sc.write_cfg(c, cfgs[c], wait=150)
            continue
        if action < 0.12 and ch.running and ch.lock == tm.ACQUIRING:
            window = sc.window[c]
            burst = sc.truth[c].burst_near(window["start"] - cfgs[c].period)
            generation = ch.generation if rng.random() < 0.8 else (ch.generation + 3) & 15
            sc.handoff(c, generation, tm.mask(window["start"] - rng.randint(0, 20_000), 48),
                       int(round(burst * 64)), freq_word(sc.truth[c].doppler_at(burst)),
                       rate_word(sc.truth[c].rate_hz_s), wait=rng.choice([0, 150]))
            continue
        if sc.window[c] is None:
            status = tm.CORR_ABORTED
        elif sc.window[c]["kind"] == tm.WIN_EMPTY:
            status = rng.choice([tm.CORR_EMPTY] * 9 + [tm.CORR_ABORTED])
        else:
            status = rng.choice([tm.CORR_OK] * 12 + [tm.CORR_EDGE, tm.CORR_UNSETTLED])
        cn0 = rng.choice([CN0_GOOD] * 6 + [25 * 256])
        stale = not ch.running
        sc.result(c, status=status, cn0=cn0, wait=150 if stale else rng.choice([0, 0, 60]))
    sc.wait(2000)
    return sc

def test_enable_passes(seed, carrier_phase):
    """Starts whose first window settles 254 windows after the enable, and one
    that reaches MAX_PASSES and opens a window that cannot settle."""
    sc = start_scenario("enable_passes", seed, carrier_phase)
    period = 20_000
    now = 5_000_000
    sc.set_now(now)
    sc.stim.append("epochs 1")

    # START whose window p0 is the first that settles, on a grid of whole samples
    def start_for(cfg, first):
        guard = 0 if cfg.warm else tm.guard_rows(cfg.decim) * cfg.decim + tm.OFFER_MARGIN
        return tm.mask(now + tm.LEAD + tm.LEAD_STEP * first + guard
                       + (20 + (cfg.offsets >> 1)) * cfg.decim - first * period, 48)

    cases = [(0, 1, 254), (1, 0, 254), (2, 1, 256)]
    for c, warm, first in cases:
        cfg = tracking_cfg(period, 0, 0.0, 0.0, warm=warm, owner=c, gain_rate=2000)
        cfg.start = start_for(cfg, first)
        sc.truth[c] = Truth(cfg.start, period, 0.0, 0.0)
        sc.write_cfg(c, cfg, wait=0)
    sc.wait(25_000)

    # Each update leaves before an epoch that moved by LEAD_STEP per window
    for c, warm, first in cases:
        opened = min(first, tm.MAX_PASSES)
        assert sc.window[c]["seq"] == opened, (c, sc.window[c]["seq"])
        assert sc.update[c]["epoch"] == now + tm.LEAD + tm.LEAD_STEP * opened
        assert sc.bank.ch[c].win_unsettled == int(first > tm.MAX_PASSES)
        assert [r["seq"] for r in channel_records(sc, c)] == list(range(opened))
    assert sc.acq_windows[-1]["window"]["seq"] == 254

    # The window opened unsettled is never measured, the next one is
    for c, warm, _ in cases:
        sc.result(c, status=tm.CORR_OK if warm else tm.CORR_EMPTY)
    record = channel_records(sc, 2)[-1]
    assert record["miss_reason"] == tm.MISS_NOT_SETTLED and not record["flags"] & tm.FLAG_MEASURED
    for c, warm, _ in cases:
        sc.result(c, status=tm.CORR_OK if warm else tm.CORR_EMPTY)
    assert any(r["flags"] & tm.FLAG_MEASURED for r in channel_records(sc, 2)
               if r["seq"] > tm.MAX_PASSES)
    return sc


def test_snapshot_epoch(seed, carrier_phase):
    """At R = 256 an offered window settles on its snapshot start, the others on
    their own start."""
    sc = start_scenario("snapshot_epoch", seed, carrier_phase)
    sc.stim.append("epochs 1")

    # The next window starts 288 samples past the settling limit of its own start
    period = 84_000
    base = dict(decim=256, offsets=16, owner=1)
    start = tm.mask(sc.now + 20_000, 48)
    for c, warm in [(4, 0), (5, 1), (6, 0)]:
        sc.truth[c] = Truth(start, period, 0.0, 0.0)
        sc.write_cfg(c, tracking_cfg(period, start, 0.0, 0.0, warm=warm, **base), wait=0)
    sc.wait(400)
    for _ in range(4):
        sc.result(4, status=tm.CORR_EMPTY)
        sc.result(5)
    assert [w["window"]["seq"] for w in sc.acq_windows if w["window"]["channel"] == 4] == \
        [0, 2, 4, 6, 8], sc.acq_windows
    assert sc.window[5]["seq"] == 4
    skipped = [r for r in channel_records(sc, 4) if r["seq"] % 2]
    assert skipped and all(r["miss_reason"] == tm.MISS_ACQUIRING and r["cn0"] == 0
                           for r in skipped)

    # Windows before a pending hand-off are not offered and settle on their start
    sc.result(6, status=tm.CORR_EMPTY)
    outstanding = sc.window[6]
    sc.handoff(6, sc.bank.ch[6].generation, tm.mask(outstanding["start"] + period, 48),
               (outstanding["start"] + 8 * 256 - period) << 6, 0, 0)
    target = sc.acks[-1]["seq"]
    assert sc.acks[-1]["accepted"] == 1 and target == outstanding["seq"] + 2, sc.acks[-1]
    offers = len(sc.acq_windows)
    sc.result(6, status=tm.CORR_EMPTY)
    assert sc.window[6]["seq"] == outstanding["seq"] + 1 and len(sc.acq_windows) == offers
    sc.result(6, status=tm.CORR_EMPTY)
    assert sc.window[6]["seq"] == target and sc.window[6]["kind"] == tm.WIN_TRACK
    return sc


def test_handoff_long(seed, carrier_phase):
    """The longest hand-off search holds the acquiring channel's result while 24
    windows that closed together come in at the correlator's pace."""
    sc = start_scenario("handoff_long", seed, carrier_phase)
    period = 32_768
    start = tm.mask(sc.now + 5_000, 48)
    for c in range(tm.NUM_CHANNELS):
        warm = int(c != 0)
        doppler = 0.0 if c == 0 else 150.0 * c - 1_800.0
        sc.truth[c] = Truth(start, period, doppler, 0.0)
        sc.write_cfg(c, tracking_cfg(period, start, doppler, 0.0, warm=warm, owner=c % 4),
                     wait=0)
    sc.wait(400)
    outstanding = sc.window[0]
    assert all(sc.window[c]["start"] == outstanding["start"] for c in range(tm.NUM_CHANNELS))

    # A peak m periods back takes m + 1 propagations, so 64 is refused and 63 kept
    generation = sc.bank.ch[0].generation
    for back, wait in [(tm.HANDOFF_PASSES, 5_000), (tm.HANDOFF_PASSES - 1, 0)]:
        toa = tm.mask((start - back * period) << 6, 54)
        sc.handoff(0, generation, start, toa, 0, 0, wait=wait)
    assert [(a["accepted"], a["seq"]) for a in sc.acks] == [(0, 0), (1, 1)], sc.acks

    # Results every 2,048 cycles from the close, the searching channel first
    window = sc.window[0]
    sc.set_now(tm.mask(window["start"] + (window["length"] + 20) * window["decim"], 48))
    sc.stim.append("epochs 1")
    sc.result(0, status=tm.CORR_EMPTY, wait=2_048)
    for c in range(1, tm.NUM_CHANNELS):
        sc.result(c, wait=2_048)
    assert sc.window[0]["kind"] == tm.WIN_TRACK and sc.window[0]["seq"] == 1
    return sc


def test_catch_up(seed, carrier_phase):
    """Results of windows opened far behind their grid, taken at the end of the
    update budget, test MAX_PASSES further windows and still update in time."""
    sc = start_scenario("catch_up", seed, carrier_phase)
    period = 32_768
    now = 40_000_000
    sc.set_now(now)

    # Start about 414.5 periods back, so the window opened unsettled lies about 160
    # periods back and the MAX_PASSES windows after its result end 95.5 periods
    # ahead, just short of the epoch that moved by LEAD_STEP for each of them
    cases = [(0, 1), (1, 0)]
    first = tm.mask(now - 415 * period + 16_000, 48)
    for c, warm in cases:
        sc.truth[c] = Truth(first, period, 0.0, 0.0)
        sc.write_cfg(c, tracking_cfg(period, first, 0.0, 0.0, warm=warm, owner=c), wait=0)
    sc.wait(25_000)
    for c, _ in cases:
        assert sc.window[c]["seq"] == tm.MAX_PASSES and sc.bank.ch[c].win_unsettled

    # Close both windows at once and take the results as late as the budget allows
    close = tm.mask(now + 2_000, 48)
    sc.set_now(close)
    sc.stim.append("epochs 1")
    sc.wait(RESULT_BUDGET)
    for c, warm in cases:
        sc.result(c, status=tm.CORR_OK if warm else tm.CORR_EMPTY, close_time=close, wait=0)
    sc.wait(25_000)

    # MAX_PASSES windows fail again, each moving the epoch by LEAD_STEP
    last = 2 * tm.MAX_PASSES + 1
    for c, warm in cases:
        assert sc.window[c]["seq"] == last and not sc.bank.ch[c].win_unsettled
        assert sc.update[c]["epoch"] == close + tm.EPOCH + tm.LEAD_STEP * tm.MAX_PASSES
        mine = channel_records(sc, c)
        assert [r["seq"] for r in mine] == list(range(last)), c
        reason = tm.MISS_NOT_SETTLED if warm else tm.MISS_ACQUIRING
        assert all(r["miss_reason"] == reason for r in mine[tm.MAX_PASSES + 1:])
    print("tracking model: catch_up results taken {} cycles after the close, update epoch "
          "{} samples after it".format(RESULT_BUDGET, tm.EPOCH + tm.LEAD_STEP * tm.MAX_PASSES))

    # The channels go on from the window that settled
    for c, warm in cases:
        sc.result(c, status=tm.CORR_OK if warm else tm.CORR_EMPTY, wait=0)
    sc.wait(300)
    for c, _ in cases:
        assert sc.window[c]["seq"] == last + 1
    return sc


def lone_catch_up(delay, stop, windows, result=False):
    """Records of unsettled windows that the catch-up of a channel writes, counted
    from the cycle its first pass is taken, with a stop pending from cycle stop and
    each of its records queued for delay cycles. Returns the count and whether a
    closing pass ended the catch-up."""
    last = RECORD_LATENCY if result else None
    check = PASS_CYCLES
    records = 0
    held = 0
    while True:
        # The bank reads its registered copy of the bit, one cycle old
        queued = last is not None and last < check - 1 <= last + delay
        if last is not None:
            assert abs(check - 1 - (last + delay)) > TIMING_MARGIN, (check, last, delay)
        if held:
            assert abs(stop - check) > TIMING_MARGIN, (stop, check)
        if queued and held < tm.HOLD_MAX:
            held += 1
            check += PASS_CYCLES
            continue
        if held and stop <= check:
            return records + 1, True
        records += 1
        if records == windows:
            return records, False
        last = check + RECORD_LATENCY
        held = 0
        check += PASS_CYCLES


def test_queue_hold(seed, carrier_phase):
    """Catch-up records of a start and of a result meet record queues that hold
    each record for 150 cycles, longer than the bank takes to test a window. Each
    further window waits until the channel's own record has left, so no queue
    holds two records of the channel, and the epoch moves only for tested
    windows. A queue slower than HOLD_MAX held passes then lets each window be
    tested after HOLD_MAX holds, with its update still in time."""
    sc = start_scenario("queue_hold", seed, carrier_phase)
    for client in (0, 1):
        sc.queue(client, 150)
    period = 32_768
    now = 40_000_000
    sc.set_now(now)
    sc.stim.append("epochs 1")

    # Start 300 periods back, so the window opened after MAX_PASSES lies 45 back
    cases = [(0, 1), (1, 0)]
    first = tm.mask(now - 300 * period, 48)
    for c, warm in cases:
        sc.truth[c] = Truth(first, period, 0.0, 0.0)
        sc.write_cfg(c, tracking_cfg(period, first, 0.0, 0.0, warm=warm, owner=c), wait=0)
    sc.wait(70_000)
    for c, _ in cases:
        assert sc.window[c]["seq"] == tm.MAX_PASSES and sc.bank.ch[c].win_unsettled
        assert sc.update[c]["epoch"] == tm.mask(now + tm.LEAD + tm.LEAD_STEP * tm.MAX_PASSES, 48)

    # The result of that window tests the rest of its grid
    close = tm.mask(now + 2_000, 48)
    sc.set_now(close)
    for c, warm in cases:
        sc.result(c, status=tm.CORR_OK if warm else tm.CORR_EMPTY, close_time=close, wait=0)
    sc.wait(20_000)
    for c, warm in cases:
        assert not sc.bank.ch[c].win_unsettled
        mine = channel_records(sc, c)
        assert [r["seq"] for r in mine] == list(range(sc.window[c]["seq"])), c
        tested = sc.window[c]["seq"] - tm.MAX_PASSES - 1
        assert tested > 40, tested
        assert sc.update[c]["epoch"] == tm.mask(close + tm.EPOCH + tm.LEAD_STEP * tested, 48)

    # The channels go on from the window that settled
    for c, warm in cases:
        sc.result(c, status=tm.CORR_OK if warm else tm.CORR_EMPTY, wait=0)
    sc.wait(300)
    sc.longest(1)
    sc.overruns(0)

    # A queue that holds each record for 199,000 cycles outlasts HOLD_MAX holds, so
    # every record of a channel started 3 periods back after its first enters
    # beside the one before it
    sc.queue(2, 199_000)
    now = tm.mask(now + 3 * period, 48)
    sc.set_now(now)
    behind = tm.mask(now - 3 * period, 48)
    sc.truth[2] = Truth(behind, period, 0.0, 0.0)
    sc.write_cfg(2, tracking_cfg(period, behind, 0.0, 0.0, warm=1, owner=2), wait=0)
    opened = sc.window[2]["seq"]
    assert opened > 2, opened
    records, closed = lone_catch_up(199_000, 1 << 40, opened)
    assert records == opened and not closed
    sc.wait(opened * (tm.HOLD_MAX + 1) * PASS_CYCLES + 1_000)
    sc.longest(2)
    sc.overruns(opened - 1)
    assert [r["seq"] for r in channel_records(sc, 2)] == list(range(opened))
    assert sc.update[2]["epoch"] == tm.mask(now + tm.LEAD + tm.LEAD_STEP * opened, 48)
    print("tracking model: queue_hold tests {} windows after HOLD_MAX holds".format(opened - 1))
    sc.result(2, wait=300)
    return sc


def test_queue_shared(seed, carrier_phase):
    """Three channels of one client catch up together while its record queue
    holds each record for 8,100 cycles. Each channel waits only for its own
    record, which can stand behind those of the other two for up to 24,300
    cycles, and no record is lost or queued beside another of its channel."""
    sc = start_scenario("queue_shared", seed, carrier_phase)
    sc.strict()
    sc.queue(1, 8_100)
    period = 32_768
    now = 40_000_000
    sc.set_now(now)
    sc.stim.append("epochs 1")

    # Start three channels of client 1 six periods back
    channels = [3, 4, 5]
    behind = tm.mask(now - 6 * period, 48)
    for c in channels:
        sc.truth[c] = Truth(behind, period, 0.0, 0.0)
        sc.write_cfg(c, tracking_cfg(period, behind, 0.0, 0.0, warm=1, owner=1), wait=0)

    # Each tested window waits for the channel's record to leave
    opened = sc.window[channels[0]]["seq"]
    assert opened > 4, opened
    sc.wait((opened + 1) * (3 * 8_100 + 2 * PASS_CYCLES))
    sc.longest(3)
    for c in channels:
        assert sc.window[c]["seq"] == opened
        assert [r["seq"] for r in channel_records(sc, c)] == list(range(opened))
        assert sc.update[c]["epoch"] == tm.mask(now + tm.LEAD + tm.LEAD_STEP * opened, 48)
    print("tracking model: queue_shared opens window {} of each channel".format(opened))

    # The channels go on from the window that settled
    for c in channels:
        sc.result(c, wait=0)
    sc.wait(300)
    sc.overruns(0)
    return sc


def test_queue_hold_stop(seed, carrier_phase):
    """A disable written while a start's catch-up holds does not end the hold.
    When the channel's record leaves, the closing pass writes the record of the
    window found unsettled and ends the start with no window opened and no
    abort, and a new enable starts over."""
    sc = start_scenario("queue_hold_stop", seed, carrier_phase)
    sc.strict()
    delay = 150
    sc.queue(2, delay)
    period = 32_768
    now = 40_000_000
    sc.set_now(now)
    first = tm.mask(now - 40 * period, 48)
    sc.truth[5] = Truth(first, period, 0.0, 0.0)
    cfg = tracking_cfg(period, first, 0.0, 0.0, warm=1, owner=2)

    # Passes 0, 1 and 4 test windows 0 to 2 and write records 0 and 1, and passes 5
    # and 6 hold on record 1. The disable is pending from about cycle 402, so the
    # holds end at cycle 511 and pass 7 writes record 2 as the closing pass.
    stop = 402
    records, closed = lone_catch_up(delay, stop, 40)
    assert (records, closed) == (3, True), (records, closed)
    sc.bank.close_after = records
    sc.write_cfg(5, cfg, wait=400)
    assert sc.window[5] is None and not sc.bank.ch[5].outstanding
    assert sc.bank.close_after is None
    sc.ctrl(5, 0, wait=3_000)
    sc.longest(1)
    sc.busy(5, 0)
    assert [r["seq"] for r in channel_records(sc, 5)] == [0, 1, 2]
    assert not any(stream == "abort" for stream in (e.split()[0] for e in sc.exp))

    # Enable again from a START that settles at once
    sc.queue(2, 6)
    start = tm.mask(now + 100_000, 48)
    sc.truth[5] = Truth(start, period, 0.0, 0.0)
    sc.write_cfg(5, cfg.copy(start=start, enable=1), wait=400)
    assert sc.window[5]["seq"] == 0
    sc.result(5)
    sc.overruns(0)
    return sc


def test_stop_queued(seed, carrier_phase):
    """Stops of channels whose window is outstanding while their previous record
    is still queued wait until it leaves and then abort, and the aborted record
    never enters beside it. Stops of channels with nothing queued go at once, and
    a stop that ends a held catch-up is taken without waiting for the closing
    record to leave."""
    sc = start_scenario("stop_queued", seed, carrier_phase)
    sc.strict()
    period = 32_768
    now = 40_000_000
    sc.set_now(now)
    start = tm.mask(now + 20_000, 48)

    # Channels 0 to 3 of client 1 and channel 4 of client 2 track from window 0
    owners = {0: 1, 1: 1, 2: 1, 3: 1, 4: 2}
    for c, owner in owners.items():
        sc.truth[c] = Truth(start, period, 500.0 * c, 0.0)
        sc.write_cfg(c, tracking_cfg(period, start, 500.0 * c, 0.0, warm=c % 2, owner=owner),
                     wait=0)
    sc.wait(400)

    # Records 0 of channels 0 to 2 stay in the stalled queue of client 1, and that of
    # channel 4 leaves its own queue at once
    sc.freeze(1)
    for c in (0, 1, 2, 4):
        sc.result(c, status=tm.CORR_OK if c % 2 else tm.CORR_EMPTY, wait=0)
    sc.wait(500)
    for c in (0, 1, 2):
        sc.queued(1, c, 1)

    # Channel 3 has no record queued and channel 4 none left, so both abort at once
    generations = {}
    for c in owners:
        generations[c] = sc.bank.ch[c].generation
        sc.ctrl(c, 0)
    for c in (3, 4):
        sc.abort_wait(c, 2 * ANSWER_CYCLES + ORDER_WAIT)
        sc.result(c, status=tm.CORR_ABORTED, wait=0)

    # The others hold their stops while the queue stalls
    sc.wait(20_000)
    for c in (0, 1, 2):
        sc.busy(c, 1)
        sc.generation_is(c, generations[c])

    # Each stop is taken once the channel's record has left, while the records of
    # the others may still be queued
    delay = 3_000
    sc.release(1, delay)
    for c in (0, 1, 2):
        sc.abort_wait(c, 3 * delay + 1_000)
        sc.abort_lag(c, ANSWER_CYCLES + ORDER_WAIT + 2)
        sc.result(c, status=tm.CORR_ABORTED, wait=0)
    sc.wait(2_000)
    for c in owners:
        sc.busy(c, 0)
        assert [r["seq"] for r in channel_records(sc, c)] == ([0] if c == 3 else [0, 1])
        assert channel_records(sc, c)[-1]["miss_reason"] == tm.MISS_ABORTED

    # A start 40 periods back holds on its first record in the stalled queue of
    # client 3. The stop written then waits for the hold, and the closing pass
    # writes record 1, after which the stop goes without an abort while that
    # record is still queued.
    sc.freeze(3)
    first = tm.mask(now - 40 * period, 48)
    sc.truth[5] = Truth(first, period, 0.0, 0.0)
    sc.bank.close_after = 2
    sc.write_cfg(5, tracking_cfg(period, first, 0.0, 0.0, warm=1, owner=3), wait=1_000)
    assert sc.bank.close_after is None and sc.window[5] is None
    sc.queued(3, 5, 1)
    sc.ctrl(5, 0, wait=3_000)
    sc.busy(5, 1)
    delay = 30_000
    sc.release(3, delay)
    sc.record_wait(5, 1, delay + 2 * PASS_CYCLES + TIMING_MARGIN)
    sc.generation_wait(5, RECORD_TO_CHECK + ORDER_WAIT + 2 * ANSWER_CYCLES)
    sc.queued(3, 5, 1)
    sc.wait(200)
    sc.busy(5, 0)
    assert [r["seq"] for r in channel_records(sc, 5)] == [0, 1]
    sc.wait(delay)
    sc.overruns(0)
    return sc


def test_hold_stop_wait(seed, carrier_phase):
    """Stops written while the catch-ups of 24 channels of one client hold on
    their first records, in a queue that holds each record for 2,000 cycles.
    The holds go on, each channel writes exactly one closing record once its
    record has left, and no channel aborts or writes a record beside its own."""
    sc = start_scenario("hold_stop_wait", seed, carrier_phase)
    sc.strict()
    rng = random.Random(seed * 7_331 + 3)
    client = 2
    delay = 2_000
    sc.queue(client, delay)
    now = 2_000_000_000
    sc.set_now(now)

    # Channels with START 40 periods back, started one after another
    for c in range(tm.NUM_CHANNELS):
        period = rng.randint(20_000_000, 28_124_000)
        first = tm.mask(now + 20_000 - 40 * period, 48)
        doppler = rng.uniform(-39_000.0, 39_000.0)
        rate = rng.uniform(-400.0, 400.0)
        sc.truth[c] = Truth(first, period, doppler, rate)
        cfg = tracking_cfg(period, first, doppler, rate, warm=rng.randint(0, 1), owner=client,
                           decim=rng.randint(64, 256), offsets=rng.randint(10, 64))
        sc.bank.close_after = 2
        sc.write_cfg(c, cfg, wait=0)
        assert sc.bank.close_after is None and sc.window[c] is None

    # The starts' first records are queued within about 250 cycles, and the first
    # leaves after 2,000, so the stops arrive while every catch-up holds
    sc.wait(1_400)
    for c in range(tm.NUM_CHANNELS):
        sc.ctrl(c, 0)
    sc.wait(2 * tm.NUM_CHANNELS * delay + 1_000)
    sc.longest(tm.NUM_CHANNELS)
    sc.overruns(0)
    for c in range(tm.NUM_CHANNELS):
        sc.busy(c, 0)
        assert [r["seq"] for r in channel_records(sc, c)] == [0, 1]
    assert not any(e.split()[0] in ("abort", "open", "upd") for e in sc.exp)
    return sc


def test_handoff_held(seed, carrier_phase):
    """A hand-off of a channel whose catch-up holds is discarded at once and
    leaves the channel as it was, and one of a channel whose catch-up is not held
    waits for the catch-up and is then searched as usual."""
    sc = start_scenario("handoff_held", seed, carrier_phase)
    sc.strict()
    period = 32_768
    now = 40_000_000
    sc.set_now(now)

    # Acquiring channel 6 of client 3 whose window 0 closes 4 periods late
    start = tm.mask(now + 40_000, 48)
    sc.truth[6] = Truth(start, period, 0.0, 0.0)
    sc.write_cfg(6, tracking_cfg(period, start, 0.0, 0.0, warm=0, owner=3), wait=400)
    window = sc.window[6]
    sc.freeze(3)
    sc.result(6, status=tm.CORR_EMPTY, close_time=tm.mask(window["start"] + 4 * period, 48),
              wait=1_000)
    skipped = sc.window[6]["seq"] - 1
    assert skipped > 3, skipped

    # A hand-off that the catch-up's outstanding window would accept
    outstanding = sc.window[6]
    generation = sc.bank.ch[6].generation
    handoff = dict(channel=6, generation=generation, handoff_time=outstanding["start"],
                   toa=(outstanding["start"] + 8 * 64 - period) << 6, freq=0, rate=0)
    probe = copy.deepcopy(sc.bank).handoff(handoff, sc.active[6])
    assert probe[0][2]["accepted"] == 1, probe
    sc.handoff(6, generation, handoff["handoff_time"], handoff["toa"], 0, 0, wait=500,
               held=True)
    sc.handoff_timing(6, 0, ORDER_WAIT, ANSWER_CYCLES)
    assert sc.acks[-1]["accepted"] == 0

    # The catch-up goes on once the result's record leaves
    sc.release(3, 800)
    sc.wait(skipped * (800 + 2 * PASS_CYCLES) + 2_000)
    for _ in range(2):
        sc.result(6, status=tm.CORR_EMPTY, wait=1_000)
    assert not sc.bank.ch[6].pending and sc.bank.ch[6].lock == tm.ACQUIRING

    # Acquiring channel 9 of client 0, whose catch-up of about 200 windows is not held
    start = tm.mask(now + 60_000, 48)
    sc.truth[9] = Truth(start, period, 0.0, 0.0)
    sc.write_cfg(9, tracking_cfg(period, start, 0.0, 0.0, warm=0, owner=0), wait=400)
    window = sc.window[9]
    sc.result(9, status=tm.CORR_EMPTY, close_time=tm.mask(window["start"] + 125 * period, 48),
              wait=300)
    skipped = sc.window[9]["seq"] - 1
    assert skipped > 150, skipped

    # The hand-off waits for the rest of the catch-up, then finds its window
    outstanding = sc.window[9]
    sc.handoff(9, sc.bank.ch[9].generation, outstanding["start"],
               (outstanding["start"] + 8 * 64 - period) << 6, 0, 0, wait=500)
    assert sc.acks[-1]["accepted"] == 1 and sc.acks[-1]["seq"] == outstanding["seq"] + 1
    least = (skipped - 10) * PASS_CYCLES
    answer = ANSWER_CYCLES + PASS_CYCLES * (sc.bank.search_passes - 1)
    sc.handoff_timing(9, least, HANDOFF_WAIT, answer)
    print("tracking model: handoff_held searches {} windows, answer {} cycles after the "
          "hand-off is taken".format(sc.bank.search_passes, answer))
    sc.result(9, status=tm.CORR_EMPTY)
    assert sc.window[9]["kind"] == tm.WIN_TRACK
    for _ in range(2):
        sc.result(9)
    sc.overruns(0)
    return sc


def test_restart_paced(seed, carrier_phase):
    """All 24 channels of one client stopped and restarted again and again while
    their previous records are still queued. Each stop waits for its channel's
    record, every window yields one record, no record enters beside another of
    its channel and the queue never overflows."""
    sc = start_scenario("restart_paced", seed, carrier_phase)
    sc.strict()
    client = 1
    delay = 1_000
    sc.queue(client, delay)
    period = 32_768
    now = 40_000_000
    sc.set_now(now)
    start = tm.mask(now + 50_000, 48)
    channels = range(tm.NUM_CHANNELS)
    for c in channels:
        sc.truth[c] = Truth(start, period, 100.0 * c, 0.0)
        sc.write_cfg(c, tracking_cfg(period, start, 100.0 * c, 0.0, warm=c % 2, owner=client),
                     wait=0)
    sc.wait(400)
    for c in channels:
        sc.result(c, status=tm.CORR_OK if c % 2 else tm.CORR_EMPTY, wait=0)

    # Enable low for one cycle, a few cycles, and then for good
    rounds = [0, 5, 0, 40, 0, None]
    for low in rounds:
        for c in channels:
            sc.ctrl(c, 0, wait=low or 0)
            if low is not None:
                sc.ctrl(c, 1)
        for c in channels:
            sc.abort_wait(c, STOP_BOUND)
            sc.result(c, status=tm.CORR_ABORTED, wait=0)

        # Let the last restart be taken, because an enable that is low only before
        # the start is no stop
        sc.wait(400)
    sc.wait(tm.NUM_CHANNELS * delay + 1_000)
    sc.longest(tm.NUM_CHANNELS)
    sc.overruns(0)
    for c in channels:
        sc.busy(c, 0)
        seqs = [r["seq"] for r in channel_records(sc, c)]
        assert seqs == [0, 1] + [0] * (len(rounds) - 1), (c, seqs)
        assert all(r["miss_reason"] == tm.MISS_ABORTED for r in channel_records(sc, c)[1:])
    return sc


def test_warm_write(seed, carrier_phase):
    """A start takes warm from the cycle in which it takes the enable, not from a
    CTRL write that follows at once."""
    sc = start_scenario("warm_write", seed, carrier_phase)
    period = 32_768
    now = 2_000_000
    sc.set_now(now)
    first = tm.mask(now - 5 * period, 48)

    # Warm start, then CTRL = 0 at the next access
    sc.truth[3] = Truth(first, period, 0.0, 0.0)
    sc.write_cfg(3, tracking_cfg(period, first, 0.0, 0.0, warm=0, owner=2, enable=0), wait=20)
    sc.ctrl_word(3, 1, 1, wait=1)
    sc.ctrl_word(3, 0, 0, wait=2_000)
    mine = channel_records(sc, 3)
    assert mine[0]["lock_state"] == tm.PULL_IN and mine[0]["miss_reason"] == tm.MISS_NOT_SETTLED
    sc.result(3, status=tm.CORR_ABORTED)
    assert not sc.bank.ch[3].outstanding and not sc.bank.ch[3].running

    # Cold start, then CTRL = 3 at the next access
    sc.truth[4] = Truth(first, period, 0.0, 0.0)
    sc.write_cfg(4, tracking_cfg(period, first, 0.0, 0.0, warm=0, owner=3, enable=0), wait=20)
    sc.ctrl_word(4, 1, 0, wait=1)
    sc.ctrl_word(4, 1, 1, wait=2_000)
    mine = channel_records(sc, 4)
    assert mine[0]["lock_state"] == tm.ACQUIRING and mine[0]["miss_reason"] == tm.MISS_ACQUIRING
    assert sc.bank.ch[4].lock == tm.ACQUIRING
    sc.result(4, status=tm.CORR_EMPTY)
    return sc


def test_offer_margin(seed, carrier_phase):
    """After a result an offered window opens when its snapshot epoch lies
    OFFER_MARGIN samples after the update epoch and not one sample less, while
    a tracking window needs no margin."""
    sc = start_scenario("offer_margin", seed, carrier_phase)
    period = 40_000
    first = tm.mask(sc.now + 20_000, 48)
    cases = [(8, 0, 0), (9, 0, 1), (10, 1, 0), (11, 1, 1)]
    for c, warm, _ in cases:
        sc.truth[c] = Truth(first, period, 0.0, 0.0)
        sc.write_cfg(c, tracking_cfg(period, first, 0.0, 0.0, warm=warm, owner=c % 4), wait=0)
    sc.wait(400)

    # Empty results keep the state, so the next window starts one period later
    for c, warm, short in cases:
        window = sc.window[c]
        assert window["seq"] == 0
        decim = window["decim"]
        guard = 0 if warm else tm.guard_rows(decim) * decim + tm.OFFER_MARGIN
        following = window["start"] + period
        close = tm.mask(following - guard - tm.settle(decim) - tm.EPOCH + short, 48)
        sc.result(c, status=tm.CORR_EMPTY, close_time=close, wait=100)

    # One sample short of the limit skips the window with its own miss record
    for c, warm, short in cases:
        assert sc.window[c]["seq"] == 1 + short, (c, sc.window[c]["seq"])
        offers = [w["window"]["seq"] for w in sc.acq_windows if w["window"]["channel"] == c]
        if not warm:
            assert offers == [0, 1 + short], (c, offers)
        if short:
            record = channel_records(sc, c)[-1]
            reason = tm.MISS_NOT_SETTLED if warm else tm.MISS_ACQUIRING
            assert record["seq"] == 1 and record["miss_reason"] == reason, record
    return sc


def test_stop_record_wait(seed, carrier_phase):
    """The record queue of client 1 stalls for longer than RECORD_WAIT, as a bus
    beyond its bound does, with the window-0 records of its channels 0 to 5
    queued and window 1 of each outstanding. Their stops are written 1,000 to
    240,000 cycles after their records and each is taken RECORD_WAIT cycles
    after the channel's record, or at once when that time has passed, and not
    earlier. Channel 6 of client 2, stopped beside them, waits only for its own
    record. Every aborted record still enters the stalled queue, beside the
    channel's earlier record."""
    sc = start_scenario("stop_record_wait", seed, carrier_phase)
    sc.strict()
    period = 32_768
    now = 40_000_000
    sc.set_now(now)
    stalled = 1
    free = 2
    spacing = 40_000
    free_service = 4_000

    # Windows 0 close spacing cycles apart in the order of their results
    order = [5, 0, 1, 2, 3, 6, 4]
    owners = {c: (free if c == 6 else stalled) for c in order}
    for index, c in enumerate(order):
        start = tm.mask(now + 20_000 + index * spacing // 16, 48)
        sc.truth[c] = Truth(start, period, 400.0 * c, 0.0)
        sc.write_cfg(c, tracking_cfg(period, start, 400.0 * c, 0.0, warm=c % 2,
                                     owner=owners[c]), wait=0)
    sc.wait(400)

    def status(c):
        return tm.CORR_OK if c % 2 else tm.CORR_EMPTY

    # Records 0 of channels 5 and 0 to 3 enter the stalled queue spacing apart, at
    # about cycles 0 to 160,000 counted from the first
    sc.freeze(stalled)
    sc.queue(free, free_service)
    for c in (5, 0, 1, 2, 3):
        sc.result(c, status=status(c), wait=spacing)

    # Record 0 of channel 6 enters its own queue at about cycle 200,000
    sc.result(6, status=status(6), wait=1_000)
    for c in (5, 0, 1, 2, 3):
        sc.queued(stalled, c, 1)
    sc.queued(free, 6, 1)

    # Stop channels 0 to 3 and 6 together, 41,000 to 161,000 cycles after the
    # stalled records and 1,000 cycles after that of channel 6
    generations = {}
    for c in order:
        generations[c] = sc.bank.ch[c].generation
    for c in (0, 1, 2, 3, 6):
        sc.ctrl(c, 0)

    # Channel 6 goes once its own record has left
    sc.abort_wait(6, free_service + 2 * ANSWER_CYCLES + ORDER_WAIT)
    sc.abort_lag(6, ANSWER_CYCLES + ORDER_WAIT + REGISTER_SLACK)
    sc.result(6, status=tm.CORR_ABORTED, wait=0)

    # Shortly before RECORD_WAIT after record 0 of channel 0, nothing has stopped
    sc.wait(30_000)
    for c in (0, 1, 2, 3):
        sc.busy(c, 1)
        sc.generation_is(c, generations[c])

    def stop_checked(c, cycles):
        sc.abort_wait(c, cycles)
        sc.result(c, status=tm.CORR_ABORTED, wait=ANSWER_CYCLES)
        sc.stop_time(c, RECORD_WAIT, RECORD_WAIT + ORDER_WAIT + REGISTER_SLACK)

    # Channel 0 stops at RECORD_WAIT after its record
    stop_checked(0, 10_000)

    # Channel 5, stopped about 240,000 cycles after its record, goes at once
    sc.ctrl(5, 0)
    sc.abort_wait(5, 2 * ANSWER_CYCLES + ORDER_WAIT)
    sc.result(5, status=tm.CORR_ABORTED, wait=0)

    # Channel 4 takes its result, then a stop 1,000 cycles after the record, which
    # waits for almost all of RECORD_WAIT
    sc.result(4, status=status(4), wait=1_000)
    sc.queued(stalled, 4, 1)
    sc.ctrl(4, 0)

    # Channels 1 to 3 stop spacing apart, each at RECORD_WAIT after its record
    for c in (1, 2, 3):
        stop_checked(c, spacing + 10_000)

    # Channel 4, whose record came about 77,500 cycles after that of channel 3,
    # still waits a few thousand cycles before its stop
    sc.wait(RECORD_WAIT - 3 * spacing - 5_000)
    sc.busy(4, 1)
    sc.generation_is(4, generations[4])
    stop_checked(4, 5 * spacing)

    # Every stalled channel's two records are queued together
    stalled_channels = (5, 0, 1, 2, 3, 4)
    for c in stalled_channels:
        sc.queued(stalled, c, 1)
    sc.longest(2 * len(stalled_channels))
    sc.timed_stops(len(stalled_channels))
    sc.timed_beside(len(stalled_channels))

    # The queue goes on and drains
    delay = 3_000
    sc.release(stalled, delay)
    sc.wait(2 * len(stalled_channels) * delay + 2_000)
    for c in order:
        sc.busy(c, 0)
        sc.queued(owners[c], c, 0)
        mine = channel_records(sc, c)
        assert [r["seq"] for r in mine] == [0, 1], (c, mine)
        assert mine[-1]["miss_reason"] == tm.MISS_ABORTED
    sc.overruns(0)
    return sc


TESTS = {
    "warm_ramp": test_warm_ramp,
    "skip": test_skip,
    "loss": test_loss,
    "handoff": test_handoff,
    "cfg_epoch": test_cfg_epoch,
    "disable": test_disable,
    "disable_pulse": test_disable_pulse,
    "centre_limit": test_centre_limit,
    "back_to_back": test_back_to_back,
    "reset": test_reset,
    "random": test_random,
    "first_window": test_first_window,
    "rate_shift": test_rate_shift,
    "step_short": test_step_short,
    "step_long": test_step_long,
    "saturate": test_saturate,
    "noise": test_noise,
    "enable_passes": test_enable_passes,
    "snapshot_epoch": test_snapshot_epoch,
    "handoff_long": test_handoff_long,
    "catch_up": test_catch_up,
    "offer_margin": test_offer_margin,
    "queue_hold": test_queue_hold,
    "queue_hold_stop": test_queue_hold_stop,
    "queue_shared": test_queue_shared,
    "warm_write": test_warm_write,
    "stop_queued": test_stop_queued,
    "hold_stop_wait": test_hold_stop_wait,
    "handoff_held": test_handoff_held,
    "restart_paced": test_restart_paced,
    "stop_record_wait": test_stop_record_wait,
}


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True,
                        help="output folder, one subfolder for each carrier-phase build")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("tests", nargs="*", default=sorted(TESTS))
    args = parser.parse_args()
    for build, carrier_phase in (("phase", True), ("nophase", False)):
        folder = os.path.join(args.out, build)
        os.makedirs(folder, exist_ok=True)
        for name in args.tests:
            sc = TESTS[name](args.seed, carrier_phase)
            sc.write(folder)
            print("tracking model: {} ({}) with {} inputs and {} expected outputs".format(
                name, build, len(sc.stim), len(sc.exp)))


if __name__ == "__main__":
    main()
