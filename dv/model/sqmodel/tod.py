"""Cycle model of the time of day, written from its unit description."""

from .timefmt import FRAC, NS_PER_SEC, signed

SEC_LOW = NS_PER_SEC * FRAC          # one second in 2^-16 ns
CYCLE = 16 * FRAC
SEC_MOD = 1 << 48
TRIM_MAX = (1 << 19) - 1
TRIM_MIN = -(1 << 19)
ALIGN_TRIM = 4096
DIVIDE_CYCLES = 30


def reduce_steps(period_ns):
    steps = 0
    while (period_ns << steps) < NS_PER_SEC:
        steps += 1
    return steps


class Inputs:
    """Inputs of one cycle; every field defaults to idle."""

    def __init__(self, **kw):
        self.cfg_trim = 0
        self.cfg_pps_enable = 1
        self.cfg_pps_width = 0
        self.main_engaged = 0
        self.align_req = 0
        self.servo_step = None      # signed ns
        self.coarse_set = None      # (sec, ns), from the delay engine
        self.host_step = None
        self.host_set = None
        self.host_invalidate = 0
        for key, value in kw.items():
            if not hasattr(self, key):
                raise KeyError(key)
            setattr(self, key, value)


class TodModel:
    """State after each rising edge. `time` is the true time in 2^-16 ns,
    never wrapped, so PPS crossings are plain floor divisions."""

    def __init__(self, pps_period_ns):
        self.period = pps_period_ns * FRAC
        self.reduce = reduce_steps(pps_period_ns)
        self.time = 0
        self.epoch = 0
        self.valid = 0
        self.pps_tick = 0
        self.pps_out = 0
        self.pps_count = 0
        self.pps_enable = 0
        self.busy_until = None    # last busy cycle
        self.pending = None       # (apply cycle, kind, data, from_host)
        self.cycle = 0
        self.servo_step_refused = 0
        self.servo_step_dropped = 0
        self.host_refused = 0
        self.applied = []         # (cycle the new time appears, kind, adjustment)
        self.refusals = []
        self.host_refusals = []

    # visible values
    def tod(self):
        wrapped = self.time % (SEC_MOD * SEC_LOW)
        sec, low = divmod(wrapped, SEC_LOW)
        return (sec << 46) | low

    def on_grid(self):
        return int(self.time % CYCLE == 0)

    def busy(self):
        return int(self.pending is not None)

    def increment(self, inp):
        if inp.main_engaged:
            return CYCLE
        if inp.align_req:
            off = self.time % CYCLE
            if off == 0:
                return CYCLE
            return CYCLE + min(ALIGN_TRIM, CYCLE - off)
        return CYCLE + max(TRIM_MIN, min(TRIM_MAX, signed(inp.cfg_trim, 32)))

    def step(self, inp):
        """Advance one rising edge with the inputs held during the cycle."""
        now = self.cycle
        servo_refused = servo_dropped = host_refused = 0

        # arbitration
        host_any = inp.host_set is not None or inp.host_step is not None
        servo_any = inp.coarse_set is not None or inp.servo_step is not None
        taken = None
        if self.pending is not None:
            host_refused |= host_any
            servo_dropped |= servo_any
        else:
            if inp.host_set is not None:
                taken = ("set", inp.host_set, True)
                host_refused |= inp.host_step is not None
            elif inp.host_step is not None:
                taken = ("step", inp.host_step, True)
            elif inp.coarse_set is not None:
                taken = ("set", inp.coarse_set, False)
                servo_dropped |= inp.servo_step is not None
            elif inp.servo_step is not None:
                taken = ("step", inp.servo_step, False)
            if host_any and servo_any:
                servo_dropped = 1

        new_pending = self.pending
        if taken is not None:
            kind, data, from_host = taken
            if kind == "step":
                value = signed(data, 64) & ~15
                if value < 0 and self.valid:
                    if from_host:
                        host_refused = 1
                    else:
                        servo_refused = 1
                else:
                    apply_at = now + 1 + DIVIDE_CYCLES + 1 + self.reduce
                    new_pending = (apply_at, "step", value * FRAC, from_host)
            else:
                sec, ns = data
                if ns >= NS_PER_SEC:
                    if from_host:
                        host_refused = 1
                    else:
                        servo_refused = 1
                else:
                    target = sec * SEC_LOW + (ns & ~15) * FRAC
                    # the difference is taken against the time of the next cycle
                    new_pending = (now + 1, "diff", target, from_host)

        # set difference, one cycle after the request
        pending = new_pending
        if self.pending is not None and self.pending[1] == "diff" and self.pending[0] == now:
            _, _, target, from_host = self.pending
            current = self.time % (SEC_MOD * SEC_LOW)
            sec_now, low_now = divmod(current, SEC_LOW)
            tsec, tlow = divmod(target, SEC_LOW)
            borrow = 1 if tlow < low_now else 0
            adj_sec = (tsec - sec_now - borrow) % SEC_MOD
            adj_low = tlow - low_now + borrow * SEC_LOW
            adj = signed(adj_sec, 48) * SEC_LOW + adj_low
            if self.valid and adj < 0:
                if from_host:
                    host_refused = 1
                else:
                    servo_refused = 1
                pending = None
            else:
                pending = (now + 1 + self.reduce, "set", adj, from_host)

        # counter
        inc = self.increment(inp)
        old = self.time
        new = old + inc
        applied = None
        if self.pending is not None and self.pending[1] in ("step", "set") and self.pending[0] == now:
            applied = self.pending
            new += applied[2]
            pending = None
        fire = int(new > old and new // self.period > old // self.period)

        self.time = new
        if applied is not None:
            self.epoch = (self.epoch + 1) & 15
            self.applied.append((now + 1, applied[1], applied[2]))
        if inp.host_invalidate:
            self.valid = 0
        elif applied is not None and applied[1] == "set":
            self.valid = 1

        # PPS
        # enable and width are taken at the tick and act from that pulse on
        if fire:
            count = inp.cfg_pps_width & 0xFFFFFFFF
            self.pps_enable = int(bool(inp.cfg_pps_enable))
        else:
            count = max(self.pps_count - 1, 0)
        self.pps_count = count
        self.pps_tick = fire
        self.pps_out = int(self.pps_enable and count != 0)

        self.pending = pending
        self.servo_step_refused = servo_refused
        self.servo_step_dropped = servo_dropped
        self.host_refused = host_refused
        if servo_refused or host_refused:
            self.refusals.append(now + 1)
        if host_refused:
            self.host_refusals.append(now + 1)
        self.cycle = now + 1
