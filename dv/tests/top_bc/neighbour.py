"""Far end of a boundary clock port: a master that also takes the block's service as a slave."""

from sqmodel import ptp
from sqmodel.link import MasterEnd, LANE_FS


class Neighbour(MasterEnd):
    """Model master on one link that, while the block's port is MASTER, is its slave.

    It sends Sync, Follow_Up and Announce while `running`, answers the block's
    Delay_Req, and keeps every other message the block sends with its SFD time. It
    sends its own Delay_Req after each Follow_Up that follows its Sync and keeps the
    request for the Delay_Resp check. The link delays keep the naming of the block as slave,
    so the far end to block direction is master to slave in both roles.
    """

    def __init__(self, *args, delay_req_gap=256, req_correction=-3000, **kwargs):
        super().__init__(*args, **kwargs)
        self.delay_req_gap = delay_req_gap
        self.req_correction = req_correction
        self.messages = []
        self.req_seq = 0
        self.requests = {}
        self.want_request = None

    def dataset(self):
        """The Announce body this master sends, as the block parses it."""
        msg = self._header(ptp.ANNOUNCE, 0, announce=dict(dict(utc_offset=self.utc_offset,
                                                               gm_identity=self.clock_identity),
                                                          **self.announce_fields))
        return ptp.parse(msg.pack()).announce

    def on_word(self, m):
        super().on_word(m)
        if self.want_request is not None and m >= self.want_request:
            self.want_request = None
            seq = self.req_seq
            self.req_seq = (self.req_seq + 1) & 0xFFFF
            t = self.tod(self.word_time_fs(m))
            msg = ptp.Message(ptp.DELAY_REQ, seq, self.clock_identity, port_number=1,
                              timestamp=(t.sec, t.ns), log_interval=0x7F,
                              correction=self.req_correction)
            self.send(msg, tag=("dreq", seq))

    def on_sfd(self, m, lane, tag):
        if tag and tag[0] == "dreq":
            plane_fs = self.word_time_fs(m) + lane * LANE_FS
            self.requests[tag[1]] = dict(t3=self.tod(plane_fs), arrival_fs=plane_fs + self.to_block_fs(),
                                         correction=self.req_correction)
        else:
            super().on_sfd(m, lane, tag)

    def on_message(self, msg, sfd_fs, frame):
        if msg.msg_type == ptp.DELAY_REQ:
            super().on_message(msg, sfd_fs, frame)
            return
        self.messages.append((sfd_fs, msg))
        if msg.msg_type == ptp.FOLLOW_UP and any(
                m.msg_type == ptp.SYNC and m.sequence_id == msg.sequence_id
                for _, m in self.messages[-4:-1]):
            self.want_request = (self.next_word or 0) + self.delay_req_gap
