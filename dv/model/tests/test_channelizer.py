# Channelizer against a sample-by-sample reference

import numpy as np

from ctr_model.channelizer import FIR_TAPS, SINE_TABLE, NcoUpdate, Slot, gain_word, group_delay


def scalar_slot(x_i, x_q, updates, decim=64):
    """Plain loop over input samples, one step of the chapter per line."""
    cp, acc, rate = 0, 0, 0
    integ = [[0] * 4, [0] * 4]
    combs = [[0] * 4, [0] * 4]
    counter, index = 0, 0
    history = [[], []]
    outputs = []
    pending = list(updates)

    def table(p):
        quadrant, k = p >> 8, p & 255
        value = SINE_TABLE[256 - k] if quadrant & 1 else SINE_TABLE[k]
        return -int(value) if quadrant >= 2 else int(value)

    for t in range(len(x_i)):
        # Apply an update
        if pending and t >= pending[0].epoch:
            update = pending.pop(0)
            acc = (update.freq & 0xFFFFFFFF) << 32
            rate = update.rate
            if update.decim != decim:
                decim = update.decim
                integ = [[0] * 4, [0] * 4]
                combs = [[0] * 4, [0] * 4]
                counter, index = 0, 0
                history = [[], []]

        # Mix
        phase = cp & 0xFFFFFFFF
        p = ((phase + (1 << 21)) >> 22) & 1023
        s, c = table(p), table((p + 256) & 1023)
        xi, xq = int(x_i[t]), int(x_q[t])
        m = [(xi * c + xq * s + 4096) >> 13, (xq * c - xi * s + 4096) >> 13]
        f = acc >> 32
        f = f - (1 << 32) if f >= 1 << 31 else f
        latch = (phase, (cp >> 32) & 0xFFFFFFFF, f, rate)
        cp = (cp + f) & ((1 << 64) - 1)
        acc = (acc + rate) & ((1 << 64) - 1)

        # Integrate with the pipelined ordering
        for part in range(2):
            old = list(integ[part])
            integ[part] = [old[0] + m[part], old[1] + old[0], old[2] + old[1], old[3] + old[2]]

        # Decimate
        if counter == decim - 1:
            shift, gain = gain_word(decim)
            values = []
            for part in range(2):
                value = integ[part][3]
                for level in range(4):
                    value, combs[part][level] = value - combs[part][level], value
                value &= (1 << 48) - 1
                value = value - (1 << 48) if value >= 1 << 47 else value
                u = (value + (1 << (shift - 1))) >> shift
                v = max(-32768, min(32767, (u * gain + (1 << 13)) >> 14))
                history[part].insert(0, v)
                taps = sum(int(FIR_TAPS[k]) * history[part][k] for k in range(min(len(history[part]), 31)))
                values.append(max(-32768, min(32767, (taps + (1 << 13)) >> 14)))
            outputs.append((t, (t - group_delay(decim)) & ((1 << 48) - 1), values[0], values[1]) + latch + (index >= 33,))
            index += 1
        counter = (counter + 1) % decim
    return outputs


def test_slot_matches_reference():
    print("channelizer: vector slot against scalar loop")
    rng = np.random.default_rng(3)
    count = 40000
    n = np.arange(count)
    tone = 900 * np.exp(2j * np.pi * (0.0007 * n + 1e-9 * n * n))
    x_i = np.clip(np.round(tone.real + rng.normal(0, 200, count)), -2048, 2047).astype(np.int64)
    x_q = np.clip(np.round(tone.imag + rng.normal(0, 200, count)), -2048, 2047).astype(np.int64)
    updates = [NcoUpdate(1000, 84000, -123456, 64), NcoUpdate(17000, -5000, 999999, 100), NcoUpdate(30001, 7, 0, 100)]

    expected = scalar_slot(x_i, x_q, updates)
    slot = Slot()
    parts = []
    for update in updates:
        parts.append(slot.run(x_i, x_q, update.epoch - 300))
        slot.update(update)
    parts.append(slot.run(x_i, x_q, count))
    got = [item for part in parts for item in zip(part.sample_time, part.stamp, part.i, part.q, part.phase,
                                                   part.cycles, part.freq, part.rate, part.settled)]
    assert len(got) == len(expected)
    for mine, theirs in zip(got, expected):
        assert tuple(int(v) for v in mine) == tuple(int(v) for v in theirs), (mine, theirs)
    print(f"channelizer: {len(got)} outputs match")
