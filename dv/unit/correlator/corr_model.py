"""Bit-exact model of the burst correlator and the shared arithmetic."""

import math

BUFFER_WORDS = 196
SEGMENTS = 16
SEGMENT_LEN = 16
MAX_OFFSETS = 64
NOISE_GAP = 5

CORR_OK = 0
CORR_EDGE = 1
CORR_EMPTY = 2
CORR_ABORTED = 3
CORR_UNSETTLED = 4

WIN_TRACK = 0
WIN_EMPTY = 1
WIN_SNAPSHOT = 2


def round_half_up(value):
    return math.floor(value + 0.5)


def to_signed(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


# Shared arithmetic

def cordic(x, y, angle_w=16):
    """Vectoring CORDIC: returns (angle, magnitude)."""
    z_w = angle_w + 4
    z_mask = (1 << z_w) - 1
    if x < 0:
        x, y, z = -x, -y, 1 << (z_w - 1)
    else:
        z = 0
    for i in range(angle_w + 2):
        big_t = round_half_up(math.atan(2.0 ** -i) / (2.0 * math.pi) * 2 ** 32)
        step = (big_t + (1 << (27 - angle_w))) >> (28 - angle_w)
        if y >= 0:
            x, y, z = x + (y >> i), y - (x >> i), (z + step) & z_mask
        else:
            x, y, z = x - (y >> i), y + (x >> i), (z - step) & z_mask
    return ((z + 8) >> 4) & ((1 << angle_w) - 1), x


def divide(numerator, denominator, n_w):
    if denominator == 0:
        return (1 << n_w) - 1
    return numerator // denominator


def log2_fixed(x, frac_w=8):
    if x == 0:
        return 0
    e = x.bit_length() - 1
    m = ((x << 8) >> e) & 0xFF
    f = round_half_up(256 * math.log2(1 + m / 256))
    return (e << frac_w) + (f >> (8 - frac_w))


# Correlator

def rotation_table(q):
    angle = 2 * math.pi * q / 256
    return (round_half_up(16384 * math.cos(angle)),
            round_half_up(16384 * math.sin(angle)))


def saturate16(value):
    return max(-32768, min(32767, value))


def settings(job):
    cfg = job["cfg"]
    offsets = min(max(cfg["offsets"], 1), MAX_OFFSETS)
    length = min(max(cfg["preamble_len"], 1), 64)
    return offsets, length, 4 * length, cfg["decim"]


def pass_status(job):
    if job["aborted"]:
        return CORR_ABORTED
    if job["kind"] == WIN_EMPTY:
        return CORR_EMPTY
    if job["unsettled"]:
        return CORR_UNSETTLED
    return None


def word_count(job):
    offsets, _, _, _ = settings(job)
    first_row = job["first_row"]
    return (first_row + offsets + 254) // 2 - first_row // 2 + 1


def load(job, memory):
    """Read and rotate the local samples, as (I, Q) pairs."""
    first_row = job["first_row"]
    k0 = first_row & ~1
    words = word_count(job)
    base = job["buffer"] * BUFFER_WORDS + k0 // 2
    b = job["bin"] if job["verify"] else 0
    local = []
    saturated = 0
    for i in range(words):
        word = memory[base + i]
        for half in range(2):
            raw = (word >> (32 * half)) & 0xFFFFFFFF
            sample_i = to_signed(raw & 0xFFFF, 16)
            sample_q = to_signed(raw >> 16, 16)
            q = (b * len(local)) % 256
            c, s = rotation_table(q)
            wide_i = (sample_i * c + sample_q * s + (1 << 13)) >> 14
            wide_q = (sample_q * c - sample_i * s + (1 << 13)) >> 14
            rot_i = saturate16(wide_i)
            rot_q = saturate16(wide_q)
            saturated += (rot_i != wide_i) + (rot_q != wide_q)
            local.append((rot_i, rot_q))
    return local, saturated


def reference(preamble, n_ref):
    ref = []
    for n in range(256):
        if n >= n_ref:
            ref.append(0)
        else:
            ref.append(1 if (preamble >> (n // 4)) & 1 else -1)
    return ref


def segment_sums(local, ref, f0, r):
    sums = []
    for j in range(SEGMENTS):
        si = sq = 0
        for n in range(SEGMENT_LEN * j, SEGMENT_LEN * (j + 1)):
            yi, yq = local[f0 + r + n]
            si += ref[n] * yi
            sq += ref[n] * yq
        sums.append((si, sq))
    return sums


def significant_bits(value):
    return value.bit_length() if value >= 0 else (-value - 1).bit_length()


def normalize(vi, vq, width=30):
    """Scale the phase vector so that it just fits `width` signed bits."""
    length = max(significant_bits(vi), significant_bits(vq))
    if length <= width - 1:
        return vi << (width - 1 - length), vq << (width - 1 - length)
    return vi >> (length - width + 1), vq >> (length - width + 1)


def correlate(job, memory):
    offsets, length, n_ref, decim = settings(job)
    f0 = job["first_row"] & 1
    local, saturated = load(job, memory)
    ref = reference(job["cfg"]["preamble"], n_ref)

    # Scan
    powers = []
    coherent = []
    for r in range(offsets):
        sums = segment_sums(local, ref, f0, r)
        ci = sum(s[0] for s in sums)
        cq = sum(s[1] for s in sums)
        coherent.append((ci, cq))
        powers.append(ci * ci + cq * cq)
    peak = 0
    for r in range(offsets):
        if powers[r] > powers[peak]:
            peak = r

    # Vectors
    left = max(peak - 1, 0)
    right = min(peak + 1, offsets - 1)
    peak_sums = segment_sums(local, ref, f0, peak)
    vi = vq = 0
    for i in range(SEGMENTS):
        for j in range(i + 1, SEGMENTS):
            ai, aq = peak_sums[i]
            bi, bq = peak_sums[j]
            vi += (j - i) * (ai * bi + aq * bq)
            vq += (j - i) * (ai * bq - aq * bi)
    assert -(1 << 49) <= vi < (1 << 49) and -(1 << 49) <= vq < (1 << 49)
    _, mag_left = cordic(*coherent[left])
    peak_angle, mag_peak = cordic(*coherent[peak])
    _, mag_right = cordic(*coherent[right])
    vector_angle, _ = cordic(*normalize(vi, vq))
    vector_signed = to_signed(vector_angle, 16)

    # Time of arrival
    edge = peak == 0 or peak == offsets - 1
    low = min(mag_left, mag_right)
    den = mag_peak - low
    clamped = False
    if edge or den <= 0:
        fraction = 0
    else:
        spread = abs(mag_right - mag_left)
        q = divide(spread * 32 * decim + den // 2, den, 40)
        clamped = q > 32 * decim
        q = min(q, 32 * decim)
        fraction = q if mag_right >= mag_left else -q
    toa = (64 * job["first_time"] + 64 * decim * (job["first_row"] + peak) + fraction) % (1 << 54)

    # Residual frequency
    b = job["bin"] if job["verify"] else 0
    b_signed = to_signed(b, 8)
    f = 8 * vector_signed + 4096 * length * b_signed
    g = divide(abs(f) * 4096 + length * decim // 2, length * decim, 40)
    resid = -g if f < 0 else g

    # Carrier angle
    back = (b * (f0 + peak)) % 256
    slip = (resid * fraction + (1 << 21)) >> 22
    t = divide(abs(vector_signed) + 2 * length, 4 * length, 40)
    if vector_signed < 0:
        t = -t
    angle = (peak_angle + 256 * back - vector_signed + t + slip) % (1 << 16)

    # C/N0
    noise = 0
    count = 0
    for r in range(offsets):
        if abs(r - peak) >= NOISE_GAP:
            noise += powers[r]
            count += 1
    if noise == 0:
        cn0 = 0
    else:
        delta = (log2_fixed(powers[peak]) + log2_fixed(count) - log2_fixed(noise)
                 - log2_fixed(n_ref) - log2_fixed(decim))
        cn0 = ((delta * 12330 + 2048) >> 12) + 19070
        assert 0 <= cn0 < 65536, cn0

    return {
        "status": CORR_EDGE if edge else CORR_OK,
        "peak_offset": peak,
        "toa": toa,
        "resid_freq": resid,
        "angle": angle,
        "cn0": cn0,
        "noise_count": count,
        "clamped": clamped,
        "saturated": saturated,
    }


def run_job(job, memory):
    status = pass_status(job)
    if status is not None:
        return {"status": status, "peak_offset": 0, "toa": 0, "resid_freq": 0,
                "angle": 0, "cn0": 0}
    return correlate(job, memory)
