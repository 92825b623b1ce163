"""Bus drivers and monitors for the frame engine tests."""

import sys
from pathlib import Path

from cocotb.triggers import ReadOnly, RisingEdge

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))

from sqmodel import eth, ptp  # noqa: E402
from sqmodel.timefmt import NS_PER_SEC  # noqa: E402

TS_W = 94
HANDLED = (ptp.SYNC, ptp.DELAY_REQ, ptp.FOLLOW_UP, ptp.DELAY_RESP, ptp.ANNOUNCE)
PEER_MAC = bytes.fromhex("020000000001")
PEER_IP = bytes([10, 0, 0, 1])
PEER_IP6 = bytes.fromhex("fe800000000000000000000000000002")


def frame_of(m, transport, **options):
    """A frame as a peer sends it, no FCS; `options` as for eth.ptp_frame."""
    options.setdefault("src_ip", PEER_IP)
    options.setdefault("src_ip6", PEER_IP6)
    return eth.ptp_frame(PEER_MAC, m.pack(), m.msg_type < 8, ptp.transport_name(transport),
                         **options)


def ts_pack(sec, ns, frac):
    return (sec << 46) | (ns << 16) | frac


def ts_unpack(value):
    return value >> 46, (value >> 16) & ((1 << 30) - 1), value & 0xFFFF


def random_ts(rng):
    return ts_pack(rng.randrange(1 << 48), rng.randrange(NS_PER_SEC), rng.randrange(1 << 16))


def words(data):
    """Split a frame into bus words: (data, keep), the earlier byte in bits 7:0."""
    out = []
    for i in range(0, len(data), 2):
        if i + 1 < len(data):
            out.append((data[i] | (data[i + 1] << 8), 3))
        else:
            out.append((data[i], 1))
    return out


class Clock:
    """Counts rising edges, so that monitors can stamp what they see."""

    def __init__(self, dut):
        self.dut = dut
        self.cycle = 0

    async def run(self):
        while True:
            await RisingEdge(self.dut.clk)
            self.cycle += 1


class RxDriver:
    """Drives the RX frame bus; the bus has no ready and never stalls."""

    def __init__(self, dut, clock, rng):
        self.dut = dut
        self.clock = clock
        self.rng = rng
        self.sent = []   # (frame, status, last cycle)
        self.idle()

    def idle(self):
        d = self.dut
        d.s_rx_valid.value = 0
        d.s_rx_first.value = 0
        d.s_rx_last.value = 0
        d.s_rx_data.value = 0
        d.s_rx_keep.value = 0
        d.s_rx_status.value = 0
        d.s_rx_ts.value = 0
        d.s_rx_ts_epoch.value = 0
        d.s_rx_ts_valid.value = 0

    async def send(self, data, status=0, ts=0, epoch=0, ts_valid=1, gap_chance=0.0):
        """Send one frame; with gap_chance the valid drops between words."""
        d = self.dut
        chunks = words(data)
        for i, (word, keep) in enumerate(chunks):
            while gap_chance and self.rng.random() < gap_chance and i > 0:
                await RisingEdge(d.clk)
                d.s_rx_valid.value = 0
            await RisingEdge(d.clk)
            d.s_rx_valid.value = 1
            d.s_rx_first.value = int(i == 0)
            d.s_rx_last.value = int(i == len(chunks) - 1)
            d.s_rx_data.value = word
            d.s_rx_keep.value = keep
            d.s_rx_status.value = status if i == len(chunks) - 1 else 0
            d.s_rx_ts.value = ts if i == 0 else 0
            d.s_rx_ts_epoch.value = epoch if i == 0 else 0
            d.s_rx_ts_valid.value = ts_valid if i == 0 else 0
        # the bus stays driven, so a following send() goes back-to-back
        await ReadOnly()
        self.sent.append((data, status, self.clock.cycle))

    async def gap(self, cycles):
        for _ in range(cycles):
            await RisingEdge(self.dut.clk)
            self.idle()


class HostMonitor:
    """Collects host decisions as (cycle, forward, ip6_error).

    With `ip6_error` the parser's error pulse is sampled too, and a pulse
    outside a decision cycle is kept in `stray`.
    """

    def __init__(self, dut, clock, ip6_error=False):
        self.dut = dut
        self.clock = clock
        self.ip6_error = ip6_error
        self.decisions = []
        self.stray = []

    async def run(self):
        d = self.dut
        while True:
            await RisingEdge(d.clk)
            await ReadOnly()
            error = int(d.ip6_error.value) if self.ip6_error else 0
            if d.host_fwd_valid.value:
                self.decisions.append((self.clock.cycle, int(d.host_fwd.value), error))
            elif error:
                self.stray.append(self.clock.cycle)


class TxSink:
    """Takes TX frames with random backpressure and answers every tag."""

    def __init__(self, dut, clock, rng, ready_chance=0.8):
        self.dut = dut
        self.clock = clock
        self.rng = rng
        self.ready_chance = ready_chance
        self.hold = False
        self.frames = []         # (cycle of first word, data, tag or None)
        self.spans = []          # (cycle of first word, cycle of last word, words)
        self.completions = []    # pending (due cycle, tag, abort, ts, epoch)
        self.sent_completions = []
        self.abort_next = 0
        self.cpl_delay = (8, 30)
        self.epoch = 0
        self.protocol_errors = []
        dut.m_tx_ready.value = 0
        dut.tx_cpl_valid.value = 0
        dut.tx_cpl_tag.value = 0
        dut.tx_cpl_abort.value = 0
        dut.tx_cpl_ts.value = 0
        dut.tx_cpl_epoch.value = 0

    async def run(self):
        d = self.dut
        current = None
        held = None
        while True:
            await RisingEdge(d.clk)
            ready = 0 if self.hold else int(self.rng.random() < self.ready_chance)
            d.m_tx_ready.value = ready
            due = [c for c in self.completions if c[0] <= self.clock.cycle]
            if due:
                c = due[0]
                self.completions.remove(c)
                d.tx_cpl_valid.value = 1
                d.tx_cpl_tag.value = c[1]
                d.tx_cpl_abort.value = c[2]
                d.tx_cpl_ts.value = c[3]
                d.tx_cpl_epoch.value = c[4]
                self.sent_completions.append(c)
            else:
                d.tx_cpl_valid.value = 0
            await ReadOnly()
            if d.rst.value:
                # a reset cuts the frame in flight and forgets its tag, as the MAC does
                current = None
                held = None
                self.completions.clear()
                continue
            valid = int(d.m_tx_valid.value)
            if valid:
                word = (int(d.m_tx_data.value), int(d.m_tx_first.value), int(d.m_tx_last.value),
                        int(d.m_tx_tag_valid.value), int(d.m_tx_tag.value), int(d.m_tx_keep.value))
                if held is not None and held != word:
                    self.protocol_errors.append(f"word changed while stalled at cycle {self.clock.cycle}")
                held = None if ready else word
            elif held is not None:
                self.protocol_errors.append(f"valid dropped while stalled at cycle {self.clock.cycle}")
                held = None
            if not (valid and ready):
                continue
            data, first, last, tag_valid, tag, keep = word
            if first:
                if current is not None:
                    self.protocol_errors.append("first inside a frame")
                current = {"cycle": self.clock.cycle, "bytes": bytearray(),
                           "tag": tag if tag_valid else None, "words": 0}
                if tag_valid:
                    self.schedule(tag)
            elif current is None:
                self.protocol_errors.append("word outside a frame")
                continue
            elif tag_valid:
                self.protocol_errors.append("tag on a later word")
            current["words"] += 1
            current["bytes"].append(data & 0xFF)
            if keep == 3:
                current["bytes"].append(data >> 8)
            if last:
                self.frames.append((current["cycle"], bytes(current["bytes"]), current["tag"]))
                self.spans.append((current["cycle"], self.clock.cycle, current["words"]))
                current = None

    def schedule(self, tag):
        abort = 0
        if self.abort_next:
            self.abort_next -= 1
            abort = 1
        due = self.clock.cycle + self.rng.randint(*self.cpl_delay)
        self.completions.append((due, tag, abort, random_ts(self.rng), self.epoch))
        self.completions.sort(key=lambda c: c[0])

    def completion_for(self, tag, after_cycle):
        for c in self.sent_completions:
            if c[1] == tag and c[0] >= after_cycle:
                return c
        return None


async def reset(dut, cycles=5):
    dut.rst.value = 1
    for _ in range(cycles):
        await RisingEdge(dut.clk)
    dut.rst.value = 0
    await RisingEdge(dut.clk)
