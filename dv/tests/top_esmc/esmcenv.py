"""ESMC at the top level: register set-up, the state poller and the checks of the PDU stream."""

import sys
from bisect import bisect_right
from dataclasses import dataclass, replace
from pathlib import Path

import cocotb
from cocotb.triggers import RisingEdge

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "top"))
sys.path.insert(0, str(Path(__file__).resolve().parent))

from env import STAGES  # noqa: E402
from sqmodel import esmc  # noqa: E402
from sqmodel.esmc import EsmcConfig, EsmcPort, build_pdu, transmit_tlv  # noqa: E402
from sqmodel.link import BlockAddress, CYCLE_FS, FS_PER_NS  # noqa: E402
from sqmodel.tshark import esmc_problems, tshark_decode, write_pcap  # noqa: E402
from test_top import BLOCK_CLOCK_ID, drain_events  # noqa: E402

PS_PASSIVE = 7
ESMC_CODES = (esmc.EVT_ESMC_TIMEOUT, esmc.EVT_ESMC_QL_FALL, esmc.EVT_ESMC_INELIGIBLE)
# A PDU is built from a snapshot taken when its request is accepted, which can be a
# frame (an Announce on UDP/IPv6 is the longest PTP frame) plus the MAC and PCS
# latency before its /S/ reaches the line.
SNAPSHOT_CYCLES = 200
# configurations around a commit tick, as for the PTP frames of the UDP/IPv6 tests
LATEST_OLD = -4
EARLIEST_NEW = 150
# an event PDU leaves within this many cycles of the first poll that shows the new QL
EVENT_LATENCY = 300
# the information PDU of a tick leaves within this window of the pps_out edge
TICK_WINDOW = (-8, 300)
PDU_LINE_BYTES = 8 + 64


def reset_config(port=0):
    return EsmcConfig(mac=BlockAddress.reset(port).mac, clock_identity=BLOCK_CLOCK_ID)


def model_port(env, cfg, port=0):
    """The model of one port, with the PPS period of the test build. A slave's coarse
    set fires an extra tick that the unit does not count, and neither does the model."""
    return EsmcPort(port, cfg, pps_period_ns=env.parameters["PPS_PERIOD_NS"])


def pps_edge_cycles(env, after_fs, until_fs):
    """clk_ref cycles of the PPS edges after `after_fs` and up to `until_fs`."""
    return [cycle_at(env, t) for t in env.pps_times if after_fs < t <= until_fs]


async def commit_tick(env, access):
    """clk_ref cycle of the tick that took a commit written in cycle `access`.

    pps_out rises at the edge that starts a tick's cycle, so the first edge later
    than the access cycle's own is that tick. A commit written in a tick's cycle
    waits for the next tick, and the read of the read-modify-write can span a tick.
    """
    access_fs = await env.edge_time(access)
    later = [t for t in env.pps_times if t > access_fs]
    if not later:
        raise AssertionError(f"no PPS edge after the COMMIT write of cycle {access}")
    while env.clock.edges[-1] < later[0]:
        await env.wait_cycles(16)
    return env.clock.cycle_of(later[0])


def pdu_line_fs():
    return PDU_LINE_BYTES * 8 * FS_PER_NS


async def write_config(env, cfg, port=0):
    """Shadow writes of every ESMC field and the address fields a PDU carries."""
    regs = env.regs
    await regs.update("ESMC_CTRL", port, TX_ENABLE=int(cfg.tx_enable), RX_ENABLE=int(cfg.rx_enable),
                      QUALIFY=int(cfg.qualify), EXT_TLV=int(cfg.ext_enable))
    await regs.update("ESMC_TIMERS", INTERVAL=cfg.interval, TIMEOUT=cfg.timeout,
                      WAIT_TO_RESTORE=cfg.wait_to_restore)
    await regs.update("ESMC_QL", MIN_QL=cfg.min_ql, LOCKED_QL=cfg.locked_ql,
                      HOLDOVER_QL=cfg.holdover_ql, FREE_RUN_QL=cfg.free_run_ql)
    await regs.write("MAC_LO", int.from_bytes(cfg.mac[2:], "big"), port)
    await regs.update("MAC_HI", port, MAC_HI=int.from_bytes(cfg.mac[:2], "big"))
    await regs.write("CLOCK_ID_LO", cfg.clock_identity & 0xFFFF_FFFF)
    await regs.write("CLOCK_ID_HI", cfg.clock_identity >> 32)


@dataclass
class Poll:
    cycle: int
    stage: int
    freq_mem_valid: int
    recovery_valid: int
    recovery_port: int
    state: int
    link_up: int


class EsmcTrack:
    """What the block should send on one port: its configurations and its polled state.

    Every `poll_cycles` the poller reads STATUS and PORT_STATUS. The QL a PDU
    must carry follows from the polls around it and the configuration in
    force, through the model's block QL and transmit QL rules.
    """

    def __init__(self, env, partner, port=0, poll_cycles=256):
        self.env = env
        self.partner = partner
        self.port = port
        self.poll_cycles = poll_cycles
        self.configs = [(0, reset_config(port))]
        self.polls = []
        # cycles where the PDU stream starts over: resets of the ref domain
        self.restarts = []
        self.paused = False
        self.busy = False
        self.task = None
        self.snapshot_cycles = SNAPSHOT_CYCLES
        self.earliest_new = EARLIEST_NEW

    # configuration
    @property
    def config(self):
        return self.configs[-1][1]

    async def commit(self, **changes):
        """Write and commit a configuration change, return the clk_ref cycle of its tick."""
        env = self.env
        cfg = replace(self.config, **changes)
        await write_config(env, cfg, self.port)
        cycle = await commit_tick(env, await env.commit())
        self.configs.append((cycle, cfg))
        return cycle

    def block_reset(self, cycle):
        """rst_ref: every register back at its reset value and the PDU stream restarting."""
        self.configs.append((cycle, reset_config(self.port)))
        self.restarts.append(cycle)

    def config_at(self, cycle):
        n = bisect_right([c for c, _ in self.configs], cycle) - 1
        return self.configs[max(0, n)][1]

    # state poller
    def start(self):
        self.task = cocotb.start_soon(self._poll_loop())

    async def _poll_loop(self):
        env = self.env
        regs = env.regs
        while True:
            await env.wait_cycles(self.poll_cycles)
            if self.paused:
                continue
            self.busy = True
            status = await regs.read("STATUS")
            cycle = env.apb.setup_cycle
            port_status = await regs.read("PORT_STATUS", self.port)
            self.busy = False
            m = regs.map
            self.polls.append(Poll(cycle, m.extract("STATUS", "STAGE", status),
                                   m.extract("STATUS", "FREQ_MEM_VALID", status),
                                   m.extract("STATUS", "RECOVERY_VALID", status),
                                   m.extract("STATUS", "RECOVERY_PORT", status),
                                   m.extract("PORT_STATUS", "STATE", port_status, self.port),
                                   m.extract("PORT_STATUS", "LINK_UP", port_status, self.port)))

    async def pause(self):
        """Stop polling (around a reset of the ref domain, where APB does not answer)."""
        self.paused = True
        while self.busy:
            await RisingEdge(self.env.dut.clk_ref)

    def resume(self):
        self.paused = False

    def expected_ql(self, poll, cfg):
        """Transmit QL for a poll. The poll does not read the received QL, so in LOCKED
        it is taken as failed. Our port is the locked port of the OC, and it stops
        being the recovery port while LOCKED only when its QL has failed or it is no
        longer eligible, both of which give the holdover QL."""
        is_recovery = bool(poll.recovery_valid) and poll.recovery_port == self.port
        block = esmc.block_ql(poll.stage, poll.freq_mem_valid, cfg.rx_enable, False, 0, True,
                              cfg.locked_ql, cfg.holdover_ql, cfg.free_run_ql, cfg.qualify)
        return esmc.transmit_ql(is_recovery, block)

    def polls_around(self, first, last):
        """The last poll at or before `first`, every poll between, and the first at or after `last`."""
        cycles = [p.cycle for p in self.polls]
        low = max(0, bisect_right(cycles, first) - 1)
        high = bisect_right(cycles, last)
        return self.polls[low:min(len(self.polls), high + 1)]

    def link_dropped(self, first, last):
        """A link-down poll or a ref reset between two cycles."""
        if any(first < c <= last for c in self.restarts):
            return True
        return any(not p.link_up for p in self.polls if first < p.cycle < last)

    # the PDU stream
    def stream(self):
        """Every PDU the block sent, in line order, with its /S/ cycle."""
        clock = self.env.clock
        return [(clock.cycle_of(r.start_fs), r) for r in self.partner.received]

    def check_pdus(self, what):
        """Each PDU byte for byte against the model for the state and configuration of its time.

        Returns per-PDU (cycle, QL, event flag, configuration number) and figures.
        """
        env = self.env
        ticks = [c for c, _ in self.configs[1:]]
        current = 0
        previous = None
        checked = []
        failures = 0
        for start, received in self.stream():
            first = previous is None or self.link_dropped(previous[0], start) or any(
                previous[0] < tick <= start and not self.configs[n][1].tx_enable
                for n, tick in enumerate(ticks))
            older = sum(1 for tick in ticks if tick + LATEST_OLD <= start)
            newer = sum(1 for tick in ticks if tick + self.earliest_new <= start)
            polls = self.polls_around(start - self.snapshot_cycles, start)
            matches = []
            for k in range(max(newer, current), older + 1):
                cfg = self.configs[k][1]
                if not cfg.tx_enable:
                    continue
                for ql in sorted({self.expected_ql(p, cfg) for p in polls}):
                    event = False if first else ql != previous[1]
                    ext = transmit_tlv(cfg.ext_enable, ql, cfg.clock_identity, None)
                    if build_pdu(cfg.mac, ql, event, ext) == received.frame:
                        matches.append((k, ql, event))
            if not matches:
                failures += 1
                if failures <= 6:
                    states = sorted({(STAGES.get(p.stage, p.stage), p.state, p.recovery_valid)
                                     for p in polls})
                    env.fail(f"{what}: PDU at cycle {start} ({received.frame[:48].hex()}) is not the "
                             f"model's PDU for configurations {max(newer, current)} to {older} and "
                             f"the polled states {states}, first in its stream {first}")
                previous = (start, received.parsed.ql)
                continue
            k, ql, event = matches[0]
            current = k
            checked.append((start, ql, event, k))
            previous = (start, ql)
        return checked

    def check_timing(self, what, checked, since=0, until=None):
        """Event PDUs leave at once, one information PDU a tick, never more than 10 a period.

        `checked` is the output of check_pdus. Ticks within four periods of a link
        drop, a restart or a change of TX_ENABLE are left out of the tick check.
        """
        env = self.env
        clock = env.clock
        until = until if until is not None else clock.base() + len(clock.edges) - 1
        figures = dict(event_latency_max=0, ticks_checked=0)
        cycles = [c for c, _, _, _ in checked]
        # event PDUs against the first poll showing their QL
        for n, (start, ql, event, k) in enumerate(checked):
            if not event or start < since:
                continue
            before = checked[n - 1][0]
            shown = [p for p in self.polls if p.cycle > before - self.snapshot_cycles and
                     self.expected_ql(p, self.config_at(p.cycle)) == ql]
            if not shown:
                continue
            latency = start - shown[0].cycle
            figures["event_latency_max"] = max(figures["event_latency_max"], latency)
            if latency > EVENT_LATENCY:
                env.fail(f"{what}: event PDU with {esmc.ql_name(ql)} at cycle {start}, "
                         f"{latency} cycles after the poll at cycle {shown[0].cycle} showed it")
        # one information PDU per tick while the link is up and TX is on
        period = env.parameters["PPS_PERIOD_NS"] // 16
        quiet = self.restarts + [p.cycle for p in self.polls if not p.link_up]
        for (_, old), (cycle, new) in zip(self.configs, self.configs[1:]):
            if (old.tx_enable, old.interval) != (new.tx_enable, new.interval):
                quiet.append(cycle)
        tick_cycles = []
        for t in env.pps_times:
            try:
                tick_cycles.append(clock.cycle_of(t))
            except KeyError:
                continue
        for tick in tick_cycles:
            if tick < since or tick + TICK_WINDOW[1] > until:
                continue
            cfg = self.config_at(tick - self.earliest_new)
            if not cfg.tx_enable or max(1, cfg.interval) != 1:
                continue
            if any(tick - 4 * period <= q <= tick + TICK_WINDOW[1] for q in quiet):
                continue
            figures["ticks_checked"] += 1
            near = [c for c in cycles if tick + TICK_WINDOW[0] <= c <= tick + TICK_WINDOW[1]]
            infos = [c for c, _, event, _ in checked
                     if not event and tick + TICK_WINDOW[0] <= c <= tick + TICK_WINDOW[1]]
            if not near or len(infos) > 1:
                around = [(c - tick, esmc.ql_name(ql), event) for c, ql, event, _ in checked
                          if tick - 600 <= c <= tick + 600]
                states = [(p.cycle - tick, p.stage, p.state, p.recovery_valid, p.link_up)
                          for p in self.polls if tick - 600 <= p.cycle <= tick + 600]
                env.fail(f"{what}: {len(near)} PDUs ({len(infos)} information PDUs) within "
                         f"{TICK_WINDOW} cycles of the PPS edge at cycle {tick}; PDUs around it "
                         f"(cycle from the edge, QL, event) {around}, polls (cycle, stage, state, "
                         f"recovery, link) {states}")
        # never more than 10 PDUs between two ticks
        for a, b in zip(tick_cycles, tick_cycles[1:]):
            inside = [c for c in cycles if a + TICK_WINDOW[0] <= c < b + TICK_WINDOW[0]]
            if len(inside) > 10:
                env.fail(f"{what}: {len(inside)} PDUs between the PPS edges at cycles {a} and {b}")
        return figures

    def check_decode(self, path, what):
        """tshark decodes every PDU as ESMC, without a warning, and reads what the model reads."""
        frames = [r.frame for r in self.partner.received]
        if not frames:
            self.env.fail(f"{what}: no PDU to decode")
            return 0
        write_pcap(path, frames)
        packets = tshark_decode(path, merge_keys=True)
        if len(packets) != len(frames):
            self.env.fail(f"{what}: tshark read {len(packets)} packets, {len(frames)} were written")
        bad = 0
        for n, (layers, frame) in enumerate(zip(packets, frames)):
            problems = esmc_problems(layers, frame)
            if problems:
                bad += 1
                if bad <= 4:
                    self.env.fail(f"{what}: PDU {n} in tshark: {problems}")
        return len(packets)


def cycle_at(env, t_fs):
    """The clk_ref edge at or before a simulation time."""
    clock = env.clock
    return clock.base() + bisect_right(clock.edges, t_fs) - 1


def arrival_fs(far, number):
    """Simulation time at which the last bit of the far end's frame `number` reaches the block."""
    sfd = far.esmc.sfds.get(number)
    if sfd is None:
        return None
    length = len(next(s["frame"] for s in far.esmc.sent if s["number"] == number)) + 4
    return sfd + far.to_block_fs() + length * 8 * FS_PER_NS


def master_ns(env, t_fs):
    return (env.master_epoch_fs + t_fs) // FS_PER_NS


def record_fs(env, record):
    """Simulation time of an event record, through the master's timescale."""
    return record["time_ns"] * FS_PER_NS - env.master_epoch_fs


async def esmc_records(env):
    """Drain the log and split it into the ESMC records and the others."""
    records = await drain_events(env)
    return ([r for r in records if r["code"] in ESMC_CODES],
            [r for r in records if r["code"] not in ESMC_CODES])


def check_records(env, what, records, expected):
    """The ESMC records against the model's events, code, port and data word, in order."""
    got = [(r["code"], r["port"], r["data"]) for r in records]
    want = [(e.code, e.port, e.data) for e in expected]
    if got != want:
        env.fail(f"{what}: ESMC records {[(hex(c), p, hex(d)) for c, p, d in got]}, the model "
                 f"gives {[(hex(c), p, hex(d)) for c, p, d in want]}")


async def status(env, port=0):
    regs = env.regs
    word = await regs.read("ESMC_STATUS", port)
    return {name: regs.map.extract("ESMC_STATUS", name, word, port)
            for name in regs.map.fields("ESMC_STATUS", port)}


async def check_rx_state(env, what, model, port=0):
    """ESMC_STATUS and the extended TLV registers against the model port."""
    got = await status(env, port)
    want = dict(RX_VALID=int(model.rx_valid), ELIGIBLE=int(model.eligible),
                RX_EXT_VALID=int(model.rx_ext_valid))
    if model.rx_valid:
        want["RX_QL"] = model.rx_ql
    wrong = {k: (got[k], v) for k, v in want.items() if got[k] != v}
    if model.rx_ext_valid:
        ext = model.rx_ext
        regs = env.regs
        word = await regs.read("ESMC_RX_EXT", port)
        fields = {name: regs.map.extract("ESMC_RX_EXT", name, word, port)
                  for name in ("ESSM", "FLAGS", "EEEC_COUNT", "EEC_COUNT")}
        identity = await regs.read("ESMC_RX_ID_LO", port) | (await regs.read("ESMC_RX_ID_HI", port) << 32)
        for name, value in dict(ESSM=ext.essm, FLAGS=ext.flags, EEEC_COUNT=ext.eeec,
                                EEC_COUNT=ext.eec).items():
            if fields[name] != value:
                wrong[name] = (fields[name], value)
        if identity != ext.identity:
            wrong["ID"] = (hex(identity), hex(ext.identity))
    if wrong:
        env.fail(f"{what}: ESMC status (read, model): {wrong}")
    return got


COUNTERS = dict(tx_info="CNT_ESMC_TX_INFO", tx_event="CNT_ESMC_TX_EVENT", rx="CNT_ESMC_RX",
                format_err="CNT_ESMC_FORMAT_ERR", timeout="CNT_ESMC_TIMEOUT")


async def counters(env, port=0):
    return {key: await env.regs.read(name, port) for key, name in COUNTERS.items()}


def line_cycles(frame_length):
    """Cycles a frame of `frame_length` bytes (FCS included) takes on the line with its gap."""
    return (8 + frame_length + 12) // 2


def frame_end_fs(sfd_fs, frame_length):
    return sfd_fs + frame_length * 8 * FS_PER_NS


def cycles_between(a_fs, b_fs):
    return (b_fs - a_fs) / CYCLE_FS
