# Register map

from dataclasses import dataclass, field, fields, replace

from .constants import NUM_CHANNELS, NUM_CLIENTS

MIN_OFFSETS = 10
PERIOD_MIN = 32_768
PERIOD_MAX = 28_124_000
CFAR_REF_LOG2_MAX = 6
ID_VALUE = 0x43544E31
PROT_PRIVILEGED = 1
PROT_USER = 0

# Management page
ID = 0x000
FEATURES = 0x004
CARRIER_FREQ = 0x008
INPUT_STATUS = 0x00C
MGMT_IRQ_STATUS = 0x010
MGMT_IRQ_ENABLE = 0x014
SAMPLE_COUNT_LO = 0x018
SAMPLE_COUNT_HI = 0x01C
PPS_LO = 0x020
PPS_HI = 0x024


def weight(client):
    return 0x040 + 4 * client


def buf_quota(client):
    return 0x050 + 4 * client


def slot_quota(client):
    return 0x060 + 4 * client


def buf_in_use(client):
    return 0x070 + 4 * client


def ring_base_lo(client):
    return 0x100 + 16 * client


def ring_base_hi(client):
    return 0x104 + 16 * client


def ring_size(client):
    return 0x108 + 16 * client


def ring_state(client):
    return 0x10C + 16 * client


def owner(channel):
    return 0x200 + 4 * channel


# Client page
RING_HEAD = 0x000
RING_TAIL = 0x004
RING_CTRL = 0x008
RING_STATUS = 0x00C
IRQ_STATUS = 0x010
IRQ_ENABLE = 0x014
IRQ_THRESHOLD = 0x018
IRQ_TIMEOUT = 0x01C
DROP_COUNT = 0x020
ERROR_COUNT = 0x024
OFFER_SKIPS = 0x028
ACQ_STATUS = 0x040
ACQ_HANDOFF_SEQ = 0x044
SET_CMD = 0x100
SET_RATE = 0x104
SET_RESULT = 0x108


def client_page(client):
    return 0x1000 * (client + 1)


def peak_pos(k):
    return 0x060 + 8 * k


def peak_value(k):
    return 0x064 + 8 * k


# Channel window
CH_CTRL = 0x00
CH_STATUS = 0x04
CH_PREAMBLE_LO = 0x08
CH_PREAMBLE_HI = 0x0C
CH_FORMAT = 0x10
CH_PERIOD = 0x14
CH_START_LO = 0x18
CH_START_HI = 0x1C
CH_CENTRE_FREQ = 0x20
CH_CENTRE_RATE = 0x24
CH_ACQ = 0x28
CH_CFAR_THRESHOLD = 0x2C
CH_LOCK = 0x30
CH_GAIN_TIME = 0x34
CH_GAIN_FREQ = 0x38
CH_GAIN_RATE = 0x3C


def channel_reg(client, channel, offset):
    return client_page(client) + 0x400 + 0x40 * channel + offset


def features(combine=True, carrier_phase=True):
    return int(combine) | int(carrier_phase) << 1 | NUM_CHANNELS << 8 | NUM_CLIENTS << 16 | 8 << 24


@dataclass
class ChannelConfig:
    """Channel registers, with the reset values of the register map."""

    preamble: int = 0
    preamble_len: int = 32
    decim: int = 64
    offsets: int = 64
    period: int = 281_250
    start: int = 0
    centre_freq: int = 0
    centre_rate: int = 0
    bursts: int = 1
    hypotheses: int = 1
    verify_count: int = 1
    cfar_guard: int = 2
    cfar_ref_log2: int = 3
    cfar_threshold: int = 0x6000
    lock_threshold: int = 0x1E00
    miss_limit: int = 4
    gain_time: int = 0x4000
    gain_freq: int = 0x4000
    gain_rate: int = 0x1000
    gain_rate_shift: int = 0
    gain_jerk: int = 128
    gain_jerk_shift: int = 10

    def register_values(self):
        """Register writes that program this configuration, in address order."""
        return [
            (CH_PREAMBLE_LO, self.preamble & 0xFFFFFFFF),
            (CH_PREAMBLE_HI, (self.preamble >> 32) & 0xFFFFFFFF),
            (CH_FORMAT, self.preamble_len | self.decim << 8 | self.offsets << 24),
            (CH_PERIOD, self.period & 0xFFFFFFFF),
            (CH_START_LO, self.start & 0xFFFFFFFF),
            (CH_START_HI, (self.start >> 32) & 0xFFFF),
            (CH_CENTRE_FREQ, self.centre_freq & 0xFFFFFFFF),
            (CH_CENTRE_RATE, self.centre_rate & 0xFFFFFFFF),
            (CH_ACQ, self.bursts | self.hypotheses << 8 | self.verify_count << 16
             | self.cfar_guard << 20 | self.cfar_ref_log2 << 24),
            (CH_CFAR_THRESHOLD, self.cfar_threshold & 0xFFFF),
            (CH_LOCK, self.lock_threshold & 0xFFFF | self.miss_limit << 16),
            (CH_GAIN_TIME, self.gain_time & 0xFFFF),
            (CH_GAIN_FREQ, self.gain_freq & 0xFFFF),
            (CH_GAIN_RATE, self.gain_rate & 0xFFFF | (self.gain_rate_shift & 7) << 16
             | (self.gain_jerk_shift & 31) << 19 | (self.gain_jerk & 255) << 24),
        ]

    def with_register(self, offset, value, combine=True):
        """Copy of this configuration with one register written, or None when the value is refused."""
        new = replace(self)
        if offset == CH_PREAMBLE_LO:
            new.preamble = (self.preamble & ~0xFFFFFFFF) | value
        elif offset == CH_PREAMBLE_HI:
            new.preamble = (self.preamble & 0xFFFFFFFF) | value << 32
        elif offset == CH_FORMAT:
            new.preamble_len = value & 0x7F
            new.decim = (value >> 8) & 0x1FF
            new.offsets = (value >> 24) & 0x7F
            if not (32 <= new.preamble_len <= 64 and 64 <= new.decim <= 256 and MIN_OFFSETS <= new.offsets <= 64):
                return None
        elif offset == CH_PERIOD:
            if not PERIOD_MIN <= value <= PERIOD_MAX:
                return None
            new.period = value
        elif offset == CH_START_LO:
            new.start = (self.start & ~0xFFFFFFFF) | value
        elif offset == CH_START_HI:
            new.start = (self.start & 0xFFFFFFFF) | (value & 0xFFFF) << 32
        elif offset == CH_CENTRE_FREQ:
            new.centre_freq = value - (1 << 32) if value >> 31 else value
        elif offset == CH_CENTRE_RATE:
            new.centre_rate = value - (1 << 32) if value >> 31 else value
        elif offset == CH_ACQ:
            new.bursts = value & 0x7
            new.hypotheses = (value >> 8) & 0x1F
            new.verify_count = (value >> 16) & 0x7
            new.cfar_guard = (value >> 20) & 0x7
            new.cfar_ref_log2 = (value >> 24) & 0x7
            if not (1 <= new.bursts <= (4 if combine else 1) and 1 <= new.hypotheses <= 17
                    and new.verify_count <= 4 and new.cfar_ref_log2 <= CFAR_REF_LOG2_MAX):
                return None
        elif offset == CH_CFAR_THRESHOLD:
            new.cfar_threshold = value & 0xFFFF
        elif offset == CH_LOCK:
            new.lock_threshold = value & 0xFFFF
            new.miss_limit = (value >> 16) & 0xF
            if not 1 <= new.miss_limit <= 15:
                return None
        elif offset == CH_GAIN_TIME:
            new.gain_time = value & 0xFFFF
        elif offset == CH_GAIN_FREQ:
            new.gain_freq = value & 0xFFFF
        elif offset == CH_GAIN_RATE:
            new.gain_rate = value & 0xFFFF
            new.gain_rate_shift = (value >> 16) & 7
            new.gain_jerk_shift = (value >> 19) & 31
            new.gain_jerk = (value >> 24) & 255
        else:
            raise ValueError(f"offset {offset:#x} is not a configuration register")
        return new

    def differs(self, other):
        return any(getattr(self, item.name) != getattr(other, item.name) for item in fields(self))


@dataclass
class Management:
    carrier_hz: int = 1_600_000_000
    weights: list = field(default_factory=lambda: [1] * NUM_CLIENTS)
    buf_quota: list = field(default_factory=lambda: [16] * NUM_CLIENTS)
    slot_quota: list = field(default_factory=lambda: [2] * NUM_CLIENTS)
    owners: list = field(default_factory=lambda: [0] * NUM_CHANNELS)
