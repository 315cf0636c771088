# Burst scenarios

from dataclasses import dataclass, field

import numpy as np

from .constants import SAMPLE_RATE, SPEED_OF_LIGHT, SAMPLES_PER_SYMBOL

EARTH_RADIUS = 6378137.0
EARTH_MU = 3.986004418e14
EARTH_RATE = 7.2921159e-5


@dataclass
class Orbit:
    altitude: float
    inclination_deg: float
    raan_deg: float = 0.0
    latitude_arg_deg: float = 0.0

    @property
    def radius(self):
        return EARTH_RADIUS + self.altitude

    @property
    def mean_motion(self):
        return np.sqrt(EARTH_MU / self.radius**3)

    def state(self, t):
        """Position, velocity and acceleration in the inertial frame."""
        t = np.asarray(t, dtype=np.float64)
        incl = np.radians(self.inclination_deg)
        raan = np.radians(self.raan_deg)
        motion = self.mean_motion
        arg = np.radians(self.latitude_arg_deg) + motion * t
        cu, su = np.cos(arg), np.sin(arg)
        co, so = np.cos(raan), np.sin(raan)
        ci, si = np.cos(incl), np.sin(incl)

        # Place the satellite in its orbit plane
        radius = self.radius
        pos = radius * np.stack([cu * co - su * ci * so, cu * so + su * ci * co, su * si], axis=-1)
        vel = radius * motion * np.stack([-su * co - cu * ci * so, -su * so + cu * ci * co, cu * si], axis=-1)
        acc = -(motion**2) * pos
        return pos, vel, acc


@dataclass
class Receiver:
    latitude_deg: float
    longitude_deg: float
    height: float = 0.0
    rotating: bool = True

    def state(self, t):
        """Position, velocity and acceleration in the inertial frame (spherical Earth)."""
        t = np.asarray(t, dtype=np.float64)
        lat = np.radians(self.latitude_deg)
        radius = EARTH_RADIUS + self.height
        spin = EARTH_RATE if self.rotating else 0.0
        lon = np.radians(self.longitude_deg) + spin * t
        cl = np.cos(lat)
        pos = radius * np.stack([cl * np.cos(lon), cl * np.sin(lon), np.sin(lat) * np.ones_like(lon)], axis=-1)
        vel = radius * spin * np.stack([-cl * np.sin(lon), cl * np.cos(lon), np.zeros_like(lon)], axis=-1)
        acc = -(spin**2) * np.stack([pos[..., 0], pos[..., 1], np.zeros_like(lon)], axis=-1)
        return pos, vel, acc


def overhead_orbit(receiver, altitude, inclination_deg, closest_time, cross_track_deg=0.0):
    """Orbit whose ground track passes cross_track_deg of latitude from the receiver at closest_time."""
    pos, _, _ = receiver.state(closest_time)
    declination = np.arcsin(pos[2] / np.linalg.norm(pos)) + np.radians(cross_track_deg)
    right_ascension = np.arctan2(pos[1], pos[0])
    incl = np.radians(inclination_deg)
    if abs(np.sin(declination)) > abs(np.sin(incl)):
        raise ValueError("inclination too low for the receiver latitude")

    # Solve the ascending pass through the target direction
    arg = np.arcsin(np.sin(declination) / np.sin(incl))
    raan = right_ascension - np.arctan2(np.cos(incl) * np.sin(arg), np.cos(arg))
    orbit = Orbit(altitude, inclination_deg, np.degrees(raan), 0.0)
    orbit.latitude_arg_deg = np.degrees(arg - orbit.mean_motion * closest_time)
    return orbit


class OrbitTrajectory:
    """Line of sight from a receiver to a satellite in a circular orbit."""

    def __init__(self, orbit, receiver, carrier_hz, phase_cycles=0.0):
        self.orbit = orbit
        self.receiver = receiver
        self.carrier_hz = carrier_hz
        self.phase_cycles = phase_cycles

    def geometry(self, t):
        sat_pos, sat_vel, sat_acc = self.orbit.state(t)
        rx_pos, rx_vel, rx_acc = self.receiver.state(t)
        diff = sat_pos - rx_pos
        dvel = sat_vel - rx_vel
        dacc = sat_acc - rx_acc
        rng = np.linalg.norm(diff, axis=-1)
        rate = np.sum(diff * dvel, axis=-1) / rng
        accel = (np.sum(dvel * dvel, axis=-1) + np.sum(diff * dacc, axis=-1) - rate**2) / rng
        return rng, rate, accel

    def elevation_deg(self, t):
        sat_pos, _, _ = self.orbit.state(t)
        rx_pos, _, _ = self.receiver.state(t)
        diff = sat_pos - rx_pos
        up = rx_pos / np.linalg.norm(rx_pos, axis=-1, keepdims=True)
        return np.degrees(np.arcsin(np.sum(diff * up, axis=-1) / np.linalg.norm(diff, axis=-1)))

    def delay(self, t):
        return self.geometry(t)[0] / SPEED_OF_LIGHT

    def phase(self, t):
        return self.phase_cycles - self.carrier_hz * self.delay(t)

    def doppler(self, t):
        return -self.carrier_hz * self.geometry(t)[1] / SPEED_OF_LIGHT

    def doppler_rate(self, t):
        return -self.carrier_hz * self.geometry(t)[2] / SPEED_OF_LIGHT


class LinearTrajectory:
    """Doppler as a polynomial in time around reference_time, with consistent delay."""

    def __init__(self, carrier_hz, doppler_hz, rate_hz_s=0.0, accel_hz_s2=0.0, reference_time=0.0,
                 delay_s=0.0, phase_cycles=0.0, code_doppler=True, steps=()):
        self.carrier_hz = carrier_hz
        self.coeffs = (doppler_hz, rate_hz_s, accel_hz_s2)
        self.reference_time = reference_time
        self.delay_s = delay_s
        self.phase_cycles = phase_cycles
        self.code_doppler = code_doppler
        self.steps = list(steps)

    def _after(self, t, step):
        return np.maximum(np.asarray(t, dtype=np.float64) - step[0], 0.0)

    def _cycles(self, t):
        span = np.asarray(t, dtype=np.float64) - self.reference_time
        freq, rate, accel = self.coeffs
        cycles = freq * span + rate * span**2 / 2.0 + accel * span**3 / 6.0

        # Add each step of Doppler and rate, keeping the phase continuous
        for step in self.steps:
            after = self._after(t, step)
            cycles = cycles + step[1] * after + step[2] * after**2 / 2.0
        return cycles

    def delay(self, t):
        if not self.code_doppler:
            return self.delay_s + 0.0 * np.asarray(t, dtype=np.float64)
        return self.delay_s - self._cycles(t) / self.carrier_hz

    def phase(self, t):
        return self.phase_cycles + self._cycles(t)

    def doppler(self, t):
        span = np.asarray(t, dtype=np.float64) - self.reference_time
        freq, rate, accel = self.coeffs
        value = freq + rate * span + accel * span**2 / 2.0
        for step in self.steps:
            after = self._after(t, step)
            value = value + np.where(after > 0, step[1] + step[2] * after, 0.0)
        return value

    def doppler_rate(self, t):
        span = np.asarray(t, dtype=np.float64) - self.reference_time
        _, rate, accel = self.coeffs
        value = rate + accel * span
        for step in self.steps:
            value = value + np.where(self._after(t, step) > 0, step[2], 0.0)
        return value


@dataclass
class BurstSource:
    """One transmitter of TDMA bursts seen along a trajectory."""

    trajectory: object
    preamble: int
    preamble_len: int
    decim: int
    period: int
    first_arrival: float
    payload_symbols: int = 64
    amplitude: float = 1.0
    bursts: int = 0
    seed: int = 1
    arrivals: list = field(default_factory=list)
    missing: list = field(default_factory=list)

    @property
    def samples_per_symbol(self):
        return SAMPLES_PER_SYMBOL * self.decim

    @property
    def burst_samples(self):
        return (self.preamble_len + self.payload_symbols) * self.samples_per_symbol

    def preamble_symbols(self):
        bits = [(self.preamble >> k) & 1 for k in range(self.preamble_len)]
        return np.array([1.0 if bit else -1.0 for bit in bits])

    def emission_times(self, count):
        """Emission times (s) such that burst 0 arrives at first_arrival (input samples)."""
        if self.arrivals:
            return None
        arrival = self.first_arrival / SAMPLE_RATE
        emit = arrival - self.trajectory.delay(arrival)
        return emit + np.arange(count) * self.period / SAMPLE_RATE

    def arrival_times(self, count):
        """Arrival time of each preamble start, in input samples."""
        if self.arrivals:
            return np.array(self.arrivals[:count], dtype=np.float64)
        emits = self.emission_times(count)
        arrive = emits + self.trajectory.delay(emits)
        for _ in range(4):
            arrive = emits + self.trajectory.delay(arrive)
        return arrive * SAMPLE_RATE

    def truth(self, count):
        """Per-burst truth: arrival (samples), Doppler, rate and carrier phase at the preamble start."""
        arrive = self.arrival_times(count)
        seconds = arrive / SAMPLE_RATE
        return {
            "arrival": arrive,
            "doppler": np.asarray(self.trajectory.doppler(seconds)),
            "rate": np.asarray(self.trajectory.doppler_rate(seconds)),
            "phase": np.asarray(self.trajectory.phase(seconds)),
        }

    def render(self, start, count, out):
        """Add the bursts overlapping samples [start, start + count) into out (complex)."""
        total = self.bursts if self.bursts else 1 + int((start + count - self.first_arrival) // self.period) + 1
        arrivals = self.arrival_times(max(total, 1))
        emits = None if self.arrivals else self.emission_times(len(arrivals))
        rng = np.random.default_rng(self.seed)
        preamble = self.preamble_symbols()
        symbol_rate = SAMPLE_RATE / self.samples_per_symbol
        for index, arrival in enumerate(arrivals):
            payload = rng.choice([-1.0, 1.0], size=self.payload_symbols)
            if index in self.missing:
                continue
            lo = int(np.floor(arrival)) - 2
            hi = lo + self.burst_samples + 4 + int(self.samples_per_symbol)
            lo, hi = max(lo, start), min(hi, start + count)
            if lo >= hi:
                continue
            times = np.arange(lo, hi, dtype=np.float64) / SAMPLE_RATE

            # Place symbols on emission time so that code Doppler follows the delay
            if emits is None:
                offset = (times - arrival / SAMPLE_RATE) * symbol_rate
            else:
                offset = (times - self.trajectory.delay(times) - emits[index]) * symbol_rate
            symbol_index = np.floor(offset).astype(np.int64)
            symbols = np.concatenate([preamble, payload])
            inside = (symbol_index >= 0) & (symbol_index < len(symbols))
            values = np.where(inside, symbols[np.clip(symbol_index, 0, len(symbols) - 1)], 0.0)

            phase = self.trajectory.phase(times)
            phase = phase - np.floor(phase)
            out[lo - start:hi - start] += self.amplitude * values * np.exp(2j * np.pi * phase)
        return out


@dataclass
class Scenario:
    sources: list
    samples: int
    cn0_dbhz: float = None
    noise_lsb: float = 128.0
    signal_lsb: float = 512.0
    seed: int = 1

    def signal_scale(self):
        """LSB per unit of source amplitude."""
        if self.cn0_dbhz is None:
            return self.signal_lsb
        return self.noise_lsb * np.sqrt(2.0 * 10.0 ** (self.cn0_dbhz / 10.0) / SAMPLE_RATE)

    def render(self, start=0, count=None):
        count = self.samples - start if count is None else count
        wave = np.zeros(count, dtype=np.complex128)
        for source in self.sources:
            source.render(start, count, wave)
        wave *= self.signal_scale()
        if self.cn0_dbhz is not None:
            rng = np.random.default_rng([self.seed, start])
            wave += self.noise_lsb * (rng.standard_normal(count) + 1j * rng.standard_normal(count))
        return wave


def quantize(wave, bits=12):
    """Round to two's complement I and Q of the given width, saturating."""
    top = (1 << (bits - 1)) - 1
    i = np.clip(np.round(wave.real), -top - 1, top).astype(np.int64)
    q = np.clip(np.round(wave.imag), -top - 1, top).astype(np.int64)
    return i, q


def pack_stream(i, q):
    """AXI4-Stream words with I in [11:0] and Q in [27:16]."""
    return ((i & 0xFFF) | ((q & 0xFFF) << 16)).astype(np.uint32)


def unpack_stream(words):
    words = np.asarray(words, dtype=np.int64)
    i = words & 0xFFF
    q = (words >> 16) & 0xFFF
    return np.where(i >= 2048, i - 4096, i), np.where(q >= 2048, q - 4096, q)
