"""Exchange-level reference model of the delay engine, written from its unit description."""

from collections import deque

NS_PER_SEC = 10**9
FRAC = 1 << 16
SEC_LOW = NS_PER_SEC * FRAC
RANGE_SEC = 140_000
ONE_MS = 1_000_000 * FRAC
GRID = 16 * FRAC
WINDOW = 5

ORDER_MASTER, ORDER_SLAVE, ORDER_ROUND_TRIP = 1, 2, 3
RANGE_SYNC_BACKWARD, RANGE_SYNC_FORWARD, RANGE_DELAY, RANGE_ROUND_TRIP = 1, 2, 3, 4


def wrap(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def s64(value):
    return wrap(value, 64)


def factor(asymmetry):
    a = wrap(asymmetry, 32)
    if a <= -(1 << 30):
        return 0
    return ((1 << 30) + a) * (1 << 32) // ((1 << 31) + a)


class Timestamp:
    def __init__(self, sec, ns, frac=0):
        assert 0 <= ns < NS_PER_SEC and 0 <= frac < FRAC
        self.sec, self.ns, self.frac = sec % (1 << 48), ns, frac

    def key(self):
        return (self.sec, self.ns, self.frac)

    def total(self):
        return self.sec * SEC_LOW + self.ns * FRAC + self.frac

    def __repr__(self):
        return f"{self.sec}.{self.ns:09d}+{self.frac}"


def interval(a, b):
    """a - b as a 64-bit interval, or None when the seconds are out of range."""
    dsec = wrap(a.sec - b.sec, 48)
    if not -RANGE_SEC <= dsec <= RANGE_SEC:
        return None, dsec
    return s64((dsec * NS_PER_SEC + a.ns - b.ns) * FRAC + a.frac - b.frac), dsec


class Record:
    def __init__(self, port, kind, master, slave, epoch, correction):
        self.port, self.kind = port, kind
        self.master = master          # Timestamp with frac 0
        self.slave = slave
        self.epoch = epoch
        self.correction = s64(correction)


class Port:
    def __init__(self):
        self.sync = None              # (t1, t2, epoch, c_sync, i21 or None)
        self.delay = None
        self.round_trip = 0
        self.offset = 0
        self.forward = 0
        self.rt_window = deque(maxlen=WINDOW)
        self.off_window = deque(maxlen=WINDOW)


class SetRequest:
    """A coarse set; the value depends on the time of day of the set cycle."""

    def __init__(self, port, t1, t2, c_sync, delay):
        self.port = port
        self.base = t1.total() + c_sync + delay - t2.total()

    def value(self, set_cycle_time):
        exact = self.base + set_cycle_time
        on_grid = (exact // GRID) * GRID
        sec, low = divmod(on_grid, SEC_LOW)
        return sec % (1 << 48), low // FRAC


class DelayModel:
    def __init__(self, nports):
        self.ports = [Port() for _ in range(nports)]
        self.cfg = dict(tx_local=[0] * nports, rx_local=[0] * nports, tx_peer=[0] * nports,
                        rx_peer=[0] * nports, asymmetry=[0] * nports,
                        rt_limit=1_000_000, rt_thr=0x640000, off_thr=0x640000)
        self.q = [factor(0)] * nports
        self.cnt = dict(epoch_discard=0, outlier=0, order_error=0)

    def commit(self):
        self.q = [factor(a) for a in self.cfg["asymmetry"]]

    def clear(self, port):
        p = self.ports[port]
        p.sync = None
        p.delay = None
        p.forward = 0
        p.rt_window.clear()
        p.off_window.clear()

    def step(self):
        for p in self.ports:
            p.off_window.clear()

    @staticmethod
    def outlier(window, sample, threshold):
        held = sorted(window)
        used = len(held) < 3 or abs(sample - held[(len(held) - 1) // 2]) <= threshold
        window.append(sample)
        return not used

    def process(self, rec, time_valid):
        """Returns the outputs of one record as a list of tuples."""
        out = []
        p = self.ports[rec.port]
        cfg = self.cfg

        def event(name, code=0):
            out.append(("evt", name, (rec.port << 8) | code))

        if rec.kind == 0:
            t1, t2, c_sync = rec.master, rec.slave, rec.correction
            i21, dsec = interval(t2, t1)
            if i21 is not None:
                p.sync = (t1, t2, rec.epoch, c_sync, i21)
                p.forward = 0
                if p.delay is not None:
                    off = s64(i21 - c_sync - p.delay)
                    bad = self.outlier(p.off_window, off, cfg["off_thr"])
                    out.append(("off", rec.port, off, int(bad), rec.epoch))
                    if bad:
                        event("off_outlier")
                        self.cnt["outlier"] += 1
                    else:
                        p.offset = off
                return out
            request = None
            if not time_valid:
                request = SetRequest(rec.port, t1, t2, c_sync, p.delay or 0)
                p.forward = 0
            elif dsec < 0:
                agree = False
                if p.forward >= 1:
                    pt1, pt2 = p.sync[0], p.sync[1]
                    change = (t1.total() - t2.total()) - (pt1.total() - pt2.total())
                    dchange = wrap((t1.sec - t2.sec) - (pt1.sec - pt2.sec), 48)
                    agree = -RANGE_SEC <= dchange <= RANGE_SEC and abs(change) <= ONE_MS
                if agree and p.forward == 2:
                    event("forward_set")
                    p.forward = 0
                    request = SetRequest(rec.port, t1, t2, c_sync, p.delay or 0)
                else:
                    event("range_fault", RANGE_SYNC_FORWARD)
                    p.forward = 2 if agree else 1
            else:
                event("range_fault", RANGE_SYNC_BACKWARD)
                p.forward = 0
            p.sync = (t1, t2, rec.epoch, c_sync, None)
            if request is not None:
                out.append(("set", request))
            return out

        # delay pair
        t3, t4, c_dresp = rec.slave, rec.master, rec.correction
        if p.sync is None:
            return out
        t1, t2, epoch2, c_sync, i21 = p.sync
        if rec.epoch != epoch2:
            self.cnt["epoch_discard"] += 1
            return out
        if not t4.key()[:2] > t1.key()[:2]:
            event("order_error", ORDER_MASTER)
            self.cnt["order_error"] += 1
            return out
        if not t3.key() >= t2.key():
            event("order_error", ORDER_SLAVE)
            self.cnt["order_error"] += 1
            return out
        if i21 is None:
            return out
        i43, _ = interval(t4, t3)
        if i43 is None:
            if time_valid:
                event("range_fault", RANGE_DELAY)
            return out
        rt = s64(i21 + i43 - c_sync - c_dresp)
        if rt <= 0:
            event("order_error", ORDER_ROUND_TRIP)
            self.cnt["order_error"] += 1
            return out
        if rt >= cfg["rt_limit"] * FRAC:
            event("range_fault", RANGE_ROUND_TRIP)
            return out
        if self.outlier(p.rt_window, rt, cfg["rt_thr"]):
            event("rt_outlier")
            self.cnt["outlier"] += 1
            return out
        n = rec.port
        p.round_trip = rt
        fixed = cfg["tx_local"][n] + cfg["rx_local"][n] + cfg["tx_peer"][n] + cfg["rx_peer"][n]
        fiber = s64(rt - fixed)
        fiber_ms = (fiber * self.q[n]) >> 32
        p.delay = s64(fiber_ms + cfg["tx_peer"][n] + cfg["rx_local"][n])
        return out
