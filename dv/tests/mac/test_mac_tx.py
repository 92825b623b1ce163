"""MAC TX tests, on sq_mac_tx alone or inside sq_mac with the rx side in reset."""

import random
import sys
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))

from sqmodel import mac as model  # noqa: E402

TAGS = 8
PRIORITY = ("ptp", "esmc", "host")
ORDER = ("ptp", "esmc", "fwd", "host")


class Source:
    """One frame-bus source with its own frame list and idle gaps."""

    def __init__(self, name, rng, frames, gap_max, tagged=0.0, bubble=0.0):
        self.name = name
        self.rng = rng
        self.frames = list(frames)
        self.gap_max = gap_max
        self.tagged = tagged
        self.bubble = bubble
        self.frame = None
        self.index = 0
        self.gap = rng.randint(0, gap_max)
        self.tag = None
        self.bubble_at = None
        self.in_bubble = False

    def words(self):
        if self.frame.get("words") is None:
            self.frame["words"] = self.split(self.frame["payload"])
        return self.frame["words"]

    @staticmethod
    def split(data):
        return [(data[i] | ((data[i + 1] << 8) if i + 1 < len(data) else 0),
                 3 if i + 1 < len(data) else 1) for i in range(0, len(data), 2)]


class TxBench:
    def __init__(self, dut, seed, tod_start=None, trim=0):
        self.dut = dut
        self.rng = random.Random(seed)
        self.cycle = 0
        self.tod_now = tod_start if tod_start is not None else 7 * model.SUBNS_PER_SEC
        self.trim = trim
        self.epoch = 0
        self.tod_of = {}
        self.epoch_of = {}
        self.link_up = 1
        self.in_reset = False
        self.free_tags = list(range(TAGS))
        self.accepted = []
        self.completions = []
        self.wire_frames = []
        self.wire = None
        self.idle_octets = 0
        self.errors = []
        self.sources = {}
        self.host_waiting_at_start = []
        self.offered = {}
        self.fwd_selects = []
        self.select_pending = None

    def error(self, text):
        if len(self.errors) < 20:
            self.dut._log.error(text)
        self.errors.append(text)

    async def start(self):
        dut = self.dut
        for name in ["s_ptp_valid", "s_ptp_data", "s_ptp_first", "s_ptp_last", "s_ptp_keep",
                     "s_ptp_tag_valid", "s_ptp_tag", "s_esmc_valid", "s_esmc_data",
                     "s_esmc_first", "s_esmc_last", "s_esmc_keep", "s_host_valid", "s_host_data",
                     "s_host_first", "s_host_last", "s_host_keep", "s_fwd_valid", "s_fwd_data",
                     "s_fwd_first", "s_fwd_last", "s_fwd_keep", "cnt_clear"]:
            getattr(dut, name).value = 0
        dut.link_up.value = 1
        dut.tod.value = 0
        dut.tod_epoch.value = 0
        if hasattr(dut, "clk_ref"):
            self.clk, self.rst = dut.clk_ref, dut.rst_ref
            dut.rst_rx.value = 1
            dut.por_ref.value = 1
            dut.por_rx.value = 1
            dut.rx_dv.value = 0
            Clock(dut.clk_rx, 16, unit="ns").start()
        else:
            self.clk, self.rst = dut.clk, dut.rst
        self.rst.value = 1
        Clock(self.clk, 16, unit="ns").start()
        for _ in range(4):
            await RisingEdge(self.clk)
        if hasattr(dut, "clk_ref"):
            dut.por_ref.value = 0
            dut.por_rx.value = 0
            for _ in range(2):
                await RisingEdge(self.clk)
        self.rst.value = 0

    # drive

    def drive_source(self, prefix, src):
        dut = self.dut
        valid = getattr(dut, f"s_{prefix}_valid")
        if src.frame is None and src.frames:
            if src.gap > 0:
                src.gap -= 1
            else:
                src.frame = src.frames.pop(0)
                src.frame["offer"] = self.cycle
                src.index = 0
                src.tag = None
                if prefix == "ptp" and self.rng.random() < src.tagged:
                    if self.free_tags:
                        src.tag = self.free_tags.pop(self.rng.randrange(len(self.free_tags)))
                src.frame["tag"] = src.tag
                words = len(src.words())
                src.bubble_at = (self.rng.randrange(1, words)
                                 if words > 1 and self.rng.random() < src.bubble else None)
                src.in_bubble = False
        if src.frame is None:
            valid.value = 0
            return
        words = src.words()
        if src.bubble_at is not None and src.index == src.bubble_at and not src.in_bubble:
            src.in_bubble = True
            valid.value = 0
            return
        data, keep = words[src.index]
        valid.value = 1
        self.offered.setdefault(self.cycle, set()).add(prefix)
        getattr(dut, f"s_{prefix}_data").value = data
        getattr(dut, f"s_{prefix}_keep").value = keep
        getattr(dut, f"s_{prefix}_first").value = int(src.index == 0)
        getattr(dut, f"s_{prefix}_last").value = int(src.index == len(words) - 1)
        if prefix == "ptp":
            dut.s_ptp_tag_valid.value = int(src.tag is not None)
            dut.s_ptp_tag.value = src.tag if src.tag is not None else 0

    def sample_source(self, prefix, src):
        dut = self.dut
        valid = int(getattr(dut, f"s_{prefix}_valid").value)
        ready = int(getattr(dut, f"s_{prefix}_ready").value)
        if self.in_reset and ready:
            self.error(f"s_{prefix}_ready high during reset")
        if src.in_bubble:
            src.in_bubble = False
            src.bubble_at = None
            return
        if not (valid and ready):
            return
        if src.index == 0:
            entry = dict(src.frame)
            entry["source"] = prefix
            entry["cycle"] = self.cycle
            self.accepted.append(entry)
        src.index += 1
        if src.index == len(src.words()):
            src.frame = None
            src.gap = self.rng.randint(0, src.gap_max)

    # monitor

    def sample_wire(self):
        dut = self.dut
        en = int(dut.tx_en.value)
        er = int(dut.tx_er.value)
        txd = int(dut.txd.value)
        if self.in_reset:
            return
        for lane in range(2):
            octet = (txd >> (8 * lane)) & 0xFF
            if (en >> lane) & 1:
                if self.wire is None:
                    if lane != 0:
                        self.error(f"cycle {self.cycle}: frame starts on lane 1")
                    self.wire = {"octets": [], "error": False, "start": self.cycle,
                                 "gap": self.idle_octets, "sfd_cycle": None}
                if len(self.wire["octets"]) == 7:
                    self.wire["sfd_cycle"] = self.cycle
                    self.wire["sfd_lane"] = lane
                self.wire["octets"].append(octet)
                self.wire["error"] |= bool((er >> lane) & 1)
            else:
                if (er >> lane) & 1:
                    self.error(f"cycle {self.cycle}: tx_er without tx_en")
                if self.wire is not None:
                    self.wire_frames.append(self.wire)
                    self.wire = None
                    self.idle_octets = 0
                self.idle_octets += 1

    def sample_select(self):
        # fwd_egress_ts is registered at selection and read one cycle later.
        if self.select_pending is not None:
            self.select_pending["ts"] = int(self.dut.fwd_egress_ts.value)
            self.select_pending = None
        if int(self.dut.fwd_select.value):
            if self.in_reset:
                self.error(f"cycle {self.cycle}: fwd_select during reset")
            self.select_pending = {"cycle": self.cycle, "ts": None}
            self.fwd_selects.append(self.select_pending)

    def sample_completion(self):
        dut = self.dut
        if int(dut.tx_cpl_valid.value):
            tag = int(dut.tx_cpl_tag.value)
            self.completions.append({
                "tag": tag,
                "abort": int(dut.tx_cpl_abort.value),
                "ts": int(dut.tx_cpl_ts.value),
                "epoch": int(dut.tx_cpl_epoch.value),
                "cycle": self.cycle,
            })
            if tag in self.free_tags:
                self.error(f"cycle {self.cycle}: completion for tag {tag}, which is not out")
            else:
                self.free_tags.append(tag)

    async def run(self, cycles, link_schedule=None, reset_cycles=(), step_at=None):
        dut = self.dut
        for _ in range(cycles):
            await RisingEdge(self.clk)
            self.cycle += 1
            self.tod_now += model.CYCLE_SUBNS + self.trim
            if step_at is not None and self.cycle == step_at:
                self.tod_now += 1000 * model.CYCLE_SUBNS
                self.epoch = (self.epoch + 1) % 16
            self.tod_of[self.cycle] = self.tod_now
            self.epoch_of[self.cycle] = self.epoch
            dut.tod.value = model.ts_pack(self.tod_now)
            dut.tod_epoch.value = self.epoch
            if link_schedule is not None:
                self.link_up = link_schedule(self.cycle)
                dut.link_up.value = self.link_up
            self.in_reset = self.cycle in reset_cycles
            self.rst.value = int(self.in_reset)
            for prefix, src in self.sources.items():
                self.drive_source(prefix, src)
            await FallingEdge(self.clk)
            for prefix, src in self.sources.items():
                self.sample_source(prefix, src)
            self.sample_wire()
            self.sample_select()
            self.sample_completion()

    async def drain(self, limit=20000):
        """Run until both sources are empty and the wire is idle."""
        for _ in range(limit // 100):
            busy = any(s.frame is not None or s.frames for s in self.sources.values())
            if not busy and self.wire is None:
                await self.run(40)
                return
            await self.run(100)
        self.error("sources never drained")

    # checks

    def check(self, allow_cut=True, host_drop_expected=None, after_reset=None):
        """Match wire frames to accepted frames and completions to tags."""
        good = [w for w in self.wire_frames if not w["error"]]
        cut = [w for w in self.wire_frames if w["error"]]
        if cut and not allow_cut:
            self.error(f"{len(cut)} frames cut without cause")
        accepted = [a for a in self.accepted if after_reset is None or a["cycle"] > after_reset]
        good = [w for w in good if after_reset is None or w["start"] > after_reset]
        position = 0
        sent = set()
        for frame in good:
            octets = frame["octets"]
            if octets[:8] != [model.PREAMBLE] * 7 + [model.SFD]:
                self.error(f"wire frame at {frame['start']}: bad preamble {octets[:8]}")
                continue
            if frame["sfd_lane"] != 1:
                self.error(f"wire frame at {frame['start']}: SFD on lane {frame['sfd_lane']}")
            body = bytes(octets[8:])
            while position < len(accepted) and model.tx_image(accepted[position]["payload"]) != body:
                position += 1
            if position == len(accepted):
                self.error(f"wire frame at {frame['start']} ({len(body)} octets) matches no "
                           "accepted frame in order")
                break
            accepted[position]["sfd_cycle"] = frame["sfd_cycle"]
            accepted[position]["wire_start"] = frame["start"]
            sent.add(position)
            position += 1

        tagged = [a for i, a in enumerate(accepted) if a["tag"] is not None]
        completions = [c for c in self.completions
                       if after_reset is None or c["cycle"] > after_reset]
        if len(completions) != len(tagged):
            self.error(f"{len(completions)} completions for {len(tagged)} tagged frames")
        for entry, cpl in zip(tagged, completions):
            if cpl["tag"] != entry["tag"]:
                self.error(f"completion tag {cpl['tag']}, expected {entry['tag']}")
                continue
            was_sent = "sfd_cycle" in entry
            if cpl["abort"] != (not was_sent):
                self.error(f"tag {entry['tag']}: abort {cpl['abort']} but frame "
                           f"{'sent' if was_sent else 'not sent'}")
                continue
            if was_sent:
                expected = model.tx_timestamp(self.tod_of[entry["sfd_cycle"]])
                if cpl["ts"] != expected:
                    self.error(f"tag {entry['tag']}: ts {model.ts_text(cpl['ts'])}, expected "
                               f"{model.ts_text(expected)}")
                if cpl["epoch"] != self.epoch_of[entry["sfd_cycle"]]:
                    self.error(f"tag {entry['tag']}: epoch {cpl['epoch']}, expected "
                               f"{self.epoch_of[entry['sfd_cycle']]}")
        frames = int(self.dut.cnt_tx_frames.value)
        if frames != len(good):
            self.error(f"cnt_tx_frames {frames}, {len(good)} frames sent")
        if host_drop_expected is not None:
            host_lost = sum(1 for i, a in enumerate(accepted)
                            if a["source"] == "host" and i not in sent)
            drops = int(self.dut.cnt_tx_host_drop_link.value)
            if drops != host_lost:
                self.error(f"cnt_tx_host_drop_link {drops}, {host_lost} host frames lost")
        return good, cut


    def check_priority(self):
        """Each frame on the wire came from the first input, in the order PTP,
        ESMC, forwarded, host, that offered a word in the cycle before its
        first preamble word. A PTP frame waits at most for the frame already on the line, so
        no other frame starts between its offer and its own start."""
        starts = sorted(w["start"] for w in self.wire_frames)
        chosen_over = {}
        for entry in self.accepted:
            start = entry.get("wire_start")
            if start is None:
                continue
            waiting = self.offered.get(start - 1, set())
            expected = next((name for name in ORDER if name in waiting), None)
            if entry["source"] != expected:
                self.error(f"frame at {start} from {entry['source']}, offered in the cycle "
                           f"before: {sorted(waiting)}")
            for name in waiting - {entry["source"]}:
                key = (entry["source"], name)
                chosen_over[key] = chosen_over.get(key, 0) + 1
            if entry["source"] == "ptp":
                between = [s for s in starts if entry["offer"] < s < start]
                if between:
                    self.error(f"PTP frame offered at {entry['offer']} started at {start} after "
                               f"frames starting at {between}")
        return chosen_over

    def check_forwarded(self, after=None):
        """One fwd_select per forwarded frame taken, in the cycle before its
        first preamble word, and for every frame that reached its SFD a
        fwd_egress_ts equal to the TX timestamp of that SFD. Returns the
        number of timestamps checked."""
        taken = [a for a in self.accepted if a["source"] == "fwd"
                 and (after is None or a["cycle"] > after)]
        selects = [s for s in self.fwd_selects if after is None or s["cycle"] > after]
        if len(selects) != len(taken):
            self.error(f"{len(selects)} fwd_select pulses for {len(taken)} forwarded frames")
            return 0
        checked = 0
        for entry, select in zip(taken, selects):
            if select["cycle"] >= entry["cycle"]:
                self.error(f"fwd_select at {select['cycle']} after the first word was taken "
                           f"at {entry['cycle']}")
            start = entry.get("wire_start")
            if start is None:
                continue
            if select["cycle"] != start - 1:
                self.error(f"forwarded frame starting at {start} selected at {select['cycle']}")
            expected = model.tx_timestamp(self.tod_of[entry["sfd_cycle"]])
            if select["ts"] != expected:
                self.error(f"forwarded frame at {start}: fwd_egress_ts "
                           f"{model.ts_text(select['ts'])}, SFD at {entry['sfd_cycle']} gives "
                           f"{model.ts_text(expected)}")
            checked += 1
        return checked


def random_payloads(rng, count, first_id=0, sizes=None):
    frames = []
    for i in range(count):
        size = rng.choice(sizes) if sizes else rng.choice(
            [1, 2, 3, 45, 58, 59, 60, 61, 62, rng.randint(1, 130), rng.randint(1, 130)])
        payload = bytes(rng.randrange(256) for _ in range(size))
        frames.append({"payload": payload, "id": first_id + i})
    return frames


def finish(bench):
    assert not bench.errors, f"{len(bench.errors)} errors, first: {bench.errors[0]}"


@cocotb.test()
async def tx_crc_and_padding(dut):
    """Each size from 1 to 70 octets and some long ones, one at a time."""
    bench = TxBench(dut, 11, tod_start=3 * model.SUBNS_PER_SEC - 200 * model.CYCLE_SUBNS,
                    trim=37)
    await bench.start()
    rng = bench.rng
    sizes = list(range(1, 71)) + [127, 128, 1499, 1500]
    frames = [{"payload": bytes(rng.randrange(256) for _ in range(n))} for n in sizes]
    bench.sources = {"ptp": Source("ptp", rng, frames, 3, tagged=1.0)}
    await bench.drain()
    good, _ = bench.check(allow_cut=False)
    if len(good) != len(sizes):
        bench.error(f"{len(good)} frames on the wire, {len(sizes)} sent")
    for frame, size in zip(good, sizes):
        if len(frame["octets"]) != 8 + max(size, 60) + 4:
            bench.error(f"size {size}: {len(frame['octets'])} octets on the wire")
    finish(bench)


@cocotb.test()
async def tx_line_rate(dut):
    """Back-to-back frames of random size, PTP first, with the inputs held off."""
    bench = TxBench(dut, 12)
    await bench.start()
    rng = bench.rng
    ptp = random_payloads(rng, 30)
    host = random_payloads(rng, 60, 1000)
    bench.sources = {"ptp": Source("ptp", rng, ptp, 90, tagged=0.7),
                     "host": Source("host", rng, host, 0)}
    start = bench.cycle
    await bench.drain()
    good, _ = bench.check(allow_cut=False, host_drop_expected=0)
    if len(good) != 90:
        bench.error(f"{len(good)} of 90 frames sent")
    # back to back: twelve idle octets, thirteen when a frame ends on lane 0
    for frame in good[1:]:
        if frame["gap"] not in (12, 13):
            bench.error(f"frame at cycle {frame['start']} after a gap of {frame['gap']} octets")
    busy = sum(len(f["octets"]) + f["gap"] for f in good[1:])
    cycles = good[-1]["start"] - good[0]["start"]
    if abs(busy - 2 * cycles) > 2:
        bench.error(f"{busy} octets in {cycles} cycles, not line rate")
    dut._log.info("90 frames in %d cycles from cycle %d", cycles, start)
    finish(bench)


@cocotb.test()
async def tx_min_frames_line_rate(dut):
    """Minimum frames back to back take 42 cycles each."""
    bench = TxBench(dut, 13)
    await bench.start()
    rng = bench.rng
    host = random_payloads(rng, 40, sizes=[60])
    bench.sources = {"host": Source("host", rng, host, 0)}
    await bench.drain()
    good, _ = bench.check(allow_cut=False)
    starts = [f["start"] for f in good]
    periods = {b - a for a, b in zip(starts, starts[1:])}
    if len(good) != 40 or periods != {42}:
        bench.error(f"{len(good)} frames, periods {sorted(periods)}")
    finish(bench)


@cocotb.test()
async def tx_link_drop(dut):
    """Link lost and regained at random times: every tag answered exactly once."""
    bench = TxBench(dut, 14)
    await bench.start()
    rng = bench.rng
    edges = []
    at = 0
    for _ in range(40):
        at += rng.randint(30, 400)
        edges.append(at)

    def link(cycle):
        return int(sum(1 for e in edges if e <= cycle) % 2 == 0)

    ptp = random_payloads(rng, 120)
    host = random_payloads(rng, 120, 1000)
    bench.sources = {"ptp": Source("ptp", rng, ptp, 30, tagged=0.8),
                     "host": Source("host", rng, host, 20)}
    for _ in range(300):
        busy = any(s.frame is not None or s.frames for s in bench.sources.values())
        if not busy:
            break
        await bench.run(100, link_schedule=link)
    await bench.run(200, link_schedule=lambda c: 1)
    good, cut = bench.check(host_drop_expected=True)
    dut._log.info("%d sent, %d cut, %d accepted, %d completions (%d aborted)", len(good),
                  len(cut), len(bench.accepted), len(bench.completions),
                  sum(c["abort"] for c in bench.completions))
    if not cut or len(good) < 20 or not any(c["abort"] for c in bench.completions):
        bench.error("link drops did not exercise cut, sent and aborted frames")
    finish(bench)


@cocotb.test()
async def tx_link_drop_each_word(dut):
    """The link falls at each word of a frame, from its selection to past its
    FCS. A host frame counts in cnt_tx_host_drop_link exactly when it did not
    go out whole, and a tagged PTP frame cut in its preamble is aborted."""
    bench = TxBench(dut, 18)
    await bench.start()
    rng = bench.rng
    host = Source("host", rng, [], 0)
    ptp = Source("ptp", rng, [], 0, tagged=1.0)
    bench.sources = {"ptp": ptp, "host": host}
    await bench.run(10)

    # 45 octets are padded to 60, so both sizes take 36 words on txd
    words = 36
    plan = [("host", size, offset) for size in (60, 45) for offset in range(-2, words + 5)]
    plan += [("ptp", 60, offset) for offset in range(-1, 5)]
    for source, size, offset in plan:
        await bench.run(12)
        if bench.wire is not None:
            bench.error(f"{source} {size}/{offset}: wire busy before the frame")
        count_before = int(dut.cnt_tx_host_drop_link.value)
        frames_before = len(bench.wire_frames)
        accepted_before = len(bench.accepted)
        payload = bytes(rng.randrange(256) for _ in range(size))
        src = bench.sources[source]
        src.frames = [{"payload": payload}]
        src.gap = 0

        # valid rises in the next cycle, the first preamble word follows it
        offered = bench.cycle + 1
        down = offered + 1 + offset
        await bench.run(60, link_schedule=lambda c, d=down: int(not d <= c < d + 8))

        new = bench.wire_frames[frames_before:]
        image = [model.PREAMBLE] * 7 + [model.SFD] + list(model.tx_image(payload))
        whole = any(not w["error"] and w["octets"] == image for w in new)
        label = f"{source} frame of {size} octets, link down {offset} cycles after txd starts"
        if len(bench.accepted) != accepted_before + 1 or src.frame is not None:
            bench.error(f"{label}: not taken from the source")

        # The cycle in which link_up is sampled is left open, so a drop near
        # the last words or in the first idle cycle is judged by the counter only.
        if 0 <= offset < words - 2 and whole:
            bench.error(f"{label}: sent whole")
        if offset > words and not whole:
            bench.error(f"{label}: not sent")
        if offset >= 0 and not whole and not any(w["error"] for w in new):
            bench.error(f"{label}: cut without an error word")
        lost = int(source == "host" and not whole)
        delta = int(dut.cnt_tx_host_drop_link.value) - count_before
        if delta != lost:
            bench.error(f"{label}: cnt_tx_host_drop_link moved by {delta}, expected {lost}")

    bench.check(host_drop_expected=True)
    aborted = [c for c in bench.completions if c["abort"]]
    if len(aborted) != 6 or any(c["ts"] or c["epoch"] for c in aborted):
        bench.error(f"aborted completions {aborted}")
    finish(bench)


@cocotb.test()
async def tx_underrun(dut):
    """A source that stalls inside a frame gets it cut and its tag aborted."""
    bench = TxBench(dut, 15)
    await bench.start()
    rng = bench.rng
    ptp = random_payloads(rng, 60)
    bench.sources = {"ptp": Source("ptp", rng, ptp, 10, tagged=1.0, bubble=0.3)}
    await bench.drain()
    good, cut = bench.check()
    if not cut or len(good) + len(cut) != 60:
        bench.error(f"{len(good)} sent and {len(cut)} cut of 60")
    if int(dut.cnt_tx_host_drop_link.value) != 0:
        bench.error("underrun counted as a link drop")
    finish(bench)


@cocotb.test()
async def tx_reset(dut):
    """Reset inside a frame, then a frame offered in the first cycle after it."""
    bench = TxBench(dut, 16)
    await bench.start()
    rng = bench.rng
    bench.sources = {"ptp": Source("ptp", rng, random_payloads(rng, 3, sizes=[200]), 0,
                                   tagged=1.0),
                     "host": Source("host", rng, random_payloads(rng, 3, 1000, sizes=[90]), 0)}
    await bench.run(60)
    if bench.wire is None:
        bench.error("no frame in flight at the reset")

    # The frame engine and the host FIFO share the reset, so their frames and
    # tags are gone. New frames wait at the inputs through the reset.
    for src in bench.sources.values():
        src.frame = None
        src.gap = 0
    bench.free_tags = list(range(TAGS))
    fresh = random_payloads(rng, 4, 500, sizes=[61])
    bench.sources["ptp"].frames = fresh[:2]
    bench.sources["host"].frames = fresh[2:]
    first_free = bench.cycle + 4
    await bench.run(3, reset_cycles=range(bench.cycle + 1, first_free))
    bench.wire = None
    await bench.drain()

    good, _ = bench.check(after_reset=first_free - 1)
    after = [a for a in bench.accepted if a["cycle"] >= first_free]
    if [a["payload"] for a in after] != [f["payload"] for f in fresh]:
        bench.error(f"{len(after)} frames accepted after the reset, not the four offered")
    if not any(w["start"] == first_free + 1 for w in bench.wire_frames):
        bench.error("the frame offered in the first cycle after reset did not start at once")
    if len(good) != 4:
        bench.error(f"{len(good)} frames sent after the reset")
    finish(bench)


@cocotb.test()
async def tx_epoch_and_rollover(dut):
    """Timestamps cross a second and a time-of-day step with its epoch."""
    bench = TxBench(dut, 17, tod_start=12 * model.SUBNS_PER_SEC - 900 * model.CYCLE_SUBNS,
                    trim=-5)
    await bench.start()
    rng = bench.rng
    bench.sources = {"ptp": Source("ptp", rng, random_payloads(rng, 40), 12, tagged=1.0)}
    for _ in range(40):
        await bench.run(100, step_at=1500)
        if not bench.sources["ptp"].frames and bench.sources["ptp"].frame is None:
            break
    await bench.run(100)
    bench.check(allow_cut=False)
    epochs = {c["epoch"] for c in bench.completions}
    seconds = {c["ts"] >> 46 for c in bench.completions}
    if epochs != {0, 1} or len(seconds) < 2:
        bench.error(f"epochs {epochs}, seconds {seconds}: step or rollover not covered")
    finish(bench)


def esmc_payloads(rng, count, first_id=2000):
    """PDU-sized frames, 60 octets, as the ESMC builder sends them."""
    return random_payloads(rng, count, first_id, sizes=[60])


async def check_full_rate_priority(dut, bench, frames, limit, pairs):
    """Drain the offered frames and check that all of them left whole at full
    rate, and that each input of every pair was chosen over the other while
    that one waited at least five times."""
    await bench.drain(limit=limit)
    good, _ = bench.check(allow_cut=False, host_drop_expected=0)
    if len(good) != frames:
        bench.error(f"{len(good)} of {frames} frames sent")
    for frame in good[1:]:
        if frame["gap"] not in (12, 13):
            bench.error(f"frame at cycle {frame['start']} after a gap of {frame['gap']} octets")
    chosen_over = bench.check_priority()
    dut._log.info("choices with another input waiting: %s", chosen_over)
    for pair in pairs:
        if chosen_over.get(pair, 0) < 5:
            bench.error(f"{pair[0]} chosen over a waiting {pair[1]} only "
                        f"{chosen_over.get(pair, 0)} times")


@cocotb.test()
async def tx_three_sources_priority(dut):
    """PTP, ESMC and host frames offered together and held off by the MAC.
    Every frame boundary picks PTP, then ESMC, then host, no frame is
    interleaved with another, the line stays at full rate, and PTP
    timestamps and completions are as with two sources."""
    bench = TxBench(dut, 19)
    await bench.start()
    rng = bench.rng
    bench.sources = {"ptp": Source("ptp", rng, random_payloads(rng, 40), 120, tagged=0.7),
                     "esmc": Source("esmc", rng, esmc_payloads(rng, 40), 60),
                     "host": Source("host", rng, random_payloads(rng, 80, 1000), 0)}
    await check_full_rate_priority(dut, bench, 160, 40000,
                                   (("ptp", "esmc"), ("ptp", "host"), ("esmc", "host")))
    if any(c["abort"] for c in bench.completions) or len(bench.completions) < 20:
        bench.error(f"{len(bench.completions)} completions, aborted ones among them")
    finish(bench)


@cocotb.test()
async def tx_three_sources_link_drop(dut):
    """Link lost and regained at random times under traffic from all three
    inputs. None of them blocks, every tag is answered once, and only host
    frames count in cnt_tx_host_drop_link."""
    bench = TxBench(dut, 20)
    await bench.start()
    rng = bench.rng
    edges = []
    at = 0
    for _ in range(50):
        at += rng.randint(30, 400)
        edges.append(at)

    def link(cycle):
        return int(sum(1 for e in edges if e <= cycle) % 2 == 0)

    bench.sources = {"ptp": Source("ptp", rng, random_payloads(rng, 100), 40, tagged=0.8),
                     "esmc": Source("esmc", rng, esmc_payloads(rng, 100), 30),
                     "host": Source("host", rng, random_payloads(rng, 100, 1000), 10)}
    for _ in range(400):
        busy = any(s.frame is not None or s.frames for s in bench.sources.values())
        if not busy:
            break
        await bench.run(100, link_schedule=link)
    await bench.run(200, link_schedule=lambda c: 1)
    good, cut = bench.check(host_drop_expected=True)
    bench.check_priority()
    if len(bench.accepted) != 300:
        bench.error(f"{len(bench.accepted)} of 300 frames taken from the inputs")
    lost = {name: sum(1 for a in bench.accepted if a["source"] == name and "sfd_cycle" not in a)
            for name in PRIORITY}
    dut._log.info("%d sent, %d cut, lost per input %s", len(good), len(cut), lost)
    if not cut or min(lost.values()) == 0 or not any(c["abort"] for c in bench.completions):
        bench.error("link drops did not cut or discard frames of every input")
    finish(bench)


@cocotb.test()
async def tx_link_drop_each_word_three_sources(dut):
    """A PTP, an ESMC and a host frame are offered in the same cycle, and the
    link falls for 8 cycles at each word of the three frames in turn. They
    are taken in the order PTP, ESMC, host, a frame on the line when the link
    falls is never sent whole, one sent before it always is, and only the
    host frame can count in cnt_tx_host_drop_link."""
    bench = TxBench(dut, 21)
    await bench.start()
    rng = bench.rng
    bench.sources = {name: Source(name, rng, [], 0, tagged=1.0 if name == "ptp" else 0.0)
                     for name in PRIORITY}
    await bench.run(10)

    # 60 octets are 36 words on txd and 42 cycles with the gap
    words, period = 36, 42
    for offset in range(-2, 3 * period + 4):
        await bench.run(12, link_schedule=lambda c: 1)
        if bench.wire is not None:
            bench.error(f"offset {offset}: wire busy before the frames")
        count_before = int(dut.cnt_tx_host_drop_link.value)
        frames_before = len(bench.wire_frames)
        accepted_before = len(bench.accepted)
        payloads = {}
        for name in PRIORITY:
            payloads[name] = bytes(rng.randrange(256) for _ in range(60))
            bench.sources[name].frames = [{"payload": payloads[name]}]
            bench.sources[name].gap = 0

        offered = bench.cycle + 1
        down = offered + 1 + offset
        await bench.run(3 * period + 60, link_schedule=lambda c, d=down: int(not d <= c < d + 8))

        taken = [a["source"] for a in bench.accepted[accepted_before:]]
        if taken != list(PRIORITY):
            bench.error(f"offset {offset}: inputs taken in the order {taken}")
        new = bench.wire_frames[frames_before:]
        whole = {name: any(not w["error"] and w["octets"] == [model.PREAMBLE] * 7 + [model.SFD]
                           + list(model.tx_image(payloads[name])) for w in new)
                 for name in PRIORITY}
        for index, name in enumerate(PRIORITY):
            start = offset - index * period
            if 0 <= start < words - 2 and whole[name]:
                bench.error(f"offset {offset}: {name} frame on the line at the drop sent whole")
            if offset > index * period + words and not whole[name]:
                bench.error(f"offset {offset}: {name} frame before the drop not sent")
        delta = int(dut.cnt_tx_host_drop_link.value) - count_before
        if delta != int(not whole["host"]):
            bench.error(f"offset {offset}: cnt_tx_host_drop_link moved by {delta}, host frame "
                        f"{'sent' if whole['host'] else 'lost'}")

    bench.check(host_drop_expected=True)
    bench.check_priority()
    finish(bench)


@cocotb.test()
async def tx_four_sources_one_cycle(dut):
    """Every non-empty set of the four inputs offers a frame in the same
    cycle. The frames leave in the order PTP, ESMC, forwarded, host, and
    fwd_select pulses once, in the cycle before the forwarded frame's first
    preamble word."""
    bench = TxBench(dut, 22)
    await bench.start()
    rng = bench.rng
    bench.sources = {name: Source(name, rng, [], 0, tagged=1.0 if name == "ptp" else 0.0)
                     for name in ORDER}
    await bench.run(10)
    for mask in range(1, 16):
        offered = [name for index, name in enumerate(ORDER) if mask >> index & 1]
        accepted_before = len(bench.accepted)
        selects_before = len(bench.fwd_selects)
        for name in offered:
            size = rng.choice([1, 45, 60, 61, 100])
            bench.sources[name].frames = [{"payload": bytes(rng.randrange(256)
                                                            for _ in range(size))}]
            bench.sources[name].gap = 0
        offer = bench.cycle + 1
        await bench.run(60 * len(offered) + 20)
        taken = [a["source"] for a in bench.accepted[accepted_before:]]
        if taken != offered:
            bench.error(f"offered {offered} in cycle {offer}, taken in the order {taken}")
        if bench.offered.get(offer, set()) != set(offered):
            bench.error(f"cycle {offer}: {sorted(bench.offered.get(offer, set()))} offered, "
                        f"meant {offered}")
        new_selects = bench.fwd_selects[selects_before:]
        if len(new_selects) != int("fwd" in offered):
            bench.error(f"offered {offered}: {len(new_selects)} fwd_select pulses")
        if offered[0] == "fwd" and new_selects and new_selects[0]["cycle"] != offer:
            bench.error(f"forwarded frame alone at the top selected at "
                        f"{new_selects[0]['cycle']}, offered at {offer}")
    bench.check(allow_cut=False, host_drop_expected=0)
    bench.check_priority()
    if bench.check_forwarded() != 8:
        bench.error("not every forwarded frame had its egress time checked")
    finish(bench)


@cocotb.test()
async def tx_four_sources_priority(dut):
    """PTP, ESMC, forwarded and host frames offered together and held off by
    the MAC, with the time of day crossing a second. Every frame boundary
    picks the inputs in the order PTP, ESMC, forwarded, host, the line stays
    at full rate, and every forwarded frame's fwd_egress_ts is the TX
    timestamp of its own SFD."""
    bench = TxBench(dut, 23, tod_start=9 * model.SUBNS_PER_SEC - 4000 * model.CYCLE_SUBNS)
    await bench.start()
    rng = bench.rng
    bench.sources = {"ptp": Source("ptp", rng, random_payloads(rng, 40), 150, tagged=0.7),
                     "esmc": Source("esmc", rng, esmc_payloads(rng, 40), 80),
                     "fwd": Source("fwd", rng, random_payloads(rng, 60, 3000), 30),
                     "host": Source("host", rng, random_payloads(rng, 80, 1000), 0)}
    await check_full_rate_priority(dut, bench, 220, 60000,
                                   (("ptp", "fwd"), ("esmc", "fwd"), ("fwd", "host")))
    checked = bench.check_forwarded()
    seconds = {s["ts"] >> 46 for s in bench.fwd_selects}
    if checked != 60 or len(seconds) < 2:
        bench.error(f"{checked} egress times checked, seconds {seconds}")
    finish(bench)


@cocotb.test()
async def tx_forwarded_whole(dut):
    """Forwarded frames of every size from 1 to 70 octets and up to 1522
    octets leave whole and unchanged, one at a time. The time of day at
    selection is placed in 16 ns steps around the end of a second, so the
    egress time of some frames carries into the next second and of others
    does not, and each is checked against its SFD cycle and against the
    selection cycle plus 8 x 16 ns and 8 ns."""
    bench = TxBench(dut, 24)
    await bench.start()
    rng = bench.rng
    src = Source("fwd", rng, [], 0)
    bench.sources = {"fwd": src}
    await bench.run(10)
    sizes = list(range(1, 71)) + [127, 1499, 1500, 1522]
    distance = (4 + model.PCS_TX_LATENCY) * model.CYCLE_SUBNS + model.LANE_OFFSET_SUBNS
    for index, size in enumerate(sizes):
        await bench.run(8)
        payload = bytes(rng.randrange(256) for _ in range(size))
        frames_before = len(bench.wire_frames)
        selects_before = len(bench.fwd_selects)
        src.frames = [{"payload": payload}]
        src.gap = 0
        # selection ns from 12 cycles before the carry to 3 after, any fraction
        second = (20 + index) * model.SUBNS_PER_SEC
        select_tod = (second - distance + (index % 16 - 12) * model.CYCLE_SUBNS
                      + rng.randrange(model.SUBNS_PER_NS))
        bench.tod_now = select_tod - model.CYCLE_SUBNS
        await bench.run(size // 2 + 60)
        new = bench.wire_frames[frames_before:]
        image = [model.PREAMBLE] * 7 + [model.SFD] + list(model.tx_image(payload))
        if len(new) != 1 or new[0]["error"] or new[0]["octets"] != image:
            bench.error(f"forwarded frame of {size} octets not sent whole and unchanged")
            continue
        selects = bench.fwd_selects[selects_before:]
        if len(selects) != 1 or selects[0]["cycle"] != new[0]["start"] - 1:
            bench.error(f"size {size}: fwd_select {selects}, frame starts at {new[0]['start']}")
            continue
        if bench.tod_of[selects[0]["cycle"]] != select_tod:
            bench.error(f"size {size}: selected in another cycle than the one planned")
        from_sfd = model.tx_timestamp(bench.tod_of[new[0]["sfd_cycle"]])
        from_select = model.ts_pack(select_tod + distance)
        if selects[0]["ts"] != from_sfd or selects[0]["ts"] != from_select:
            bench.error(f"size {size}: fwd_egress_ts {model.ts_text(selects[0]['ts'])}, from the "
                        f"SFD {model.ts_text(from_sfd)}, from the selection "
                        f"{model.ts_text(from_select)}")
    bench.check(allow_cut=False)
    if bench.check_forwarded() != len(sizes):
        bench.error("not every forwarded frame had its egress time checked")
    carried = sum(1 for s in bench.fwd_selects if (s["ts"] >> 16) & ((1 << 30) - 1) < 160)
    if not 10 < carried < len(sizes) - 10:
        bench.error(f"{carried} egress times carried into the next second")
    finish(bench)


@cocotb.test()
async def tx_four_sources_link_drop(dut):
    """Link lost and regained at random times under traffic from all four
    inputs. None of them blocks, every forwarded frame taken gets exactly
    one fwd_select, every tag is answered once, and only host frames count in
    cnt_tx_host_drop_link."""
    bench = TxBench(dut, 25)
    await bench.start()
    rng = bench.rng
    edges = []
    at = 0
    for _ in range(50):
        at += rng.randint(30, 400)
        edges.append(at)

    def link(cycle):
        return int(sum(1 for e in edges if e <= cycle) % 2 == 0)

    bench.sources = {"ptp": Source("ptp", rng, random_payloads(rng, 80), 50, tagged=0.8),
                     "esmc": Source("esmc", rng, esmc_payloads(rng, 60), 40),
                     "fwd": Source("fwd", rng, random_payloads(rng, 100, 3000), 20),
                     "host": Source("host", rng, random_payloads(rng, 80, 1000), 10)}
    for _ in range(400):
        busy = any(s.frame is not None or s.frames for s in bench.sources.values())
        if not busy:
            break
        await bench.run(100, link_schedule=link)
    await bench.run(200, link_schedule=lambda c: 1)
    good, cut = bench.check(host_drop_expected=True)
    bench.check_priority()
    checked = bench.check_forwarded()
    if len(bench.accepted) != 320:
        bench.error(f"{len(bench.accepted)} of 320 frames taken from the inputs")
    lost = {name: sum(1 for a in bench.accepted if a["source"] == name and "sfd_cycle" not in a)
            for name in ORDER}
    dut._log.info("%d sent, %d cut, lost per input %s, %d egress times checked", len(good),
                  len(cut), lost, checked)
    if not cut or min(lost.values()) == 0 or checked < 20:
        bench.error("link drops did not cut or discard frames of every input")
    finish(bench)


@cocotb.test()
async def tx_forwarded_withdrawn(dut):
    """The forwarded input offers a frame while a host frame is on the line
    and withdraws it before MAC TX is free, as the transparent clock does
    with a frame that ages out. That frame never leaves and gets no
    fwd_select, and the next forwarded frame is selected as usual."""
    bench = TxBench(dut, 26)
    await bench.start()
    rng = bench.rng
    host = Source("host", rng, random_payloads(rng, 1, 1000, sizes=[200]), 0)
    bench.sources = {"host": host}
    await bench.run(10)
    if bench.wire is None:
        bench.error("host frame not on the line")
    withdrawn = bytes(rng.randrange(256) for _ in range(60))
    word = withdrawn[0] | withdrawn[1] << 8
    dut.s_fwd_data.value = word
    dut.s_fwd_keep.value = 3
    dut.s_fwd_first.value = 1
    dut.s_fwd_last.value = 0
    dut.s_fwd_valid.value = 1
    await bench.run(40)
    if int(dut.s_fwd_ready.value) or bench.fwd_selects:
        bench.error("withdrawn frame taken while the host frame was on the line")
    dut.s_fwd_valid.value = 0
    await bench.run(1)

    kept = random_payloads(rng, 1, 3000, sizes=[70])
    bench.sources["fwd"] = Source("fwd", rng, kept, 0)
    await bench.drain()
    good, _ = bench.check(allow_cut=False, host_drop_expected=0)
    image = list(model.tx_image(withdrawn))
    if any(f["octets"][8:] == image for f in good):
        bench.error("withdrawn frame went out")
    if [a["source"] for a in bench.accepted] != ["host", "fwd"] or len(good) != 2:
        bench.error(f"frames taken {[a['source'] for a in bench.accepted]}, {len(good)} sent")
    if bench.check_forwarded() != 1:
        bench.error("the forwarded frame after the withdrawn one was not checked")
    finish(bench)
