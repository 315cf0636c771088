# Scenario geometry and stimulus format

import numpy as np

from ctr_model.scenario import (LinearTrajectory, OrbitTrajectory, Receiver, overhead_orbit, pack_stream, quantize,
                                unpack_stream)


def test_leo_pass_limits():
    print("scenario: a 600 km overhead pass stays within +-40 kHz and about 400 Hz/s")
    receiver = Receiver(30.0, 20.0)
    orbit = overhead_orbit(receiver, 600e3, 60.0, 400.0, 1.0)
    trajectory = OrbitTrajectory(orbit, receiver, 1.6e9)
    t = np.linspace(0.0, 800.0, 4001)
    visible = trajectory.elevation_deg(t) > 5.0
    assert visible.sum() > 100
    assert np.max(np.abs(trajectory.doppler(t[visible]))) < 40e3
    assert np.max(np.abs(trajectory.doppler_rate(t[visible]))) < 600.0


def test_orbit_derivatives_match_phase():
    print("scenario: Doppler and rate are the derivatives of the carrier phase")
    receiver = Receiver(-10.0, 100.0)
    orbit = overhead_orbit(receiver, 900e3, 80.0, 300.0, 3.0)
    trajectory = OrbitTrajectory(orbit, receiver, 1.55e9)
    t = np.array([299.9, 300.0, 300.1])
    phase = trajectory.phase(t)
    assert abs((phase[2] - phase[0]) / 0.2 - trajectory.doppler(300.0)) < 0.01
    assert abs((phase[2] - 2 * phase[1] + phase[0]) / 0.01 - trajectory.doppler_rate(300.0)) < 0.5


def test_linear_trajectory_code_doppler():
    print("scenario: linear Doppler with consistent delay")
    trajectory = LinearTrajectory(1.6e9, 30000.0, -400.0)
    dt = 1e-3
    delay_rate = (trajectory.delay(dt) - trajectory.delay(-dt)) / (2 * dt)
    assert abs(delay_rate + 30000.0 / 1.6e9) < 1e-12


def test_stream_words_round_trip():
    print("scenario: 12-bit saturation and AXI4-Stream packing")
    wave = np.array([5000 + 0j, -5000 - 3000j, 12.4 - 7.6j, -0.5 + 2047.4j])
    i, q = quantize(wave)
    assert list(i) == [2047, -2048, 12, 0] and list(q) == [0, -2048, -8, 2047]
    words = pack_stream(i, q)
    assert words[1] == 0x08000800
    back_i, back_q = unpack_stream(words)
    assert list(back_i) == list(i) and list(back_q) == list(q)
