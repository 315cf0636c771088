# Record queues and client rings

from dataclasses import dataclass, field

from .constants import NUM_CLIENTS, RECORD_QUEUE_DEPTH, UPDATE_EPOCH


class CaseHazard(Exception):
    """A case places two events so close that the outcome depends on cycle timing."""


@dataclass
class Ring:
    client: int
    base: int = 0
    size_log2: int = 4
    irq_threshold: int = 1
    enabled: bool = False
    stopped: bool = False
    head: int = 0
    tail: int = 0
    accepted: int = 0
    drops: int = 0
    errors: int = 0
    bursts: int = 0
    written: list = field(default_factory=list)

    @property
    def size(self):
        return 1 << self.size_log2

    def occupancy(self):
        return self.accepted - self.tail


@dataclass
class RingEvent:
    time: int
    client: int
    kind: str
    value: int = 0


class RingModel:
    """Drop, order and HEAD semantics of the four rings at sample resolution.

    Records are taken in emission order. A record's emission time is only known
    to lie between its window's close and the update epoch, so ring events of
    the same client inside that interval raise CaseHazard.
    """

    def __init__(self, bus_errors=()):
        self.rings = [Ring(client) for client in range(NUM_CLIENTS)]
        self.bus_errors = {(client, burst) for client, burst in bus_errors}
        self.log = []

    def apply(self, event):
        ring = self.rings[event.client]
        if event.kind == "enable":
            if event.value and not ring.enabled:
                ring.head = ring.tail = ring.accepted = 0
                ring.stopped = False
            ring.enabled = bool(event.value)
            return True
        if event.kind == "tail":
            if (event.value - ring.tail) % (1 << 32) > (ring.head - ring.tail) % (1 << 32):
                return False
            ring.tail = event.value
            return True
        if event.kind in ("base_lo", "base_hi", "size"):
            if ring.enabled:
                return False
            if event.kind == "base_lo":
                ring.base = (ring.base & ~0xFFFFFFFF) | (event.value & 0xFFFFFFE0)
            elif event.kind == "base_hi":
                ring.base = (ring.base & 0xFFFFFFFF) | (event.value & 0xFF) << 32
            else:
                ring.size_log2 = event.value
                ring.irq_threshold = min(ring.irq_threshold, ring.size)
            return True
        if event.kind == "threshold":
            if not 1 <= event.value <= ring.size:
                return False
            ring.irq_threshold = event.value
            return True
        raise ValueError(event.kind)

    def offer(self, record, group_size=1, group_position=0):
        """Queue one record from the tracking bank, or drop and count it."""
        ring = self.rings[record.client]
        if not ring.enabled or ring.stopped or ring.occupancy() >= ring.size:
            ring.drops += 1
            self.log.append(("drop", record))
            return False
        if group_position >= RECORD_QUEUE_DEPTH:
            ring.drops += 1
            self.log.append(("drop", record))
            return False

        burst = ring.bursts
        ring.bursts += 1
        index = ring.accepted % ring.size
        ring.accepted += 1
        if (record.client, burst) in self.bus_errors:
            if group_position + 1 < group_size:
                raise CaseHazard(f"bus error on client {record.client} burst {burst} with records behind it")
            ring.stopped = True
            ring.errors += 1
            ring.drops += 1
            self.log.append(("error", record))
            return False
        ring.head += 1
        ring.written.append((index, record))
        self.log.append(("write", record))
        return True


def run_rings(records, events, bus_errors=(), hazard_window=UPDATE_EPOCH):
    """Replay ring events and records in time order.

    records carry close_time, events are RingEvent. An event of a
    client between a record's close and its emission plus hazard_window is a
    hazard. Records closing in the same sample form one group.
    """
    model = RingModel(bus_errors)
    events = sorted(events, key=lambda item: item.time)
    records = sorted(records, key=lambda item: (item.close_time, item.channel))
    outcomes = {}

    # Check event spacing
    for record in records:
        for event in events:
            if event.client == record.client and record.close_time <= event.time <= record.close_time + hazard_window:
                raise CaseHazard(f"ring event {event.kind} of client {event.client} at {event.time} "
                                 f"meets record of channel {record.channel} closing at {record.close_time}")

    # Replay
    position = 0
    pending = list(events)
    while position < len(records):
        close = records[position].close_time
        while pending and pending[0].time <= close:
            event = pending.pop(0)
            outcomes[id(event)] = model.apply(event)
        group = [record for record in records[position:] if record.close_time == close]
        per_client = {}
        for record in group:
            slot = per_client.get(record.client, 0)
            size = sum(1 for other in group if other.client == record.client)
            model.offer(record, size, slot)
            per_client[record.client] = slot + 1
        position += len(group)
    for event in pending:
        outcomes[id(event)] = model.apply(event)
    return model, outcomes
