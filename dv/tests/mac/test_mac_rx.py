"""MAC RX tests through the whole port: framing, status, timestamps, resets."""

import collections
import random
import sys
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge, Timer
from cocotb.utils import get_sim_time

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))

from sqmodel import mac as model  # noqa: E402

REF_FS = 16_000_000
# power-on reset of the crossing, released two cycles ahead of the domain resets
POR_CYCLES = 4
FS_PER_SUBNS = 1_000_000 / model.SUBNS_PER_NS


def now_fs():
    return get_sim_time(unit="fs")


class RxBench:
    def __init__(self, dut, seed, phase_ps=5300, rx_period_fs=REF_FS, tod_start=None, trim=0):
        self.dut = dut
        self.log2n = len(dut.dmtd_phase)
        self.n = 1 << self.log2n
        self.lsb_fs = REF_FS / self.n
        self.rng = random.Random(seed)
        self.phase_fs = phase_ps * 1000
        self.rx_period_fs = rx_period_fs
        self.tod_now = tod_start if tod_start is not None else 41 * model.SUBNS_PER_SEC - \
            1500 * model.CYCLE_SUBNS
        self.trim = trim
        self.epoch = 0
        self.step_at = None
        self.ref_cycle = 0
        self.ref_edges = {}
        self.tod_of = {}
        self.epoch_of = {}
        self.phase_of = {}
        self.rx_cycle = 0
        self.last_rx_edge = None
        self.octets = collections.deque()
        self.pending_sfd = None
        self.sent = []
        self.delivered = []
        self.current = None
        self.errors = []
        self.phase_override = None
        self.phase_valid = 1
        self.rst_ref_cycles = set()
        self.rst_rx_cycles = set()
        self.in_ref_reset = False
        self.rx_clock = None
        self.max_len = 1522
        self.crc_events = 0
        self.resets = []
        self.mismatch_events = 0

    def error(self, text):
        if len(self.errors) < 20:
            self.dut._log.error(text)
        self.errors.append(text)

    # clocks and resets

    async def start(self):
        dut = self.dut
        for name in ["rx_dv", "rx_er", "rxd", "rx_bitslide", "s_ptp_valid", "s_ptp_data",
                     "s_ptp_first", "s_ptp_last", "s_ptp_keep", "s_ptp_tag_valid", "s_ptp_tag",
                     "s_esmc_valid", "s_esmc_data", "s_esmc_first", "s_esmc_last",
                     "s_esmc_keep", "s_host_valid", "s_host_data", "s_host_first", "s_host_last",
                     "s_host_keep", "cnt_clear", "dmtd_phase", "tod", "tod_epoch"]:
            getattr(dut, name).value = 0
        dut.rx_sync.value = 1
        dut.link_up.value = 1
        dut.dmtd_phase_valid.value = 1
        dut.cfg_max_frame_len.value = self.max_len
        dut.rst_ref.value = 1
        dut.rst_rx.value = 1
        dut.por_ref.value = 1
        dut.por_rx.value = 1
        Clock(dut.clk_ref, 16, unit="ns").start()
        await self.set_rx_phase(self.phase_fs)
        self.rst_ref_cycles = set(range(6))
        self.rst_rx_cycles = set(range(6))
        cocotb.start_soon(self.ref_loop())
        cocotb.start_soon(self.rx_loop())
        await self.ref_cycles(70)

    async def set_rx_phase(self, phase_fs, period_fs=None):
        """(Re)start clk_rx with its rising edges phase_fs after those of clk_ref."""
        if period_fs is not None:
            self.rx_period_fs = period_fs
        if self.rx_clock is not None:
            self.rx_clock.stop()
        self.phase_fs = phase_fs
        await RisingEdge(self.dut.clk_ref)
        await Timer(REF_FS + phase_fs, unit="fs")
        self.rx_clock = Clock(self.dut.clk_rx, self.rx_period_fs, unit="fs")
        self.rx_clock.start()

    async def ref_cycles(self, count):
        for _ in range(count):
            await RisingEdge(self.dut.clk_ref)
        await FallingEdge(self.dut.clk_ref)

    # ref side

    def true_phase_fs(self, edge):
        if self.last_rx_edge is None:
            return self.phase_fs
        return (self.last_rx_edge + self.rx_period_fs - edge) % REF_FS

    async def ref_loop(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk_ref)
            self.ref_cycle += 1
            edge = now_fs()
            self.ref_edges[self.ref_cycle] = edge
            self.tod_now += model.CYCLE_SUBNS + self.trim
            if self.step_at is not None and self.ref_cycle == self.step_at:
                self.tod_now += 5000 * model.CYCLE_SUBNS
                self.epoch = (self.epoch + 1) % 16
            self.tod_of[self.ref_cycle] = self.tod_now
            self.epoch_of[self.ref_cycle] = self.epoch
            dut.tod.value = model.ts_pack(self.tod_now)
            dut.tod_epoch.value = self.epoch
            if self.phase_override is not None:
                phase = self.phase_override(self.ref_cycle)
            else:
                phase = round(self.true_phase_fs(edge) / self.lsb_fs) % self.n
            self.phase_of[self.ref_cycle] = phase
            dut.dmtd_phase.value = phase
            dut.dmtd_phase_valid.value = self.phase_valid
            self.in_ref_reset = self.ref_cycle in self.rst_ref_cycles
            dut.rst_ref.value = int(self.in_ref_reset)
            dut.por_ref.value = int(self.ref_cycle < POR_CYCLES)
            await FallingEdge(dut.clk_ref)
            self.sample_output()

    def sample_output(self):
        dut = self.dut
        if self.in_ref_reset:
            # the consumers are reset too, a frame being delivered is gone
            self.current = None
        if int(dut.evt_crc_error.value):
            self.crc_events += 1
        if int(dut.evt_ts_mismatch.value):
            self.mismatch_events += 1
        if not int(dut.m_rx_valid.value):
            return
        if self.in_ref_reset:
            self.error(f"ref cycle {self.ref_cycle}: m_rx_valid during reset")
        first = int(dut.m_rx_first.value)
        if first:
            if self.current is not None:
                self.error(f"ref cycle {self.ref_cycle}: first before last")
            self.current = {"octets": bytearray(), "ts": int(dut.m_rx_ts.value),
                            "ts_valid": int(dut.m_rx_ts_valid.value),
                            "epoch": int(dut.m_rx_ts_epoch.value), "cycle": self.ref_cycle}
        elif self.current is None:
            self.error(f"ref cycle {self.ref_cycle}: word outside a frame")
            return
        data = int(dut.m_rx_data.value)
        keep = int(dut.m_rx_keep.value)
        if keep not in (1, 3):
            self.error(f"ref cycle {self.ref_cycle}: keep {keep}")
        self.current["octets"].append(data & 0xFF)
        if keep == 3:
            self.current["octets"].append(data >> 8)
        if int(dut.m_rx_last.value):
            self.current["status"] = int(dut.m_rx_status.value)
            self.current["last_keep"] = keep
            self.delivered.append(self.current)
            self.current = None
        elif keep != 3:
            self.error(f"ref cycle {self.ref_cycle}: short word inside a frame")

    # rx side

    async def rx_loop(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk_rx)
            self.rx_cycle += 1
            edge = now_fs()
            self.last_rx_edge = edge
            if self.pending_sfd is not None:
                self.pending_sfd["sfd_edge"] = edge
                self.pending_sfd["phase"] = self.phase_of.get(self.ref_cycle, 0)
                self.pending_sfd = None
            dv = er = data = 0
            for lane in range(2):
                if self.octets:
                    o_dv, o_er, o_data, frame, slide = self.octets.popleft()
                    if isinstance(frame, str):
                        self.start_reset(frame)
                        frame = None
                    if frame is not None:
                        frame["sfd_lane"] = lane
                        frame["sfd_rx_cycle"] = self.rx_cycle
                        self.pending_sfd = frame
                    if slide is not None:
                        dut.rx_bitslide.value = slide
                else:
                    o_dv, o_er, o_data = 0, 0, 0x07
                dv |= o_dv << lane
                er |= o_er << lane
                data |= o_data << (8 * lane)
            dut.rx_dv.value = dv
            dut.rx_er.value = er
            dut.rxd.value = data
            dut.rst_rx.value = int(self.rx_cycle in self.rst_rx_cycles)
            dut.por_rx.value = int(self.rx_cycle < POR_CYCLES)

    def start_reset(self, domain):
        """Three cycles of reset from this cycle of the chosen domain."""
        if domain == "rx":
            cycles = range(self.rx_cycle, self.rx_cycle + 3)
            self.rst_rx_cycles |= set(cycles)
        else:
            cycles = range(self.ref_cycle + 1, self.ref_cycle + 4)
            self.rst_ref_cycles |= set(cycles)
        self.resets.append((domain, now_fs()))

    def queue_reset(self, domain, lead=6):
        """A reset that ends just as the octets queued after it start."""
        self.octets.append((0, 0, 0x07, domain, None))
        self.octets.extend([(0, 0, 0x07, None, None)] * (lead - 1))

    def queue_frame(self, body, preamble=7, lead_idle=0, gap=12, slide=0, errors=()):
        """Queue one frame: body is every octet after the SFD, FCS included."""
        frame = {"body": bytes(body), "slide": slide, "code": bool(errors), "id": len(self.sent)}
        octets = [(0, 0, 0x07, None, None)] * lead_idle
        wire = [model.PREAMBLE] * preamble + [model.SFD] + list(body)
        for i, octet in enumerate(wire):
            octets.append((1, int(i in errors), octet, frame if i == preamble else None,
                           slide if i == 0 else None))
        octets += [(0, 0, 0x07, None, None)] * gap
        self.octets.extend(octets)
        self.sent.append(frame)
        return frame

    def random_frame(self, size=None, bad_crc=False, gap=None, slide=None, preamble=None,
                     lead_idle=None, errors=()):
        rng = self.rng
        if size is None:
            size = rng.choice([60, 60, 46, 61, 63, rng.randint(60, 200), rng.randint(1, 59)])
        payload = bytearray(rng.randrange(256) for _ in range(size))
        payload[:2] = len(self.sent).to_bytes(2, "little")[:size]
        body = bytearray(payload) + model.fcs(payload)
        if bad_crc:
            body[rng.randrange(len(body))] ^= 1 << rng.randrange(8)
        return self.queue_frame(
            body,
            preamble=preamble if preamble is not None else rng.choice([7, 7, 7, 6, 5, 2, 1]),
            lead_idle=lead_idle if lead_idle is not None else rng.choice([0, 0, 0, 1]),
            gap=gap if gap is not None else rng.choice([8, 12, 12, 13, 40]),
            slide=slide if slide is not None else rng.randrange(20),
            errors=errors)

    async def wait_idle(self, extra=60):
        while self.octets:
            await self.ref_cycles(20)
        await self.ref_cycles(extra)

    # expectations

    def expected_ts(self, frame):
        """Specification timestamp of a frame, and the true one for comparison.

        The specification takes the time of day of the rising clk_ref edge
        that the recovered edge follows by the DDMTD phase. The true value is
        the time of day, interpolated, at the edge four recovered cycles
        before the one that registered the SFD word.
        """
        phase = frame["phase"]
        base_time = frame["sfd_edge"] - phase * self.lsb_fs
        first = min(self.ref_edges)
        base = first + round((base_time - self.ref_edges[first]) / REF_FS)
        spec = model.rx_timestamp(self.tod_of[base], phase, self.log2n, frame["sfd_lane"],
                                  frame["slide"])
        sample_time = frame["sfd_edge"] - 4 * self.rx_period_fs
        before = first + (sample_time - self.ref_edges[first]) // REF_FS
        rate = (model.CYCLE_SUBNS + self.trim) / model.CYCLE_SUBNS
        true = self.tod_of[before] + (sample_time - self.ref_edges[before]) / FS_PER_SUBNS * rate
        true += (model.LANE_OFFSET_SUBNS if frame["sfd_lane"] else 0)
        true -= frame["slide"] * 0.8 * model.SUBNS_PER_NS
        return spec, self.epoch_of[base], true

    def check_frame(self, frame, got, exact=True, tolerance_ps=None):
        if tolerance_ps is None:
            tolerance_ps = self.lsb_fs / 2000 + 1.5
        words, status = model.rx_expected(frame["body"], self.max_len)
        octets = bytearray()
        for data, keep in words:
            octets.append(data & 0xFF)
            if keep == 3:
                octets.append(data >> 8)
        if frame["code"]:
            status |= model.STATUS_CODE
        tag = f"frame {frame['id']} ({len(frame['body'])} octets, lane {frame['sfd_lane']}, " \
              f"slide {frame['slide']})"
        if bytes(got["octets"]) != bytes(octets):
            self.error(f"{tag}: data differs ({len(got['octets'])} octets, {len(octets)} expected)")
        if got["status"] != status:
            self.error(f"{tag}: status {got['status']:04b}, expected {status:04b}")
        if not got["ts_valid"]:
            self.error(f"{tag}: ts_valid low")
            return
        spec, epoch, true = self.expected_ts(frame)
        value = model.ts_unpack(got["ts"])
        if exact and got["ts"] != spec:
            self.error(f"{tag}: ts {model.ts_text(got['ts'])}, expected {model.ts_text(spec)}")
        if got["epoch"] != epoch:
            self.error(f"{tag}: epoch {got['epoch']}, expected {epoch}")
        error_ps = (value - true) / model.SUBNS_PER_NS * 1000
        if abs(error_ps) > tolerance_ps:
            self.error(f"{tag}: ts {error_ps:.1f} ps from the true SFD time")
        return error_ps

    def check_all(self, exact=True, tolerance_ps=None):
        if len(self.delivered) != len(self.sent):
            self.error(f"{len(self.delivered)} frames delivered, {len(self.sent)} sent")
        worst = 0.0
        for frame, got in zip(self.sent, self.delivered):
            error_ps = self.check_frame(frame, got, exact, tolerance_ps)
            if error_ps is not None:
                worst = max(worst, abs(error_ps))
        return worst

    def check_counters(self, frames):
        dut = self.dut
        expect = {"cnt_rx_frames": len(frames), "cnt_rx_crc_err": 0, "cnt_rx_code_err": 0,
                  "cnt_rx_runt": 0, "cnt_rx_long": 0}
        for got in frames:
            status = got["status"]
            expect["cnt_rx_crc_err"] += bool(status & model.STATUS_CRC)
            expect["cnt_rx_code_err"] += bool(status & model.STATUS_CODE)
            expect["cnt_rx_runt"] += bool(status & model.STATUS_RUNT)
            expect["cnt_rx_long"] += bool(status & model.STATUS_LONG)
        for name, value in expect.items():
            if int(getattr(dut, name).value) != value:
                self.error(f"{name} {int(getattr(dut, name).value)}, expected {value}")
        if self.crc_events != expect["cnt_rx_crc_err"]:
            self.error(f"{self.crc_events} evt_crc_error pulses, {expect['cnt_rx_crc_err']} "
                       "bad frames")


def finish(bench):
    assert not bench.errors, f"{len(bench.errors)} errors, first: {bench.errors[0]}"


@cocotb.test()
async def rx_frames_and_status(dut):
    """Random sizes, runts, long and empty frames, bad CRC and code errors."""
    bench = RxBench(dut, 21, phase_ps=5300)
    await bench.start()
    rng = bench.rng
    for i in range(70):
        kind = rng.random()
        if kind < 0.15:
            bench.random_frame(bad_crc=True)
        elif kind < 0.25:
            # one errored octet anywhere from the preamble to the FCS
            size = rng.randint(20, 80)
            bench.random_frame(size=size, preamble=7, errors=(rng.randrange(size + 12),))
        elif kind < 0.3:
            bench.random_frame(size=rng.choice([1518, 1519, 1600]))
        else:
            bench.random_frame()
    # no data at all, and one to four octets of FCS only
    for size in range(0, 5):
        bench.queue_frame(bytes(rng.randrange(256) for _ in range(size)), gap=12)
    bench.random_frame(size=60)
    await bench.wait_idle()
    bench.check_all()
    bench.check_counters(bench.delivered)
    counts = {name: int(getattr(dut, name).value) for name in
              ["cnt_rx_frames", "cnt_rx_crc_err", "cnt_rx_code_err", "cnt_rx_runt", "cnt_rx_long"]}
    dut._log.info("counters %s", counts)
    if min(counts.values()) < 3:
        bench.error(f"too few frames of some kind: {counts}")
    if int(dut.cnt_ts_mismatch.value) or bench.mismatch_events:
        bench.error("timestamp mismatch on a clean link")
    finish(bench)


@cocotb.test()
async def rx_line_rate_and_max_length(dut):
    """Minimum frames with minimum gaps, then a shorter maximum length."""
    bench = RxBench(dut, 22, phase_ps=9100)
    await bench.start()
    for _ in range(40):
        bench.random_frame(size=60, gap=8, preamble=7, lead_idle=0)
    await bench.wait_idle()
    bench.max_len = 1518
    dut.cfg_max_frame_len.value = 1518
    for size in (1513, 1514, 1515, 60, 1518):
        bench.random_frame(size=size, gap=12)
    await bench.wait_idle()
    bench.check_all()
    bench.check_counters(bench.delivered)
    finish(bench)


@cocotb.test()
async def rx_timestamp_phases(dut):
    """Exact timestamps at phases around every decision point, all lanes and slides."""
    bench = RxBench(dut, 23, phase_ps=300, trim=3)
    bench.step_at = 2600
    await bench.start()
    rng = bench.rng
    phases = [300, 1000, 3950, 4000, 4060, 7940, 8000, 8060, 11940, 12000, 12070, 15960, 0,
              rng.randrange(16000), rng.randrange(16000)]
    slides = list(range(20))
    for phase in phases:
        await bench.set_rx_phase(phase * 1000)
        await bench.ref_cycles(10)
        for _ in range(6):
            bench.random_frame(size=rng.choice([46, 60, 61]), slide=slides.pop(0) if slides
                               else rng.randrange(20))
        await bench.wait_idle(20)
    bench.check_all()
    lanes = {f["sfd_lane"] for f in bench.sent}
    epochs = {g["epoch"] for g in bench.delivered}
    seconds = {g["ts"] >> 46 for g in bench.delivered}
    if lanes != {0, 1} or epochs != {0, 1} or len(seconds) < 2:
        bench.error(f"lanes {lanes}, epochs {epochs}, seconds {seconds}: not all covered")
    finish(bench)


@cocotb.test()
async def rx_timestamp_drift(dut):
    """clk_rx 150 ppm slow: the phase drifts through a whole cycle under traffic."""
    bench = RxBench(dut, 24, phase_ps=2000, rx_period_fs=REF_FS + 2400)
    await bench.start()
    for _ in range(190):
        bench.random_frame(size=bench.rng.choice([46, 60, 80]))
    await bench.wait_idle()
    # Half a phase step, plus 2.4 ps of drift for each of the four recovered
    # cycles taken as 16 ns and for each of up to four cycles of phase age.
    worst = bench.check_all(exact=False, tolerance_ps=bench.lsb_fs / 2000 + 8 * 2.4 + 1)
    phases = {f["phase"] for f in bench.sent}
    dut._log.info("worst timestamp error %.1f ps over %d phases", worst, len(phases))
    if max(phases) - min(phases) < bench.n * 3 // 4:
        bench.error(f"phase only moved over {min(phases)}..{max(phases)}")
    if int(dut.cnt_ts_mismatch.value):
        bench.error("timestamp mismatch under drift")
    finish(bench)


async def reset_test(dut, domain, seed):
    bench = RxBench(dut, seed, phase_ps=6700)
    await bench.start()
    rng = bench.rng
    for _ in range(12):
        bench.random_frame(size=rng.choice([60, 90]), gap=12)
    # one reset inside a frame, whose tail then arrives in the first cycles after it
    cut = bench.random_frame(size=200, gap=12)
    octets = list(bench.octets)
    position = len(octets) - 12 - 150
    octets[position] = octets[position][:3] + (domain, None)
    bench.octets = collections.deque(octets)
    for _ in range(10):
        bench.random_frame(size=rng.choice([60, 90]), gap=12)
    # and one that ends just as a frame starts
    bench.queue_reset(domain)
    first_after = bench.random_frame(size=60, lead_idle=0, preamble=7)
    for _ in range(12):
        bench.random_frame(size=rng.choice([60, 61]))
    await bench.wait_idle(100)

    # Frames near a reset may be lost, or cut with a code error, but none is
    # delivered wrong, and every other one is bound exactly.
    by_id = {}
    for got in bench.delivered:
        ident = int.from_bytes(bytes(got["octets"][:2]), "little")
        if ident >= len(bench.sent):
            bench.error(f"frame delivered that was never sent (id {ident})")
            continue
        by_id.setdefault(ident, []).append(got)

    def near(frame):
        edge = frame.get("sfd_edge")
        return edge is None or any(-60 * REF_FS < edge - at < 60 * REF_FS
                                   for _, at in bench.resets)

    outcome = {}
    for frame in bench.sent:
        copies = by_id.get(frame["id"], [])
        outcome[frame["id"]] = "lost" if not copies else (
            "cut" if copies[0]["status"] & model.STATUS_CODE else "bound")
        if len(copies) > 1:
            bench.error(f"frame {frame['id']} delivered {len(copies)} times")
        if not copies:
            if not near(frame):
                bench.error(f"frame {frame['id']} lost away from the resets")
            continue
        got = copies[0]
        if got["status"] & model.STATUS_CODE and not frame["code"] and near(frame):
            words, _ = model.rx_expected(frame["body"], bench.max_len)
            # the closing word adds one zero octet to the part that got through
            part = bytes(got["octets"][:-1])
            if not got["ts_valid"] or model.words_octets(words)[:len(part)] != part:
                bench.error(f"cut frame {frame['id']} delivered wrong")
            continue
        bench.check_frame(frame, got)
    if len(bench.resets) != 2:
        bench.error(f"{len(bench.resets)} resets applied")
    if int(dut.cnt_ts_mismatch.value) or bench.mismatch_events:
        bench.error("timestamp mismatch after a reset")
    lost = len(bench.sent) - len(bench.delivered)
    dut._log.info("%s resets: %d sent, %d delivered, %s", domain, len(bench.sent),
                  len(bench.delivered),
                  {i: o for i, o in outcome.items() if o != "bound"})
    if outcome[cut["id"]] == "bound" or outcome[first_after["id"]] == "bound":
        bench.error("the frame cut by the reset, or the one starting right after it, was bound")
    if lost > 4:
        bench.error(f"{lost} frames lost around two resets")
    if domain == "rx":
        bench.check_counters(bench.delivered)
    else:
        after = [g for g in bench.delivered if g["cycle"] > max(bench.rst_ref_cycles)]
        bench.check_counters(after)
    finish(bench)


@cocotb.test()
async def rx_reset_rx_domain(dut):
    """Reset of the rx domain alone in mid-traffic."""
    await reset_test(dut, "rx", 25)


@cocotb.test()
async def rx_reset_ref_domain(dut):
    """Reset of the ref domain alone in mid-traffic."""
    await reset_test(dut, "ref", 26)


@cocotb.test()
async def rx_mismatch_and_recovery(dut):
    """A slipped SFD number gives one unbound frame, then binding resumes."""
    bench = RxBench(dut, 27, phase_ps=12500)
    await bench.start()
    for _ in range(4):
        bench.random_frame(size=60)
    await bench.wait_idle()
    # the ref side numbering slips by one, as a lost or extra toggle would make it
    await RisingEdge(dut.clk_ref)
    await Timer(4, unit="ns")
    dut.rx_ts.head_num_reg.value = (int(dut.rx_ts.head_num_reg.value) + 1) % 8
    for _ in range(5):
        bench.random_frame(size=60)
    await bench.wait_idle()
    # no DDMTD phase: unbound without a mismatch
    bench.phase_valid = 0
    await bench.ref_cycles(10)
    unphased = bench.random_frame(size=60)
    await bench.wait_idle()
    bench.phase_valid = 1
    await bench.ref_cycles(10)
    bench.random_frame(size=60)
    await bench.wait_idle()

    if len(bench.delivered) != len(bench.sent):
        bench.error(f"{len(bench.delivered)} of {len(bench.sent)} frames delivered")
    for index, (frame, got) in enumerate(zip(bench.sent, bench.delivered)):
        if index in (4, unphased["id"]):
            if got["ts_valid"]:
                bench.error(f"frame {index} bound although it should not be")
            continue
        bench.check_frame(frame, got)
    if int(dut.cnt_ts_mismatch.value) != 1 or bench.mismatch_events != 1:
        bench.error(f"cnt_ts_mismatch {int(dut.cnt_ts_mismatch.value)}, "
                    f"{bench.mismatch_events} events, expected one")
    finish(bench)


@cocotb.test()
async def rx_phase_dither(dut):
    """DDMTD phase flipping each cycle across an edge-choice boundary."""
    bench = RxBench(dut, 28, phase_ps=4000)
    await bench.start()
    quarter = bench.n // 4
    checked = 0
    for phase_ps, pair in ((4000, (quarter - 1, quarter)),
                           (12000, (3 * quarter - 1, 3 * quarter)),
                           (0, (bench.n - 1, 0))):
        await bench.set_rx_phase(phase_ps * 1000)
        bench.phase_override = lambda cycle, pair=pair: pair[cycle % 2]
        await bench.ref_cycles(10)
        start = len(bench.sent)
        for _ in range(10):
            bench.random_frame(size=60)
        await bench.wait_idle(20)
        for frame, got in zip(bench.sent[start:], bench.delivered[start:]):
            # either phase of the pair is a true reading, so either result is right
            candidates = []
            for phase in pair:
                frame["phase"] = phase
                candidates.append(bench.expected_ts(frame)[0])
            if not got["ts_valid"] or got["ts"] not in candidates:
                bench.error(f"frame {frame['id']} at {phase_ps} ps: ts "
                            f"{model.ts_text(got['ts'])}, expected one of "
                            f"{[model.ts_text(c) for c in candidates]}")
            checked += 1
    if checked != 30 or len(bench.delivered) != len(bench.sent):
        bench.error(f"{checked} frames checked, {len(bench.delivered)} of {len(bench.sent)} "
                    "delivered")
    finish(bench)


@cocotb.test()
async def rx_timestamp_first_ns_of_second(dut):
    """Timestamps whose nanoseconds fall in the first 16 ns of a second, and just before it."""
    bench = RxBench(dut, 29, phase_ps=300)
    await bench.start()
    second = 57 * model.SUBNS_PER_SEC
    cases = [(300, 7, 0), (4060, 6, 19), (8000, 7, 7), (12070, 6, 0), (15960, 7, 19),
             (11000, 2, 3)]
    for phase_ps, preamble, slide in cases:
        await bench.set_rx_phase(phase_ps * 1000)
        await bench.ref_cycles(10)
        # The frame's timestamp is about 200 ns after the time of day set
        # here, so the sweep in 16 ns steps puts exactly one frame of each
        # case in the first cycle of the second.
        for step in range(-5, 6):
            await bench.wait_idle(10)
            fraction = bench.rng.randrange(model.SUBNS_PER_NS)
            bench.tod_now = second - (200 + 16 * step) * model.SUBNS_PER_NS + fraction
            await bench.ref_cycles(10)
            bench.random_frame(size=60, preamble=preamble, lead_idle=0, slide=slide)
    await bench.wait_idle()
    bench.check_all()

    first_cycle = set()
    before = 0
    for frame in bench.sent:
        if "phase" not in frame:
            continue
        spec = bench.expected_ts(frame)[0]
        offset = model.ts_unpack(spec) - second
        if 0 <= offset < model.CYCLE_SUBNS:
            first_cycle.add((frame["sfd_lane"], frame["slide"], frame["phase"]))
        elif -model.CYCLE_SUBNS <= offset < 0:
            before += 1
    dut._log.info("%d cases in the first 16 ns of the second, %d frames in the 16 ns before",
                  len(first_cycle), before)
    if len(first_cycle) < len(cases) or before < len(cases) - 1:
        bench.error(f"only {len(first_cycle)} cases in the first 16 ns and {before} frames "
                    "in the 16 ns before the second")
    if int(dut.cnt_ts_mismatch.value) or bench.mismatch_events:
        bench.error("timestamp mismatch")
    finish(bench)


@cocotb.test()
async def rx_sfd_guard_after_flush(dut):
    """SFDs in the first 8 clk_rx cycles after the FIFO's write side comes back are ignored.

    A ref reset flushes the FIFO while MAC RX runs on, and a frame follows
    each reset at a lead that moves its SFD one octet later each time, so
    the SFDs sweep the rise of wr_active. An SFD registered at edge w + k,
    with wr_active high from edge w, must be dropped for k up to 7 and bound
    exactly from k = 9 on. The description does not say whether the edge of
    the rise counts as one of the 8 cycles, so k = 8 may go either way.
    """
    bench = RxBench(dut, 30, phase_ps=6100)
    await bench.start()
    rises = []

    async def watch_write_side():
        active = 1
        while True:
            await FallingEdge(dut.clk_rx)
            now = int(dut.fifo_wr_active.value)
            if now and not active:
                rises.append(bench.rx_cycle)
            active = now

    cocotb.start_soon(watch_write_side())
    trials = []
    for lead in range(2, 72):
        await bench.wait_idle(40)
        bench.queue_reset("ref", lead)
        frame = bench.random_frame(size=60, preamble=7, lead_idle=0, slide=lead % 20)
        trials.append((len(rises), frame))
    await bench.wait_idle(100)

    by_id = {}
    for got in bench.delivered:
        by_id.setdefault(int.from_bytes(bytes(got["octets"][:2]), "little"), []).append(got)
    seen = {"dropped": set(), "bound": set()}
    for rises_before, frame in trials:
        if len(rises) <= rises_before:
            bench.error(f"frame {frame['id']}: no rise of wr_active after its reset")
            continue
        offset = frame["sfd_rx_cycle"] + 1 - rises[rises_before]
        copies = by_id.get(frame["id"], [])
        if len(copies) > 1:
            bench.error(f"frame {frame['id']} delivered {len(copies)} times")
        if offset <= 7 and copies:
            bench.error(f"frame {frame['id']} with its SFD {offset} cycles after the rise was taken")
        elif offset >= 9 and not copies:
            bench.error(f"frame {frame['id']} with its SFD {offset} cycles after the rise was lost")
        elif offset >= 9 or (offset == 8 and copies):
            bench.check_frame(frame, copies[0])
        seen["bound" if copies else "dropped"].add(offset)
    dut._log.info("SFD offsets dropped %s, bound %s", sorted(seen["dropped"]),
                  sorted(seen["bound"]))
    swept = seen["dropped"] | seen["bound"]
    if not {-1, 0, 1, 7, 8, 9} <= swept:
        bench.error(f"the sweep missed the guard window: offsets {sorted(swept)}")
    if int(dut.cnt_ts_mismatch.value) or bench.mismatch_events:
        bench.error("timestamp mismatch after a flush")
    finish(bench)


@cocotb.test()
async def rx_runt_burst(dut):
    """Empty frames with one-octet preambles, an SFD every two cycles, all bound exactly.

    This is the densest SFD rate MAC RX takes, so it is where a frame would
    come closest to reaching the lookup after its capture left the queue.
    """
    bench = RxBench(dut, 31, phase_ps=9700)
    await bench.start()
    for _ in range(4):
        bench.random_frame(size=60, gap=12)
    await bench.wait_idle()
    for _ in range(24):
        bench.queue_frame(b"", preamble=1, gap=2)
    for _ in range(6):
        bench.random_frame(size=60, gap=12, preamble=7)
    await bench.wait_idle(100)

    sfd_cycles = [f["sfd_rx_cycle"] for f in bench.sent[4:28] if "sfd_rx_cycle" in f]
    spacing = {b - a for a, b in zip(sfd_cycles, sfd_cycles[1:])}
    if spacing != {2}:
        bench.error(f"the burst's SFDs were {sorted(spacing)} cycles apart, not 2")
    bench.check_all()
    if int(dut.cnt_ts_mismatch.value) or bench.mismatch_events:
        bench.error(f"cnt_ts_mismatch {int(dut.cnt_ts_mismatch.value)}, "
                    f"{bench.mismatch_events} events in a clean burst")
    finish(bench)
