"""Bit-exact reference of the delay engine."""

from dataclasses import dataclass, field

from .timefmt import Timestamp, difference, s64, u32, add_interval, FRAC

WINDOW = 5
AGREE_SUBNS = 1_000_000 * FRAC


def asymmetry_factor(cfg):
    """q = floor((2^30 + cfg) * 2^32 / (2^31 + cfg)) by restoring division, Q0.32."""
    if not -(1 << 31) < cfg < (1 << 31):
        raise ValueError("asymmetry coefficient out of range")
    dividend = ((1 << 30) + cfg) << 32
    divisor = (1 << 31) + cfg
    if dividend < 0:
        return 0
    remainder, quotient = 0, 0
    for bit in range(95, -1, -1):
        remainder = (remainder << 1) | ((dividend >> bit) & 1)
        quotient <<= 1
        if remainder >= divisor:
            remainder -= divisor
            quotient |= 1
    assert quotient == dividend // divisor
    return u32(quotient)


def split_fiber(fiber, q):
    return s64((fiber * q) >> 32)


def median_low(values):
    ordered = sorted(values)
    return ordered[(len(ordered) - 1) // 2]


@dataclass
class MedianWindow:
    threshold: int
    samples: list = field(default_factory=list)

    def offer(self, value):
        """Return True when the sample is used, False when it is an outlier."""
        used = True
        if len(self.samples) >= 3:
            used = abs(value - median_low(self.samples)) <= self.threshold
        self.samples.append(value)
        if len(self.samples) > WINDOW:
            self.samples.pop(0)
        return used

    def clear(self):
        self.samples.clear()


@dataclass
class PortConfig:
    tx_local: int = 0
    rx_local: int = 0
    tx_peer: int = 0
    rx_peer: int = 0
    asymmetry: int = 0
    rt_limit_ns: int = 1_000_000
    rt_threshold: int = 1 << 40
    offset_threshold: int = 1 << 40


@dataclass
class Result:
    kind: str
    value: int = 0
    used: bool = True
    detail: str = ""


class DelayPort:
    """One port of the delay engine, fed with the records the frame engine sends."""

    def __init__(self, config):
        self.config = config
        self.q = asymmetry_factor(config.asymmetry)
        self.rt_window = MedianWindow(config.rt_threshold)
        self.offset_window = MedianWindow(config.offset_threshold)
        self.delay_valid = False
        self.delay_ms = 0
        self.round_trip = 0
        self.sync = None
        self.forward_votes = []
        self.discarded_epoch = 0

    def commit(self, config):
        self.config = config
        self.q = asymmetry_factor(config.asymmetry)
        self.rt_window.threshold = config.rt_threshold
        self.offset_window.threshold = config.offset_threshold

    def clear(self):
        self.rt_window.clear()
        self.offset_window.clear()
        self.delay_valid = False
        self.delay_ms = 0
        self.forward_votes = []

    def fixed_sum(self):
        c = self.config
        return c.tx_local + c.rx_local + c.tx_peer + c.rx_peer

    def sync_pair(self, t1, t2, epoch2, c_sync, time_valid):
        """(t1, t2) record. Returns a list of Results (offset, set, fault)."""
        self.sync = (t1, t2, epoch2, c_sync)
        in_range, d21 = difference(t2, t1)
        if not in_range:
            master_ahead = (t1.sec, t1.ns) > (t2.sec, t2.ns)
            if not time_valid:
                self.forward_votes = []
                return [Result("set", detail="coarse")]
            if master_ahead:
                self.forward_votes.append(t1.to_subns() - t2.to_subns())
                self.forward_votes = self.forward_votes[-3:]
                if (len(self.forward_votes) == 3 and
                        max(self.forward_votes) - min(self.forward_votes) <= AGREE_SUBNS):
                    self.forward_votes = []
                    return [Result("set", detail="forward")]
                return [Result("fault", detail="range forward")]
            self.forward_votes = []
            return [Result("fault", detail="range backward")]
        self.forward_votes = []
        if not self.delay_valid:
            return []
        offset = s64(d21 - c_sync - self.delay_ms)
        used = self.offset_window.offer(offset)
        return [Result("offset", offset, used)]

    def delay_pair(self, t3, t4, epoch3, c_dresp):
        """(t3, t4) record with the latest Sync pair."""
        if self.sync is None:
            return [Result("discard", detail="no sync")]
        t1, t2, epoch2, c_sync = self.sync
        if epoch2 != epoch3:
            self.discarded_epoch += 1
            return [Result("discard", detail="epoch")]
        ok41, d41 = difference(t4, t1)
        ok32, d32 = difference(t3, t2)
        ok21, d21 = difference(t2, t1)
        ok43, d43 = difference(t4, t3)
        if not (ok41 and d41 > 0):
            return [Result("fault", detail="order t4-t1")]
        if not (ok32 and d32 >= 0):
            return [Result("fault", detail="order t3-t2")]
        if not (ok21 and ok43):
            return [Result("fault", detail="range")]
        rt = s64(d21 + d43 - c_sync - c_dresp)
        if not 0 < rt < self.config.rt_limit_ns * FRAC:
            return [Result("fault", value=rt, detail="round trip")]
        used = self.rt_window.offer(rt)
        self.round_trip = rt
        if not used:
            return [Result("rt", rt, False)]
        fiber = s64(rt - self.fixed_sum())
        fiber_ms = split_fiber(fiber, self.q)
        self.delay_ms = s64(fiber_ms + self.config.tx_peer + self.config.rx_local)
        self.delay_valid = True
        return [Result("rt", rt, True), Result("delay", self.delay_ms)]

    def set_value(self, t1, t2, c_sync, set_time):
        """The time of day a coarse set asks for, given the local time of the set cycle."""
        delay = self.delay_ms if self.delay_valid else 0
        in_range, elapsed = difference(set_time, t2)
        if not in_range:
            raise ValueError("set cycle too far from t2")
        target = add_interval(Timestamp(t1.sec, t1.ns), s64(c_sync + delay + elapsed))
        return Timestamp(target.sec, target.ns - target.ns % 16, 0)
