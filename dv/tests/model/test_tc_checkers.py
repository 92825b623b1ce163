"""The transparent clock bench against an ideal forwarder built from the model: quiet on
good forwarding, loud on each fault."""

import sys
import tempfile
from pathlib import Path
from types import SimpleNamespace

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parents[1] / "model"))
sys.path.insert(0, str(HERE.parent / "top"))
sys.path.insert(0, str(HERE.parent / "top_bc"))
sys.path.insert(0, str(HERE.parent / "top_tc"))

from sqmodel import eth, ptp, tc  # noqa: E402
from sqmodel.link import CYCLE_FS, LANE_FS, FS_PER_NS, fs_to_subns  # noqa: E402
from sqmodel.pcs import PcsRx, PcsTx  # noqa: E402
from sqmodel.timefmt import FRAC, NS_PER_SEC  # noqa: E402

EPOCH_FS = (1_800_000_000 * NS_PER_SEC + 999_000_000) * FS_PER_NS + 123_456
SYNC_INTERVAL = 1024
STAGE_LOCKED = 4


class ForwardTx(PcsTx):
    """TX of one port of the ideal block: a forwarded frame gets its exact residence,
    plus `error_subns` on Sync, as it is loaded, three words before its SFD."""

    def __init__(self, bench, port):
        super().__init__()
        self.bench = bench
        self.port = port
        self.now_fs = 0
        self.error_subns = 0
        self.stale_checksum = False

    def _load(self, frame, tag):
        if tag and tag[0] == "fwd":
            _, arrival_fs, ingress_port = tag
            body = frame[:-4]
            ingress = tc.classify(body)
            if ingress.correct:
                links = self.bench.env.links
                egress_fs = self.now_fs + 3 * CYCLE_FS + LANE_FS
                amount = fs_to_subns(egress_fs - arrival_fs) + links[ingress_port].rx_local \
                    + links[self.port].tx_local
                if ingress.msg_type == ptp.SYNC:
                    amount += self.error_subns
                out = tc.egress_frame(body, amount)
                if self.stale_checksum and ingress.transport in tc.CHECKSUM_OFFSET:
                    offset = tc.CHECKSUM_OFFSET[ingress.transport]
                    out = out[:offset] + body[offset:offset + 2] + out[offset + 2:]
                frame = eth.add_fcs(out)
        super()._load(frame, tag)


class IdealBlock:
    """Two ports that forward by the model, with no clock of their own: the block's time
    is the simulation time. `drop` and `corrupt` take a frame out or flip a byte of it
    by its forwarding number, and `own` maps a cycle to a frame of the block's own to send
    then, as (port, frame)."""

    def __init__(self, bench):
        self.bench = bench
        self.rx = [PcsRx(), PcsRx()]
        self.tx = [ForwardTx(bench, 0), ForwardTx(bench, 1)]
        self.count = 0
        self.drop = set()
        self.corrupt = set()
        self.own = {}

    def run(self, cycles):
        fars = self.bench.env.far
        for k in range(cycles):
            for port, far in enumerate(fars):
                edge = far.phase_fs + far.rx_phase_fs + k * CYCLE_FS
                for event in self.rx[port].step(far.rx_word(edge - CYCLE_FS), edge):
                    if event[0] == "frame":
                        self._received(port, event[1])
            ref_fs = k * CYCLE_FS + 3_000_000
            if k in self.own:
                port, frame = self.own[k]
                self.tx[port].queue(eth.add_fcs(frame), None)
            for port, far in enumerate(fars):
                self.tx[port].now_fs = ref_fs
                word, _ = self.tx[port].word()
                far.tx_word(word, ref_fs)
            if k % 64 == 0:
                self.bench.polls.append((ref_fs, STAGE_LOCKED, self.bench.master_port))

    def _received(self, port, info):
        data = bytes(info["data"])
        if info["errors"] or not eth.fcs_ok(data):
            return
        body = data[:-4]
        if not tc.classify(body).forward:
            return
        self.count += 1
        if self.count in self.drop:
            return
        if self.count in self.corrupt:
            body = body[:-1] + bytes([body[-1] ^ 0x10])
        arrival_fs = info["sfd_word"] + info["sfd_lane"] * LANE_FS
        self.tx[1 - port].queue(eth.add_fcs(body), ("fwd", arrival_fs, port))


def bench_of(transport="l2", cycles=24 * SYNC_INTERVAL, setup=None):
    """A TcBench with model ends on the ideal block, run for `cycles`."""
    import tcenv
    from sqmodel.link import LinkConfig
    import random
    failures = []
    bench = object.__new__(tcenv.TcBench)
    links = [LinkConfig(tx_local=round(20.5 * FRAC), rx_local=round(31.25 * FRAC),
                        tx_peer=round(12.75 * FRAC), rx_peer=17 * FRAC,
                        fiber_sm_subns=round(487.3 * FRAC), asymmetry=round(0.004 * (1 << 30))),
             tcenv.slave_link()]
    links[1].noise_sigma_fs = 0
    log = SimpleNamespace(info=lambda text: None, error=lambda text: None)
    bench.env = SimpleNamespace(links=links, far=[], failures=failures, fail=failures.append,
                                dut=SimpleNamespace(_log=log))
    bench.transport = transport
    bench.master_port = 0
    for port in range(2):
        far = tcenv.TcEnd(port, links[port], random.Random(port), EPOCH_FS, transport=transport,
                          sync_interval=SYNC_INTERVAL, announce_interval=4 * SYNC_INTERVAL,
                          role="master" if port == 0 else "slave", an_enabled=False)
        far.connect(divider=0)
        bench.env.far.append(far)
    bench.block_macs = [bytes.fromhex("020000000001"), bytes.fromhex("020000000002")]
    bench.directions = [tcenv.Direction(0), tcenv.Direction(1)]
    bench.polls = []
    bench.failure_counts = {}
    bench.forwarding_since = 2 * SYNC_INTERVAL * CYCLE_FS
    bench.fail = bench.env.fail
    bench._set_asymmetry()
    block = IdealBlock(bench)
    if setup:
        setup(block)
    block.run(cycles)
    window = (4 * SYNC_INTERVAL * CYCLE_FS, (cycles - 2 * SYNC_INTERVAL) * CYCLE_FS)
    figures = bench.check_window(window, "ideal", pps=False)
    return bench, block, figures, failures


def _quiet(transport):
    import tcenv
    bench, block, figures, failures = bench_of(transport)
    saved = tcenv.BUILD
    with tempfile.TemporaryDirectory() as tmp:
        tcenv.BUILD = Path(tmp)
        try:
            packets = bench.decode("ideal", "ideal")
        finally:
            tcenv.BUILD = saved
    assert packets["packets"] == sum(len(d.matched) for d in bench.directions) > 50, packets
    # the master's windows hold no Delay_Req of the block here, which is the only expected text
    failures = [f for f in failures if "of the block reached" not in f]
    assert failures == [], failures[:4]
    assert figures["corrected_locked"] >= 30 and figures["slave_samples"] >= 16, figures
    assert figures["residence_max_ps"] < 0.1, figures
    assert abs(figures["slave_mean_ps"]) < 1 and figures["slave_max_ps"] < 1, figures
    assert all(n > 10 for n in figures["forwarded"]), figures
    # the master's extra frames: management and the Sync of domain 5 are forwarded
    kinds = {(r["msg_type"], r["frame"][tc.PTP_OFFSET[r["transport"]] + 4])
             for r in bench.directions[0].matched}
    assert (tcenv.MANAGEMENT, 0) in kinds and (ptp.SYNC, 5) in kinds, kinds
    return bench, tcenv


def test_tc_bench_quiet_l2():
    _quiet("l2")


def test_tc_bench_quiet_udp():
    bench, tcenv = _quiet("udp")
    frames = [r["frame"] for d in bench.directions for r in d.matched]
    checksums = {bytes(f[40:42]) == bytes(2) for f in frames}
    assert checksums == {True, False}


def test_tc_bench_quiet_udp6():
    _quiet("udp6")


def test_tc_bench_residence_error():
    def setup(block):
        block.tx[1].error_subns = 200 * FRAC // 1000
    bench, block, figures, failures = bench_of(setup=setup)
    # 200 ps on every message is inside the per-message bound but not the mean
    assert any("from port 0 has mean 200.0 ps" in f for f in failures), failures[:3]
    assert not any("residence of message type" in f for f in failures), failures[:3]
    # a Sync 200 ps long puts the slave 100 ps behind
    assert abs(figures["slave_mean_ps"] + 100) < 1, figures


def test_tc_bench_residence_outlier():
    def setup(block):
        block.tx[1].error_subns = 300 * FRAC // 1000
    _, _, _, failures = bench_of(setup=setup)
    assert any("residence of message type 0" in f for f in failures), failures[:3]


def test_tc_bench_slave_bound():
    def setup(block):
        block.tx[1].error_subns = 400 * FRAC // 1000
    _, _, figures, failures = bench_of(setup=setup)
    assert any("model slave offset error mean" in f for f in failures), failures[:3]


def test_tc_bench_drop_and_corrupt():
    def setup(block):
        block.drop.add(9)
        block.corrupt.add(14)
    _, _, _, failures = bench_of(setup=setup)
    assert any("was not forwarded, a later one was" in f for f in failures), failures[:4]
    assert any("no frame received on port" in f or "differs from the model" in f
               for f in failures), failures[:4]


def test_tc_bench_own_sync():
    def setup(block):
        msg = ptp.Message(ptp.SYNC, 5, 0x020000FFFE000001, port_number=2, flags=ptp.FLAG_TWO_STEP)
        frame = eth.ptp_frame(block.bench.block_macs[1], msg.pack(), True, "l2")
        block.own[10 * SYNC_INTERVAL + 100] = (1, frame)
    _, _, _, failures = bench_of(setup=setup)
    assert any("of its own in transparent mode" in f for f in failures), failures[:3]


def test_tc_bench_checksum_not_updated():
    def setup(block):
        block.tx[1].stale_checksum = True
    _, _, _, failures = bench_of("udp6", setup=setup)
    assert any("differs from the model at bytes [60, 61]" in f for f in failures), failures[:3]
