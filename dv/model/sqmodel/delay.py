"""Bit-exact reference of the delay engine."""

from dataclasses import dataclass, field

from .timefmt import FRAC, NS_PER_SEC, SEC_MASK, Timestamp, difference, s64, signed, u32

WINDOW = 5
ONE_MS = 1_000_000 * FRAC
AGREE_SUBNS = ONE_MS
SEC_LOW = NS_PER_SEC * FRAC
GRID = 16 * FRAC

# event codes
ORDER_MASTER, ORDER_SLAVE, ORDER_ROUND_TRIP = 1, 2, 3
RANGE_SYNC_BACKWARD, RANGE_SYNC_FORWARD, RANGE_DELAY, RANGE_ROUND_TRIP = 1, 2, 3, 4


def asymmetry_factor(cfg):
    """q = floor((2^30 + a) * 2^32 / (2^31 + a)) by restoring division, Q0.32, 0 for a <= -2^30."""
    a = signed(cfg, 32)
    if a <= -(1 << 30):
        return 0
    dividend = ((1 << 30) + a) << 32
    divisor = (1 << 31) + a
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
    """One outcome of a record. Faults carry their event code, sets the interval part."""
    kind: str
    value: int = 0
    used: bool = True
    detail: str = ""
    code: int = 0


def set_value(base, set_time):
    """Coarse set target: base plus the time of day T, rounded down to 16 ns."""
    exact = base + set_time.to_subns()
    sec, low = divmod(exact - exact % GRID, SEC_LOW)
    return Timestamp(sec & SEC_MASK, low // FRAC, 0)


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
        self.offset = 0
        self.sync = None
        self.forward_run = 0
        self.discarded_epoch = 0

    @property
    def delay(self):
        return self.delay_ms if self.delay_valid else None

    def configure(self, config):
        """Live settings. The factor changes only with commit()."""
        self.config = config
        self.rt_window.threshold = config.rt_threshold
        self.offset_window.threshold = config.offset_threshold

    def commit(self, config):
        self.configure(config)
        self.q = asymmetry_factor(config.asymmetry)

    def clear(self):
        self.rt_window.clear()
        self.offset_window.clear()
        self.sync = None
        self.delay_valid = False
        self.delay_ms = 0
        self.forward_run = 0

    def fixed_sum(self):
        c = self.config
        return c.tx_local + c.rx_local + c.tx_peer + c.rx_peer

    def set_base(self, t1, t2, c_sync):
        delay = self.delay_ms if self.delay_valid else 0
        return t1.to_subns() + c_sync + delay - t2.to_subns()

    def sync_pair(self, t1, t2, epoch2, c_sync, time_valid):
        """(t1, t2) record. Returns a list of Results (offset, set, fault)."""
        in_range, d21 = difference(t2, t1)
        previous = self.sync
        self.sync = (t1, t2, epoch2, c_sync, d21)
        if in_range:
            self.forward_run = 0
            if not self.delay_valid:
                return []
            offset = s64(d21 - c_sync - self.delay_ms)
            used = self.offset_window.offer(offset)
            if used:
                self.offset = offset
            return [Result("offset", offset, used)]
        if not time_valid:
            self.forward_run = 0
            return [Result("set", self.set_base(t1, t2, c_sync), detail="coarse")]
        if signed(t2.sec - t1.sec, 48) > 0:
            self.forward_run = 0
            return [Result("fault", detail="range backward", code=RANGE_SYNC_BACKWARD)]

        # master ahead: a run of three agreeing jumps asks for a set
        agree = False
        if self.forward_run >= 1:
            last1, last2 = previous[0], previous[1]
            change = (t1.to_subns() - t2.to_subns()) - (last1.to_subns() - last2.to_subns())
            change_sec = signed((t1.sec - t2.sec) - (last1.sec - last2.sec), 48)
            agree = abs(change_sec) <= 140_000 and abs(change) <= AGREE_SUBNS
        if agree and self.forward_run == 2:
            self.forward_run = 0
            return [Result("set", self.set_base(t1, t2, c_sync), detail="forward")]
        self.forward_run = 2 if agree else 1
        return [Result("fault", detail="range forward", code=RANGE_SYNC_FORWARD)]

    def delay_pair(self, t3, t4, epoch3, c_dresp, time_valid=True):
        """(t3, t4) record with the latest Sync pair, checked in the order of the specification."""
        if self.sync is None:
            return [Result("discard", detail="no sync")]
        t1, t2, epoch2, c_sync, d21 = self.sync
        if epoch2 != epoch3:
            self.discarded_epoch += 1
            return [Result("discard", detail="epoch")]
        if not (t4.sec, t4.ns) > (t1.sec, t1.ns):
            return [Result("fault", detail="order t4-t1", code=ORDER_MASTER)]
        if t3 < t2:
            return [Result("fault", detail="order t3-t2", code=ORDER_SLAVE)]
        if d21 is None:
            return [Result("discard", detail="sync range")]
        ok43, d43 = difference(t4, t3)
        if not ok43:
            if time_valid:
                return [Result("fault", detail="range t4-t3", code=RANGE_DELAY)]
            return [Result("discard", detail="range t4-t3")]
        rt = s64(d21 + d43 - c_sync - c_dresp)
        if rt <= 0:
            return [Result("fault", value=rt, detail="order round trip", code=ORDER_ROUND_TRIP)]
        if rt >= self.config.rt_limit_ns * FRAC:
            return [Result("fault", value=rt, detail="round trip", code=RANGE_ROUND_TRIP)]
        if not self.rt_window.offer(rt):
            return [Result("rt", rt, False)]
        self.round_trip = rt
        fiber = s64(rt - self.fixed_sum())
        fiber_ms = split_fiber(fiber, self.q)
        self.delay_ms = s64(fiber_ms + self.config.tx_peer + self.config.rx_local)
        self.delay_valid = True
        return [Result("rt", rt, True), Result("delay", self.delay_ms)]

    def set_value(self, t1, t2, c_sync, set_time):
        """The time of day a coarse set asks for, given the time of day T of the set."""
        return set_value(self.set_base(t1, t2, c_sync), set_time)


@dataclass
class Record:
    """Exchange record: kind 0 is (t1, t2), kind 1 is (t4, t3). The master stamp has no fraction."""
    port: int
    kind: int
    master: Timestamp
    slave: Timestamp
    epoch: int
    correction: int

    def __post_init__(self):
        self.correction = s64(self.correction)


class SetRequest:
    """A coarse set. Its value depends on the time of day T of the set cycle."""

    def __init__(self, port, base):
        self.port = port
        self.base = base

    def value(self, set_cycle_subns):
        target = set_value(self.base, Timestamp.from_subns(set_cycle_subns))
        return target.sec, target.ns


class DelayEngine:
    """All ports of the engine, with the event outputs and counters of the unit."""

    def __init__(self, nports):
        self.cfg = dict(tx_local=[0] * nports, rx_local=[0] * nports, tx_peer=[0] * nports,
                        rx_peer=[0] * nports, asymmetry=[0] * nports,
                        rt_limit=1_000_000, rt_thr=0x640000, off_thr=0x640000)
        self.ports = [DelayPort(self._config(n)) for n in range(nports)]
        self.cnt = dict(epoch_discard=0, outlier=0, order_error=0)

    def _config(self, n):
        c = self.cfg
        return PortConfig(tx_local=c["tx_local"][n], rx_local=c["rx_local"][n],
                          tx_peer=c["tx_peer"][n], rx_peer=c["rx_peer"][n],
                          asymmetry=c["asymmetry"][n], rt_limit_ns=c["rt_limit"],
                          rt_threshold=c["rt_thr"], offset_threshold=c["off_thr"])

    @property
    def q(self):
        return [port.q for port in self.ports]

    def commit(self):
        for n, port in enumerate(self.ports):
            port.commit(self._config(n))

    def clear(self, port):
        self.ports[port].clear()

    def step(self):
        """A change of tod_epoch clears the offset windows of all ports."""
        for port in self.ports:
            port.offset_window.clear()

    def process(self, rec, time_valid):
        """Returns the outputs of one record as a list of tuples."""
        port = self.ports[rec.port]
        port.configure(self._config(rec.port))
        if rec.kind == 0:
            results = port.sync_pair(rec.master, rec.slave, rec.epoch, rec.correction, time_valid)
        else:
            results = port.delay_pair(rec.slave, rec.master, rec.epoch, rec.correction, time_valid)

        out = []

        def event(name, code=0):
            out.append(("evt", name, (rec.port << 8) | code))

        for result in results:
            if result.kind == "offset":
                out.append(("off", rec.port, result.value, int(not result.used), rec.epoch))
                if not result.used:
                    event("off_outlier")
                    self.cnt["outlier"] += 1
            elif result.kind == "set":
                if result.detail == "forward":
                    event("forward_set")
                out.append(("set", SetRequest(rec.port, result.value)))
            elif result.kind == "fault":
                if result.detail.startswith("order"):
                    event("order_error", result.code)
                    self.cnt["order_error"] += 1
                else:
                    event("range_fault", result.code)
            elif result.kind == "discard" and result.detail == "epoch":
                self.cnt["epoch_discard"] += 1
            elif result.kind == "rt" and not result.used:
                event("rt_outlier")
                self.cnt["outlier"] += 1
        return out
