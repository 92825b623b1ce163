"""Announce contents across commits of the identity, addresses, domain and dataset."""

import random
import sys
from pathlib import Path

import cocotb

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "top"))

from env import Env, PS_MASTER  # noqa: E402
from sqmodel import eth  # noqa: E402
from sqmodel.tshark import expert_warnings, flatten, tshark_decode  # noqa: E402
from test_top import BUILD, lock_link, program_port, write_results  # noqa: E402

COMMITS = 40
# The builder is busy with an Announce most of the time at these intervals, so most
# commits land while one is being built.
ANNOUNCE_CYCLES = (55, 75)
CLOCK_CLASSES = (6, 7, 13, 52, 135, 165, 187, 248)
TIME_SOURCES = (0x10, 0x20, 0x30, 0x40, 0x50, 0x60, 0x90, 0xA0)

# Announce fields as tshark names them, in the order of the value sets below
FIELDS = ("eth.src", "ip.src", "ptp.v2.domainnumber", "ptp.v2.clockidentity",
          "ptp.v2.logmessageperiod", "ptp.v2.an.priority1", "ptp.v2.an.priority2",
          "ptp.v2.an.grandmasterclockclass", "ptp.v2.an.grandmasterclockaccuracy",
          "ptp.v2.an.grandmasterclockvariance", "ptp.v2.an.grandmasterclockidentity",
          "ptp.v2.an.origincurrentutcoffset", "ptp.v2.timesource",
          "ptp.v2.an.localstepsremoved")


def value_set(rng, domain_before):
    mac = bytes([0x02]) + rng.randbytes(5)
    ip = bytes([10]) + rng.randbytes(3)
    domain = rng.choice([d for d in range(128) if d != domain_before])
    return dict(mac=mac, ip=ip, domain=domain, clock_identity=rng.getrandbits(64),
                log_announce=rng.randint(-6, 3), priority1=rng.randint(1, 254),
                priority2=rng.randint(0, 255), clock_class=rng.choice(CLOCK_CLASSES),
                accuracy=rng.choice(list(range(0x20, 0x32)) + [0xFE]),
                variance=rng.getrandbits(16), utc_offset=rng.randint(30, 40),
                time_source=rng.choice(TIME_SOURCES),
                announce_cycles=rng.randint(*ANNOUNCE_CYCLES))


def expected_fields(values):
    """The Announce of port 0 that a value set gives, as tshark shows each field."""
    return (":".join(f"{b:02x}" for b in values["mac"]), ".".join(str(b) for b in values["ip"]),
            values["domain"], values["clock_identity"], values["log_announce"],
            values["priority1"], values["priority2"], values["clock_class"], values["accuracy"],
            values["variance"], values["clock_identity"], values["utc_offset"],
            values["time_source"], 0)


def decoded_fields(fields):
    out = []
    for name in FIELDS:
        text = fields.get(name, [None])[0]
        if text is None or name in ("eth.src", "ip.src"):
            out.append(text)
        else:
            out.append(int(text, 0))
    return tuple(out)


async def write_set(env, values):
    regs = env.regs
    mac = int.from_bytes(values["mac"], "big")
    await regs.write("MAC_LO", mac & 0xFFFF_FFFF, 0)
    await regs.write("MAC_HI", mac >> 32, 0)
    await regs.write("IP_ADDR", int.from_bytes(values["ip"], "big"), 0)
    await regs.write("CLOCK_ID_LO", values["clock_identity"] & 0xFFFF_FFFF)
    await regs.write("CLOCK_ID_HI", values["clock_identity"] >> 32)
    await regs.update("DS_PRIORITY", PRIORITY1=values["priority1"], PRIORITY2=values["priority2"],
                      CLOCK_CLASS=values["clock_class"], CLOCK_ACCURACY=values["accuracy"])
    await regs.update("DS_VARIANCE", VARIANCE=values["variance"], DOMAIN=values["domain"])
    await regs.update("TIME_PROPS", UTC_OFFSET=values["utc_offset"],
                      TIME_SOURCE=values["time_source"])
    await regs.update("LOG_INTERVALS", LOG_ANNOUNCE=values["log_announce"] & 0xFF)
    await regs.write("ANNOUNCE_INTERVAL", values["announce_cycles"])


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def test_announce_commit_snapshot(dut):
    """Every Announce of a MASTER port comes wholly from one committed value set, across
    commits of a new clock identity, MAC and IP address, domain, log interval and
    default dataset at announce intervals of 55 to 75 cycles."""
    rng = random.Random(51)
    env = Env(dut, role="master", seed=51, link=lock_link(), transport="udp")
    await env.start()
    peer = env.far[0]
    pcap_path = BUILD / "snapshot_announce.pcap"
    BUILD.mkdir(parents=True, exist_ok=True)
    peer.pcap = eth.PcapWriter(pcap_path)
    sets = [value_set(rng, None)]
    await program_port(env, transport="udp")
    await write_set(env, sets[0])
    await env.commit()
    env.connect(0)

    # wait for MASTER
    start = env.cycles()
    while await env.port_state(0) != PS_MASTER:
        if env.cycles() - start > 200_000:
            raise AssertionError(f"port not MASTER 200,000 cycles after link-up, state "
                                 f"{await env.port_state(0)}")
        await env.wait_cycles(1024)
    await env.wait_cycles(1000)

    # commits, each once the one before has landed
    states = set()
    for _ in range(COMMITS):
        sets.append(value_set(rng, sets[-1]["domain"]))
        await write_set(env, sets[-1])
        await env.commit()
        await env.wait_cycles(rng.randint(300, 1500))
        states.add(await env.port_state(0))
    await env.wait_cycles(1000)
    peer.pcap.close()

    # decode and match
    packets = tshark_decode(pcap_path)
    frames = [frame for _, frame in peer.frames_in]
    if len(packets) != len(frames):
        env.fail(f"tshark read {len(packets)} packets, {len(frames)} were written")
    wanted = [expected_fields(values) for values in sets]
    counts = [0] * len(sets)
    last_set = 0
    announces = 0
    mixed_count = 0
    for n, packet in enumerate(packets):
        fields = flatten(packet)
        if fields.get("ptp.v2.messagetype", [None])[0] != "0x0b":
            continue
        announces += 1
        warnings = expert_warnings(packet)
        if warnings:
            env.fail(f"tshark flags Announce {n}: {warnings}")
        got = decoded_fields(fields)
        index = next((i for i in range(last_set, len(sets)) if wanted[i] == got), None)
        if index is None:
            mixed_count += 1
            if mixed_count <= 6:
                old, new = wanted[max(0, last_set)], wanted[min(last_set + 1, len(sets) - 1)]
                mixed = {name: (value, old[i], new[i]) for i, (name, value) in
                         enumerate(zip(FIELDS, got)) if value != old[i]}
                env.fail(f"Announce {n} (seq {fields.get('ptp.v2.sequenceid')}) is neither "
                         f"value set {last_set} nor a later one, fields off set {last_set} "
                         f"(got, set {last_set}, set {last_set + 1}): {mixed}")
            continue
        counts[index] += 1
        last_set = index
    if mixed_count:
        env.fail(f"{mixed_count} of {announces} Announces from no single value set")
    missing = [i for i, count in enumerate(counts) if not count]
    if missing:
        env.fail(f"no Announce from value sets {missing}")
    if states != {PS_MASTER}:
        env.fail(f"port states {sorted(states)} between the commits, MASTER expected")
    for error in peer.errors[:5]:
        env.fail(f"link from the block: {error}")
    write_results("snapshot_announce", dict(
        commits=COMMITS, announces=announces, mixed=mixed_count, packets=len(packets),
        per_set=counts, simulated_cycles=env.cycles() - env.sim_start,
        cycles_per_second=env.cycles_per_second()))
    assert not env.failures, "; ".join(env.failures[:8])
