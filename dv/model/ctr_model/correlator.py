# Burst correlator, bit-exact

from dataclasses import dataclass
import math

import numpy as np

from .acquisition import reference

CORR_OK = 0
CORR_EDGE = 1
CORR_EMPTY = 2
CORR_ABORTED = 3
CORR_UNSETTLED = 4

ANGLE_W = 16
TOA_MASK = (1 << 54) - 1


def _round_half_up(x):
    return int(math.floor(x + 0.5))


ROTATION_COS = [_round_half_up(16384 * math.cos(2 * math.pi * q / 256)) for q in range(256)]
ROTATION_SIN = [_round_half_up(16384 * math.sin(2 * math.pi * q / 256)) for q in range(256)]
LOG2_TABLE = [_round_half_up(256 * math.log2(1 + m / 256)) for m in range(256)]


def cordic_steps(angle_w=ANGLE_W):
    steps = []
    for i in range(angle_w + 2):
        full = round(2**32 * math.atan(2.0**-i) / (2 * math.pi))
        steps.append((full + (1 << (27 - angle_w))) >> (28 - angle_w))
    return steps


CORDIC_STEPS = cordic_steps()


def cordic(x, y, angle_w=ANGLE_W):
    """Angle (2^-angle_w turn) and scaled magnitude of (x, y)."""
    x, y = int(x), int(y)
    turn = 1 << (angle_w + 4)
    z = 0
    if x < 0:
        x, y = -x, -y
        z = turn // 2
    for i, step in enumerate(CORDIC_STEPS if angle_w == ANGLE_W else cordic_steps(angle_w)):
        if y >= 0:
            x, y, z = x + (y >> i), y - (x >> i), z + step
        else:
            x, y, z = x - (y >> i), y + (x >> i), z - step
    z %= turn
    return ((z + 8) >> 4) % (1 << angle_w), x


def log2_fixed(x, frac_w=8):
    x = int(x)
    if x <= 0:
        return 0
    exponent = x.bit_length() - 1
    mantissa = (x >> (exponent - 8)) & 255 if exponent >= 8 else (x << (8 - exponent)) & 255
    return (exponent << frac_w) + (LOG2_TABLE[mantissa] >> (8 - frac_w))


def signed(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def scale_vector(x, y, width=30):
    """Shift a vector so that its longer component fills width bits, for the angle only."""
    bits = max(x.bit_length() if x >= 0 else (-x - 1).bit_length(),
               y.bit_length() if y >= 0 else (-y - 1).bit_length())
    top = width - 1
    if bits <= top:
        return x << (top - bits), y << (top - bits)
    return x >> (bits - top), y >> (bits - top)


@dataclass
class CorrResult:
    status: int
    peak_offset: int = 0
    toa: int = 0
    resid_freq: int = 0
    angle: int = 0
    cn0: int = 0
    power: object = None


def rotate(i, q, rotation_bin):
    if rotation_bin == 0:
        return i, q
    local = np.arange(len(i))
    phase = (rotation_bin * local) % 256
    c = np.array(ROTATION_COS)[phase]
    s = np.array(ROTATION_SIN)[phase]
    rot_i = np.clip((i * c + q * s + 8192) >> 14, -32768, 32767)
    rot_q = np.clip((q * c - i * s + 8192) >> 14, -32768, 32767)
    return rot_i, rot_q


def correlate(win_i, win_q, first_time, preamble, preamble_len, decim, offsets, first_row=0, rotation_bin=0,
              aborted=False, empty=False, unsettled=False):
    """One correlator job on the window samples (index 0 is window sample 0)."""
    if aborted:
        return CorrResult(CORR_ABORTED)
    if empty:
        return CorrResult(CORR_EMPTY)
    if unsettled:
        return CorrResult(CORR_UNSETTLED)

    count = min(max(offsets, 1), 64)
    length = min(max(preamble_len, 1), 64)
    refs = 4 * length
    decim = int(decim)
    row_base = first_row & ~1
    odd = first_row & 1
    words = (first_row + count + 254) // 2 - first_row // 2 + 1

    # Load and rotate
    local_i = np.zeros(2 * words, dtype=np.int64)
    local_q = np.zeros(2 * words, dtype=np.int64)
    avail = max(0, min(2 * words, len(win_i) - row_base))
    local_i[:avail] = np.asarray(win_i[row_base:row_base + avail], dtype=np.int64)
    local_q[:avail] = np.asarray(win_q[row_base:row_base + avail], dtype=np.int64)
    local_i, local_q = rotate(local_i, local_q, rotation_bin)

    # Correlate every offset
    ref = reference(preamble, length)
    index = odd + np.arange(count)[:, None] + np.arange(256)[None, :]
    seg_i = (local_i[index] * ref).reshape(count, 16, 16).sum(axis=2)
    seg_q = (local_q[index] * ref).reshape(count, 16, 16).sum(axis=2)
    sum_i = seg_i.sum(axis=1)
    sum_q = seg_q.sum(axis=1)
    power = sum_i * sum_i + sum_q * sum_q
    peak = int(np.argmax(power))

    # Phase vector over all segment pairs, weighted by their distance
    si = [int(v) for v in seg_i[peak]]
    sq = [int(v) for v in seg_q[peak]]
    d_i = d_q = 0
    for j in range(1, 16):
        run_i = sum((j - i) * si[i] for i in range(j))
        run_q = sum((j - i) * sq[i] for i in range(j))
        d_i += run_i * si[j] + run_q * sq[j]
        d_q += run_i * sq[j] - run_q * si[j]

    # Magnitudes and angles
    below, above = max(peak - 1, 0), min(peak + 1, count - 1)
    _, mag_below = cordic(sum_i[below], sum_q[below])
    u, mag_peak = cordic(sum_i[peak], sum_q[peak])
    _, mag_above = cordic(sum_i[above], sum_q[above])
    v, _ = cordic(*scale_vector(d_i, d_q))
    v_signed = signed(v, 16)

    # Interpolate
    edge = peak == 0 or peak == count - 1
    low = min(mag_below, mag_above)
    den = mag_peak - low
    fraction = 0
    if not edge and den > 0:
        step = min((abs(mag_above - mag_below) * 32 * decim + den // 2) // den, 32 * decim)
        fraction = step if mag_above >= mag_below else -step
    toa = (64 * int(first_time) + 64 * decim * (first_row + peak) + fraction) & TOA_MASK

    # Residual frequency, v_s spanning N / 2 samples
    bin_signed = signed(rotation_bin, 8)
    freq = 8 * v_signed + 4096 * length * bin_signed
    span = length * decim
    magnitude = (abs(freq) * 4096 + span // 2) // span
    resid = magnitude if freq >= 0 else -magnitude

    # Carrier angle, moved back by v_s (N - 1) / N
    tail = (abs(v_signed) + 2 * length) // (4 * length)
    if v_signed < 0:
        tail = -tail
    angle = (u + 256 * ((rotation_bin * (odd + peak)) % 256) - v_signed + tail
             + ((resid * fraction + (1 << 21)) >> 22)) % (1 << 16)

    # C/N0
    far = np.abs(np.arange(count) - peak) >= 5
    noise = int(power[far].sum())
    others = int(far.sum())
    if noise == 0:
        cn0 = 0
    else:
        delta = (log2_fixed(int(power[peak])) + log2_fixed(others) - log2_fixed(noise)
                 - log2_fixed(refs) - log2_fixed(decim))
        cn0 = min(max(((delta * 12330 + 2048) >> 12) + 19070, 0), 65535)

    return CorrResult(CORR_EDGE if edge else CORR_OK, peak, toa, resid, angle, cn0, power)
