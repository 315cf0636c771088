# Channelizer slot, bit-exact

from dataclasses import dataclass, field

import numpy as np

from .constants import TIME_MASK

MASK_32 = (1 << 32) - 1
MASK_48 = (1 << 48) - 1
MASK_64 = (1 << 64) - 1
U64 = np.uint64

SINE_TABLE = np.array([int(np.floor(32767 * np.sin(np.pi * k / 512) + 0.5)) for k in range(257)], dtype=np.int64)
FIR_TAPS_HALF = [-2, 7, -7, -6, 28, -35, -14, 118, -170, -65, 844, -2214, 3702, -3898, -726, 21260]
FIR_TAPS = np.array(FIR_TAPS_HALF + FIR_TAPS_HALF[-2::-1], dtype=np.int64)
FIR_LEN = len(FIR_TAPS)
SETTLE_OUTPUTS = 33
DELIVERY_DELAY = 32


def group_delay(decim):
    return 17 * decim + 1


def gain_word(decim):
    power = decim**4
    exponent = (power - 1).bit_length()
    return exponent - 1, ((1 << (14 + exponent)) + power // 2) // power


def sat16(x):
    return np.clip(x, -32768, 32767)


def signed32(x):
    x = np.asarray(x, dtype=np.int64) & MASK_32
    return np.where(x >= 1 << 31, x - (1 << 32), x)


def sign_extend48(x):
    x = np.asarray(x, dtype=np.int64) & MASK_48
    return np.where(x >= 1 << 47, x - (1 << 48), x)


def sine(index):
    quadrant = index >> 8
    k = index & 255
    value = np.where(quadrant & 1, SINE_TABLE[256 - k], SINE_TABLE[k])
    return np.where(quadrant >= 2, -value, value)


def mix(x_i, x_q, phase):
    """Rotate by -phase (2^-32 turn) with the quarter-wave table."""
    index = ((np.asarray(phase, dtype=np.int64) + (1 << 21)) >> 22) & 1023
    s = sine(index)
    c = sine((index + 256) & 1023)
    y_i = x_i * c + x_q * s
    y_q = x_q * c - x_i * s
    return (y_i + 4096) >> 13, (y_q + 4096) >> 13


@dataclass
class NcoUpdate:
    epoch: int
    freq: int
    rate: int
    decim: int


@dataclass
class DecOutputs:
    """Decimated outputs of a slot, one entry per decimation period."""

    sample_time: np.ndarray
    stamp: np.ndarray
    i: np.ndarray
    q: np.ndarray
    phase: np.ndarray
    cycles: np.ndarray
    freq: np.ndarray
    rate: np.ndarray
    settled: np.ndarray

    @classmethod
    def empty(cls):
        z = np.zeros(0, dtype=np.int64)
        return cls(z, z, z, z, z, z, z, z, np.zeros(0, dtype=bool))

    @classmethod
    def concat(cls, parts):
        if not parts:
            return cls.empty()
        return cls(*[np.concatenate([getattr(p, name) for p in parts]) for name in cls.__dataclass_fields__])

    def __len__(self):
        return len(self.sample_time)


@dataclass
class Slot:
    """One slot's NCO, CIC, gain and FIR state, advanced sample by sample in vector chunks."""

    carrier_phase: bool = True
    cp: int = 0
    acc: int = 0
    rate: int = 0
    decim: int = 64
    integrators: list = field(default_factory=lambda: [[0] * 4, [0] * 4])
    combs: list = field(default_factory=lambda: [[0] * 4, [0] * 4])
    counter: int = 0
    outputs_since_flush: int = 0
    history_i: np.ndarray = field(default_factory=lambda: np.zeros(FIR_LEN - 1, dtype=np.int64))
    history_q: np.ndarray = field(default_factory=lambda: np.zeros(FIR_LEN - 1, dtype=np.int64))
    time: int = 0
    pending: list = field(default_factory=list)
    flushes: list = field(default_factory=list)

    def flush(self):
        self.integrators = [[0] * 4, [0] * 4]
        self.combs = [[0] * 4, [0] * 4]
        self.counter = 0
        self.outputs_since_flush = 0
        self.history_i = np.zeros(FIR_LEN - 1, dtype=np.int64)
        self.history_q = np.zeros(FIR_LEN - 1, dtype=np.int64)
        self.flushes.append(self.time)

    def update(self, update):
        """Queue an NCO update; a later one replaces any still pending."""
        self.pending = [update]

    def _apply_pending(self):
        if self.pending and ((self.time - self.pending[0].epoch) & TIME_MASK) < 1 << 47:
            update = self.pending.pop()
            self.acc = (update.freq & MASK_32) << 32
            self.rate = update.rate
            decim = min(max(update.decim, 64), 256)
            if decim != self.decim:
                self.decim = decim
                self.flush()

    def run(self, x_i, x_q, until):
        """Process input samples up to (not including) absolute index until.

        x_i and x_q are indexed by absolute sample time.
        """
        parts = []
        while self.time < until:
            self._apply_pending()
            stop = until
            if self.pending:
                epoch_ahead = (self.pending[0].epoch - self.time) & TIME_MASK
                if epoch_ahead < 1 << 47:
                    stop = min(stop, self.time + epoch_ahead)
            parts.append(self._chunk(x_i[self.time:stop], x_q[self.time:stop]))
        return DecOutputs.concat(parts)

    def _chunk(self, x_i, x_q):
        count = len(x_i)
        start = self.time
        steps = np.arange(count, dtype=np.int64)

        # Advance the NCO
        acc = (U64(self.acc) + (np.int64(self.rate) * steps).astype(U64))
        freq = signed32((acc >> U64(32)).astype(np.int64))
        advance = np.cumsum(freq)
        cp = U64(self.cp) + np.concatenate([[0], advance[:-1]]).astype(U64)
        phase = (cp & U64(MASK_32)).astype(np.int64)
        cycles = (cp >> U64(32)).astype(np.int64) if self.carrier_phase else np.zeros(count, dtype=np.int64)
        self.cp = (self.cp + int(advance[-1])) & MASK_64
        self.acc = (self.acc + self.rate * count) & MASK_64

        # Mix and integrate
        m_i, m_q = mix(np.asarray(x_i, dtype=np.int64), np.asarray(x_q, dtype=np.int64), phase)
        stages_i = self._integrate(m_i, 0)
        stages_q = self._integrate(m_q, 1)

        # Pick decimation instants
        decim = self.decim
        first = (decim - 1 - self.counter) % decim
        picks = np.arange(first, count, decim)
        self.counter = (self.counter + count) % decim
        self.time += count
        if len(picks) == 0:
            return DecOutputs.empty()

        out_i = self._decimate(stages_i[picks], 0)
        out_q = self._decimate(stages_q[picks], 1)
        index = self.outputs_since_flush + np.arange(len(picks))
        self.outputs_since_flush += len(picks)
        times = start + picks
        return DecOutputs(
            sample_time=times & TIME_MASK,
            stamp=(times - group_delay(decim)) & TIME_MASK,
            i=out_i,
            q=out_q,
            phase=phase[picks],
            cycles=cycles[picks] & MASK_32,
            freq=freq[picks],
            rate=np.full(len(picks), self.rate, dtype=np.int64),
            settled=index >= SETTLE_OUTPUTS,
        )

    def _integrate(self, m, part):
        state = self.integrators[part]
        values = np.asarray(m, dtype=np.int64)
        stage = None

        # Pipelined integrators add their predecessor's value from the sample before
        for level in range(4):
            if level == 0:
                previous = values
            else:
                previous = np.concatenate([[state[level - 1]], stage[:-1]])
            new_stage = np.int64(state[level]) + np.cumsum(previous)
            if level:
                state[level - 1] = int(stage[-1])
            stage = new_stage
        state[3] = int(stage[-1])
        return stage

    def _decimate(self, top, part):
        state = self.combs[part]
        value = top
        for level in range(4):
            shifted = np.concatenate([[state[level]], value[:-1]])
            state[level] = int(value[-1])
            value = value - shifted
        self.combs[part] = state
        c4 = sign_extend48(value)

        # Normalize the gain
        shift, gain = gain_word(self.decim)
        u = (c4 + (1 << (shift - 1))) >> shift
        v = sat16((u * gain + (1 << 13)) >> 14)

        # Filter
        history = self.history_i if part == 0 else self.history_q
        padded = np.concatenate([history, v])
        acc = np.convolve(padded, FIR_TAPS, mode="valid")
        if part == 0:
            self.history_i = padded[-(FIR_LEN - 1):]
        else:
            self.history_q = padded[-(FIR_LEN - 1):]
        return sat16((acc + (1 << 13)) >> 14)
