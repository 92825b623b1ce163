"""Transparent clock bench: a model master and a model slave on the two ports."""

import math
import random
import struct
import sys
from pathlib import Path

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "top"))
sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "top_bc"))
sys.path.insert(0, str(Path(__file__).resolve().parent))

from env import Env, PS_SLAVE, STAGES, STAGE_LOCKED, now_fs  # noqa: E402
from sqmodel import eth, ptp, tc  # noqa: E402
from sqmodel.link import (BlockAddress, LinkConfig, MasterEnd, CYCLE_FS, FS_PER_NS,  # noqa: E402
                          LANE_FS, eui64_ip6, fs_to_subns)
from sqmodel.pcs import PcsTx  # noqa: E402
from sqmodel.timefmt import FRAC, NS_PER_SEC  # noqa: E402
from sqmodel.tshark import flatten, frame_flags, ptp_fields, tshark_decode, write_pcap  # noqa: E402
from test_top import (BLOCK_CLOCK_ID, BUILD, SYNC_CYCLES, drain_events,  # noqa: E402,F401
                      fault_records, lock_link)

MASTER_ID = 0x001122FFFE334455
SLAVE_ID = 0x001122FFFE5A0001
OTHER_ID = 0x001122FFFE770001
MASTER_MAC = bytes.fromhex("001122334455")
SLAVE_MAC = bytes.fromhex("0011225a0001")
MASTER_IP = bytes([192, 168, 1, 10])
SLAVE_IP = bytes([192, 168, 1, 20])
# The model slave's clock runs this far ahead of the master's.
SLAVE_OFFSET_FS = -3_000_432_117
# correctionField of the master's Syncs by sequenceId, as if a transparent clock sat
# upstream. The Follow_Up carries t1 less this value, so t1 + corrections stays exact.
SYNC_CORRECTIONS = (0, 2500 * FRAC + 0x4321, -(1200 * FRAC + 0x1234))
# frames the master sends after every second Follow_Up, in turn, that the block must
# forward or keep as the forwarding rules say
EXTRAS = ("peer_delay", "unicast", "management", "other_domain", "not_ptp")
MANAGEMENT = 0xD
SIGNALING = 0xC
PDELAY_REQ = 0x2
# residence error per ingress port over a LOCKED window, and of any one message
RESIDENCE_MEAN_BOUND_PS = 50
RESIDENCE_RMS_BOUND_PS = 60
RESIDENCE_BOUND_PS = 250
SLAVE_MEAN_BOUND_PS = 150
SLAVE_RMS_BOUND_PS = 100
PPS_MEAN_BOUND_PS = 150
PPS_RMS_BOUND_PS = 100
# a frame that arrived this long before the end of a window must have left
IN_FLIGHT_FS = 100_000 * FS_PER_NS
FAILURE_LINES = 5
PS_LISTENING = 4
OWN_MASTER_TYPES = (ptp.SYNC, ptp.FOLLOW_UP, ptp.ANNOUNCE, ptp.DELAY_RESP)


def slave_link():
    """The link of the port the model slave starts on (port 1)."""
    return LinkConfig(tx_local=round(18.25 * FRAC), rx_local=round(29.5 * FRAC),
                      tx_peer=round(14.5 * FRAC), rx_peer=round(15.75 * FRAC),
                      fiber_sm_subns=round(301.9 * FRAC), asymmetry=-round(0.003 * (1 << 30)),
                      noise_sigma_fs=20_000)


class RecordingPcsTx(PcsTx):
    """PCS transmitter that remembers the frame it is sending, for its SFD record."""

    loaded = b""

    def _load(self, frame, tag):
        self.loaded = frame
        super()._load(frame, tag)


class TcEnd(MasterEnd):
    """Far end of one port, the model master or the model slave behind the block.

    Every frame it sends is kept in `sent` as (SFD time at its own SerDes port, frame
    without FCS), and every frame it receives in `frames_in`. As master (become
    "master") it sends Sync with the correctionFields of SYNC_CORRECTIONS, Follow_Up
    and Announce, and answers every Delay_Req, the block's and the forwarded ones of the
    model slave, each by the requester's sourcePortIdentity. As slave it sends no Sync
    and no Announce, takes the master's forwarded Sync and Follow_Up, sends a Delay_Req
    after each Follow_Up, and turns the master's Delay_Resp to it into one offset
    sample in `exchanges`. Its clock runs SLAVE_OFFSET_FS ahead of the master's.

    Over UDP/IPv4 the frames with an odd sequenceId carry a UDP checksum, the others 0.
    With `extras` the master sends one frame of EXTRAS after every second Follow_Up.
    """

    def __init__(self, *args, role="master", delay_req_gap=256, req_correction=-3000,
                 extras=True, **kwargs):
        super().__init__(*args, **kwargs)
        self.extras = extras
        self.extra_count = 0
        self.tx = RecordingPcsTx()
        self.delay_req_gap = delay_req_gap
        self.req_correction = req_correction
        self.sent = []
        self.messages = []
        self.answered = []
        self.req_seq = 0
        self.requests = {}
        self.want_request = None
        self.pending_sync = None
        self.slave_syncs = {}
        self.request_sync = {}
        self.exchanges = []
        self.asymmetry_subns = 0
        self.role = None
        self.become(role)

    def become(self, role):
        """Take the role of master or slave, with its identity and addresses."""
        self.role = role
        master = role == "master"
        self.clock_identity = MASTER_ID if master else SLAVE_ID
        self.mac = MASTER_MAC if master else SLAVE_MAC
        self.ip_addr = MASTER_IP if master else SLAVE_IP
        self.ip6_addr = eui64_ip6(self.mac)
        self.running = master
        self.next_sync = None
        self.next_announce = None
        self.want_request = None

    # clock of the slave role
    def slave_subns(self, sim_fs):
        return fs_to_subns(self.epoch_fs + sim_fs + SLAVE_OFFSET_FS)

    # sending
    def frame_of(self, msg):
        frame = super().frame_of(msg)
        if self.transport == "udp" and msg.sequence_id % 2:
            frame = tc.with_udp_checksum(frame, tc.UDP4)
        return frame

    def send(self, msg, tag=None, release_fs=None):
        if msg.msg_type == ptp.SYNC:
            correction = SYNC_CORRECTIONS[msg.sequence_id % len(SYNC_CORRECTIONS)]
            msg.correction = correction
            self.t1_error_subns[msg.sequence_id] = -correction
        super().send(msg, tag, release_fs)

    def on_word(self, m):
        super().on_word(m)
        if self.role != "slave" or self.want_request is None or m < self.want_request:
            return
        self.want_request = None
        seq = self.req_seq
        self.req_seq = (self.req_seq + 1) & 0xFFFF
        msg = ptp.Message(ptp.DELAY_REQ, seq, self.clock_identity, port_number=1,
                          timestamp=self._rough(m), log_interval=0x7F,
                          correction=self.req_correction)
        self.request_sync[seq] = self.pending_sync
        self.send(msg, tag=("dreq", seq))

    def on_sfd(self, m, lane, tag):
        plane_fs = self.word_time_fs(m) + lane * LANE_FS
        self.sent.append((plane_fs, bytes(self.tx.loaded[:-4])))
        if tag and tag[0] == "dreq":
            self.requests[tag[1]] = dict(t3=self.slave_subns(plane_fs), plane_fs=plane_fs,
                                         correction=self.req_correction)
        else:
            super().on_sfd(m, lane, tag)
        if tag and tag[0] == "sync" and self.role == "master" and self.extras and tag[1] % 2:
            self.send_raw(self.extra_frame(EXTRAS[self.extra_count % len(EXTRAS)]))
            self.extra_count += 1

    def extra_frame(self, kind):
        """One frame of EXTRAS in the current transport, from a clock of its own."""
        seq = self.extra_count & 0xFFFF
        if kind == "not_ptp":
            return eth.PTP_L2_DST + self.mac + b"\x08\x06" + bytes(range(46))
        if kind == "peer_delay":
            msg = ptp.Message(PDELAY_REQ, seq, OTHER_ID, log_interval=0x7F, extra=bytes(10),
                              length=54)
            return self._peer_frame(msg.pack())
        if kind == "unicast":
            msg = ptp.Message(SIGNALING, seq, OTHER_ID, log_interval=0x7F, length=44)
            frame = eth.ptp_frame(self.mac, msg.pack(), False, self.transport,
                                  src_ip=self.ip_addr, src_ip6=self.ip6_addr)
            return BlockAddress.reset(self.port).mac + frame[6:]
        if kind == "management":
            # hops, GET, then a MANAGEMENT TLV with NULL_PTP_MANAGEMENT
            body = bytes([1, 1, 0, 0]) + struct.pack(">HHH", 1, 2, 0)
            msg = ptp.Message(MANAGEMENT, seq, OTHER_ID, log_interval=0x7F, extra=body,
                              length=44 + len(body))
            return eth.ptp_frame(self.mac, msg.pack(), False, self.transport,
                                 src_ip=self.ip_addr, src_ip6=self.ip6_addr)
        msg = ptp.Message(ptp.SYNC, seq, OTHER_ID, domain=5, log_interval=-3,
                          correction=-777 * FRAC, timestamp=self._rough(self.next_word or 0))
        return eth.ptp_frame(self.mac, msg.pack(), True, self.transport, src_ip=self.ip_addr,
                             src_ip6=self.ip6_addr)

    def _peer_frame(self, message):
        if self.transport == "l2":
            return tc.PEER_L2_DST + self.mac + b"\x88\xf7" + message
        if self.transport == "udp":
            return tc.PEER_IPV4_DST_MAC + self.mac + b"\x08\x00" + eth.ipv4_udp(
                self.ip_addr, tc.PEER_IPV4_DST, 319, 319, message)
        return tc.PEER_IPV6_DST_MAC + self.mac + b"\x86\xdd" + eth.ipv6_udp(
            self.ip6_addr, tc.PEER_IPV6_DST, 319, 319, message + bytes(2))

    # receiving
    def _frame(self, info, end_fs):
        # forwarded frames keep the transport of their sender, which may lag ours at a change
        data = bytes(info["data"])
        kind, _ = eth.ptp_payload(data[:-4]) if eth.fcs_ok(data) else (None, None)
        own = self.transport
        if kind is not None:
            self.transport = kind
        try:
            super()._frame(info, end_fs)
        finally:
            self.transport = own

    def on_message(self, msg, sfd_fs, frame):
        self.messages.append((sfd_fs, msg))
        if self.role == "master":
            if msg.msg_type == ptp.DELAY_REQ:
                self.answered.append((sfd_fs, msg.source, msg.sequence_id))
                super().on_message(msg, sfd_fs, frame)
            return
        if msg.clock_identity != MASTER_ID or msg.domain != 0:
            return
        if msg.msg_type == ptp.SYNC:
            arrival_fs = sfd_fs + self.from_block_fs()
            self.slave_syncs[msg.sequence_id] = dict(t2=self.slave_subns(arrival_fs),
                                                    sync_correction=msg.correction,
                                                    sfd_fs=sfd_fs, t1=None)
        elif msg.msg_type == ptp.FOLLOW_UP:
            sync = self.slave_syncs.get(msg.sequence_id)
            if sync is None or sync["t1"] is not None:
                return
            sync["t1"] = (msg.timestamp[0] * NS_PER_SEC + msg.timestamp[1]) * FRAC + msg.correction
            self.pending_sync = msg.sequence_id
            self.want_request = (self.next_word or 0) + self.delay_req_gap
        elif msg.msg_type == ptp.DELAY_RESP and msg.requesting == (self.clock_identity << 16 | 1):
            request = self.requests.get(msg.sequence_id)
            sync = self.slave_syncs.get(self.request_sync.get(msg.sequence_id))
            if request is None or sync is None:
                return
            t4 = (msg.timestamp[0] * NS_PER_SEC + msg.timestamp[1]) * FRAC - msg.correction \
                + request["correction"]
            to_slave = sync["t2"] - sync["t1"] - sync["sync_correction"]
            to_master = t4 - request["t3"]
            offset = (to_slave - to_master - self.asymmetry_subns) / 2
            self.exchanges.append(dict(sync_fs=sync["sfd_fs"], resp_fs=sfd_fs,
                                       offset_subns=offset,
                                       error_ps=(offset - SLAVE_OFFSET_FS * FRAC / FS_PER_NS)
                                       * 1000 / FRAC))


def mean(values):
    return sum(values) / len(values) if values else None


def rms(values):
    return math.sqrt(sum(v * v for v in values) / len(values)) if values else None


def masked(frame, transport):
    """The frame with its correctionField and UDP checksum zeroed, for matching."""
    out = bytearray(frame)
    field = tc.PTP_OFFSET[transport] + tc.CORRECTION_OFFSET
    out[field:field + 8] = bytes(8)
    if transport in tc.CHECKSUM_OFFSET:
        offset = tc.CHECKSUM_OFFSET[transport]
        out[offset:offset + 2] = bytes(2)
    return bytes(out)


class Direction:
    """Matching state of one direction, ingress port `port` to egress port 1 - port."""

    def __init__(self, port):
        self.port = port
        self.next_in = 0
        self.next_out = 0
        self.matched = []
        self.own = []


class TcBench:
    """The block in transparent mode between a model master and a model slave.

    `master_port` is the port of the model master at the start, the slave sits on the
    other. Both far ends share the master's epoch. Links: port 0 has the lock link of
    the ordinary clock tests, port 1 slave_link(). A test runs, for example:

        bench = TcBench(dut, seed=71)
        await bench.start()                 # ports programmed, TC_CTRL.MODE 1 in force
        await bench.lock()                  # both links up, LOCKED on the master's port
        first = await bench.read_counters()
        window = await bench.run(64)        # stage polled once per Sync interval
        figures = bench.check_window(window, "Layer 2")
        await bench.check_counters(first, "Layer 2")
        bench.decode("tc_l2", "Layer 2", since_fs=window[0])

    Every check records its failures through env.fail and returns its figures. The
    expected values come from the model plant: the true SFD times of the frames on both
    sides of the block and the link delays, in the master's time scale. The frames the
    block forwarded are kept per direction in `directions[d].matched` as records with
    the ingress and egress SFD times (in_fs, out_fs), msg_type, transport, correct, the
    egress frame and, for corrected frames, residence (2^-16 ns), true_ps and error_ps.
    """

    def __init__(self, dut, seed, transport="l2", master_port=0):
        self.env = env = Env(dut, role=["slave", "slave"], num_ports=2, seed=seed,
                             link=[lock_link(), slave_link()], transport=transport)
        self.transport = transport
        self.master_port = master_port
        for port in range(2):
            far = TcEnd(port, env.links[port], random.Random(seed * 7 + port), env.master_epoch_fs,
                        transport=transport, link_timer=env.parameters["LINK_TIMER_CYCLES"],
                        sync_interval=env.parameters["SYNC_INTERVAL_RESET"],
                        announce_interval=env.parameters["ANNOUNCE_INTERVAL_RESET"],
                        role="master" if port == master_port else "slave")
            far.an.enabled = env.an
            far.an.restart()
            env.far[port] = far
        self.block_macs = [BlockAddress.reset(port).mac for port in range(2)]
        self.directions = [Direction(0), Direction(1)]
        self.polls = []
        self.host_frames = []
        self.failure_counts = {}
        self.forwarding_since = None
        self.fail = env.fail
        self._set_asymmetry()

    def limited(self, kind, text):
        """env.fail for the first FAILURE_LINES failures of one kind, counted after that."""
        count = self.failure_counts.get(kind, 0) + 1
        self.failure_counts[kind] = count
        if count <= FAILURE_LINES:
            self.env.fail(text)

    def flush_failures(self, what):
        """One line for every kind of failure past its first FAILURE_LINES."""
        for kind, count in self.failure_counts.items():
            if count > FAILURE_LINES:
                self.env.fail(f"{what}: {count - FAILURE_LINES} more failures of kind '{kind}'")
        self.failure_counts = {}

    @property
    def master(self):
        return self.env.far[self.master_port]

    @property
    def slave(self):
        return self.env.far[1 - self.master_port]

    def _set_asymmetry(self):
        """Fixed path to the slave less the fixed path back, outside the residence."""
        mlink, slink = self.env.links[self.master_port], self.env.links[1 - self.master_port]
        to_slave = mlink.tx_peer + mlink.fiber_ms_subns + slink.fiber_sm_subns + slink.rx_peer
        to_master = slink.tx_peer + slink.fiber_ms_subns + mlink.fiber_sm_subns + mlink.rx_peer
        self.slave.asymmetry_subns = to_slave - to_master

    # bring-up
    async def start(self, own_priority1=None):
        """Resets, both ports programmed in the bench's transport, TC_CTRL.MODE 1 committed.

        `own_priority1` goes into DS_PRIORITY.PRIORITY1 in the same commit, so that a value
        below the master's 128 makes the block's own dataset the better one.
        """
        env = self.env
        await env.start()
        cocotb.start_soon(self._host_loop())
        for port in range(2):
            await self.program_port(port)
        if own_priority1 is not None:
            await env.regs.update("DS_PRIORITY", PRIORITY1=own_priority1)
        await env.regs.update("TC_CTRL", MODE=1)
        await env.commit()
        mode = await env.regs.field("TC_CTRL", "MODE")
        if mode != 1:
            env.fail(f"TC_CTRL.MODE reads {mode} after the commit of transparent mode")

    async def _host_loop(self):
        """Every frame on the host RX stream, as (time, tdest, frame), with tready held high."""
        dut = self.env.dut
        dut.m_axis_tready.value = 1
        frame = bytearray()
        while True:
            await ReadOnly()
            if dut.m_axis_tvalid.value != 1:
                await RisingEdge(dut.m_axis_tvalid)
                continue
            keep = int(dut.m_axis_tkeep.value)
            frame += int(dut.m_axis_tdata.value).to_bytes(4, "little")[:bin(keep).count("1")]
            if dut.m_axis_tlast.value == 1:
                self.host_frames.append((now_fs(), int(dut.m_axis_tdest.value), bytes(frame)))
                frame = bytearray()
            await RisingEdge(dut.clk_ref)

    def check_host(self, window, what):
        """Forwarding leaves the host decision alone: every frame a far end sent in the
        window that the block does not handle by the parser rules reaches the host RX
        stream with its port as tdest, and no frame the block handles does."""
        env = self.env
        start_fs, end_fs = window
        got = {}
        for t, port, frame in self.host_frames:
            if start_fs <= t < end_fs + IN_FLIGHT_FS:
                got.setdefault(port, []).append(frame)
        figures = []
        for port, far in enumerate(env.far):
            expected = [frame for t, frame in far.sent if start_fs + IN_FLIGHT_FS <= t
                        < end_fs - IN_FLIGHT_FS
                        and not ptp.receive(frame, self.transport, 0).handled]
            delivered = got.get(port, [])
            missing = [frame for frame in expected if frame not in delivered]
            handled = [frame for frame in delivered
                       if ptp.receive(frame, self.transport, 0).handled]
            figures.append(dict(expected=len(expected), delivered=len(delivered)))
            if missing:
                env.fail(f"{what}: {len(missing)} of {len(expected)} frames from port {port} "
                         f"that the block does not handle never reached the host, the first "
                         f"{missing[0][:48].hex()}")
            if handled:
                env.fail(f"{what}: {len(handled)} frames from port {port} that the block "
                         f"handles reached the host, the first {handled[0][:48].hex()}")
        if not figures[self.master_port]["expected"]:
            env.fail(f"{what}: no frame from the master for the host in the window")
        return figures

    async def program_port(self, port, transport=None):
        link, regs = self.env.links[port], self.env.regs
        await regs.write("TX_DELAY_LOCAL", link.tx_local, port)
        await regs.write("RX_DELAY_LOCAL", link.rx_local, port)
        await regs.write("TX_DELAY_PEER", link.tx_peer, port)
        await regs.write("RX_DELAY_PEER", link.rx_peer, port)
        await regs.write("ASYMMETRY", link.asymmetry & 0xFFFFFFFF, port)
        await regs.update("PORT_CTRL", port, TRANSPORT=ptp.TRANSPORTS[transport or self.transport])

    async def lock(self, limit=600_000):
        """Connect both links and wait for LOCKED, TIME_VALID and SLAVE on the master's port,
        with the other port LISTENING.

        Forwarding is checked from one Sync interval after the lock on. Returns the figures.
        """
        env = self.env
        divider = env.connect(self.master_port)
        env.connect(1 - self.master_port)
        start = env.cycles()
        trace = []
        while env.cycles() - start < limit:
            await env.wait_cycles(2048)
            status = await env.status()
            state = await env.port_state(self.master_port)
            trace.append((STAGES.get(status["STAGE"]), state))
            if status["STAGE"] == STAGE_LOCKED and status["TIME_VALID"] and state == PS_SLAVE \
                    and status["RECOVERY_PORT"] == self.master_port:
                break
        else:
            raise AssertionError(f"no lock on port {self.master_port} within {limit} cycles: "
                                 f"{sorted(set(trace))}")
        results = dict(lock_cycles=env.cycles() - start, divider=divider,
                       other_state=await env.port_state(1 - self.master_port))
        if results["other_state"] != PS_LISTENING:
            env.fail(f"port {1 - self.master_port} in state {results['other_state']} at the "
                     f"lock, LISTENING expected with no master on it")
        await env.wait_cycles(SYNC_CYCLES)
        self.forwarding_since = now_fs()
        return results

    async def poll(self):
        """Stage and recovery port now, kept for the residence check."""
        status = await self.env.status()
        self.polls.append((now_fs(), status["STAGE"], status["RECOVERY_PORT"]))
        return status

    async def run(self, intervals):
        """Poll the stage once per Sync interval. Returns the window (start_fs, end_fs)."""
        await self.poll()
        start_fs = now_fs()
        for _ in range(intervals):
            await self.env.wait_cycles(SYNC_CYCLES)
            await self.poll()
        return start_fs, now_fs()

    def locked_at(self, t_fs):
        """LOCKED on the master's port at both polls around t_fs."""
        before = [p for p in self.polls if p[0] <= t_fs]
        after = [p for p in self.polls if p[0] > t_fs]
        return bool(before and after) and all(
            p[1] == STAGE_LOCKED and p[2] == self.master_port for p in (before[-1], after[0]))

    # changes
    async def set_transport(self, transport):
        """Move the master, the slave and both ports of the block to another transport.

        The ports change at the commit's PPS tick, the far ends when the commit is seen.
        """
        env = self.env
        for port in range(2):
            await env.regs.update("PORT_CTRL", port, TRANSPORT=ptp.TRANSPORTS[transport])
        await env.commit(timeout_cycles=20000)
        self.transport = transport
        for far in env.far:
            far.transport = transport

    def move_master(self):
        """The master leaves its port and comes back on the other, where the slave was, and
        the slave takes the master's old port. Sequence numbers run on."""
        old, new = self.master, self.slave
        old.become("slave")
        new.become("master")
        new.sync_seq, new.announce_seq = old.sync_seq, old.announce_seq
        self.master_port = 1 - self.master_port
        self._set_asymmetry()

    # forwarding
    def own_frame(self, frame, port):
        if bytes(frame[6:12]) == self.block_macs[port]:
            return True
        _, message = eth.ptp_payload(frame)
        return message is not None and len(message) >= 28 and \
            int.from_bytes(message[20:28], "big") == BLOCK_CLOCK_ID

    def match_forwarded(self, until_fs, what):
        """Match every frame the block sent up to until_fs to the frame it forwards.

        Frames of one direction must leave in arrival order, each exactly as the model
        builds it from the ingress frame and the residence the block added. A frame sent
        to the block that passes the forwarding rules and arrived since the lock must
        leave unless it was still in flight at until_fs. The block's own frames, from
        link-up on, may only be Delay_Req. Returns the newly matched frames of both
        directions.
        """
        env = self.env
        new = []
        for direction in self.directions:
            ingress, egress = env.far[direction.port], env.far[1 - direction.port]
            sent, received = ingress.sent, egress.frames_in
            while direction.next_out < len(received) and \
                    received[direction.next_out][0] <= until_fs:
                sfd_fs, frame = received[direction.next_out]
                direction.next_out += 1
                if self.own_frame(frame, 1 - direction.port):
                    self._check_own(frame, 1 - direction.port, sfd_fs, what)
                    direction.own.append(sfd_fs)
                    continue
                if sfd_fs < self.forwarding_since:
                    continue
                found = self._find(direction, sent, frame, what)
                if found is None:
                    self.limited("unexplained", f"{what}: port {1 - direction.port} sent a "
                                 f"frame that no frame received on port {direction.port} "
                                 f"explains: {frame[:64].hex()}")
                    continue
                record = self._check_bytes(direction, sent[found], sfd_fs, frame, what)
                new.append(record)
                direction.matched.append(record)
            # a forwardable frame that arrived well before the end must have left
            while direction.next_in < len(sent) and \
                    sent[direction.next_in][0] < until_fs - IN_FLIGHT_FS:
                plane_fs, frame = sent[direction.next_in]
                if plane_fs >= self.forwarding_since and tc.classify(frame).forward:
                    self.limited("never left", f"{what}: frame received on port "
                                 f"{direction.port} at {plane_fs / 1e12:.6f} ms never left "
                                 f"port {1 - direction.port}: {frame[:64].hex()}")
                direction.next_in += 1
        self.flush_failures(what)
        return new

    def _find(self, direction, sent, frame, what):
        """Index of the next forwardable ingress frame that matches, skipped ones reported."""
        for index in range(direction.next_in, len(sent)):
            plane_fs, candidate = sent[index]
            ingress = tc.classify(candidate)
            if not ingress.forward or len(candidate) != len(frame):
                continue
            if masked(candidate, ingress.transport) == masked(frame, ingress.transport):
                for skipped in range(direction.next_in, index):
                    skipped_fs, skipped_frame = sent[skipped]
                    if skipped_fs >= self.forwarding_since and tc.classify(skipped_frame).forward:
                        self.limited("skipped", f"{what}: frame received on port "
                                     f"{direction.port} at {skipped_fs / 1e12:.6f} ms was not "
                                     f"forwarded, a later one was: {skipped_frame[:64].hex()}")
                direction.next_in = index + 1
                return index
        return None

    def _check_bytes(self, direction, entry, sfd_fs, frame, what):
        env = self.env
        plane_fs, ingress_frame = entry
        ingress = tc.classify(ingress_frame)
        record = dict(direction=direction.port, in_fs=plane_fs, out_fs=sfd_fs,
                      msg_type=ingress.msg_type, correct=ingress.correct, frame=frame,
                      transport=ingress.transport)
        if ingress.correct:
            amount = tc.read_correction(frame, ingress.transport) - \
                tc.read_correction(ingress_frame, ingress.transport)
            record["residence"] = amount
            expected = tc.egress_frame(ingress_frame, amount)
            # the true residence between the reference planes, in the master's time
            in_link = env.links[direction.port]
            out_link = env.links[1 - direction.port]
            arrival_fs = plane_fs + env.far[direction.port].to_block_fs()
            true_ps = (sfd_fs - arrival_fs) / 1000 + (in_link.rx_local + out_link.tx_local) \
                * 1000 / FRAC
            record["true_ps"] = true_ps
            record["error_ps"] = amount * 1000 / FRAC - true_ps
            if amount <= 0:
                self.limited("negative", f"{what}: residence {amount} added to message type "
                             f"{ingress.msg_type} from port {direction.port}, not positive")
        else:
            expected = ingress_frame
        if frame != expected:
            diff = [n for n in range(min(len(frame), len(expected))) if frame[n] != expected[n]]
            self.limited("bytes", f"{what}: message type {ingress.msg_type} forwarded from "
                         f"port {direction.port} differs from the model at bytes {diff[:12]} "
                         f"(length {len(frame)}, model {len(expected)}): {frame[:110].hex()} "
                         f"against {expected[:110].hex()}")
        return record

    def _check_own(self, frame, port, sfd_fs, what):
        _, message = eth.ptp_payload(frame)
        if message is None:
            self.limited("own", f"{what}: port {port} sent a frame of its own that is not "
                         f"PTP: {frame[:32].hex()}")
            return
        msg_type = message[0] & 0x0F
        if msg_type in OWN_MASTER_TYPES:
            self.limited("own", f"{what}: port {port} sent a message of type {msg_type} of "
                         f"its own in transparent mode at {sfd_fs / 1e12:.6f} ms")
        elif msg_type != ptp.DELAY_REQ:
            self.limited("own", f"{what}: port {port} sent a message of type {msg_type} of "
                         f"its own")

    def check_window(self, window, what, pps=True):
        """Every check of a window of Sync intervals. Returns the figures, which it also logs.

        The residence errors of the corrected Syncs and Delay_Reqs that left while LOCKED
        must meet, per ingress port, RESIDENCE_MEAN_BOUND_PS and RESIDENCE_RMS_BOUND_PS,
        and each must be within RESIDENCE_BOUND_PS. The model slave's offset samples of the
        Syncs in the window must meet their mean and RMS bounds, and with `pps` the block's
        own PPS error too.
        """
        env = self.env
        start_fs, end_fs = window
        self.match_forwarded(end_fs, what)
        records = [r for d in self.directions for r in d.matched
                   if start_fs <= r["out_fs"] < end_fs]
        corrected = [r for r in records if r["correct"]]
        locked = [r for r in corrected if self.locked_at(r["out_fs"])]
        errors = [r["error_ps"] for r in locked]
        worst = max(locked, key=lambda r: abs(r["error_ps"]), default=None)
        figures = dict(forwarded=[sum(r["direction"] == d for r in records) for d in range(2)],
                       corrected=[sum(r["direction"] == d for r in corrected) for d in range(2)],
                       corrected_locked=len(locked),
                       residence_mean_ps=mean(errors), residence_rms_ps=rms(errors),
                       residence_max_ps=abs(worst["error_ps"]) if worst else None,
                       residence_max_ns=max((r["true_ps"] / 1000 for r in corrected), default=None))
        figures["residence_by_ingress_port"] = []
        for port in range(2):
            own = [r["error_ps"] for r in locked if r["direction"] == port]
            figures["residence_by_ingress_port"].append(dict(
                frames=len(own), mean_ps=mean(own), rms_ps=rms(own),
                max_ps=max((abs(e) for e in own), default=None)))
            if not own:
                env.fail(f"{what}: no corrected frame from port {port} left while LOCKED")
            elif abs(mean(own)) > RESIDENCE_MEAN_BOUND_PS or rms(own) > RESIDENCE_RMS_BOUND_PS:
                env.fail(f"{what}: residence error of {len(own)} corrected frames from port "
                         f"{port} has mean {mean(own):.1f} ps and RMS {rms(own):.1f} ps, bounds "
                         f"{RESIDENCE_MEAN_BOUND_PS} and {RESIDENCE_RMS_BOUND_PS} ps")
        for r in locked:
            if abs(r["error_ps"]) > RESIDENCE_BOUND_PS:
                self.limited("residence", f"{what}: residence of message type {r['msg_type']} "
                             f"from port {r['direction']} is {r['error_ps']:+.1f} ps off the "
                             f"true {r['true_ps'] / 1000:.3f} ns")
        self.flush_failures(what)
        for port in range(2):
            if not any(r["direction"] == port and r["correct"] for r in records):
                env.fail(f"{what}: no corrected frame forwarded from port {port} in the window")
        if not locked:
            env.fail(f"{what}: no corrected frame left while LOCKED")
        unlocked = sum(not (p[1] == STAGE_LOCKED and p[2] == self.master_port)
                       for p in self.polls if start_fs <= p[0] <= end_fs)
        figures["unlocked_polls"] = unlocked
        if unlocked:
            env.fail(f"{what}: not LOCKED on port {self.master_port} at {unlocked} polls")

        # the master answers the block and the model slave
        answered = {source for t, source, _ in self.master.answered if start_fs <= t < end_fs}
        wanted = {(BLOCK_CLOCK_ID << 16) | (self.master_port + 1): "the block",
                  (SLAVE_ID << 16) | 1: "the model slave"}
        for source, name in wanted.items():
            if source not in answered:
                env.fail(f"{what}: no Delay_Req of {name} reached the master in the window")

        # the model slave
        samples = [x["error_ps"] for x in self.slave.exchanges if start_fs <= x["sync_fs"] < end_fs]
        figures.update(slave_samples=len(samples), slave_mean_ps=mean(samples),
                       slave_rms_ps=rms(samples),
                       slave_max_ps=max((abs(s) for s in samples), default=None))
        intervals = round((end_fs - start_fs) / (SYNC_CYCLES * CYCLE_FS))
        if not samples or len(samples) < intervals - 2:
            env.fail(f"{what}: the model slave completed {len(samples)} exchanges in "
                     f"{intervals} Sync intervals")
        elif abs(mean(samples)) > SLAVE_MEAN_BOUND_PS or rms(samples) > SLAVE_RMS_BOUND_PS:
            env.fail(f"{what}: model slave offset error mean {mean(samples):.1f} ps, RMS "
                     f"{rms(samples):.1f} ps, bounds {SLAVE_MEAN_BOUND_PS} and "
                     f"{SLAVE_RMS_BOUND_PS} ps")

        # the block's own lock target
        if pps:
            pps_errors = env.pps_errors_ps(since_fs=start_fs)
            figures.update(pps_mean_ps=mean(pps_errors), pps_rms_ps=rms(pps_errors),
                           pps_edges=len(pps_errors))
            if not pps_errors or abs(mean(pps_errors)) > PPS_MEAN_BOUND_PS or \
                    rms(pps_errors) > PPS_RMS_BOUND_PS:
                env.fail(f"{what}: PPS error mean {mean(pps_errors)} ps, RMS {rms(pps_errors)} ps "
                         f"over {len(pps_errors)} edges")
        for far in env.far:
            for when, error in far.errors[:5]:
                env.fail(f"{what}: link from the block to port {far.port}'s far end: {error}")
            far.errors.clear()
        by_port = [tuple(fmt(d[key]) for key in ("mean_ps", "rms_ps", "max_ps"))
                   for d in figures["residence_by_ingress_port"]]
        env.dut._log.info(
            f"{what}: residence error over {len(locked)} corrected frames while LOCKED: mean "
            f"{fmt(figures['residence_mean_ps'])} ps, RMS {fmt(figures['residence_rms_ps'])} ps, "
            f"max {fmt(figures['residence_max_ps'])} ps; model slave over {len(samples)} "
            f"exchanges: mean {fmt(figures['slave_mean_ps'])} ps, RMS "
            f"{fmt(figures['slave_rms_ps'])} ps, max {fmt(figures['slave_max_ps'])} ps; "
            f"residence error by ingress port (mean, RMS, max): {by_port}"
            + (f"; PPS mean {fmt(figures['pps_mean_ps'])} ps, RMS {fmt(figures['pps_rms_ps'])} ps"
               if pps else ""))
        return figures

    async def read_counters(self):
        """Every TC counter of both directions, with the times before and after the reads."""
        regs = self.env.regs
        before = now_fs()
        values = [{name: await regs.read(f"{name}_{d}") for name in tc.COUNTERS} for d in range(2)]
        return before, now_fs(), values

    async def check_counters(self, first, what):
        """Counter changes since the read `first` against the frames matched meanwhile.

        Drops must not move. CNT_TC_FWD and CNT_TC_CORRECTED count at selection, so a frame
        counts for sure when it arrived after the first read ended and left before the
        second began, and can count when it left after the first began and arrived before
        the second ended. TC_RESIDENCE of each direction must be the residence of one of
        its last corrected frames, or 0 before the first.
        """
        env = self.env
        _, first_end, old = first
        second = await self.read_counters()
        second_start, second_end, new = second
        self.match_forwarded(second_start, what)
        figures = []
        for d in range(2):
            delta = {name: (new[d][name] - old[d][name]) & 0xFFFFFFFF for name in tc.COUNTERS}
            matched = self.directions[d].matched
            for name, only_event in ((tc.FWD, False), (tc.CORRECTED, True)):
                rows = [r for r in matched if r["correct"] or not only_event]
                low = sum(r["in_fs"] >= first_end and r["out_fs"] <= second_start for r in rows)
                high = sum(r["out_fs"] >= first[0] and r["in_fs"] <= second_end for r in rows) + 4
                if not low <= delta[name] <= high:
                    env.fail(f"{what}: {name}_{d} moved by {delta[name]}, the frames give "
                             f"{low} to {high}")
            for name in (tc.DROP_SPACE, tc.DROP_TS, tc.DROP_AGE, tc.DROP_FLUSH):
                if delta[name]:
                    env.fail(f"{what}: {name}_{d} moved by {delta[name]}")
            figures.append(delta)
        for d in range(2):
            high = await env.regs.read(f"TC_RESIDENCE_HI_{d}")
            read_fs = now_fs()
            low = await env.regs.read(f"TC_RESIDENCE_LO_{d}")
            again = await env.regs.read(f"TC_RESIDENCE_HI_{d}")
            if again != high:
                continue
            value = (high << 32) | low
            await env.wait_cycles(256)
            self.match_forwarded(now_fs(), what)
            recent = [r["residence"] for r in self.directions[d].matched
                      if r["correct"] and r["in_fs"] < read_fs][-3:]
            if value not in (recent or [0]):
                env.fail(f"{what}: TC_RESIDENCE_{d} reads {value}, the last corrected frames "
                         f"carry {recent}")
        return second, figures

    def decode(self, name, what, since_fs=0):
        """tshark over every frame the block forwarded from since_fs on, UDP checksums
        validated. The pcap goes to the build folder as <name>.pcap."""
        env = self.env
        records = [r for d in self.directions for r in d.matched if r["out_fs"] >= since_fs]
        frames = [r["frame"] for r in sorted(records, key=lambda r: r["out_fs"])]
        path = BUILD / f"{name}.pcap"
        BUILD.mkdir(parents=True, exist_ok=True)
        write_pcap(path, frames)
        packets = tshark_decode(path)
        if len(packets) != len(frames):
            env.fail(f"{what}: tshark read {len(packets)} packets of {len(frames)}")
        checked = dict(packets=len(packets), udp_checksums=0, zero_checksums=0)
        for n, (layers, frame) in enumerate(zip(packets, frames)):
            flags = frame_flags(layers)
            if flags:
                self.limited("tshark", f"{what}: tshark flags forwarded packet {n}: {flags}")
            fields = ptp_fields(layers)
            _, message = eth.ptp_payload(frame)
            msg = ptp.parse(message, strict=False)
            want = {"ptp.v2.messagetype": msg.msg_type, "ptp.v2.sequenceid": msg.sequence_id,
                    "ptp.v2.correction.ns": msg.correction >> 16}
            for key, value in want.items():
                if key not in fields or int(fields[key], 0) != value:
                    self.limited("tshark", f"{what}: packet {n}: tshark {key} = "
                                 f"{fields.get(key)}, frame {value}")
            if "udp" in layers:
                status = flatten(layers).get("udp.checksum.status")
                offset = 40 if "ip" in layers else 60
                if frame[offset:offset + 2] == bytes(2):
                    checked["zero_checksums"] += 1
                elif status != ["1"]:
                    self.limited("tshark", f"{what}: packet {n}: UDP checksum status {status}")
                else:
                    checked["udp_checksums"] += 1
        self.flush_failures(what)
        return checked


def fmt(value):
    return "-" if value is None else f"{value:.1f}"
