"""ESMC on the boundary clock: failover on the QL, wait-to-restore, rate limit and extended TLV."""

import sys
from pathlib import Path

import cocotb

sys.path.insert(0, str(Path(__file__).resolve().parent))

from esmcbcenv import (ACCEPT_CYCLES, PPS_CYCLES, PS_MASTER, PS_PASSIVE,  # noqa: E402
                       PS_PRE_MASTER, PS_SLAVE, PS_UNCALIBRATED, BcEsmc, compare_records,
                       split_records, steady_model, ticks_until_eligible, wait_state)
from bcenv import (failover, failover_env, make_env, program_port, return_to_first,  # noqa: E402
                   serve_before_failover)
from env import STAGE_HOLDOVER, STAGE_LOCKED, now_fs  # noqa: E402
from esmcenv import arrival_fs, counters, cycle_at, record_fs  # noqa: E402
from sqmodel import esmc, ptp  # noqa: E402
from sqmodel.esmc import (QL_DNU, QL_PRC, QL_SEC, QL_SSU_A, QL_SSU_B, EsmcPartner,  # noqa: E402
                          ExtTlv, build_pdu, ql_name)
from sqmodel.link import FS_PER_NS  # noqa: E402
from test_top import BLOCK_CLOCK_ID, BUILD, SYNC_CYCLES, cold_lock, write_results  # noqa: E402

SYNC_FS = SYNC_CYCLES * 16 * FS_PER_NS
ANNOUNCE_LINE_BYTES = 14 + 64 + 4
WAIT_TO_RESTORE = 3
MAC_A = bytes.fromhex("001122334455")
MAC_B = bytes.fromhex("0011223344aa")
CRC_ERROR = 0x10


async def sent(env, partner, number, limit=20_000):
    """Wait until the partner's frame `number` has left, return its arrival at the block."""
    start = env.cycles()
    while number not in partner.sfds:
        if env.cycles() - start > limit:
            raise AssertionError(f"the partner's frame {number} never left")
        await env.wait_cycles(64)
    return arrival_fs(partner.far, number)


def recovering(port):
    return lambda p: p.stage == STAGE_LOCKED and p.recovery_valid and p.recovery_port == port \
        and p.ports[port].state == PS_SLAVE


def not_recovering(port):
    return lambda p: not (p.recovery_valid and p.recovery_port == port)


def ptp_sent_to(far, kinds, since_fs=0, until_fs=None):
    until_fs = until_fs if until_fs is not None else 1 << 80
    return [(t, m.msg_type) for t, m in far.messages
            if since_fs <= t < until_fs and m.msg_type in kinds]


async def bring_up_esmc(env, track, cfg, name):
    for port in range(2):
        await program_port(env, port, link=env.links[port])
    await track.commit(**cfg)
    bound = sum([await env.regs.read(reg) for reg in
                 ("HELPER_TIMEOUT", "MAIN_TIMEOUT", "TIME_TIMEOUT")])
    divider = env.connect(0)
    env.connect(1)
    lock = await cold_lock(env, bound, divider, name=name)
    return lock, bound


async def effect(env, track, what, arrival, records, expected, result):
    """The fault of one PDU: records as the model gives them within two Sync intervals, and
    the port no longer the recovery port within two Sync intervals."""
    result["records"] = compare_records(env, what, records, expected)
    for record in records:
        latency = record_fs(env, record) - arrival
        result.setdefault("record_latency_intervals", []).append(round(latency / SYNC_FS, 3))
        if latency > 2 * SYNC_FS or latency < 0:
            env.fail(f"{what}: record {record['code']:#x} {latency / SYNC_FS:.2f} Sync intervals "
                     f"after the PDU reached the block")
    arrival_cycle = cycle_at(env, arrival)
    polls = [p for p in track.polls_since(arrival_cycle) if p.cycle <= arrival_cycle + 2 * SYNC_CYCLES]
    moved = [p for p in polls if not_recovering(0)(p)]
    if not moved:
        env.fail(f"{what}: port 0 still the recovery port two Sync intervals after the PDU")
    else:
        poll = moved[0]
        result["effect_cycles"] = poll.cycle - arrival_cycle
        result["effect"] = "failover" if any(p.recovery_valid and p.recovery_port == 1
                                             for p in moved) else "holdover"
        result["port_states_after"] = [s.state for s in poll.ports]
    result["pdus_after"] = [[(c - arrival_cycle, ql_name(r.parsed.ql), r.parsed.event)
                             for c, r in track.stream(port)
                             if arrival_cycle <= c <= arrival_cycle + SYNC_CYCLES]
                            for port in range(2)]


# failover on the QL, wait-to-restore, distances to the decision, rate limit

@cocotb.test(timeout_time=160, timeout_unit="ms")
async def test_esmc_bc_failover(dut):
    env, first, second = failover_env(dut, 53)
    partners = [EsmcPartner(ql=QL_PRC, mac=MAC_A, interval_words=PPS_CYCLES).attach(first),
                EsmcPartner(ql=QL_PRC, mac=MAC_B, interval_words=PPS_CYCLES).attach(second)]
    await env.start()
    track = BcEsmc(env, partners)
    track.start()
    cfg = dict(tx_enable=True, rx_enable=True, qualify=True, min_ql=QL_SSU_A,
               wait_to_restore=WAIT_TO_RESTORE, holdover_ql=QL_SSU_A, free_run_ql=QL_SEC,
               locked_ql=QL_SEC)
    lock, _ = await bring_up_esmc(env, track, cfg, "esmc_bc_failover")
    results = dict(lock_cycle=lock["lock_cycle"],
                   setup={k: (ql_name(v) if k.endswith("_ql") else v) for k, v in cfg.items()})
    records, others = await split_records(env)
    if records:
        env.fail(f"cold lock: ESMC records {[hex(r['code']) for r in records]}")
    cfg0 = track.config(0)

    # QL-PRC then QL-SSU-B from A, below the minimum QL-SSU-A
    fall = dict()
    _, first_read, anchored = await serve_before_failover(env, fall)
    model = steady_model(0, cfg0, MAC_A, QL_PRC, recovery=True)
    pdu = {}

    async def lose():
        await split_records(env)
        pdu["number"] = partners[0].set_ql(QL_SSU_B)
        model.receive(partners[0].pdu(True, QL_SSU_B))
    fall.update(await failover(env, first_read, lose, 18))
    arrival = arrival_fs(first, pdu["number"])
    records, others = await split_records(env)
    await effect(env, track, "QL fall", arrival, records, model.events, fall)
    fall["other_records"] = [hex(r["code"]) for r in others]
    state = await env.port_state(0)
    fall["port0_state"] = state
    if state != PS_PASSIVE:
        env.fail(f"QL fall: port 0 in state {state} below the minimum QL, expected PASSIVE")
    model.set_recovery(False)

    # A back at QL-PRC: port 0 eligible after the wait-to-restore, only then recovery again
    back = dict()

    async def come_back():
        back["number"] = partners[0].set_ql(QL_PRC)
        return WAIT_TO_RESTORE * PPS_CYCLES // SYNC_CYCLES + 36
    back["return_edges"] = await return_to_first(env, back, first_read, come_back)
    events = len(model.events)
    back["model_ticks"] = ticks_until_eligible(model, partners[0].pdu(True, QL_PRC))
    arrival = arrival_fs(first, back["number"])
    arrival_cycle = cycle_at(env, arrival)
    polls = track.polls_since(arrival_cycle)
    eligible = [p for p in polls if p.ports[0].eligible]
    returned = [p for p in polls if p.recovery_valid and p.recovery_port == 0]
    if not eligible or not returned:
        env.fail(f"wait-to-restore: port 0 eligible in {len(eligible)} polls and recovery "
                 f"port in {len(returned)} after QL-PRC")
    else:
        # a tick between the last bit and the acceptance of the PDU may or may not count
        ticks = [t for t in track.tick_cycles() if arrival_cycle < t <= eligible[0].cycle]
        close = [t for t in ticks if t <= arrival_cycle + ACCEPT_CYCLES]
        back.update(eligible_cycles=eligible[0].cycle - arrival_cycle,
                    eligible_periods=round((eligible[0].cycle - arrival_cycle) / PPS_CYCLES, 3),
                    ticks_to_eligible=len(ticks),
                    recovery_cycles=returned[0].cycle - arrival_cycle,
                    recovery_after_eligible_cycles=returned[0].cycle - eligible[0].cycle)
        register = await env.regs.field("ESMC_TIMERS", "WAIT_TO_RESTORE")
        back["register"] = register
        low = (back["model_ticks"] - 1) * PPS_CYCLES
        high = back["model_ticks"] * PPS_CYCLES + track.poll_cycles + 64
        if register != WAIT_TO_RESTORE or back["model_ticks"] != register:
            env.fail(f"wait-to-restore: register {register}, model {back['model_ticks']} ticks")
        if not back["model_ticks"] <= len(ticks) <= back["model_ticks"] + len(close) or \
                not low <= back["eligible_cycles"] <= high:
            env.fail(f"wait-to-restore: eligible {back['eligible_cycles']} cycles and "
                     f"{len(ticks)} PPS ticks after QL-PRC, the register gives "
                     f"{back['model_ticks']} ticks ({low} to {high} cycles)")
        if returned[0].cycle < eligible[0].cycle:
            env.fail(f"wait-to-restore: port 0 recovery port at cycle {returned[0].cycle}, "
                     f"before it was eligible at cycle {eligible[0].cycle}")
        if back["recovery_after_eligible_cycles"] > 2 * SYNC_CYCLES:
            env.fail(f"wait-to-restore: recovery port 0 {back['recovery_after_eligible_cycles']} "
                     f"cycles after eligibility")
    records, others = await split_records(env)
    back["records"] = compare_records(env, "return", records, model.events[events:])
    back["other_records"] = [hex(r["code"]) for r in others]
    toward = ptp_sent_to(first, (ptp.SYNC, ptp.ANNOUNCE), since_fs=arrival_fs(first, pdu["number"])
                         + SYNC_FS, until_fs=arrival)
    if toward:
        env.fail(f"QL fall: {len(toward)} Sync or Announce sent to A while port 0 was ineligible")
    results.update(ql_fall_failover=fall, wait_to_restore=back)
    dut._log.info(f"ql_fall_failover: step {fall['step_ps']:.1f} ps, PPS step "
                  f"{fall['pps_step_ps']:.1f} ps; wait_to_restore: eligible "
                  f"{back.get('eligible_periods')} periods, {back.get('ticks_to_eligible')} ticks "
                  f"after QL-PRC")

    # QL-DNU at distances after the decision an Announce starts
    distances = []
    for distance in (1, 4000, 8000, 16000):
        what = f"QL-DNU {distance} cycles after the decision"
        case = dict(distance=distance)
        ready = await wait_state(env, track, recovering(0), 48 * SYNC_CYCLES)
        if ready is None:
            env.fail(f"{what}: not LOCKED on port 0 beforehand")
            distances.append(case)
            break
        await split_records(env)
        model = steady_model(0, cfg0, MAC_A, QL_PRC, recovery=True)
        while first.next_announce - (first.next_word or 0) < 600:
            await env.wait_cycles(512)
        seq = first.announce_seq
        number = partners[0].send_at(first.next_announce + 1 + distance,
                                     partners[0].pdu(True, QL_DNU), then_ql=QL_DNU)
        arrival = await sent(env, partners[0], number, limit=distance + 20_000)
        announce_end = first.sent_announces[seq] + first.to_block_fs() + \
            ANNOUNCE_LINE_BYTES * 8 * FS_PER_NS
        case["cycles_after_announce"] = round((arrival - announce_end) / (16 * FS_PER_NS))
        model.receive(partners[0].pdu(True, QL_DNU))
        await env.wait_cycles(3 * SYNC_CYCLES)
        records, others = await split_records(env)
        await effect(env, track, what, arrival, records, model.events, case)
        case["other_records"] = [hex(r["code"]) for r in others]
        partners[0].set_ql(QL_PRC)
        distances.append(case)
    results["ql_dnu_distances"] = distances

    # A's QL flaps between QL-SSU-A and QL-PRC, with one PDU with a bad CRC in the run
    flap = dict(interval=250, changes=48)
    ready = await wait_state(env, track, lambda p: recovering(0)(p) and p.ports[1].state == PS_MASTER,
                             48 * SYNC_CYCLES)
    if ready is None:
        raise AssertionError(f"flapping: not LOCKED on port 0 with port 1 MASTER; {env.failures}")
    await split_records(env)
    before = await counters(env, 0)
    crc_before = await env.regs.read("CNT_RX_CRC_ERR", 0)
    codes = [QL_SSU_A, QL_PRC]
    start_word = first.next_word + 400
    numbers = [partners[0].send_at(start_word + k * flap["interval"],
                                   partners[0].pdu(True, codes[k % 2]), then_ql=codes[k % 2])
               for k in range(flap["changes"])]
    partners[0].send_at(start_word + (flap["changes"] // 2) * flap["interval"] + 150,
                        build_pdu(MAC_A, QL_SSU_B, True), corrupt=True)
    final = codes[(flap["changes"] - 1) % 2]
    first_arrival = await sent(env, partners[0], numbers[0])
    last_arrival = await sent(env, partners[0], numbers[-1], limit=flap["changes"] * 400 + 4000)
    await env.wait_cycles(2 * PPS_CYCLES + 400)
    records, others = await split_records(env)
    after = await counters(env, 0)
    crc_after = await env.regs.read("CNT_RX_CRC_ERR", 0)
    flap.update(esmc_records=[hex(r["code"]) for r in records],
                other_records=[(hex(r["code"]), r["port"]) for r in others],
                format_errors=after["format_err"] - before["format_err"],
                crc_errors=crc_after - crc_before, accepted=after["rx"] - before["rx"])
    if records:
        env.fail(f"flapping: ESMC records {flap['esmc_records']} for changes between acceptable QLs")
    if [(r["code"], r["port"]) for r in others] != [(CRC_ERROR, 0)]:
        env.fail(f"flapping: log holds {flap['other_records']}, expected the CRC error of port 0 "
                 f"alone")
    if flap["format_errors"] != 1 or flap["crc_errors"] != 1:
        env.fail(f"flapping: CNT_ESMC_FORMAT_ERR moved by {flap['format_errors']} and "
                 f"CNT_RX_CRC_ERR by {flap['crc_errors']} for one bad CRC")
    flap_window = (cycle_at(env, first_arrival), cycle_at(env, last_arrival))
    settled_cycle = env.cycles()

    # flapping again, and port 0 lost after the ninth PDU of a period on port 1
    es2 = dict()
    shift = track.pdu_lag(1) - 3
    start_word = first.next_word + 200
    for k in range(flap["changes"]):
        partners[0].send_at(start_word + k * flap["interval"], partners[0].pdu(True, codes[k % 2]),
                            then_ql=codes[k % 2])
    drop = None
    start = env.cycles()
    while env.cycles() - start < 4 * PPS_CYCLES:
        await env.wait_cycles(16)
        ticks = track.tick_cycles()
        if not ticks:
            continue
        now = env.cycles()
        period = [c for c, _ in track.stream(1) if c - shift >= ticks[-1]]
        if len(period) == 9 and ticks[-1] + PPS_CYCLES - now > 1000:
            env.disconnect(0)
            drop = now
            drop_fs = now_fs()
            break
    partners[0].queue.clear()
    if drop is None:
        env.fail("ninth PDU of a period: never nine PDUs on port 1 with time left in the period")
    else:
        es2["drop_cycle"] = drop
        es2["period_start"] = ticks[-1]
        await env.wait_cycles(2 * PPS_CYCLES)
        shown = [p for p in track.polls_since(drop) if p.recovery_valid and p.recovery_port == 1]
        dnu = [(c, r) for c, r in track.stream(1) if c > drop and r.parsed.ql == QL_DNU]
        if not shown or not dnu:
            env.fail(f"ninth PDU of a period: port 1 recovery port in {len(shown)} polls, "
                     f"{len(dnu)} QL-DNU PDUs after port 0 was lost")
        else:
            cycle, pdu_dnu = dnu[0]
            es2.update(recovery_poll_after_drop=shown[0].cycle - drop, dnu_after_drop=cycle - drop,
                       dnu_after_poll=cycle - shown[0].cycle, dnu_event=pdu_dnu.parsed.event)
            in_period = [c for c, _ in track.stream(1) if ticks[-1] <= c - shift <= cycle - shift]
            es2["dnu_index_in_period"] = len(in_period)
            if cycle - shift >= ticks[-1] + PPS_CYCLES:
                env.fail(f"ninth PDU of a period: QL-DNU waited for the next period "
                         f"({cycle - ticks[-1]} cycles after the period began)")
            if len(in_period) != 10 or not pdu_dnu.parsed.event:
                env.fail(f"ninth PDU of a period: QL-DNU is PDU {len(in_period)} of its period "
                         f"(event {pdu_dnu.parsed.event}), expected the tenth, an event")
            if cycle - shown[0].cycle > 300:
                env.fail(f"ninth PDU of a period: QL-DNU {cycle - shown[0].cycle} cycles after the "
                         f"poll that showed port 1 as the recovery port")
    results["ninth_pdu_failover"] = es2

    # the PDU streams and their timing
    checked = [track.check_pdus(port, f"port {port}") for port in range(2)]
    timing = [track.check_timing(port, checked[port], "failover run") for port in range(2)]
    ticks, shift, groups = track.periods(1, checked[1])
    counts = [len(v) for n, v in sorted(groups.items())
              if n >= 0 and flap_window[0] <= ticks[n] and ticks[n] + PPS_CYCLES <= flap_window[1]]
    flap["pdus_per_period"] = counts
    if not counts or any(n != 9 for n in counts):
        env.fail(f"flapping: port 1 sent {counts} PDUs in the periods of the flapping, the limit "
                 f"allows nine and the flapping should reach it")
    later = [(c, ql) for c, ql, _, _ in checked[1] if flap_window[1] + 100 < c < settled_cycle]
    flap["after_last_change"] = [(c - flap_window[1], ql_name(ql)) for c, ql in later[:3]]
    next_tick = min((t for t in ticks if t > flap_window[1]), default=None)
    if not later or any(ql != final for _, ql in later):
        env.fail(f"flapping: PDUs after the last change {flap['after_last_change']}, all must "
                 f"carry {ql_name(final)}")
    elif next_tick is not None and later[0][0] > next_tick + shift + 300:
        env.fail(f"flapping: the final QL left {later[0][0] - flap_window[1]} cycles after the "
                 f"last change, after the next tick")
    results["flapping"] = flap
    results["streams"] = [dict(pdus=len(c), qls=sorted({ql_name(q) for _, q, _, _ in c}),
                               events=sum(1 for _, _, e, _ in c if e), timing=t,
                               list=[f"{n}:{q:x}{'e' if e else ''}" for n, q, e, _ in c])
                          for c, t in zip(checked, timing)]
    results["from_accepted_pdus"] = {port: [(c, ql_name(q)) for c, q in got]
                                      for port, got in track.from_accepted.items()}
    results["registers"] = track.check_registers("failover run")
    results["decoded"] = [track.check_decode(port, BUILD / f"esmc_bc_failover_port{port}.pcap",
                                             "failover run") for port in range(2)]
    for port, far in enumerate(env.far):
        errors = [e for e in far.errors if port != 0 or drop is None or e[0] < drop_fs]
        for _, error in errors[:4]:
            env.fail(f"port {port} link from the block: {error}")
    results["cycles_per_second"] = env.cycles_per_second()
    results["simulated_cycles"] = env.cycles() - env.sim_start
    write_results("esmc_bc_failover", results)
    assert not env.failures, "; ".join(env.failures[:10])


# QL-DNU on the second port, holdover, and the extended QL TLV

def stage_of(track, cycle):
    """The stage if every poll around the cycle agrees on it, else None."""
    polls = track.polls_around(cycle - 300, cycle)
    stages = {p.stage for p in polls}
    return stages.pop() if len(stages) == 1 and polls else None


@cocotb.test(timeout_time=120, timeout_unit="ms")
async def test_esmc_bc_holdover_ext(dut):
    env = make_env(dut, 63)
    first, second = env.far
    # B is better than A, so only its QL keeps the block from recovering from it
    second.clock_identity = 0x001122FFFE990002
    second.announce_fields = dict(priority2=127)
    received = ExtTlv(0x21, 0x0A0B0CFFFE0D0E0F, 0x01, 3, 2)
    partners = [EsmcPartner(ql=QL_PRC, ext=received, mac=MAC_A, interval_words=PPS_CYCLES).attach(first),
                EsmcPartner(ql=QL_DNU, mac=MAC_B, interval_words=PPS_CYCLES).attach(second)]
    await env.start()
    track = BcEsmc(env, partners)
    track.start()
    cfg = dict(tx_enable=True, rx_enable=True, qualify=True, ext_enable=True,
               holdover_ql=QL_SSU_A, free_run_ql=QL_SEC, locked_ql=QL_SSU_B)
    lock, _ = await bring_up_esmc(env, track, cfg, "esmc_bc_holdover_ext")
    results = dict(lock_cycle=lock["lock_cycle"],
                   setup={k: (ql_name(v) if k.endswith("_ql") else v) for k, v in cfg.items()})
    locked_cycle = env.cycles()
    await env.wait_cycles(4 * PPS_CYCLES)
    records, others = await split_records(env)
    if records:
        env.fail(f"cold lock: ESMC records {[hex(r['code']) for r in records]}")

    # extended TLV as port 0 received it
    ext = dict()
    regs = env.regs
    word = await regs.read("ESMC_RX_EXT", 0)
    got = ExtTlv(regs.map.extract("ESMC_RX_EXT", "ESSM", word, 0),
                 await regs.read("ESMC_RX_ID_LO", 0) | (await regs.read("ESMC_RX_ID_HI", 0) << 32),
                 regs.map.extract("ESMC_RX_EXT", "FLAGS", word, 0),
                 regs.map.extract("ESMC_RX_EXT", "EEEC_COUNT", word, 0),
                 regs.map.extract("ESMC_RX_EXT", "EEC_COUNT", word, 0))
    if got != received or not await regs.field("ESMC_STATUS", "RX_EXT_VALID", 0):
        env.fail(f"extended TLV registers of port 0 read {got}, A sends {received}")

    # port 0 lost: holdover, not port 1
    hold = dict()
    drop_cycle = env.cycles()
    drop_fs = now_fs()
    env.disconnect(0)
    poll = await wait_state(env, track, lambda p: p.stage == STAGE_HOLDOVER, 2 * SYNC_CYCLES)
    held_from = drop_cycle + 2 * SYNC_CYCLES
    if poll is None:
        env.fail("port 0 lost: no HOLDOVER within two Sync intervals")
    else:
        hold["holdover_cycles"] = poll.cycle - drop_cycle
        held_from = poll.cycle
    await env.wait_cycles(3 * env.parameters["ANNOUNCE_INTERVAL_RESET"])
    polls = track.polls_since(held_from)
    bad = [(p.cycle, p.stage, p.recovery_valid, p.ports[1].state) for p in polls
           if p.recovery_valid or p.stage != STAGE_HOLDOVER or p.ports[1].state != PS_PASSIVE]
    hold["polls"] = len(polls)
    if bad:
        env.fail(f"port 0 lost: polls (cycle, stage, recovery, port 1 state) {bad[:4]}, expected "
                 f"HOLDOVER with port 1 PASSIVE")
    hold["pdus_after_drop"] = [(c - drop_cycle, ql_name(r.parsed.ql), r.parsed.event)
                               for c, r in track.stream(1) if drop_cycle <= c <= drop_cycle + 2 * PPS_CYCLES]
    records, others = await split_records(env)
    hold["records"] = [(hex(r["code"]), r["port"], hex(r["data"])) for r in records]
    hold["other_records"] = [(hex(r["code"]), r["port"]) for r in others]
    end_hold = env.cycles()

    # B's QL becomes acceptable, and the block recovers from B
    number = partners[1].set_ql(QL_PRC)
    arrival = await sent(env, partners[1], number)
    arrival_cycle = cycle_at(env, arrival)
    poll = await wait_state(env, track, lambda p: p.recovery_valid and p.recovery_port == 1,
                            2 * SYNC_CYCLES)
    if poll is None:
        env.fail("QL-PRC from B: port 1 not the recovery port within two Sync intervals")
    else:
        hold["recovery_after_prc_cycles"] = poll.cycle - arrival_cycle
    poll = await wait_state(env, track, recovering(1), 48 * SYNC_CYCLES)
    if poll is None:
        env.fail("QL-PRC from B: no lock on port 1 within 48 Sync intervals")
    else:
        hold["locked_after_prc_intervals"] = round((poll.cycle - arrival_cycle) / SYNC_CYCLES, 2)
    await env.wait_cycles(2 * PPS_CYCLES)
    results["holdover_not_dnu_port"] = hold

    # port 1 never served B while it was ineligible
    ineligible = [p for p in track.polls if p.cycle < arrival_cycle and not p.ports[1].eligible]
    served = [(p.cycle, p.ports[1].state) for p in ineligible
              if p.ports[1].state in (PS_PRE_MASTER, PS_MASTER, PS_UNCALIBRATED, PS_SLAVE)]
    toward = ptp_sent_to(second, (ptp.SYNC, ptp.ANNOUNCE, ptp.FOLLOW_UP))
    results["es7"] = dict(ineligible_polls=len(ineligible), served_polls=served[:4],
                          sync_or_announce_to_b=len(toward))
    if not ineligible or served:
        env.fail(f"ineligible port 1: {len(ineligible)} polls, states {served[:4]} of a port "
                 f"that serves or tracks")
    if toward:
        env.fail(f"{len(toward)} Sync, Follow_Up or Announce sent to B, whose QL-DNU keeps port "
                 f"1 ineligible and whose QL-PRC makes it our master")

    # every PDU, and the extended TLV by stage
    checked = [track.check_pdus(port, f"port {port}") for port in range(2)]
    timing = [track.check_timing(port, checked[port], "holdover run") for port in range(2)]
    originated = {ql: ExtTlv(esmc.ESSM_EEEC if ql == QL_SEC else esmc.ESSM_NONE, BLOCK_CLOCK_ID,
                             0, 1, 0) for ql in (QL_SEC, QL_SSU_A, QL_DNU)}
    forwarded = ExtTlv(received.essm, received.identity, received.flags, received.eeec + 1,
                       received.eec)
    seen = dict(free_run=0, locked=0, holdover=0, dnu=0)
    wrong = []
    for port in range(2):
        for cycle, r in track.stream(port):
            parsed = r.parsed
            stage = stage_of(track, cycle)
            if port == 0 and locked_cycle + 1000 < cycle < drop_cycle:
                want, kind = (QL_DNU, originated[QL_DNU]), "dnu"
            elif port == 1 and stage == esmc.FREE_RUN:
                want, kind = (QL_SEC, originated[QL_SEC]), "free_run"
            elif port == 1 and stage == STAGE_LOCKED and locked_cycle < cycle < drop_cycle:
                want, kind = (QL_PRC, forwarded), "locked"
            elif port == 1 and stage == STAGE_HOLDOVER and drop_cycle < cycle < end_hold:
                want, kind = (QL_SSU_A, originated[QL_SSU_A]), "holdover"
            else:
                continue
            seen[kind] += 1
            if (parsed.ql, parsed.ext) != want:
                wrong.append((port, cycle, kind, ql_name(parsed.ql), parsed.ext))
    results["extended_tlv"] = dict(ext, by_stage=seen, wrong=[str(w) for w in wrong[:4]])
    if wrong:
        env.fail(f"extended TLV: {len(wrong)} PDUs off the expected QL and TLV, first "
                 f"{wrong[:2]}")
    if not all(seen.values()):
        env.fail(f"extended TLV: PDUs by stage {seen}, every case must occur")
    results["streams"] = [dict(pdus=len(c), qls=sorted({ql_name(q) for _, q, _, _ in c}),
                               events=sum(1 for _, _, e, _ in c if e), timing=t,
                               list=[f"{n}:{q:x}{'e' if e else ''}" for n, q, e, _ in c])
                          for c, t in zip(checked, timing)]
    results["from_accepted_pdus"] = {port: [(c, ql_name(q)) for c, q in got]
                                      for port, got in track.from_accepted.items()}
    results["registers"] = track.check_registers("holdover run")
    results["decoded"] = [track.check_decode(port, BUILD / f"esmc_bc_holdover_port{port}.pcap",
                                             "holdover run") for port in range(2)]
    for port, far in enumerate(env.far):
        errors = [e for e in far.errors if port != 0 or e[0] < drop_fs]
        for _, error in errors[:4]:
            env.fail(f"port {port} link from the block: {error}")
    results["cycles_per_second"] = env.cycles_per_second()
    results["simulated_cycles"] = env.cycles() - env.sim_start
    write_results("esmc_bc_holdover_ext", results)
    assert not env.failures, "; ".join(env.failures[:10])
