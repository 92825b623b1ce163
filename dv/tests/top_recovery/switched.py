"""Model masters on one time scale behind a switch on one port of the block."""

from sqmodel import ptp
from sqmodel.link import CYCLE_FS, FS_PER_NS, LANE_FS, MasterEnd

SYNC, FOLLOW_UP = "sync", "follow_up"


class OtherMaster:
    """One master behind the switch besides A, with its own identity and schedule.

    Its Sync is queued `sync_offset` words after each Sync slot of A and its Announce
    `announce_offset` words after each Announce slot of A (half an announce interval
    when None). The slots keep running while `syncing` or `announcing` is off, so a
    master switched on again sends at its next slot. `priority1` is read for every
    Announce, and a new `sync_offset` takes effect at the next slot it gives.
    """

    def __init__(self, identity, mac, priority1=128, sync_offset=20, announce_offset=None,
                 sync_seq=0x4000, syncing=True, announcing=True):
        self.identity = identity
        self.mac = mac
        self.priority1 = priority1
        self.announce_offset = announce_offset
        self.syncing = syncing
        self.announcing = announcing
        self.sync_seq = sync_seq
        self.announce_seq = 0
        self.next_sync = None
        self.next_announce = None
        self._sync_offset = sync_offset
        # sequenceId to (SFD time, t1) of every Sync, and to (SFD time, priority1)
        # of every Announce
        self.syncs = {}
        self.announces = {}

    @property
    def sync_offset(self):
        return self._sync_offset

    @sync_offset.setter
    def sync_offset(self, words):
        self._sync_offset = words
        self.next_sync = None


class SwitchedMasters(MasterEnd):
    """Master A (this end's own schedule and identity) and the masters of `others`.

    All take their time from the same epoch and sit at the same end of the fiber, so
    they agree on every t1 and t4. Each sends its Follow_Up `follow_up_words` after
    its own Sync. Every master answers every Delay_Req, A first and the others one
    cycle apart in list order. `own_syncs` switches A's Syncs off and on while its
    Announces go on. The Delay_Resps of the masters in `holding` are kept back until
    `release_held` sends or drops them.
    """

    def __init__(self, *args, others=(), follow_up_words=60, **kwargs):
        super().__init__(*args, **kwargs)
        self.others = list(others)
        self.follow_up_words = follow_up_words
        self.own_syncs = True
        self._by_identity = {other.identity: other for other in self.others}
        self.holding = set()
        self.held = []
        # SFD time of every Delay_Resp sent late, by (clockIdentity, sequenceId)
        self.late_answers = {}
        # (SFD time, message kind, clockIdentity, sequenceId) of every Sync and Follow_Up
        self.line = []
        self._sfd_fs = 0

    def _header_of(self, identity, msg_type, seq, **extra):
        return ptp.Message(msg_type, seq, identity, port_number=1,
                           flags=ptp.FLAG_PTP_TIMESCALE | ptp.FLAG_UTC_OFFSET_VALID, **extra)

    def frame_of(self, msg):
        other = self._by_identity.get(msg.clock_identity)
        if other is None:
            return super().frame_of(msg)
        own = self.mac
        self.mac = other.mac
        try:
            return super().frame_of(msg)
        finally:
            self.mac = own

    def send(self, msg, tag=None, release_fs=None):
        if msg.msg_type == ptp.DELAY_RESP and msg.clock_identity in self.holding:
            self.held.append(msg)
            return
        if msg.msg_type == ptp.FOLLOW_UP and release_fs is None:
            release_fs = self._sfd_fs + self.follow_up_words * CYCLE_FS
            tag = (FOLLOW_UP, msg.clock_identity, msg.sequence_id)
        super().send(msg, tag, release_fs)

    def release_held(self, identity, drop=False):
        """Stop holding the Delay_Resps of `identity` and send the held ones now, or
        drop them. Returns their sequenceIds."""
        self.holding.discard(identity)
        mine = [msg for msg in self.held if msg.clock_identity == identity]
        self.held = [msg for msg in self.held if msg.clock_identity != identity]
        if not drop:
            for msg in mine:
                self.send(msg, tag=("late_answer", identity, msg.sequence_id))
        return [msg.sequence_id for msg in mine]

    # schedules
    def _next_slot(self, m, own_next, interval, offset):
        slot = own_next - interval + offset
        while slot <= m:
            slot += interval
        return slot

    def on_word(self, m):
        restart = self.running and self.next_announce is None
        # A's slot passes without a Sync, so its sequenceId does not move
        if self.running and not self.own_syncs and self.next_sync is not None \
                and m >= self.next_sync:
            self.next_sync += self.sync_interval
        super().on_word(m)
        if not self.running or self.next_sync is None:
            return
        for index, other in enumerate(self.others):
            if restart:
                other.next_sync = other.next_announce = None
            if other.next_announce is None:
                offset = other.announce_offset
                if offset is None:
                    offset = self.announce_interval // 2
                other.next_announce = self._next_slot(m, self.next_announce,
                                                      self.announce_interval, offset)
            if other.next_sync is None:
                other.next_sync = self._next_slot(m, self.next_sync, self.sync_interval,
                                                  other.sync_offset)
            if m >= other.next_announce:
                other.next_announce += self.announce_interval
                if other.announcing:
                    self._announce(m, index, other)
            if m >= other.next_sync:
                other.next_sync += self.sync_interval
                if other.syncing:
                    self._sync(m, index, other)

    def _announce(self, m, index, other):
        seq = other.announce_seq
        other.announce_seq = (seq + 1) & 0xFFFF
        msg = self._header_of(other.identity, ptp.ANNOUNCE, seq, log_interval=self.log_announce,
                              timestamp=self._rough(m),
                              announce=dict(utc_offset=self.utc_offset,
                                            gm_identity=other.identity,
                                            priority1=other.priority1))
        self.send(msg, tag=("other_announce", index, seq, other.priority1))

    def _sync(self, m, index, other):
        seq = other.sync_seq
        other.sync_seq = (seq + 1) & 0xFFFF
        msg = self._header_of(other.identity, ptp.SYNC, seq, log_interval=self.log_sync,
                              timestamp=self._rough(m))
        msg.flags |= ptp.FLAG_TWO_STEP
        self.send(msg, tag=("other_sync", index, seq))

    def on_sfd(self, m, lane, tag):
        self._sfd_fs = self.word_time_fs(m) + lane * LANE_FS
        kind = tag[0] if tag else None
        if kind == "sync":
            self.line.append((self._sfd_fs, SYNC, self.clock_identity, tag[1]))
        elif kind == FOLLOW_UP:
            self.line.append((self._sfd_fs, FOLLOW_UP, tag[1], tag[2]))
        if kind == "late_answer":
            self.late_answers[tag[1:]] = self._sfd_fs
            return
        if kind == "other_announce":
            _, index, seq, priority1 = tag
            self.others[index].announces[seq] = (self._sfd_fs, priority1)
            return
        if kind != "other_sync":
            super().on_sfd(m, lane, tag)
            return
        _, index, seq = tag
        other = self.others[index]
        t1 = self.tod(self._sfd_fs)
        other.syncs[seq] = (self._sfd_fs, t1)
        self.line.append((self._sfd_fs, SYNC, other.identity, seq))
        msg = self._header_of(other.identity, ptp.FOLLOW_UP, seq, log_interval=self.log_sync,
                              timestamp=(t1.sec, t1.ns), correction=t1.frac)
        self.send(msg)

    def on_message(self, msg, sfd_fs, frame):
        super().on_message(msg, sfd_fs, frame)
        if msg.msg_type != ptp.DELAY_REQ:
            return
        _, _, arrival_fs, t4 = self.delay_reqs[-1]
        for index, other in enumerate(self.others):
            resp = self._header_of(other.identity, ptp.DELAY_RESP, msg.sequence_id,
                                   log_interval=self.log_sync, timestamp=(t4.sec, t4.ns),
                                   correction=msg.correction - t4.frac,
                                   requesting_identity=msg.clock_identity,
                                   requesting_port=msg.port_number)
            self.send(resp, release_fs=arrival_fs + (len(frame) + 12) * 8 * FS_PER_NS
                      + (index + 1) * CYCLE_FS)

    # line order
    def order_after(self, identity, seq, span_fs):
        """(kind, clockIdentity) of the Syncs and Follow_Ups that left within span_fs
        from the Sync `seq` of `identity` on, in line order, or None if it never left."""
        start = next((t for t, kind, ident, s in self.line
                      if kind == SYNC and ident == identity and s == seq), None)
        if start is None:
            return None
        return [(kind, ident) for t, kind, ident, s in self.line if start <= t < start + span_fs]

    def interleaved(self, first=None, second=None):
        """Sync intervals whose frames left as first.Sync, second.Sync, first.Follow_Up,
        second.Follow_Up, and the number of first's Follow_Ups. The masters are A and
        the first of `others` unless given."""
        first = self.clock_identity if first is None else first
        second = self.others[0].identity if second is None else second
        times = {(kind, identity, seq): t for t, kind, identity, seq in self.line}
        own = [(seq, t) for (kind, identity, seq), t in times.items()
               if kind == FOLLOW_UP and identity == first]
        second_syncs = sorted((t, seq) for (kind, identity, seq), t in times.items()
                              if kind == SYNC and identity == second)
        good = 0
        for seq, first_follow in own:
            first_sync = times.get((SYNC, first, seq))
            between = [s for t, s in second_syncs
                       if first_sync is not None and first_sync < t < first_follow]
            if len(between) != 1:
                continue
            second_follow = times.get((FOLLOW_UP, second, between[0]))
            if second_follow is not None and second_follow > first_follow:
                good += 1
        return good, len(own)
