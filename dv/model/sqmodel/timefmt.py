"""Split-second timestamps and the 64-bit time interval."""

from dataclasses import dataclass

NS_PER_SEC = 1_000_000_000
FRAC = 1 << 16
RANGE_SEC = 140_000
SEC_MASK = (1 << 48) - 1


def signed(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def s64(value):
    return signed(value, 64)


def u32(value):
    return value & 0xFFFFFFFF


@dataclass(frozen=True, order=True)
class Timestamp:
    sec: int
    ns: int
    frac: int = 0

    def __post_init__(self):
        if not (0 <= self.ns < NS_PER_SEC and 0 <= self.frac < FRAC and 0 <= self.sec <= SEC_MASK):
            raise ValueError(f"timestamp out of format: {self}")

    @staticmethod
    def from_subns(total):
        """From a total count of 2^-16 ns since the epoch."""
        ns_total, frac = divmod(total, FRAC)
        sec, ns = divmod(ns_total, NS_PER_SEC)
        return Timestamp(sec, ns, frac)

    def to_subns(self):
        return (self.sec * NS_PER_SEC + self.ns) * FRAC + self.frac

    def pack(self):
        return (self.sec << 46) | (self.ns << 16) | self.frac

    @staticmethod
    def unpack(value):
        return Timestamp(value >> 46, (value >> 16) & ((1 << 30) - 1), value & 0xFFFF)

    def __str__(self):
        return f"{self.sec}.{self.ns:09d}+{self.frac}/65536"


def difference(a, b):
    """a - b as (in_range, interval in 2^-16 ns). Out of range gives interval None.

    The seconds difference is taken modulo 2^48, as the engine does it.
    """
    dsec = signed(a.sec - b.sec, 48)
    if not -RANGE_SEC <= dsec <= RANGE_SEC:
        return False, None
    return True, s64((dsec * NS_PER_SEC + (a.ns - b.ns)) * FRAC + (a.frac - b.frac))


def add_interval(ts, interval):
    """Timestamp plus a signed interval in 2^-16 ns, carries and borrows across 10^9."""
    return Timestamp.from_subns(ts.to_subns() + interval)
