"""Reference model of the DDMTD detector, per helper edge, in femtoseconds."""

import bisect

REF_PERIOD_FS = 16_000_000


class IdealClock:
    """Rising edges at start + k * period, high for the first half."""

    def __init__(self, start, period=REF_PERIOD_FS):
        self.start = start
        self.period = period

    def value(self, t):
        if t <= self.start:
            return 0
        return 1 if (t - self.start) % self.period < self.period // 2 else 0


class EdgeClock:
    """A clock given by its transitions (time, value), low before the first."""

    def __init__(self, transitions):
        self.times = [t for t, _ in transitions]
        self.values = [v for _, v in transitions]

    def value(self, t):
        i = bisect.bisect_left(self.times, t)
        return self.values[i - 1] if i else 0


def helper_period_fs(log2n):
    n = 1 << log2n
    period = REF_PERIOD_FS * (n + 1)
    assert period % n == 0, "helper period must be a whole number of fs"
    return period // n


class Deglitcher:
    """The tag rule of one channel, one helper sample at a time.

    A level is accepted once it holds for limit = max(thr, 2) samples. A
    transition starts at the first sample that leaves the accepted level and
    settles when the new level holds for limit samples, or falls back when
    the old level does. The tag is the index of the first high sample of a
    rising transition plus the low samples among its first limit samples.
    Any old-level sample limit or more samples into a transition is a glitch,
    reported with the next tag. A channel starts with no accepted level
    unless state says otherwise.
    """

    def __init__(self, thr, state="start"):
        self.limit = max(thr, 2)
        self.state = state
        self.run = 0
        self.previous = 0
        self.first = self.age = self.zeros = 0
        self.pending = False

    def push(self, k, s):
        """Sample s at helper index k. Returns (raw_tag, glitch) when a rising edge settles."""
        limit = self.limit
        tag = None
        if self.state == "start":
            self.run = 0 if s else self.run + 1
            if self.run >= limit:
                self.state = "low"
        elif self.state in ("low", "high"):
            if s != (self.state == "high"):
                self.state = "rise" if s else "fall"
                self.first, self.age, self.zeros, self.run = k, 0, 0, 1
        else:
            rising = self.state == "rise"
            self.age += 1
            self.run = self.run + 1 if s == self.previous else 1
            if s != rising:
                if self.age < limit:
                    self.zeros += 1
                else:
                    self.pending = True
            if self.run >= limit and s == rising:
                if rising:
                    tag = (self.first + self.zeros, self.pending)
                    self.pending = False
                self.state = "high" if rising else "low"
            elif self.run >= limit:
                self.state = "low" if rising else "high"
        self.previous = s
        return tag


def deglitch(samples, thr):
    """Edge tags of one channel from its samples [(helper_index, value)].

    Returns [(emit_index, raw_tag, glitch)], where raw_tag still lacks the
    counter origin and the modulo.
    """
    deglitcher = Deglitcher(thr)
    out = []
    for k, s in samples:
        tag = deglitcher.push(k, s)
        if tag is not None:
            out.append((k,) + tag)
    return out


def channel_tags(clock, helper_start, helper_period, first_index, last_index, thr):
    """Model tags [(emit_time_fs, raw_tag, glitch)] of one channel."""
    samples = [(k, clock.value(helper_start + k * helper_period))
               for k in range(first_index, last_index)]
    return [(helper_start + k * helper_period, raw, g)
            for k, raw, g in deglitch(samples, thr)]


def wrap_phase_error_fs(phase, delay_fs, log2n):
    """Measured phase minus the true delay, wrapped into half a cycle."""
    lsb = REF_PERIOD_FS >> log2n
    err = (phase * lsb - delay_fs) % REF_PERIOD_FS
    if err >= REF_PERIOD_FS // 2:
        err -= REF_PERIOD_FS
    return err
