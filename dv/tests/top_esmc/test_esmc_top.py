"""ESMC on the ordinary clock: the slave against the model master, and the master."""

import random
import sys
from dataclasses import replace
from pathlib import Path

import cocotb
from cocotb.triggers import FallingEdge, RisingEdge, Timer

sys.path.insert(0, str(Path(__file__).resolve().parent))
sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "top"))

from env import Env, EPOCH_FS, PS_MASTER, PS_SLAVE, PS_UNCALIBRATED, STAGE_HOLDOVER, STAGE_LOCKED, \
    now_fs  # noqa: E402
from esmcenv import (PS_PASSIVE, EsmcTrack, arrival_fs, check_records, check_rx_state,  # noqa: E402
                     counters, cycle_at, esmc_records, model_port, pps_edge_cycles, record_fs,
                     status, write_config)
from hoststreams import HostStreams, test_frame  # noqa: E402
from sqmodel import eth, ptp  # noqa: E402
from sqmodel.esmc import (QL_DNU, QL_PRC, QL_SEC, QL_SSU_A, QL_SSU_B, EsmcConfig,  # noqa: E402
                          EsmcPartner, ExtTlv, build_pdu, ql_name)
from sqmodel.link import FS_PER_NS  # noqa: E402
from sqmodel.mac import STATUS_CRC, STATUS_RUNT  # noqa: E402
from test_top import (BUILD, SYNC_CYCLES, cold_lock, fault_records, lock_link,  # noqa: E402
                      program_port, pulse_reset, write_results)

PPS_CYCLES = 4000
SYNC_FS = SYNC_CYCLES * 16 * FS_PER_NS
ANNOUNCE_LINE_BYTES = 14 + 64 + 4


def pps_fs(env):
    return env.parameters["PPS_PERIOD_NS"] * FS_PER_NS


async def sent(env, partner, number, limit=20_000):
    """Wait until the partner's frame `number` has left, return its arrival at the block."""
    start = env.cycles()
    while number not in partner.sfds:
        if env.cycles() - start > limit:
            raise AssertionError(f"the partner's frame {number} never left")
        await env.wait_cycles(64)
    return arrival_fs(partner.far, number)


async def wait_lock(env, limit, poll=1024):
    """Poll until LOCKED and SLAVE, return the cycle or None after `limit` cycles."""
    start = env.cycles()
    while env.cycles() - start < limit:
        await env.wait_cycles(poll)
        if (await env.status())["STAGE"] == STAGE_LOCKED and await env.port_state(0) == PS_SLAVE:
            return env.cycles()
    return None


def ptp_types(far, since_fs=0):
    """Message types of the PTP frames the far end received from the block."""
    types = []
    for sfd_fs, frame in far.frames_in:
        if sfd_fs < since_fs:
            continue
        _, message = eth.ptp_payload(frame)
        if message is not None:
            types.append((sfd_fs, ptp.parse(message).msg_type))
    return types


# Ordinary clock as slave

async def slave_start(dut, seed, cfg):
    env = Env(dut, role="slave", seed=seed, link=lock_link(), vcxo_ppm=2.0, helper_ppm=-1.5,
              epoch_fs=EPOCH_FS)
    master = env.far[0]
    partner = EsmcPartner(ql=QL_PRC, interval_words=PPS_CYCLES).attach(master)
    await env.start()
    track = EsmcTrack(env, partner)
    track.start()
    env.dac_range = dict(main=(0x2000, 0xE000), helper=(0x2000, 0xE000))
    await program_port(env)
    await env.regs.update("MAIN_DAC_RANGE", MIN=0x2000, MAX=0xE000)
    await env.regs.update("HELPER_DAC_RANGE", MIN=0x2000, MAX=0xE000)
    await track.commit(**cfg)
    bound = sum([await env.regs.read(name) for name in
                 ("HELPER_TIMEOUT", "MAIN_TIMEOUT", "TIME_TIMEOUT")])
    divider = env.connect(0)
    return env, master, partner, track, bound, divider


async def ql_fall(env, master, partner, model, distance, name):
    """A QL-DNU PDU `distance` words after the next Announce, holdover, then PRC and re-lock."""
    result = dict(case=name, distance_words=distance)
    await esmc_records(env)
    while master.next_announce - (master.next_word or 0) < 600:
        await env.wait_cycles(512)
    seq = master.announce_seq
    number = partner.send_at(master.next_announce + 1 + distance, partner.pdu(True, QL_DNU),
                             then_ql=QL_DNU)
    arrival = await sent(env, partner, number, limit=distance + 20_000)
    announce_end = master.sent_announces[seq] + master.to_block_fs() + ANNOUNCE_LINE_BYTES * 8 * FS_PER_NS
    result["cycles_after_announce"] = round((arrival - announce_end) / (16 * FS_PER_NS))
    events = len(model.events)
    model.receive(partner.pdu(True, QL_DNU))
    await env.wait_cycles(3 * SYNC_CYCLES)
    records, _ = await esmc_records(env)
    check_records(env, name, records, model.events[events:])
    for record in records:
        latency = record_fs(env, record) - arrival
        result.setdefault("record_latency_intervals", []).append(round(latency / SYNC_FS, 3))
        if latency > 2 * SYNC_FS:
            env.fail(f"{name}: record {record['code']:#x} {latency / SYNC_FS:.2f} Sync intervals "
                     f"after the QL-DNU PDU reached the block")
    arrival_cycle = cycle_at(env, arrival)
    holdover = [p for p in env.esmc_track.polls if p.cycle >= arrival_cycle and p.stage == STAGE_HOLDOVER]
    if not holdover or holdover[0].cycle - arrival_cycle > 2 * SYNC_CYCLES:
        env.fail(f"{name}: no HOLDOVER within two Sync intervals of the QL-DNU PDU")
    else:
        result["holdover_intervals"] = round((holdover[0].cycle - arrival_cycle) / SYNC_CYCLES, 3)
    state = await env.port_state(0)
    result["state_in_holdover"] = state
    if state != PS_PASSIVE:
        env.fail(f"{name}: port state {state} with an ineligible port, expected PASSIVE")
    model.set_recovery(False)
    got = await status(env)
    if got["ELIGIBLE"] or got["RX_QL"] != QL_DNU:
        env.fail(f"{name}: ESMC_STATUS {got} after QL-DNU")
    # the master's QL returns
    number = partner.set_ql(QL_PRC)
    arrival = await sent(env, partner, number)
    model.receive(partner.pdu(True, QL_PRC))
    locked = await wait_lock(env, 34 * SYNC_CYCLES)
    if locked is None:
        env.fail(f"{name}: no lock within 34 Sync intervals of the QL-PRC PDU")
        return result
    result["relock_intervals"] = round((locked - cycle_at(env, arrival)) / SYNC_CYCLES, 2)
    if locked - cycle_at(env, arrival) > 32 * SYNC_CYCLES + 1024:
        env.fail(f"{name}: LOCKED {result['relock_intervals']} Sync intervals after the QL-PRC PDU")
    model.set_recovery(True)
    records, _ = await esmc_records(env)
    check_records(env, f"{name}, re-lock", records, model.events[events + 2:])
    return result


async def link_down_fails_ql(env, name):
    """After a cut fiber, the received QL must fail with the link or the PCS sync.

    Status is read in turns, PORT_STATUS then ESMC_STATUS, and the first read of each
    that shows the fall gives its cycle. The two must be within a few cycles.
    """
    regs = env.regs
    env.disconnect(0)
    start = env.cycles()
    link_fall = valid_fall = None
    while env.cycles() - start < 20_000 and (link_fall is None or valid_fall is None):
        port_status = await regs.read("PORT_STATUS", 0)
        cycle = env.apb.setup_cycle
        link = regs.map.extract("PORT_STATUS", "LINK_UP", port_status, 0)
        sync = regs.map.extract("PORT_STATUS", "SYNC", port_status, 0)
        if link_fall is None and not (link and sync):
            link_fall = cycle
        esmc_status = await status(env)
        if valid_fall is None and not esmc_status["RX_VALID"]:
            valid_fall = env.apb.setup_cycle
    if link_fall is None or valid_fall is None:
        env.fail(f"{name}: link fall at {link_fall}, RX_VALID fall at {valid_fall}, 20,000 "
                 f"cycles after the fiber was cut")
        return None
    lag = valid_fall - link_fall
    if not -16 <= lag <= 8:
        env.fail(f"{name}: RX_VALID read 0 first {lag} cycles after PORT_STATUS showed the link "
                 f"or sync down")
    return dict(link_fall_cycles=link_fall - start, rx_valid_lag_cycles=lag)


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def test_esmc_oc_slave(dut):
    """OC slave with ESMC TX, RX and qualification: lock, QL falls, timeout, re-links."""
    cfg = dict(tx_enable=True, rx_enable=True, qualify=True, locked_ql=QL_PRC,
               holdover_ql=QL_SSU_A, free_run_ql=QL_SSU_B)
    env, master, partner, track, bound, divider = await slave_start(dut, 31, cfg)
    env.esmc_track = track
    results = dict(setup={k: (ql_name(v) if k.endswith("_ql") else v) for k, v in cfg.items()})
    model = model_port(env, EsmcConfig(rx_enable=True, qualify=True))
    model.set_link(True)
    model.receive(partner.pdu())

    # cold lock from reset
    lock = await cold_lock(env, bound, divider, name="esmc_oc_slave")
    results["lock_cycle"] = lock["lock_cycle"]
    if PS_UNCALIBRATED not in lock["states"]:
        env.fail(f"port never reported UNCALIBRATED: {lock['states']}")
    model.set_recovery(True)
    records, others = await esmc_records(env)
    check_records(env, "cold lock", records, [])
    results["acquisition_events"] = [hex(r["code"]) for r in others]
    if not await env.regs.field("IRQ_STATUS", "QL_CHANGE"):
        env.fail("IRQ_STATUS.QL_CHANGE not set by the first PDU")
    await check_rx_state(env, "locked", model)

    # clean run with ESMC on: no event
    await env.wait_cycles(8 * SYNC_CYCLES)
    records, others = await esmc_records(env)
    results["clean_events"] = [hex(r["code"]) for r in records + others]
    if records or fault_records(others):
        env.fail(f"events logged in the clean run: {results['clean_events']}")

    # QL-DNU at several distances after the decision that an Announce starts
    results["ql_fall"] = []
    for distance in (0, 4000, 8000, 16000):
        results["ql_fall"].append(await ql_fall(env, master, partner, model, distance,
                                                f"QL-DNU {distance} words after an Announce"))

    # the master's PDUs stop
    before = await counters(env)
    partner.running = False
    last = partner.last_sent()
    last_arrival = await sent(env, partner, last)
    await env.wait_cycles(6 * PPS_CYCLES + 2 * SYNC_CYCLES)
    events = len(model.events)
    for tick in pps_edge_cycles(env, last_arrival, now_fs()):
        model.pps(time=tick)
    records, _ = await esmc_records(env)
    check_records(env, "PDUs stop", records, model.events[events:])
    timeout = dict()
    stamps = [r for r in records if r["code"] == 0x24]
    if stamps:
        latency = record_fs(env, stamps[0]) - last_arrival
        timeout["timeout_periods"] = round(latency / pps_fs(env), 3)
        if not 4 * pps_fs(env) <= latency <= 5 * pps_fs(env) + 64 * 16 * FS_PER_NS:
            env.fail(f"receive timeout {latency / pps_fs(env):.3f} PPS periods after the last PDU")
        tick = cycle_at(env, record_fs(env, stamps[0]))
        holdover = [p for p in track.polls if p.cycle >= tick - 512 and p.stage == STAGE_HOLDOVER]
        if not holdover or holdover[0].cycle - tick > 2 * SYNC_CYCLES:
            env.fail("no HOLDOVER within two Sync intervals of the receive timeout")
        else:
            timeout["holdover_intervals"] = round((holdover[0].cycle - tick) / SYNC_CYCLES, 3)
    after = await counters(env)
    if after["timeout"] != before["timeout"] + 1:
        env.fail(f"CNT_ESMC_TIMEOUT {before['timeout']} then {after['timeout']}")
    model.set_recovery(False)
    partner.running = True
    partner.restart()
    number = partner.numbered
    await env.wait_cycles(64)
    arrival = await sent(env, partner, number)
    model.receive(partner.pdu())
    locked = await wait_lock(env, 34 * SYNC_CYCLES)
    if locked is None or locked - cycle_at(env, arrival) > 32 * SYNC_CYCLES + 1024:
        env.fail(f"no lock within 32 Sync intervals of the first PDU after the timeout")
    else:
        timeout["relock_intervals"] = round((locked - cycle_at(env, arrival)) / SYNC_CYCLES, 2)
    model.set_recovery(True)
    results["timeout"] = timeout
    await esmc_records(env)

    # re-link at the reset timers: the figures of the re-lock test
    events = len(model.events)
    results["link_down"] = await link_down_fails_ql(env, "link down")
    model.set_link(False)
    await env.wait_cycles(2000)
    master.next_announce = None
    new_divider = (divider + 7) % 20
    partner.restart()
    env.connect(0, new_divider)
    relink = env.cycles()
    relock = await cold_lock(env, bound, new_divider, limit=32 * SYNC_CYCLES, name="esmc_oc_slave")
    relock_cycles = env.cycles() - relink
    model.set_link(True)
    model.receive(partner.pdu())
    model.set_recovery(True)
    start_fs = now_fs()
    await env.wait_cycles(16 * SYNC_CYCLES)
    errors = env.pps_errors_ps(since_fs=start_fs)
    results["relink"] = dict(relock_cycles=relock_cycles, relock_intervals=relock_cycles / SYNC_CYCLES,
                             new_divider=new_divider, bitslide=relock["bitslide"],
                             pps_mean_ps=sum(errors) / len(errors))
    dut._log.info(f"re-link with ESMC and qualification at reset timers: LOCKED after "
                  f"{relock_cycles} cycles ({relock_cycles / SYNC_CYCLES:.2f} Sync intervals), "
                  f"PPS mean {results['relink']['pps_mean_ps']:.1f} ps over {len(errors)} edges")
    if abs(results["relink"]["pps_mean_ps"]) > 150:
        env.fail(f"PPS mean error {results['relink']['pps_mean_ps']:.1f} ps after the re-link")
    records, _ = await esmc_records(env)
    # whether the port is still the recovery port when its eligibility falls on a link drop
    # is a race the description leaves open, so 0x26 may or may not be logged
    expected = model.events[events:]
    if [r["code"] for r in records] == [] and [e.code for e in expected] == [0x26]:
        expected = []
    check_records(env, "re-link", records, expected)
    results["relink"]["esmc_records"] = [(hex(r["code"]), hex(r["data"])) for r in records]

    # re-link with the first PDU after the first Announce
    events = len(model.events)
    env.disconnect(0)
    model.set_link(False)
    await env.wait_cycles(2000)
    master.next_announce = None
    newer_divider = (new_divider + 5) % 20
    partner.restart(delay_words=2000)
    announces_before = set(master.sent_announces)
    numbered = partner.numbered
    env.connect(0, newer_divider)
    relink = env.cycles()
    relock = await cold_lock(env, bound, newer_divider, limit=32 * SYNC_CYCLES,
                             name="esmc_oc_slave")
    late = dict(relock_cycles=env.cycles() - relink,
                relock_intervals=(env.cycles() - relink) / SYNC_CYCLES)
    first_announce = min((t for s, t in master.sent_announces.items() if s not in announces_before),
                         default=None)
    first_pdu = min((t for n, t in partner.sfds.items() if n >= numbered), default=None)
    if first_announce is None or first_pdu is None or first_pdu <= first_announce:
        env.fail(f"the first PDU after the re-link did not follow the first Announce "
                 f"({first_pdu} fs, {first_announce} fs)")
    else:
        late["pdu_after_announce_cycles"] = round((first_pdu - first_announce) / (16 * FS_PER_NS))
    results["late_pdu_relink"] = late
    dut._log.info(f"re-link with the first PDU after the first Announce: LOCKED after "
                  f"{late['relock_intervals']:.2f} Sync intervals")
    model.set_link(True)
    model.receive(partner.pdu())
    model.set_recovery(True)
    await env.wait_cycles(2 * SYNC_CYCLES)
    records, _ = await esmc_records(env)
    expected = model.events[events:]
    if [r["code"] for r in records] == [] and [e.code for e in expected] == [0x26]:
        expected = []
    check_records(env, "re-link with a late PDU", records, expected)

    # the whole stream
    await env.wait_cycles(2 * PPS_CYCLES)
    checked = track.check_pdus("slave")
    results["pdus"] = len(checked)
    results["pdu_qls"] = sorted({ql_name(ql) for _, ql, _, _ in checked})
    results["timing"] = track.check_timing("slave", checked)
    results["decoded"] = track.check_decode(BUILD / "esmc_oc_slave.pcap", "slave")
    dnu = [c for c, ql, _, _ in checked if ql == QL_DNU]
    block = [c for c, ql, _, _ in checked if ql != QL_DNU]
    if not dnu or not block:
        env.fail(f"the slave sent {len(dnu)} QL-DNU PDUs and {len(block)} others")
    syncs = [t for t, kind in ptp_types(master) if kind in (ptp.SYNC, ptp.ANNOUNCE)]
    results["sync_or_announce_from_block"] = len(syncs)
    if syncs:
        env.fail(f"the block sent {len(syncs)} Sync or Announce messages toward its master")
    for _, error in master.errors[:4]:
        env.fail(f"link from the block: {error}")
    results["cycles_per_second"] = env.cycles_per_second()
    write_results("esmc_oc_slave", results)
    assert not env.failures, "; ".join(env.failures[:10])


# Ordinary clock as master

def parser_cases(partner_mac):
    """Frames for the parser: (name, frame without FCS, corrupt FCS)."""
    ext = ExtTlv(0x20, 0x0011223344556677, 0x01, 3, 1)
    good = build_pdu(partner_mac, QL_PRC)
    slow = bytes.fromhex("0180c2000002") + partner_mac + bytes.fromhex("8809")
    return [
        ("good", good, False),
        ("good with extended TLV", build_pdu(partner_mac, QL_SSU_A, True, ext), False),
        ("wrong OUI", build_pdu(partner_mac, QL_PRC, oui=bytes.fromhex("0019a8")), False),
        ("wrong slow protocol subtype", build_pdu(partner_mac, QL_PRC, subtype=0x0B), False),
        ("wrong ITU subtype", build_pdu(partner_mac, QL_PRC, itu_subtype=0x0002), False),
        ("wrong version", build_pdu(partner_mac, QL_PRC, version=2), False),
        ("no QL TLV", build_pdu(partner_mac, QL_PRC, ql_type=0x03), False),
        ("wrong QL TLV length", build_pdu(partner_mac, QL_PRC, ql_length=3), False),
        ("wrong extended TLV length", build_pdu(partner_mac, QL_SSU_B, ext=ext, ext_length=19), False),
        ("unknown TLV after the QL TLV", build_pdu(partner_mac, QL_SEC, ext=ext, ext_type=0x7F), False),
        ("good again", build_pdu(partner_mac, QL_PRC, ext=ext), False),
        ("runt", build_pdu(partner_mac, QL_SSU_A, pad=False) + bytes(12), False),
        ("bad CRC", build_pdu(partner_mac, QL_SSU_A), True),
        ("wrong destination", build_pdu(partner_mac, QL_SSU_A, dst=bytes.fromhex("0180c200000e")),
         False),
        ("another slow protocol", slow + bytes([0x01, 0x01]) + bytes(44), False),
        ("unlisted code", build_pdu(partner_mac, 0x0), False),
        ("good at the end", build_pdu(partner_mac, QL_PRC), False),
    ]


async def run_parser_cases(env, partner, model, results):
    hosts = HostStreams(env, random.Random(77))
    done = False
    receiver = cocotb.start_soon(hosts.receive_loop(lambda: done))
    partner.running = False
    expected_host = []
    cases = []
    for name, frame, corrupt in parser_cases(partner.mac):
        before = await counters(env)
        number = partner.send_now(frame, corrupt)
        await sent(env, partner, number)
        await env.wait_cycles(300)
        after = await counters(env)
        status_bits = (STATUS_CRC if corrupt else 0) | (STATUS_RUNT if len(frame) + 4 < 64 else 0)
        rx, fmt = model.counters["rx"], model.counters["format_err"]
        host = model.host_gets(frame, status_bits)
        verdict = model.receive(frame, status_bits)
        kind = verdict.kind if verdict else "off"
        if host:
            expected_host.append(frame)
        deltas = dict(rx=after["rx"] - before["rx"], format_err=after["format_err"] - before["format_err"])
        want = dict(rx=model.counters["rx"] - rx, format_err=model.counters["format_err"] - fmt)
        cases.append(dict(case=name, verdict=kind, host=host, counted=deltas))
        if deltas != want:
            env.fail(f"parser case {name}: counters moved by {deltas}, the model says {want}")
        await check_rx_state(env, f"parser case {name}", model)
    await env.wait_cycles(2000)
    done = True
    await receiver
    got = [frame for _, frame in hosts.received]
    if got != expected_host:
        env.fail(f"host RX got {len(got)} frames ({[f[12:16].hex() for f in got]}), the model "
                 f"gives {len(expected_host)} ({[f[12:16].hex() for f in expected_host]})")
    partner.running = True
    partner.restart()
    results["parser_cases"] = cases


async def commit_behind_host_frames(env, track, hosts, **changes):
    """A commit whose tick falls while two long host frames hold the line."""
    cfg = replace(track.config, **changes)
    await write_config(env, cfg)
    count = len(env.pps_times)
    while len(env.pps_times) == count:
        await env.wait_cycles(64)
    tick_fs = env.pps_times[-1] + pps_fs(env)
    await env.regs.update("CTRL", COMMIT=1)
    await Timer(max(1, tick_fs - 1200 * 16 * FS_PER_NS - now_fs()), "fs")

    async def frames():
        for n in range(3):
            await hosts.send(test_frame(hosts.rng, 1000, 0, n))
    sender = cocotb.start_soon(frames())
    await Timer(max(1, tick_fs + 1500 * 16 * FS_PER_NS - now_fs()), "fs")
    await sender
    if (await env.status())["COMMIT_PENDING"]:
        env.fail("a commit was still pending after its tick")
    landed = [t for t in env.pps_times if abs(t - tick_fs) < 64 * 16 * FS_PER_NS]
    if not landed:
        raise AssertionError("no PPS edge near the predicted one")
    cycle = env.clock.cycle_of(landed[0])
    track.configs.append((cycle, cfg))
    return cycle


async def domain_resets(env, track, partner, results):
    dut = env.dut
    found = {}
    stream = track.stream()
    lags = sorted(c - cycle_at(env, t) for c, _ in stream[-12:] for t in env.pps_times
                  if 0 <= c - cycle_at(env, t) < 400)
    lag = lags[len(lags) // 2] if lags else 20
    found["pdu_lag_after_pps"] = lag

    async def mid_tx_pdu():
        count = len(env.pps_times)
        while len(env.pps_times) == count:
            await RisingEdge(dut.pps_out)
        for _ in range(lag + 12):
            await RisingEdge(dut.clk_ref)

    # dmtd alone, while a PDU leaves
    await mid_tx_pdu()
    cut = env.cycles()
    await pulse_reset(env, dut.rst_dmtd, dut.clk_dmtd, 16)
    found["dmtd_reset_cycle"] = cut
    await env.wait_cycles(3 * PPS_CYCLES)

    # rx alone, while a PDU comes in
    partner.running = False
    await env.wait_cycles(PPS_CYCLES // 2)
    before = await counters(env)
    number = partner.send_now(partner.pdu())
    while number not in partner.sfds:
        await env.wait_cycles(4)
    middle = partner.sfds[number] + partner.far.to_block_fs() + 30 * 16 * FS_PER_NS
    await Timer(max(1, middle - now_fs()), "fs")
    found["rx_reset_cycle"] = env.cycles()
    await pulse_reset(env, dut.rst_rx, dut.g_port[0].clk, 16)
    await env.wait_cycles(400)
    after = await counters(env)
    if after["rx"] != before["rx"]:
        env.fail(f"a PDU cut by rst_rx was accepted: CNT_ESMC_RX {before['rx']} then {after['rx']}")
    partner.running = True
    partner.restart()
    start = env.cycles()
    while env.cycles() - start < 60_000:
        await env.wait_cycles(1024)
        got = await status(env)
        if got["RX_VALID"] and got["RX_QL"] == partner.ql:
            found["rx_valid_again_cycles"] = env.cycles() - start
            break
    else:
        env.fail("the received QL did not return after the rx reset")

    # ref alone, while a PDU leaves
    await track.pause()
    await mid_tx_pdu()
    cut_fs = now_fs()
    dut.rst_ref.value = 1
    for _ in range(20):
        await RisingEdge(dut.clk_ref)
    env.spi_base = int(dut.u_loop.u_plant.spi_violations.value)
    await FallingEdge(dut.clk_ref)
    dut.rst_ref.value = 0
    track.block_reset(cycle_at(env, cut_fs))
    found["ref_reset_cycle"] = cycle_at(env, cut_fs)
    track.resume()
    regs = env.regs
    wrong = {}
    for name in ("ESMC_CTRL", "ESMC_STATUS", "ESMC_RX_EXT", "ESMC_RX_ID_LO", "ESMC_RX_ID_HI",
                 "CNT_ESMC_TX_INFO", "CNT_ESMC_TX_EVENT", "CNT_ESMC_RX", "CNT_ESMC_FORMAT_ERR",
                 "CNT_ESMC_TIMEOUT"):
        value = await regs.read(name, 0)
        if value != regs.map.register_reset(name, 0):
            wrong[name] = hex(value)
    for name in ("ESMC_TIMERS", "ESMC_QL", "ESMC_STATUS"):
        value = await regs.read(name)
        if value != regs.map.register_reset(name):
            wrong[name] = hex(value)
    if wrong:
        env.fail(f"ESMC registers not at their reset values after rst_ref: {wrong}")
    # the cut PDU is the only bad frame on the line
    far = partner.far
    near = [e for e in far.errors if abs(e[0] - cut_fs) < 2000 * 16 * FS_PER_NS]
    found["cut_frames"] = len(near)
    for error in far.errors:
        if error not in near:
            env.fail(f"link from the block: {error[1]}")
    far.errors.clear()
    if not env.an:
        await regs.update("PORT_CTRL", 0, AN_ENABLE=0)
    await env.wait_cycles(3 * PPS_CYCLES)
    results["domain_resets"] = found


@cocotb.test(timeout_time=30, timeout_unit="ms")
async def test_esmc_oc_master(dut):
    """OC master: free-run QL, QL register commits, parser cases, minimum QL, domain resets."""
    env = Env(dut, role="master", seed=32, link=lock_link())
    peer = env.far[0]
    partner = EsmcPartner(ql=QL_PRC, interval_words=PPS_CYCLES).attach(peer)
    await env.start()
    track = EsmcTrack(env, partner)
    track.start()
    results = {}
    await track.commit(tx_enable=True, rx_enable=True)
    env.connect(0)
    model = model_port(env, EsmcConfig(rx_enable=True))
    model.set_link(True)
    await env.wait_cycles(3 * PPS_CYCLES)
    while not (await status(env))["RX_VALID"]:
        await env.wait_cycles(1024)
        if env.cycles() - env.sim_start > 100_000:
            raise AssertionError("no PDU accepted 100,000 cycles after link-up")
    model.receive(partner.pdu())
    await check_rx_state(env, "link up", model)

    # parser cases, each counted and with exactly one host decision
    await run_parser_cases(env, partner, model, results)
    model.receive(partner.pdu())

    # QL_CHANGE without a record, then qualification and the minimum QL
    await env.regs.write("IRQ_STATUS", 1 << 7)
    events = len(model.events)
    await sent(env, partner, partner.set_ql(QL_SSU_A))
    model.receive(partner.pdu())
    await env.wait_cycles(400)
    if not await env.regs.field("IRQ_STATUS", "QL_CHANGE"):
        env.fail("IRQ_STATUS.QL_CHANGE not set by a change from QL-PRC to QL-SSU-A")
    await track.commit(qualify=True)
    model.set_config(qualify=True)
    await sent(env, partner, partner.set_ql(QL_DNU))
    model.receive(partner.pdu())
    await env.wait_cycles(400)
    await check_rx_state(env, "qualified, QL-DNU", model)
    minimum = []
    for code in (QL_DNU, 0x0):
        await track.commit(min_ql=code)
        model.set_config(min_ql=code)
        for _ in range(3):
            await env.wait_cycles(PPS_CYCLES)
            eligible = (await status(env))["ELIGIBLE"]
            minimum.append((hex(code), eligible))
            if eligible:
                env.fail(f"a port receiving QL-DNU is eligible with MIN_QL {code:#x}")
    await sent(env, partner, partner.set_ql(QL_PRC))
    model.receive(partner.pdu())
    await env.wait_cycles(400)
    await check_rx_state(env, "QL-PRC with MIN_QL 0x0", model)
    records, _ = await esmc_records(env)
    check_records(env, "minimum QL", records, model.events[events:])
    results["minimum_ql"] = dict(reads=minimum, records=[(hex(r["code"]), hex(r["data"]))
                                                          for r in records])
    await track.commit(min_ql=QL_SEC, qualify=False)
    model.set_config(min_ql=QL_SEC, qualify=False)

    # commits of the QL registers, each on a tick with PDUs held behind host frames
    track.snapshot_cycles = 900
    track.earliest_new = 900
    hosts = HostStreams(env, random.Random(78))
    base_mac = int.from_bytes(track.config.mac, "big")
    plan = [dict(free_run_ql=QL_PRC, ext_enable=True, mac=base_mac + 0x10),
            dict(free_run_ql=QL_SSU_A, ext_enable=False, clock_identity=0x020000FFFE0000A1),
            dict(free_run_ql=QL_DNU, ext_enable=True, mac=base_mac + 0x20),
            dict(free_run_ql=QL_SEC, ext_enable=True, clock_identity=0x020000FFFE0000A2),
            dict(free_run_ql=QL_SEC, mac=base_mac + 0x30),
            dict(free_run_ql=QL_SSU_B, ext_enable=False),
            dict(free_run_ql=QL_SEC, holdover_ql=QL_PRC, locked_ql=QL_DNU)]
    commit_ticks = []
    for changes in plan:
        if "mac" in changes:
            changes["mac"] = changes["mac"].to_bytes(6, "big")
        commit_ticks.append(await commit_behind_host_frames(env, track, hosts, **changes))
        await env.wait_cycles(PPS_CYCLES)
    count = len(env.pps_times)
    while len(env.pps_times) == count:
        await env.wait_cycles(256)
    await env.wait_cycles(PPS_CYCLES // 4)
    count = await counters(env)
    read_cycle = env.cycles()
    checked = [c for c in track.check_pdus("master, commits") if c[0] < read_cycle]
    sent_pdus = [r.parsed for c, r in track.stream() if c < read_cycle]
    landing = []
    for tick in commit_ticks:
        after = [(c - tick, ql_name(ql), event, k) for c, ql, event, k in checked if c >= tick - 8]
        landing.append(after[:2])
    results["commit_landings"] = landing
    changes = sum(1 for a, b in zip(track.configs, track.configs[1:])
                  if a[1].free_run_ql != b[1].free_run_ql and a[1].tx_enable and b[1].tx_enable)
    events_sent = sum(1 for _, _, event, _ in checked if event)
    results["ql_register_changes"] = changes
    results["event_pdus"] = events_sent
    if events_sent != changes:
        env.fail(f"{events_sent} event PDUs for {changes} changes of the transmit QL")
    held = [land for land in landing if land and land[0][0] > 100]
    results["commits_with_a_held_pdu"] = len(held)
    if not held:
        env.fail("no commit found a PDU held behind a host frame")
    received = (sum(1 for p in sent_pdus if not p.event), sum(1 for p in sent_pdus if p.event))
    results["tx_counters"] = dict(info=count["tx_info"], event=count["tx_event"],
                                  received=received)
    if (count["tx_info"], count["tx_event"]) != received:
        env.fail(f"CNT_ESMC_TX_INFO {count['tx_info']} and _EVENT {count['tx_event']}, the "
                 f"partner received {received[0]} and {received[1]}")
    state = await env.port_state(0)
    results["state"] = state
    if state != PS_MASTER:
        env.fail(f"port state {state} before the resets, expected MASTER")

    # a reset of each domain alone in the middle of a PDU
    await domain_resets(env, track, partner, results)
    await track.commit(tx_enable=True, rx_enable=True)
    await env.wait_cycles(4 * PPS_CYCLES)

    checked = track.check_pdus("master")
    results["pdus"] = len(checked)
    results["timing"] = track.check_timing("master", checked)
    results["decoded"] = track.check_decode(BUILD / "esmc_oc_master.pcap", "master")
    for _, error in peer.errors[:4]:
        env.fail(f"link from the block: {error}")
    results["cycles_per_second"] = env.cycles_per_second()
    write_results("esmc_oc_master", results)
    assert not env.failures, "; ".join(env.failures[:10])
