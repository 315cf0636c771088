# Ring drops, order and bus errors

import pytest

from ctr_model.dma import CaseHazard, RingEvent, run_rings
from ctr_model.record import Record


def records(client, count, period=30000, first=20000, channel=0):
    return [Record(channel=channel, client=client, seq=k, close_time=first + k * period) for k in range(count)]


def test_full_ring_drops_only_its_client():
    print("dma: a full ring drops and counts its own records")
    events = [RingEvent(0, 0, "size", 4), RingEvent(0, 1, "size", 4),
              RingEvent(0, 0, "enable", 1), RingEvent(0, 1, "enable", 1)]
    model, _ = run_rings(records(0, 20) + records(1, 10, channel=1), events)
    assert model.rings[0].head == 16 and model.rings[0].drops == 4
    assert model.rings[1].head == 10 and model.rings[1].drops == 0
    assert [index for index, _ in model.rings[0].written] == list(range(16))


def test_tail_write_frees_space_and_is_checked():
    print("dma: tail writes move only between TAIL and HEAD")
    events = [RingEvent(0, 0, "enable", 1), RingEvent(20000 + 16 * 30000 + 10000, 0, "tail", 8),
              RingEvent(20000 + 17 * 30000 + 10000, 0, "tail", 40),
              RingEvent(20000 + 18 * 30000 + 10000, 0, "tail", 4)]
    model, outcomes = run_rings(records(0, 20), events)
    ring = model.rings[0]
    assert [outcomes[id(e)] for e in events[1:]] == [True, False, False]
    assert ring.head == 19 and ring.drops == 1
    assert [index for index, _ in ring.written][16:] == [0, 1, 2]


def test_bus_error_stops_ring_until_reenabled():
    print("dma: SLVERR stops the ring, counts the failed record, restart clears HEAD")
    events = [RingEvent(0, 0, "enable", 1), RingEvent(205000, 0, "enable", 0), RingEvent(215000, 0, "enable", 1)]
    model, _ = run_rings(records(0, 10), events, bus_errors=[(0, 2)])
    ring = model.rings[0]
    assert ring.errors == 1
    assert [record.seq for _, record in ring.written] == [0, 1, 7, 8, 9]
    assert [index for index, _ in ring.written] == [0, 1, 0, 1, 2]
    assert ring.head == 3 and ring.drops == 5


def test_event_near_a_record_is_a_hazard():
    print("dma: ring events inside a record's emission interval are refused")
    events = [RingEvent(0, 0, "enable", 1), RingEvent(20100, 0, "tail", 0)]
    with pytest.raises(CaseHazard):
        run_rings(records(0, 3), events)


def test_base_and_size_need_a_disabled_ring():
    print("dma: base and size writes are refused while the ring is enabled")
    events = [RingEvent(0, 2, "enable", 1), RingEvent(1, 2, "size", 6), RingEvent(2, 2, "base_lo", 0x1000)]
    _, outcomes = run_rings([], events)
    assert [outcomes[id(e)] for e in events] == [True, False, False]
