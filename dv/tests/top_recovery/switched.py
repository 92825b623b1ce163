"""Two model masters on one time scale behind a switch on one port of the block."""

from sqmodel import ptp
from sqmodel.link import CYCLE_FS, FS_PER_NS, LANE_FS, MasterEnd

SYNC, FOLLOW_UP = "sync", "follow_up"


class SwitchedMasters(MasterEnd):
    """Master A (this end's own schedule and identity) and master B on the same line.

    Both take their time from the same epoch and sit at the same end of the fiber, so
    they agree on every t1 and t4. Each sends its Follow_Up `follow_up_words` after
    its own Sync. B's Sync is queued `other_lag_words` after A's and B's Announce half
    an announce interval after A's. Both answer every Delay_Req, A first.
    """

    def __init__(self, *args, other_identity, other_priority1=128, other_lag_words=20,
                 follow_up_words=60, **kwargs):
        super().__init__(*args, **kwargs)
        self.other_identity = other_identity
        self.other_priority1 = other_priority1
        self.other_lag_words = other_lag_words
        self.follow_up_words = follow_up_words
        self.other_mac = bytes.fromhex("001122334466")
        self.other_sync_seq = 0x4000
        self.other_announce_seq = 0
        self.other_next_sync = None
        self.other_next_announce = None
        self.other_syncs = {}
        # (SFD time, message kind, clockIdentity, sequenceId) of every Sync and Follow_Up
        self.line = []
        self._sfd_fs = 0

    def _header_of(self, identity, msg_type, seq, **extra):
        return ptp.Message(msg_type, seq, identity, port_number=1,
                           flags=ptp.FLAG_PTP_TIMESCALE | ptp.FLAG_UTC_OFFSET_VALID, **extra)

    def frame_of(self, msg):
        if msg.clock_identity != self.other_identity:
            return super().frame_of(msg)
        own = self.mac
        self.mac = self.other_mac
        try:
            return super().frame_of(msg)
        finally:
            self.mac = own

    def send(self, msg, tag=None, release_fs=None):
        if msg.msg_type == ptp.FOLLOW_UP and release_fs is None:
            release_fs = self._sfd_fs + self.follow_up_words * CYCLE_FS
            tag = (FOLLOW_UP, msg.clock_identity, msg.sequence_id)
        super().send(msg, tag, release_fs)

    # schedules
    def on_word(self, m):
        restart = self.running and self.next_announce is None
        super().on_word(m)
        if not self.running:
            return
        if restart:
            self.other_next_sync = self.next_sync + self.other_lag_words
            self.other_next_announce = self.next_announce + self.announce_interval // 2
        if self.other_next_sync is None:
            return
        if m >= self.other_next_announce:
            self.other_next_announce += self.announce_interval
            msg = self._header_of(self.other_identity, ptp.ANNOUNCE, self.other_announce_seq,
                                  log_interval=self.log_announce, timestamp=self._rough(m),
                                  announce=dict(utc_offset=self.utc_offset,
                                                gm_identity=self.other_identity,
                                                priority1=self.other_priority1))
            self.send(msg)
            self.other_announce_seq = (self.other_announce_seq + 1) & 0xFFFF
        if m >= self.other_next_sync:
            self.other_next_sync += self.sync_interval
            seq = self.other_sync_seq
            self.other_sync_seq = (self.other_sync_seq + 1) & 0xFFFF
            msg = self._header_of(self.other_identity, ptp.SYNC, seq,
                                  log_interval=self.log_sync, timestamp=self._rough(m))
            msg.flags |= ptp.FLAG_TWO_STEP
            self.send(msg, tag=("other_sync", seq))

    def on_sfd(self, m, lane, tag):
        self._sfd_fs = self.word_time_fs(m) + lane * LANE_FS
        if tag and tag[0] == "sync":
            self.line.append((self._sfd_fs, SYNC, self.clock_identity, tag[1]))
        elif tag and tag[0] == FOLLOW_UP:
            self.line.append((self._sfd_fs, FOLLOW_UP, tag[1], tag[2]))
        if not tag or tag[0] != "other_sync":
            super().on_sfd(m, lane, tag)
            return
        seq = tag[1]
        t1 = self.tod(self._sfd_fs)
        self.other_syncs[seq] = (self._sfd_fs, t1)
        self.line.append((self._sfd_fs, SYNC, self.other_identity, seq))
        msg = self._header_of(self.other_identity, ptp.FOLLOW_UP, seq, log_interval=self.log_sync,
                              timestamp=(t1.sec, t1.ns), correction=t1.frac)
        self.send(msg)

    def on_message(self, msg, sfd_fs, frame):
        super().on_message(msg, sfd_fs, frame)
        if msg.msg_type != ptp.DELAY_REQ:
            return
        _, _, arrival_fs, t4 = self.delay_reqs[-1]
        resp = self._header_of(self.other_identity, ptp.DELAY_RESP, msg.sequence_id,
                               log_interval=self.log_sync, timestamp=(t4.sec, t4.ns),
                               correction=msg.correction - t4.frac,
                               requesting_identity=msg.clock_identity,
                               requesting_port=msg.port_number)
        self.send(resp, release_fs=arrival_fs + (len(frame) + 12) * 8 * FS_PER_NS + CYCLE_FS)

    def interleaved(self):
        """Sync intervals whose frames left as A.Sync, B.Sync, A.Follow_Up, B.Follow_Up,
        and the number of A's Follow_Ups."""
        times = {(kind, identity, seq): t for t, kind, identity, seq in self.line}
        own = [(seq, t) for (kind, identity, seq), t in times.items()
               if kind == FOLLOW_UP and identity == self.clock_identity]
        other_syncs = sorted((t, seq) for (kind, identity, seq), t in times.items()
                             if kind == SYNC and identity == self.other_identity)
        good = 0
        for seq, a_follow in own:
            a_sync = times.get((SYNC, self.clock_identity, seq))
            between = [s for t, s in other_syncs if a_sync is not None and a_sync < t < a_follow]
            if len(between) != 1:
                continue
            b_follow = times.get((FOLLOW_UP, self.other_identity, between[0]))
            if b_follow is not None and b_follow > a_follow:
                good += 1
        return good, len(own)
