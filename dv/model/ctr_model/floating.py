# Floating-point estimators and bounds

import numpy as np
from scipy.signal import fftconvolve

from .acquisition import reference
from .channelizer import FIR_TAPS, group_delay
from .constants import SAMPLE_RATE, SAMPLES_PER_SYMBOL


def crb_frequency(cn0_dbhz, duration_s):
    """Cramér-Rao bound (Hz rms) for the frequency of a known-data burst with unknown phase."""
    cn0 = 10.0 ** (cn0_dbhz / 10.0)
    return np.sqrt(3.0 / (2.0 * np.pi**2 * cn0 * duration_s**3))


def crb_timing(cn0_dbhz, pulse, rate):
    """Cramér-Rao bound (s rms) for the delay of a known waveform sampled at rate.

    pulse is the noise-free complex envelope at unit amplitude. Its derivative
    is taken in the frequency domain, so the bound accounts for the band
    limit of whatever filter shaped it.
    """
    cn0 = 10.0 ** (cn0_dbhz / 10.0)
    spectrum = np.fft.fft(pulse)
    freqs = np.fft.fftfreq(len(pulse), 1.0 / rate)
    derivative_energy = np.sum(np.abs(2j * np.pi * freqs * spectrum) ** 2) / len(pulse) / rate
    return 1.0 / np.sqrt(2.0 * cn0 * derivative_energy)


def preamble_waveform(preamble, preamble_len, decim, pad_symbols=8):
    """Rectangular BPSK preamble at the input rate, padded with zeros on both sides."""
    per_symbol = SAMPLES_PER_SYMBOL * decim
    bits = np.array([(preamble >> k) & 1 for k in range(preamble_len)], dtype=np.float64)
    wave = np.repeat(2.0 * bits - 1.0, per_symbol)
    pad = np.zeros(pad_symbols * per_symbol)
    return np.concatenate([pad, wave, pad])


def crb_for_preamble(cn0_dbhz, preamble, preamble_len, decim, response=None):
    """Timing (input samples rms) and frequency (Hz rms) bounds of one preamble.

    response is the channelizer's impulse response at the input rate; without
    it the band is limited to the decimated Nyquist band by an ideal filter.
    """
    wave = preamble_waveform(preamble, preamble_len, decim)
    if response is None:
        spectrum = np.fft.fft(wave)
        freqs = np.fft.fftfreq(len(wave), 1.0 / SAMPLE_RATE)
        spectrum[np.abs(freqs) > SAMPLE_RATE / decim / 2.0] = 0.0
        wave = np.fft.ifft(spectrum)
    else:
        response = np.asarray(response, dtype=np.float64)
        wave = np.convolve(wave, response / np.sum(response), mode="same")
    duration = preamble_len * SAMPLES_PER_SYMBOL * decim / SAMPLE_RATE
    timing = crb_timing(cn0_dbhz, wave, SAMPLE_RATE) * SAMPLE_RATE
    return timing, crb_frequency(cn0_dbhz, duration)


def cic_response(decim):
    box = np.ones(decim)
    response = box
    for _ in range(3):
        response = np.convolve(response, box)
    return response


def channelize(x, freq_word, rate_word, decim, start=0):
    """Floating-point slot from rest at sample start: exact mixer, CIC and FIR without rounding.

    Outputs follow the fixed-point slot's decimation instants and stamps.
    """
    x = np.asarray(x, dtype=np.complex128)
    steps = np.arange(len(x), dtype=np.float64)
    cycles = (freq_word * steps + rate_word * steps * (steps - 1) / 2.0 / 2.0**32) / 2.0**32
    mixed = x * np.exp(-2j * np.pi * (cycles - np.floor(cycles)))

    # Combs after four integrators equal a fourth-order boxcar delayed by three samples
    filtered = fftconvolve(mixed, cic_response(decim))
    picks = np.arange(decim - 1, len(x), decim)
    cic = np.where(picks >= 3, filtered[np.maximum(picks - 3, 0)], 0.0)
    cic = 2.0 * cic / float(decim) ** 4

    taps = FIR_TAPS.astype(np.float64) / 16384.0
    out = np.convolve(cic, taps)[:len(cic)]
    times = start + picks
    return times, times - group_delay(decim), out


def correlate(window, decim, offsets, preamble, preamble_len):
    """Floating-point twin of the burst correlator on one window (window sample 0 first)."""
    refs = 4 * preamble_len
    ref = reference(preamble, preamble_len).astype(np.float64)
    count = offsets
    padded = np.zeros(count + 256, dtype=np.complex128)
    padded[:min(len(window), len(padded))] = window[:len(padded)]
    index = np.arange(count)[:, None] + np.arange(256)[None, :]
    segments = (padded[index] * ref).reshape(count, 16, 16).sum(axis=2)
    sums = segments.sum(axis=1)
    power = np.abs(sums) ** 2
    peak = int(np.argmax(power))

    # Interpolate on magnitudes
    magnitude = np.abs(sums)
    fraction = 0.0
    if 0 < peak < count - 1:
        below, above = magnitude[peak - 1], magnitude[peak + 1]
        den = magnitude[peak] - min(below, above)
        if den > 0:
            fraction = float(np.clip((above - below) / den / 2.0, -0.5, 0.5))

    # Frequency from all segment pairs weighted by their distance
    row = segments[peak]
    vector = sum((j - i) * np.conj(row[i]) * row[j] for j in range(1, 16) for i in range(j))
    per_sample = np.angle(vector) / (np.pi * refs)
    resid_hz = per_sample * SAMPLE_RATE / decim

    # Carrier angle at the preamble start
    angle = np.angle(sums[peak]) / (2 * np.pi) - per_sample * (refs - 1) / 2.0

    # C/N0 from the peak over the off-peak mean
    far = np.abs(np.arange(count) - peak) >= 5
    noise = np.mean(power[far]) if np.any(far) else 0.0
    cn0 = 10 * np.log10(power[peak] / noise) - 10 * np.log10(refs * decim) + 10 * np.log10(SAMPLE_RATE) \
        if noise > 0 else 0.0
    return {
        "peak": peak,
        "offset": peak + fraction,
        "resid_hz": resid_hz,
        "angle": angle % 1.0,
        "cn0": cn0,
        "power": power,
    }
