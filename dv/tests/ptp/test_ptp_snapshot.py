"""Builder snapshot: configuration and dataset changes around the request acceptance cycle."""

import cocotb
from cocotb.triggers import ReadWrite, RisingEdge

from ptp_tb import reset, ts_unpack
from sqmodel import eth, ptp
from test_ptp_engine import (LOG_ANNOUNCE, LOG_SYNC, PS_LISTENING, PS_MASTER, Env,
                             announce_dataset)

# first word on the bus two cycles after the request is accepted
ACCEPT_TO_FIRST_WORD = 2

# a frame word in the middle of the source address, per transport
ADDRESS_MIDDLE = {"l2": 4, "udp": 14, "udp6": 15}
OTHER_TRANSPORT = {"l2": "udp6", "udp": "l2", "udp6": "udp"}
CONFIG_ITEMS = ["mac", "ip", "ip6", "scope", "domain", "clock_identity", "transport", "all"]
DATASET_ITEMS = ["utc_offset", "all_ds"]
OFFSETS = [-1, 0, 1, "address"]
COMPLETION_DELAY = 300


def values_of(env, transport):
    return dict(transport=transport, mac=env.mac, ip=env.ip, ip6=env.ip6, scope=env.scope,
                domain=env.rng.randrange(256), clock_identity=env.clock_identity,
                ds=dict(env.ds))


def changed(env, values, item):
    """A copy of the values with one item, or all of a group, given a new value."""
    new = dict(values, ds=dict(values["ds"]))
    rng = env.rng
    fresh = dict(mac=rng.randrange(1 << 48) & ~(1 << 40), ip=rng.randrange(1 << 32),
                 ip6=rng.randrange(1 << 127), scope=(values["scope"] + rng.randrange(1, 16)) % 16,
                 domain=(values["domain"] + rng.randrange(1, 256)) % 256,
                 clock_identity=rng.randrange(1 << 64),
                 transport=OTHER_TRANSPORT[values["transport"]])
    if item == "all":
        new.update(fresh)
    elif item in fresh:
        new[item] = fresh[item]
    elif item == "utc_offset":
        step = rng.randrange(1, 1 << 16)
        new["ds"]["utc_offset"] = (values["ds"]["utc_offset"] + step) % (1 << 16)
    else:
        for key in new["ds"]:
            width = 64 if key == "gm_identity" else 16 if key in (
                "variance", "steps_removed", "utc_offset", "flags") else 8
            new["ds"][key] = (values["ds"][key] + rng.randrange(1, 1 << width)) % (1 << width)
    return new


def drive(dut, values):
    dut.cfg_transport.value = ptp.TRANSPORTS[values["transport"]]
    dut.cfg_domain.value = values["domain"]
    dut.cfg_mac_addr.value = values["mac"]
    dut.cfg_ip_addr.value = values["ip"]
    dut.cfg_ip6_addr.value = values["ip6"]
    dut.cfg_ip6_scope.value = values["scope"]
    dut.cfg_clock_identity.value = values["clock_identity"]
    for key, value in values["ds"].items():
        getattr(dut, "ds_" + key).value = value


def model_frame(values, msg):
    msg.clock_identity = values["clock_identity"]
    msg.port_number = 1
    msg.domain = values["domain"]
    return eth.ptp_frame(values["mac"].to_bytes(6, "big"), msg.pack(),
                         msg.msg_type in ptp.EVENT_TYPES, values["transport"],
                         src_ip=values["ip"].to_bytes(4, "big"),
                         src_ip6=values["ip6"].to_bytes(16, "big"), scope=values["scope"])


def model_frames(values, follow_up_ts):
    """Sync, Announce and Follow_Up, the first of each after entering MASTER."""
    sync = ptp.Message(ptp.SYNC, 0, 0, flags=ptp.FLAG_TWO_STEP, log_interval=LOG_SYNC)
    announce = ptp.Message(ptp.ANNOUNCE, 0, 0, flags=values["ds"]["flags"],
                           log_interval=LOG_ANNOUNCE, announce=announce_dataset(values["ds"]))
    sec, ns, frac = ts_unpack(follow_up_ts)
    follow_up = ptp.Message(ptp.FOLLOW_UP, 0, 0, log_interval=LOG_SYNC, timestamp=(sec, ns),
                            correction=frac)
    return [model_frame(values, m) for m in (sync, announce, follow_up)]


async def enter_master(env):
    """Reset, then MASTER from the current cycle; returns that cycle."""
    await reset(env.dut)
    await ReadWrite()
    env.dut.port_state.value = PS_MASTER
    return env.clock.cycle


async def apply_at(env, cycle, values):
    """Drive the values so that they are present from `cycle` on."""
    assert cycle >= env.clock.cycle, f"cycle {cycle} has passed"
    if cycle == env.clock.cycle:
        drive(env.dut, values)
        return
    while True:
        await RisingEdge(env.dut.clk)
        await ReadWrite()
        if env.clock.cycle == cycle:
            drive(env.dut, values)
            return


async def one_case(env, old, new, when_cycle):
    """Enter MASTER with the old values, change to the new ones at `when_cycle` (relative)."""
    env.sink.frames.clear()
    env.sink.spans.clear()
    env.sink.sent_completions.clear()
    env.dut.port_state.value = PS_LISTENING
    drive(env.dut, old)
    start = await enter_master(env)
    if when_cycle is not None:
        await apply_at(env, start + when_cycle, new)
    await env.wait(COMPLETION_DELAY + 200)
    return start


def describe(frame, candidates):
    for name, want in candidates.items():
        if frame == want:
            return name
    return "neither"


async def run_transport(dut, env, transport):
    errors = []
    env.configure(transport, PS_LISTENING)
    base = values_of(env, transport)

    # the timing of the first Sync and Announce with no change at all
    start = await one_case(env, base, base, None)
    assert len(env.sink.spans) >= 3, env.sink.spans
    sync_first, announce_first = (env.sink.spans[0][0] - start, env.sink.spans[1][0] - start)
    dut._log.info(f"{transport}: Sync at +{sync_first}, Announce at +{announce_first}")
    targets = {"Sync": sync_first, "Announce": announce_first}

    for item in CONFIG_ITEMS + DATASET_ITEMS:
        target = "Sync" if item in CONFIG_ITEMS else "Announce"
        first = targets[target]
        for offset in OFFSETS:
            new = changed(env, base, item)
            if offset == "address":
                when = first + ADDRESS_MIDDLE[transport]
            else:
                when = first - ACCEPT_TO_FIRST_WORD + offset
            start = await one_case(env, base, new, when)
            label = f"{transport} {item} {target} {offset}"
            # a new transport moves the Announce, so only a dataset case pins it
            frames = env.sink.frames[:3]
            starts = [span[0] - start for span in env.sink.spans]
            if len(frames) != 3 or starts[0] != sync_first or \
                    (target == "Announce" and starts[1] != announce_first):
                errors.append(f"{label}: frames at {starts}")
                continue
            completion = env.sink.completion_for(frames[0][2], frames[0][0])
            if completion is None or completion[2]:
                errors.append(f"{label}: no completion for the Sync")
                continue
            olds = model_frames(base, completion[3])
            news = model_frames(new, completion[3])

            # the target frame follows the acceptance-cycle rule, later frames are new
            expect_new = {"Sync": offset in (-1, 0), "Announce": True, "Follow_Up": True}
            if target == "Announce":
                expect_new["Announce"] = offset in (-1, 0)
            for name, (_, data, _), old_frame, new_frame in zip(
                    ("Sync", "Announce", "Follow_Up"), frames, olds, news):
                got = describe(data, {"old": old_frame, "new": new_frame})
                if old_frame == new_frame:
                    want = "old"
                else:
                    want = "new" if expect_new[name] else "old"
                if got != want:
                    errors.append(f"{label}: {name} is {got}, expected {want}: {data.hex()}")
    return errors


@cocotb.test()
async def snapshot_l2(dut):
    """Changes at, one before, one after the accept cycle and mid-address, L2 first."""
    await snapshot(dut, "l2", 41)


@cocotb.test()
async def snapshot_ipv4(dut):
    """The same cases with UDP/IPv4 as the old transport."""
    await snapshot(dut, "udp", 42)


@cocotb.test()
async def snapshot_ipv6(dut):
    """The same cases with UDP/IPv6 as the old transport."""
    await snapshot(dut, "udp6", 43)


async def snapshot(dut, transport, seed):
    env = Env(dut, seed)
    env.sink.ready_chance = 1.0
    # the Follow_Up comes long after the Announce, so the first two frames keep their timing
    env.sink.cpl_delay = (COMPLETION_DELAY, COMPLETION_DELAY)
    await env.start(transport, PS_LISTENING)
    errors = await run_transport(dut, env, transport)
    cases = (len(CONFIG_ITEMS) + len(DATASET_ITEMS)) * len(OFFSETS)
    dut._log.info(f"{transport}: {cases} cases, {len(errors)} wrong")
    assert not errors, "\n".join(errors[:30])
