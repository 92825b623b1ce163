"""Receive path: comma alignment by bit-slip, synchronization, decoding and framing."""

import random
import sys
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))

from sqmodel import code8b10b as m  # noqa: E402
from sqmodel.pcs import ReceiveModel, SerdesRx, SyncModel, expected_slide  # noqa: E402

RX_LATENCY = 3  # SQ_PCS_RX_LATENCY
BAD_GROUP = m.code_to_int("1111100000")


class Source:
    """Code groups of a link partner, with ordered sets kept on even positions."""

    def __init__(self):
        self.enc = m.Encoder(0)
        self.groups = []     # (code, octet, is_k) in stream order
        self.config = None

    def group(self, octet, is_k=False, corrupt=0):
        code = self.enc.code(octet, is_k) ^ corrupt
        self.groups.append((code, octet, is_k))

    def bad(self, count=1):
        """Groups in neither column. The transmitter's disparity follows the
        sub-block rules, as the receiver's does."""
        for _ in range(count):
            self.groups.append((BAD_GROUP, None, None))
            self.enc.rd = m.rd_after(BAD_GROUP, self.enc.rd)

    def idle(self, count=1):
        for _ in range(count):
            assert len(self.groups) % 2 == 0
            positive = self.enc.rd == 1
            self.group(m.K28_5, True)
            self.group(m.D5_6 if positive else m.D16_2)

    def config_sets(self, word, count):
        for i in range(count):
            assert len(self.groups) % 2 == 0
            self.group(m.K28_5, True)
            self.group(m.D21_5 if i % 2 == 0 else m.D2_2)
            self.group(word & 0xFF)
            self.group(word >> 8)

    def frame(self, payload, ending="normal", errors=(), corrupt=(), odd_start=False):
        """/S/, six more preamble octets, SFD and payload, then the ending."""
        assert len(self.groups) % 2 == int(odd_start)
        self.group(m.K27_7, True)
        for i, octet in enumerate([0x55] * 6 + [0xD5] + list(payload)):
            if i in errors:
                self.group(m.K30_7, True)
            else:
                self.group(octet, False, corrupt=0x3FF if i in corrupt else 0)
        if ending == "normal":
            self.group(m.K29_7, True)
            self.group(m.K23_7, True)
            if len(self.groups) % 2:
                self.group(m.K23_7, True)
        elif ending == "extend":
            self.group(m.K29_7, True)
            for _ in range(5):
                self.group(m.K23_7, True)
            if len(self.groups) % 2:
                self.group(m.K23_7, True)
        elif ending == "early":
            if len(self.groups) % 2:
                self.group(0x00)
        elif ending == "burst":
            self.group(m.K29_7, True)
            self.group(m.K23_7, True)
            if len(self.groups) % 2:
                self.group(m.K23_7, True)
            # /R/ /R/ /S/ starts the next frame at once
            self.group(m.K23_7, True)
            self.group(m.K23_7, True)
        elif ending == "burst_odd":
            # as above, with the next /S/ in lane 1
            self.group(m.K29_7, True)
            self.group(m.K23_7, True)
            self.group(m.K23_7, True)
            if len(self.groups) % 2 == 0:
                self.group(m.K23_7, True)


class Link:
    """Drives serdes_rx_data word by word through the SerDes model."""

    def __init__(self, dut, rng, offset):
        self.dut = dut
        self.rng = rng
        self.serdes = SerdesRx(rng, late_boundary=True)
        self.serdes.restart(offset)
        self.source = Source()
        self.pushed = 0
        self.cycle = 0
        self.out = []           # per cycle: (dv, er, rxd, sync, slide)
        self.filler = lambda source: source.idle(4)
        self.sampled = []       # per cycle: word driven for the next edge

    def feed(self):
        groups = self.source.groups
        while self.serdes.available() < 80:
            if self.pushed == len(groups):
                self.filler(self.source)
            new = groups[self.pushed:]
            self.serdes.push_groups([g[0] for g in new])
            self.pushed = len(groups)

    async def down(self, count):
        """Random words, as a SerDes gives with no signal; True if sync dropped."""
        lost = False
        for _ in range(count):
            await FallingEdge(self.dut.clk)
            if int(self.dut.serdes_rx_bitslip.value):
                self.serdes.pulse()
            lost = lost or int(self.dut.rx_sync.value) == 0
            self.out.append((0, 0, 0, int(self.dut.rx_sync.value), int(self.dut.rx_bitslide.value)))
            word = self.rng.getrandbits(20)
            self.serdes.cycle += 1
            self.sampled.append(word)
            self.dut.serdes_rx_data.value = word
        return lost

    async def cycles(self, count, until=None):
        for _ in range(count):
            await FallingEdge(self.dut.clk)
            if int(self.dut.serdes_rx_bitslip.value):
                self.serdes.pulse()
            self.out.append((int(self.dut.rx_dv.value), int(self.dut.rx_er.value),
                             int(self.dut.rxd.value), int(self.dut.rx_sync.value),
                             int(self.dut.rx_bitslide.value)))
            self.feed()
            word = self.serdes.next_word()
            self.sampled.append(word)
            self.dut.serdes_rx_data.value = word
            self.cycle += 1
            if until is not None and until():
                return True
        return False


async def start(dut, xmit="DATA"):
    cocotb.start_soon(Clock(dut.clk, 16, unit="ns").start())
    dut.rst.value = 1
    dut.serdes_rx_data.value = 0
    dut.xmit_data.value = int(xmit == "DATA")
    dut.xmit_config.value = int(xmit == "CONFIG")
    for _ in range(3):
        await FallingEdge(dut.clk)
    dut.rst.value = 0


async def reset(dut):
    dut.rst.value = 1
    await FallingEdge(dut.clk)
    await FallingEdge(dut.clk)
    dut.rst.value = 0


def lanes(out, start=0):
    """Flatten per-cycle outputs into per-lane (dv, er, rxd)."""
    flat = []
    for dv, er, rxd, _, _ in out[start:]:
        flat.append((dv & 1, er & 1, rxd & 0xFF))
        flat.append((dv >> 1, er >> 1, rxd >> 8))
    return flat


def model_outputs(groups, xmit="DATA", sync=None):
    """Run the receive model over code groups from an idle, even point. With a
    SyncModel the receive model also sees its sync_status, otherwise sync is
    taken as OK throughout."""
    model = ReceiveModel()
    rd = 0
    for i, (code, _, _) in enumerate(groups):
        status, octet, is_k = m.classify(code, rd)
        even = i % 2 == 0
        # carrier_detect: an even group two or more bits away from /K28.5/
        carrier = even and bin(code ^ m.encode(m.K28_5, True, rd)[0]).count("1") >= 2
        sync_ok = True if sync is None else sync.step(code, rd)
        rd = m.rd_after(code, rd)
        model.feed((octet, is_k, status), even, sync_ok, xmit, carrier)
    return model


def compare_lanes(want, got):
    """Match model and DUT lanes from the first /S/ on and return the model
    index reached. rxd is a don't-care while rx_dv and rx_er are both low."""
    sop_want = next(i for i, o in enumerate(want) if o[0] == 1)
    sop_got = next(i for i, o in enumerate(got) if o[0] == 1)
    last_dv = max(i for i, o in enumerate(want) if o[0] == 1)
    n = min(len(want) - sop_want, len(got) - sop_got)
    assert sop_want + n > last_dv + 8, f"only {n} groups compared"
    mismatches = []
    for i in range(n):
        w = want[sop_want + i]
        g = got[sop_got + i]
        wm = w if (w[0] or w[1]) else (0, 0, None)
        gm = g if (g[0] or g[1]) else (0, 0, None)
        if wm != gm:
            mismatches.append((i, w, g))
    assert not mismatches, f"{len(mismatches)} mismatches, first {mismatches[:6]}"
    return sop_want + n


@cocotb.test()
async def rx_align_all_positions(dut):
    """Alignment from each of the 20 word phases, bit-slide checked against the pulses."""
    rng = random.Random(0x5200)
    await start(dut)
    for offset in range(20):
        await reset(dut)
        link = Link(dut, rng, offset)
        synced = await link.cycles(2000, until=lambda: link.out[-1][3] == 1)
        assert synced, f"offset {offset}: no sync"
        await link.cycles(20)
        assert not link.serdes.violations, f"bit-slip spacing violated at {link.serdes.violations}"
        slide = link.out[-1][4]
        assert slide == link.serdes.slips, f"offset {offset}: slide {slide}, pulses {link.serdes.slips}"
        assert slide == expected_slide((20 - offset) % 20), f"offset {offset}: slide {slide}"
        # idle on the GMII side once aligned
        assert all(o[0] == 0 and o[1] == 0 for o in link.out[-10:])
        dut._log.info("offset %d: slide %d after %d cycles", offset, slide, link.cycle)


@cocotb.test()
async def rx_relink_new_phase(dut):
    """A new word phase after link-up costs sync, and the slide keeps counting
    the SerDes slips, modulo 20."""
    rng = random.Random(0x5201)
    await start(dut)
    await reset(dut)
    link = Link(dut, rng, 7)
    assert await link.cycles(2000, until=lambda: link.out[-1][3] == 1)
    assert link.out[-1][4] == 7
    total = 7
    for new_offset in (13, 0, 19, 2):
        link.pushed = 0
        link.source = Source()
        assert await link.down(300), "sync not lost while the link is down"
        link.serdes.restart(new_offset)
        assert await link.cycles(2000, until=lambda: link.out[-1][3] == 1), "no re-sync"
        await link.cycles(4)
        total = (total + new_offset) % 20
        assert link.out[-1][4] == link.serdes.slips == total
        assert not link.serdes.violations


@cocotb.test()
async def rx_loss_of_sync(dut):
    """Three bad groups keep sync, four close together lose it; re-sync follows."""
    rng = random.Random(0x5202)
    await start(dut)
    await reset(dut)
    link = Link(dut, rng, 5)
    assert await link.cycles(2000, until=lambda: link.out[-1][3] == 1)
    await link.cycles(10)
    src = link.source

    # bad groups spaced by more than four good ones never drop sync
    for _ in range(6):
        src.idle(2)
        src.bad(1)
        src.group(0x00)
        src.idle(3)
    await link.cycles(80)
    assert all(o[3] == 1 for o in link.out[-70:]), "sync lost on sparse errors"

    # three bad groups, then four good ones for each of the three levels, then
    # three bad again: still in sync
    src.idle(2)
    src.bad(3)
    src.group(0x00)
    src.idle(6)
    src.bad(3)
    src.group(0x00)
    src.idle(6)
    await link.cycles(60)
    assert all(o[3] == 1 for o in link.out[-50:]), "sync lost on three bad groups"

    # four bad groups in a row
    src.idle(2)
    src.bad(4)
    src.idle(20)
    lost = await link.cycles(60, until=lambda: link.out[-1][3] == 0)
    assert lost, "sync kept through four bad groups"
    # no pulse was needed, so the bit-slide is unchanged
    assert await link.cycles(200, until=lambda: link.out[-1][3] == 1), "no re-sync"
    assert link.out[-1][4] == link.serdes.slips == 5


@cocotb.test()
async def rx_sync_lost_while_receiving(dut):
    """A /C/ cut short in data mode takes the receiver to RX_INVALID with
    receiving set, so a loss of sync there gives one group of rx_er. A loss
    on plain idles gives none."""
    rng = random.Random(0x5206)
    await start(dut)
    await reset(dut)
    link = Link(dut, rng, 9)
    assert await link.cycles(2000, until=lambda: link.out[-1][3] == 1)
    await link.cycles(10)
    src = link.source
    first = len(src.groups)
    src.idle(8)
    src.frame([rng.randrange(256) for _ in range(30)])
    src.idle(6)

    # bad groups in lane 1 lower the sync level without a false carrier
    def idle_with_bad(count):
        for _ in range(count):
            src.group(m.K28_5, True)
            src.bad(1)

    # cut in RX_CC, sync lost on the next even group
    idle_with_bad(2)
    src.group(m.K28_5, True)
    src.group(m.D21_5)
    src.group(0x20)
    src.bad(1)
    src.bad(2)
    src.idle(12)

    # cut in RX_CB, sync lost on the odd group after it
    idle_with_bad(2)
    src.group(m.K28_5, True)
    src.group(m.D21_5)
    src.bad(2)
    src.idle(12)

    # cut in RX_CD, after four good groups raised the level once
    idle_with_bad(3)
    src.group(m.K28_5, True)
    src.group(m.D21_5)
    src.group(0x20)
    src.group(0x01)
    src.bad(2)
    src.idle(12)

    # sync lost on idles, not receiving
    idle_with_bad(4)
    src.idle(12)
    last = len(src.groups)
    await link.cycles(300)

    # the filler idles added while running are left out
    model = model_outputs(src.groups[first:last], sync=SyncModel(acquired=True))
    want = model.out
    reached = compare_lanes(want, lanes(link.out))
    assert reached == len(want), f"compared up to group {reached} of {len(want)}"
    link_failed_er = [i for i, o in enumerate(want) if o[:2] == (0, 1)]
    assert len(link_failed_er) == 3, f"model gives rx_er alone at {link_failed_er}"
    sync = [o[3] for o in link.out]
    drops = sum(1 for a, b in zip(sync, sync[1:]) if a and not b)
    assert drops == 4, f"{drops} losses of sync, 4 expected"


@cocotb.test()
async def rx_framing(dut):
    """Frames, /V/, code errors, early end, false carrier, extension and bursts
    against the Clause 36 receive model."""
    rng = random.Random(0x5203)
    await start(dut)
    await reset(dut)
    link = Link(dut, rng, 11)
    assert await link.cycles(2000, until=lambda: link.out[-1][3] == 1)
    await link.cycles(10)
    src = link.source
    # the model starts on idles, where both machines are in step
    first = len(src.groups)
    src.idle(8)
    payload = lambda n: [rng.randrange(256) for _ in range(n)]
    src.frame(payload(60))
    src.idle(3)
    src.frame(payload(61), errors=(20,))
    src.idle(3)
    src.frame(payload(50), corrupt=(12, 30))
    src.idle(3)
    src.frame(payload(47), ending="extend")
    src.idle(3)
    src.frame(payload(52), ending="early")
    src.idle(3)
    # false carrier: a data group where a /K28.5/ is due
    src.group(0x4A)
    src.group(0x4A)
    src.group(0x4A)
    src.group(0x4A)
    src.idle(3)
    src.frame(payload(49), ending="burst")
    src.frame(payload(46))
    src.idle(3)
    src.frame(payload(50), ending="burst_odd")
    src.frame(payload(48), odd_start=True)
    src.idle(3)
    src.frame(payload(64))
    src.idle(12)
    await link.cycles(700)

    model = model_outputs(src.groups[first:])
    want = model.out
    compare_lanes(want, lanes(link.out))
    # the frames did show the cases under test
    assert any(o == (1, 1, o[2]) for o in want), "no error inside a frame"
    assert (0, 1, 0x0E) in want, "no false carrier"
    assert (0, 1, 0x0F) in want, "no carrier extension"


@cocotb.test()
async def rx_latency(dut):
    """Octets leave SQ_PCS_RX_LATENCY edges after the input register samples them."""
    rng = random.Random(0x5204)
    await start(dut)
    await reset(dut)
    link = Link(dut, rng, 0)
    assert await link.cycles(2000, until=lambda: link.out[-1][3] == 1)
    await link.cycles(10)
    link.source.idle(2)
    link.source.frame([0x12] * 50)
    link.source.idle(4)
    s_codes = (m.encode(m.K27_7, True, 0)[0], m.encode(m.K27_7, True, 1)[0])
    await link.cycles(120)
    # word driven in cycle n is sampled at edge n + 1 and read back in cycle
    # n + 1 + latency, so out[n + 1 + latency] shows /S/ as 0x55
    n = next(i for i, w in enumerate(link.sampled) if (w & 0x3FF) in s_codes)
    dv, er, rxd, _, _ = link.out[n + 1 + RX_LATENCY]
    assert dv & 1 and (rxd & 0xFF) == 0x55, f"no /S/ at {RX_LATENCY} edges"
    assert link.out[n + RX_LATENCY][0] == 0


@cocotb.test()
async def rx_negotiation_summary(dut):
    """Received /C/ words, ability, acknowledge and idle matches, and RUDI(INVALID)."""
    rng = random.Random(0x5205)
    await start(dut, xmit="CONFIG")
    await reset(dut)
    link = Link(dut, rng, 3)
    src = link.source
    link.filler = lambda source: source.config_sets(0x01A0, 2)
    assert await link.cycles(2000, until=lambda: link.out[-1][3] == 1)
    await link.cycles(30)
    assert int(dut.an_config_word.value) == 0x01A0
    assert int(dut.an_ability_match.value) == 1
    assert int(dut.an_ack_match.value) == 0
    # acknowledge: the match needs three sets with the bit, so two are not enough
    link.filler = lambda source: source.config_sets(0x41A0, 2)
    await link.cycles(80, until=lambda: int(dut.an_config_word.value) == 0x41A0)
    # a new word arrives every two cycles
    await link.cycles(2)
    assert int(dut.an_ack_match.value) == 0, "acknowledge matched on two sets"
    assert await link.cycles(3, until=lambda: int(dut.an_ack_match.value) == 1)
    assert int(dut.an_ability_match.value) == 1
    link.filler = lambda source: source.idle(4)
    assert await link.cycles(120, until=lambda: int(dut.an_idle_match.value) == 1)
    assert int(dut.an_ability_match.value) == 0
    assert int(dut.an_ack_match.value) == 0
    # a /S/ while negotiating is RUDI(INVALID)
    src.config_sets(0x41A0, 2)
    src.frame([0] * 10)
    src.idle(4)
    seen = await link.cycles(100, until=lambda: int(dut.an_invalid.value) == 1)
    assert seen, "no RUDI(INVALID)"
