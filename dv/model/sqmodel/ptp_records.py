"""Cycle model of the Sync records on the slave side of one frame engine port."""

from collections import Counter
from dataclasses import dataclass

from . import ptp
from .timefmt import NS_PER_SEC

UNCALIBRATED = 8
SLAVE = 9
TRACKING = (UNCALIBRATED, SLAVE)
OTHER_RECORDS = 4
MASK16 = 0xFFFF
MASK64 = (1 << 64) - 1


@dataclass
class Record:
    source: int
    sequence_id: int
    cycle: int
    interval: int
    ts: int = 0
    epoch: int = 0
    ts_valid: int = 0
    correction: int = 0

    @property
    def last_cycle(self):
        """The last cycle in which a Follow_Up still completes this record."""
        return self.cycle + self.interval + 1

    def open_at(self, cycle):
        return cycle <= self.last_cycle


@dataclass
class Report:
    cycle: int
    kind: str
    value: object


class SyncRecords:
    """One port's Sync records, stepped once per clk_ref cycle.

    Reports carry the cycle of their message or of the end of the window, and
    the testbench allows for the design's latency. A few timing details are
    left open by the description, so a stimulus that lands on one of them is
    noted in `unclear` instead of being decided. `margin` is how close, in
    cycles, a message may come to the end of a window or to a change of the
    inputs before it counts as such. A change of cfg_sync_interval while a
    record is open is noted as well, because the model replaces the oldest
    Sync, which is the record whose window ends first only while the interval
    stays the same. The slave-side test ptp_slave_ties checks that case.
    """

    def __init__(self, margin=3, others=OTHER_RECORDS):
        self.margin = margin
        self.others_size = others
        self.parent_record = None
        self.others = []
        self.expired = []
        self.previous = None
        self.judgement_open = False
        self.reports = []
        self.unclear = []
        self.tally = Counter()
        self.inputs = None
        self.last_change = None
        self.last_message = None

    # queries for a testbench

    def of(self, kind):
        return [r for r in self.reports if r.kind == kind]

    def count(self, kind):
        return sum(1 for r in self.reports if r.kind == kind)

    def open_records(self, cycle):
        """Every record still waiting for its Follow_Up, the parent record first."""
        out = [self.parent_record] if self.parent_record else []
        return out + [r for r in self.others if r.open_at(cycle)]

    def settled(self, cycle, sources=None):
        """No record of these sources (every source by default) is open or near its end."""
        late = self.open_records(cycle) + [r for r in self.expired
                                           if cycle <= r.last_cycle + self.margin]
        return not [r for r in late if sources is None or r.source in sources]

    # one cycle

    def step(self, cycle, state, parent, interval, message=None, ts=0, epoch=0, ts_valid=1):
        """Advance to `cycle` with the inputs of that cycle and the message released in it."""
        self._inputs(cycle, state, parent, interval)
        if self.previous is not None and (state not in TRACKING or parent != self.previous[0]):
            self.previous = None
            self.judgement_open = False
        if message is not None:
            self._message(cycle, state, parent, interval, message, ts, epoch, ts_valid)
        self._timeouts(cycle)

    def _inputs(self, cycle, state, parent, interval):
        now = (state, parent, interval)
        before = self.inputs
        self.inputs = now
        if before is None or before == now:
            return
        self.last_change = cycle
        if self.last_message is not None and cycle - self.last_message <= self.margin:
            self._unclear(cycle, "state, parent or interval changed next to a message")
        if before[2] != interval and not self.settled(cycle):
            self._unclear(cycle, "cfg_sync_interval changed while a record was open")
        if self.parent_record is not None:
            self._unclear(cycle, "state or parent changed while the parent record was open")
        tracked = {p for s, p, _ in (before, now) if s in TRACKING}
        if tracked and not self.settled(cycle, tracked):
            self._unclear(cycle, "parent changed while a record of the old or new parent was open")

        # Whether UNCALIBRATED to SLAVE counts as entering SLAVE for the gap
        # check is not stated, so the next parent Sync must not be a gap.
        if {before[0], state} == set(TRACKING) and before[1] == parent:
            self.judgement_open = self.previous is not None

    def _unclear(self, cycle, why):
        self.unclear.append((cycle, why))

    def _report(self, cycle, kind, value):
        self.reports.append(Report(cycle, kind, value))

    def _message(self, cycle, state, parent, interval, message, ts, epoch, ts_valid):
        self.last_message = cycle
        if self.last_change is not None and cycle - self.last_change <= self.margin:
            self._unclear(cycle, "message next to a change of state, parent or interval")
        self._expire(cycle)
        if message.msg_type == ptp.SYNC:
            self._sync(cycle, state, parent, interval, message, ts, epoch, ts_valid)
        elif message.msg_type == ptp.FOLLOW_UP:
            self._follow_up(cycle, state, parent, message)

    def _sync(self, cycle, state, parent, interval, message, ts, epoch, ts_valid):
        source = message.source
        sequence_id = message.sequence_id
        self._report(cycle, "seen", source)
        record = Record(source, sequence_id, cycle, interval, ts, epoch, ts_valid,
                        message.correction)
        if state in TRACKING and source == parent:
            self._parent_sync(cycle, record)
            return

        # own open record, else a free one, else the oldest Sync's
        mine = [r for r in self.others if r.source == source]
        if mine:
            self.others.remove(mine[0])
        elif len(self.others) == self.others_size:
            self.others.remove(min(self.others, key=lambda r: r.cycle))
            self.tally["replaced"] += 1
        self.others.append(record)

    def _parent_sync(self, cycle, record):
        waiting = self.parent_record
        if waiting is not None:
            if abs(cycle - waiting.last_cycle) <= self.margin:
                self._unclear(cycle, "parent Sync next to the end of the parent record's window")
            self._report(cycle, "followup_lost", waiting.sequence_id)

        if self.previous is not None:
            expected = (self.previous[1] + 1) & MASK16
            if record.sequence_id != expected:
                if self.judgement_open:
                    self._unclear(cycle, "gap right after UNCALIBRATED and SLAVE swapped")
                self._report(cycle, "seq_gap", (expected << 16) | record.sequence_id)
        self.previous = (record.source, record.sequence_id)
        self.judgement_open = False
        self.parent_record = record

    def _follow_up(self, cycle, state, parent, message):
        key = (message.source, message.sequence_id)
        if message.timestamp[1] >= NS_PER_SEC:
            self.tally["bad_ns"] += 1
            return
        waiting = self.parent_record
        if waiting is not None and (waiting.source, waiting.sequence_id) == key:
            self._near_end(cycle, waiting)
            self.parent_record = None
            self._report(cycle, "pair", waiting.source)
            if waiting.ts_valid and state in TRACKING and waiting.source == parent:
                sec, ns = message.timestamp
                self._report(cycle, "record", {
                    "kind": 0, "master_ts": (sec << 30) | ns, "slave_ts": waiting.ts,
                    "epoch": waiting.epoch,
                    "correction": (waiting.correction + message.correction) & MASK64})
            return
        for record in self.others:
            if (record.source, record.sequence_id) == key:
                self._near_end(cycle, record)
                self.others.remove(record)
                self._report(cycle, "pair", record.source)
                return
        for record in self.expired:
            if (record.source, record.sequence_id) == key:
                self._near_end(cycle, record)

    def _near_end(self, cycle, record):
        if abs(cycle - record.last_cycle) <= self.margin:
            self._unclear(cycle, "Follow_Up next to the end of its Sync's window")

    def _expire(self, cycle):
        for record in [r for r in self.others if not r.open_at(cycle)]:
            self.others.remove(record)
            self.expired.append(record)
        self.expired = [r for r in self.expired if cycle <= r.last_cycle + self.margin + 1]

    def _timeouts(self, cycle):
        waiting = self.parent_record
        if waiting is not None and cycle >= waiting.last_cycle:
            self._report(waiting.last_cycle, "followup_lost", waiting.sequence_id)
            self.parent_record = None
            self.expired.append(waiting)
        self._expire(cycle + 1)
