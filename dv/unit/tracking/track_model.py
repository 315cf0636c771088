"""Bit-exact model of the tracking bank, written from its specification chapter."""

FS = 28_125_000
EPOCH = 4096
LEAD = 64
MAX_PASSES = 255
HANDOFF_PASSES = 64
LEAD_STEP = 12_328
HOLD_MAX = 2_701
OFFER_MARGIN = 32
C_DOPPLER = 109_863_281
C_RATE = 184_172_677
NUM_CHANNELS = 24

ACQUIRING, PULL_IN, TRACKING, COASTING = 0, 1, 2, 3
MISS_NONE, MISS_ACQUIRING, MISS_LOW_CN0, MISS_EDGE, MISS_ABORTED, MISS_NOT_SETTLED = range(6)
CORR_OK, CORR_EDGE, CORR_EMPTY, CORR_ABORTED, CORR_UNSETTLED = range(5)
WIN_TRACK, WIN_EMPTY = 0, 1
FLAG_MEASURED, FLAG_EDGE, FLAG_PHASE_VALID, FLAG_HANDOFF, FLAG_RETUNED = 1, 2, 4, 8, 16

# Count of limited predictor words by name and side, for the tests' own checks
LIMITED = {}


def wrap(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def mask(value, bits):
    return value & ((1 << bits) - 1)


def sat32(value):
    return max(-(1 << 31), min((1 << 31) - 1, value))


def limit(value, bits, name):
    """satN of a predictor word, counted when it takes effect."""
    top = (1 << (bits - 1)) - 1
    if value > top or value < -top - 1:
        side = name + ("+" if value > 0 else "-")
        LIMITED[side] = LIMITED.get(side, 0) + 1
    return max(-top - 1, min(top, value))


def time_reached(a, b):
    return wrap(a - b, 48) >= 0


def settle(decim):
    return 20 * decim


def guard_rows(decim):
    """Guard rows of the search at a decimation ratio, from 10 to 36."""
    for rows in range(10, 36):
        if 4500 <= (2 * rows - 1) * decim:
            return rows
    return 36


def carrier_const(fc):
    if fc == 0:
        return (1 << 31) - 1
    return min((FS << 32) // fc, (1 << 31) - 1)


class Config:
    """Active channel configuration (the fields the bank reads)."""

    FIELDS = ("enable", "warm", "preamble", "preamble_len", "decim", "offsets", "period",
              "start", "centre_freq", "centre_rate", "lock_threshold", "miss_limit",
              "gain_time", "gain_freq", "gain_rate", "gain_rate_shift", "gain_jerk",
              "gain_jerk_shift", "owner")

    def __init__(self, **kwargs):
        self.enable = 0
        self.warm = 0
        self.preamble = 0
        self.preamble_len = 32
        self.decim = 64
        self.offsets = 64
        self.period = 0
        self.start = 0
        self.centre_freq = 0
        self.centre_rate = 0
        self.lock_threshold = 30 * 256
        self.miss_limit = 4
        self.gain_time = 0
        self.gain_freq = 0
        self.gain_rate = 0
        self.gain_rate_shift = 0
        self.gain_jerk = 0
        self.gain_jerk_shift = 0
        self.owner = 0
        for key, value in kwargs.items():
            assert key in self.FIELDS, key
            setattr(self, key, value)

    def copy(self, **kwargs):
        new = Config(**{f: getattr(self, f) for f in self.FIELDS})
        for key, value in kwargs.items():
            setattr(new, key, value)
        return new


class Channel:
    def __init__(self):
        self.running = False
        self.outstanding = False
        self.pending = False
        self.lock = ACQUIRING
        self.generation = 0
        self.toa = 0
        self.freq = 0
        self.rate = 0
        self.jerk = 0
        self.seq = 0
        self.misses = 0
        self.hits = 0
        self.win_handoff = 0
        self.win_retuned = 0
        self.win_unsettled = 0
        self.h_toa = 0
        self.h_freq = 0
        self.h_rate = 0
        self.h_seq = 0


# Limit of an acquiring search centre, 40 kHz in the 48-bit frequency word
CENTRE_LIMIT = (40_000 << 48) // FS


def propagate(toa, freq, rate, jerk, step, period, k):
    third = (jerk * 21845) >> 16
    cubic = rate + third
    square = period * period if step else 0
    phi = ((freq * step) >> 32) + ((cubic * square) >> 49)
    delay = (phi * k) >> 42
    toa_next = mask(toa + 64 * step - delay, 54)
    freq_next = limit(freq + (((2 * rate + jerk) * step) >> 17), 48, "F'")
    rate_next = limit(rate + jerk, 32, "W'") if step else rate
    return toa_next, freq_next, rate_next, jerk


def doppler_mhz(x):
    return mask(sat32((x * C_DOPPLER + (1 << 23)) >> 24), 32)


def rate_mhz_s(rate):
    return mask((rate * C_RATE + (1 << 31)) >> 32, 32)


def unsettled_record(c, cfg, toa, freq, rate, seq, lock, misses):
    """Miss record of a window that would start before its slot settles."""
    return dict(reserved=0, misses=misses, flags=0, seq=seq, cn0=0, carrier_phase=0,
                doppler_rate=rate_mhz_s(rate), doppler=doppler_mhz(freq >> 16),
                miss_reason=MISS_ACQUIRING if lock == ACQUIRING else MISS_NOT_SETTLED,
                lock_state=lock, channel=c, toa=toa, client=cfg.owner)


def place(toa, decim, offsets):
    span = (offsets >> 1) * decim
    start = mask((mask(toa + 32, 54) >> 6) - span, 48)
    return start, toa >> 6


class Bank:
    """Event-level model. Each method returns the outputs of one input."""

    def __init__(self, carrier_phase=True):
        self.carrier_phase = carrier_phase
        self.close_after = None
        self.search_passes = 0
        self.reset()

    def reset(self):
        self.ch = [Channel() for _ in range(NUM_CHANNELS)]
        self.k = 0

    def set_carrier(self, fc):
        self.k = carrier_const(fc)

    # Next window of a running channel, from a propagation input
    # close_after is set by a test whose stop is pending when the holds after the
    # catch-up's record close_after - 1 end, so the closing pass writes that many
    def _next_window(self, c, cfg, toa, freq, rate, jerk, step, first_epoch, lock_final,
                     generation, seq, pending_after, misses):
        out = []
        passes = 0
        took = False
        ch = self.ch[c]
        while True:
            # A pending hand-off is taken at its window, also after unsettled windows
            if passes > 0 and pending_after and ch.h_seq == seq:
                toa, freq, rate, jerk, step = ch.h_toa, ch.h_freq, ch.h_rate, 0, 0
                lock_final, pending_after, took = PULL_IN, False, True
            epoch = mask(first_epoch + LEAD_STEP * passes, 48)
            t2, f2, w2, j2 = propagate(toa, freq, rate, jerk, step, cfg.period, self.k)
            if lock_final == ACQUIRING:
                f2 = min(max(f2, -CENTRE_LIMIT), CENTRE_LIMIT)
            start, tn = place(t2, cfg.decim, cfg.offsets)

            # An offered window must settle by the start of its snapshot, with margin
            offered = lock_final == ACQUIRING and not pending_after
            guard = guard_rows(cfg.decim) * cfg.decim + OFFER_MARGIN if offered else 0
            reached = time_reached(mask(start - guard, 48), mask(epoch + settle(cfg.decim), 48))
            if reached or passes == MAX_PASSES:
                break
            out.append(("rec", 0, unsettled_record(c, cfg, t2, f2, w2, seq, lock_final, misses)))

            # End the catch-up with the closing pass's record, leaving no window outstanding
            if self.close_after is not None and passes + 1 == self.close_after:
                self.close_after = None
                ch.outstanding = False
                self.late_handoff = False
                return out, None
            seq = mask(seq + 1, 32)
            toa, freq, rate, jerk = t2, f2, w2, j2
            step = cfg.period
            passes += 1
        epoch_dt = sat32(wrap(tn - epoch, 48))
        start_dt = sat32(wrap(tn - start, 48))
        f_epoch = wrap(f2 - ((w2 * epoch_dt) >> 16), 48)
        f_start = wrap(f2 - ((w2 * start_dt) >> 16), 48)
        kind = WIN_EMPTY if lock_final == ACQUIRING else WIN_TRACK
        window = dict(slot=c, channel=c, client=cfg.owner, generation=generation, seq=seq,
                      kind=kind, buffer=c, burst=0, start=start,
                      length=cfg.offsets + 255, preamble=cfg.preamble,
                      preamble_len=cfg.preamble_len, decim=cfg.decim, offsets=cfg.offsets)
        out.append(("open", c, window))
        out.append(("upd", c, dict(slot=c, epoch=epoch, freq=mask(f_epoch >> 16, 32),
                                   rate=mask(w2, 32), decim=cfg.decim)))
        if kind == WIN_EMPTY and not pending_after:
            out.append(("acqw", c, dict(window=window, centre_freq=mask(f_start >> 16, 32),
                                        centre_rate=mask(w2, 32))))
        ch.toa, ch.freq, ch.rate, ch.jerk = t2, f2, w2, j2
        ch.seq = seq
        ch.win_unsettled = int(not reached)
        self.late_handoff = took
        return out, window

    def start(self, c, cfg, now):
        ch = self.ch[c]
        assert not ch.running and not ch.outstanding
        ch.outstanding = True
        ch.generation = (ch.generation + 1) & 15
        lock = PULL_IN if cfg.warm else ACQUIRING
        out, window = self._next_window(
            c, cfg, cfg.start << 6, wrap(cfg.centre_freq << 16, 48), cfg.centre_rate, 0, 0,
            mask(now + LEAD, 48), lock, ch.generation, 0, False, 0)
        ch.running = True
        ch.lock = lock
        ch.pending = False
        ch.misses = 0
        ch.hits = 0
        ch.win_handoff = 0
        ch.win_retuned = 0
        return out, window

    def stop(self, c):
        ch = self.ch[c]
        out = []
        ch.running = False
        ch.generation = (ch.generation + 1) & 15
        ch.lock = ACQUIRING
        ch.pending = False
        if ch.outstanding:
            out.append(("abort", c, dict(slot=c)))
        return out

    def result(self, res, cfg, cfg_pending):
        """res: dict with window, close_time, nco fields, status, toa, resid, angle, cn0."""
        c = res["window"]["channel"]
        ch = self.ch[c]
        assert ch.outstanding
        out = []
        if ch.win_unsettled and res["status"] in (CORR_OK, CORR_EDGE):
            res = dict(res, status=CORR_UNSETTLED)
        ok = res["status"] == CORR_OK and res["cn0"] >= cfg.lock_threshold
        running = ch.running
        acquiring = ch.lock == ACQUIRING
        measured = ok and not (running and acquiring)
        if measured:
            reason = MISS_NONE
        else:
            reason = {CORR_OK: MISS_ACQUIRING if (running and acquiring) else MISS_LOW_CN0,
                      CORR_EDGE: MISS_EDGE, CORR_EMPTY: MISS_ACQUIRING,
                      CORR_UNSETTLED: MISS_NOT_SETTLED}.get(res["status"], MISS_ABORTED)

        # Record fields that do not depend on the update
        toa_before, freq_before = ch.toa, ch.freq
        if measured:
            x = wrap(res["nco_freq"] + res["resid"], 33)
        elif running:
            x = freq_before >> 16
        else:
            x = res["nco_freq"]
        doppler = doppler_mhz(x)
        phase = 0
        if self.carrier_phase and measured:
            dt = sat32(wrap(res["toa"] - (res["nco_sample_time"] << 6), 54))
            phase = mask((res["nco_cycles"] << 16) + (res["nco_phase"] >> 16)
                         + ((res["nco_freq"] * dt) >> 22)
                         + ((res["nco_rate"] * dt * dt) >> 61) + res["angle"], 48)
        flags = (FLAG_MEASURED if measured else 0) | (FLAG_EDGE if res["status"] == CORR_EDGE else 0)
        flags |= FLAG_PHASE_VALID if (self.carrier_phase and measured) else 0
        record = dict(reserved=0, misses=0, flags=flags, seq=res["window"]["seq"],
                      cn0=res["cn0"], carrier_phase=phase, doppler_rate=0, doppler=doppler,
                      miss_reason=reason, lock_state=ACQUIRING, channel=c,
                      toa=res["toa"] if (measured or not running) else toa_before)

        if not running:
            ch.outstanding = False
            out.insert(0, ("rec", 0, record))
            return out, None

        # Measurement update and lock rules
        lock_new, misses_new, hits_new, lost = ch.lock, ch.misses, ch.hits, False
        restart = take_handoff = False
        if not acquiring:
            if measured:
                misses_new = 0
                if ch.lock == PULL_IN:
                    hits_new = (ch.hits + 1) & 3
                    if hits_new >= 2:
                        lock_new, hits_new = TRACKING, 0
                else:
                    lock_new = TRACKING
            else:
                misses_new = min(ch.misses + 1, 255)
                if ch.lock == TRACKING:
                    lock_new = COASTING
                if cfg.miss_limit != 0 and misses_new >= cfg.miss_limit:
                    lost, lock_new = True, ACQUIRING
        else:
            restart = bool(cfg_pending)
            take_handoff = ch.pending and not cfg_pending and ch.h_seq == mask(ch.seq + 1, 32)
        generation_new = ch.generation
        if cfg_pending or lost:
            generation_new = (generation_new + 1) & 15

        if measured:
            et = sat32(wrap(res["toa"] - ch.toa, 54))
            ef = res["resid"]
            ct = (et * cfg.gain_time) >> 16
            cf = ef * cfg.gain_freq
            cr = limit((ef * cfg.gain_rate << cfg.gain_rate_shift) >> 2, 32, "cr")
            cj = limit((ef * cfg.gain_jerk << 10) >> cfg.gain_jerk_shift, 32, "cj")
            assert -(1 << 31) <= ct < (1 << 31) and -(1 << 47) <= cf < (1 << 47)
            ch.toa = mask(ch.toa + ct, 54)
            ch.freq = limit(ch.freq + cf, 48, "F")
            ch.rate = limit(ch.rate + cr, 32, "W")
            ch.jerk = limit(ch.jerk + cj, 32, "J")

        record["lock_state"] = lock_new
        record["misses"] = misses_new
        record["doppler_rate"] = rate_mhz_s(ch.rate)
        record["flags"] |= (FLAG_HANDOFF if ch.win_handoff else 0) | (FLAG_RETUNED if ch.win_retuned else 0)
        out.append(("rec", 0, record))
        if lost:
            out.append(("lost", c, dict(channel=c)))

        # Select the propagation input
        toa, freq, rate, jerk, step = ch.toa, ch.freq, ch.rate, (0 if lost else ch.jerk), cfg.period
        lock_final = lock_new
        if restart:
            freq, rate, jerk = wrap(cfg.centre_freq << 16, 48), cfg.centre_rate, 0
        elif take_handoff:
            toa, freq, rate, jerk, step = ch.h_toa, ch.h_freq, ch.h_rate, 0, 0
            lock_final = PULL_IN
        pending_after = ch.pending and not (take_handoff or restart)
        seq_next = mask(ch.seq + 1, 32)
        misses_after = 0 if lost else misses_new
        more, window = self._next_window(c, cfg, toa, freq, rate, jerk, step,
                                         mask(res["close_time"] + EPOCH, 48), lock_final,
                                         generation_new, seq_next, pending_after, misses_after)
        out += more
        if self.late_handoff:
            take_handoff, lock_final, pending_after = True, PULL_IN, False
        ch.misses = 0 if lost else misses_new
        ch.hits = 0 if (lost or take_handoff) else hits_new
        ch.win_handoff = int(take_handoff)
        ch.win_retuned = int(bool(cfg_pending))
        ch.lock = lock_final
        ch.generation = generation_new
        ch.pending = pending_after
        return out, window

    def handoff(self, h, cfg, held=False):
        """held: the hand-off reaches the head of its stream while the channel's
        catch-up is on a held pass, so it is discarded without a search."""
        c = h["channel"]
        ch = self.ch[c]
        accept = (ch.running and ch.outstanding and ch.lock == ACQUIRING and not ch.pending
                  and ch.generation == h["generation"] and not held)
        nack = [("ack", c, dict(channel=c, accepted=0, seq=0))]
        self.search_passes = 0
        if not accept:
            return nack
        toa, freq, rate, jerk = h["toa"], wrap(h["freq"] << 16, 48), h["rate"], 0
        count = ch.seq
        limit = mask(h["handoff_time"] + EPOCH + settle(cfg.decim), 48)
        half = mask(ch.toa + 32 * cfg.period, 54)
        passes = 0
        while True:
            toa, freq, rate, jerk = propagate(toa, freq, rate, jerk, cfg.period, cfg.period, self.k)
            self.search_passes = passes + 1
            start, _ = place(toa, cfg.decim, cfg.offsets)
            beyond = wrap(toa - half, 54) > 0
            if beyond:
                count = mask(count + 1, 32)
            if beyond and time_reached(start, limit):
                break
            if passes == HANDOFF_PASSES - 1:
                return nack
            passes += 1
        ch.h_toa, ch.h_freq, ch.h_rate, ch.h_seq = toa, freq, rate, count
        ch.pending = True
        ch.generation = (ch.generation + 1) & 15
        return [("ack", c, dict(channel=c, accepted=1, seq=count))]


# Packed struct layouts, most significant field first
CORR_CFG = [("preamble", 64), ("preamble_len", 7), ("decim", 9), ("offsets", 7)]
WINDOW = [("slot", 5), ("channel", 5), ("client", 2), ("generation", 4), ("seq", 32),
          ("kind", 2), ("buffer", 7), ("burst", 2), ("start", 48), ("length", 9)] + CORR_CFG
UPDATE = [("slot", 5), ("epoch", 48), ("freq", 32), ("rate", 32), ("decim", 9)]
RECORD = [("reserved", 16), ("misses", 8), ("flags", 8), ("seq", 32), ("cn0", 16),
          ("carrier_phase", 48), ("doppler_rate", 32), ("doppler", 32), ("miss_reason", 3),
          ("lock_state", 2), ("channel", 5), ("toa", 54)]
ACK = [("channel", 5), ("accepted", 1), ("seq", 32)]


def pack(layout, values):
    word = 0
    width = 0
    for name, bits in layout:
        word = (word << bits) | mask(values[name], bits)
        width += bits
    return word, width


def hexstr(layout, values):
    word, width = pack(layout, values)
    return format(word, "0{}x".format((width + 3) // 4))


def encode(stream, values):
    if stream == "open":
        return hexstr(WINDOW, values)
    if stream == "upd":
        return hexstr(UPDATE, values)
    if stream == "rec":
        return hexstr(RECORD, values)
    if stream == "ack":
        return hexstr(ACK, values)
    if stream == "acqw":
        w, _ = pack(WINDOW, values["window"])
        word = (w << 64) | (mask(values["centre_freq"], 32) << 32) | mask(values["centre_rate"], 32)
        return format(word, "0{}x".format((sum(b for _, b in WINDOW) + 64 + 3) // 4))
    if stream in ("lost", "abort"):
        return format(values.get("channel", values.get("slot")), "02x")
    raise ValueError(stream)
