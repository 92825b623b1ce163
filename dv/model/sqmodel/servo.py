"""Bit-exact model of the servo loops, one call per loop update."""

from .timefmt import signed

# Phases and offsets are in 2^-16 ns, gains signed Q8.24, DAC codes 16 bits.
CYCLE = 1 << 20
DAC_CENTRE = 32768
COUNT_MAX = 0xFFFF
S32_MIN, S32_MAX = -(1 << 31), (1 << 31) - 1
HELPER, MAIN, TIME = 0, 1, 2
STAGE_LOCKED = 4
SAT_COUNT = 16
# step limit while the sequencer is in TIME_ACQUIRE, 9 ns
ACQUIRE_STEP_LIMIT = 9 << 16
MARK_TOP = (1 << 32) - 1


def sat32(value):
    return max(S32_MIN, min(S32_MAX, value))


def gain_term(error, gain, shift):
    """error * gain / 2^shift, rounded toward zero, saturated to +-(2^31 - 1)."""
    magnitude = min((abs(error) * abs(gain)) >> shift, S32_MAX)
    return -magnitude if (error < 0) != (gain < 0) else magnitude


def pi_update(acc, error, kp, ki, offset, low, high, frac):
    """One PI update. Returns (new integrator, output, clamped)."""
    shift, out_shift = (8, 16) if frac else (24, 0)
    p_term = gain_term(error, kp, shift)
    i_term = gain_term(error, ki, shift)
    acc_try = sat32(acc + i_term)
    out_try = ((p_term + acc_try) >> out_shift) + offset
    freeze = (out_try > high and i_term > 0) or (out_try < low and i_term < 0)
    acc_new = acc if freeze else acc_try
    out = ((p_term + acc_new) >> out_shift) + offset
    if out < low:
        return acc_new, low, True
    if out > high:
        return acc_new, high, True
    return acc_new, out, False


def clamp(code, low, high):
    return low if code < low else high if code > high else code


class ServoModel:
    def __init__(self, log2n, cfg, freq_mem_log2=6, sat_count=SAT_COUNT):
        self.log2n = log2n
        self.scale = 20 - log2n
        self.cfg = dict(cfg)
        self.fm_log2 = freq_mem_log2
        self.acc = [0, 0, 0]
        self.helper_setpoint = 0
        self.helper_reload = True
        self.helper_code = clamp(DAC_CENTRE, cfg["helper_dac_min"], cfg["helper_dac_max"])
        self.main_code = clamp(DAC_CENTRE, cfg["main_dac_min"], cfg["main_dac_max"])
        self.sat_count = max(sat_count, 1)
        self.clamp_run = [0, 0]
        self.base = 0
        self.base_pending = False
        self.correction = 0
        self.applied = 0
        self.ramp_left = 0
        self.beat_count = 0
        self.episode = False
        self.mark = MARK_TOP
        self.progress = False
        self.fm = 0
        self.fm_count = 0
        self.fm_valid = False

    # helper loop

    def helper_reference_changed(self):
        self.helper_reload = True

    def helper_update(self, tag):
        n = 1 << self.log2n
        if self.helper_reload:
            self.helper_setpoint = tag
            self.helper_reload = False
            err = error = 0
        else:
            err = signed(tag - self.helper_setpoint, self.log2n) << self.scale
            error = signed(self.helper_setpoint - tag, self.log2n) << self.scale
        c = self.cfg
        self.acc[HELPER], value, clamped = pi_update(
            self.acc[HELPER], error, c["helper_kp"], c["helper_ki"], DAC_CENTRE,
            c["helper_dac_min"], c["helper_dac_max"], True)
        entered = self._count_clamp(HELPER, clamped)
        self.helper_code = value
        assert 0 <= tag < n
        return err, value, clamped, entered

    def _count_clamp(self, loop, clamped):
        """Count clamped updates in a row. True when the loop becomes saturated."""
        before = self.clamp_run[loop]
        self.clamp_run[loop] = min(before + 1, self.sat_count) if clamped else 0
        return self.clamp_run[loop] == self.sat_count and before != self.sat_count

    @property
    def helper_sat(self):
        return self.clamp_run[HELPER] == self.sat_count

    @property
    def main_sat(self):
        return self.clamp_run[MAIN] == self.sat_count

    # main loop

    def engage(self, main):
        """main_engage (main=True) or time_engage."""
        self.base_pending = True
        self.correction = 0
        self.applied = 0
        self.ramp_left = 0
        self.beat_count = 0
        self.acc[TIME] = 0
        self.episode = False
        self.mark = MARK_TOP
        self.progress = False

    def ramp_step(self):
        """Move the applied correction by pending / beats left, rounded toward zero."""
        pending = signed(self.correction - self.applied, 32)
        divisor = max(self.ramp_left, 1)
        step = abs(pending) // divisor
        self.applied = (self.applied + (-step if pending < 0 else step)) % (1 << 32)
        self.ramp_left = max(self.ramp_left - 1, 0)
        self.beat_count = min(self.beat_count + 1, COUNT_MAX)

    def main_update(self, phase, stage):
        measured = phase << self.scale
        if self.base_pending:
            self.base = measured
            self.base_pending = False
        self.ramp_step()
        setpoint = (self.base + self.applied) % CYCLE
        err = signed(measured - setpoint, 20)
        error = signed(setpoint - measured, 20)
        c = self.cfg
        self.acc[MAIN], value, clamped = pi_update(
            self.acc[MAIN], error, c["main_kp"], c["main_ki"], DAC_CENTRE,
            c["main_dac_min"], c["main_dac_max"], True)
        entered = self._count_clamp(MAIN, clamped)
        self.main_code = value
        if stage == STAGE_LOCKED:
            self._freq_mem(value)
        return err, value, clamped, entered

    def _freq_mem(self, code):
        if self.fm_count == 0:
            self.fm = code << 16
        else:
            self.fm = (self.fm + ((((code << 16) - self.fm)) >> self.fm_log2)) % (1 << 32)
        full = 1 << self.fm_log2
        if self.fm_count < full:
            self.fm_count += 1
        if self.fm_count == full:
            self.fm_valid = True

    def freq_mem_code(self):
        return min(0xFFFF, (self.fm + (1 << 15)) >> 16)

    def holdover_entry(self):
        self.clamp_run[MAIN] = 0
        if self.fm_valid:
            c = self.cfg
            self.main_code = clamp(self.freq_mem_code(), c["main_dac_min"], c["main_dac_max"])
            return self.main_code
        return None

    def setpoint(self):
        return (self.base + self.correction) % (1 << 32)

    # time loop

    def offset_update(self, offset, step_allow, time_valid, acquiring=False):
        """One accepted offset. Returns (step_ns or None, backward_event), and
        leaves the slew progress pulse of the update in self.progress."""
        c = self.cfg
        backward = offset > 0
        big = abs(offset) > (c["step_threshold"] << 16)
        step_big = big or (acquiring and abs(offset) > ACQUIRE_STEP_LIMIT)
        cycles = (offset + (CYCLE >> 1)) >> 20
        self.progress = False
        if step_big and cycles and step_allow and (not backward or not time_valid):
            self.acc[TIME] = 0
            self.episode = False
            return -cycles * 16, False
        backward_slew = big and backward and time_valid
        event = backward_slew and not self.episode
        self.episode = backward_slew
        slew = min(c["slew_limit"], (CYCLE >> 1) - 1)
        self.acc[TIME], value, clamped = pi_update(
            self.acc[TIME], sat32(offset), c["time_kp"], c["time_ki"], 0, -slew, slew, False)
        magnitude = min(abs(offset), MARK_TOP)
        if clamped and magnitude + (slew >> 1) < self.mark:
            self.mark = magnitude
            self.progress = True
        self.correction = (self.correction - value) % (1 << 32)
        self.ramp_left = self.beat_count
        self.beat_count = 0
        return None, event
