# Acquisition engine arithmetic

import numpy as np

from ctr_model.acquisition import (acquisition_map, bin_of, cfar_pass, combine_coefficients, combined_map, fft16,
                                   hypotheses_in_use, local_maxima, peak_list, reference)


def test_fft16_matches_dft():
    print("acquisition: 16-point structure against the DFT")
    rng = np.random.default_rng(1)
    re = rng.integers(-40000, 40000, (500, 16))
    im = rng.integers(-40000, 40000, (500, 16))
    out_re, out_im = fft16(re, im)
    exact = np.fft.fft(re + 1j * im, axis=-1)
    assert np.max(np.abs(out_re + 1j * out_im - exact)) < 8


def test_fft16_exact_without_twiddles():
    print("acquisition: a constant frame needs no rounding")
    re = np.full((1, 16), 3)
    im = np.full((1, 16), -5)
    out_re, out_im = fft16(re, im)
    assert out_re[0, 0] == 48 and out_im[0, 0] == -80
    assert not np.any(out_re[0, 1:]) and not np.any(out_im[0, 1:])


def test_bin_mapping():
    print("acquisition: coarse and fine indices to bins")
    assert bin_of(0, 0) == 0
    assert bin_of(0, 8) == 248
    assert bin_of(1, 7) == 23
    assert bin_of(15, 15) == 239
    assert sorted(bin_of(k, q) for k in range(16) for q in range(16)) == list(range(256))


def test_tone_lands_in_its_bin():
    print("acquisition: a wiped tone peaks in its bin")
    preamble, length = 0xC0AC29B7C97C50DD, 64
    ref = reference(preamble, length)
    for tone_bin in (0, 9, 100, 128, 131, 250):
        n = np.arange(392)
        wave = 1500 * np.exp(2j * np.pi * tone_bin * (n - 20) / 256)
        wave[20:276] *= ref
        wave[:20] = 0
        wave[276:] = 0
        cells = acquisition_map(np.round(wave.real).astype(int), np.round(wave.imag).astype(int),
                                preamble, length, 4)
        row, found = np.unravel_index(int(np.argmax(cells)), cells.shape)
        assert (row, found) == (16, tone_bin), (tone_bin, row, found)


def test_cfar_noise_mean_rounds_down():
    print("acquisition: CFAR noise mean is the floor of the reference average")
    cells = np.zeros((1, 256), dtype=np.int64)
    cells[0, 10] = 1000
    cells[0, 7] = 5
    cells[0, 13] = 2
    passed, noise = cfar_pass(cells, 2, 0, 4096)
    assert noise[0, 10] == (5 + 2) >> 1
    assert passed[0, 10]
    passed, _ = cfar_pass(cells, 2, 0, 4096 * 400)
    assert not passed[0, 10]


def test_local_maximum_ties():
    print("acquisition: plateau and wrap tie rules")
    cells = np.zeros((3, 256), dtype=np.int64)
    cells[1, 40] = cells[1, 41] = 9
    cells[1, 255] = cells[1, 0] = 7
    keep = local_maxima(cells)
    assert keep[1, 40] and not keep[1, 41]
    assert keep[1, 255] and not keep[1, 0]
    cells[0, 40] = 9
    keep = local_maxima(cells)
    assert keep[0, 40] and not keep[1, 40]


def test_peak_list_order_and_limit():
    print("acquisition: eight strongest, earlier first among equals")
    cells = np.ones((64, 256), dtype=np.int64)
    spots = [(3, 10, 50), (5, 20, 80), (7, 30, 50), (9, 40, 90), (11, 50, 60), (13, 60, 70), (15, 70, 50),
             (17, 80, 55), (19, 90, 50), (21, 100, 95)]
    for row, column, value in spots:
        cells[row, column] = value
    peaks = peak_list(cells, 2, 3, 4096 * 4)
    assert [p.value for p in peaks] == [95, 90, 80, 70, 60, 55, 50, 50]
    assert [(p.row, p.bin) for p in peaks[-2:]] == [(3, 10), (7, 30)]
    assert all(p.hypothesis == 8 for p in peaks)


def test_combine_coefficients():
    print("acquisition: row and rate steps over a one-second span")
    rows, rates, grids = combine_coefficients([0, 28_125_000], 64, 1_600_000_000)
    assert rows[1] == 0 and rates[1] == 0 and grids == [0, 0]
    assert abs(rows[0] / 65536 - 28.125e6**2 / (256 * 64**2 * 1.6e9)) < 1e-4
    assert abs(rates[0] / 2**24 - 50.0 * 256 * 64 / 28.125e6) < 1e-6
    assert hypotheses_in_use(17) == list(range(0, 17))
    assert hypotheses_in_use(4) == [6, 7, 8, 9]
    assert hypotheses_in_use(0) == [8]


def test_combine_follows_a_shifted_burst():
    print("acquisition: an earlier burst shifted by rows and bins adds to the last")
    guard, first_times = 36, [0, 20_000_000]
    rows, rates, _ = combine_coefficients(first_times, 64, 1_600_000_000)
    cells = np.zeros((64 + 2 * guard, 256), dtype=np.int64)
    last = cells.copy()
    target_row, target_bin, hypothesis = 30, 10, 16
    row_shift = (10 * rows[0] + (1 << 15)) >> 16
    bin_shift = min(max(-(((hypothesis - 8) * rates[0] + (1 << 23)) >> 24), -3), 3)
    assert row_shift != 0
    cells[target_row + row_shift + guard, (target_bin + bin_shift) % 256] = 1000
    last[target_row + guard, target_bin] = 1000
    total, winner, excluded = combined_map([cells, last], first_times, 64, guard, 1_600_000_000, 0, 17)
    assert total[target_row, target_bin] == 2000
    assert not excluded[target_row, target_bin]
    expected = [h for h in sorted(range(17), key=lambda h: (abs(h - 8), h))
                if min(max(-(((h - 8) * rates[0] + (1 << 23)) >> 24), -3), 3) == bin_shift][0]
    assert winner[target_row, target_bin] == expected


def test_doppler_limit_blocks_outer_bins():
    print("acquisition: bins beyond 40 kHz absolute are never detected")
    maps = [np.ones((64, 256), dtype=np.int64)]
    _, _, excluded = combined_map(maps, [0], 64, 0, 1_600_000_000, 0, 1)
    allowed = np.nonzero(~excluded[0])[0]
    assert set(allowed) == set(range(0, 24)) | set(range(233, 256))


def test_grid_offsets_shift_rows():
    print("acquisition: the grid difference of two snapshots moves the row, rounded once with the Doppler term")
    rows, _, grids = combine_coefficients([0, 1000], 64, 1_600_000_000, [0, 40])
    assert grids == [(40 * ((1 << 24) // 64)) >> 8, 0]
    _, _, grids = combine_coefficients([0, 1000], 64, 1_600_000_000, [40, 0])
    assert grids[0] == -40960

    # A burst on the centre trajectory, 40 samples earlier in the last snapshot's rows
    guard = 4
    first = np.zeros((64 + 2 * guard, 256), dtype=np.int64)
    last = first.copy()
    first[20 + guard, 5] = 700
    last[19 + guard, 5] = 900
    total, _, _ = combined_map([first, last], [0, 1000], 64, guard, 1_600_000_000, 0, 1, [0, 40])
    assert total[19, 5] == 1600
    total, _, _ = combined_map([first, last], [0, 1000], 64, guard, 1_600_000_000, 0, 1, [0, 20])
    assert total[19, 5] == 900 and total[20, 5] == 700

    # Offsets not below R are used as given
    _, _, grids = combine_coefficients([0, 1000], 64, 1_600_000_000, [0, 200])
    assert (grids[0] + (1 << 15)) >> 16 == 3


def test_grid_difference_can_push_a_burst_past_the_guard():
    print("acquisition: a row shift beyond G leaves the burst out and marks the cell partial")
    guard = 2
    first = np.full((64 + 2 * guard, 256), 50, dtype=np.int64)
    last = np.full((64 + 2 * guard, 256), 70, dtype=np.int64)

    # At R = 64 a grid difference of 63 samples and a Doppler term near half a row round to 2 or 3 rows
    span = 2_000_000
    rows, _, grids = combine_coefficients([0, span], 64, 1_600_000_000, [0, 63])
    shifts = (model_bins() * rows[0] + grids[0] + (1 << 15)) >> 16
    total, _, excluded = combined_map([first, last], [0, span], 64, guard, 1_600_000_000, 0, 1, [0, 63])
    inside = np.nonzero(np.abs(shifts) <= guard)[0]
    outside = np.nonzero(np.abs(shifts) > guard)[0]
    assert len(inside) and len(outside)
    assert np.all(total[:, inside] == 120) and np.all(total[:, outside] == 70)
    assert np.all(excluded[:, outside]) and not np.any(excluded[:, inside[(np.abs(inside - 128) > 110)]])


def model_bins():
    bins = np.arange(256)
    return np.where(bins < 128, bins, bins - 256)


def test_guard_covers_the_search_at_the_worst_point():
    print("acquisition: no bin inside the Doppler limit moves past the guard over 3 s at 1.5 GHz")
    from ctr_model.acquisition import DOPPLER_LIMIT, signed_bins
    from ctr_model.constants import guard_rows
    largest = {}
    for decim in range(64, 257):
        guard = guard_rows(decim)
        worst = 0
        for first_offset, last_offset in ((0, decim - 1), (decim - 1, 0)):
            first_times = [first_offset, 84_375_000 + last_offset]
            rows, _, grids = combine_coefficients(first_times, decim, 1_500_000_000, [first_offset, last_offset])
            signed = signed_bins()
            inside = 2 * np.abs(signed * (1 << 24)) <= DOPPLER_LIMIT * decim
            shifts = (signed * rows[0] + grids[0] + (1 << 15)) >> 16
            worst = max(worst, int(np.max(np.abs(shifts[inside]))))
        assert worst <= guard, f"R = {decim}: shift {worst} rows past guard {guard}"
        largest[decim] = worst
    assert (largest[64], largest[128], largest[256]) == (36, 18, 10)
    assert (guard_rows(64), guard_rows(128), guard_rows(256)) == (36, 19, 10)


def test_deficit_round_robin_shares_by_weight():
    print("acquisition: the engine queue's deficit round robin gives each client its weight's share")
    from ctr_model.fixed import ChipModel
    model = ChipModel(np.zeros(16, dtype=np.int64), np.zeros(16, dtype=np.int64))
    model.management.weights = [1, 2, 3, 4]
    present = {0, 1, 2, 3}
    charge, cycles = (64 + 72) * 256, 36_096
    served = [0] * 4
    for _ in range(2000):
        client, model.deficits = model._choose(present, model.deficits)
        model.last_served = client
        model.deficits[client] += charge - cycles - charge
        served[client] += 1
    shares = [count / sum(served) for count in served]
    assert all(abs(share - weight / 10) < 0.01 for share, weight in zip(shares, (1, 2, 3, 4))), shares
