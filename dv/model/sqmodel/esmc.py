"""ESMC of ITU-T G.8264 with the QL codes of G.781 option I: PDUs, QL rules and the port unit."""

import struct
from dataclasses import dataclass, field, replace

from .mac import STATUS_CRC, STATUS_CODE, STATUS_RUNT, STATUS_LONG  # noqa: F401

SLOW_DST = bytes.fromhex("0180c2000002")
ETH_SLOW = 0x8809
SUBTYPE_OSSP = 0x0A
ITU_OUI = bytes.fromhex("0019a7")
ITU_SUBTYPE = 0x0001
VERSION = 1
EVENT_FLAG = 0x08
TLV_QL = 0x01
TLV_QL_LENGTH = 4
TLV_EXT = 0x02
TLV_EXT_LENGTH = 20
PDU_LENGTH = 60

# byte offsets
OFF_VERSION = 20
OFF_QL_TLV = 24
OFF_SSM = 27
OFF_EXT_TLV = 28
OFF_EXT_LAST = 47

QL_PRC = 0x2
QL_SSU_A = 0x4
QL_SSU_B = 0x8
QL_SEC = 0xB
QL_DNU = 0xF
QL_NAMES = {QL_PRC: "QL-PRC", QL_SSU_A: "QL-SSU-A", QL_SSU_B: "QL-SSU-B", QL_SEC: "QL-SEC",
            QL_DNU: "QL-DNU"}
RANK = {QL_PRC: 0, QL_SSU_A: 1, QL_SSU_B: 2, QL_SEC: 3, QL_DNU: 4}
RANK_DNU = 4

ESSM_EEEC = 0x22
ESSM_NONE = 0xFF

EVT_ESMC_TIMEOUT = 0x24
EVT_ESMC_QL_FALL = 0x25
EVT_ESMC_INELIGIBLE = 0x26

# sequencer stages, as in STATUS.STAGE
FREE_RUN, HELPER_ACQUIRE, MAIN_ACQUIRE, TIME_ACQUIRE, LOCKED, HOLDOVER = range(6)

MAX32 = 0xFFFF_FFFF
WTR_MAX = 0xFFFF


def ql_name(ql):
    return QL_NAMES.get(ql, f"QL {ql:#x}")


def rank(ql):
    """Rank of an SSM code, lower is better. Unlisted codes rank with QL-DNU."""
    return RANK.get(ql & 0xF, RANK_DNU)


def acceptable(ql, valid, min_ql):
    """A valid QL better than QL-DNU and not worse than the minimum."""
    return bool(valid) and rank(ql) < RANK_DNU and rank(ql) <= rank(min_ql)


# Extended QL TLV

@dataclass(frozen=True)
class ExtTlv:
    essm: int
    identity: int
    flags: int = 0
    eeec: int = 1
    eec: int = 0

    def forwarded(self):
        """The TLV one eEEC further down the chain."""
        return replace(self, eeec=min(self.eeec + 1, 255))

    def pack(self):
        return struct.pack(">BHBQBBB5s", TLV_EXT, TLV_EXT_LENGTH, self.essm, self.identity,
                           self.flags, self.eeec, self.eec, bytes(5))


def originated_tlv(tx_ql, identity):
    return ExtTlv(ESSM_EEEC if tx_ql == QL_SEC else ESSM_NONE, identity, 0, 1, 0)


def transmit_tlv(enabled, tx_ql, identity, forward=None):
    """Extended TLV of a port's PDU: None when off, forwarded or originated otherwise.

    `forward` is the locked port's received TLV while the block QL is that
    port's received QL (block_from_rx), else None. A port that sends QL-DNU
    always originates.
    """
    if not enabled:
        return None
    if forward is not None and tx_ql != QL_DNU:
        return forward.forwarded()
    return originated_tlv(tx_ql, identity)


# PDU build

def build_pdu(mac, ql, event=False, ext=None, *, dst=SLOW_DST, ethertype=ETH_SLOW,
              subtype=SUBTYPE_OSSP, oui=ITU_OUI, itu_subtype=ITU_SUBTYPE, version=VERSION,
              low_flags=0, reserved=0, ssm_high=0, ql_type=TLV_QL, ql_length=TLV_QL_LENGTH,
              ext_type=TLV_EXT, ext_length=TLV_EXT_LENGTH, after=b"", pad=True):
    """One PDU without FCS, 60 bytes with the defaults.

    The keyword arguments other than `mac`, `ql`, `event` and `ext` give the
    broken frames a receiver must refuse, and `after` is placed behind the TLVs.
    """
    frame = bytearray(dst + bytes(mac) + struct.pack(">HB", ethertype, subtype) + oui)
    frame += struct.pack(">HB", itu_subtype, (version << 4) | (EVENT_FLAG if event else 0)
                         | (low_flags & 0x7))
    frame += reserved.to_bytes(3, "big")
    frame += struct.pack(">BHB", ql_type, ql_length, ((ssm_high & 0xF) << 4) | (ql & 0xF))
    if ext is not None:
        body = bytearray(ext.pack())
        body[0] = ext_type
        struct.pack_into(">H", body, 1, ext_length)
        frame += body
    frame += after
    if pad and len(frame) < PDU_LENGTH:
        frame += bytes(PDU_LENGTH - len(frame))
    return bytes(frame)


def pdu_words(pdu):
    """The PDU as frame-bus words (data, keep), first byte in the low half."""
    return [(pdu[i] | (pdu[i + 1] << 8), 3) for i in range(0, len(pdu), 2)]


# PDU parse

@dataclass
class Parsed:
    """What the port parser makes of one frame.

    kind is "pdu" for an accepted PDU, "format" for a format error and "other"
    for every frame that is not slow protocol subtype 0x0A.
    """
    kind: str
    ql: int = 0
    event: bool = False
    ext: ExtTlv = None
    reason: str = ""

    @property
    def accepted(self):
        return self.kind == "pdu"


def is_ossp(data):
    return len(data) > 14 and data[12] == 0x88 and data[13] == 0x09 and data[14] == SUBTYPE_OSSP


def parse(data, status=0):
    """Judge a received frame, `data` without FCS as MAC RX delivers it, with its MAC status."""
    data = bytes(data)
    if not is_ossp(data):
        return Parsed("other")

    def error(reason):
        return Parsed("format", reason=reason)
    if status:
        return error(f"MAC status {status:#x}")
    if data[0:6] != SLOW_DST:
        return error("destination")
    if len(data) <= OFF_SSM:
        return error(f"{len(data)} bytes, no SSM code")
    if data[15:18] != ITU_OUI:
        return error("OUI")
    if struct.unpack_from(">H", data, 18)[0] != ITU_SUBTYPE:
        return error("ITU subtype")
    if data[OFF_VERSION] >> 4 != VERSION:
        return error("version")
    if data[OFF_QL_TLV] != TLV_QL or struct.unpack_from(">H", data, 25)[0] != TLV_QL_LENGTH:
        return error("QL TLV")
    ext = None
    if len(data) > OFF_EXT_LAST and data[OFF_EXT_TLV] == TLV_EXT and \
            struct.unpack_from(">H", data, 29)[0] == TLV_EXT_LENGTH:
        essm, identity, flags, eeec, eec = struct.unpack_from(">BQBBB", data, 31)
        ext = ExtTlv(essm, identity, flags, eeec, eec)
    return Parsed("pdu", ql=data[OFF_SSM] & 0xF, event=bool(data[OFF_VERSION] & EVENT_FLAG),
                  ext=ext)


def host_gets(parsed, rx_enable, status, length_ok=True):
    """Whether a received frame reaches the host RX stream."""
    consumed = rx_enable and parsed.accepted
    return not consumed and status == 0 and length_ok


# Block QL and transmit QL

def block_state(stage, freq_mem_valid, rx_enable, rx_valid, rx_ql, eligible=True,
                locked_ql=QL_SEC, holdover_ql=QL_SEC, free_run_ql=QL_SEC, qualify=False):
    """(block_ql, block_from_rx) of the fault manager.

    `rx_enable`, `rx_valid`, `rx_ql`, `qualify` and `eligible` belong to the
    locked port (ref_port), the eligibility judged from that same received QL.
    A locked port that is not eligible is about to take the sequencer out of
    LOCKED, and one with RX_ENABLE set whose QL has failed gives no known
    quality, so both give the holdover QL. The locked QL is for a port with
    RX_ENABLE and QUALIFY clear. A qualified port with RX_ENABLE clear is
    eligible only in the cycle before its eligibility follows the clear, and
    gives the holdover QL.
    """
    if stage == LOCKED and eligible:
        if rx_enable and rx_valid:
            return rx_ql, True
        if not rx_enable and not qualify:
            return locked_ql, False
        return holdover_ql, False
    if stage == LOCKED or stage == HOLDOVER or (
            stage in (HELPER_ACQUIRE, MAIN_ACQUIRE, TIME_ACQUIRE) and freq_mem_valid):
        return holdover_ql, False
    return free_run_ql, False


def block_ql(*args, **kwargs):
    return block_state(*args, **kwargs)[0]


def transmit_ql(is_recovery, block):
    return QL_DNU if is_recovery else block


def event_data(new_ql, new_valid, old_ql, old_valid, new_eligible, old_eligible):
    return ((new_ql & 0xF) | (int(bool(new_valid)) << 4) | ((old_ql & 0xF) << 8)
            | (int(bool(old_valid)) << 12) | (int(bool(new_eligible)) << 16)
            | (int(bool(old_eligible)) << 17))


def event_fields(data):
    return dict(new_ql=data & 0xF, new_valid=(data >> 4) & 1, old_ql=(data >> 8) & 0xF,
                old_valid=(data >> 12) & 1, new_eligible=(data >> 16) & 1,
                old_eligible=(data >> 17) & 1)


# One port

@dataclass
class EsmcConfig:
    """ESMC configuration in force, register reset values by default."""
    tx_enable: bool = False
    rx_enable: bool = False
    qualify: bool = False
    ext_enable: bool = False
    mac: bytes = bytes.fromhex("020000000001")
    clock_identity: int = 0x020000FFFE000001
    interval: int = 1
    timeout: int = 5
    wait_to_restore: int = 0
    min_ql: int = QL_SEC
    locked_ql: int = QL_SEC
    holdover_ql: int = QL_SEC
    free_run_ql: int = QL_SEC


@dataclass
class SentPdu:
    """A PDU from the builder's snapshot.

    `accepted` is the time the builder took the request and `time` the time MAC
    TX took the first word, which also gives `period_index`.
    """
    pdu: bytes
    ql: int
    event: bool
    ext: ExtTlv
    period_index: int = None
    time: object = None
    accepted: object = None


@dataclass
class EsmcEvent:
    code: int
    port: int
    data: int
    time: object = None


class EsmcPort:
    """Transaction model of sq_esmc: one call per link change, PPS tick, frame or PDU step.

    A PDU goes through three steps. `pending()` gives the PDU the builder would
    take now (None when the port has nothing to send, the rate limit holds it
    or a PDU is already on its way). `accept()` is the builder taking the
    request, which fixes every field of the PDU. `first_word()` is MAC TX
    taking the first word, where the PDU is counted, the rate limit charged,
    the information timer restarted and its QL becomes the QL of the last PDU.
    `sent()` takes both steps at once.

    When the calls carry times, the calls of one cycle come in this order:
    configuration, link, recovery and block inputs, then the PPS tick, then the
    frame decision (`receive`), then the PDU steps. The transmit QL and the
    forwarded TLV then pass one register, so a request in the cycle of a
    recovery or block input still sees both as they were before it. Without
    times the builder's hold after a tick is not modelled, and recovery and
    block inputs reach the builder at once.

    ESMC_INELIGIBLE follows the recovery input of the cycle before the
    eligibility falls. That is the cycle after the call that changes the
    received QL (link, sync, RX_ENABLE, timeout or PDU), and the cycle of a
    MIN_QL or QUALIFY change. With times, a `set_recovery` up to that cycle
    still adds or removes the event. Without times the recovery input at the
    call decides.
    """

    LIMIT = 10
    # a commit at a tick reaches the transmit QL two cycles after the other fields
    TICK_HOLD = 3

    def __init__(self, port=0, config=None, pps_period_ns=0):
        self.port = port
        self.cfg = config or EsmcConfig()
        # with a period, times are clk_ref cycles and a tick counts only half a
        # period after the last counted one, so a jump of the time of day is no tick
        self.pps_period_ns = pps_period_ns
        self.counted_tick = None
        self.link_up = False
        self.rx_sync = False
        self.rx_ql = 0
        self.rx_valid = False
        self.rx_ext = None
        self.rx_timer = 0
        self.wtr_count = 0
        self.is_recovery = False
        self.block_ql = QL_SEC
        self.forward = None
        self.last_ql = None
        self.info_timer = 0
        self.info_due = False
        self.period_count = 0
        self.period_index = 0
        # a link drop or TX_ENABLE clear starts a new session of the transmit side
        self.session = 0
        self.in_flight = None
        self.tick_time = None
        self.counters = dict(tx_info=0, tx_event=0, rx=0, format_err=0, timeout=0)
        self.events = []
        self.ql_changes = 0
        self.sent_pdus = []
        # last fall of eligibility with times: (cycle judged, data, time, its INELIGIBLE)
        self._fall = None
        self.eligible = self._eligibility()
        self._before_tick = None
        self._tick_timeout = None
        self._accept_time = None
        self._first_word_time = None
        # transmit QL and forwarded TLV in the register before an input of that cycle
        self._tx_before = None

    # status
    @property
    def tx_ql(self):
        return transmit_ql(self.is_recovery, self.block_ql)

    @property
    def acceptable(self):
        return acceptable(self.rx_ql, self.rx_valid, self.cfg.min_ql)

    @property
    def rx_ext_valid(self):
        return self.rx_valid and self.rx_ext is not None

    @property
    def receives(self):
        """RX_ENABLE set and the QL valid, what the fault manager takes for the block QL."""
        return self.cfg.rx_enable and self.rx_valid

    def _eligibility(self):
        if not self.cfg.qualify:
            return True
        return self.acceptable and self.wtr_count >= self.cfg.wait_to_restore

    def _snapshot(self):
        return (self.rx_ql, self.rx_valid, self.eligible)

    def _settle(self, before, time=None, timeout=False, fall_check=False):
        """Eligibility after a change, and the events and status changes it makes."""
        old_ql, old_valid, old_eligible = before
        old_acceptable = acceptable(old_ql, old_valid, self.cfg.min_ql)
        if not self.acceptable:
            self.wtr_count = 0
        self.eligible = self._eligibility()
        data = event_data(self.rx_ql, self.rx_valid, old_ql, old_valid, self.eligible,
                          old_eligible)
        if timeout:
            self._event(EVT_ESMC_TIMEOUT, data, time)
        if fall_check and self.cfg.qualify and old_acceptable and not self.acceptable:
            self._event(EVT_ESMC_QL_FALL, data, time)
        fell = old_eligible and not self.eligible
        event = None
        if fell and self.is_recovery:
            event = self._event(EVT_ESMC_INELIGIBLE, data, time)
        if fell and time is not None:
            # the unit takes is_recovery in the cycle before the eligibility falls, which
            # is one cycle after this call when the received QL itself changed
            judged = time + int((self.rx_ql, self.rx_valid) != (old_ql, old_valid))
            self._fall = (judged, data, time, event)
        if self._snapshot() != before:
            self.ql_changes += 1

    def _event(self, code, data, time):
        event = EsmcEvent(code, self.port, data, time)
        self.events.append(event)
        return event

    def _judge_fall(self, time):
        """A recovery input up to the cycle a fall is judged in decides its ESMC_INELIGIBLE."""
        if self._fall is None or time is None or time > self._fall[0]:
            return
        judged, data, fall_time, event = self._fall
        if self.is_recovery and event is None:
            event = self._event(EVT_ESMC_INELIGIBLE, data, fall_time)
        elif not self.is_recovery and event is not None:
            self.events = [e for e in self.events if e is not event]
            event = None
        self._fall = (judged, data, fall_time, event)

    def _count(self, name):
        self.counters[name] = min(MAX32, self.counters[name] + 1)

    def _input(self):
        # any input after the tick of a cycle ends the chance to take that tick back
        self._before_tick = None

    def clear_counters(self):
        self._input()
        for name in self.counters:
            self.counters[name] = 0

    # inputs
    def set_config(self, time=None, **changes):
        """A commit of the ESMC registers."""
        self._input()
        before = self._snapshot()
        was_tx = self.cfg.tx_enable
        self.cfg = replace(self.cfg, **changes)
        if not self.cfg.rx_enable:
            self._fail()
        if self.cfg.tx_enable and not was_tx and self.link_up:
            self._start_tx()
        if not self.cfg.tx_enable:
            self.info_due = False
            self.last_ql = None
            if was_tx:
                self.session += 1
        self._settle(before, time)

    def set_link(self, up, sync=None, time=None):
        """PCS status. The QL fails while the link is down or out of sync."""
        self._input()
        before = self._snapshot()
        sync = up if sync is None else sync
        rising = up and not self.link_up
        falling = self.link_up and not up
        self.link_up = up
        self.rx_sync = sync
        if not (up and sync):
            self._fail()
        if not up:
            self.info_due = False
            self.last_ql = None
            if falling:
                self.session += 1
        elif rising and self.cfg.tx_enable:
            self._start_tx()
        self._settle(before, time)

    def set_recovery(self, is_recovery, time=None):
        self._input()
        self._tx_input(time)
        before = self._snapshot()
        self.is_recovery = is_recovery
        self._judge_fall(time)
        self._settle(before, time)

    def set_block(self, block, forward=None, time=None):
        """block_ql and the forwarded TLV, which reach the port in the same cycle."""
        self._input()
        self._tx_input(time)
        self.block_ql = block
        self.forward = forward

    def _tx_input(self, time):
        if time is None:
            self._tx_before = None
        elif self._tx_before is None or self._tx_before[0] != time:
            self._tx_before = (time, self.tx_ql, self.forward)

    def tx_register(self, time=None):
        """(transmit QL, forwarded TLV) that the builder takes at `time`, a pair of one cycle."""
        if time is not None and self._tx_before is not None and self._tx_before[0] == time:
            return self._tx_before[1], self._tx_before[2]
        return self.tx_ql, self.forward

    def _start_tx(self):
        self.info_due = True
        self.info_timer = 0
        self.last_ql = None

    def _fail(self):
        self.rx_valid = False
        self.rx_ext = None
        self.rx_timer = 0

    def _state(self):
        state = dict(self.__dict__)
        state["counters"] = dict(self.counters)
        state["events"] = list(self.events)
        state["sent_pdus"] = list(self.sent_pdus)
        return state

    def pps(self, time=None):
        """A PPS tick, given before the frame decision and the PDU steps of its cycle."""
        if time is not None and time in (self._accept_time, self._first_word_time):
            raise AssertionError(f"the tick of time {time} comes after a frame decision or a "
                                 f"first word of the same cycle")
        self._input()
        self.tick_time = time
        if not self.counts(time):
            return
        state = self._state()
        self._tick(time, count_rx=True)
        if time is not None:
            self._before_tick = (time, state)

    def counts(self, time):
        """Whether a tick at `time` counts for the timers and the rate-limit period."""
        if not self.pps_period_ns or time is None or self.counted_tick is None:
            return True
        return time - self.counted_tick >= self.pps_period_ns // 32

    def _tick(self, time, count_rx):
        before = self._snapshot()
        self.tick_time = time
        self.counted_tick = time
        self.period_count = 0
        self.period_index += 1
        timeout = False
        if self.rx_valid and count_rx:
            self.rx_timer += 1
            if self.rx_timer >= max(1, self.cfg.timeout):
                self._fail()
                self._count("timeout")
                timeout = True
        self._tick_timeout = time if timeout else None
        if self.acceptable:
            self.wtr_count = min(WTR_MAX, self.wtr_count + 1)
        if self.cfg.tx_enable and self.link_up:
            self.info_timer += 1
            if self.info_timer >= max(1, self.cfg.interval):
                self.info_due = True
        self._settle(before, time, timeout=timeout)

    def _take_back_tick(self, time):
        """An accepted PDU in the cycle of a tick: the tick does not count toward the timeout."""
        if self._before_tick is not None and self._before_tick[0] == time:
            state = self._before_tick[1]
            self.__dict__.clear()
            self.__dict__.update(state)
            self._tick(time, count_rx=False)
        elif self._tick_timeout is not None and self._tick_timeout == time:
            raise AssertionError(f"an accepted PDU at time {time} must follow the tick of its "
                                 f"cycle at once, to take back the timeout of that tick")
        self._before_tick = None

    def receive(self, data, status=0, time=None):
        """One received frame. Returns the parser's verdict, or None with RX_ENABLE clear."""
        if not self.cfg.rx_enable:
            self._input()
            return None
        parsed = parse(data, status)
        if parsed.accepted and time is not None:
            self._take_back_tick(time)
        self._input()
        if parsed.kind == "format":
            self._count("format_err")
        elif parsed.accepted:
            self._count("rx")
            self._accept_time = time
            before = self._snapshot()
            if self.link_up and self.rx_sync:
                self.rx_ql = parsed.ql
                self.rx_valid = True
                self.rx_ext = parsed.ext
                self.rx_timer = 0
            self._settle(before, time, fall_check=True)
        return parsed

    def host_gets(self, data, status=0, length_ok=True):
        parsed = parse(data, status)
        return host_gets(parsed, self.cfg.rx_enable, status, length_ok)

    # transmit
    def event_due(self, time=None):
        ql = self.tx_register(time)[0]
        return self.last_ql is not None and ql != self.last_ql

    def wants(self, time=None):
        return self.cfg.tx_enable and self.link_up and (self.info_due or self.event_due(time))

    def allowed(self, time=None):
        if self.period_count < self.LIMIT - 1:
            return True
        return self.period_count == self.LIMIT - 1 and self.event_due(time) and \
            self.tx_register(time)[0] == QL_DNU

    def tick_hold(self, time):
        """The builder takes no request in the cycle of a tick and the two after it."""
        return time is not None and self.tick_time is not None and \
            0 <= time - self.tick_time < self.TICK_HOLD

    def _request(self, time=None):
        """The builder's snapshot of the request it would take now, or None."""
        if self.in_flight is not None or not (self.wants(time) and self.allowed(time)):
            return None
        if self.tick_hold(time):
            return None
        ql, forward = self.tx_register(time)
        event = self.event_due(time)
        ext = transmit_tlv(self.cfg.ext_enable, ql, self.cfg.clock_identity, forward)
        return SentPdu(build_pdu(self.cfg.mac, ql, event, ext), ql, event, ext, accepted=time)

    def pending(self, time=None):
        """The PDU the builder would take now, or None."""
        record = self._request(time)
        return None if record is None else record.pdu

    def accept(self, time=None):
        """The builder takes the pending request, with every field as it is now."""
        self._input()
        record = self._request(time)
        if record is None:
            raise AssertionError("the builder may take no request now")
        self.in_flight = (record, self.session)
        return record

    def first_word(self, time=None):
        """MAC TX takes the first word of the accepted PDU.

        A PDU accepted before a link drop or a TX_ENABLE clear is counted and
        charged, but it is not the last PDU of the new session, so it neither
        stands for the first PDU after the link comes up nor restarts the
        information timer.
        """
        self._input()
        if self.in_flight is None:
            raise AssertionError("no accepted PDU waits for its first word")
        record, session = self.in_flight
        self.in_flight = None
        self._count("tx_event" if record.event else "tx_info")
        self.period_count += 1
        record.period_index = self.period_index
        record.time = time
        if session == self.session:
            self.last_ql = record.ql
            self.info_timer = 0
            self.info_due = False
        self._first_word_time = time
        self.sent_pdus.append(record)
        return record

    def sent(self, time=None):
        """Acceptance (unless a PDU already waits for its first word) and first word at once."""
        if self.in_flight is None:
            self.accept(time)
        return self.first_word(time)

    def drain(self, time=None, limit=64):
        """Send every PDU the port may send now, as a MAC with nothing else to send would."""
        out = []
        if self.in_flight is not None:
            out.append(self.first_word(time))
        while self.pending(time) is not None and len(out) < limit:
            out.append(self.sent(time))
        return out


@dataclass
class EsmcBlock:
    """The block level: block QL from the sequencer, recovery port and forwarded TLV.

    `ref_port` is the port the sequencer locked on. In LOCKED it is the
    recovery port, except in the cycles between a change of recovery port and
    the sequencer leaving LOCKED, and the block QL and the forwarded TLV come
    from it.
    """
    ports: list = field(default_factory=list)
    stage: int = FREE_RUN
    freq_mem_valid: bool = False
    recovery_valid: bool = False
    recovery_port: int = 0
    ref_port: int = 0
    locked_ql: int = QL_SEC
    holdover_ql: int = QL_SEC
    free_run_ql: int = QL_SEC

    def recovery(self):
        if not self.recovery_valid or self.recovery_port >= len(self.ports):
            return None
        return self.ports[self.recovery_port]

    def locked(self):
        """The locked port while LOCKED, else None."""
        if self.stage != LOCKED or self.ref_port >= len(self.ports):
            return None
        return self.ports[self.ref_port]

    def block_state(self):
        """(block QL, block_from_rx) from the locked port and the sequencer."""
        port = self.locked()
        if port is None:
            return block_state(self.stage, self.freq_mem_valid, False, False, 0, True,
                               self.locked_ql, self.holdover_ql, self.free_run_ql)
        return block_state(self.stage, self.freq_mem_valid, port.cfg.rx_enable, port.rx_valid,
                           port.rx_ql, port.eligible, self.locked_ql, self.holdover_ql,
                           self.free_run_ql, port.cfg.qualify)

    def block_ql(self):
        return self.block_state()[0]

    def forward(self):
        """The locked port's received TLV while the block QL is its received QL, else None."""
        _, from_rx = self.block_state()
        port = self.locked()
        if from_rx and port.rx_ext_valid:
            return port.rx_ext
        return None

    def update(self, time=None):
        """Push the block state to every port, after any change of its inputs."""
        block, forward = self.block_ql(), self.forward()
        for n, port in enumerate(self.ports):
            port.set_block(block, forward, time)
            is_recovery = self.recovery_valid and self.recovery_port == n
            if port.is_recovery != is_recovery:
                port.set_recovery(is_recovery, time)
        return block


# Link partner

@dataclass
class ReceivedPdu:
    """A PDU from the block, with its times on the line (fs) and what the parser reads."""
    start_fs: int
    sfd_fs: int
    frame: bytes
    parsed: Parsed


class EsmcPartner:
    """ESMC side of a model link partner.

    It sends an information PDU with `ql` every `interval_words` words while
    `running`, and any frame queued with `send_now` or `send_at`. Every slow
    protocol frame of subtype 0x0A from the block lands in `received`.
    """

    def __init__(self, ql=QL_PRC, ext=None, mac=bytes.fromhex("001122334455"),
                 interval_words=4000, running=True):
        self.ql = ql
        self.ext = ext
        self.mac = mac
        self.interval_words = interval_words
        self.running = running
        self.next_word = None
        self.queue = []
        self.sent = []
        self.sfds = {}
        self.numbered = 0
        self.received = []
        self.far = None

    def attach(self, far):
        self.far = far
        far.esmc = self
        return self

    def pdu(self, event=False, ql=None):
        return build_pdu(self.mac, self.ql if ql is None else ql, event, self.ext)

    def restart(self, delay_words=0):
        """Information timer from now, the first PDU after `delay_words` words."""
        self.next_word = None if delay_words == 0 else -delay_words

    def send_now(self, frame, corrupt=False, then_ql=None):
        """Queue one frame (without FCS); `corrupt` flips the FCS. Returns its number."""
        return self.send_at(None, frame, corrupt, then_ql)

    def send_at(self, word, frame, corrupt=False, then_ql=None):
        """Queue one frame for word `word`. Frames shorter than 60 bytes are not padded.

        With `then_ql` the partner takes that QL when the frame leaves and restarts
        its information timer, as after an event PDU.
        """
        self.queue.append((word, frame, corrupt, then_ql, self.numbered))
        self.numbered += 1
        return self.numbered - 1

    def set_ql(self, ql):
        """Change the QL and send an event PDU at once, as a G.8264 clock does."""
        return self.send_now(self.pdu(event=True, ql=ql), then_ql=ql)

    def last_sent(self):
        return self.sent[-1]["number"] if self.sent else None

    def on_word(self, m):
        if self.next_word is None:
            self.next_word = m
        elif self.next_word < 0:
            self.next_word = m - self.next_word
        keep = []
        for entry in self.queue:
            if entry[0] is None or entry[0] <= m:
                self._send(m, *entry[1:])
            else:
                keep.append(entry)
        self.queue = keep
        if self.running and m >= self.next_word:
            self.next_word = m + self.interval_words
            self._send(m, self.pdu(), False, None, self.numbered)
            self.numbered += 1

    def _send(self, m, frame, corrupt, then_ql, number):
        from .eth import fcs
        data = frame + fcs(frame)
        if corrupt:
            data = data[:-1] + bytes([data[-1] ^ 0xFF])
        self.far.tx.queue(data, ("esmc", number))
        self.sent.append(dict(number=number, word=m, frame=frame, corrupt=corrupt))
        if then_ql is not None:
            self.ql = then_ql
            self.next_word = m + self.interval_words

    def on_sfd(self, m, lane, tag):
        """SFD of our frame number tag[1] at our TX plane, in fs."""
        self.sfds[tag[1]] = self.far.word_time_fs(m) + lane * 8_000_000

    def on_pdu(self, frame, sfd_fs, start_fs):
        self.received.append(ReceivedPdu(start_fs, sfd_fs, bytes(frame), parse(frame)))
