"""Whole PCS: auto-negotiation against a link partner, loopback, counters and resets."""

import random
import sys
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, Timer

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))

from sqmodel import code8b10b as m  # noqa: E402
from sqmodel.pcs import SerdesRx  # noqa: E402

LINK_TIMER = 1024
ACK = 0x4000
DEFAULT_ABILITY = 0x0020


class Partner:
    """Clause 37 link partner with its own transmit stream.

    It watches our serdes_tx_data word by word and answers on its own code
    groups, which go through the SerDes model into serdes_rx_data.
    """

    def __init__(self, ability, negotiate=True):
        self.ability = ability
        self.enc = m.Encoder(0)
        self.pending = []
        self.state = "ABILITY_DETECT" if negotiate else "LINK_OK"
        self.timer = 0
        self.count = 0
        self.ack_count = 0
        self.idle_count = 0
        self.last = None
        self.matched = None
        self.received = []      # config words seen from us
        self.frames = []        # frames seen from us, preamble and SFD included
        self.frame = None
        self.rx_rd = 0
        self.rx_half = None
        self.tx_frames = []     # frames to send once LINK_OK
        self.inject = []        # ('code' | 'disp') to put into the idle stream
        self.errors = []
        self.c2 = True

    # our transmit side, decoded
    def watch(self, word):
        groups = []
        for lane in (word & 0x3FF, word >> 10):
            status, octet, is_k = m.classify(lane, self.rx_rd)
            if status != "ok":
                self.errors.append((status, lane))
            self.rx_rd = m.rd_after(lane, self.rx_rd)
            groups.append((octet, is_k))
        (o0, k0), (o1, k1) = groups
        if self.rx_half is not None:
            self._config(o0 | (o1 << 8))
            self.rx_half = None
            return
        if k0 and o0 == m.K28_5 and not k1 and o1 in (m.D21_5, m.D2_2):
            self.rx_half = True
            return
        if k0 and o0 == m.K28_5 and not k1 and o1 in (m.D5_6, m.D16_2):
            self.count = self.ack_count = 0
            self.idle_count += 1
            return
        for octet, is_k in groups:
            if is_k and octet == m.K27_7:
                self.frame = [0x55]
            elif self.frame is not None:
                if is_k:
                    self.frames.append(self.frame)
                    self.frame = None
                else:
                    self.frame.append(octet)

    def _config(self, word):
        self.received.append(word)
        self.idle_count = 0
        if self.last is not None and (word & ~ACK) == (self.last & ~ACK):
            self.count += 1
        else:
            self.count = 1
        if word & ACK and word == self.last:
            self.ack_count += 1
        else:
            self.ack_count = 1 if word & ACK else 0
        self.last = word

    def restart(self, ability=None):
        if ability is not None:
            self.ability = ability
        self.state = "AN_RESTART"
        self.timer = 0

    def tick(self):
        """One reference cycle of the partner's arbitration."""
        self.timer += 1
        s = self.state
        if s == "AN_RESTART" and self.timer > LINK_TIMER:
            self.state = "ABILITY_DETECT"
        elif s == "ABILITY_DETECT" and self.count >= 3 and self.last:
            self.matched = self.last
            self.state = "ACKNOWLEDGE_DETECT"
        elif s == "ACKNOWLEDGE_DETECT" and self.ack_count >= 3:
            if (self.last & ~ACK) == (self.matched & ~ACK):
                self.state = "COMPLETE_ACKNOWLEDGE"
                self.timer = 0
        elif s == "COMPLETE_ACKNOWLEDGE" and self.timer > LINK_TIMER:
            self.state = "IDLE_DETECT"
            self.timer = 0
        elif s == "IDLE_DETECT" and self.idle_count >= 3 and self.timer > LINK_TIMER:
            self.state = "LINK_OK"
        elif s == "LINK_OK" and self.count >= 3:
            self.restart()

    # our receive side
    def groups(self):
        """Code groups for the next word."""
        if not self.pending:
            s = self.state
            if s in ("AN_RESTART", "ABILITY_DETECT", "ACKNOWLEDGE_DETECT", "COMPLETE_ACKNOWLEDGE"):
                word = 0 if s == "AN_RESTART" else self.ability | (ACK if s != "ABILITY_DETECT" else 0)
                self.c2 = not self.c2
                self.pending = [(m.K28_5, True, 0), (m.D2_2 if self.c2 else m.D21_5, False, 0),
                                (word & 0xFF, False, 0), (word >> 8, False, 0)]
            elif s == "LINK_OK" and self.tx_frames:
                payload = self.tx_frames.pop(0)
                body = [(m.K27_7, True, 0)] + [(o, False, 0) for o in [0x55] * 6 + [0xD5] + payload]
                body += [(m.K29_7, True, 0), (m.K23_7, True, 0)]
                if len(body) % 2:
                    body.append((m.K23_7, True, 0))
                self.pending = body
            elif self.inject:
                kind = self.inject.pop(0)
                positive = self.enc.rd == 1
                d = m.D5_6 if positive else m.D16_2
                self.pending = [(m.K28_5, True, 0), (d, False, kind)]
            else:
                positive = self.enc.rd == 1
                self.pending = [(m.K28_5, True, 0), (m.D5_6 if positive else m.D16_2, False, 0)]
        out = []
        for octet, is_k, fault in self.pending[:2]:
            if fault == "code":
                code = m.code_to_int("1111100000")
                self.enc.rd = m.rd_after(code, self.enc.rd)
            elif fault == "disp":
                code = m.encode(octet, is_k, 1 - self.enc.rd)[0]
                self.enc.rd = m.rd_after(code, self.enc.rd)
            else:
                code = self.enc.code(octet, is_k)
            out.append(code)
        self.pending = self.pending[2:]
        return out


class WordPartner:
    """Clause 37 link partner that counts its link_timer in words.

    A match is three identical /C/ words in a row, and every state change
    clears the history. It leaves COMPLETE_ACKNOWLEDGE on its own timer and
    sends idles from then on. Our words reach its arbitration `listen` words
    late and its own words are built `lead` words ahead of the wire, as with
    a link model that trades words in batches. With `cut_last_set` its last
    /C/ ordered set stops after the first word, which a Clause 36 transmitter
    never does.
    """

    def __init__(self, ability, link_timer=LINK_TIMER, listen=8, lead=12, cut_last_set=False):
        self.ability = ability
        self.link_timer = link_timer
        self.lead = lead
        self.cut_last_set = cut_last_set
        self.enc = m.Encoder(0)
        self.heard = [None] * listen
        self.rx_rd = 0
        self.rx_half = False
        self.errors = []
        self.history = []
        self.idle_count = 0
        self.matched = None
        self.c1 = True
        self.second = False
        self.configuring = False
        self.held = 0
        self.words = 0
        self.listen = listen
        self.received = []      # (word, config) from us, in our word count
        self.our_idle = None    # first word of our idles after our /C/
        self.log = []           # (word, state) of the partner
        self.cuts = []          # words at which a /C/ was cut short
        self.restarts = -1
        self.restart()

    def restart(self):
        self.restarts += 1
        self._go("AN_RESTART")

    def _go(self, state):
        self.state = state
        self.timer = 0
        self.history = []
        self.log.append((self.words, state))

    # our transmit side, decoded
    def watch(self, word):
        self.words += 1
        self.heard.append(word)
        word = self.heard.pop(0)
        if word is None:
            return
        sent = self.words - self.listen
        groups = []
        for lane in (word & 0x3FF, word >> 10):
            status, octet, is_k = m.classify(lane, self.rx_rd)
            if status != "ok":
                self.errors.append((status, lane))
            self.rx_rd = m.rd_after(lane, self.rx_rd)
            groups.append((octet, is_k))
        (o0, k0), (o1, k1) = groups
        if self.rx_half:
            self.rx_half = False
            config = o0 | (o1 << 8)
            self.received.append((sent, config))
            self.history = (self.history + [config])[-3:]
            self.idle_count = 0
            self.our_idle = None
        elif k0 and o0 == m.K28_5 and not k1 and o1 in (m.D21_5, m.D2_2):
            self.rx_half = True
        elif k0 and o0 == m.K28_5 and not k1 and o1 in (m.D5_6, m.D16_2):
            if self.our_idle is None and self.received:
                self.our_idle = sent
            self.idle_count += 1
            self.history = []

    def tick(self):
        """One word of the partner's arbitration."""
        self.timer += 1
        match = len(self.history) == 3 and len(set(self.history)) == 1
        reg = self.history[-1] if self.history else None
        s = self.state
        if s == "AN_RESTART":
            if self.timer >= self.link_timer:
                self._go("ABILITY_DETECT")
        elif s == "ABILITY_DETECT":
            if match and reg & ~ACK:
                self.matched = reg & ~ACK
                self._go("ACKNOWLEDGE_DETECT")
        elif s == "ACKNOWLEDGE_DETECT":
            if match and reg == 0:
                self._go("AN_RESTART")
            elif match and reg & ACK and (reg & ~ACK) == self.matched:
                self._go("COMPLETE_ACKNOWLEDGE")
        elif s == "COMPLETE_ACKNOWLEDGE":
            if match and reg == 0:
                self._go("AN_RESTART")
            elif self.timer >= self.link_timer:
                self._go("IDLE_DETECT")
        elif s == "IDLE_DETECT":
            if match and reg == 0:
                self._go("AN_RESTART")
            elif self.timer >= self.link_timer and self.idle_count >= 3:
                self._go("LINK_OK")
        elif s == "LINK_OK" and match:
            self.restart()

    def config(self):
        s = self.state
        if s == "AN_RESTART":
            return 0
        if s == "ABILITY_DETECT":
            return self.ability
        if s in ("ACKNOWLEDGE_DETECT", "COMPLETE_ACKNOWLEDGE"):
            return self.ability | ACK
        return None

    # our receive side
    def groups(self):
        """Code groups of the next word."""
        config = self.config()
        if config is not None:
            self.held = config
        first = [(m.K28_5, True), (m.D21_5 if self.c1 else m.D2_2, False)]
        idle = [(m.K28_5, True), (m.D5_6 if self.enc.rd == 1 else m.D16_2, False)]
        if self.second and (config is not None or not self.cut_last_set):
            pair = [(self.held & 0xFF, False), (self.held >> 8, False)]
            self.c1 = not self.c1
            self.second = False
        elif config is not None:
            pair = first
            self.second = True
        elif self.cut_last_set and (self.second or self.configuring):
            # the stream ends in /K28.5/D21.5/ or /K28.5/D2.2/ with no word after it
            pair = idle if self.second else first
            self.second = False
            self.cuts.append(self.words)
        else:
            pair = idle
        self.configuring = config is not None
        return [self.enc.code(octet, is_k) for octet, is_k in pair]


class Bench:
    def __init__(self, dut, seed, offset, partner=None, rx_phase_ps=5300):
        self.dut = dut
        self.rx_phase_ps = rx_phase_ps
        self.rng = random.Random(seed)
        self.serdes = SerdesRx(self.rng, late_boundary=True)
        self.serdes.restart(offset)
        self.partner = partner
        self.loopback = partner is None
        self.rx_frames = []
        self.rx_frame = None
        self.rx_errors = 0
        self.tx_queue = []
        self.events = {name: 0 for name in ("evt_link_up", "evt_link_down", "evt_loss_of_sync",
                                             "evt_remote_fault", "evt_slide_change")}
        self.remote_fault_data = []
        self.slide_change_data = []
        self.ref_cycles = 0
        self.link_down_words = 0
        self.rx_hold = False

    async def start(self, an_enable=True):
        dut = self.dut
        dut.rst_ref.value = 1
        dut.rst_rx.value = 1
        dut.por_ref.value = 1
        dut.por_rx.value = 1
        dut.tx_en.value = 0
        dut.tx_er.value = 0
        dut.txd.value = 0
        dut.serdes_rx_data.value = 0
        dut.cfg_an_enable.value = int(an_enable)
        dut.cfg_an_restart.value = 0
        dut.cfg_an_ability.value = DEFAULT_ABILITY
        dut.cnt_clear.value = 0
        cocotb.start_soon(Clock(dut.clk_ref, 16, unit="ns").start())
        await Timer(self.rx_phase_ps, "ps")
        cocotb.start_soon(Clock(dut.clk_rx, 16, unit="ns").start())
        # power-on reset for six cycles, the domain resets for four more
        for _ in range(6):
            await FallingEdge(dut.clk_ref)
        dut.por_ref.value = 0
        dut.por_rx.value = 0
        for _ in range(4):
            await FallingEdge(dut.clk_ref)
        dut.rst_ref.value = 0
        dut.rst_rx.value = 0
        cocotb.start_soon(self.ref_side())
        cocotb.start_soon(self.rx_side())

    async def ref_side(self):
        dut = self.dut
        sending = []
        while True:
            await FallingEdge(dut.clk_ref)
            self.ref_cycles += 1
            word = int(dut.serdes_tx_data.value)
            if self.loopback:
                self.serdes.push_word(word)
            else:
                self.partner.watch(word)
                self.partner.tick()
            for name in self.events:
                if int(getattr(dut, name).value):
                    self.events[name] += 1
                    if name == "evt_remote_fault":
                        self.remote_fault_data.append(int(dut.evt_remote_fault_data.value))
                    if name == "evt_slide_change":
                        self.slide_change_data.append(int(dut.evt_slide_change_data.value))
            # MAC TX: frames start on lane 0 with a preamble octet
            if not sending and self.tx_queue:
                payload = self.tx_queue.pop(0)
                octets = [0x55] * 7 + [0xD5] + payload
                if len(octets) % 2:
                    octets.append(None)
                sending = [(octets[i], octets[i + 1]) for i in range(0, len(octets), 2)]
                sending += [(None, None)] * 6
            if sending:
                a, b = sending.pop(0)
                dut.tx_en.value = (a is not None) | ((b is not None) << 1)
                dut.txd.value = (a or 0) | ((b or 0) << 8)
            else:
                dut.tx_en.value = 0

    async def rx_side(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk_rx)
            if int(dut.rst_rx.value):
                self.serdes.reset(self.serdes.cycle)
            elif int(dut.serdes_rx_bitslip.value):
                self.serdes.pulse()
            self._collect()
            if self.link_down_words:
                self.link_down_words -= 1
                dut.serdes_rx_data.value = self.rng.getrandbits(20)
                self.serdes.cycle += 1
                continue
            if not self.loopback:
                while self.serdes.available() < 20 * getattr(self.partner, "lead", 1) + 40:
                    self.serdes.push_groups(self.partner.groups())
            if self.serdes.available() >= 20:
                dut.serdes_rx_data.value = self.serdes.next_word()

    def _collect(self):
        dut = self.dut
        dv, er, rxd = int(dut.rx_dv.value), int(dut.rx_er.value), int(dut.rxd.value)
        for lane in (0, 1):
            v, e, d = (dv >> lane) & 1, (er >> lane) & 1, (rxd >> (8 * lane)) & 0xFF
            if v:
                if self.rx_frame is None:
                    self.rx_frame = []
                self.rx_frame.append(d)
                self.rx_errors += e
            elif self.rx_frame is not None:
                self.rx_frames.append(self.rx_frame)
                self.rx_frame = None

    async def ref_cycles_wait(self, count, until=None):
        """Wait, and return one cycle after `until` holds, so that the
        monitor has seen the same edges."""
        for _ in range(count):
            await FallingEdge(self.dut.clk_ref)
            if until is not None and until():
                await FallingEdge(self.dut.clk_ref)
                return True
        return until is None

    def link_up(self):
        return int(self.dut.sts_link_up.value) == 1


def random_payloads(rng, count):
    return [[rng.randrange(256) for _ in range(rng.randrange(46, 120))] for _ in range(count)]


@cocotb.test()
async def top_autoneg_with_partner(dut):
    """Base-page exchange with a partner, then frames both ways."""
    partner = Partner(0x01A0)
    bench = Bench(dut, 0x7000, 9, partner)
    await bench.start()
    assert await bench.ref_cycles_wait(12000, bench.link_up), "link not up"
    assert int(dut.sts_an_complete.value) == 1
    assert int(dut.sts_an_partner.value) == 0x01A0 | ACK
    assert partner.state == "LINK_OK"
    assert partner.matched & ~ACK == DEFAULT_ABILITY
    assert int(dut.sts_sync.value) == 1
    assert int(dut.sts_bitslide.value) == bench.serdes.slips == 9
    assert bench.events["evt_link_up"] == 1 and bench.events["evt_remote_fault"] == 0
    assert not partner.errors, partner.errors[:4]

    rng = random.Random(1)
    to_partner = random_payloads(rng, 6)
    from_partner = random_payloads(rng, 6)
    bench.tx_queue += [list(p) for p in to_partner]
    partner.tx_frames += [list(p) for p in from_partner]
    await bench.ref_cycles_wait(1500)
    assert [f[8:] for f in partner.frames] == to_partner
    assert [f[:8] for f in partner.frames] == [[0x55] * 7 + [0xD5]] * 6
    assert [f[8:] for f in bench.rx_frames] == from_partner
    assert bench.rx_errors == 0
    assert int(dut.cnt_code_err.value) == 0 and int(dut.cnt_disp_err.value) == 0


@cocotb.test()
async def top_restart_and_remote_fault(dut):
    """cfg_an_restart, then the partner restarting with remote fault bits."""
    partner = Partner(0x01A0)
    bench = Bench(dut, 0x7001, 4, partner)
    await bench.start()
    assert await bench.ref_cycles_wait(12000, bench.link_up), "link not up"

    dut.cfg_an_restart.value = 1
    await FallingEdge(dut.clk_ref)
    dut.cfg_an_restart.value = 0
    assert await bench.ref_cycles_wait(200, lambda: not bench.link_up()), "restart kept the link"
    assert bench.events["evt_link_down"] == 1
    assert await bench.ref_cycles_wait(12000, bench.link_up), "link not back after restart"
    assert bench.events["evt_link_up"] == 2

    # partner restarts with RF = 10 (link failure)
    partner.restart(0x21A0)
    assert await bench.ref_cycles_wait(3000, lambda: not bench.link_up()), "partner restart unseen"
    assert await bench.ref_cycles_wait(12000, bench.link_up), "link not back"
    assert bench.events["evt_remote_fault"] == 1
    assert bench.remote_fault_data == [0x21A0 | ACK]
    assert int(dut.sts_an_partner.value) == 0x21A0 | ACK


@cocotb.test()
async def top_an_disabled(dut):
    """With negotiation off the link comes up on sync alone."""
    partner = Partner(0x01A0, negotiate=False)
    bench = Bench(dut, 0x7002, 15, partner)
    await bench.start(an_enable=False)
    assert await bench.ref_cycles_wait(3000, bench.link_up), "link not up"
    assert int(dut.sts_an_complete.value) == 0
    assert int(dut.sts_bitslide.value) == 15
    partner.tx_frames.append([7] * 60)
    await bench.ref_cycles_wait(300)
    assert [f[8:] for f in bench.rx_frames] == [[7] * 60]


@cocotb.test()
async def top_an_disabled_relink(dut):
    """With negotiation off, every link-up at a new word phase is one clean
    link up: no link down and no second link up once sync is back."""
    partner = Partner(0x01A0, negotiate=False)
    bench = Bench(dut, 0x7008, 7, partner)
    await bench.start(an_enable=False)
    rng = random.Random(0x7008)
    for link in range(24):
        ups, downs = bench.events["evt_link_up"], bench.events["evt_link_down"]
        if link:
            bench.link_down_words = rng.randrange(40, 300)
            bench.serdes.restart(rng.randrange(20))
            assert await bench.ref_cycles_wait(400, lambda: not bench.link_up()), \
                f"link-up {link}: link kept"
            downs += 1
        assert await bench.ref_cycles_wait(3000, bench.link_up), f"link-up {link}: link not up"
        await bench.ref_cycles_wait(200)
        assert bench.link_up(), f"link-up {link}: link not held"
        assert bench.events["evt_link_up"] == ups + 1 and bench.events["evt_link_down"] == downs, \
            f"link-up {link}: {bench.events['evt_link_up'] - ups} link up and " \
            f"{bench.events['evt_link_down'] - downs} extra link down events"
    assert int(dut.sts_an_complete.value) == 0
    assert not bench.serdes.violations


@cocotb.test()
async def top_counters(dut):
    """Exact code and disparity error counts, and a clear that meets an increment."""
    partner = Partner(0x01A0, negotiate=False)
    bench = Bench(dut, 0x7003, 2, partner)
    await bench.start(an_enable=False)
    assert await bench.ref_cycles_wait(3000, bench.link_up)
    await bench.ref_cycles_wait(50)
    partner.inject += ["code", None, None, None, None, "disp", None, None, None, None] * 7
    partner.inject = [k for k in partner.inject]
    await bench.ref_cycles_wait(400)
    assert int(dut.cnt_code_err.value) == 7
    assert int(dut.cnt_disp_err.value) == 7
    assert int(dut.cnt_loss_of_sync.value) == 0
    assert int(dut.sts_sync.value) == 1

    # a clear in the cycle an increment lands keeps that increment
    partner.inject += ["code"]
    seen = False
    for _ in range(200):
        await FallingEdge(dut.clk_ref)
        if int(dut.summary_valid.value) and int(dut.dst_code.value):
            dut.cnt_clear.value = 1
            await FallingEdge(dut.clk_ref)
            dut.cnt_clear.value = 0
            seen = True
            break
    assert seen
    assert int(dut.cnt_code_err.value) == 1
    assert int(dut.cnt_disp_err.value) == 0


@cocotb.test()
async def top_error_delta_saturates(dut):
    """300 code errors while the ref side is held in reset reach the counter as 255.

    The summary word in flight waits for the end of the reset, so every
    error of the burst goes into the receive side's 8-bit delta, which must
    stop at 255 rather than wrap.
    """
    partner = Partner(0x01A0, negotiate=False)
    bench = Bench(dut, 0x7004, 3, partner)
    await bench.start(an_enable=False)
    assert await bench.ref_cycles_wait(3000, bench.link_up)
    await bench.ref_cycles_wait(50)
    dut.rst_ref.value = 1
    await bench.ref_cycles_wait(20)
    burst = 300
    partner.inject += (["code"] + [None] * 4) * burst
    for _ in range(10 * burst):
        if not partner.inject:
            break
        await FallingEdge(dut.clk_ref)
    assert not partner.inject, "the burst was not sent"
    await bench.ref_cycles_wait(40)
    dut.rst_ref.value = 0
    assert await bench.ref_cycles_wait(400, bench.link_up), "link not back after the ref reset"
    await bench.ref_cycles_wait(100)
    assert int(dut.cnt_code_err.value) == 255, f"cnt_code_err {int(dut.cnt_code_err.value)}"
    assert int(dut.cnt_disp_err.value) == 0
    assert int(dut.cnt_loss_of_sync.value) == 0
    assert int(dut.sts_sync.value) == 1

    # the deltas count from zero again
    partner.inject += ["code", None, None, None, None] * 3
    await bench.ref_cycles_wait(200)
    assert int(dut.cnt_code_err.value) == 258, f"cnt_code_err {int(dut.cnt_code_err.value)}"


@cocotb.test()
async def top_loopback(dut):
    """TX to RX through the SerDes model, negotiating with ourselves."""
    bench = Bench(dut, 0x7004, 13)
    await bench.start()
    assert await bench.ref_cycles_wait(12000, bench.link_up), "loopback link not up"
    assert int(dut.sts_an_partner.value) == DEFAULT_ABILITY | ACK
    assert int(dut.sts_bitslide.value) == bench.serdes.slips
    rng = random.Random(2)
    payloads = random_payloads(rng, 10)
    bench.tx_queue += [list(p) for p in payloads]
    await bench.ref_cycles_wait(1500)
    assert [f[:8] for f in bench.rx_frames] == [[0x55] * 7 + [0xD5]] * 10
    assert [f[8:] for f in bench.rx_frames] == payloads
    assert not bench.serdes.violations


@cocotb.test()
async def top_resets(dut):
    """Reset of each domain alone in mid-traffic, the first cycle after each,
    and traffic again."""
    bench = Bench(dut, 0x7005, 6)
    await bench.start()
    assert await bench.ref_cycles_wait(12000, bench.link_up), "link not up"
    rng = random.Random(3)
    bench.tx_queue += random_payloads(rng, 40)
    await bench.ref_cycles_wait(300)
    frames_before = len(bench.rx_frames)
    assert frames_before > 0

    # rx reset alone, mid-frame; the link must drop within six ref cycles
    # (the wait returns one cycle after it sees the drop)
    await FallingEdge(dut.clk_rx)
    dut.rst_rx.value = 1
    assert await bench.ref_cycles_wait(5, lambda: int(dut.sts_sync.value) == 0), "sync kept in rx reset"
    assert int(dut.sts_link_up.value) == 0
    await FallingEdge(dut.clk_rx)
    dut.rst_rx.value = 0
    # first rx cycle after the reset: a frame is in flight on the link and the
    # receiver must pick up from it without delivering a partial frame
    frames_at_reset = len(bench.rx_frames)
    assert bench.events["evt_loss_of_sync"] >= 1
    assert int(dut.cnt_loss_of_sync.value) >= 1
    lost = int(dut.cnt_loss_of_sync.value)
    assert await bench.ref_cycles_wait(12000, bench.link_up), "link not back after rx reset"
    assert len(bench.rx_frames) == frames_at_reset
    bench.rx_frames.clear()
    bench.rx_frame = None
    bench.tx_queue += random_payloads(rng, 5)
    want = [list(p) for p in bench.tx_queue]
    await bench.ref_cycles_wait(1200)
    assert [f[8:] for f in bench.rx_frames][-5:] == want[-5:]
    assert int(dut.cnt_loss_of_sync.value) >= lost

    # ref reset alone, mid-frame, with a clear and a frame start in the first cycle after
    bench.tx_queue += random_payloads(rng, 20)
    await bench.ref_cycles_wait(100)
    rx_sync_before = int(dut.rx_sync.value)
    dut.rst_ref.value = 1
    for _ in range(4):
        await FallingEdge(dut.clk_ref)
    assert int(dut.sts_link_up.value) == 0 and int(dut.sts_sync.value) == 0
    dut.rst_ref.value = 0
    dut.cnt_clear.value = 1
    bench.tx_queue.clear()
    await FallingEdge(dut.clk_ref)
    dut.cnt_clear.value = 0
    assert int(dut.cnt_code_err.value) == 0 and int(dut.cnt_loss_of_sync.value) == 0
    assert rx_sync_before == 1
    # the rx side kept running and the link negotiates again
    assert await bench.ref_cycles_wait(12000, bench.link_up), "link not back after ref reset"
    bench.rx_frames.clear()
    bench.rx_frame = None
    payloads = random_payloads(rng, 5)
    bench.tx_queue += [list(p) for p in payloads]
    await bench.ref_cycles_wait(1200)
    assert [f[8:] for f in bench.rx_frames] == payloads


@cocotb.test()
async def top_ref_reset_idle(dut):
    """A reference reset in the middle of a frame to the partner: the partner
    decodes every word, those in reset included, with no code or disparity
    error, drops the cut frame and negotiates again."""
    partner = Partner(0x01A0)
    bench = Bench(dut, 0x7008, 11, partner)
    await bench.start()
    assert await bench.ref_cycles_wait(12000, bench.link_up), "link not up"
    rng = random.Random(4)
    sent = random_payloads(rng, 30)
    bench.tx_queue += [list(p) for p in sent]
    await bench.ref_cycles_wait(200)
    assert await bench.ref_cycles_wait(200, lambda: partner.frame and len(partner.frame) > 20)
    frames_before = len(partner.frames)

    dut.rst_ref.value = 1
    for _ in range(20):
        await FallingEdge(dut.clk_ref)
    dut.rst_ref.value = 0
    bench.tx_queue.clear()
    assert not partner.errors, partner.errors[:4]

    assert await bench.ref_cycles_wait(12000, bench.link_up), "link not back after ref reset"
    payloads = random_payloads(rng, 4)
    bench.tx_queue += [list(p) for p in payloads]
    await bench.ref_cycles_wait(1200)
    assert not partner.errors, partner.errors[:4]
    assert [f[8:] for f in partner.frames[:frames_before]] == sent[:frames_before]
    assert [f[8:] for f in partner.frames[frames_before:]] == payloads


@cocotb.test()
async def top_relink_slide_change(dut):
    """Link drop and re-link at a new word phase: loss of sync, new slide and its event."""
    bench = Bench(dut, 0x7006, 13)
    await bench.start()
    assert await bench.ref_cycles_wait(12000, bench.link_up), "link not up"
    assert int(dut.sts_bitslide.value) == 13
    assert bench.slide_change_data == [(0 << 8) | 13]

    bench.link_down_words = 300
    bench.serdes.restart(4)
    assert await bench.ref_cycles_wait(400, lambda: not bench.link_up()), "link kept"
    assert await bench.ref_cycles_wait(12000, bench.link_up), "link not back"
    # slips accumulate across the link drop, modulo 20
    assert int(dut.sts_bitslide.value) == bench.serdes.slips != 13
    assert bench.slide_change_data == [13, (13 << 8) | bench.serdes.slips]
    assert bench.events["evt_loss_of_sync"] >= 1
    assert int(dut.cnt_loss_of_sync.value) == bench.events["evt_loss_of_sync"]
    assert not bench.serdes.violations


@cocotb.test()
async def top_slide_after_rx_reset(dut):
    """A reset of the rx domain alone also resets the SerDes receiver, and the
    bit-slide found afterwards must match the SerDes again."""
    bench = Bench(dut, 0x7007, 6)
    await bench.start()
    assert await bench.ref_cycles_wait(12000, bench.link_up), "link not up"
    assert int(dut.sts_bitslide.value) == bench.serdes.slips == 6
    await FallingEdge(dut.clk_rx)
    dut.rst_rx.value = 1
    for _ in range(3):
        await FallingEdge(dut.clk_rx)
    dut.rst_rx.value = 0
    assert await bench.ref_cycles_wait(20, lambda: not bench.link_up()), "link kept"
    assert await bench.ref_cycles_wait(12000, bench.link_up), "link not back"
    assert int(dut.sts_bitslide.value) == bench.serdes.slips, \
        f"bit-slide {int(dut.sts_bitslide.value)}, SerDes holds {bench.serdes.slips} slips"



def config_runs(received):
    """Our configuration words as heard by the partner, repeats folded."""
    runs = []
    for _, config in received:
        if not runs or runs[-1] != config:
            runs.append(config)
    return runs


def entered(partner, state):
    return [word for word, name in partner.log if name == state]


async def negotiate(dut, partner, seed, offset, rx_phase_ps):
    """Negotiate against a word-counting partner and check one clean pass."""
    bench = Bench(dut, seed, offset, partner, rx_phase_ps)
    await bench.start()
    done = await bench.ref_cycles_wait(6000, lambda: bench.link_up() and partner.state == "LINK_OK")
    assert done, f"link not up, partner log {partner.log[:8]}, heard {config_runs(partner.received)}"
    assert partner.restarts == 0 and not partner.errors
    # the base page alone may never reach the wire when the partner's page is already there
    assert config_runs(partner.received) in ([0, DEFAULT_ABILITY, DEFAULT_ABILITY | ACK],
                                             [0, DEFAULT_ABILITY | ACK])
    assert bench.events["evt_link_up"] == 1 and bench.events["evt_link_down"] == 0
    assert int(dut.sts_an_partner.value) == DEFAULT_ABILITY | ACK
    assert int(dut.sts_bitslide.value) == bench.serdes.slips == offset
    assert int(dut.cnt_code_err.value) == 0 and int(dut.cnt_disp_err.value) == 0
    return bench


@cocotb.test()
async def top_an_partner_first(dut):
    """Partner with the top-level timing leaves COMPLETE_ACKNOWLEDGE before us."""
    partner = WordPartner(DEFAULT_ABILITY, listen=8, lead=12)
    await negotiate(dut, partner, 0x7100, 11, 5300)
    assert entered(partner, "IDLE_DETECT")[0] + partner.lead < partner.our_idle


@cocotb.test()
async def top_an_partner_first_phase(dut):
    """As above at another divider phase, clock phase and batch timing."""
    partner = WordPartner(DEFAULT_ABILITY, listen=15, lead=9)
    await negotiate(dut, partner, 0x7101, 3, 13100)
    assert entered(partner, "IDLE_DETECT")[0] + partner.lead < partner.our_idle


@cocotb.test()
async def top_an_partner_last(dut):
    """Partner with a longer link timer leaves COMPLETE_ACKNOWLEDGE after us."""
    partner = WordPartner(DEFAULT_ABILITY, link_timer=LINK_TIMER + 64, listen=8, lead=12)
    await negotiate(dut, partner, 0x7102, 17, 2000)
    assert entered(partner, "IDLE_DETECT")[0] > partner.our_idle


@cocotb.test()
async def top_an_cut_set_in_config(dut):
    """A partner that cuts its last /C/ short while we still send /C/.

    /K28.5/D21.5/ followed by /K28.5/ is RX_INVALID (IEEE 802.3, Figure 36-7b)
    and, with our xmit at CONFIGURATION, RUDI(INVALID), which restarts
    negotiation (Figure 37-6). We must go back to sending 0x0000.
    """
    partner = WordPartner(DEFAULT_ABILITY, listen=8, lead=12, cut_last_set=True)
    bench = Bench(dut, 0x7103, 11, partner, 5300)
    await bench.start()
    assert await bench.ref_cycles_wait(4000, lambda: bool(partner.cuts)), "no /C/ was cut"
    cut = partner.cuts[0]
    assert entered(partner, "IDLE_DETECT")[0] + partner.lead < (partner.our_idle or 1 << 30)
    restarted = lambda: [w for w, c in partner.received if c == 0 and w > cut]
    assert await bench.ref_cycles_wait(80, restarted), "cut /C/ did not restart negotiation"
    assert restarted()[0] - cut < 60
    assert not bench.link_up() and bench.events["evt_link_up"] == 0
    assert int(dut.cnt_code_err.value) == 0 and int(dut.cnt_disp_err.value) == 0
    assert int(dut.cnt_loss_of_sync.value) == 0 and int(dut.sts_sync.value) == 1


@cocotb.test()
async def top_an_cut_set_in_idle(dut):
    """The same cut /C/ arriving when we already send idles is no RUDI(INVALID)."""
    partner = WordPartner(DEFAULT_ABILITY, link_timer=LINK_TIMER + 64, listen=8, lead=12,
                          cut_last_set=True)
    await negotiate(dut, partner, 0x7104, 6, 9700)
    assert partner.cuts and partner.cuts[0] > partner.our_idle
