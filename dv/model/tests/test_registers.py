# Register refusals

import numpy as np

from ctr_model import regs
from ctr_model.fixed import ChipModel


def model():
    zeros = np.zeros(50000, dtype=np.int64)
    return ChipModel(zeros, zeros)


def test_management_page_needs_privilege():
    print("registers: management writes need PPROT[0] and a legal value")
    chip = model()
    assert chip.apb_write(0, regs.CARRIER_FREQ, 1_550_000_000, 0) is False
    assert chip.apb_write(0, regs.CARRIER_FREQ, 1_550_000_000, 1) is True
    assert chip.apb_write(0, regs.CARRIER_FREQ, 1_450_000_000, 1) is False
    assert chip.apb_write(0, regs.weight(2), 9, 1) is False
    assert chip.apb_write(0, regs.buf_quota(1), 3, 1) is False
    assert chip.apb_write(0, regs.slot_quota(0), 7, 1) is False
    assert chip.apb_write(0, regs.ID, 0, 1) is False
    assert chip.apb_write(0, 0x300, 0, 1) is False
    assert chip.apb_write(0, 0x5000, 0, 1) is False
    assert chip.apb_read(0, regs.ID, 0) is None
    assert chip.apb_read(0, regs.ID, 1) == (regs.ID_VALUE, 0xFFFFFFFF)


def test_channel_window_fence_and_ranges():
    print("registers: channel windows of other clients and out-of-range values are refused")
    chip = model()
    assert chip.apb_write(0, regs.owner(5), 2, 1) is True
    assert chip.apb_write(0, regs.channel_reg(1, 5, regs.CH_PERIOD), 40000, 0) is False
    assert chip.apb_write(0, regs.channel_reg(2, 5, regs.CH_PERIOD), 40000, 0) is True
    assert chip.apb_write(0, regs.channel_reg(2, 5, regs.CH_PERIOD), 32767, 0) is False
    assert chip.apb_write(0, regs.channel_reg(2, 5, regs.CH_PERIOD), 32768, 0) is True
    assert chip.apb_write(0, regs.channel_reg(2, 5, regs.CH_FORMAT), 0x09004020, 0) is False
    assert chip.apb_write(0, regs.channel_reg(2, 5, regs.CH_FORMAT), 0x0A004020, 0) is True
    assert chip.shadow[5].period == 32768 and chip.shadow[5].offsets == 10
    assert chip.apb_write(0, regs.channel_reg(2, 5, regs.CH_FORMAT), 0x40004010, 0) is False
    assert chip.apb_write(0, regs.channel_reg(2, 5, regs.CH_FORMAT), 0x02004020, 0) is False
    assert chip.apb_write(0, regs.channel_reg(2, 5, regs.CH_LOCK), 0x1E00, 0) is False
    assert chip.apb_write(0, regs.channel_reg(2, 5, regs.CH_ACQ), 0x03211104, 0) is True
    assert chip.apb_write(0, regs.channel_reg(2, 5, regs.CH_STATUS), 0, 0) is False
    assert chip.apb_write(0, regs.client_page(2) + regs.RING_HEAD, 0, 0) is False
    assert chip.apb_read(0, regs.channel_reg(1, 5, regs.CH_STATUS), 0) is None


def test_reduced_build_refuses_multi_burst_jobs():
    print("registers: without the combine a job has one burst")
    zeros = np.zeros(1000, dtype=np.int64)
    chip = ChipModel(zeros, zeros, combine=False, carrier_phase=False)
    assert chip.apb_write(0, regs.channel_reg(0, 0, regs.CH_ACQ), 0x03210102, 0) is False
    assert chip.apb_write(0, regs.channel_reg(0, 0, regs.CH_ACQ), 0x03210101, 0) is True
    assert chip.apb_write(0, regs.buf_quota(0), 2, 1) is True
    assert chip.apb_read(0, regs.FEATURES, 1)[0] & 3 == 0


def test_rate_gain_shift_field():
    print("registers: GAIN_RATE[18:16] holds the rate gain shift")
    chip = model()
    assert chip.apb_write(0, regs.channel_reg(0, 3, regs.CH_GAIN_RATE), 0x0007_1234, 0) is True
    assert (chip.shadow[3].gain_rate, chip.shadow[3].gain_rate_shift) == (0x1234, 7)
    cfg = regs.ChannelConfig(gain_rate=0x800, gain_rate_shift=5)
    assert dict(cfg.register_values())[regs.CH_GAIN_RATE] == 0x8055_0800


def test_jerk_gain_fields():
    print("registers: GAIN_RATE[23:19] and [31:24] hold the jerk shift and gain, reset 0x80501000")
    chip = model()
    assert dict(regs.ChannelConfig().register_values())[regs.CH_GAIN_RATE] == 0x8050_1000
    assert chip.apb_write(0, regs.channel_reg(0, 3, regs.CH_GAIN_RATE), 0xFFF8_4321, 0) is True
    shadow = chip.shadow[3]
    assert (shadow.gain_rate, shadow.gain_rate_shift, shadow.gain_jerk_shift, shadow.gain_jerk) == (0x4321, 0, 31, 255)
    cfg = regs.ChannelConfig(gain_rate=14_942, gain_rate_shift=0, gain_jerk=131, gain_jerk_shift=10)
    assert dict(cfg.register_values())[regs.CH_GAIN_RATE] == 131 << 24 | 10 << 19 | 14_942


def test_period_ends_at_period_max():
    print("registers: PERIOD takes PERIOD_MIN to PERIOD_MAX and refuses the rest")
    chip = model()
    window = regs.channel_reg(0, 7, regs.CH_PERIOD)
    assert chip.apb_write(0, window, regs.PERIOD_MAX, 0) is True
    assert chip.shadow[7].period == 28_124_000
    for value in (regs.PERIOD_MAX + 1, (1 << 31) - 1, 0xFFFF_FFFF, regs.PERIOD_MIN - 1, 0):
        assert chip.apb_write(0, window, value, 0) is False, value
    assert chip.shadow[7].period == regs.PERIOD_MAX


def test_cfar_reference_log2_ends_at_six():
    print("registers: ACQ refuses a CFAR reference log2 above 6 and keeps the shadow")
    chip = model()
    window = regs.channel_reg(0, 2, regs.CH_ACQ)
    assert chip.apb_write(0, window, 0x06210101, 0) is True
    assert chip.shadow[2].cfar_ref_log2 == 6
    assert chip.apb_write(0, window, 0x07210101, 0) is False
    assert chip.shadow[2].cfar_ref_log2 == 6
    assert chip.apb_write(0, window, 0x00710101, 0) is True
    assert (chip.shadow[2].cfar_guard, chip.shadow[2].cfar_ref_log2) == (7, 0)


def test_irq_threshold_within_ring_size():
    print("registers: IRQ_THRESHOLD takes 1 to the ring size, and a smaller ring clamps it")
    from ctr_model.dma import RingEvent, RingModel
    chip = model()
    event = chip.apb_write(0, regs.client_page(1) + regs.IRQ_THRESHOLD, 16, 0)
    assert isinstance(event, RingEvent) and event.kind == "threshold"
    rings = RingModel()
    assert rings.apply(RingEvent(0, 1, "threshold", 0)) is False
    assert rings.apply(RingEvent(0, 1, "threshold", 17)) is False
    assert rings.apply(RingEvent(0, 1, "threshold", 16)) is True
    assert rings.apply(RingEvent(0, 1, "size", 8)) is True
    assert rings.apply(RingEvent(0, 1, "threshold", 256)) is True
    assert rings.apply(RingEvent(0, 1, "size", 5)) is True
    assert rings.rings[1].irq_threshold == 32
    assert rings.rings[0].irq_threshold == 1


def test_offer_skips_reads_the_count_of_its_own_client():
    print("registers: OFFER_SKIPS gives the client's skipped offers, clear of the offers before the read")
    import pytest
    from ctr_model.dma import CaseHazard
    chip = model()
    chip.skips = [3, 0x1_0005, 0, 0]
    chip.offer_times[1].append(10_000)
    assert chip.apb_read(30_000, regs.client_page(0) + regs.OFFER_SKIPS, 0) == (3, 0xFFFFFFFF)
    assert chip.apb_read(30_000, regs.client_page(1) + regs.OFFER_SKIPS, 0) == (5, 0xFFFFFFFF)
    with pytest.raises(CaseHazard):
        chip.apb_read(12_000, regs.client_page(1) + regs.OFFER_SKIPS, 0)
    assert chip.apb_write(0, regs.client_page(1) + regs.OFFER_SKIPS, 0, 0) is False


def test_offer_meeting_an_open_older_collection_waits():
    print("registers: an offer skipped for an older collection's open capture counts and makes its channel wait")
    from ctr_model.fixed import AcqJob
    from ctr_model.tracking import WindowPlan
    chip = model()
    chip.bank.channels[6].generation = 3
    chip.jobs[6] = AcqJob(channel=6, client=0, generation=2, bursts=1, buffers=[24], slot=24, capture_open=True)
    plan = WindowPlan(seq=5, start=40_000, epoch=30_000, length=271, kind=1, nco_freq=0, nco_rate=0, decim=64,
                      centre_freq=0, centre_rate=0, offered=True, cfg=regs.ChannelConfig(), client=0, generation=3)
    chip._offer(20_000, 6, plan)
    assert chip.skips[0] == 1 and chip.waiting[0] == [(6, 3)]
    assert chip.jobs[6].generation == 2


def _held_plan(seq, start, generation):
    from ctr_model.tracking import WindowPlan
    return WindowPlan(seq=seq, start=start, epoch=start - 5_000, length=271, kind=1, nco_freq=0, nco_rate=0,
                      decim=64, centre_freq=0, centre_rate=0, offered=True, cfg=regs.ChannelConfig(), client=0,
                      generation=generation)


def _open_collection(chip, bursts):
    from ctr_model.fixed import AcqJob
    chip.bank.channels[6].generation = 2
    job = AcqJob(channel=6, client=0, generation=2, bursts=bursts, buffers=list(range(24, 24 + bursts)), slot=24)
    chip.jobs[6] = job
    chip.slot_client[24] = 0
    chip._capture(1_000, job, _held_plan(0, 20_000, 2))
    return job


def _close_snapshot(chip, slot, aborted=False):
    window, _ = chip.snapshots[slot]
    window.close.aborted = aborted
    window.close_time = window.close.close_time = window.close.start + 25_000
    chip._snapshot_closed(slot)


def test_offer_during_an_open_capture_is_held_and_continues_the_collection():
    print("registers: the next offer of a collection is held while its capture is open and captured at the close")
    chip = model()
    job = _open_collection(chip, 4)
    chip._offer(30_000, 6, _held_plan(1, 52_768, 2))
    assert chip.skips[0] == 0 and chip.held[24][1].seq == 1 and len(chip.captures) == 1

    # The close keeps burst 0 and the held offer captures burst 1 from the next window
    _close_snapshot(chip, 24)
    assert job.burst == 1 and 24 not in chip.held
    assert [item[2:4] for item in chip.captures] == [(0, 0), (1, 1)]
    assert chip.skips[0] == 0

    # An aborted close leaves the held offer to capture the same burst again
    chip._offer(60_000, 6, _held_plan(2, 85_536, 2))
    _close_snapshot(chip, 24, aborted=True)
    assert job.burst == 1 and chip.captures[-1][2:4] == (2, 1)


def test_held_offer_after_the_last_burst_or_a_generation_change_is_ignored():
    print("registers: a held offer is ignored once its collection is queued or its generation is old")
    chip = model()
    job = _open_collection(chip, 1)
    chip._offer(30_000, 6, _held_plan(1, 52_768, 2))
    _close_snapshot(chip, 24)
    assert job.state == "queued" and len(chip.captures) == 1 and chip.skips[0] == 0

    chip = model()
    job = _open_collection(chip, 4)
    chip._offer(30_000, 6, _held_plan(1, 52_768, 2))
    chip.bank.channels[6].generation = 3
    _close_snapshot(chip, 24)
    assert len(chip.captures) == 1 and chip.skips[0] == 0


def test_second_offer_while_one_is_held_skips_the_older():
    print("registers: a second offer of a collection replaces the held one, which is skipped and counted")
    chip = model()
    _open_collection(chip, 4)
    chip._offer(30_000, 6, _held_plan(1, 52_768, 2))
    chip._offer(40_000, 6, _held_plan(2, 85_536, 2))
    assert chip.skips[0] == 1 and chip.held[24][1].seq == 2
    _close_snapshot(chip, 24)
    assert chip.captures[-1][2:4] == (2, 1)
