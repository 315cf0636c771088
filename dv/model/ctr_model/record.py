# Measurement record layout

from dataclasses import dataclass

MASK_64 = (1 << 64) - 1


def wrap_signed(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


@dataclass
class Record:
    channel: int
    client: int
    seq: int
    toa: int = 0
    lock_state: int = 0
    miss_reason: int = 0
    doppler_mhz: int = 0
    rate_mhz_s: int = 0
    phase: int = 0
    cn0: int = 0
    flags: int = 0
    misses: int = 0
    close_time: int = 0
    emitted: tuple = None
    result_close: int = None
    correlated: bool = False
    unsettled: bool = False
    nco_freq: int = None

    def words(self):
        word0 = ((self.toa & ((1 << 54) - 1))
                 | (self.channel & 0x1F) << 54
                 | (self.lock_state & 0x3) << 59
                 | (self.miss_reason & 0x7) << 61)
        word1 = (self.doppler_mhz & 0xFFFFFFFF) | (self.rate_mhz_s & 0xFFFFFFFF) << 32
        word2 = (self.phase & ((1 << 48) - 1)) | (self.cn0 & 0xFFFF) << 48
        word3 = (self.seq & 0xFFFFFFFF) | (self.flags & 0xFF) << 32 | (self.misses & 0xFF) << 40
        return [word & MASK_64 for word in (word0, word1, word2, word3)]

    @classmethod
    def from_words(cls, words, client=0):
        word0, word1, word2, word3 = words
        return cls(
            channel=(word0 >> 54) & 0x1F,
            client=client,
            seq=word3 & 0xFFFFFFFF,
            toa=word0 & ((1 << 54) - 1),
            lock_state=(word0 >> 59) & 0x3,
            miss_reason=(word0 >> 61) & 0x7,
            doppler_mhz=wrap_signed(word1, 32),
            rate_mhz_s=wrap_signed(word1 >> 32, 32),
            phase=wrap_signed(word2, 48),
            cn0=(word2 >> 48) & 0xFFFF,
            flags=(word3 >> 32) & 0xFF,
            misses=(word3 >> 40) & 0xFF,
        )


def describe(record):
    return (f"ch {record.channel:2d} seq {record.seq:4d} lock {record.lock_state} miss {record.miss_reason} "
            f"toa {record.toa / 64:.3f} doppler {record.doppler_mhz / 1000:.3f} Hz "
            f"rate {record.rate_mhz_s / 1000:.3f} Hz/s phase {record.phase / 65536:.4f} cyc "
            f"cn0 {record.cn0 / 256:.2f} flags {record.flags:02x} misses {record.misses}")


def main(argv=None):
    import sys
    paths = sys.argv[1:] if argv is None else argv
    for path in paths:
        with open(path, encoding="ascii") as handle:
            for line in handle:
                fields = line.split()
                if fields and fields[0] == "REC":
                    record = Record.from_words([int(word, 16) for word in fields[3:7]], int(fields[1]))
                    print(f"client {fields[1]} slot {fields[2]:>3}: {describe(record)}")


if __name__ == "__main__":
    main()
