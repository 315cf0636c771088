# Tracking bank arithmetic

from dataclasses import replace

from ctr_model.constants import hz_to_freq_word
from ctr_model.record import Record
from ctr_model.tracking import (C_DOPPLER, Prediction, carrier_constant, doppler_mhz, plan_window, propagate,
                                time_reached)
from ctr_model.regs import PERIOD_MAX, ChannelConfig


def test_propagate_zero_step_keeps_state():
    print("tracking: a step of zero leaves the state alone")
    state = Prediction(T=123456789, F=-5 << 40, W=77777, J=-12)
    assert propagate(state, 0, carrier_constant(1_600_000_000)) == state


def test_carrier_aided_period():
    print("tracking: the period shrinks by the carrier advance times fs / fc")
    k_const = carrier_constant(1_600_000_000)
    doppler = 20000.0
    state = Prediction(T=64 * 1000, F=hz_to_freq_word(doppler) << 16, W=0, J=0)
    period = 30000
    moved = propagate(state, period, k_const)
    shortened = (64 * 1000 + 64 * period - moved.T) / 64
    expected = doppler * period / 28.125e6 * 28.125e6 / 1.6e9
    assert abs(shortened - expected) < 0.05
    assert moved.F == state.F


def test_rate_moves_frequency():
    print("tracking: the rate word advances the frequency over a period")
    state = Prediction(T=0, F=0, W=1 << 24, J=0)
    moved = propagate(state, 1000, carrier_constant(1_600_000_000))
    assert moved.F == ((1 << 24) * 1000) >> 16


def test_window_start_and_epoch_frequency():
    print("tracking: window start is the rounded prediction less half the offsets")
    cfg = ChannelConfig(decim=64, offsets=16, period=30000)
    state = Prediction(T=64 * 50000 + 40, F=1000 << 16, W=0, J=0)
    start, f_epoch, f_start = plan_window(state, cfg, 45000)
    assert start == 50001 - 8 * 64
    assert f_epoch == 1000 and f_start == 1000


def test_doppler_scale_and_modular_time():
    print("tracking: Doppler in mHz and modular time comparison")
    assert doppler_mhz(1) == (C_DOPPLER + (1 << 23)) >> 24
    assert abs(doppler_mhz(hz_to_freq_word(12345.678)) - 12345678) < 4
    assert time_reached(5, (1 << 48) - 3)
    assert not time_reached((1 << 48) - 3, 5)


def test_record_round_trip():
    print("tracking: record words pack and unpack")
    record = Record(channel=23, client=3, seq=0xDEADBEEF, toa=(1 << 54) - 5, lock_state=2, miss_reason=5,
                    doppler_mhz=-40000000, rate_mhz_s=-400000, phase=-(1 << 40), cn0=0xABCD, flags=0x1F,
                    misses=255)
    again = Record.from_words(record.words(), client=3)
    for name in ("channel", "seq", "toa", "lock_state", "miss_reason", "doppler_mhz", "rate_mhz_s", "phase",
                 "cn0", "flags", "misses"):
        assert getattr(again, name) == getattr(record, name), name
    assert record.words()[3] >> 48 == 0


def test_start_below_the_lead_gives_a_miss_record():
    print("tracking: a first window that cannot settle yields record 0 as a miss, the next window is 1")
    from ctr_model.constants import LOCK_PULL_IN, MISS_NOT_SETTLED
    from ctr_model.tracking import TrackingBank
    for margin, expected in ((0, 0), (-1, 1)):
        bank = TrackingBank()
        now = 1000
        cfg = ChannelConfig(decim=64, offsets=16, period=40000, start=now + 64 + 28 * 64 + margin)
        plan = bank.enable(0, cfg, 2, True, now)
        assert plan.seq == expected
        assert len(bank.unsettled) == expected
        if expected:
            record = bank.unsettled[0]
            assert (record.seq, record.miss_reason, record.lock_state, record.client) == (0, MISS_NOT_SETTLED,
                                                                                         LOCK_PULL_IN, 2)
            assert record.toa == 64 * cfg.start and record.flags == 0 and record.cn0 == 0


def test_rate_gain_shift_scales_the_exact_product():
    print("tracking: the rate and jerk shifts apply to the exact products before the right shifts")
    from ctr_model.correlator import CORR_OK
    from ctr_model.tracking import TrackingBank

    class Result:
        status = CORR_OK
        cn0 = 60 * 256
        toa = 64 * 100000
        resid_freq = -3
        angle = 0

    class Close:
        channel = 0
        client = 0
        seq = 0
        close_time = 120000
        nco_freq = nco_rate = nco_cycles = nco_phase = nco_sample_time = 0

    for shift, jerk_shift in ((0, 0), (4, 10), (7, 31)):
        bank = TrackingBank()
        cfg = ChannelConfig(decim=64, offsets=16, period=40000, start=100000, gain_rate=0x8001,
                            gain_rate_shift=shift, gain_jerk=201, gain_jerk_shift=jerk_shift, lock_threshold=0)
        bank.enable(0, cfg, 0, True, 1000)
        before = bank.channels[0].state
        bank.process(Result(), Close(), cfg, 0, False)
        product = -3 * 0x8001 * (1 << shift)
        after = bank.channels[0].state
        assert after.J == before.J + ((-3 * 201 * 1024) >> jerk_shift)
        # One propagation to the next window adds J to W
        assert after.W - after.J == before.W + (product >> 2)


def test_due_time_leaves_the_window_to_the_outstanding_one():
    print("tracking: with an idle engine the hand-off limit falls before the window after the outstanding one")
    from ctr_model.acquisition import job_cycles
    from ctr_model.constants import UPDATE_EPOCH, guard_rows
    from ctr_model.regs import MIN_OFFSETS, PERIOD_MIN
    smallest = None
    for combine in (True, False):
        for decim in range(64, 257, 8):
            guard = guard_rows(decim)
            for offsets in range(MIN_OFFSETS, 65, 6):
                for period in (PERIOD_MIN, 50_000, 100_000):
                    # First window that settles after the snapshot's window, then the one after it
                    settled = max(1, -(-((offsets + 275) * decim + UPDATE_EPOCH) // period))
                    start = (settled + 1) * period - (offsets // 2) * decim
                    snapshot_close = (319 + guard) * decim
                    due = snapshot_close + job_cycles(guard, combine) // 16 + decim + 32 * 4 + 128 * 4 + 32
                    margin = start - (due + UPDATE_EPOCH + 20 * decim)
                    smallest = margin if smallest is None else min(smallest, margin)
    assert smallest > 10_000


def test_propagation_saturates_frequency_and_rate():
    print("tracking: F and W stop at the ends of their ranges instead of wrapping")
    from ctr_model.tracking import Prediction, propagate
    top48, top32 = (1 << 47) - 1, (1 << 31) - 1
    state = propagate(Prediction(T=0, F=top48 - 5, W=top32 - 3, J=1000), 32768, 1 << 31)
    assert (state.F, state.W) == (top48, top32)
    state = propagate(Prediction(T=0, F=-top48, W=-top32, J=-1000), 32768, 1 << 31)
    assert (state.F, state.W) == (-top48 - 1, -top32 - 1)
    state = propagate(Prediction(T=0, F=5, W=top32, J=1000), 0, 1 << 31)
    assert (state.F, state.W) == (5, top32)


def test_measurement_saturates_every_correction():
    print("tracking: the rate and jerk corrections and the corrected words are limited")
    from ctr_model.correlator import CORR_OK
    from ctr_model.tracking import TrackingBank

    class Close:
        channel = 0
        client = 0
        seq = 0
        close_time = 120000
        nco_freq = nco_rate = nco_cycles = nco_phase = nco_sample_time = 0

    top32 = (1 << 31) - 1
    for ef in (3_000_000, -3_000_000):
        class Result:
            status = CORR_OK
            cn0 = 60 * 256
            toa = 64 * 100000
            resid_freq = ef
            angle = 0

        bank = TrackingBank()
        cfg = ChannelConfig(decim=64, offsets=16, period=40000, start=100000, gain_rate=0xFFFF, gain_rate_shift=7,
                            gain_jerk=255, gain_jerk_shift=0, gain_freq=0xFFFF, lock_threshold=0)
        bank.enable(0, cfg, 0, True, 1000)
        bank.process(Result(), Close(), cfg, 0, False)
        after = bank.channels[0].state
        limit = top32 if ef > 0 else -top32 - 1
        assert after.J == limit and after.W == limit


POLE_GAINS = {
    (32768, 0.5): dict(gain_freq=57344, gain_rate=36864, gain_rate_shift=3, gain_jerk=128, gain_jerk_shift=3),
    (32768, 0.9): dict(gain_freq=17760, gain_rate=14942, gain_rate_shift=0, gain_jerk=131, gain_jerk_shift=10),
    (281250, 0.9): dict(gain_freq=17760, gain_rate=1741, gain_rate_shift=0, gain_jerk=244, gain_jerk_shift=14),
    (PERIOD_MAX, 0.0): dict(gain_freq=65535, gain_rate=916, gain_rate_shift=0, gain_jerk=153, gain_jerk_shift=10),
}
SETTLE_PERIODS = {0.0: (3, 3), 0.5: (8, 7), 0.9: (25, 62)}


def step_residuals(period, gains, step, slope, windows):
    """Residuals of noiseless measurements after a frequency step or a rate step at window 0."""
    from ctr_model.tracking import correct, propagate
    cfg = ChannelConfig(period=period, **gains)
    state = Prediction(T=0, F=0, W=0, J=0)
    residuals = []
    for n in range(windows):
        truth = step + slope * n
        ef = truth - (state.F >> 16)
        residuals.append(ef)
        state = propagate(correct(state, 0, ef, cfg), period, 1 << 31)
    return residuals


def placed_gains(period, pole):
    """Register gains of the tracking chapter's pole placement."""
    freq = 1 - pole**3
    rate = 1.5 * (1 - pole) ** 2 * (1 + pole)
    jerk = (1 - pole) ** 3
    shift = next(k for k in range(8) if round(rate * 2 ** (34 - k) / period) <= 65535)
    jerk_shift = max(k for k in range(32) if round(jerk * 2 ** (22 + k) / period) <= 255)
    return dict(gain_freq=min(round(2**16 * freq), 65535), gain_rate=round(rate * 2 ** (34 - shift) / period),
                gain_rate_shift=shift, gain_jerk=round(jerk * 2 ** (22 + jerk_shift) / period),
                gain_jerk_shift=jerk_shift)


def test_example_gains_follow_the_placement():
    print("tracking: the example gains and those at PERIOD_MAX follow the pole placement formulas")
    for (period, pole), gains in POLE_GAINS.items():
        assert placed_gains(period, pole) == gains, (period, pole)


def test_pole_placement_settles_steps_as_specified():
    print("tracking: frequency and rate steps settle within the periods of the pole table")
    for (period, pole), gains in POLE_GAINS.items():
        settle_freq, settle_rate = SETTLE_PERIODS[pole]
        size = 100_000
        residuals = step_residuals(period, gains, size, 0, settle_freq + 60)
        late = max(abs(value) for value in residuals[settle_freq:])
        assert late < size / 16, (period, pole, "frequency", residuals[:settle_freq + 3])

        # Keep the rate word below its limit, which a slope of P / 2 words per period reaches
        slope = min(size, period // 8)
        residuals = step_residuals(period, gains, 0, slope, settle_rate + 60)
        late = max(abs(value) for value in residuals[settle_rate:])
        assert late < slope / 4, (period, pole, "rate", residuals[:settle_rate + 3])


def test_frequency_correction_saturates_at_the_range_end():
    print("tracking: a frequency correction past the end of F's range leaves F at the limit")
    from ctr_model.tracking import correct
    cfg = ChannelConfig(gain_freq=65535)
    top = (1 << 47) - 1
    assert correct(Prediction(T=0, F=top - 10, W=0, J=0), 0, 1000, cfg).F == top
    assert correct(Prediction(T=0, F=-top + 10, W=0, J=0), 0, -1000, cfg).F == -top - 1
    assert correct(Prediction(T=0, F=top - 10, W=0, J=0), 0, -1000, cfg).F == top - 10 - 1000 * 65535


class _Result:
    """A correlator result of a window that the tests below feed to the bank."""

    def __init__(self, status, cn0=60 * 256):
        self.status = status
        self.cn0 = cn0
        self.toa = 0
        self.resid_freq = 0
        self.angle = 0


class _Close:
    def __init__(self, window, close_time):
        self.channel = 0
        self.client = window.client
        self.seq = window.seq
        self.close_time = close_time
        self.nco_freq = self.nco_rate = self.nco_cycles = self.nco_phase = self.nco_sample_time = 0


def test_offered_window_settles_on_its_snapshot_start():
    print("tracking: a cold start tests window 0 on its snapshot start, G R before the window and OFFER_MARGIN "
          "after the epoch")
    from ctr_model.constants import MISS_ACQUIRING, guard_rows
    from ctr_model.tracking import OFFER_MARGIN, TrackingBank
    now = 1000
    for decim, offsets in ((64, 16), (256, 10)):
        guard = guard_rows(decim)
        lead = now + 64 + (20 + offsets // 2 + guard) * decim + OFFER_MARGIN
        for margin, expected in ((0, 0), (-1, 1)):
            bank = TrackingBank()
            cfg = ChannelConfig(decim=decim, offsets=offsets, period=100_000, start=lead + margin)
            plan = bank.enable(0, cfg, 1, False, now)
            assert plan.seq == expected and plan.offered
            assert time_reached(plan.start - guard * decim - 20 * decim, plan.epoch + OFFER_MARGIN)
            if expected:
                assert bank.unsettled[0].miss_reason == MISS_ACQUIRING

        # Warm starts keep the test on the window start, without the margin
        bank = TrackingBank()
        cfg = ChannelConfig(decim=decim, offsets=offsets, period=100_000, start=lead - guard * decim - OFFER_MARGIN)
        assert bank.enable(0, cfg, 1, True, now).seq == 0
        bank = TrackingBank()
        cfg = replace(cfg, start=cfg.start - 1)
        assert bank.enable(0, cfg, 1, True, now).seq == 1


def test_offered_window_after_a_result_keeps_the_epoch_for_the_snapshot():
    print("tracking: after a result an offered window starts its snapshot epoch OFFER_MARGIN after the update epoch")
    from ctr_model.constants import UPDATE_EPOCH, guard_rows
    from ctr_model.correlator import CORR_EMPTY
    from ctr_model.tracking import LEAD_STEP, OFFER_MARGIN, TrackingBank
    decim, offsets = 256, 10
    guard = guard_rows(decim)
    cfg = ChannelConfig(decim=decim, offsets=offsets, period=81_408, start=200_000)
    bank = TrackingBank()
    first = bank.enable(0, cfg, 1, False, 1000)
    assert first.seq == 0

    # Close the window so that the next grid window passes only the plain test
    next_start = first.start + cfg.period
    latest = next_start - UPDATE_EPOCH - 20 * decim - guard * decim - OFFER_MARGIN
    for close_time, expected in ((latest, 1), (latest + 1, 2)):
        bank = TrackingBank()
        window = bank.enable(0, cfg, 1, False, 1000)
        _, plan = bank.process(_Result(CORR_EMPTY), _Close(window, close_time), cfg, 1, False)
        assert plan.seq == expected and plan.offered, (close_time, plan.seq)
        snapshot_epoch = plan.start - guard * decim - 20 * decim
        assert time_reached(snapshot_epoch, plan.epoch + OFFER_MARGIN)
        assert plan.epoch == close_time + UPDATE_EPOCH + LEAD_STEP * (expected - 1)

    # A tracking window after a result needs no margin
    bank = TrackingBank()
    warm = replace(cfg, offsets=10)
    window = bank.enable(0, warm, 1, True, 1000)
    _, plan = bank.process(_Result(CORR_EMPTY), _Close(window, latest + guard * decim + OFFER_MARGIN), warm, 1,
                           False)
    assert plan.seq == 1 and not plan.offered


def test_result_epoch_moves_with_each_window_that_cannot_settle():
    print("tracking: after a result the update epoch moves by LEAD_STEP per window that cannot settle")
    from ctr_model.constants import MISS_NOT_SETTLED, UPDATE_EPOCH
    from ctr_model.correlator import CORR_OK
    from ctr_model.tracking import LEAD, LEAD_STEP, MAX_PASSES, TrackingBank
    now, period, decim, half = 5000, 32768, 64, 8

    # Start MAX_PASSES + behind periods in the past, so the marked window's result finds its grid behind
    for behind in (1, 40, MAX_PASSES - 1):
        for late, passes in ((0, behind), (1, behind + 1)):
            bank = TrackingBank()
            marked_start = now + LEAD + LEAD_STEP * MAX_PASSES + 20 * decim - 1
            cfg = ChannelConfig(decim=decim, offsets=16, period=period, lock_threshold=0,
                                start=marked_start + half * decim - MAX_PASSES * period)
            window = bank.enable(0, cfg, 0, True, now)
            assert window.seq == MAX_PASSES and window.unsettled

            # Close the marked window so that window MAX_PASSES + behind + 1 starts settle(R) after the moved epoch
            target = window.start + (behind + 1) * period
            close_time = target - 20 * decim - LEAD_STEP * behind - UPDATE_EPOCH + late
            record, plan = bank.process(_Result(CORR_OK), _Close(window, close_time), cfg, 0, False)
            assert record.miss_reason == MISS_NOT_SETTLED
            assert plan.seq == MAX_PASSES + 1 + passes and not plan.unsettled, (behind, late, plan.seq)
            assert plan.epoch == close_time + UPDATE_EPOCH + LEAD_STEP * passes
            assert len(bank.unsettled) == passes
            assert [item.seq for item in bank.unsettled] == list(range(MAX_PASSES + 1, MAX_PASSES + 1 + passes))
            assert all(item.miss_reason == MISS_NOT_SETTLED for item in bank.unsettled)

    # A grid still more than MAX_PASSES periods behind marks the window after the result again
    bank = TrackingBank()
    cfg = ChannelConfig(decim=decim, offsets=16, period=period, lock_threshold=0,
                        start=now - (2 * MAX_PASSES + 10) * period)
    window = bank.enable(0, cfg, 0, True, now)
    assert window.seq == MAX_PASSES and window.unsettled
    _, plan = bank.process(_Result(CORR_OK), _Close(window, now + 20_000), cfg, 0, False)
    assert plan.seq == 2 * MAX_PASSES + 1 and plan.unsettled
    assert plan.epoch == now + 20_000 + UPDATE_EPOCH + LEAD_STEP * MAX_PASSES
    assert bank.channels[0].win_unsettled


def test_epoch_step_covers_the_held_passes():
    print("tracking: the epoch moves 12,328 samples per tested window, more than 2,701 held passes take")
    from ctr_model.tracking import HOLD_MAX, LEAD, LEAD_STEP, TrackingBank
    assert (LEAD_STEP, HOLD_MAX) == (12_328, 2_701)
    now, period, decim, half = 5000, 32768, 64, 8

    # Window 1 starts settle(R) after the epoch moved once, at 5,000 + 64 + 12,328 + 1,280
    start = now + 64 + 12_328 + 1280 + half * decim - period
    bank = TrackingBank()
    plan = bank.enable(0, ChannelConfig(decim=decim, offsets=16, period=period, start=start), 0, True, now)
    assert (plan.seq, plan.epoch, plan.start) == (1, 17_392, 18_672)
    bank = TrackingBank()
    plan = bank.enable(0, ChannelConfig(decim=decim, offsets=16, period=period, start=start - 1), 0, True, now)
    assert (plan.seq, plan.epoch) == (2, 29_720)

    # With every window held HOLD_MAX times, the update still leaves 58 samples before its epoch
    for tested in (1, 2, 100, 255):
        leaves = 74 + 73 * (HOLD_MAX + 1) * tested
        assert 16 * (LEAD + LEAD_STEP * tested) - leaves >= 16 * 58


def test_start_epoch_moves_with_each_window_that_cannot_settle():
    print("tracking: the update epoch of a start moves by LEAD_STEP per window that cannot settle")
    from ctr_model.constants import MISS_NOT_SETTLED
    from ctr_model.correlator import CORR_OK
    from ctr_model.tracking import LEAD, LEAD_STEP, MAX_PASSES, TrackingBank
    now, period, decim, half = 5000, 32768, 64, 8
    for failing in (1, 54, 55, MAX_PASSES - 1):
        bank = TrackingBank()
        limit = now + LEAD + LEAD_STEP * failing + 20 * decim + half * decim
        cfg = ChannelConfig(decim=decim, offsets=16, period=period, start=limit - failing * period)
        plan = bank.enable(0, cfg, 0, True, now)
        assert plan.seq == failing and not plan.unsettled
        assert plan.epoch == now + LEAD + LEAD_STEP * failing
        assert len(bank.unsettled) == failing

        # The update of the opened window leaves before its epoch
        assert 74 + 73 * failing < 16 * (plan.epoch - now)

        # One sample less and the window fails as well
        bank = TrackingBank()
        cfg = ChannelConfig(decim=decim, offsets=16, period=period, start=limit - failing * period - 1)
        assert bank.enable(0, cfg, 0, True, now).seq == failing + 1

    # After MAX_PASSES the next window is opened, marked, and its result read as unsettled
    bank = TrackingBank()
    limit = now + LEAD + LEAD_STEP * MAX_PASSES + 20 * decim + half * decim
    cfg = ChannelConfig(decim=decim, offsets=16, period=period, start=limit - MAX_PASSES * period - 1,
                        lock_threshold=0)
    plan = bank.enable(0, cfg, 0, True, now)
    assert plan.seq == MAX_PASSES and plan.unsettled
    assert plan.epoch == now + LEAD + LEAD_STEP * MAX_PASSES
    record, _ = bank.process(_Result(CORR_OK), _Close(plan, plan.start + 20_000), cfg, 0, False)
    assert record.miss_reason == MISS_NOT_SETTLED and not record.flags & 1
    assert bank.channels[0].misses == 1

    # The next window is opened normally
    assert not bank.channels[0].win_unsettled


def test_handoff_search_ends_after_handoff_passes():
    print("tracking: a hand-off is accepted within HANDOFF_PASSES propagations and refused after them")
    from ctr_model.constants import UPDATE_EPOCH
    from ctr_model.tracking import HANDOFF_PASSES, TrackingBank
    period, decim = 32768, 64
    cfg = ChannelConfig(decim=decim, offsets=16, period=period, start=400_000_000)
    for periods, accepted in ((HANDOFF_PASSES - 1, True), (HANDOFF_PASSES, False)):
        bank = TrackingBank()
        window = bank.enable(0, cfg, 0, False, 1000)
        chan = bank.channels[0]
        outstanding = chan.state.T >> 6

        # The peak lies so many periods before the outstanding window, and window seq + 1 is the first after H
        toa = 64 * (outstanding - periods * period)
        handoff_time = outstanding + period - 8 * decim - UPDATE_EPOCH - 20 * decim - 100
        seq = bank.handoff(0, chan.generation, handoff_time, toa, 0, 0, cfg)
        assert (seq is not None) == accepted, periods
        if accepted:
            assert seq == window.seq + 1


def test_acquiring_propagation_holds_the_centre():
    print("tracking: a propagation that ends acquiring limits F to +-40 kHz after the saturation, others do not")
    from ctr_model.tracking import CENTRE_LIMIT
    assert CENTRE_LIMIT == (40_000 << 48) // 28_125_000
    k_const = carrier_constant(1_600_000_000)
    for sign in (1, -1):
        for offset in (-6, -5, 0, 1 << 40):
            # Step F by exactly 5 words, a rate of 5 << 16 over one sample
            state = Prediction(T=0, F=sign * (CENTRE_LIMIT + offset), W=sign * (5 << 16), J=0)
            free = propagate(state, 1, k_const)
            assert free.F == state.F + sign * 5
            held = sign * min(CENTRE_LIMIT, CENTRE_LIMIT + offset + 5)
            assert propagate(state, 1, k_const, acquiring=True) == replace(free, F=held)
        top = (1 << 47) - 1 if sign > 0 else -(1 << 47)
        assert propagate(Prediction(T=0, F=top, W=0, J=0), 0, k_const, acquiring=True).F == sign * CENTRE_LIMIT
        assert propagate(Prediction(T=0, F=top, W=0, J=0), 0, k_const).F == top


def test_lost_lock_centre_ramps_into_the_limit():
    print("tracking: after a loss of lock the search centre ramps with the rate centre and stops at +-40 kHz")
    from ctr_model.constants import LOCK_ACQUIRING, hz_per_s_to_rate_word
    from ctr_model.correlator import CORR_EMPTY
    from ctr_model.tracking import CENTRE_LIMIT, TrackingBank
    period = 2_812_500
    for sign in (1, -1):
        bank = TrackingBank()
        cfg = ChannelConfig(decim=64, offsets=16, period=period, start=100_000, miss_limit=1,
                            centre_freq=sign * hz_to_freq_word(35_000),
                            centre_rate=sign * hz_per_s_to_rate_word(20_000))
        window = bank.enable(0, cfg, 0, True, 1000)
        chan = bank.channels[0]

        # Lose lock on the first miss, then miss every acquiring window
        centres = []
        for _ in range(6):
            before = chan.state
            _, window = bank.process(_Result(CORR_EMPTY), _Close(window, window.start + 2000), cfg, 0, False)
            assert chan.lock == LOCK_ACQUIRING and window.offered and not window.unsettled
            free = propagate(before, period, bank.k_const)
            assert chan.state == replace(free, F=max(-CENTRE_LIMIT, min(CENTRE_LIMIT, free.F)))
            centres.append(chan.state.F)

            # Form the window's NCO frequency and centre from the held frequency
            start, f_epoch, f_start = plan_window(chan.state, cfg, window.epoch)
            assert (window.start, window.nco_freq, window.centre_freq) == (start, f_epoch, f_start)
            assert window.nco_rate == window.centre_rate == cfg.centre_rate
        assert [abs(value) < CENTRE_LIMIT for value in centres] == [True, True, False, False, False, False]
        assert centres[2:] == [sign * CENTRE_LIMIT] * 4

        # Report the held centre in the next acquiring record
        record, _ = bank.process(_Result(CORR_EMPTY), _Close(window, window.start + 2000), cfg, 0, False)
        assert record.doppler_mhz == doppler_mhz((sign * CENTRE_LIMIT) >> 16)


def test_cold_start_beyond_the_limit_is_searched_at_the_limit():
    print("tracking: a cold start or an acquiring retune with a centre beyond 40 kHz searches at the limit")
    from ctr_model.constants import LOCK_ACQUIRING, MISS_ACQUIRING, hz_per_s_to_rate_word
    from ctr_model.correlator import CORR_EMPTY
    from ctr_model.tracking import CENTRE_LIMIT, TrackingBank, wrap
    edge = CENTRE_LIMIT >> 16
    beyond = hz_to_freq_word(45_000)
    for word, held in ((edge, edge << 16), (edge + 1, CENTRE_LIMIT), (beyond, CENTRE_LIMIT),
                       ((1 << 31) - 1, CENTRE_LIMIT), (-edge, -edge << 16), (-edge - 1, -CENTRE_LIMIT),
                       (-beyond, -CENTRE_LIMIT), (-(1 << 31), -CENTRE_LIMIT)):
        cfg = ChannelConfig(decim=64, offsets=16, period=100_000, start=200_000, centre_freq=word)
        bank = TrackingBank()
        window = bank.enable(0, cfg, 1, False, 1000)
        assert bank.channels[0].state.F == held, word
        assert window.offered and window.centre_freq == window.nco_freq == wrap(held >> 16, 32)

        # Keep the centre of a warm start, which is not acquiring
        bank = TrackingBank()
        bank.enable(0, cfg, 1, True, 1000)
        assert bank.channels[0].state.F == word << 16

    # Hold the windows of a start that cannot settle, with the rate ramping outwards
    for sign in (1, -1):
        cfg = ChannelConfig(decim=64, offsets=16, period=100_000, start=100_000, centre_freq=sign * beyond,
                            centre_rate=sign * hz_per_s_to_rate_word(400))
        bank = TrackingBank()
        window = bank.enable(0, cfg, 1, False, 340_000)
        assert window.seq == 3 and len(bank.unsettled) == 3
        for record in bank.unsettled:
            assert record.miss_reason == MISS_ACQUIRING
            assert record.doppler_mhz == doppler_mhz((sign * CENTRE_LIMIT) >> 16)
        assert bank.channels[0].state.F == sign * CENTRE_LIMIT

        # Retune the acquiring channel beyond the limit on the other side
        retuned = replace(cfg, centre_freq=-sign * beyond, centre_rate=0)
        _, window = bank.process(_Result(CORR_EMPTY), _Close(window, window.start + 2000), retuned, 1, True)
        assert bank.channels[0].lock == LOCK_ACQUIRING and window.retuned
        assert bank.channels[0].state.F == -sign * CENTRE_LIMIT
        assert window.centre_freq == wrap((-sign * CENTRE_LIMIT) >> 16, 32)


def test_tracking_and_coasting_channels_pass_the_limit():
    print("tracking: tracking and coasting channels ramp past 40 kHz, and a loss of lock there takes the limit")
    from ctr_model.constants import LOCK_ACQUIRING, LOCK_COASTING, LOCK_PULL_IN, LOCK_TRACKING, hz_per_s_to_rate_word
    from ctr_model.correlator import CORR_EMPTY, CORR_OK
    from ctr_model.tracking import CENTRE_LIMIT, TrackingBank
    period = 2_812_500
    for sign in (1, -1):
        bank = TrackingBank()
        cfg = ChannelConfig(decim=64, offsets=16, period=period, start=100_000, miss_limit=0, lock_threshold=0,
                            centre_freq=sign * hz_to_freq_word(37_000),
                            centre_rate=sign * hz_per_s_to_rate_word(20_000))
        window = bank.enable(0, cfg, 0, True, 1000)
        chan = bank.channels[0]

        # Measure noiseless windows, then miss some, and follow the free propagation throughout
        steps = ((CORR_OK, LOCK_PULL_IN), (CORR_OK, LOCK_TRACKING), (CORR_OK, LOCK_TRACKING),
                 (CORR_EMPTY, LOCK_COASTING), (CORR_EMPTY, LOCK_COASTING))
        for status, lock in steps:
            before = chan.state
            result = _Result(status)
            result.toa = before.T
            _, window = bank.process(result, _Close(window, window.start + 2000), cfg, 0, False)
            assert chan.lock == lock and not window.offered
            assert chan.state == propagate(before, period, bank.k_const)
        assert sign * chan.state.F > CENTRE_LIMIT + (4_000 << 48) // 28_125_000
        assert chan.misses == 2

        # Lose lock beyond the limit, so the next centre comes back to it
        lost = replace(cfg, miss_limit=3)
        before = chan.state
        _, window = bank.process(_Result(CORR_EMPTY), _Close(window, window.start + 2000), lost, 0, False)
        assert chan.lock == LOCK_ACQUIRING and window.offered
        assert chan.state == replace(propagate(before, period, bank.k_const), F=sign * CENTRE_LIMIT)


def test_handoff_search_is_not_limited():
    print("tracking: a hand-off beyond 40 kHz keeps its frequency in the search and in the window it opens")
    from ctr_model.constants import LOCK_PULL_IN, UPDATE_EPOCH
    from ctr_model.correlator import CORR_EMPTY
    from ctr_model.tracking import CENTRE_LIMIT, TrackingBank
    period, decim = 32768, 64
    cfg = ChannelConfig(decim=decim, offsets=16, period=period, start=400_000_000)
    for sign in (1, -1):
        bank = TrackingBank()
        window = bank.enable(0, cfg, 0, False, 1000)
        chan = bank.channels[0]
        outstanding = chan.state.T >> 6
        toa = 64 * (outstanding - 3 * period)
        handoff_time = outstanding + period - 8 * decim - UPDATE_EPOCH - 20 * decim - 100
        freq = sign * hz_to_freq_word(45_000)
        assert bank.handoff(0, chan.generation, handoff_time, toa, freq, 0, cfg) == window.seq + 1
        assert chan.pending_handoff.F == freq << 16

        # Take the hand-off at the next window, in pull-in and unlimited
        _, window = bank.process(_Result(CORR_EMPTY), _Close(window, window.start + 2000), cfg, 0, False)
        assert chan.lock == LOCK_PULL_IN and window.handoff and not window.offered
        assert chan.state.F == freq << 16 and sign * chan.state.F > CENTRE_LIMIT
