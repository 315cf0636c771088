# Correlator arithmetic and estimators

import math

import numpy as np

from ctr_model.channelizer import NcoUpdate, Slot
from ctr_model.constants import TIME_MASK, hz_to_freq_word
from ctr_model.correlator import (CORR_ABORTED, CORR_EDGE, CORR_EMPTY, CORR_OK, CORR_UNSETTLED, cordic, correlate,
                                  log2_fixed, scale_vector)
from ctr_model.scenario import BurstSource, LinearTrajectory, Scenario, quantize


def test_cordic_angle_and_gain():
    print("correlator: CORDIC angle within two LSB, gain 1.64676")
    rng = np.random.default_rng(2)
    for _ in range(300):
        x, y = (int(v) for v in rng.integers(-(1 << 30), 1 << 30, 2))
        angle, magnitude = cordic(x, y)
        exact = (math.atan2(y, x) / (2 * math.pi)) % 1.0 * 65536
        error = (angle - exact + 32768) % 65536 - 32768
        assert abs(error) <= 2, (x, y, angle, exact)
        assert abs(magnitude / math.hypot(x, y) - 1.64676) < 1e-3


def test_log2_fixed():
    print("correlator: log2 unit")
    assert log2_fixed(0) == 0
    assert log2_fixed(1) == 0
    assert log2_fixed(256) == 8 * 256
    for value in (3, 1000, 123456789, (1 << 60) + 12345):
        assert abs(log2_fixed(value) / 256 - math.log2(value)) < 2 / 256


def test_status_without_correlation():
    print("correlator: aborted, empty and unsettled jobs")
    empty = np.zeros(0, dtype=np.int64)
    assert correlate(empty, empty, 0, 0, 32, 64, 16, aborted=True, empty=True).status == CORR_ABORTED
    assert correlate(empty, empty, 0, 0, 32, 64, 16, empty=True, unsettled=True).status == CORR_EMPTY
    assert correlate(empty, empty, 0, 0, 32, 64, 16, unsettled=True).status == CORR_UNSETTLED


def burst_window(offset_samples, doppler=2500.0, decim=64, offsets=16, cn0=None, length=64, nco_error=0.0):
    preamble = 0x2B7E151628AED2A6 & ((1 << length) - 1)
    arrival = 6000.0 + offset_samples
    trajectory = LinearTrajectory(1.6e9, doppler, 0.0, reference_time=arrival / 28.125e6, phase_cycles=0.25)
    source = BurstSource(trajectory, preamble, length, decim, 10**9, arrival, payload_symbols=8, bursts=1)
    total = 6000 + (offsets + 280) * decim + 2000
    x_i, x_q = quantize(Scenario([source], total, cn0_dbhz=cn0, signal_lsb=400.0, seed=5).render())
    slot = Slot()
    slot.update(NcoUpdate(0, hz_to_freq_word(doppler - nco_error), 0, decim))
    out = slot.run(x_i, x_q, total)
    start = 6000 - offsets // 2 * decim
    first = int(np.nonzero(((out.stamp - start) & TIME_MASK) < (1 << 47))[0][0])
    size = offsets + 255
    return out, first, size, arrival, preamble, length


def test_noiseless_burst_timing_and_frequency():
    print("correlator: noiseless burst at the window centre")
    out, first, size, arrival, preamble, length = burst_window(0.0)
    result = correlate(out.i[first:first + size], out.q[first:first + size], int(out.stamp[first]),
                       preamble, length, 64, 16)
    assert result.status == CORR_OK
    assert abs(result.toa / 64 - (arrival + 32)) < 6
    assert abs(result.resid_freq) < 20
    assert result.cn0 > 40 * 256


def test_edge_status():
    print("correlator: preamble outside the offsets gives an edge result")
    out, first, size, _, preamble, length = burst_window(-9 * 64.0)
    result = correlate(out.i[first:first + size], out.q[first:first + size], int(out.stamp[first]),
                       preamble, length, 64, 16)
    assert result.status == CORR_EDGE and result.peak_offset == 0


def test_rotation_recovers_a_bin():
    print("correlator: verification rotation by a bin")
    out, first, size, arrival, preamble, length = burst_window(0.0, doppler=2500.0)
    rotation = 12
    shift = np.exp(2j * np.pi * rotation * np.arange(size) / 256)
    wave = (out.i[first:first + size] + 1j * out.q[first:first + size]) * shift
    result = correlate(np.round(wave.real).astype(np.int64), np.round(wave.imag).astype(np.int64),
                       int(out.stamp[first]), preamble, length, 64, 16, rotation_bin=rotation)
    expected = rotation * 4096 * 4096 // 64
    assert abs(result.resid_freq - expected) < 40, (result.resid_freq, expected)


def test_segment_vector_scaling():
    print("correlator: the segment vector is scaled to 30 bits before the CORDIC")
    assert scale_vector(1, 0) == (1 << 28, 0)
    assert scale_vector(-1, 0) == (-(1 << 29), 0)
    assert scale_vector((1 << 40) + 5, -(1 << 38)) == (((1 << 40) + 5) >> 12, -(1 << 26))
    x, y = scale_vector(-(1 << 29), 3)
    assert (x, y) == (-(1 << 29), 3)


def test_residual_frequency_from_weighted_pairs():
    print("correlator: residual frequency of a noiseless burst from the weighted segment pairs")
    for length, error in ((64, 300.0), (64, -1200.0), (32, 900.0), (32, -2500.0)):
        out, first, size, _, preamble, _ = burst_window(0.0, length=length, nco_error=error)
        result = correlate(out.i[first:first + size], out.q[first:first + size], int(out.stamp[first]),
                           preamble, length, 64, 16)
        measured = result.resid_freq * 28.125e6 / 2**32
        assert result.status == CORR_OK
        assert abs(measured - error) < 0.02 * abs(error) + 5, (length, error, measured)
