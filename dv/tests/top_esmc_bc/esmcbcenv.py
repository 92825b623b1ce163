"""ESMC on the boundary clock: both ports' configuration, a state poller and the PDU checks."""

import sys
from bisect import bisect_right
from collections import Counter
from dataclasses import dataclass, replace
from pathlib import Path

import cocotb

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "top"))
sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "top_bc"))
sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "top_esmc"))
sys.path.insert(0, str(Path(__file__).resolve().parent))

from env import STAGES  # noqa: E402
from esmcenv import (EsmcTrack, arrival_fs, commit_tick, cycle_at, esmc_records,  # noqa: E402
                     reset_config, write_config)
from sqmodel import esmc  # noqa: E402
from sqmodel.esmc import (QL_DNU, EsmcPort, ExtTlv, acceptable, build_pdu, parse,  # noqa: E402
                          ql_name, transmit_tlv)

PORTS = 2
PS_PRE_MASTER = 5
PS_MASTER = 6
PS_PASSIVE = 7
PS_UNCALIBRATED = 8
PS_SLAVE = 9
PPS_CYCLES = 4000
# a PDU is built from the state of its request, which a PTP frame on the line can
# hold back, so every poll of the last SNAPSHOT_CYCLES may have made it
SNAPSHOT_CYCLES = 200
LATEST_OLD = -4
EARLIEST_NEW = 150
EVENT_LATENCY = 300
# cycles from the tick to the first word of the information PDU it makes
TICK_TO_WORD = 3
# from the last bit of a PDU at the block's SerDes to its rx_accept, with margin
ACCEPT_CYCLES = 40
# rx_accept to the transmit QL: received QL 1, block QL 2, transmit QL 1
ACCEPT_TO_TX_QL = 4
# request taken to the /S/ sampled by the SerDes: first word on the bus 2,
# preamble on txd 1, PCS transmit latency 4
SNAPSHOT_TO_START = 7


@dataclass(frozen=True)
class PortPoll:
    state: int
    link_up: int
    rx_ql: int
    rx_valid: int
    eligible: int
    ext_valid: int
    tx_ql: int
    ext: ExtTlv = None


@dataclass(frozen=True)
class Poll:
    cycle: int
    stage: int
    freq_mem_valid: int
    recovery_valid: int
    recovery_port: int
    block_ql: int
    ports: tuple


class BcEsmc:
    """Both ports of the BC: configurations in force, polled state and the PDU streams.

    Every `poll_cycles` the poller reads STATUS, the global ESMC_STATUS and each
    port's PORT_STATUS and ESMC_STATUS, and the extended TLV registers while a
    port has RX_EXT_VALID. The QL and TLV a PDU must carry follow from the polls
    around it through the model's block QL and transmit rules.
    """

    def __init__(self, env, partners, poll_cycles=256):
        self.env = env
        self.partners = partners
        self.poll_cycles = poll_cycles
        self.configs = [(0, [reset_config(p) for p in range(PORTS)])]
        self.polls = []
        self.paused = False
        self.task = None
        self.from_accepted = {}

    # configuration
    def config(self, port):
        return self.configs[-1][1][port]

    async def commit(self, ports=None, **changes):
        """Write and commit one change to both ports (the global fields are shared).

        `ports` gives per-port changes as a list of dicts. Returns the cycle of the tick.
        """
        env = self.env
        cfgs = []
        for port in range(PORTS):
            extra = ports[port] if ports else {}
            cfgs.append(replace(self.config(port), **changes, **extra))
        for port in range(PORTS):
            await write_config(env, cfgs[port], port)
        cycle = await commit_tick(env, await env.commit())
        self.configs.append((cycle, cfgs))
        return cycle

    def config_at(self, cycle, port):
        n = bisect_right([c for c, _ in self.configs], cycle) - 1
        return self.configs[max(0, n)][1][port]

    # poller
    def start(self):
        self.task = cocotb.start_soon(self._poll_loop())

    async def _poll_loop(self):
        env = self.env
        while True:
            await env.wait_cycles(self.poll_cycles)
            if not self.paused:
                self.polls.append(await self.poll())

    async def poll(self):
        regs = self.env.regs
        m = regs.map
        status = await regs.read("STATUS")
        cycle = self.env.apb.setup_cycle
        block = m.extract("ESMC_STATUS", "BLOCK_QL", await regs.read("ESMC_STATUS"))
        ports = []
        for port in range(PORTS):
            word = await regs.read("PORT_STATUS", port)
            esmc_word = await regs.read("ESMC_STATUS", port)

            def field(name):
                return m.extract("ESMC_STATUS", name, esmc_word, port)
            ext = None
            if field("RX_EXT_VALID"):
                ext_word = await regs.read("ESMC_RX_EXT", port)
                identity = await regs.read("ESMC_RX_ID_LO", port) | \
                    (await regs.read("ESMC_RX_ID_HI", port) << 32)
                ext = ExtTlv(m.extract("ESMC_RX_EXT", "ESSM", ext_word, port), identity,
                             m.extract("ESMC_RX_EXT", "FLAGS", ext_word, port),
                             m.extract("ESMC_RX_EXT", "EEEC_COUNT", ext_word, port),
                             m.extract("ESMC_RX_EXT", "EEC_COUNT", ext_word, port))
            ports.append(PortPoll(m.extract("PORT_STATUS", "STATE", word, port),
                                  m.extract("PORT_STATUS", "LINK_UP", word, port),
                                  field("RX_QL"), field("RX_VALID"), field("ELIGIBLE"),
                                  field("RX_EXT_VALID"), field("TX_QL"), ext))
        return Poll(cycle, m.extract("STATUS", "STAGE", status),
                    m.extract("STATUS", "FREQ_MEM_VALID", status),
                    m.extract("STATUS", "RECOVERY_VALID", status),
                    m.extract("STATUS", "RECOVERY_PORT", status), block, tuple(ports))

    def polls_since(self, cycle):
        return [p for p in self.polls if p.cycle >= cycle]

    def polls_around(self, first, last):
        cycles = [p.cycle for p in self.polls]
        low = max(0, bisect_right(cycles, first) - 1)
        high = bisect_right(cycles, last)
        return self.polls[low:min(len(self.polls), high + 1)]

    # model of what a port sends
    def expected(self, poll, rx_poll, port, recovery_poll=None, heard=None):
        """(block QL, transmit QL, forwarded TLV) of `port` for the stage of `poll`, the
        received QLs of `rx_poll` and the recovery port of `recovery_poll`.

        In LOCKED the block QL comes from the port the sequencer locked on, which is the
        recovery port of the poll that shows the stage. Its eligibility is taken from the
        poll of its received QL, as the fault manager pairs them, and its TLV is forwarded
        only while the block QL is its received QL. `heard` maps a locked port to a
        (QL, TLV) of a PDU it accepted, which then stands for its polled QL and TLV.
        """
        recovery_poll = recovery_poll or poll
        cfg = self.config_at(poll.cycle, port)
        ref = poll.recovery_port if poll.recovery_valid else None
        rx_enable, qualify, rx_valid, rx_ql, eligible, ext = False, False, False, 0, True, None
        if poll.stage == esmc.LOCKED and ref is not None:
            state = rx_poll.ports[ref]
            rx_enable = self.config_at(poll.cycle, ref).rx_enable
            qualify = self.config_at(poll.cycle, ref).qualify
            rx_valid, rx_ql, eligible = state.rx_valid, state.rx_ql, state.eligible
            ext = state.ext if state.ext_valid else None
            if heard and ref in heard and rx_valid:
                rx_ql, ext = heard[ref]
                ref_cfg = self.config_at(poll.cycle, ref)
                # the fault manager pairs the QL with the eligibility judged from it
                if ref_cfg.qualify and not acceptable(rx_ql, True, ref_cfg.min_ql):
                    eligible = False
        block, from_rx = esmc.block_state(poll.stage, poll.freq_mem_valid, rx_enable, rx_valid,
                                          rx_ql, eligible, cfg.locked_ql, cfg.holdover_ql,
                                          cfg.free_run_ql, qualify)
        forward = ext if from_rx else None
        is_recovery = bool(recovery_poll.recovery_valid) and recovery_poll.recovery_port == port
        return block, esmc.transmit_ql(is_recovery, block), forward

    def candidates(self, polls, port, heard=None):
        """Every (transmit QL, forwarded TLV) that the polls allow.

        Between two polls the stage, the recovery port and the received QLs change in
        some order that no poll sees, so each of the three is taken from either poll of
        every neighbouring pair. `heard` gives per port the (QL, TLV) of the PDUs that
        port accepted meanwhile, each of which may stand for the polled received QL.
        """
        found = set()
        pairs = [(p, p) for p in polls] + list(zip(polls, polls[1:]))
        choices = [None] + [{ref: h} for ref, got in (heard or {}).items() for h in got]
        for a, b in pairs:
            for stage in (a, b):
                for recovery in (a, b):
                    for rx in (a, b):
                        for choice in choices:
                            _, ql, forward = self.expected(stage, rx, port, recovery, choice)
                            found.add((ql, forward))
        return found

    def accepted(self, port):
        """(first, last cycle of its transmit QL, QL, TLV) of every PDU that the model
        partner sent to `port` and the block accepted, in the order they arrived.

        The partner's record gives the last bit at the SerDes. The receive path up to
        rx_accept is bounded by ACCEPT_CYCLES, and the transmit QL follows at a fixed
        distance after it.
        """
        partner = self.partners[port]
        heard = []
        for entry in partner.sent:
            arrival = arrival_fs(partner.far, entry["number"])
            parsed = parse(entry["frame"])
            if arrival is None or entry["corrupt"] or not parsed.accepted:
                continue
            cycle = cycle_at(self.env, arrival)
            if not self.config_at(cycle, port).rx_enable:
                continue
            heard.append((cycle + 2 + ACCEPT_TO_TX_QL, cycle + ACCEPT_CYCLES + ACCEPT_TO_TX_QL,
                          parsed.ql, parsed.ext))
        heard.sort(key=lambda h: h[0])
        return heard

    def heard_between(self, accepted, first, last):
        """(QL, TLV) of every accepted PDU whose QL may be the transmit QL source at
        some cycle from `first` to `last`, the one already in force at `first` included."""
        found = []
        for n, (earliest, _, ql, ext) in enumerate(accepted):
            superseded = accepted[n + 1][1] if n + 1 < len(accepted) else None
            if earliest <= last and (superseded is None or superseded > first):
                found.append((ql, ext))
        return found

    def link_dropped(self, port, first, last):
        return any(not p.ports[port].link_up for p in self.polls if first < p.cycle < last)

    def stream(self, port):
        clock = self.env.clock
        return [(clock.cycle_of(r.start_fs), r) for r in self.partners[port].received]

    def check_pdus(self, port, what):
        """Each PDU of `port` byte for byte against the model for the polled state and
        the configuration of its time. Returns (cycle, QL, event, TLV) per PDU."""
        env = self.env
        ticks = [c for c, _ in self.configs[1:]]
        current = 0
        previous = None
        checked = []
        failures = 0
        accepted = {ref: self.accepted(ref) for ref in range(PORTS)}
        for start, received in self.stream(port):
            first = previous is None or self.link_dropped(port, previous[0], start) or any(
                previous[0] < tick <= start and not self.configs[n][1][port].tx_enable
                for n, tick in enumerate(ticks))
            older = sum(1 for tick in ticks if tick + LATEST_OLD <= start)
            newer = sum(1 for tick in ticks if tick + EARLIEST_NEW <= start)
            polls = self.polls_around(start - SNAPSHOT_CYCLES, start)
            # the snapshot is taken SNAPSHOT_TO_START before the /S/ unless a frame on
            # the line held the PDU, for at most SNAPSHOT_CYCLES
            taken = start - SNAPSHOT_TO_START
            heard = {ref: self.heard_between(accepted[ref], taken - SNAPSHOT_CYCLES, taken)
                     for ref in range(PORTS)}
            polled = self.candidates(polls, port)
            options = polled | self.candidates(polls, port, heard)
            matches = []
            for k in range(max(newer, current), older + 1):
                cfg = self.configs[k][1][port]
                if not cfg.tx_enable:
                    continue
                for ql, forward in sorted(options, key=lambda o: (o[0], str(o[1]))):
                    event = False if first else ql != previous[1]
                    ext = transmit_tlv(cfg.ext_enable, ql, cfg.clock_identity, forward)
                    if build_pdu(cfg.mac, ql, event, ext) == received.frame:
                        matches.append((k, ql, event, ext, (ql, forward) in polled))
            if not matches:
                failures += 1
                if failures <= 6:
                    states = sorted({(STAGES.get(p.stage, p.stage), p.recovery_valid, p.recovery_port,
                                      tuple(s.state for s in p.ports)) for p in polls})
                    accepted_qls = {ref: sorted({ql_name(q) for q, _ in got})
                                    for ref, got in heard.items()}
                    env.fail(f"{what}: port {port} PDU at cycle {start} "
                             f"({received.frame[:48].hex()}) is not the model's PDU for "
                             f"configurations {max(newer, current)} to {older}, the QLs "
                             f"{sorted(ql_name(q) for q, _ in options)} of the polled states "
                             f"{states} and the PDUs accepted before it {accepted_qls}, "
                             f"first in its stream {first}")
                previous = (start, received.parsed.ql)
                continue
            if not any(polled for *_, polled in matches):
                self.from_accepted.setdefault(port, []).append((start, matches[0][1]))
            k, ql, event, ext, _ = matches[0]
            current = k
            checked.append((start, ql, event, ext))
            previous = (start, ql)
        return checked

    def check_registers(self, what, since=0):
        """TX_QL of each port and BLOCK_QL against the model where three polls in a row
        agree, so that no read straddles a change."""
        wrong = []
        polls = [p for p in self.polls if p.cycle >= since]
        compared = 0
        for before, poll, after in zip(polls, polls[1:], polls[2:]):
            for port in range(PORTS):
                values = {self.expected(p, p, port)[:2] for p in (before, poll, after)}
                if len(values) != 1:
                    continue
                block, ql = values.pop()
                compared += 1
                if poll.ports[port].tx_ql != ql or poll.block_ql != block:
                    wrong.append((poll.cycle, port, poll.ports[port].tx_ql, ql, poll.block_ql, block))
        for cycle, port, tx, ql, got, block in wrong[:4]:
            self.env.fail(f"{what}: poll at cycle {cycle}: port {port} TX_QL {ql_name(tx)}, the "
                          f"model gives {ql_name(ql)}; BLOCK_QL {ql_name(got)}, the model "
                          f"gives {ql_name(block)}")
        return dict(compared=compared, wrong=len(wrong))

    def tick_cycles(self):
        clock = self.env.clock
        ticks = []
        for t in self.env.pps_times:
            try:
                ticks.append(clock.cycle_of(t))
            except KeyError:
                continue
        return ticks

    def pdu_lag(self, port):
        """Cycles from a pps_out edge to the /S/ of the information PDU that its tick makes.

        The most common lag is taken, because a PTP frame on the line can delay that
        PDU and an event PDU can leave at any distance from the edge.
        """
        ticks = self.tick_cycles()
        lags = []
        for start, _ in self.stream(port):
            n = bisect_right(ticks, start) - 1
            if n >= 0 and start - ticks[n] < 400:
                lags.append(start - ticks[n])
        if not lags:
            raise AssertionError(f"no PDU of port {port} near a PPS edge, so no lag to measure")
        return Counter(lags).most_common(1)[0][0]

    def periods(self, port, checked):
        """PDUs of `port` grouped by the PPS period whose rate limit they were charged to.

        A PDU belongs to the period of the last tick at or before the cycle its first
        word was taken, which is its /S/ cycle less the lag plus TICK_TO_WORD.
        """
        ticks = self.tick_cycles()
        shift = self.pdu_lag(port) - TICK_TO_WORD
        groups = {}
        for entry in checked:
            n = bisect_right(ticks, entry[0] - shift) - 1
            groups.setdefault(n, []).append(entry)
        return ticks, shift, groups

    def check_timing(self, port, checked, what):
        """At most 10 PDUs a period, the tenth only a QL-DNU event, and every event PDU at
        once unless the limit held it until the tick."""
        env = self.env
        ticks, shift, groups = self.periods(port, checked)
        figures = dict(max_per_period=0, periods_at_nine=0, held=0, event_latency_max=0,
                       lag=shift + TICK_TO_WORD)
        for n, entries in sorted(groups.items()):
            figures["max_per_period"] = max(figures["max_per_period"], len(entries))
            if len(entries) >= 9:
                figures["periods_at_nine"] += 1
            if len(entries) > 10:
                env.fail(f"{what}: port {port} sent {len(entries)} PDUs in the period from "
                         f"cycle {ticks[n] if n >= 0 else 0}")
            elif len(entries) == 10:
                _, ql, event, _ = entries[9]
                if not event or ql != QL_DNU:
                    env.fail(f"{what}: port {port}, tenth PDU of the period from cycle "
                             f"{ticks[n]} carries {ql_name(ql)} (event {event}), only a "
                             f"QL-DNU event may use it")
        for index, (start, ql, event, _) in enumerate(checked):
            if not event or index == 0:
                continue
            n = bisect_right(ticks, start - shift) - 1
            period = groups.get(n, [])
            if period and period[0][0] == start and len(groups.get(n - 1, [])) >= 9:
                figures["held"] += 1
                continue
            before, previous_ql = checked[index - 1][:2]
            window = [p for p in self.polls if before - SNAPSHOT_CYCLES < p.cycle <= start]
            # the new QL shows after the last poll that still gives the one sent before
            stale = [n for n, p in enumerate(window)
                     if previous_ql in {q for q, _ in self.candidates([p], port)}]
            window = window[stale[-1] + 1:] if stale else window
            shown = [p for p in window if ql in {q for q, _ in self.candidates([p], port)}]
            if not shown:
                continue
            latency = start - shown[0].cycle
            figures["event_latency_max"] = max(figures["event_latency_max"], latency)
            if latency > EVENT_LATENCY:
                env.fail(f"{what}: port {port} event PDU with {ql_name(ql)} at cycle {start}, "
                         f"{latency} cycles after the poll at cycle {shown[0].cycle} showed it")
        return figures

    def check_decode(self, port, path, what):
        return EsmcTrack(self.env, self.partners[port], port).check_decode(path, f"{what}, port {port}")


def steady_model(port, cfg, mac, ql, ext=None, recovery=False):
    """The model port after a long run of PDUs with `ql`, past the wait-to-restore."""
    model = EsmcPort(port, cfg)
    model.set_link(True)
    pdu = build_pdu(mac, ql, False, ext)
    model.receive(pdu)
    for _ in range(cfg.wait_to_restore + 1):
        model.pps()
        model.receive(pdu)
    model.set_recovery(recovery)
    return model


def ticks_until_eligible(model, pdu):
    """PPS ticks after `pdu` until the model port is eligible."""
    model.receive(pdu)
    ticks = 0
    while not model.eligible:
        model.pps()
        ticks += 1
        if ticks > 0x10000:
            raise AssertionError("the model port never becomes eligible")
    return ticks


def compare_records(env, what, records, expected):
    """ESMC records against the model's events, code, port and data. Events raised in
    one cycle may be written in either order, so the lists are compared sorted."""
    got = sorted((r["code"], r["port"], r["data"]) for r in records)
    want = sorted((e.code, e.port, e.data) for e in expected)
    if got != want:
        env.fail(f"{what}: ESMC records {[(hex(c), p, hex(d)) for c, p, d in got]}, the model "
                 f"gives {[(hex(c), p, hex(d)) for c, p, d in want]}")
    return [(hex(c), p, hex(d)) for c, p, d in got]


async def split_records(env):
    return await esmc_records(env)


async def wait_state(env, track, done, limit):
    """Poll until done(poll) holds on a fresh poll, return that poll or None."""
    start = env.cycles()
    count = len(track.polls)
    while env.cycles() - start < limit:
        await env.wait_cycles(64)
        for poll in track.polls[count:]:
            if done(poll):
                return poll
        count = len(track.polls)
    return None
