# Bit-exact model of the record path

import copy
from dataclasses import dataclass, field, replace
import heapq

import numpy as np

from . import regs
from .acquisition import engine_job, job_cycles
from .channelizer import DELIVERY_DELAY, DecOutputs, NcoUpdate, Slot, group_delay
from .constants import (CYCLES_PER_SAMPLE, FIRST_ACQ_SLOT, LOCK_ACQUIRING, NUM_CHANNELS, NUM_CLIENTS,
                        NUM_SLOTS, TIME_MASK, UPDATE_EPOCH, guard_rows)
from .correlator import CORR_OK, correlate
from .dma import CaseHazard, RingEvent
from .tracking import (HANDOFF_PASSES, WIN_EMPTY, WIN_SNAPSHOT, PendingHandoff, Prediction, TrackingBank,
                       propagate, time_reached, wrap)

SECOND = 28_125_000
RATE_PER_HYPOTHESIS = 1_166_016
RESULT_HAZARD = UPDATE_EPOCH
CLOSE_LEEWAY = 300

# Tracking bank latencies in cycles: the datapath, its record, each further pass, and the worst time
# from a window's close_time to its next window after a result. An enable is taken up to
# ENABLE_GAP_SAMPLES before the sample that follows its write, which covers the gaps of four enables
# at one index.
ENABLE_LATENCY = 74
RECORD_LATENCY = 26
PASS_CYCLES = 73
RESULT_LATENCY_MAX = 51_287
ENABLE_GAP_SAMPLES = 32
QUEUE_STEPS = 64
LOAD_CYCLES = 200
READ_STALLS = 300
VERIFY_MIN = 1419
VERIFY_CYCLES = 2056
HANDOFF_TRACK_JOBS = 48
HANDOFF_STEPS = 4
REPORT_STEPS = 8
NOW_SLACK = 2
OFFER_QUEUE_DEPTH = 24


@dataclass
class Close:
    slot: int
    channel: int
    client: int
    seq: int
    generation: int
    kind: int
    buffer: int
    burst: int
    start: int
    length: int
    cfg: object
    first_time: int = 0
    close_time: int = 0
    nco_sample_time: int = 0
    nco_phase: int = 0
    nco_cycles: int = 0
    nco_freq: int = 0
    nco_rate: int = 0
    aborted: bool = False
    unsettled: bool = False
    samples_i: np.ndarray = None
    samples_q: np.ndarray = None


def verify_row(guard, row):
    """First snapshot row of the verification window, centred on the peak row where the guard allows."""
    return min(max(guard + row - 32, 0), 2 * guard)


def grid_offset(close):
    """Input samples from the start the capture asked for to the snapshot's first sample."""
    offset = (close.first_time - close.start) & TIME_MASK
    if offset >= close.cfg.decim:
        raise CaseHazard(f"snapshot of channel {close.channel} starts {offset} samples after its window")
    return offset


class SlotStream:
    """A slot and every decimated output it has produced so far."""

    def __init__(self, index, inputs, carrier_phase):
        self.index = index
        self.slot = Slot(carrier_phase=carrier_phase)
        self.inputs = inputs
        self.parts = []
        self.outputs = DecOutputs.empty()
        self.saved = None

    def advance(self, until):
        until = min(until, len(self.inputs[0]))
        if until > self.slot.time:
            self.parts.append(self.slot.run(self.inputs[0], self.inputs[1], until))

    def collect(self):
        if self.parts:
            self.outputs = DecOutputs.concat([self.outputs] + self.parts)
            self.parts = []
        return self.outputs

    def update(self, update):
        if wrap(update.epoch - self.slot.time, 48) < 0:
            raise CaseHazard(f"model ran slot {self.index} past update epoch {update.epoch}")
        self.slot.update(update)
        self.saved = (copy.deepcopy(self.slot), len(self.collect()))

    def rewind(self, time):
        """Run the slot again from its last update to time, dropping the outputs after it.

        The model runs a slot ahead to the close of its window. After an abort the channel can be
        enabled again, and its next update must then find the slot at the abort.
        """
        if self.saved is None or self.slot.time <= time:
            return
        slot, count = self.saved
        outputs = self.collect()
        self.slot = copy.deepcopy(slot)
        self.outputs = DecOutputs(*[getattr(outputs, name)[:count] for name in DecOutputs.__dataclass_fields__])
        self.advance(time)

    def last_output_before(self, time):
        """sample_time of the latest output whose delivery precedes processing of sample time."""
        self.advance(time)
        outputs = self.collect()
        delivered = outputs.sample_time[outputs.sample_time + DELIVERY_DELAY < time]
        return int(delivered[-1]) if len(delivered) else None


@dataclass
class OpenWindow:
    close: Close
    open_time: int
    close_time: int = None
    first_index: int = None
    open_late: int = None


@dataclass
class AcqJob:
    channel: int
    client: int
    generation: int
    bursts: int
    buffers: list
    slot: int
    state: str = "collecting"
    burst: int = 0
    capture_open: bool = False
    closes: dict = field(default_factory=dict)
    last_start: int = None
    last_close: Close = None
    centre_freq: int = 0
    centre_rate: int = 0
    pending_start: int = 0
    joined: tuple = None
    cycles: int = 0
    correction: int = 0
    corrected: bool = False
    start: tuple = None
    valid: tuple = None
    formed: tuple = None
    report: tuple = None
    peaks: list = None
    verify: int = 0
    due: int = 0
    found: tuple = None
    handoff_time: tuple = None


@dataclass
class AcqReport:
    time: int
    client: int
    channel: int
    generation: int
    found: bool
    handoff_seq: int
    cn0: int
    peaks: list
    read: bool = False
    early: int = None


MANAGEMENT_RW = ({regs.CARRIER_FREQ, regs.INPUT_STATUS, regs.MGMT_IRQ_STATUS, regs.MGMT_IRQ_ENABLE}
                 | {regs.weight(c) for c in range(NUM_CLIENTS)} | {regs.buf_quota(c) for c in range(NUM_CLIENTS)}
                 | {regs.slot_quota(c) for c in range(NUM_CLIENTS)}
                 | {f(c) for c in range(NUM_CLIENTS) for f in (regs.ring_base_lo, regs.ring_base_hi, regs.ring_size)}
                 | {regs.owner(n) for n in range(NUM_CHANNELS)})
CLIENT_RW = {regs.RING_TAIL, regs.RING_CTRL, regs.IRQ_STATUS, regs.IRQ_ENABLE, regs.IRQ_THRESHOLD,
             regs.IRQ_TIMEOUT, regs.SET_CMD, regs.SET_RATE}


class ChipModel:
    def __init__(self, samples_i, samples_q, combine=True, carrier_phase=True, handoff_seq=None):
        self.inputs = (np.asarray(samples_i, dtype=np.int64), np.asarray(samples_q, dtype=np.int64))
        self.length = len(self.inputs[0])
        self.combine = combine
        self.carrier_phase = carrier_phase
        self.slots = [SlotStream(n, self.inputs, carrier_phase) for n in range(NUM_SLOTS)]
        self.bank = TrackingBank(carrier_phase=carrier_phase)
        self.management = regs.Management()
        self.shadow = [regs.ChannelConfig() for _ in range(NUM_CHANNELS)]
        self.active = [regs.ChannelConfig() for _ in range(NUM_CHANNELS)]
        self.pending = [False] * NUM_CHANNELS
        self.ctrl = [0] * NUM_CHANNELS
        self.windows = {}
        self.records = []
        self.ring_events = []
        self.reports = []
        self.handoff_override = dict(handoff_seq or {})

        # Acquisition state
        self.jobs = {}
        self.queues = [[] for _ in range(NUM_CLIENTS)]
        self.last_served = NUM_CLIENTS - 1
        self.deficits = [0] * NUM_CLIENTS
        self.engine_ready = (0, 0)
        self.engine_next = (0, 0)
        self.dispatch_planned = False
        self.results = []
        self.verifying = []
        self.finished = []
        self.pool_owner = {}
        self.slot_client = {}
        self.timers = []
        self.timer_count = 0
        self.skips = [0] * NUM_CLIENTS
        self.offer_times = [[] for _ in range(NUM_CLIENTS)]
        self.queue_doubt = []
        self.captures = []
        self.plans = []
        self.epoch_skips = []
        self.waiting = [[] for _ in range(NUM_CLIENTS)]
        self.held = {}
        self.snapshots = {}
        self.last_close = [None] * NUM_CHANNELS
        self.generation_times = [None] * NUM_CHANNELS
        self.written_by = [None] * NUM_CHANNELS
        self.stops = []

    # Register writes

    def apb_write(self, time, addr, data, prot):
        """Apply one APB write at sample index time; returns True, False (refused) or a ring event."""
        page, offset = addr >> 12, addr & 0xFFF
        if page == 0:
            if not prot & 1:
                return False
            return self._management_write(time, offset, data)
        if 1 <= page <= NUM_CLIENTS:
            return self._client_write(time, page - 1, offset, data)
        return False

    def apb_read(self, time, addr, prot):
        """Expected (value, mask) of a read at sample index time, for the registers the model predicts."""
        page, offset = addr >> 12, addr & 0xFFF
        if page == 0:
            if not prot & 1:
                return None
            if offset == regs.ID:
                return regs.ID_VALUE, 0xFFFFFFFF
            if offset == regs.FEATURES:
                return regs.features(self.combine, self.carrier_phase), 0xFFFFFFFF
            for client in range(NUM_CLIENTS):
                if offset == regs.buf_in_use(client):
                    self._check_quiet(time, None)
                    return self._buffers_in_use(client), 0xFFFFFFFF
            raise ValueError(f"model does not predict management register {offset:#x}")
        client = page - 1
        if offset >= 0x400:
            channel = (offset - 0x400) // 0x40
            if self.management.owners[channel] != client:
                return None
            if offset & 0x3F != regs.CH_STATUS:
                raise ValueError(f"model does not predict channel register {offset & 0x3F:#x}")
            self._check_quiet(time, channel)
            chan = self.bank.channels[channel]
            value = (chan.lock if chan.running else LOCK_ACQUIRING) | (chan.generation & 0xF) << 4 \
                | int(chan.outstanding) << 8 | int(self.pending[channel]) << 9
            return value, 0x3F3
        report = None
        for item in self.reports:
            if item.client == client and wrap(time - item.time, 48) >= 0:
                report = item
        for item in self.reports:
            first = item.time if item.early is None else item.early
            if item.client == client and wrap(time - (first - 2 * RESULT_HAZARD), 48) > 0 \
                    and wrap(item.time + 2 * RESULT_HAZARD - time, 48) > 0:
                raise CaseHazard(f"acquisition register read at {time} meets a result of client {client}")
        if offset == regs.ACQ_STATUS:
            if report is None:
                return 0, 0xFFFFFFFF
            valid = 0 if report.read else 1
            report.read = True
            value = valid | int(report.found) << 1 | report.channel << 2 | (report.generation & 0xF) << 8 \
                | min(len(report.peaks), 8) << 12 | report.cn0 << 16
            return value, 0xFFFFFFFF
        if offset == regs.ACQ_HANDOFF_SEQ:
            return (report.handoff_seq if report else 0), 0xFFFFFFFF
        if offset == regs.SET_RESULT:
            return 0, 0xFFFFFFFF
        if offset == regs.OFFER_SKIPS:
            return self._offer_skips(time, client), 0xFFFFFFFF
        for k in range(8):
            peak = report.peaks[k] if report and k < len(report.peaks) else None
            if offset == regs.peak_pos(k):
                return (peak.row | peak.bin << 8 | peak.hypothesis << 16) if peak else 0, 0xFFFFFFFF
            if offset == regs.peak_value(k):
                return peak.value if peak else 0, 0xFFFFFFFF
        raise ValueError(f"model does not predict client register {offset:#x}")

    def _offer_skips(self, time, client):
        """Skipped offers of a client, counted when the scheduler takes each offer.

        An offer reaches the scheduler up to UPDATE_EPOCH after the model places it, so a read must
        keep clear of the offers before it. The model has no offer queue, so a read after a burst of
        more offers than the queue holds is not predicted.
        """
        for when in self.offer_times[client]:
            if 0 <= wrap(time - when, 48) <= UPDATE_EPOCH + CLOSE_LEEWAY:
                raise CaseHazard(f"OFFER_SKIPS read at {time} meets an offer of client {client} at {when}")
        if self.queue_doubt:
            raise CaseHazard(f"offers at {self.queue_doubt[0]} may overflow the scheduler's offer queue")
        return self.skips[client] & 0xFFFF

    def _check_quiet(self, time, channel):
        """A status read must not meet a window result or a hand-off of the channel."""
        channels = range(NUM_CHANNELS) if channel is None else [channel]
        for number in channels:
            last = self.last_close[number]
            if last is not None and 0 <= wrap(time - last, 48) <= RESULT_HAZARD:
                raise CaseHazard(f"status read at {time} meets the result of channel {number} at {last}")
        for when, _, kind, _ in self.timers:
            if abs(wrap(when - time, 48)) < 2 * RESULT_HAZARD:
                raise CaseHazard(f"status read at {time} meets an acquisition event at {when}")

    def _management_write(self, time, offset, data):
        mgmt = self.management
        if offset == regs.CARRIER_FREQ:
            if not 1_500_000_000 <= data <= 1_700_000_000:
                return False
            mgmt.carrier_hz = data
            self.bank.set_carrier(data)
            return True
        for client in range(NUM_CLIENTS):
            if offset == regs.weight(client):
                if not 1 <= data <= 8:
                    return False
                mgmt.weights[client] = data
                return True
            if offset == regs.buf_quota(client):
                others = sum(mgmt.buf_quota) - mgmt.buf_quota[client]
                if data > 64 or others + data > 64 or (self.combine and 0 < data < 4):
                    return False
                if data < self._buffers_in_use(client):
                    return False
                mgmt.buf_quota[client] = data
                return True
            if offset == regs.slot_quota(client):
                others = sum(mgmt.slot_quota) - mgmt.slot_quota[client]
                if data > 8 or others + data > 8:
                    return False
                mgmt.slot_quota[client] = data
                return True
            if offset == regs.ring_base_lo(client):
                return RingEvent(time, client, "base_lo", data)
            if offset == regs.ring_base_hi(client):
                return RingEvent(time, client, "base_hi", data)
            if offset == regs.ring_size(client):
                if not 4 <= data <= 16:
                    return False
                return RingEvent(time, client, "size", data)
        if regs.owner(0) <= offset <= regs.owner(NUM_CHANNELS - 1):
            channel = (offset - regs.owner(0)) // 4
            chan = self.bank.channels[channel]
            if self.ctrl[channel] & 1 or chan.outstanding:
                return False
            mgmt.owners[channel] = data & 3
            return True
        return offset in MANAGEMENT_RW

    def _client_write(self, time, client, offset, data):
        if offset >= 0x400:
            channel = (offset - 0x400) // 0x40
            if channel >= NUM_CHANNELS or self.management.owners[channel] != client:
                return False
            return self._channel_write(time, channel, offset & 0x3F, data)
        if offset == regs.RING_CTRL:
            return RingEvent(time, client, "enable", data & 1)
        if offset == regs.RING_TAIL:
            return RingEvent(time, client, "tail", data)
        if offset == regs.IRQ_THRESHOLD:
            return RingEvent(time, client, "threshold", data)
        return offset in CLIENT_RW

    def _channel_write(self, time, channel, offset, data):
        chan = self.bank.channels[channel]
        if offset == regs.CH_STATUS:
            return False
        if offset == regs.CH_CTRL:
            was = self.ctrl[channel]
            self.ctrl[channel] = data & 3
            if data & 1 and not chan.running:
                if chan.outstanding:
                    raise CaseHazard(f"channel {channel} enabled before its last record")
                self._start_channel(time, channel)
            elif not data & 1 and was & 1 and chan.running:
                self._stop_channel(time, channel)
            return True
        new = self.shadow[channel].with_register(offset, data, self.combine)
        if new is None:
            return False
        last = self.last_close[channel]
        if last is not None and 0 <= wrap(time - last, 48) <= RESULT_HAZARD:
            raise CaseHazard(f"configuration write to channel {channel} at {time} meets the result of the "
                             f"window that closed at {last}")
        self.shadow[channel] = new
        if chan.outstanding:
            self.pending[channel] = True
        else:
            self.active[channel] = replace(new)
        return True

    def _unsettled_records(self, early, late, result_close=None):
        """Take the records of windows that cannot settle, from an input taken between early and late."""
        for index, record in enumerate(self.bank.unsettled):
            record.emitted = (early + (RECORD_LATENCY + PASS_CYCLES * index) // CYCLES_PER_SAMPLE,
                              late + 1 + (RECORD_LATENCY + PASS_CYCLES * (index + 1)) // CYCLES_PER_SAMPLE)
            record.result_close = result_close
            self.records.append(record)
        self.bank.unsettled = []

    def _buffers_in_use(self, client):
        return sum(1 for owner in self.pool_owner.values() if owner == client)

    # Channels

    def _start_channel(self, time, channel):
        cfg = self.active[channel]
        now = (time - 1) & TIME_MASK
        plan = self.bank.enable(channel, cfg, self.management.owners[channel], self.ctrl[channel] & 2, now)
        self.generation_times[channel] = time
        self._unsettled_records(time - 1 - ENABLE_GAP_SAMPLES, time + 1)

        # The bank takes the enable in the gap before sample time, and the window leaves the datapath
        # 74 cycles later plus 73 for each window that could not settle
        leaves = (ENABLE_LATENCY + PASS_CYCLES * plan.seq) // CYCLES_PER_SAMPLE
        self._open_track(time, channel, plan, (time - 1 + leaves - ENABLE_GAP_SAMPLES, time + 1 + leaves))

        # Note when the channel's last record is written, which for an earlier stop is before this start
        if plan.seq:
            self.written_by[channel] = time + 1 + leaves
        elif self.written_by[channel] is not None:
            self.written_by[channel] = min(self.written_by[channel], time)

    def _stop_channel(self, time, channel):
        outstanding = self.bank.disable(channel)
        self.generation_times[channel] = time
        window = self.windows.get(channel)
        if not outstanding or window is None:
            return
        self.stops.append((time, channel, self.management.owners[channel], self.written_by[channel]))

        # Abort only a window whose last output has not been delivered yet
        close_time = self._ensure_close(window, limit=time)
        if close_time is not None and abs(close_time + DELIVERY_DELAY - time) < 64:
            raise CaseHazard(f"disable of channel {channel} at {time} meets its close at {close_time}")
        if close_time is None or close_time + DELIVERY_DELAY >= time:
            window.close_time = None
            self._abort(time, channel, window)
            self.slots[channel].rewind(time)

    def _abort(self, time, channel, window):
        """Close the armed window at the abort with the lane's latest delivered output as close time."""
        lane = range(0, 16) if channel < 16 else range(16, 32)
        latest = None
        for slot in lane:
            last = self.slots[slot].last_output_before(time)
            if last is not None and (latest is None or wrap(last - latest, 48) > 0):
                latest = last
        close = window.close
        outputs = self.slots[channel].collect()
        taken = 0
        if window.first_index is not None:
            delivered = outputs.sample_time[window.first_index:] + DELIVERY_DELAY < time
            taken = int(np.sum(delivered))
        if taken == 0:
            close.first_time = 0
            close.nco_sample_time = close.nco_phase = close.nco_cycles = close.nco_freq = close.nco_rate = 0
            close.unsettled = False
        else:
            self._latch_first(close, outputs, window.first_index)
        close.aborted = True
        close.close_time = latest if latest is not None else 0
        close.samples_i = close.samples_q = None
        window.close_time = close.close_time

    def _open_track(self, time, channel, plan, opens):
        """Queue a window that the capture opens between the two times of opens."""
        self.plans.append((time, channel, plan))
        slot = self.slots[channel]
        slot.update(NcoUpdate(plan.epoch, plan.nco_freq, plan.nco_rate, plan.decim))
        close = Close(slot=channel, channel=channel, client=plan.client, seq=plan.seq, generation=plan.generation,
                      kind=plan.kind, buffer=channel, burst=0, start=plan.start, length=plan.length, cfg=plan.cfg)
        self.windows[channel] = OpenWindow(close, opens[0], open_late=opens[1])
        if plan.offered:
            self._offer(time, channel, plan)

    def _ensure_close(self, window, limit=None):
        """Run the window's slot until the window is complete and fill in its close event."""
        if window.close_time is not None:
            return window.close_time
        close = window.close
        stream = self.slots[close.slot]
        decim = close.cfg.decim

        # Run no further than the window needs, also for a window opened after its start
        begin = close.start if wrap(close.start - window.open_time, 48) > 0 else window.open_time
        target = begin + group_delay(decim) + (close.length + 1) * decim
        limit = self.length if limit is None else min(limit, self.length)
        stream.advance(min(target, limit))
        while True:
            outputs = stream.collect()
            if window.first_index is None:
                late = ((outputs.stamp - close.start) & TIME_MASK) < (1 << 47)
                delivered = outputs.sample_time + DELIVERY_DELAY >= window.open_time
                hits = np.nonzero(late & delivered)[0]
                if len(hits):
                    window.first_index = int(hits[0])

                    # A window opened after its start begins at the first output after the open
                    opens = window.open_late
                    if opens is not None and outputs.sample_time[hits[0]] + DELIVERY_DELAY < opens:
                        raise CaseHazard(f"window {close.seq} of channel {close.channel} starts at {close.start}, "
                                         f"before its open at {window.open_time} to {opens}, and an output "
                                         f"of its slot is delivered in between")
            if window.first_index is not None and len(outputs) >= window.first_index + close.length:
                break
            if stream.slot.time >= limit:
                return None
            stream.advance(min(stream.slot.time + decim, limit))

        first, last = window.first_index, window.first_index + close.length - 1
        self._latch_first(close, outputs, first)
        close.close_time = int(outputs.sample_time[last])
        close.samples_i = outputs.i[first:last + 1].copy()
        close.samples_q = outputs.q[first:last + 1].copy()
        window.close_time = close.close_time
        return window.close_time

    @staticmethod
    def _latch_first(close, outputs, first):
        close.first_time = int(outputs.stamp[first])
        close.nco_sample_time = int(outputs.sample_time[first])
        close.nco_phase = int(outputs.phase[first])
        close.nco_cycles = int(outputs.cycles[first])
        close.nco_freq = int(outputs.freq[first])
        close.nco_rate = int(outputs.rate[first])
        close.unsettled = not bool(outputs.settled[first])

    # Acquisition

    def _offer(self, time, channel, plan):
        client = plan.client
        self.offer_times[client].append(time)
        recent = [when for times in self.offer_times for when in times if 0 <= time - when <= UPDATE_EPOCH]
        if len(recent) > OFFER_QUEUE_DEPTH:
            self.queue_doubt.append(time)

        # An offer must not meet the report of a result of its client, which frees buffers and the channel
        meets = []
        for other in self.jobs.values():
            if other.client != client or other.state not in ("running", "verifying"):
                continue
            if other.state == "running":
                early, late = other.valid[0] // CYCLES_PER_SAMPLE, None
            else:
                early, late = other.formed[0] // CYCLES_PER_SAMPLE, other.report[1] // CYCLES_PER_SAMPLE
            if time >= early - CLOSE_LEEWAY and (late is None or time <= late + CLOSE_LEEWAY):
                meets.append(other.channel)
        if channel in meets:
            raise CaseHazard(f"offer of channel {channel} at {time} meets the acquisition report of its own job")
        self._decide(time, channel, plan, meets)

    def _decide(self, time, channel, plan, meets=()):
        """Take an offer from the queue, or a held offer at the close that releases it."""
        cfg = self.active[channel]
        client = plan.client
        job = self.jobs.get(channel)
        if plan.generation != self.bank.channels[channel].generation:
            return

        # Drop a collection left from an older generation
        if job is not None and job.state == "collecting" and job.generation != plan.generation:
            if job.capture_open:
                self.skips[client] += 1
                self._wait(client, channel, plan.generation)
                return
            self._free_job(job)
            job = None
        if job is not None and job.state != "collecting":
            return

        # Hold the next offer of a collection until its open capture closes
        if job is not None:
            if job.capture_open:
                if job.slot in self.held:
                    self.skips[self.held[job.slot][1].client] += 1
                self.held[job.slot] = (channel, plan)
                return
            self._capture(time, job, plan)
            return

        # Start a collection only with its slot and all its buffers
        waiting = self.waiting[client]
        waiting[:] = [entry for entry in waiting if entry[1] == self.bank.channels[entry[0]].generation]
        free = [slot for slot in range(FIRST_ACQ_SLOT, NUM_SLOTS) if slot not in self.slot_client]
        held = sum(1 for owner in self.slot_client.values() if owner == client)
        first_in_line = not waiting or waiting[0][0] == channel
        bursts = cfg.bursts if self.combine else 1
        buffers = None
        if free and held < self.management.slot_quota[client] and first_in_line:
            buffers = self._reserve(client, bursts)
            if buffers is None and meets:
                raise CaseHazard(f"offer of channel {channel} at {time} finds too few buffers while the "
                                 f"acquisition report of channel {meets[0]} can free some")
        if buffers is None:
            self.skips[client] += 1
            self._wait(client, channel, plan.generation)
            return
        waiting[:] = [entry for entry in waiting if entry[0] != channel]
        job = AcqJob(channel, client, plan.generation, bursts, buffers, free[0])
        self.slot_client[job.slot] = client
        self.jobs[channel] = job
        self._capture(time, job, plan)

    def _wait(self, client, channel, generation):
        waiting = self.waiting[client]
        waiting[:] = [entry for entry in waiting if entry[1] == self.bank.channels[entry[0]].generation]
        if all(entry[0] != channel for entry in waiting):
            waiting.append((channel, generation))

    def _reserve(self, client, count):
        in_use = self._buffers_in_use(client)
        if in_use + count > self.management.buf_quota[client]:
            return None
        free = [b for b in range(24, 88) if b not in self.pool_owner]
        if len(free) < count:
            return None
        for buffer in free[:count]:
            self.pool_owner[buffer] = client
        return free[:count]

    def _free_job(self, job):
        for buffer in job.buffers:
            self.pool_owner.pop(buffer, None)
        if self.slot_client.get(job.slot) is not None and job.state == "collecting":
            del self.slot_client[job.slot]
        if self.jobs.get(job.channel) is job:
            del self.jobs[job.channel]

    def _capture(self, time, job, plan):
        decim = plan.decim
        guard = guard_rows(decim)
        start = plan.start
        if job.burst > 0 and job.last_start is not None and (start - job.last_start) & TIME_MASK > SECOND:
            job.burst = 0
            job.closes = {}
        snap_start = (start - guard * decim) & TIME_MASK
        epoch = (snap_start - 20 * decim) & TIME_MASK
        if abs(wrap(epoch - time, 48)) < 2 * CLOSE_LEEWAY:
            raise CaseHazard(f"snapshot epoch {epoch} of channel {job.channel} meets its offer at {time}")
        if time_reached(time, epoch):
            self.skips[plan.client] += 1
            self.epoch_skips.append((time, job.channel, plan.seq))
            return
        self.captures.append((time, job.channel, plan.seq, job.burst, epoch))
        freq = wrap(plan.centre_freq + ((plan.centre_rate * wrap(epoch - start, 48)) >> 32), 32)
        self.slots[job.slot].update(NcoUpdate(epoch, freq, plan.centre_rate, decim))
        cfg = replace(plan.cfg, offsets=64)
        close = Close(slot=job.slot, channel=job.channel, client=job.client, seq=plan.seq,
                      generation=job.generation, kind=WIN_SNAPSHOT, buffer=job.buffers[job.burst], burst=job.burst,
                      start=snap_start, length=64 + 2 * guard + 255, cfg=cfg)
        job.capture_open = True
        job.centre_freq = plan.centre_freq
        job.centre_rate = plan.centre_rate
        job.pending_start = start
        self.snapshots[job.slot] = (OpenWindow(close, time), job)

    def _snapshot_closed(self, slot):
        window, job = self.snapshots.pop(slot)
        close = window.close
        job.capture_open = False
        if self.jobs.get(job.channel) is job and not (close.aborted or close.unsettled):
            job.closes[job.burst] = close
            job.last_start = job.pending_start
            job.burst += 1
            if job.burst == job.bursts:
                del self.slot_client[job.slot]
                job.last_close = close
                job.state = "queued"
                self._queue_job(job)

        # Decide the offer held for this capture, after the close has updated the job. A read of
        # OFFER_SKIPS must keep clear of the decision, as of an offer.
        held = self.held.pop(slot, None)
        if held is not None:
            channel, plan = held
            self.offer_times[plan.client].append(window.close_time)
            self._decide(window.close_time, channel, plan)

    # Engine queue

    def _queue_job(self, job):
        close = job.last_close
        job.joined = (CYCLES_PER_SAMPLE * close.close_time,
                      CYCLES_PER_SAMPLE * (close.close_time + close.cfg.decim) + QUEUE_STEPS)
        self.queues[job.client].append(job)
        self._replenish()
        self._plan_dispatch()

    def _moved_on(self, job):
        return (self.bank.channels[job.channel].generation != job.generation
                or self.management.owners[job.channel] != job.client)

    def _decision(self):
        joined = [job.joined for queue in self.queues for job in queue]
        return (max(self.engine_ready[0], min(lo for lo, _ in joined)),
                max(self.engine_ready[1], min(hi for _, hi in joined)))

    def _plan_dispatch(self):
        if self.dispatch_planned or not any(self.queues):
            return
        self.dispatch_planned = True
        self._timer(self._decision()[1] // CYCLES_PER_SAMPLE + 1, "dispatch", None)

    def _present(self):
        return {client for client in range(NUM_CLIENTS) if self.queues[client]}

    def _replenish(self, deficits=None, present=None):
        deficits = self.deficits if deficits is None else deficits
        present = self._present() if present is None else present
        if present and not any(deficits[client] > 0 for client in present):
            rounds = min(-(-(1 - deficits[client]) // (2048 * self.management.weights[client]))
                         for client in present)
            for client in present:
                deficits[client] += rounds * 2048 * self.management.weights[client]
        for client in range(NUM_CLIENTS):
            if client not in present and deficits[client] > 0:
                deficits[client] = 0
        return deficits

    def _choose(self, present, deficits):
        deficits = self._replenish(list(deficits), present)
        for step in range(1, NUM_CLIENTS + 1):
            client = (self.last_served + step) % NUM_CLIENTS
            if client in present and deficits[client] > 0:
                return client, deficits
        raise AssertionError("deficit round robin found no client")

    def _dispatch(self, time):
        self.dispatch_planned = False
        for client in range(NUM_CLIENTS):
            queue = self.queues[client]
            while queue and self._moved_on(queue[0]):
                self._free_job(queue.pop(0))
        if not any(self.queues):
            return
        decision = self._decision()

        # Refuse an order that the timing inside the decision's span could change
        present = self._present()
        client, deficits = self._choose(present, self.deficits)
        doubtful = [other for other in present if self.queues[other][0].joined[1] > decision[0]]
        if len(present) > 1:
            for other in doubtful:
                if self._choose(present - {other}, self.deficits)[0] != client:
                    raise CaseHazard(f"capture jobs of clients {sorted(present)} reach the engine within the "
                                     f"timing of one dispatch, so the order depends on it")
            for job in self.results + self.verifying + self.finished[-4:]:
                if job.valid[1] + QUEUE_STEPS >= decision[0] and job.valid[0] - QUEUE_STEPS <= decision[1]:
                    sign = -1 if job.corrected else 1
                    shifted = list(self.deficits)
                    shifted[job.client] += sign * job.correction
                    if self._choose(present, shifted)[0] != client:
                        raise CaseHazard(f"dispatch at {decision[0] // CYCLES_PER_SAMPLE} meets the deficit "
                                         f"correction of channel {job.channel}'s result")

        # Hand the job to the engine
        job = self.queues[client].pop(0)
        self.deficits = deficits
        self.last_served = client
        guard = guard_rows(job.last_close.cfg.decim)
        charge = (64 + 2 * guard) * 256
        job.cycles = job_cycles(guard, self.combine)
        job.correction = charge - job.cycles
        job.corrected = False
        self.deficits[client] -= charge
        self._replenish()
        loaded = (decision[0] + LOAD_CYCLES * job.bursts + 4,
                  decision[1] + (LOAD_CYCLES + READ_STALLS) * job.bursts + 4)
        job.start = (max(loaded[0], self.engine_next[0]), max(loaded[1], self.engine_next[1]))
        job.valid = (job.start[0] + job.cycles + 1, job.start[1] + job.cycles + 1)
        self.engine_ready = job.start
        self.engine_next = (job.start[0] + job.cycles, job.start[1] + job.cycles)
        job.state = "running"
        self._engine(job)
        self.results.append(job)
        self._timer(job.valid[1] // CYCLES_PER_SAMPLE + 1, "result", job)
        self._plan_dispatch()

    def _engine(self, job):
        close = job.last_close
        cfg = self.active[job.channel]
        guard = guard_rows(close.cfg.decim)
        snapshots = []
        for burst in range(job.bursts):
            snap_i = np.zeros(392, dtype=np.int64)
            snap_q = np.zeros(392, dtype=np.int64)
            taken = job.closes[burst]
            snap_i[:len(taken.samples_i)] = taken.samples_i
            snap_q[:len(taken.samples_q)] = taken.samples_q
            snapshots.append((snap_i, snap_q))
        first_times = [job.closes[burst].first_time for burst in range(job.bursts)]
        grid_offsets = [grid_offset(job.closes[burst]) for burst in range(job.bursts)]
        job.peaks = engine_job(snapshots, first_times, close.cfg.preamble, close.cfg.preamble_len,
                               close.cfg.decim, guard, self.management.carrier_hz, job.centre_freq, cfg.hypotheses,
                               cfg.cfar_guard, cfg.cfar_ref_log2, cfg.cfar_threshold, combine=self.combine,
                               grid_offsets=grid_offsets)
        job.verify = cfg.verify_count
        job.due = (close.close_time + job.cycles // CYCLES_PER_SAMPLE + close.cfg.decim + 32 * job.bursts
                   + 128 * job.verify + 32) & TIME_MASK

    def _tracking_closes(self):
        closes = [record.close_time for record in self.records]
        closes += [window.close_time for window in self.windows.values() if window.close_time is not None]
        return closes

    def _result(self, job):
        """Take a result into the verification queue and time its checks."""
        ahead = [other for other in self.verifying if other is not job]
        if len(ahead) >= 2 and ahead[-2].report[1] > job.valid[0]:
            raise CaseHazard(f"result of channel {job.channel} finds the verification queue full, and the "
                             f"engine's hold is not modelled")
        self.results.remove(job)
        self.deficits[job.client] += job.correction
        job.corrected = True
        self._replenish()
        self.verifying.append(job)
        begin = job.valid
        if ahead:
            begin = (max(begin[0], ahead[-1].report[0]), max(begin[1], ahead[-1].report[1]))

        # A result whose channel has moved on when it is taken is reported without a check. A generation
        # change inside the result's timing could fall on either side of it.
        changed = self.generation_times[job.channel]
        valid = (job.valid[0] // CYCLES_PER_SAMPLE - 1, job.valid[1] // CYCLES_PER_SAMPLE + 1)
        if changed is not None and valid[0] <= changed <= valid[1]:
            raise CaseHazard(f"generation of channel {job.channel} changes at {changed}, while its job's result "
                             f"is taken")
        peaks = [] if self._moved_on(job) else job.peaks[:job.verify]

        # Verify peaks in strength order
        close = job.last_close
        cfg = self.active[job.channel]
        guard = guard_rows(close.cfg.decim)
        found = None
        checks = 0
        for peak in peaks:
            checks += 1
            result = correlate(close.samples_i, close.samples_q, close.first_time, close.cfg.preamble,
                               close.cfg.preamble_len, close.cfg.decim, 64, first_row=verify_row(guard, peak.row),
                               rotation_bin=peak.bin)
            if result.status == CORR_OK and result.cn0 >= cfg.lock_threshold:
                found = (peak, result)
                break

        # Let tracking jobs go ahead of every check
        end = (begin[0] + checks * VERIFY_MIN, begin[1] + checks * VERIFY_CYCLES)
        waits = 0
        if checks:
            while True:
                low = begin[0] // CYCLES_PER_SAMPLE - close.cfg.decim - 2 * CLOSE_LEEWAY
                high = (end[1] + waits) // CYCLES_PER_SAMPLE + CLOSE_LEEWAY
                count = sum(1 for when in self._tracking_closes() if low <= when <= high)
                more = min(count, HANDOFF_TRACK_JOBS * checks) * VERIFY_CYCLES
                if more == waits:
                    break
                waits = more
        job.formed = (end[0] + HANDOFF_STEPS, end[1] + waits + HANDOFF_STEPS)
        job.report = (job.formed[0] + REPORT_STEPS, job.formed[1] + REPORT_STEPS)
        job.found = found
        job.state = "verifying"
        self._timer(job.report[1] // CYCLES_PER_SAMPLE + 1, "handoff", job)

    def _timer(self, time, kind, payload):
        self.timer_count += 1
        heapq.heappush(self.timers, (time, self.timer_count, kind, payload))

    def _handoff_time(self, job):
        """Hand-off times that the job can carry: its due time, or the present time once that has passed it."""
        due = job.due
        if job.formed[1] // CYCLES_PER_SAMPLE + NOW_SLACK < due:
            return due, due
        early = job.formed[0] // CYCLES_PER_SAMPLE - NOW_SLACK
        return (due if early <= due else early), job.formed[1] // CYCLES_PER_SAMPLE + NOW_SLACK

    def _handoff(self, job):
        self.verifying.remove(job)
        chan = self.bank.channels[job.channel]
        close = job.last_close
        found = job.found
        formed = job.formed[0] // CYCLES_PER_SAMPLE
        early, late = self._handoff_time(job)

        # The bank must take the hand-off clear of a result of the same channel
        window = self.windows.get(job.channel)
        if window is not None and window.close_time is not None:
            if (wrap(window.close_time - (formed - CLOSE_LEEWAY), 48) >= 0
                    and wrap(late + CLOSE_LEEWAY - window.close_time, 48) >= 0):
                raise CaseHazard(f"hand-off of channel {job.channel} meets the close of window {window.close.seq}")

        seq = None
        current = chan.generation == job.generation and self.management.owners[job.channel] == job.client
        if found is not None and current:
            peak, result = found
            freq = wrap(close.nco_freq + result.resid_freq, 32)
            rate = wrap(job.centre_rate + (peak.hypothesis - 8) * RATE_PER_HYPOTHESIS, 32)
            cfg = self.active[job.channel]
            forced = self.handoff_override.get(job.channel)
            if late != early:
                outcomes = []
                for when in (early, late):
                    saved = (chan.pending_handoff, chan.generation)
                    outcomes.append(self.bank.handoff(job.channel, job.generation, when, result.toa, freq, rate,
                                                      cfg))
                    chan.pending_handoff, chan.generation = saved
                if forced is None and outcomes[0] != outcomes[1]:
                    raise CaseHazard(f"hand-off of channel {job.channel} is formed between samples {early} and "
                                     f"{late}, so its window depends on timing: {outcomes}")
            seq = self.bank.handoff(job.channel, job.generation, early, result.toa, freq, rate, cfg)
            if seq is not None:
                self.generation_times[job.channel] = formed
            if forced is not None and chan.pending_handoff is not None:
                self._force_handoff(job.channel, forced, result.toa, freq, rate, cfg)
                seq = forced
            job.handoff_time = (early, late)
        self._free_job(job)
        self.finished.append(job)
        self.reports.append(AcqReport(job.report[1] // CYCLES_PER_SAMPLE + 1, job.client, job.channel,
                                      job.generation, seq is not None, seq or 0,
                                      found[1].cn0 if seq is not None else 0, job.peaks, early=formed))

    def _force_handoff(self, channel, seq, toa, freq, rate, cfg):
        """Rebuild the pending hand-off for a sequence number given by the case."""
        chan = self.bank.channels[channel]
        state = Prediction(T=toa, F=wrap(freq << 16, 48), W=rate, J=0)
        reference_t = chan.state.T
        count = chan.seq
        for _ in range(HANDOFF_PASSES):
            state = propagate(state, cfg.period, self.bank.k_const)
            if wrap(state.T - (reference_t + 32 * cfg.period), 54) > 0:
                count += 1
                if count == seq:
                    chan.pending_handoff = PendingHandoff(state.T, state.F, state.W, count)
                    return
        raise CaseHazard(f"hand-off window {seq} of channel {channel} not reachable")

    # Main loop

    def run(self, writes, end_time):
        """Replay APB writes (time, addr, data, prot) and the datapath up to end_time."""
        writes = sorted(enumerate(writes), key=lambda item: (item[1][0], item[0]))
        outcomes = {}
        position = 0
        while True:
            candidates = []
            if position < len(writes):
                candidates.append((writes[position][1][0], 0, "write", None))
            for channel, window in list(self.windows.items()):
                close_time = self._ensure_close(window)
                if close_time is not None:
                    candidates.append((close_time, 1, "track", channel))
            for slot, (window, _) in list(self.snapshots.items()):
                close_time = self._ensure_close(window)
                if close_time is not None:
                    candidates.append((close_time, 2, "snap", slot))
            if self.timers:
                candidates.append((self.timers[0][0], 3, "timer", None))
            if not candidates:
                break
            time, _, kind, key = min(candidates, key=lambda item: (item[0], item[1], item[3] or 0))
            if time >= end_time:
                break
            if kind == "write":
                index, (when, addr, data, prot) = writes[position]
                position += 1
                if data is None:
                    outcomes[index] = self.apb_read(when, addr, prot)
                    continue
                outcomes[index] = self.apb_write(when, addr, data, prot)
                if isinstance(outcomes[index], RingEvent):
                    self.ring_events.append((index, outcomes[index]))
            elif kind == "track":
                self._track_result(key)
            elif kind == "snap":
                self._snapshot_closed(key)
            else:
                _, _, what, payload = heapq.heappop(self.timers)
                if what == "dispatch":
                    self._dispatch(time)
                elif what == "result":
                    self._result(payload)
                else:
                    self._handoff(payload)
        return outcomes

    def _track_result(self, channel):
        window = self.windows.pop(channel)
        close = window.close
        cfg_before = close.cfg
        result = correlate(close.samples_i if close.samples_i is not None else np.zeros(0, np.int64),
                           close.samples_q if close.samples_q is not None else np.zeros(0, np.int64),
                           close.first_time, cfg_before.preamble, cfg_before.preamble_len, cfg_before.decim,
                           cfg_before.offsets, aborted=close.aborted, empty=close.kind == WIN_EMPTY,
                           unsettled=close.unsettled)

        # Make a pending configuration active at the epoch
        pending = self.pending[channel]
        if pending:
            self.active[channel] = replace(self.shadow[channel])
            self.pending[channel] = False
        cfg = self.active[channel]
        generation = self.bank.channels[channel].generation
        record, plan = self.bank.process(result, close, cfg, self.management.owners[channel], pending)
        if self.bank.channels[channel].generation != generation:
            self.generation_times[channel] = close.close_time + 1
        latest = close.close_time + 2 + RESULT_LATENCY_MAX // CYCLES_PER_SAMPLE
        record.emitted = (close.close_time, latest)
        record.correlated = not (close.aborted or close.kind == WIN_EMPTY or close.unsettled)
        record.nco_freq = close.nco_freq
        self.last_close[channel] = close.close_time
        self.records.append(record)
        self._unsettled_records(close.close_time, latest, close.close_time)
        self.written_by[channel] = self.records[-1].emitted[1]
        if plan is not None:
            passes = (plan.seq - close.seq - 1) & 0xFFFFFFFF
            opens = (close.close_time + 1 + (ENABLE_LATENCY + PASS_CYCLES * passes) // CYCLES_PER_SAMPLE,
                     close.close_time + 2 + (RESULT_LATENCY_MAX + PASS_CYCLES * passes) // CYCLES_PER_SAMPLE)
            self._open_track(close.close_time + 1, channel, plan, opens)
