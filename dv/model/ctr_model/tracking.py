# Tracking bank, bit-exact

from dataclasses import dataclass, field, replace

from .constants import (FLAG_EDGE, FLAG_HANDOFF, FLAG_MEASURED, FLAG_PHASE_VALID, FLAG_RETUNED,
                        LOCK_ACQUIRING, LOCK_COASTING, LOCK_PULL_IN, LOCK_TRACKING, MISS_ABORTED,
                        MISS_ACQUIRING, MISS_EDGE, MISS_LOW_CN0, MISS_NONE, MISS_NOT_SETTLED, TIME_MASK,
                        UPDATE_EPOCH, guard_rows)
from .correlator import CORR_EDGE, CORR_EMPTY, CORR_OK, CORR_UNSETTLED
from .record import Record

SAMPLE_RATE_INT = 28_125_000
LEAD = 64
MAX_PASSES = 255
HANDOFF_PASSES = 64
LEAD_STEP = 5
OFFER_MARGIN = 32
C_DOPPLER = 109_863_281
C_RATE = 184_172_677
CENTRE_LIMIT = 400_319_966_877
TOA_MASK = (1 << 54) - 1
WIN_TRACK = 0
WIN_EMPTY = 1
WIN_SNAPSHOT = 2
UNSETTLED_RECORD_CYCLES = 73
CYCLES_PER_SAMPLE = 16


def wrap(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def saturate(value, bits):
    return max(-(1 << (bits - 1)), min((1 << (bits - 1)) - 1, value))


def sat32(value):
    return saturate(value, 32)


def time_reached(a, b):
    return wrap(a - b, 48) >= 0


def settle(decim):
    return 20 * decim


def carrier_constant(carrier_hz):
    return min((SAMPLE_RATE_INT << 32) // carrier_hz, (1 << 31) - 1)


@dataclass
class Prediction:
    T: int
    F: int
    W: int
    J: int


def propagate(state, step, k_const, acquiring=False):
    W, J, F, T = state.W, state.J, state.F, state.T
    a = W + ((J * 21845) >> 16)
    phi = ((F * step) >> 32) + ((a * step * step) >> 49)
    d = (phi * k_const) >> 42
    frequency = saturate(F + (((2 * W + J) * step) >> 17), 48)

    # Hold the search centre of a propagation that ends acquiring within 40 kHz
    if acquiring:
        frequency = max(-CENTRE_LIMIT, min(CENTRE_LIMIT, frequency))
    return Prediction(
        T=(T + 64 * step - d) & TOA_MASK,
        F=frequency,
        W=sat32(W + J) if step != 0 else W,
        J=J,
    )


def correct(state, et, ef, cfg):
    """Measurement correction of the predictor, every correction taken from the state before it."""
    rate = sat32((ef * cfg.gain_rate << cfg.gain_rate_shift) >> 2)
    jerk = sat32((ef * cfg.gain_jerk << 10) >> cfg.gain_jerk_shift)
    return Prediction(
        T=(state.T + ((et * cfg.gain_time) >> 16)) & TOA_MASK,
        F=saturate(state.F + ef * cfg.gain_freq, 48),
        W=sat32(state.W + rate),
        J=sat32(state.J + jerk),
    )


@dataclass
class WindowPlan:
    seq: int
    start: int
    epoch: int
    length: int
    kind: int
    nco_freq: int
    nco_rate: int
    decim: int
    centre_freq: int
    centre_rate: int
    offered: bool
    cfg: object
    client: int
    generation: int
    handoff: bool = False
    retuned: bool = False
    unsettled: bool = False


def plan_window(state, cfg, epoch):
    """Window start and NCO words for a predicted state, as in the next-window rule."""
    decim = cfg.decim
    half = cfg.offsets >> 1
    start = (((state.T + 32) >> 6) - half * decim) & TIME_MASK
    tn = state.T >> 6
    f_epoch = wrap(state.F - ((state.W * sat32(wrap(tn - epoch, 48))) >> 16), 48)
    f_start = wrap(state.F - ((state.W * sat32(wrap(tn - start, 48))) >> 16), 48)
    return start, wrap(f_epoch >> 16, 32), wrap(f_start >> 16, 32)


@dataclass
class Channel:
    index: int
    running: bool = False
    outstanding: bool = False
    state: Prediction = field(default_factory=lambda: Prediction(0, 0, 0, 0))
    seq: int = 0
    misses: int = 0
    hits: int = 0
    lock: int = LOCK_ACQUIRING
    # Every change is counted, so work of a generation that came round again stays old. The ports and
    # registers carry the low four bits.
    generation: int = 0
    win_handoff: bool = False
    win_retuned: bool = False
    win_unsettled: bool = False
    pending_handoff: object = None
    window: WindowPlan = None


class TrackingBank:
    def __init__(self, carrier_hz=1_600_000_000, carrier_phase=True):
        self.channels = [Channel(n) for n in range(24)]
        self.k_const = carrier_constant(carrier_hz)
        self.carrier_phase = carrier_phase
        self.lock_lost = []
        self.unsettled = []

    def set_carrier(self, carrier_hz):
        self.k_const = carrier_constant(carrier_hz)

    def _next_window(self, chan, cfg, owner, state, epoch, seq, emit_time):
        """Propagate whole periods until a window starts after the slot has settled.

        Every window passed over this way takes a sequence number and yields a miss record, and the
        epoch moves by LEAD_STEP for each of them, after a result as after a start. An offered acquiring
        window is tested on its snapshot start, G R samples before the window, which must also leave
        OFFER_MARGIN samples after the epoch for the snapshot's own update.
        """
        passes = 0
        skipped = []
        handoff_taken = False
        while True:
            offered = chan.lock == LOCK_ACQUIRING and chan.pending_handoff is None
            guard = guard_rows(cfg.decim) if offered else 0
            margin = OFFER_MARGIN if offered else 0
            window_epoch = (epoch + LEAD_STEP * passes) & TIME_MASK
            start, f_epoch, f_start = plan_window(state, cfg, window_epoch)
            settled = time_reached(start - guard * cfg.decim, window_epoch + settle(cfg.decim) + margin)
            if settled or passes == MAX_PASSES:
                break
            skipped.append(self._unsettled_record(chan, owner, state, seq + passes, emit_time, passes))
            passes += 1

            # Take a pending hand-off at its own window, else go on by one period
            handoff = chan.pending_handoff
            if (chan.lock == LOCK_ACQUIRING and handoff is not None
                    and handoff.seq == (seq + passes) & 0xFFFFFFFF):
                state = Prediction(handoff.T, handoff.F, handoff.W, 0)
                chan.lock = LOCK_PULL_IN
                chan.hits = 0
                chan.pending_handoff = None
                handoff_taken = True
            else:
                state = propagate(state, cfg.period, self.k_const, acquiring=chan.lock == LOCK_ACQUIRING)
        acquiring = chan.lock == LOCK_ACQUIRING
        plan = WindowPlan(
            seq=(seq + passes) & 0xFFFFFFFF, start=start, epoch=window_epoch, length=cfg.offsets + 255,
            kind=WIN_EMPTY if acquiring else WIN_TRACK, nco_freq=f_epoch, nco_rate=state.W,
            decim=cfg.decim, centre_freq=f_start, centre_rate=state.W,
            offered=acquiring and chan.pending_handoff is None, cfg=replace(cfg), client=owner,
            generation=chan.generation, handoff=handoff_taken, unsettled=not settled,
        )
        self.unsettled = skipped
        return state, plan

    def _unsettled_record(self, chan, owner, state, seq, emit_time, index):
        record = Record(
            channel=chan.index, client=owner, seq=seq & 0xFFFFFFFF, toa=state.T, lock_state=chan.lock,
            miss_reason=MISS_ACQUIRING if chan.lock == LOCK_ACQUIRING else MISS_NOT_SETTLED,
            doppler_mhz=doppler_mhz(state.F >> 16), rate_mhz_s=(state.W * C_RATE + (1 << 31)) >> 32,
            phase=0, cn0=0, flags=0, misses=chan.misses,
            close_time=emit_time + 1 + (UNSETTLED_RECORD_CYCLES * (index + 1)) // CYCLES_PER_SAMPLE,
        )
        record.unsettled = True
        return record

    def enable(self, channel, cfg, owner, warm, now):
        chan = self.channels[channel]
        chan.running = True
        chan.outstanding = True
        chan.generation += 1
        chan.seq = 0
        chan.misses = 0
        chan.hits = 0
        chan.lock = LOCK_PULL_IN if warm else LOCK_ACQUIRING
        chan.pending_handoff = None
        initial = Prediction(T=(64 * cfg.start) & TOA_MASK, F=wrap(cfg.centre_freq << 16, 48), W=cfg.centre_rate,
                             J=0)
        chan.state = propagate(initial, 0, self.k_const, acquiring=not warm)
        chan.state, chan.window = self._next_window(chan, cfg, owner, chan.state, now + LEAD, 0, now)
        chan.seq = chan.window.seq
        chan.window.retuned = False
        chan.window.handoff = False
        chan.win_handoff = False
        chan.win_retuned = False
        chan.win_unsettled = chan.window.unsettled
        return chan.window

    def disable(self, channel):
        chan = self.channels[channel]
        chan.running = False
        chan.generation += 1
        chan.lock = LOCK_ACQUIRING
        chan.pending_handoff = None
        return chan.outstanding

    def process(self, result, close, cfg, owner, cfg_pending):
        """Take one correlator result; returns the record and the next window (or None)."""
        chan = self.channels[close.channel]
        status = result.status
        if chan.win_unsettled and status in (CORR_OK, CORR_EDGE):
            status = CORR_UNSETTLED
        threshold_met = status == CORR_OK and result.cn0 >= cfg.lock_threshold

        # Channel disabled while its window was outstanding
        if not chan.running:
            chan.outstanding = False
            record = Record(
                channel=chan.index, client=close.client, seq=close.seq,
                toa=result.toa, lock_state=LOCK_ACQUIRING,
                miss_reason=MISS_NONE if threshold_met else miss_reason(status, False),
                doppler_mhz=doppler_mhz(close.nco_freq), rate_mhz_s=0,
                phase=self._phase(close, result) if threshold_met and self.carrier_phase else 0,
                cn0=result.cn0,
                flags=(FLAG_MEASURED if threshold_met else 0) | (FLAG_EDGE if status == CORR_EDGE else 0)
                | (FLAG_PHASE_VALID if threshold_met and self.carrier_phase else 0),
                misses=0, close_time=close.close_time,
            )
            return record, None

        acquiring_before = chan.lock == LOCK_ACQUIRING
        measured = threshold_met and not acquiring_before
        predicted = chan.state

        # Correct the prediction
        state = chan.state
        if measured:
            state = correct(state, sat32(wrap(result.toa - state.T, 54)), result.resid_freq, cfg)

        # Lock state and misses
        lost = False
        if measured:
            chan.misses = 0
            if chan.lock == LOCK_PULL_IN:
                chan.hits = min(chan.hits + 1, 3)
                if chan.hits >= 2:
                    chan.lock = LOCK_TRACKING
            elif chan.lock == LOCK_COASTING:
                chan.lock = LOCK_TRACKING
        elif not acquiring_before:
            chan.misses = min(chan.misses + 1, 255)
            if chan.lock == LOCK_TRACKING:
                chan.lock = LOCK_COASTING
            if cfg.miss_limit and chan.misses == cfg.miss_limit:
                lost = True
                chan.lock = LOCK_ACQUIRING
                state = replace(state, J=0)
                self.lock_lost.append((close.close_time, chan.index))

        record = Record(
            channel=chan.index, client=close.client, seq=close.seq,
            toa=result.toa if measured else predicted.T,
            lock_state=chan.lock,
            miss_reason=MISS_NONE if measured else miss_reason(status, acquiring_before),
            doppler_mhz=doppler_mhz(close.nco_freq + result.resid_freq if measured else predicted.F >> 16),
            rate_mhz_s=(state.W * C_RATE + (1 << 31)) >> 32,
            phase=self._phase(close, result) if measured and self.carrier_phase else 0,
            cn0=result.cn0,
            flags=(FLAG_MEASURED if measured else 0) | (FLAG_EDGE if status == CORR_EDGE else 0)
            | (FLAG_PHASE_VALID if measured and self.carrier_phase else 0)
            | (FLAG_HANDOFF if chan.win_handoff else 0) | (FLAG_RETUNED if chan.win_retuned else 0),
            misses=chan.misses, close_time=close.close_time,
        )
        if lost:
            chan.misses = 0
            chan.hits = 0

        # Configuration epoch
        generation_change = lost
        retuned = False
        if cfg_pending:
            generation_change = True
            retuned = True
            if acquiring_before:
                state = Prediction(T=state.T, F=wrap(cfg.centre_freq << 16, 48), W=cfg.centre_rate, J=0)
                chan.pending_handoff = None
        if generation_change:
            chan.generation += 1

        # Next window
        epoch = (close.close_time + UPDATE_EPOCH) & TIME_MASK
        handoff = chan.pending_handoff
        take_handoff = chan.lock == LOCK_ACQUIRING and handoff is not None and handoff.seq == chan.seq + 1
        if take_handoff:
            state = Prediction(handoff.T, handoff.F, handoff.W, 0)
            chan.lock = LOCK_PULL_IN
            chan.hits = 0
            chan.pending_handoff = None
        else:
            state = propagate(state, cfg.period, self.k_const, acquiring=chan.lock == LOCK_ACQUIRING)
        chan.state, chan.window = self._next_window(chan, cfg, owner, state, epoch, chan.seq + 1, close.close_time)
        chan.seq = chan.window.seq
        chan.window.handoff = take_handoff or chan.window.handoff
        chan.window.retuned = retuned
        chan.win_handoff = chan.window.handoff
        chan.win_retuned = retuned
        chan.win_unsettled = chan.window.unsettled
        return record, chan.window

    def handoff(self, channel, generation, handoff_time, toa, freq, rate, cfg):
        """Look for the hand-off window; returns its sequence number or None when refused."""
        chan = self.channels[channel]
        if (not chan.running or chan.lock != LOCK_ACQUIRING or chan.pending_handoff is not None
                or generation != chan.generation):
            return None
        limit = (handoff_time + UPDATE_EPOCH + settle(cfg.decim)) & TIME_MASK
        state = Prediction(T=toa, F=wrap(freq << 16, 48), W=rate, J=0)
        count = chan.seq
        reference_t = chan.state.T
        for _ in range(HANDOFF_PASSES):
            state = propagate(state, cfg.period, self.k_const)
            start, _, _ = plan_window(state, cfg, 0)
            later = wrap(state.T - (reference_t + 32 * cfg.period), 54) > 0
            if later:
                count += 1
            if later and time_reached(start, limit):
                chan.pending_handoff = PendingHandoff(state.T, state.F, state.W, count)
                chan.generation += 1
                return count
        return None

    def _phase(self, close, result):
        dt = sat32(wrap(result.toa - 64 * close.nco_sample_time, 54))
        value = ((close.nco_cycles << 16) + (close.nco_phase >> 16) + ((close.nco_freq * dt) >> 22)
                 + ((close.nco_rate * dt * dt) >> 61) + result.angle)
        return wrap(value, 48)


@dataclass
class PendingHandoff:
    T: int
    F: int
    W: int
    seq: int


def miss_reason(status, acquiring):
    if status == CORR_OK:
        return MISS_ACQUIRING if acquiring else MISS_LOW_CN0
    if status == CORR_EDGE:
        return MISS_EDGE
    if status == CORR_EMPTY:
        return MISS_ACQUIRING
    if status == CORR_UNSETTLED:
        return MISS_NOT_SETTLED
    return MISS_ABORTED


def doppler_mhz(freq_word):
    return sat32((freq_word * C_DOPPLER + (1 << 23)) >> 24)
