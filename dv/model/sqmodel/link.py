"""Far end of one link: the model master or the model slave peer, driven per word."""

from dataclasses import dataclass, replace

from . import esmc as esmc_model, eth, ptp
from .pcs import PcsTx, PcsRx, AnPartner, SerdesRx
from .timefmt import Timestamp, FRAC

FS_PER_NS = 1_000_000
CYCLE_FS = 16 * FS_PER_NS
LANE_FS = 8 * FS_PER_NS
BIT_FS = 800_000


def fs_to_subns(fs):
    return fs * FRAC // FS_PER_NS


def subns_to_fs(subns):
    return subns * FS_PER_NS // FRAC


@dataclass
class LinkConfig:
    """Delays beyond the SerDes ports, in 2^-16 ns, and the fiber."""
    tx_local: int = 0
    rx_local: int = 0
    tx_peer: int = 0
    rx_peer: int = 0
    fiber_sm_subns: int = 0
    asymmetry: int = 0
    noise_sigma_fs: int = 0

    @property
    def fiber_ms_subns(self):
        # fiber_ms = (1 + a) * fiber_sm, a = cfg / 2^30
        return self.fiber_sm_subns + (self.fiber_sm_subns * self.asymmetry >> 30)

    def master_to_slave_fs(self):
        return subns_to_fs(self.tx_peer + self.fiber_ms_subns + self.rx_local)

    def slave_to_master_fs(self):
        return subns_to_fs(self.tx_local + self.fiber_sm_subns + self.rx_peer)


@dataclass(frozen=True)
class BlockAddress:
    """Transport and addresses that one port of the block puts in the frames it sends."""
    transport: str = "l2"
    mac: bytes = bytes.fromhex("020000000001")
    ip: bytes = bytes([192, 168, 0, 1])
    ip6: bytes = eth.IP6_DEFAULT
    scope: int = eth.IP6_SCOPE_DEFAULT

    @classmethod
    def reset(cls, port, transport="l2"):
        """The register reset values, which add the port number to MAC, IPv4 and IPv6."""
        def plus(value, size):
            return (int.from_bytes(value, "big") + port).to_bytes(size, "big")
        base = cls()
        return cls(transport, plus(base.mac, 6), plus(base.ip, 4), plus(base.ip6, 16), base.scope)

    def but(self, **changes):
        return replace(self, **changes)

    def frame(self, message, event):
        """The whole frame, without FCS and padded, that carries `message` from this port."""
        frame = eth.ptp_frame(self.mac, message, event, self.transport, src_ip=self.ip,
                              src_ip6=self.ip6, scope=self.scope)
        return frame + bytes(max(0, eth.MIN_FRAME - len(frame)))


def eui64_ip6(mac):
    """Link-local address of a MAC, as a host would form it."""
    eui = bytes([mac[0] ^ 0x02]) + mac[1:3] + bytes([0xFF, 0xFE]) + mac[3:]
    return bytes.fromhex("fe80000000000000") + eui


class FarEnd:
    """PCS, Clause 37 and SerDes framing of the model's side of one port.

    Its clock is ideal: word m leaves its TX plane at phase_fs + 16 ns * m
    and its time of day is epoch_fs + simulation time.
    """

    def __init__(self, port, link, rng, epoch_fs, transport="l2", link_timer=1024,
                 clock_identity=0x001122FFFE334455, an_enabled=True):
        self.port = port
        self.link = link
        self.rng = rng
        self.epoch_fs = epoch_fs
        self.transport = transport
        self.clock_identity = clock_identity
        self.mac = bytes.fromhex("001122334455")
        self.ip_addr = bytes([192, 168, 1, 10])
        self.ip6_addr = eui64_ip6(self.mac)
        self.ip6_scope = eth.IP6_SCOPE_DEFAULT
        self.phase_fs = 0
        self.tx = PcsTx()
        self.rx = PcsRx()
        self.an = AnPartner(link_timer, enabled=an_enabled)
        self.serdes = SerdesRx(rng)
        self.words = {}
        self.next_word = None
        self.connected = False
        self.rx_phase_fs = 0
        self.frames_in = []
        self.errors = []
        self.pending = []
        self.log = []
        self.pcap = None
        # With a list of BlockAddress, every frame from the block must be exactly the one
        # the model builds for one of them. frame_spans keeps /S/, SFD and /T/ times.
        self.block_addresses = None
        self.frame_matches = []
        self.frame_spans = []
        # an EsmcPartner sends and takes the ESMC PDUs of this end
        self.esmc = None

    # clock
    def tod_subns(self, sim_fs):
        return fs_to_subns(self.epoch_fs + sim_fs)

    def tod(self, sim_fs):
        return Timestamp.from_subns(self.tod_subns(sim_fs))

    def word_time_fs(self, m):
        return self.phase_fs + CYCLE_FS * m

    # The link delays are named from the slave's side, the block's side as slave.
    def to_block_fs(self):
        return self.link.master_to_slave_fs()

    def from_block_fs(self):
        return self.link.slave_to_master_fs()

    # link
    def connect(self, divider=None):
        """Link-up. Returns the harness phase of the recovered clock in fs."""
        divider = self.serdes.link_up(divider)
        self.connected = True
        self.rx_phase_fs = self.to_block_fs() + divider * BIT_FS
        self.next_word = None
        self.words = {}
        self.an.restart()
        # we start listening to the block's TX mid-stream
        self.rx.decoder.rd = None
        return self.rx_phase_fs

    def disconnect(self):
        self.connected = False
        self.tx.frames.clear()
        self.tx.groups.clear()
        self.pending.clear()

    def index_of(self, edge_fs):
        return round((edge_fs - self.phase_fs - self.rx_phase_fs) / CYCLE_FS)

    def _word(self, m):
        while self.next_word <= m:
            n = self.next_word
            self.tx.config = self.an.tx_config()
            if self.an.link_ok():
                self.on_word(n)
            word, sfd = self.tx.word()
            if sfd is not None:
                lane, tag = sfd
                if self.esmc is not None and tag and tag[0] == "esmc":
                    self.esmc.on_sfd(n, lane, tag)
                self.on_sfd(n, lane, tag)
            self.words[n] = word
            self.words.pop(n - 64, None)
            self.next_word += 1
        # words from before the first one generated read as a dead line
        return self.words.get(m, 0)

    def rx_word(self, edge_fs):
        """Word to drive after the clk_rx edge at edge_fs, sampled at the next edge."""
        if not self.connected:
            return 0
        index = self.index_of(edge_fs) + 1
        if self.next_word is None:
            self.next_word = index - 2
        return self.serdes.word(index, self._word)

    def bitslip(self, rx_cycle, committed=0):
        # counted with or without signal, as the SerDes does
        self.serdes.slip(rx_cycle, committed)

    def rx_reset(self, rx_cycle):
        self.serdes.reset(rx_cycle)

    def tx_word(self, word, edge_fs):
        """The block's TX word sampled by the SerDes at the clk_ref edge at edge_fs."""
        if not self.connected:
            return
        events = self.rx.step(word, edge_fs)
        self.an.step(events)
        for event in events:
            if event[0] == "frame":
                self._frame(event[1], edge_fs)
            elif event[0] == "error":
                self.errors.append((edge_fs, event[1]))

    def _frame(self, info, end_fs):
        data = bytes(info["data"])
        if info["errors"] or info["sfd_word"] in (None, -1):
            self.errors.append((info["start_word"], "; ".join(info["errors"]) or "no SFD"))
            return
        if info["sfd_lane"] != 1:
            self.errors.append((info["sfd_word"], "SFD not in lane 1"))
        if not eth.fcs_ok(data):
            self.errors.append((info["sfd_word"], "bad FCS"))
            return
        frame = data[:-4]
        sfd_fs = info["sfd_word"] + info["sfd_lane"] * LANE_FS
        self.frame_spans.append(dict(start_fs=info["start_word"], sfd_fs=sfd_fs, end_fs=end_fs,
                                     length=len(data)))
        if self.pcap is not None:
            self.pcap.write(sfd_fs // FS_PER_NS, frame)
        self.frames_in.append((sfd_fs, frame))
        if self.esmc is not None and esmc_model.is_ossp(frame):
            self.esmc.on_pdu(frame, sfd_fs, info["start_word"])
            return
        transport, message = eth.ptp_payload(frame)
        if message is None:
            udp = eth.udp6_read(frame)
            if udp is not None and udp.header_ok:
                self.errors.append((sfd_fs, f"UDP/IPv6 PTP frame fails the rules: checksum "
                                            f"{udp.checksum_field:#06x} ok {udp.checksum_ok}, "
                                            f"lengths {udp.udp_length}/{udp.payload_length}/"
                                            f"{udp.available}"))
            self.on_other(frame, sfd_fs)
            return
        try:
            msg = ptp.parse(message)
        except ValueError as exc:
            self.errors.append((sfd_fs, f"bad PTP message: {exc}"))
            return
        if self.block_addresses is not None:
            self._match(frame, transport, message[:msg.length], msg, sfd_fs)
        elif transport != self.transport:
            self.errors.append((sfd_fs, f"transport {transport}, expected {self.transport}"))
        self.on_message(msg, sfd_fs, frame)

    def _match(self, frame, transport, message, msg, sfd_fs):
        event = msg.msg_type in ptp.EVENT_TYPES
        matches = [n for n, address in enumerate(self.block_addresses)
                   if address.transport == transport and address.frame(message, event) == frame]
        self.frame_matches.append((sfd_fs, transport, msg.msg_type, msg.sequence_id, matches))
        if not matches:
            self.errors.append((sfd_fs, f"{transport} frame of type {msg.msg_type} seq "
                                        f"{msg.sequence_id} is not the model's frame for any of "
                                        f"{len(self.block_addresses)} configurations: "
                                        f"{frame[:64].hex()}"))

    def frame_of(self, msg):
        return eth.ptp_frame(self.mac, msg.pack(), msg.msg_type in ptp.EVENT_TYPES,
                             self.transport, src_ip=self.ip_addr, src_ip6=self.ip6_addr,
                             scope=self.ip6_scope)

    def send(self, msg, tag=None, release_fs=None):
        frame = self.frame_of(msg)
        if release_fs is None:
            self.tx.queue(eth.add_fcs(frame), tag)
        else:
            self.pending.append((release_fs, frame, tag))

    def send_raw(self, frame):
        self.tx.queue(eth.add_fcs(frame), None)

    def release(self, m):
        now = self.word_time_fs(m)
        keep = []
        for release_fs, frame, tag in self.pending:
            if release_fs <= now:
                self.tx.queue(eth.add_fcs(frame), tag)
            else:
                keep.append((release_fs, frame, tag))
        self.pending = keep

    def noise_fs(self):
        sigma = self.link.noise_sigma_fs
        return int(self.rng.gauss(0.0, sigma)) if sigma else 0

    # behaviour hooks
    def on_word(self, m):
        self.release(m)
        if self.esmc is not None:
            self.esmc.on_word(m)

    def on_sfd(self, m, lane, tag):
        pass

    def on_message(self, msg, sfd_fs, frame):
        pass

    def on_other(self, frame, sfd_fs):
        pass


class MasterEnd(FarEnd):
    """Two-step master on the PTP timescale that serves the block as slave."""

    def __init__(self, *args, sync_interval=4096, announce_interval=16384,
                 log_sync=-14, log_announce=-12, **kwargs):
        super().__init__(*args, **kwargs)
        self.sync_interval = sync_interval
        self.announce_interval = announce_interval
        self.log_sync = log_sync
        self.log_announce = log_announce
        self.sync_seq = 0
        self.announce_seq = 0
        self.next_sync = None
        self.next_announce = None
        self.sent_syncs = {}
        self.delay_reqs = []
        self.utc_offset = 37
        self.drop_follow_up = set()
        self.corrupt_syncs = set()
        self.t1_error_subns = {}
        self.announce_fields = {}
        self.sent_announces = {}
        self.running = True

    def _header(self, msg_type, seq, **extra):
        return ptp.Message(msg_type, seq, self.clock_identity, port_number=1,
                           flags=ptp.FLAG_PTP_TIMESCALE | ptp.FLAG_UTC_OFFSET_VALID, **extra)

    def on_word(self, m):
        super().on_word(m)
        if not self.running:
            return
        if self.next_announce is None:
            self.next_announce = m + 8
            self.next_sync = m + 64
        if m >= self.next_announce:
            self.next_announce += self.announce_interval
            msg = self._header(ptp.ANNOUNCE, self.announce_seq, log_interval=self.log_announce,
                               timestamp=self._rough(m),
                               announce=dict(dict(utc_offset=self.utc_offset,
                                                  gm_identity=self.clock_identity),
                                             **self.announce_fields))
            self.send(msg, tag=("announce", self.announce_seq))
            self.announce_seq = (self.announce_seq + 1) & 0xFFFF
        if m >= self.next_sync:
            self.next_sync += self.sync_interval
            seq = self.sync_seq
            self.sync_seq = (self.sync_seq + 1) & 0xFFFF
            msg = self._header(ptp.SYNC, seq, log_interval=self.log_sync,
                               timestamp=self._rough(m))
            msg.flags |= ptp.FLAG_TWO_STEP
            if seq in self.corrupt_syncs:
                good = eth.add_fcs(self.frame_of(msg))
                self.tx.queue(good[:-1] + bytes([good[-1] ^ 0xFF]), ("sync", seq))
            else:
                self.send(msg, tag=("sync", seq))

    def skip_sequence(self):
        """Leave one sequenceId out, as if a Sync had been lost upstream."""
        self.sync_seq = (self.sync_seq + 1) & 0xFFFF

    def _rough(self, m):
        t = self.tod(self.word_time_fs(m))
        return (t.sec, t.ns)

    def on_sfd(self, m, lane, tag):
        if tag and tag[0] == "announce":
            self.sent_announces[tag[1]] = self.word_time_fs(m) + lane * LANE_FS
            return
        if not tag or tag[0] != "sync":
            return
        seq = tag[1]
        plane_fs = self.word_time_fs(m) + lane * LANE_FS
        t1 = self.tod(plane_fs)
        self.sent_syncs[seq] = (plane_fs, t1)
        if seq in self.drop_follow_up:
            return
        sent = t1
        if seq in self.t1_error_subns:
            sent = Timestamp.from_subns(t1.to_subns() + self.t1_error_subns[seq])
        msg = self._header(ptp.FOLLOW_UP, seq, log_interval=self.log_sync,
                           timestamp=(sent.sec, sent.ns), correction=sent.frac)
        self.send(msg)

    def on_message(self, msg, sfd_fs, frame):
        if msg.msg_type != ptp.DELAY_REQ:
            return
        arrival_fs = sfd_fs + self.from_block_fs() + self.noise_fs()
        t4 = self.tod(arrival_fs)
        self.delay_reqs.append((msg.sequence_id, sfd_fs, arrival_fs, t4))
        resp = self._header(ptp.DELAY_RESP, msg.sequence_id, log_interval=self.log_sync,
                            timestamp=(t4.sec, t4.ns), correction=msg.correction - t4.frac,
                            requesting_identity=msg.clock_identity,
                            requesting_port=msg.port_number)
        self.send(resp, release_fs=arrival_fs + (len(frame) + 12) * 8 * FS_PER_NS)


class PeerEnd(FarEnd):
    """Slave peer that exchanges with the block as master and checks what it sends."""

    def __init__(self, *args, delay_req_gap=256, block_tod=None, req_correction=-3000,
                 **kwargs):
        super().__init__(*args, **kwargs)
        self.delay_req_gap = delay_req_gap
        self.req_correction = req_correction
        self.block_tod = block_tod
        self.syncs = {}
        self.follow_ups = []
        self.announces = []
        self.responses = []
        self.req_seq = 0
        self.requests = {}
        self.want_request = None
        self.messages = []
        self.corrections = {}
        # words at which a Delay_Req goes out besides the one after each Follow_Up
        self.extra_requests = []
        self.request_words = {}

    def on_word(self, m):
        super().on_word(m)
        due = self.want_request is not None and m >= self.want_request
        if due:
            self.want_request = None
        if self.extra_requests and m >= self.extra_requests[0]:
            self.extra_requests.pop(0)
            due = True
        if due:
            seq = self.req_seq
            self.req_seq = (self.req_seq + 1) & 0xFFFF
            msg = self.delay_req(seq, m)
            self.corrections[seq] = msg.correction
            self.request_words[seq] = m
            self.send(msg, tag=("dreq", seq))

    def delay_req(self, seq, m):
        return ptp.Message(ptp.DELAY_REQ, seq, self.clock_identity, port_number=1,
                           timestamp=self._rough(m), log_interval=0x7F,
                           correction=self.req_correction)

    def _rough(self, m):
        t = self.tod(self.word_time_fs(m))
        return (t.sec, t.ns)

    # here the block is the master, so the slave-side names swap
    def to_block_fs(self):
        return self.link.slave_to_master_fs()

    def from_block_fs(self):
        return self.link.master_to_slave_fs()

    def on_sfd(self, m, lane, tag):
        if not tag or tag[0] != "dreq":
            return
        plane_fs = self.word_time_fs(m) + lane * LANE_FS
        arrival_fs = plane_fs + self.to_block_fs()
        self.requests[tag[1]] = dict(t3=self.tod(plane_fs), arrival_fs=arrival_fs,
                                     correction=self.corrections.get(tag[1], self.req_correction))

    def on_message(self, msg, sfd_fs, frame):
        self.messages.append((sfd_fs, msg))
        if msg.msg_type == ptp.SYNC:
            self.syncs[msg.sequence_id] = dict(sfd_fs=sfd_fs, msg=msg)
        elif msg.msg_type == ptp.FOLLOW_UP:
            sync = self.syncs.get(msg.sequence_id)
            self.follow_ups.append(dict(msg=msg, sync=sync))
            if sync is not None:
                self.want_request = (self.next_word or 0) + self.delay_req_gap
        elif msg.msg_type == ptp.ANNOUNCE:
            self.announces.append(msg)
        elif msg.msg_type == ptp.DELAY_RESP:
            self.responses.append(dict(msg=msg, request=self.requests.get(msg.sequence_id)))
