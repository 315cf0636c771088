# Floating-point model and bounds

import numpy as np

from ctr_model import floating
from ctr_model.accuracy import measure


def test_frequency_bound_scaling():
    print("floating: frequency bound falls as T^-1.5 and C/N0^-0.5")
    base = floating.crb_frequency(45.0, 1e-3)
    assert abs(floating.crb_frequency(45.0, 4e-3) / base - 0.125) < 1e-9
    assert abs(floating.crb_frequency(55.0, 1e-3) / base - 10 ** -0.5) < 1e-9


def test_timing_bound_of_a_band_limited_preamble():
    print("floating: timing bound of a 64-symbol preamble")
    timing, freq = floating.crb_for_preamble(50.0, 0x2B7E151628AED2A6, 64, 64)
    assert 1.0 < timing < 30.0
    assert 10.0 < freq < 500.0


def test_fixed_path_tracks_floating_path():
    print("floating: fixed-point and floating-point estimates agree at high C/N0")
    rows = measure(6, levels=(60.0,), seed=3, log=lambda *args: None)
    row = rows[0]
    assert row["kept"] == 6
    assert row["time_ratio"] < 1.25 and row["freq_ratio"] < 1.25
    assert row["fixed_time"] < 10.0 and row["fixed_freq"] < 200.0


def test_cic_response_gain():
    print("floating: CIC response has gain R^4")
    assert np.sum(floating.cic_response(64)) == 64**4
