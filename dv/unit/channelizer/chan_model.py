#!/usr/bin/env python3
"""Channelizer reference model and stimulus writer for the unit testbench.

The model follows the channelizer chapter of the specification. It writes a
case folder with the stimulus the testbench drives and the outputs it must see.
"""

import argparse
import math
import pathlib
import random
import sys

TIME_MOD = 1 << 48
CIC_MOD = 1 << 48
SLOTS = 32
LANE_SLOTS = 16
DELIVERY_SAMPLES = 32
DELIVERY_CYCLES = 8
SETTLED_INDEX = 33
FIR_LEN = 31

SINE = [math.floor(32767 * math.sin(math.pi * k / 512) + 0.5) for k in range(257)]
HALF_TAPS = [-2, 7, -7, -6, 28, -35, -14, 118, -170, -65, 844, -2214, 3702, -3898, -726, 21260]
TAPS = HALF_TAPS + HALF_TAPS[-2::-1]


def signed(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


def sat16(value):
    return max(-32768, min(32767, value))


def time_reached(a, b):
    return ((a - b) % TIME_MOD) < (TIME_MOD >> 1)


def sine_at(p):
    q, k = p >> 8, p & 255
    if q == 0:
        return SINE[k]
    if q == 1:
        return SINE[256 - k]
    if q == 2:
        return -SINE[k]
    return -SINE[256 - k]


def gain_words(decim):
    power = decim**4
    exponent = (power - 1).bit_length()
    gain = (2 ** (14 + exponent) + power // 2) // power
    return exponent - 1, gain


def clamp_decim(decim):
    return max(64, min(256, decim))


class Slot:
    def __init__(self):
        self.phase = 0
        self.freq_acc = 0
        self.rate = 0
        self.cycles = 0
        self.decim = 64
        self.flush()

    def flush(self):
        self.count = 0
        self.integ = [[0] * 4 for _ in range(2)]
        self.delay = [[0] * 4 for _ in range(2)]
        self.history = [[], []]
        self.index = 0
        self.flushed_at = None


def run_segment(samples, updates, carrier_phase, cut):
    """Process one reset-to-reset segment.

    samples: list of (i, q); updates: list of dicts with frame, offset, port,
    slot, epoch, freq, rate, decim, in presentation order. cut: None, or the
    cycle offset after the last frame at which reset is asserted.
    Returns the delivered outputs of each lane in order.
    """
    slots = [Slot() for _ in range(SLOTS)]
    last = len(samples) - 1
    pending = [[] for _ in range(SLOTS)]
    for order, update in enumerate(updates):
        pending[update["slot"]].append((update["frame"], update["offset"], update["port"], order, update))
    for queue in pending:
        # The tracking port wins a same-cycle tie, so it sorts last
        queue.sort(key=lambda item: (item[0], item[1], -item[2], item[3]))
    consumed = [set() for _ in range(SLOTS)]
    flush_times = [[] for _ in range(SLOTS)]
    produced = []

    for t, (x_i, x_q) in enumerate(samples):
        for s, slot in enumerate(slots):
            lane_pos = s % LANE_SLOTS
            # Latest update visible when the slot reads its state for sample t
            latest = None
            for frame, offset, port, order, update in pending[s]:
                visible = frame < t or (frame == t and offset + 1 <= lane_pos)
                if visible:
                    latest = (frame, offset, port, order, update)
            flush = t == 0
            if latest is not None and latest[3] not in consumed[s]:
                update = latest[4]
                if time_reached(t, update["epoch"]):
                    consumed[s].add(latest[3])
                    slot.freq_acc = (update["freq"] & 0xFFFFFFFF) << 32
                    slot.rate = signed(update["rate"], 32)
                    decim = clamp_decim(update["decim"])
                    if decim != slot.decim:
                        slot.decim = decim
                        flush = True
            if flush:
                slot.flush()
                flush_times[s].append(t)

            # Mix
            p = ((slot.phase + (1 << 21)) >> 22) % 1024
            sin_v = sine_at(p)
            cos_v = sine_at((p + 256) % 1024)
            y_i = x_i * cos_v + x_q * sin_v
            y_q = x_q * cos_v - x_i * sin_v
            mix = [(y_i + (1 << 12)) >> 13, (y_q + (1 << 12)) >> 13]

            freq = signed(slot.freq_acc >> 32, 32)
            latch = (t, slot.phase, slot.cycles if carrier_phase else 0, freq, slot.rate)

            # Advance
            total = ((slot.cycles << 32) | slot.phase) + (freq % (1 << 64))
            total %= 1 << 64
            slot.phase = total & 0xFFFFFFFF
            slot.cycles = total >> 32
            slot.freq_acc = (slot.freq_acc + (slot.rate % (1 << 64))) % (1 << 64)

            # Integrate with old values
            for part in range(2):
                old = slot.integ[part]
                slot.integ[part] = [
                    (old[0] + mix[part]) % CIC_MOD,
                    (old[1] + old[0]) % CIC_MOD,
                    (old[2] + old[1]) % CIC_MOD,
                    (old[3] + old[2]) % CIC_MOD,
                ]

            decimate = slot.count == slot.decim - 1
            slot.count = 0 if decimate else slot.count + 1
            if not decimate:
                continue

            shift, gain = gain_words(slot.decim)
            out = []
            for part in range(2):
                words = [slot.integ[part][3]]
                for n in range(4):
                    words.append((words[n] - slot.delay[part][n]) % CIC_MOD)
                slot.delay[part] = words[:4]
                c4 = signed(words[4], 48)
                u = (c4 + (1 << (shift - 1))) >> shift
                v = sat16((u * gain + (1 << 13)) >> 14)
                slot.history[part].insert(0, v)
                del slot.history[part][FIR_LEN:]
                acc = sum(TAPS[k] * slot.history[part][k] for k in range(len(slot.history[part])))
                out.append(sat16((acc + (1 << 13)) >> 14))
            stamp = (t - (17 * slot.decim + 1)) % TIME_MOD
            produced.append(
                {
                    "t": t,
                    "slot": s,
                    "i": out[0],
                    "q": out[1],
                    "stamp": stamp,
                    "latch": latch,
                    "index": slot.index,
                }
            )
            slot.index += 1

    lanes = [[], []]
    for item in produced:
        s, t = item["slot"], item["t"]
        deliver = t + DELIVERY_SAMPLES
        if deliver > last:
            continue
        if cut is not None and deliver == last and DELIVERY_CYCLES + s % LANE_SLOTS > cut:
            continue
        flushed = any(t < f <= deliver for f in flush_times[s])
        item["settled"] = int(item["index"] >= SETTLED_INDEX and not flushed)
        lanes[s // LANE_SLOTS].append(item)
    for lane in lanes:
        lane.sort(key=lambda item: (item["t"], item["slot"]))
    return lanes


def tone(amplitude, freq_word, t, phase=0.0):
    angle = 2 * math.pi * (freq_word * t / 2**32) + phase
    return amplitude * math.cos(angle), amplitude * math.sin(angle)


def make_samples(rng, count, tones, noise):
    samples = []
    for t in range(count):
        acc_i = rng.gauss(0, noise)
        acc_q = rng.gauss(0, noise)
        for amplitude, freq_word, phase in tones:
            a, b = tone(amplitude, freq_word, t, phase)
            acc_i += a
            acc_q += b
        samples.append((max(-2048, min(2047, round(acc_i))), max(-2048, min(2047, round(acc_q)))))
    return samples


def update(frame, offset, slot, epoch, freq, rate, decim, port=None):
    if port is None:
        port = 0 if slot < 24 else 1
    return {
        "frame": frame,
        "offset": offset,
        "port": port,
        "slot": slot,
        "epoch": epoch % TIME_MOD,
        "freq": freq & 0xFFFFFFFF,
        "rate": rate & 0xFFFFFFFF,
        "decim": decim,
    }


def freq_word(hz_fraction):
    return round(hz_fraction * 2**32) & 0xFFFFFFFF


def case_directed(rng):
    """Exact epochs, a decimation change, two lanes and a long rate ramp."""
    count = 6200
    tones = [(900, freq_word(0.0123), 0.3), (700, freq_word(-0.2071), 1.1)]
    samples = make_samples(rng, count, tones, 20.0)
    ups = [
        # Slot 5 retunes onto the first tone at exactly sample 1000
        update(900, 3, 5, 1000, freq_word(0.0123), 0, 64),
        # Slot 20 on the other lane takes the second tone and a rate from sample 400
        update(10, 9, 20, 400, freq_word(-0.2071), -5_000_000, 64),
        # Slot 7 changes R, flushes and settles again
        update(1400, 0, 7, 1500, freq_word(0.0123), 0, 100),
        # Slot 26 on the acquisition port with R = 80, same cycle as a tracking update
        update(1400, 0, 26, 1600, freq_word(0.05), 2_000_000, 80),
        # Slot 3 gets an update that a newer one replaces before its epoch
        update(2000, 5, 3, 2600, freq_word(0.3), 0, 64),
        update(2100, 7, 3, 2500, freq_word(0.0123), 123456, 64),
        # Slot 12 gets an epoch already passed, presented in the frame cycle
        update(3000, 0, 12, 2990, freq_word(-0.1), 0, 64),
        # Slot 30 gets one presented late in its own frame
        update(3100, 13, 30, 3100, freq_word(0.11), 0, 72),
        # Slot 16 keeps R but retunes with a large rate over the rest of the run
        update(50, 2, 16, 60, freq_word(0.01), 40_000_000, 64),
        # Slot 0 takes an out-of-range decimation, clamped to 256
        update(200, 4, 0, 210, 0, 0, 300),
        # Slots 9 and 28 get a second update while the first is being applied
        update(3500, 2, 9, 3600, freq_word(0.02), 0, 64),
        update(3600, 10, 9, 3700, freq_word(0.0123), 0, 64),
        update(3500, 3, 28, 3600, freq_word(0.02), 0, 64),
        update(3600, 13, 28, 3650, freq_word(0.0123), 0, 64),
    ]
    return [{"samples": samples, "gaps": [0] * count, "lead": 5, "updates": ups, "cut": None}]


def random_segment(rng, count, cut):
    tones = [
        (rng.randint(100, 900), rng.getrandbits(32), rng.random() * 6.28) for _ in range(rng.randint(1, 3))
    ]
    samples = make_samples(rng, count, tones, rng.choice([1.0, 30.0, 300.0]))
    gaps = []
    for _ in range(count):
        roll = rng.random()
        if roll < 0.7:
            gaps.append(0)
        elif roll < 0.95:
            gaps.append(rng.randint(1, 40))
        else:
            gaps.append(rng.randint(40, 200))
    ups = []
    frame = rng.randint(0, 40)
    while frame < count - 50:
        slot = rng.randrange(SLOTS)
        port = 0 if slot < 24 else 1
        lead = rng.choice([1, 5, 50, 300, 0, -3])
        decim = rng.choice([64, 64, 64, 65, 91, 128, 200, 256, rng.randint(64, 256), rng.randint(0, 511)])
        freq = rng.getrandbits(32)
        if rng.random() < 0.5:
            freq = tones[0][1]
        rate = rng.getrandbits(32) if rng.random() < 0.3 else rng.randint(-1 << 20, 1 << 20)
        ups.append(update(frame, rng.randint(0, 15), slot, frame + lead, freq, rate, decim, port))
        if rng.random() < 0.2:
            other = rng.randrange(SLOTS)
            other_port = 1 - port
            if (other < 24) == (other_port == 0):
                ups.append(update(frame, ups[-1]["offset"], other, frame + rng.randint(1, 100),
                                  rng.getrandbits(32), rng.randint(-1000, 1000), 64, other_port))
        frame += rng.randint(20, 400)
    ups.sort(key=lambda u: (u["frame"], u["offset"], u["port"]))
    # One update a port a cycle
    seen = set()
    unique = []
    for u in ups:
        key = (u["frame"], u["offset"], u["port"])
        if key not in seen:
            seen.add(key)
            unique.append(u)
    return {"samples": samples, "gaps": gaps, "lead": rng.randint(0, 300), "updates": unique, "cut": cut}


def case_random(rng):
    """Random stream with gaps, random updates and a reset in mid-stream."""
    first = random_segment(rng, rng.randint(2500, 3500), rng.randint(2, 15))
    second = random_segment(rng, rng.randint(3000, 4500), None)
    return [first, second]


def case_long(rng):
    """Long run: rate words accumulate, the largest decimation settles."""
    count = 30000
    tones = [(1200, freq_word(0.031), 0.0)]
    samples = make_samples(rng, count, tones, 50.0)
    ups = [
        update(5, 1, 1, 20, freq_word(0.031), 0, 256),
        update(5, 2, 17, 20, freq_word(0.0305), 1 << 30, 64),
        update(6, 3, 2, 30, freq_word(-0.4), -(1 << 31), 128),
        update(6, 4, 25, 40, freq_word(0.25), 0x7FFFFFFF, 64),
        update(7, 5, 31, 50, freq_word(0.031), -12345, 181),
    ]
    return [{"samples": samples, "gaps": [0] * count, "lead": 0, "updates": ups, "cut": None}]


def case_gains(rng):
    """Every decimation from 64 to 256 once, 32 slots at a time."""
    decims = list(range(64, 257))
    round_samples = 320
    rounds = (len(decims) + SLOTS - 1) // SLOTS
    count = rounds * round_samples + 2 * DELIVERY_SAMPLES + 40
    tones = [(800, freq_word(0.004), 0.7), (500, freq_word(-0.013), 2.0)]
    samples = make_samples(rng, count, tones, 40.0)
    ups = []
    for index, decim in enumerate(decims):
        round_index, slot = divmod(index, SLOTS)
        base = 20 + round_index * round_samples

        # Present each port's updates in consecutive cycles of two frames
        port_index = slot if slot < 24 else slot - 24
        frame = base + port_index // LANE_SLOTS
        ups.append(update(frame, port_index % LANE_SLOTS, slot, base + 4, rng.getrandbits(32),
                          rng.randint(-1000, 1000), decim))
    return [{"samples": samples, "gaps": [0] * count, "lead": 0, "updates": ups, "cut": None}]


CASES = {"directed": case_directed, "random": case_random, "long": case_long, "gains": case_gains}


def write_case(folder, segments, carrier_phase):
    folder.mkdir(parents=True, exist_ok=True)
    expected = [[], []]
    with open(folder / "stream.txt", "w") as stream, open(folder / "updates.txt", "w") as upd:
        for seg_index, seg in enumerate(segments):
            processed = seg["samples"]
            cut = seg["cut"]
            stream.write(f"S {len(processed)} {seg['lead']} {-1 if cut is None else cut}\n")
            for (x_i, x_q), gap in zip(processed, seg["gaps"]):
                stream.write(f"{gap} {x_i & 0xFFF:03x} {x_q & 0xFFF:03x}\n")
            for u in sorted(seg["updates"], key=lambda u: (u["frame"], u["offset"], u["port"])):
                upd.write(
                    f"{seg_index} {u['frame']} {u['offset']} {u['port']} {u['slot']} "
                    f"{u['epoch']:012x} {u['freq']:08x} {u['rate']:08x} {u['decim']:03x}\n"
                )
            lanes = run_segment(processed, seg["updates"], carrier_phase, cut)
            for lane in range(2):
                for item in lanes[lane]:
                    t, phase, cycles, freq, rate = item["latch"]
                    expected[lane].append(
                        f"{seg_index} {item['slot']:02x} {item['i'] & 0xFFFF:04x} {item['q'] & 0xFFFF:04x} "
                        f"{item['stamp']:012x} {t:012x} {phase:08x} {cycles:08x} "
                        f"{freq & 0xFFFFFFFF:08x} {rate & 0xFFFFFFFF:08x} {item['settled']}"
                    )
    for lane in range(2):
        (folder / f"expected_lane{lane}.txt").write_text("\n".join(expected[lane]) + "\n")
    counts = [len(e) for e in expected]
    settled = sum(line.endswith(" 1") for e in expected for line in e)
    print(f"model: {folder.name}: {sum(len(s['samples']) for s in segments)} samples, "
          f"{len(segments)} segment(s), outputs per lane {counts}, settled outputs {settled}")


def self_check():
    """Spot checks of the arithmetic against closed forms."""
    assert SINE[256] == 32767 and SINE[0] == 0
    assert sum(TAPS) == 16384 and len(TAPS) == 31
    assert gain_words(64) == (23, 16384) and gain_words(256) == (31, 16384)
    # A DC input at 0 Hz settles to eight times its amplitude
    samples = [(1000, -500)] * 3000
    lanes = run_segment(samples, [], True, None)
    last = lanes[0][-1]
    assert last["settled"] == 1 and abs(last["i"] - 8000) <= 2 and abs(last["q"] + 4000) <= 2, last
    print("model: self-check passed")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--case", choices=sorted(CASES), required=False)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--carrier-phase", type=int, default=1)
    parser.add_argument("--out", type=pathlib.Path, default=None)
    parser.add_argument("--self-check", action="store_true")
    args = parser.parse_args()
    if args.self_check:
        self_check()
        return 0
    if args.case is None or args.out is None:
        parser.error("--case and --out are needed unless --self-check is given")
    rng = random.Random(args.seed)
    segments = CASES[args.case](rng)
    write_case(args.out, segments, bool(args.carrier_phase))
    return 0


if __name__ == "__main__":
    sys.exit(main())
