# Directed case writer

import argparse
import json
import os
import sys
import time as clock

import numpy as np
from scipy.optimize import brentq

from . import regs
from .constants import (CYCLES_PER_SAMPLE, MISS_ACQUIRING, MISS_NOT_SETTLED, NUM_CHANNELS, NUM_CLIENTS, SAMPLE_RATE,
                        TIME_MASK, UPDATE_EPOCH, guard_rows, hz_per_s_to_rate_word, hz_to_freq_word)
from .dma import CaseHazard, run_rings
from .fixed import ChipModel
from .tracking import LEAD_STEP, OFFER_MARGIN, time_reached, wrap
from .scenario import (BurstSource, LinearTrajectory, OrbitTrajectory, Orbit, Receiver, Scenario,
                       overhead_orbit, pack_stream, quantize)

CASE_DIR = os.path.join(os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__)))),
                        "tests", "cases")
SETTLE_READS = 24
ENABLE_GAP_AFTER = 128
CLOSE_HAZARD = 320

# Record queue timing in cycles. On a bus without backpressure the DMA chooses a burst every 6 cycles,
# and the bank sees a channel's bit fall 2 cycles after the choice of its record's burst. The next pass
# of a catch-up is decided 47 cycles after the record. The bus bound of the interface chapter keeps a
# record in its queue for at most 197,185 cycles.
BURST_CYCLES = 6
QUEUED_BIT_DELAY = 2
PASS_DECISION = 47
QUEUE_FREE_WAIT = BURST_CYCLES * NUM_CHANNELS + QUEUED_BIT_DELAY
QUEUE_BOUND_WAIT = 197_185
HOLD_FREE_AHEAD = (PASS_DECISION - QUEUED_BIT_DELAY) // BURST_CYCLES - 1
B_LATENCY_BOUND = 2_048
READY_STALL_BOUND = 512

REGISTER_NAMES = {
    "CTRL": regs.CH_CTRL, "PREAMBLE_LO": regs.CH_PREAMBLE_LO, "PREAMBLE_HI": regs.CH_PREAMBLE_HI,
    "FORMAT": regs.CH_FORMAT, "PERIOD": regs.CH_PERIOD, "START_LO": regs.CH_START_LO,
    "START_HI": regs.CH_START_HI, "CENTRE_FREQ": regs.CH_CENTRE_FREQ, "CENTRE_RATE": regs.CH_CENTRE_RATE,
    "ACQ": regs.CH_ACQ, "CFAR_THRESHOLD": regs.CH_CFAR_THRESHOLD, "LOCK": regs.CH_LOCK,
    "GAIN_TIME": regs.CH_GAIN_TIME, "GAIN_FREQ": regs.CH_GAIN_FREQ, "GAIN_RATE": regs.CH_GAIN_RATE,
}


def number(value):
    if isinstance(value, str):
        return int(value, 0)
    return value


def load_case(name):
    path = name if name.endswith(".json") else os.path.join(CASE_DIR, name + ".json")
    with open(path, encoding="utf-8") as handle:
        return json.load(handle)


def build_trajectory(spec, carrier_hz):
    kind = spec.get("kind", "linear")
    if kind == "linear":
        return LinearTrajectory(
            carrier_hz, spec.get("doppler_hz", 0.0), spec.get("rate_hz_s", 0.0), spec.get("accel_hz_s2", 0.0),
            reference_time=spec.get("reference_sample", 0) / SAMPLE_RATE, delay_s=spec.get("delay_s", 0.0),
            phase_cycles=spec.get("phase_cycles", 0.0), code_doppler=spec.get("code_doppler", True),
            steps=[(step["sample"] / SAMPLE_RATE, step.get("doppler_hz", 0.0), step.get("rate_hz_s", 0.0))
                   for step in spec.get("steps", [])])
    if kind == "orbit":
        receiver = Receiver(spec["latitude_deg"], spec["longitude_deg"], spec.get("height_m", 0.0),
                            spec.get("rotating", True))
        if "closest_sample" in spec:
            orbit = overhead_orbit(receiver, spec["altitude_m"], spec["inclination_deg"],
                                   spec["closest_sample"] / SAMPLE_RATE + spec.get("closest_offset_s", 0.0),
                                   spec.get("cross_track_deg", 0.0))
            if spec.get("zero_doppler", False):
                shift_to_zero_doppler(orbit, receiver, carrier_hz, spec["closest_sample"] / SAMPLE_RATE)
        else:
            orbit = Orbit(spec["altitude_m"], spec["inclination_deg"], spec.get("raan_deg", 0.0),
                          spec.get("latitude_arg_deg", 0.0))
        return OrbitTrajectory(orbit, receiver, carrier_hz, spec.get("phase_cycles", 0.0))
    raise ValueError(f"unknown trajectory kind {kind}")


def shift_to_zero_doppler(orbit, receiver, carrier_hz, when):
    """Move the satellite along its orbit so that the Doppler crosses zero at time when."""
    trajectory = OrbitTrajectory(orbit, receiver, carrier_hz)
    for _ in range(6):
        crossing = brentq(lambda t: float(trajectory.doppler(t)), when - 120.0, when + 120.0, xtol=1e-12)
        orbit.latitude_arg_deg += np.degrees(orbit.mean_motion * (crossing - when))


def build_sources(case):
    carrier = case.get("carrier_hz", 1_600_000_000)
    sources = {}
    for index, spec in enumerate(case.get("sources", [])):
        trajectory = build_trajectory(spec.get("trajectory", {}), carrier)
        sources[spec["name"]] = BurstSource(
            trajectory=trajectory, preamble=number(spec["preamble"]), preamble_len=spec["preamble_len"],
            decim=spec["decim"], period=spec["period"], first_arrival=spec["first_arrival"],
            payload_symbols=spec.get("payload_symbols", 32), amplitude=spec.get("amplitude", 1.0),
            bursts=spec.get("bursts", 0), seed=case.get("seed", 1) * 100 + index,
            arrivals=spec.get("arrivals", []), missing=spec.get("missing", []))
    return sources


class Script:
    """Script commands in sample order, with APB writes kept for the model."""

    def __init__(self):
        self.lines = []
        self.writes = []
        self.settled = set()

    def add(self, index, text):
        self.lines.append((index, len(self.lines), text, None))

    def write(self, index, addr, data, prot):
        self.writes.append((index, addr, data & 0xFFFFFFFF, prot))
        self.lines.append((index, len(self.lines), None, len(self.writes) - 1))

    def read(self, index, addr, prot):
        self.writes.append((index, addr, None, prot))
        self.lines.append((index, len(self.lines), None, len(self.writes) - 1))

    def render(self, outcomes):
        rendered = []
        for index, order, text, write in sorted(self.lines, key=lambda item: (item[0], item[1])):
            if write is not None:
                _, addr, data, prot = self.writes[write]
                outcome = outcomes.get(write)
                if data is None and outcome is None:
                    text = f"RE {addr:x} {prot}"
                elif data is None:
                    value, mask = outcome
                    text = f"R {addr:x} {value & mask:x} {mask:x} {prot}"
                else:
                    command = "W" if outcome else "WE"
                    text = f"{command} {addr:x} {data:x} {prot}"
            rendered.append(f"{index} {text}")
        return rendered


def for_build(value, combine):
    """A value given per build as {"default": ..., "reduced": ...}, or one value for both."""
    if isinstance(value, dict):
        return value["default" if combine else "reduced"]
    return value


def channel_config(case, spec, sources, combine=True):
    source = sources.get(spec.get("source"))
    cfg = regs.ChannelConfig()
    cfg.preamble = number(spec.get("preamble", source.preamble if source else 0))
    cfg.preamble_len = spec.get("preamble_len", source.preamble_len if source else 32)
    cfg.decim = spec.get("decim", source.decim if source else 64)
    cfg.offsets = spec.get("offsets", 16)
    cfg.period = spec.get("period", source.period if source else regs.PERIOD_MIN)
    enable_at = spec.get("enable_at", 16)

    # Predict the first burst after the channel can open a window
    if "start" in spec:
        cfg.start = number(for_build(spec["start"], combine))
        doppler, rate = spec.get("doppler_hz", 0.0), spec.get("rate_hz_s", 0.0)
    else:
        truth = source.truth(64)
        earliest = enable_at + 64 + 20 * cfg.decim + cfg.offsets // 2 * cfg.decim + spec.get("skip_samples", 0)
        pick = int(np.nonzero(truth["arrival"] >= earliest)[0][0])
        cfg.start = int(round(truth["arrival"][pick])) + spec.get("start_error", 0)
        doppler = truth["doppler"][pick] + spec.get("doppler_error_hz", 0.0)
        rate = truth["rate"][pick] + spec.get("rate_error_hz_s", 0.0)
    cfg.centre_freq = hz_to_freq_word(doppler)
    cfg.centre_rate = hz_per_s_to_rate_word(rate)
    acq = spec.get("acq", {})
    cfg.bursts = acq.get("bursts", 1)
    cfg.hypotheses = acq.get("hypotheses", 1)
    cfg.verify_count = acq.get("verify", 2)
    cfg.cfar_guard = acq.get("cfar_guard", 2)
    cfg.cfar_ref_log2 = acq.get("cfar_ref_log2", 3)
    cfg.cfar_threshold = acq.get("cfar_threshold", 6 * 4096)
    cfg.lock_threshold = int(round(spec.get("lock_threshold_db", 30.0) * 256))
    cfg.miss_limit = spec.get("miss_limit", 3)
    gains = spec.get("gains", {})
    cfg.gain_time = gains.get("time", 32768)
    cfg.gain_freq = gains.get("freq", 32768)
    cfg.gain_rate = gains.get("rate", min(65535, (1 << 34) // (256 * cfg.period)))
    cfg.gain_rate_shift = gains.get("rate_shift", 0)
    cfg.gain_jerk = gains.get("jerk", 128)
    cfg.gain_jerk_shift = gains.get("jerk_shift", 10)
    return cfg


def check_config(cfg, combine, channel):
    """Stop on a channel setting that the registers would refuse, so a case never runs on reset values."""
    current = regs.ChannelConfig()
    for offset, value in cfg.register_values():
        if offset == regs.CH_ACQ and not combine and cfg.bursts > 1:
            continue
        current = current.with_register(offset, value, combine)
        if current is None:
            raise ValueError(f"channel {channel}: register {offset:#x} value {value:#x} is out of range")


def settle_stream(script, index):
    """Let the previous sample reach the channelizer before a timing-sensitive write.

    The reads of ID take more than one sample period, so present time is index - 1
    when the write lands. A GAP would not help here, because it delays only the
    next sample and not the commands.
    """
    if index in script.settled:
        return
    script.settled.add(index)
    for _ in range(SETTLE_READS):
        script.read(index, regs.ID, regs.PROT_PRIVILEGED)


def build_script(case, sources, combine):
    script = Script()
    mgmt = regs.PROT_PRIVILEGED
    user = regs.PROT_USER

    # Set up the management page
    script.write(0, regs.CARRIER_FREQ, case.get("carrier_hz", 1_600_000_000), mgmt)
    for client, value in enumerate(case.get("buf_quota", [])):
        script.write(0, regs.buf_quota(client), value, mgmt)
    for client, value in enumerate(case.get("slot_quota", [])):
        script.write(0, regs.slot_quota(client), value, mgmt)
    for ring in case.get("rings", []):
        client = ring["client"]
        base = number(ring.get("base", 0x1000_0000 * (client + 1)))
        script.write(0, regs.ring_base_lo(client), base & 0xFFFFFFFF, mgmt)
        script.write(0, regs.ring_base_hi(client), base >> 32, mgmt)
        script.write(0, regs.ring_size(client), ring.get("size_log2", 4), mgmt)
    for spec in case.get("channels", []):
        script.write(0, regs.owner(spec["channel"]), spec.get("client", 0), mgmt)

    # Enable rings and configure channels
    for ring in case.get("rings", []):
        if ring.get("enable", True):
            script.write(0, regs.client_page(ring["client"]) + regs.RING_CTRL, 1, user)
    for spec in case.get("channels", []):
        client, channel = spec.get("client", 0), spec["channel"]
        cfg = channel_config(case, spec, sources, combine)
        check_config(cfg, combine, channel)
        for offset, value in cfg.register_values():
            script.write(0, regs.channel_reg(client, channel, offset), value, user)
        enable_at = spec.get("enable_at", 16)
        ctrl = 1 | (2 if spec.get("warm", True) else 0)
        settle_stream(script, enable_at)
        script.write(enable_at, regs.channel_reg(client, channel, regs.CH_CTRL), ctrl, user)
        script.add(enable_at, f"GAP {ENABLE_GAP_AFTER}")

    # Events
    for event in case.get("events", []):
        at = event["at"]
        kind = event["kind"]
        if kind == "channel":
            client = event.get("client", 0)
            offset = REGISTER_NAMES[event["reg"]]
            if offset == regs.CH_CTRL:
                settle_stream(script, at)
            script.write(at, regs.channel_reg(client, event["channel"], offset), number(event["value"]), user)
            if offset == regs.CH_CTRL:
                script.add(at, f"GAP {ENABLE_GAP_AFTER}")
        elif kind == "client":
            offset = {"RING_TAIL": regs.RING_TAIL, "RING_CTRL": regs.RING_CTRL}[event["reg"]]
            script.write(at, regs.client_page(event["client"]) + offset, number(event["value"]), user)
        elif kind == "mgmt":
            script.write(at, number(event["addr"]), number(event["value"]), mgmt)
        elif kind == "read_status":
            script.read(at, regs.channel_reg(event.get("client", 0), event["channel"], regs.CH_STATUS), user)
        elif kind == "read_acq":
            page = regs.client_page(event["client"])
            for offset in [regs.ACQ_STATUS, regs.ACQ_HANDOFF_SEQ, regs.SET_RESULT] + [f(k) for k in range(8)
                                                                     for f in (regs.peak_pos, regs.peak_value)]:
                script.read(at, page + offset, user)
        elif kind == "read":
            script.read(at, number(event["addr"]), event.get("prot", mgmt if number(event["addr"]) < 0x1000 else user))
        elif kind == "raw":
            script.add(at, event["text"])
        else:
            raise ValueError(f"unknown event kind {kind}")

    # Bus settings
    for axi in case.get("axi", []):
        script.add(0, f"AXI {axi['client']} {axi.get('b_latency', 8)} {axi.get('aw_stall_max', 0)} "
                      f"{axi.get('w_stall_max', 0)}")
    for error in case.get("bus_errors", []):
        script.add(0, f"BERR {error['client']} {error['burst']}")
    for gap in case.get("gaps", []):
        script.add(gap["at"], f"GAP {gap['cycles']}")
    return script


def render_samples(case, sources):
    noise = case.get("noise", {})

    # Draw the noise over its own span and play the start of it. A run cut short at its end then
    # keeps the noise, and so the records, of the longer run it was tuned on.
    span = max(noise.get("samples", case["samples"]), case["samples"])
    scenario = Scenario(list(sources.values()), span, cn0_dbhz=noise.get("cn0_dbhz"),
                        noise_lsb=noise.get("noise_lsb", 128.0), signal_lsb=noise.get("signal_lsb", 512.0),
                        seed=case.get("seed", 1))
    i, q = quantize(scenario.render())
    return i[:case["samples"]], q[:case["samples"]]


def check_stream_end(model, samples):
    """A window closing near the end of the stream may or may not leave before the stream stops."""
    for channel, window in model.windows.items():
        close = window.close_time
        if close is not None and 0 <= samples - close < CLOSE_HAZARD:
            raise CaseHazard(f"window {window.close.seq} of channel {channel} closes at {close}, "
                             f"too near the end of the stream")
    for record in model.records:
        if 0 <= samples - record.close_time < CLOSE_HAZARD:
            raise CaseHazard(f"record of channel {record.channel} closes at {record.close_time}, "
                             f"too near the end of the stream")


def cycles_to_samples(cycles):
    return -(-cycles // CYCLES_PER_SAMPLE)


def backpressure(case):
    """Clients whose records can wait in their queue: an axi line for the client, or ready stalls on any line."""
    stalled = any(axi.get("aw_stall_max", 0) or axi.get("w_stall_max", 0) for axi in case.get("axi", []))
    slowed = {axi["client"] for axi in case.get("axi", [])}
    return {client for client in range(NUM_CLIENTS) if stalled or client in slowed}


def overlap(first, second, slack=0):
    return first[0] - slack <= second[1] and second[0] - slack <= first[1]


def check_held_passes(case, model):
    """The pass after a catch-up record is held while the record is in its owner's queue.

    A hold moves no epoch but delays the channel's later records and its window's open. With
    backpressure on the owner's bus the model cannot tell which passes are held. Without it, a record
    with n records chosen before it is chosen within 6 (n + 1) cycles, so no pass is held while at most
    HOLD_FREE_AHEAD other channels can have a record queued beside it. Correlated results are more than
    a job apart, so they count once. A held pass is therefore never met, nor a hand-off that it discards.
    """
    slowed = backpressure(case)
    near = cycles_to_samples(QUEUE_FREE_WAIT)
    decided = cycles_to_samples(PASS_DECISION)
    for record in model.records:
        if not record.unsettled:
            continue
        if record.client in slowed:
            raise CaseHazard(f"miss record {record.seq} of channel {record.channel}, which cannot settle, "
                             f"meets backpressure on client {record.client}, so the next pass may be held")
        span = (record.emitted[0] - near, record.emitted[1] + decided)
        others = [other for other in model.records if other.channel != record.channel
                  and overlap(other.emitted, span)]
        ahead = min(1, sum(1 for other in others if other.correlated))
        ahead += len({other.channel for other in others if not other.correlated})
        if ahead > HOLD_FREE_AHEAD:
            raise CaseHazard(f"miss record {record.seq} of channel {record.channel}, which cannot settle, can "
                             f"queue behind {ahead} records of other channels, so the next pass may be held")


def check_record_order(model):
    """A catch-up record and another channel's record of one client must not be written in an order the
    model does not know.

    The bank writes a catch-up's records 73 cycles apart from the cycle in which it takes the start or
    the result, and the model knows that cycle only within the enable gap or the update timing of the
    tracking chapter. A result's record that closed earlier is written before the result that starts
    the catch-up, so its order is known.
    """
    for record in model.records:
        if not record.unsettled:
            continue
        for other in model.records:
            if other.client != record.client or other.channel == record.channel:
                continue
            if (not other.unsettled and record.result_close is not None
                    and (other.close_time, other.channel) < (record.result_close, record.channel)):
                continue
            if overlap(other.emitted, record.emitted, 1):
                raise CaseHazard(f"miss record {record.seq} of channel {record.channel}, which cannot settle, "
                                 f"is written between samples {record.emitted[0]} and {record.emitted[1]}, and "
                                 f"a record of channel {other.channel} of the same client between "
                                 f"{other.emitted[0]} and {other.emitted[1]}")


def check_stops(case, model):
    """A stop of a channel with a window outstanding waits until the channel's last record has left its
    owner's queue.

    The wait can move the abort across the window's start or close, and it can let the result of a
    window that has just closed go first. The model takes the stop at its write, so it refuses a disable
    while the record can still be unwritten or queued. That is up to QUEUE_FREE_WAIT cycles without
    backpressure, when each of the 24 channels has at most one record queued, and up to the bus bound
    with it.
    """
    slowed = backpressure(case)
    for time, channel, client, written in model.stops:
        if written is None:
            continue
        wait = QUEUE_BOUND_WAIT if client in slowed else QUEUE_FREE_WAIT
        left = written + cycles_to_samples(wait)
        if time <= left:
            raise CaseHazard(f"disable of channel {channel} at {time} can wait for its last record, which can "
                             f"be written or queued for client {client} until sample {left}")
        if client in slowed:
            for axi in case.get("axi", []):
                if (axi.get("b_latency", 8) >= B_LATENCY_BOUND or axi.get("aw_stall_max", 0) > READY_STALL_BOUND
                        or axi.get("w_stall_max", 0) > READY_STALL_BOUND):
                    raise CaseHazard(f"disable of channel {channel} at {time} relies on the bus bound, which "
                                     f"the axi settings of client {axi['client']} break")


def check_crossing(case, model, sources, spec, log):
    """The true Doppler, the window NCO word and the measured Doppler all change sign during the run."""
    channel = spec["channel"]
    records = [record for record in model.records if record.channel == channel and record.flags & 1]
    if len(records) < 8:
        raise CaseCheckFailed(f"channel {channel} has {len(records)} measured records, too few to show a crossing")
    source = sources[spec["source"]]
    times = np.array([record.toa / 64.0 / SAMPLE_RATE for record in records])
    truth = np.asarray(source.trajectory.doppler(times), dtype=np.float64)
    measured = np.array([signed32(record.doppler_mhz) / 1000.0 for record in records])
    words = np.array([signed32(record.nco_freq) for record in records])
    quarter = max(2, len(records) // 4)
    error = float(np.sqrt(np.mean((measured - truth) ** 2)))
    change = abs(float(truth[-1] - truth[0]))
    log(f"case: crossing of channel {channel}: truth {truth[0]:+.2f} to {truth[-1]:+.2f} Hz, "
        f"rms error {error:.2f} Hz, NCO word {int(words[0])} to {int(words[-1])}")
    if np.sign(truth[0]) == np.sign(truth[-1]):
        raise CaseCheckFailed("the true Doppler does not change sign during the run")
    if np.sign(words[0]) == np.sign(words[-1]):
        raise CaseCheckFailed("the NCO frequency word does not change sign during the run")
    before, after = np.sign(measured[:quarter]), np.sign(measured[-quarter:])
    if not (np.all(before == np.sign(truth[0])) and np.all(after == np.sign(truth[-1]))):
        raise CaseCheckFailed("the measured Doppler does not change sign with the truth")
    if error > spec.get("error_fraction", 0.25) * change:
        raise CaseCheckFailed(f"rms Doppler error {error:.2f} Hz is not well below the change {change:.2f} Hz")


def check_capture(case, model, spec, log):
    """The first offer of a channel after a time is captured behind a full correlator.

    Every offered window of the channel must put its snapshot epoch at least OFFER_MARGIN after its
    own update epoch, which is the bound that lets the offer reach the scheduler in time. The close
    before the captured offer must meet the tracking load that the case is built for.
    """
    channel, after = spec["channel"], spec["after"]
    offers = [(time, plan) for time, number, plan in model.plans if number == channel and plan.offered]
    for time, plan in offers:
        decim = plan.decim
        snapshot_epoch = plan.start - (guard_rows(decim) + 20) * decim
        if snapshot_epoch - plan.epoch < OFFER_MARGIN and not plan.unsettled:
            raise CaseCheckFailed(f"window {plan.seq} of channel {channel} puts its snapshot epoch "
                                  f"{snapshot_epoch - plan.epoch} samples after its update epoch, "
                                  f"less than {OFFER_MARGIN}")
    skipped = [item for item in model.epoch_skips if item[1] == channel]
    if skipped:
        raise CaseCheckFailed(f"channel {channel}: capture skipped for its epoch at windows "
                              f"{[seq for _, _, seq in skipped]}")
    later = [(time, plan) for time, plan in offers if time >= after]
    if not later:
        raise CaseCheckFailed(f"channel {channel} offers no window after sample {after}")
    time, plan = later[0]
    captured = [item for item in model.captures if item[1] == channel and item[2] == plan.seq]
    if not captured:
        raise CaseCheckFailed(f"channel {channel}: window {plan.seq}, the first offered after {after}, "
                              f"is not captured")

    # Show the load that the offer waited behind
    close = time - 1
    tracking = sorted(record.close_time for record in model.records
                      if record.channel != channel and record.miss_reason != MISS_ACQUIRING and not record.unsettled
                      and 0 <= close - record.close_time <= spec.get("closes_within", 64))
    verifying = [job.channel for job in model.finished
                 if job.verify and job.formed is not None
                 and job.valid[1] // CYCLES_PER_SAMPLE <= (tracking[0] if tracking else close)
                 <= job.formed[0] // CYCLES_PER_SAMPLE]
    margin = plan.start - (guard_rows(plan.decim) + 20) * plan.decim - close
    log(f"case: channel {channel} window {plan.seq} captured, offered after the close at {close} behind "
        f"{len(tracking)} tracking closes and the verification of channels {verifying}; its snapshot epoch "
        f"is {margin} samples after that close ({UPDATE_EPOCH} at the least)")
    if len(tracking) < spec.get("tracking_closes", 16):
        raise CaseCheckFailed(f"only {len(tracking)} tracking windows close just before the close at {close}")
    if spec.get("verification", True) and not verifying:
        raise CaseCheckFailed(f"no verification job runs when the tracking windows close before {close}")


def check_refill(case, model, spec, log):
    """The first window opened after a start has its update in time and its slot refilled, or is marked."""
    channel, passes = spec["channel"], spec["passes"]
    enable = next(item for item in case["channels"] if item["channel"] == channel).get("enable_at", 16)
    now = enable - 1
    unsettled = [record for record in model.records if record.channel == channel and record.unsettled]
    opened = [(time, plan) for time, number, plan in model.plans if number == channel]
    if not opened:
        raise CaseCheckFailed(f"channel {channel} opens no window")
    _, plan = opened[0]
    before = [record for record in unsettled if record.seq < plan.seq]
    if len(before) != passes or plan.seq != passes:
        raise CaseCheckFailed(f"channel {channel}: {len(before)} windows cannot settle after the start, "
                              f"the case needs {passes}")
    decim = plan.decim
    leaves = 74 + 73 * passes
    if leaves >= CYCLES_PER_SAMPLE * (plan.epoch - now):
        raise CaseCheckFailed(f"channel {channel}: the update of window {plan.seq} leaves {leaves} cycles "
                              f"after the start, at or after its epoch {plan.epoch - now} samples later")
    refilled = plan.start - plan.epoch >= 20 * decim
    record = next(record for record in model.records if record.channel == channel and record.seq == plan.seq)
    marked = record.miss_reason == MISS_NOT_SETTLED and not record.flags & 1
    log(f"case: channel {channel} opens window {plan.seq} after {passes} that cannot settle, epoch "
        f"{plan.epoch - now} samples after the start, the update leaves after {leaves / CYCLES_PER_SAMPLE:.0f}, "
        f"the window starts {plan.start - plan.epoch} samples after the epoch, "
        f"{'marked unsettled' if marked else 'measured' if record.flags & 1 else 'a miss'}")
    if spec.get("marked", False) != plan.unsettled:
        raise CaseCheckFailed(f"channel {channel}: window {plan.seq} is {'' if plan.unsettled else 'not '}marked")
    if not (refilled or marked):
        raise CaseCheckFailed(f"channel {channel}: window {plan.seq} starts before its slot has refilled and "
                              f"is not marked")
    if refilled and not plan.unsettled and not record.flags & 1:
        raise CaseCheckFailed(f"channel {channel}: refilled window {plan.seq} is not measured")


def check_catch_up(case, model, spec, log):
    """The windows after one result cannot settle, and the epoch moves by LEAD_STEP for each of them.

    The window after them must be opened with its slot refilled behind the moved epoch, or marked
    after MAX_PASSES. With unmoved_passes the check also asks that an epoch left where the first
    window put it would have opened a window after that many passes, so the case tells the two
    rules apart.
    """
    channel, after, passes = spec["channel"], spec["after"], spec["passes"]
    results = [record for record in model.records
               if record.channel == channel and record.seq == after and not record.unsettled]
    if not results:
        raise CaseCheckFailed(f"channel {channel} writes no record of window {after}")
    close = results[0].close_time
    opened = [plan for time, number, plan in model.plans if number == channel and time == close + 1]
    if not opened:
        raise CaseCheckFailed(f"channel {channel} opens no window after the result of window {after}")
    plan = opened[0]
    skipped = sorted((record for record in model.records if record.channel == channel and record.unsettled
                      and 0 < (record.seq - after) & 0xFFFFFFFF <= passes), key=lambda record: record.seq)
    if len(skipped) != passes or plan.seq != (after + 1 + passes) & 0xFFFFFFFF:
        raise CaseCheckFailed(f"channel {channel}: {len(skipped)} windows after the result of window {after} "
                              f"cannot settle and window {plan.seq} is opened, the case needs {passes}")
    first_epoch = close + UPDATE_EPOCH
    if plan.epoch != (first_epoch + LEAD_STEP * passes) & TIME_MASK:
        raise CaseCheckFailed(f"channel {channel}: window {plan.seq} has epoch {plan.epoch}, not "
                              f"{first_epoch} moved by {LEAD_STEP * passes}")

    # Count the passes that an unmoved epoch would have taken
    decim, half = plan.decim, plan.cfg.offsets >> 1
    unmoved = passes
    for index, record in enumerate(skipped):
        start = ((record.toa + 32) >> 6) - half * decim
        if time_reached(start, first_epoch + 20 * decim):
            unmoved = index
            break
    record = next(record for record in model.records if record.channel == channel and record.seq == plan.seq)
    margin = wrap(plan.start - plan.epoch, 48) - 20 * decim
    log(f"case: channel {channel} opens window {plan.seq} after {passes} windows that cannot settle behind "
        f"the result of window {after}, {margin} samples past its refill "
        f"({'marked unsettled' if plan.unsettled else 'measured' if record.flags & 1 else 'a miss'}); "
        f"an unmoved epoch would open it after {unmoved}")
    if spec.get("marked", False) != plan.unsettled:
        raise CaseCheckFailed(f"channel {channel}: window {plan.seq} is {'' if plan.unsettled else 'not '}marked")
    if "unmoved_passes" in spec and unmoved != spec["unmoved_passes"]:
        raise CaseCheckFailed(f"channel {channel}: an unmoved epoch would open a window after {unmoved} passes, "
                              f"the case needs {spec['unmoved_passes']}")
    if not plan.unsettled and spec.get("measured", True) and not record.flags & 1:
        raise CaseCheckFailed(f"channel {channel}: refilled window {plan.seq} is not measured")


def signed32(value):
    value &= 0xFFFFFFFF
    return value - (1 << 32) if value >> 31 else value


class CaseCheckFailed(Exception):
    pass


def run_case(case, build="default", log=print):
    combine = build == "default"
    carrier_phase = build == "default"
    sources = build_sources(case)
    started = clock.time()
    i, q = render_samples(case, sources)
    log(f"case: {len(i)} samples rendered in {clock.time() - started:.1f} s, peak |I| {int(np.abs(i).max())}")

    script = build_script(case, sources, combine)
    model = ChipModel(i, q, combine=combine, carrier_phase=carrier_phase,
                      handoff_seq={int(k): v for k, v in case.get("handoff_seq", {}).items()})
    started = clock.time()
    outcomes = model.run(script.writes, case["samples"])
    log(f"case: model ran in {clock.time() - started:.1f} s, {len(model.records)} records")
    check_stream_end(model, case["samples"])
    check_held_passes(case, model)
    check_record_order(model)
    check_stops(case, model)

    # Replay the rings
    rings, ring_outcomes = run_rings(model.records, [event for _, event in model.ring_events],
                                     [(e["client"], e["burst"]) for e in case.get("bus_errors", [])])
    for index, event in model.ring_events:
        outcomes[index] = ring_outcomes.get(id(event), False)

    # Checks of the records beside the bit-exact comparison
    for spec in case.get("expect", []):
        if spec["kind"] == "doppler_crossing":
            check_crossing(case, model, sources, spec, log)
        elif spec["kind"] == "capture":
            check_capture(case, model, spec, log)
        elif spec["kind"] == "refill":
            check_refill(case, model, spec, log)
        elif spec["kind"] == "catch_up":
            check_catch_up(case, model, spec, log)
        else:
            raise ValueError(f"unknown check {spec['kind']}")

    # Acquisition register checks
    for report in model.reports:
        log(f"case: acquisition of channel {report.channel}: found {report.found}, "
            f"hand-off window {report.handoff_seq}, {len(report.peaks)} peaks")

    script.add(case["samples"], f"END {case.get('drain', 8192)}")
    return {
        "samples": pack_stream(i, q),
        "script": script.render(outcomes),
        "rings": rings,
        "model": model,
        "masks": case.get("masks"),
    }


def write_outputs(result, out_dir):
    os.makedirs(out_dir, exist_ok=True)
    with open(os.path.join(out_dir, "samples.hex"), "w", encoding="ascii") as handle:
        handle.write("\n".join(f"{word:08x}" for word in result["samples"]))
        handle.write("\n")
    with open(os.path.join(out_dir, "script.txt"), "w", encoding="ascii") as handle:
        handle.write("\n".join(result["script"]) + "\n")
    with open(os.path.join(out_dir, "expected.txt"), "w", encoding="ascii") as handle:
        masks = result.get("masks")
        if masks:
            handle.write("MASK " + " ".join(f"{number(word):016x}" for word in masks["words"]) + "\n")
        for ring in result["rings"].rings:
            for index, record in ring.written:
                words = " ".join(f"{word:016x}" for word in record.words())
                handle.write(f"REC {ring.client} {index} {words}\n")
        for ring in result["rings"].rings:
            handle.write(f"HEAD {ring.client} {ring.head}\n")
            handle.write(f"DROPS {ring.client} {ring.drops}\n")


def main(argv=None):
    parser = argparse.ArgumentParser(description="Write the stimulus and expected records of a directed case.")
    parser.add_argument("--case", required=True, help="case name in dv/tests/cases, or a JSON path")
    parser.add_argument("--out", required=True, help="output directory")
    parser.add_argument("--build", choices=("default", "reduced"), default="default",
                        help="reduced is COMBINE_EN=0 CARRIER_PHASE_EN=0")
    args = parser.parse_args(argv)
    case = load_case(args.case)
    print(f"case {args.case}: {case.get('title', '')} ({args.build} build)")
    try:
        result = run_case(case, args.build)
    except CaseHazard as hazard:
        print(f"case {args.case}: FAILED, the case is not predictable: {hazard}")
        return 1
    except CaseCheckFailed as failure:
        print(f"case {args.case}: FAILED, the model's records miss what the case is for: {failure}")
        return 1
    write_outputs(result, args.out)
    heads = ", ".join(f"client {ring.client} HEAD {ring.head} DROPS {ring.drops}" for ring in result["rings"].rings)
    print(f"case {args.case}: wrote {args.out} ({heads})")
    return 0


if __name__ == "__main__":
    sys.exit(main())
