"""Frame engine on UDP/IPv6: built and received frames, checksums, spacing, error counter."""

import cocotb

from ptp_tb import PEER_IP6, frame_of, random_ts, reset
from sqmodel import ptp
from test_ptp_engine import (DELAY_REQ_DELAY, DOMAIN, LOG_SYNC, MASK64, PS_MASTER, PS_SLAVE,
                             SYNC_INTERVAL, Env, check_master, pcap_path, run_master,
                             slave_exchange, tshark_check, tshark_decode_checked)
from sqmodel.timefmt import NS_PER_SEC
from sqmodel.tshark import write_pcap


def ip6_errors(dut):
    return int(dut.cnt_rx_ip6_err.value)


@cocotb.test()
async def master_and_slave_frames(dut):
    """Every message type the engine sends on IPv6, equal to the model frame and clean in tshark."""
    env = Env(dut, 31)
    await env.start("udp6", PS_MASTER)
    requests = await run_master(env)
    errors, syncs, announces, responses = check_master(env, requests)
    assert len(syncs) >= 5 and len(announces) >= 2 and len(responses) == 6
    errors += tshark_check(env, env.built(), "master")
    assert not env.sink.protocol_errors, env.sink.protocol_errors
    assert not errors, "\n".join(errors[:20])
    counts = env.counters()
    assert counts["tx_ptp"] == len(env.sink.frames), counts
    assert counts["rx_ptp"] == len(requests), counts
    assert all(fwd == 0 for _, fwd, _ in env.host.decisions)
    assert ip6_errors(dut) == 0

    # the slave side's Delay_Req
    env.parent = env.rng.randrange(1 << 80)
    env.sink.frames.clear()
    env.configure("udp6", PS_SLAVE, env.parent)
    await reset(dut)
    for seq in range(3):
        t1 = (env.rng.randrange(1 << 48), env.rng.randrange(NS_PER_SEC))
        await slave_exchange(env, seq, t1, 0, env.rng.randrange(1 << 16), 0)
        await env.wait(DELAY_REQ_DELAY + 100)
    dreqs = env.built(ptp.DELAY_REQ)
    assert [m.sequence_id for _, m, _, _ in dreqs] == [0, 1, 2], dreqs
    assert all(m.source == env.own_id and m.log_interval == 0x7F for _, m, _, _ in dreqs)
    errors = tshark_check(env, env.built(), "slave")
    assert not errors, "\n".join(errors[:20])
    assert len(env.out.xr) == 3 and ip6_errors(dut) == 0


def sync_frame(env, seq):
    m = ptp.Message(ptp.SYNC, seq, env.clock_identity, port_number=1, domain=DOMAIN,
                    flags=ptp.FLAG_TWO_STEP, log_interval=LOG_SYNC)
    return env.model_frame(m, "udp6")


@cocotb.test()
async def sync_with_zero_checksum(dut):
    """The model picks the source address for which Sync 3 sums to zero; it leaves as 0xFFFF."""
    env = Env(dut, 32)
    target = 3
    base = env.ip6 & ~0xFFFF
    for low in range(1 << 16):
        env.ip6 = base | low
        if sync_frame(env, target)[60:62] == b"\xff\xff":
            break
    else:
        raise AssertionError("no source address gives a zero checksum")
    dut._log.info(f"source address low word {low:#06x} makes Sync {target} sum to zero")
    frames = [sync_frame(env, seq) for seq in range(target + 2)]
    assert [f[60:62] == b"\xff\xff" for f in frames] == [False] * target + [True, False]

    await env.start("udp6", PS_MASTER)
    await env.wait(SYNC_INTERVAL * (target + 1) + 200)
    syncs = env.built(ptp.SYNC)
    assert [m.sequence_id for _, m, _, _ in syncs[:target + 2]] == list(range(target + 2)), syncs
    for (_, m, _, data), want in zip(syncs, frames):
        assert data == want, f"Sync {m.sequence_id}: {data.hex()}\nmodel {want.hex()}"
    zero = syncs[target][3]
    assert zero[60:62] == b"\xff\xff"
    path = pcap_path("zero_checksum_udp6.pcap")
    write_pcap(path, [zero])
    fields = tshark_decode_checked(path, 1)[0]
    assert fields["udp.checksum"][0] == "0xffff" and fields["udp.checksum.status"][0] == "1", fields

    # the parser takes the same frame back, and refuses it with the field cleared
    decision = ptp.receive(zero, "udp6", DOMAIN)
    assert decision.handled
    cleared = zero[:60] + bytes(2) + zero[62:]
    assert ptp.receive(cleared, "udp6", DOMAIN) == ptp.RxDecision(False, True)
    before = env.counters()["rx_ptp"]
    await env.rx.send(zero, 0, random_ts(env.rng), 0, 1)
    await env.rx.send(cleared, 0, random_ts(env.rng), 0, 1)
    await env.wait(10)
    assert env.counters()["rx_ptp"] == before + 1
    assert [fwd for _, fwd, _ in env.host.decisions[-2:]] == [0, 1]
    assert ip6_errors(dut) == 1


@cocotb.test()
async def back_to_back_spacing(dut):
    """Frames queued behind a stalled Sync leave with exactly one idle cycle, on every transport."""
    env = Env(dut, 33)
    env.sink.ready_chance = 1.0
    env.sink.hold = True
    await env.start("l2", PS_MASTER)
    results = {}
    for transport in ("l2", "udp", "udp6"):
        env.sink.hold = True
        env.sink.frames.clear()
        env.sink.spans.clear()
        env.configure(transport, PS_MASTER)
        await reset(dut)
        # the Sync waits on the bus while the Announce and three Delay_Resp queue up
        slave_id = env.rng.randrange(1 << 80)
        for n in range(3):
            await env.send(env.message(ptp.DELAY_REQ, sequence_id=n, source=slave_id))
        await env.wait(20)
        env.sink.hold = False
        await env.wait(500)
        built = env.built()
        kinds = [m.msg_type for _, m, _, _ in built[:6]]
        want = [ptp.SYNC, ptp.FOLLOW_UP, ptp.ANNOUNCE] + [ptp.DELAY_RESP] * 3
        assert sorted(kinds) == sorted(want), f"{transport}: frames {kinds}"
        spans = env.sink.spans[:6]
        for first, last, words in spans:
            assert last - first == words - 1, \
                f"{transport}: frame paused ({first}, {last}, {words})"
        gaps = [b[0] - a[1] - 1 for a, b in zip(spans, spans[1:])]
        results[transport] = gaps
        dut._log.info(f"{transport}: frames {kinds}, idle cycles between them {gaps}")
        assert not env.sink.protocol_errors, env.sink.protocol_errors
    assert all(gaps == [1] * 5 for gaps in results.values()), results


@cocotb.test()
async def error_counter(dut):
    """cnt_rx_ip6_err counts the model's counted frames, never with bad status, and clears."""
    env = Env(dut, 34)
    env.parent = env.rng.randrange(1 << 80)
    await env.start("udp6", PS_SLAVE, env.parent)
    rng = env.rng
    sync = env.message(ptp.SYNC, sequence_id=1, source=env.parent)
    announce = env.message(ptp.ANNOUNCE, sequence_id=1, source=env.parent)
    good = frame_of(sync, "udp6")
    frames = [
        (good, 0),
        (frame_of(sync, "udp6", checksum=0x5555), 0),
        (frame_of(sync, "udp6", checksum=0), 0),
        (frame_of(announce, "udp6", udp_length=8 + 60), 0),
        (frame_of(announce, "udp6", payload_length=8 + 63), 0),
        (good[:-3], 0),
        (frame_of(sync, "udp6", checksum=0x5555), 2),
        (frame_of(sync, "udp6", extension=bytes([17, 0, 1, 4, 0, 0, 0, 0])), 0),
        (frame_of(sync, "udp6", udp_port=320, checksum=0x1111), 0),
        (frame_of(sync, "udp6", src_ip6=PEER_IP6[::-1]), 0),
    ]
    expected = 0
    for data, status in frames:
        expected += ptp.receive(data, "udp6", DOMAIN, status).counted
        await env.rx.send(data, status, random_ts(rng), 0, 1)
        await env.rx.gap(rng.randrange(0, 4))
    await env.wait(10)
    assert expected == 6
    assert ip6_errors(dut) == expected

    # a clear in the cycle of an increment leaves one
    await env.rx.send(frames[1][0], 0, random_ts(rng), 0, 1)
    for _ in range(2):
        await env.rx.gap(1)
    dut.cnt_clear.value = 1
    await env.rx.gap(1)
    dut.cnt_clear.value = 0
    await env.wait(4)
    assert ip6_errors(dut) == 1
    dut.cnt_clear.value = 1
    await env.rx.gap(1)
    dut.cnt_clear.value = 0
    await env.wait(4)
    assert ip6_errors(dut) == 0


def random_dataset(rng):
    return dict(utc_offset=rng.randrange(-(1 << 15), 1 << 15), priority1=rng.randrange(256),
                clock_class=rng.randrange(256), accuracy=rng.randrange(256),
                variance=rng.randrange(1 << 16), priority2=rng.randrange(256),
                gm_identity=rng.randrange(1 << 64), steps_removed=rng.randrange(1 << 16),
                time_source=rng.randrange(256))


@cocotb.test()
async def receive_rules(dut):
    """Delay_Resp and Announce taken as slave, refused and odd-sized frames, against the model."""
    env = Env(dut, 35)
    env.parent = env.rng.randrange(1 << 80)
    await env.start("udp6", PS_SLAVE, env.parent)
    rng = env.rng
    counted = 0
    handled = 0
    announces = []

    async def deliver(name, data, want):
        """Send one frame; its host decision and the counter must follow the model."""
        nonlocal counted, handled
        decision = ptp.receive(data, "udp6", DOMAIN)
        assert (decision.handled, decision.counted) == want, \
            f"{name}: model says {decision.handled, decision.counted}, the case needs {want}"
        before = len(env.host.decisions)
        await env.rx.send(data, 0, random_ts(rng), 0, 1)
        await env.wait(rng.randrange(6, 12))
        forwards = [fwd for _, fwd, _ in env.host.decisions[before:]]
        assert forwards == [int(not decision.handled)], f"{name}: host_fwd {forwards}"
        counted += decision.counted
        handled += decision.handled
        assert ip6_errors(dut) == counted, f"{name}: cnt_rx_ip6_err {ip6_errors(dut)}, " \
            f"model {counted}"
        return decision

    # Sync and Follow_Up from the parent, so that a Delay_Req leaves
    t1 = (rng.randrange(1 << 48), rng.randrange(NS_PER_SEC))
    before = len(env.host.decisions)
    records = await slave_exchange(env, 0, t1, rng.randrange(1 << 20), rng.randrange(1 << 16), 0)
    await env.wait(4)
    assert [fwd for _, fwd, _ in env.host.decisions[before:]] == [0, 0]
    handled += 2

    # The sink takes words at a random pace, so we wait for the whole Delay_Req frame.
    await env.wait(DELAY_REQ_DELAY + 200)
    dreqs = env.built(ptp.DELAY_REQ)
    assert len(dreqs) == 1, dreqs
    cycle, request, tag, _ = dreqs[0]
    await env.wait(40)
    completion = env.sink.completion_for(tag, cycle)
    assert completion is not None and not completion[2]

    # two broken answers to that request, refused before the good one
    t4 = (rng.randrange(1 << 48), rng.randrange(NS_PER_SEC))
    resp = env.message(ptp.DELAY_RESP, sequence_id=request.sequence_id, source=env.parent,
                       requesting=env.own_id, correction=-rng.randrange(1, 1 << 16),
                       timestamp=t4)
    await deliver("Delay_Resp in IPv6 version 4", frame_of(resp, "udp6", version=4),
                  (False, False))
    short = env.message(ptp.DELAY_RESP, sequence_id=request.sequence_id, source=env.parent,
                        requesting=env.own_id, timestamp=t4, length=ptp.LENGTH[ptp.SYNC])
    await deliver("Delay_Resp with messageLength 44", frame_of(short, "udp6"), (False, True))
    assert [x["kind"] for x in env.out.xr] == [0], env.out.xr

    # the answer itself
    decision = await deliver("Delay_Resp", frame_of(resp, "udp6"), (True, False))
    taken = decision.message
    records.append({"kind": 1, "master_ts": (taken.timestamp[0] << 30) | taken.timestamp[1],
                    "slave_ts": completion[3], "epoch": completion[4],
                    "correction": taken.correction & MASK64})

    # Announce, plain, with an odd UDP length and with bytes past the UDP length
    cases = (
            ("Announce", {}, b""),
            ("Announce with an odd UDP length", {"udp_length": 8 + ptp.LENGTH[ptp.ANNOUNCE] + 1,
                                                 "after_udp": bytes([rng.randrange(1, 256)])},
             b""),
            ("Announce with bytes past the UDP length",
             {"after_udp": bytes(rng.randrange(256) for _ in range(5))}, b""),
            ("Announce with bytes past the payload", {},
             bytes(rng.randrange(256) for _ in range(7))))
    for sequence, (name, options, tail) in enumerate(cases):
        announce = env.message(ptp.ANNOUNCE, sequence_id=sequence, source=env.parent,
                               flags=rng.randrange(1 << 16), announce=random_dataset(rng))
        decision = await deliver(name, frame_of(announce, "udp6", **options) + tail,
                                 (True, False))
        announces.append(decision.message.announce_record())

    # a Sync in IPv6 version 4 never reaches port selection
    sync = env.message(ptp.SYNC, sequence_id=1, source=env.parent, flags=ptp.FLAG_TWO_STEP)
    await deliver("Sync in IPv6 version 4", frame_of(sync, "udp6", version=4), (False, False))
    await env.wait(DELAY_REQ_DELAY + 60)

    got = [{k: x[k] for k in ("kind", "master_ts", "slave_ts", "epoch", "correction")}
           for x in env.out.xr]
    assert got == records, f"records\n{got}\nexpected\n{records}"
    assert env.out.ann == announces, f"Announce records {env.out.ann}\nexpected {announces}"
    assert env.out.seen == [env.parent], env.out.seen
    assert len(env.built(ptp.DELAY_REQ)) == 1
    assert env.counters()["rx_ptp"] == handled, (env.counters(), handled)
    assert counted == 1 and ip6_errors(dut) == 1
