"""Cycle harness for the ESMC unit, with the port model in lockstep.

Inputs are driven right after a rising edge and outputs read in the read-only
phase of the same cycle. The model takes each input in the cycle the unit
acts on it: link, configuration, PPS ticks and the recovery inputs at once, a
received frame in the cycle of its decision (two cycles after its last word),
and a sent PDU in the cycle the sink takes its first word. The unit's status
lags the model by a few cycles, so it is compared only once nothing has
changed for SETTLE cycles.
"""

import random
import sys
from collections import deque
from dataclasses import replace
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))

from sqmodel import esmc  # noqa: E402
from sqmodel.esmc import (QL_DNU, QL_PRC, QL_SEC, QL_SSU_A, QL_SSU_B, EsmcConfig,  # noqa: E402
                          EsmcPort, ExtTlv)

MAC = bytes.fromhex("020000000001")
PARTNER = bytes.fromhex("001122334455")
CLOCK_ID = 0x020000FFFE000001
LISTED = (QL_PRC, QL_SSU_A, QL_SSU_B, QL_SEC, QL_DNU)

SETTLE = 4
# cycles a PDU the model wants may wait on an idle bus before the unit starts it,
# not counting the tick cycle and the two after it, in which the builder takes
# no request
START_LIMIT = 4
TICK_HOLD = 3

CONFIG_PORTS = {
    "tx_enable": "cfg_tx_enable", "rx_enable": "cfg_rx_enable", "qualify": "cfg_qualify",
    "ext_enable": "cfg_ext_enable", "interval": "cfg_interval", "timeout": "cfg_timeout",
    "wait_to_restore": "cfg_wait_to_restore", "min_ql": "cfg_min_ql",
}
COUNTERS = {"tx_info": "cnt_tx_info", "tx_event": "cnt_tx_event", "rx": "cnt_rx",
            "format_err": "cnt_format_err", "timeout": "cnt_timeout"}
EVENT_PORTS = ((esmc.EVT_ESMC_TIMEOUT, "evt_timeout"), (esmc.EVT_ESMC_QL_FALL, "evt_ql_fall"),
               (esmc.EVT_ESMC_INELIGIBLE, "evt_ineligible"))


def words(data):
    """Frame-bus words (data, keep), the earlier byte in bits 7:0."""
    out = []
    for i in range(0, len(data), 2):
        if i + 1 < len(data):
            out.append((data[i] | (data[i + 1] << 8), 3))
        else:
            out.append((data[i], 1))
    return out


def random_ext(rng):
    return ExtTlv(rng.randrange(256), rng.randrange(1 << 64), rng.randrange(256),
                  rng.randrange(256), rng.randrange(256))


def random_ql(rng, unlisted=0.1):
    if rng.random() < unlisted:
        return rng.choice([q for q in range(16) if q not in LISTED])
    return rng.choice(LISTED)


class Harness:
    def __init__(self, dut, seed, pps_cycles=2000, ready_chance=1.0, config=None):
        self.dut = dut
        self.rng = random.Random(seed)
        self.cycle = 0
        self.cfg = config or EsmcConfig(mac=MAC, clock_identity=CLOCK_ID)
        self.link_up = False
        self.rx_sync = False
        self.is_recovery = False
        self.block_ql = QL_SEC
        self.forward = None
        self.pps_cycles = pps_cycles
        self.ticks = True
        self.next_tick = pps_cycles
        self.tick_cycles = []
        self.ready_chance = ready_chance
        self.force_tick = False

        self.requests = []
        self.rx_queue = deque()
        self.rx_in_frame = False
        self.decisions = {}
        self.in_reset = False
        self.reset_request = 0
        self.clear_request = False

        self.model = None
        self.model_changed = 0
        self.errors = []
        self.accepts = []
        self.decided = []           # (cycle, frame, status, expected accept)
        self.events = []            # (cycle, code, data)
        self.ql_changes = 0
        self.frames = []            # (first cycle, bytes)
        self.expected = deque()     # model records of PDUs whose words are still coming
        self.matched = []           # (first cycle, bytes, model record)
        self.tx_current = None
        self.tx_held = None
        self.tx_idle = 0
        self.pending_run = 0
        self.pending_recent = 0
        self.check_settled = True
        self.track_model = True

    # set-up

    def drive_config(self):
        d = self.dut
        for name, port in CONFIG_PORTS.items():
            getattr(d, port).value = int(getattr(self.cfg, name))
        d.cfg_mac_addr.value = int.from_bytes(self.cfg.mac, "big")
        d.cfg_clock_identity.value = self.cfg.clock_identity

    def drive_forward(self):
        d = self.dut
        f = self.forward
        d.fwd_valid.value = int(f is not None)
        d.fwd_essm.value = f.essm if f else 0
        d.fwd_identity.value = f.identity if f else 0
        d.fwd_flags.value = f.flags if f else 0
        d.fwd_eeec.value = f.eeec if f else 0
        d.fwd_eec.value = f.eec if f else 0

    def new_model(self):
        """A model of the unit just out of reset, with the configuration in force.

        Qualification comes on in a second step, as the unit's eligibility
        leaves reset high and falls in the first cycle.
        """
        self.model = EsmcPort(0, replace(self.cfg, qualify=False))
        self.model.set_block(self.block_ql, self.forward)
        if self.is_recovery:
            self.model.set_recovery(True)
        if self.cfg.qualify:
            self.model.set_config(qualify=True)
        self.model.set_link(self.link_up, self.rx_sync)
        self.events = []
        self.ql_changes = 0
        self.expected.clear()
        self.model_changed = self.cycle

    async def start(self):
        d = self.dut
        cocotb.start_soon(Clock(d.clk, 16, unit="ns").start())
        d.rst.value = 1
        d.pps_tick.value = 0
        d.link_up.value = 0
        d.rx_sync.value = 0
        d.is_recovery.value = 0
        d.block_ql.value = self.block_ql
        d.cnt_clear.value = 0
        d.m_tx_ready.value = 0
        self.rx_idle()
        self.drive_config()
        self.drive_forward()
        for _ in range(4):
            await RisingEdge(d.clk)
        d.rst.value = 0
        self.in_reset = False
        self.new_model()
        await self.step()

    def rx_idle(self):
        d = self.dut
        d.s_rx_valid.value = 0
        d.s_rx_first.value = 0
        d.s_rx_last.value = 0
        d.s_rx_data.value = 0
        d.s_rx_keep.value = 0
        d.s_rx_status.value = 0

    # requests from the test, applied in the next cycle

    def set_link(self, up, sync=None):
        self.requests.append(("link", (bool(up), bool(up if sync is None else sync))))

    def set_config(self, **changes):
        self.requests.append(("config", changes))

    def set_recovery(self, value):
        self.requests.append(("recovery", bool(value)))

    def set_block(self, ql, forward=None):
        self.requests.append(("block", (ql, forward)))

    def clear_counters(self):
        self.clear_request = True

    def tick_now(self):
        self.force_tick = True

    def reset(self, cycles=3):
        self.reset_request = cycles

    def rx_send(self, data, status=0, gap_chance=0.0):
        """Queue one frame; with gap_chance the valid drops between words."""
        chunks = words(data)
        for i, (word, keep) in enumerate(chunks):
            while gap_chance and i > 0 and self.rng.random() < gap_chance:
                self.rx_queue.append(None)
            last = i == len(chunks) - 1
            self.rx_queue.append((word, keep, i == 0, last, status if last else 0,
                                  bytes(data) if last else None))

    def rx_gap(self, cycles):
        self.rx_queue.extend([None] * cycles)

    # one cycle

    async def step(self):
        d = self.dut
        await RisingEdge(d.clk)
        self.cycle += 1
        n = self.cycle
        applied = self.drive(n)
        await ReadOnly()
        self.sample(n, applied)

    async def run(self, cycles):
        for _ in range(cycles):
            await self.step()

    async def run_until(self, condition, limit, what):
        for _ in range(limit):
            if condition():
                return
            await self.step()
        if not condition():
            raise AssertionError(f"cycle {self.cycle}: {what} did not happen within {limit} cycles")

    def drive(self, n):
        d = self.dut
        applied = []

        # reset
        if self.reset_request:
            d.rst.value = 1
            self.reset_request -= 1
            self.in_reset = True
            applied.append(("reset", None))
        elif self.in_reset:
            d.rst.value = 0
            self.in_reset = False
            applied.append(("release", None))

        for kind, value in self.requests:
            if kind == "link":
                self.link_up, self.rx_sync = value
                d.link_up.value = int(value[0])
                d.rx_sync.value = int(value[1])
            elif kind == "config":
                self.cfg = replace(self.cfg, **value)
                self.drive_config()
            elif kind == "recovery":
                self.is_recovery = value
                d.is_recovery.value = int(value)
            elif kind == "block":
                self.block_ql, self.forward = value
                d.block_ql.value = value[0]
                self.drive_forward()
            applied.append((kind, value))
        self.requests = []

        d.cnt_clear.value = int(self.clear_request)
        if self.clear_request:
            applied.append(("clear", None))
        self.clear_request = False

        tick = self.force_tick or (self.ticks and n >= self.next_tick)
        if tick:
            self.next_tick = n + self.pps_cycles
            self.tick_cycles.append(n)
            applied.append(("tick", None))
        self.force_tick = False
        d.pps_tick.value = int(tick)

        # RX words
        entry = self.rx_queue.popleft() if self.rx_queue else None
        if entry is None:
            self.rx_idle()
        else:
            word, keep, first, last, status, frame = entry
            d.s_rx_valid.value = 1
            d.s_rx_first.value = int(first)
            d.s_rx_last.value = int(last)
            d.s_rx_data.value = word
            d.s_rx_keep.value = keep
            d.s_rx_status.value = status
            if first:
                self.rx_in_frame = not self.in_reset
            if last:
                if self.rx_in_frame and not self.in_reset:
                    self.decisions[n + 2] = (frame, status)
                self.rx_in_frame = False

        ready = int(self.rng.random() < self.ready_chance)
        d.m_tx_ready.value = ready
        return applied

    def sample(self, n, applied):
        d = self.dut
        if self.in_reset:
            # every frame on either bus is cut, and no decision is due
            self.decisions.clear()
            self.rx_in_frame = False
            self.tx_current = None
            self.tx_held = None
            self.pending_run = 0
            return
        kinds = [k for k, _ in applied]
        if "release" in kinds:
            self.new_model()
        m = self.model

        # model inputs of this cycle
        if self.track_model:
            for kind, value in applied:
                if kind == "clear":
                    m.clear_counters()
                elif kind == "link":
                    m.set_link(value[0], value[1], time=n)
                elif kind == "config":
                    m.set_config(time=n, **value)
                elif kind == "recovery":
                    m.set_recovery(value, time=n)
                elif kind == "block":
                    m.set_block(value[0], value[1])
            if "tick" in kinds:
                m.pps(time=n)
            if applied and set(kinds) != {"clear"}:
                self.model_changed = n

        # RX decision
        accept = int(d.rx_accept.value)
        decision = self.decisions.pop(n, None)
        if decision is not None:
            frame, status = decision
            parsed = m.receive(frame, status, time=n) if self.track_model else None
            want = int(parsed is not None and parsed.accepted)
            self.decided.append((n, frame, status, want))
            if accept != want:
                self.errors.append(f"cycle {n}: rx_accept {accept}, model {want} for "
                                   f"{frame.hex()} status {status}")
            self.model_changed = n
        elif accept:
            self.errors.append(f"cycle {n}: rx_accept without a frame ending two cycles ago")
        if accept:
            self.accepts.append(n)

        # events and changes
        for code, port in EVENT_PORTS:
            if int(getattr(d, port).value):
                self.events.append((n, code, int(d.evt_data.value)))
        if int(d.ql_change.value):
            self.ql_changes += 1

        self.sample_tx(n)

        # a PDU the model wants must start at once on an idle bus
        pending = self.track_model and m.pending() is not None
        self.pending_recent = n if pending else self.pending_recent
        held = bool(self.tick_cycles) and n - self.tick_cycles[-1] < TICK_HOLD
        if pending and held:
            self.pending_run = 0
        elif pending and self.tx_idle >= 1:
            self.pending_run += 1
            if self.pending_run == START_LIMIT + 1:
                self.errors.append(f"cycle {n}: the model has a PDU to send and the unit "
                                   f"does not start it")
        else:
            self.pending_run = 0

        if self.check_settled and self.track_model and n - self.model_changed >= SETTLE:
            self.compare(n)

    def sample_tx(self, n):
        d = self.dut
        valid = int(d.m_tx_valid.value)
        ready = int(d.m_tx_ready.value)
        self.tx_idle = 0 if valid else self.tx_idle + 1
        if not valid:
            if self.tx_held is not None:
                self.errors.append(f"cycle {n}: valid dropped while stalled")
            self.tx_held = None
            return
        word = (int(d.m_tx_data.value), int(d.m_tx_first.value), int(d.m_tx_last.value),
                int(d.m_tx_keep.value))
        if self.tx_held is not None and self.tx_held != word:
            self.errors.append(f"cycle {n}: word changed while stalled")
        self.tx_held = None if ready else word
        if not ready:
            return
        data, first, last, keep = word
        if keep != 3:
            self.errors.append(f"cycle {n}: keep {keep}")
        if first:
            if self.tx_current is not None:
                self.errors.append(f"cycle {n}: first word inside a PDU")
            self.tx_current = (n, bytearray())
            if self.track_model:
                self.model_changed = n
                if self.model.pending() is None:
                    self.errors.append(f"cycle {n}: a PDU starts that the model does not send "
                                       f"(tx QL {self.model.tx_ql:#x}, "
                                       f"period count {self.model.period_count})")
                    self.expected.append(None)
                else:
                    self.expected.append(self.model.sent(time=n))
        elif self.tx_current is None:
            self.errors.append(f"cycle {n}: word outside a PDU")
            return
        self.tx_current[1].extend((data & 0xFF, data >> 8))
        if last:
            start, body = self.tx_current
            self.tx_current = None
            self.frames.append((start, bytes(body)))
            record = self.expected.popleft() if self.expected else None
            if self.track_model:
                if record is not None and bytes(body) != record.pdu:
                    self.errors.append(f"PDU of cycle {start}:\n  unit  {bytes(body).hex()}\n"
                                       f"  model {record.pdu.hex()}")
                self.matched.append((start, bytes(body), record))

    def compare(self, n):
        d = self.dut
        m = self.model
        got = dict(rx_ql=int(d.sts_rx_ql.value), rx_valid=int(d.sts_rx_valid.value),
                   eligible=int(d.sts_eligible.value), tx_ql=int(d.sts_tx_ql.value),
                   rx_ext_valid=int(d.sts_rx_ext_valid.value))
        want = dict(rx_ql=m.rx_ql, rx_valid=int(m.rx_valid), eligible=int(m.eligible),
                    tx_ql=m.tx_ql, rx_ext_valid=int(m.rx_ext_valid))
        if m.rx_ext_valid:
            e = m.rx_ext
            got["ext"] = (int(d.sts_rx_essm.value), int(d.sts_rx_identity.value),
                          int(d.sts_rx_flags.value), int(d.sts_rx_eeec.value),
                          int(d.sts_rx_eec.value))
            want["ext"] = (e.essm, e.identity, e.flags, e.eeec, e.eec)
        for name, port in COUNTERS.items():
            got[name] = int(getattr(d, port).value)
            want[name] = m.counters[name]
        got["ql_changes"] = self.ql_changes
        want["ql_changes"] = m.ql_changes
        got["events"] = [(c, data) for _, c, data in self.events]
        want["events"] = [(e.code, e.data) for e in m.events]
        if got != want:
            diff = {k: (got[k], want[k]) for k in want if got.get(k) != want[k]}
            self.errors.append(f"cycle {n}: unit against model (unit, model): {diff}")
            # one report per divergence
            self.check_settled = False

    def tx_quiet(self):
        """Nothing is being sent or about to be: the transmit inputs may change."""
        return (not self.requests and self.model.pending() is None
                and self.cycle - self.pending_recent > 3 and self.tx_idle > 3
                and self.tx_current is None)

    def rx_quiet(self):
        return not self.rx_queue and not self.decisions and not self.rx_in_frame

    def near_tick(self, cycle, before=3, after=3):
        return self.next_tick - before <= cycle <= self.next_tick + after or \
            any(t - before <= cycle <= t + after for t in self.tick_cycles[-2:])

    def check(self):
        if self.errors:
            shown = "\n".join(self.errors[:20])
            raise AssertionError(f"{len(self.errors)} errors:\n{shown}")
