"""Host stream tests against a frame-level model of the specification."""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge, Timer

PERIOD_NS = 16
FIFO_WORDS = 1024
TX_DESCRIPTORS = 32
RX_DESCRIPTORS = 64
STATUS_CRC, STATUS_CODE, STATUS_RUNT, STATUS_LONG = 1, 2, 4, 8


def words_of(length, width):
    return (length + width - 1) // width


class Env:
    """Drivers and monitors for both streams, stepped one cycle at a time."""

    def __init__(self, dut, seed):
        self.dut = dut
        self.ports = int(dut.NUM_PORTS.value)
        self.rng = random.Random(seed)
        self.cycle = 0
        self.rst = 0
        self.cnt_clear = 0
        # host TX side
        self.tx_frames = []            # frames to offer: (dest, bytes)
        self.tx_beat = None            # beat on the bus: (frame index, beat index)
        self.tx_index = 0
        self.tx_valid_prob = 0.9
        self.tx_done = []              # (dest, bytes) fully taken, in order
        self.tx_first_take_cycle = {}
        self.tx_aborted = 0
        self.mac_ready_prob = [1.0] * self.ports
        self.mac_frames = [[] for _ in range(self.ports)]
        self.mac_partial = [None] * self.ports
        # host RX side
        self.rx_frames = [[] for _ in range(self.ports)]   # (bytes, status, fwd, delay)
        self.rx_state = [None] * self.ports
        self.rx_gap = [0] * self.ports
        self.rx_offered = [[] for _ in range(self.ports)]
        self.rx_continue_after_reset = False
        self.host_ready_prob = 1.0
        self.host_frames = []          # (dest, bytes)
        self.host_partial = None
        self.decision_cycles = [[] for _ in range(self.ports)]

    # ---- drive -------------------------------------------------------------
    def drive_tx(self):
        dut = self.dut
        if self.rst:
            dut.s_axis_tvalid.value = 0
            return
        if self.tx_beat is None and self.tx_index < len(self.tx_frames):
            if self.rng.random() < self.tx_valid_prob:
                self.tx_beat = (self.tx_index, 0)
        if self.tx_beat is None:
            dut.s_axis_tvalid.value = 0
            return
        index, beat = self.tx_beat
        dest, data = self.tx_frames[index]
        chunk = data[beat * 4:beat * 4 + 4]
        last = (beat + 1) * 4 >= len(data)
        dut.s_axis_tvalid.value = 1
        dut.s_axis_tdata.value = int.from_bytes(chunk.ljust(4, b"\0"), "little")
        dut.s_axis_tkeep.value = (1 << len(chunk)) - 1 if last else 0xF
        dut.s_axis_tlast.value = int(last)
        dut.s_axis_tdest.value = dest

    def drive_rx(self):
        valid = first = last = fwd_valid = fwd = 0
        data = keep = status = 0
        for p in range(self.ports):
            state = self.rx_state[p]
            if state is None and self.rx_gap[p] <= 0 and self.rx_frames[p]:
                frame = self.rx_frames[p].pop(0)
                state = self.rx_state[p] = {"frame": frame, "word": 0, "after": None}
                self.rx_offered[p].append(frame)
            if state is None:
                self.rx_gap[p] -= 1
                continue
            payload, frame_status, frame_fwd, delay = state["frame"]
            if state["after"] is None:
                word = state["word"]
                chunk = payload[word * 2:word * 2 + 2]
                is_last = (word + 1) * 2 >= len(payload)
                valid |= 1 << p
                first |= int(word == 0) << p
                last |= int(is_last) << p
                data |= int.from_bytes(chunk.ljust(2, b"\0"), "little") << (16 * p)
                keep |= (1 if len(chunk) == 1 else 3) << (2 * p)
                if is_last:
                    status |= frame_status << (4 * p)
                    state["after"] = 0
                state["word"] = word + 1
            else:
                state["after"] += 1
                if delay is None and state["after"] == 4:
                    self.rx_state[p] = None
                elif state["after"] == delay:
                    fwd_valid |= 1 << p
                    fwd |= int(frame_fwd) << p
                    self.decision_cycles[p].append(self.cycle)
                    self.rx_state[p] = None
                    self.rx_gap[p] = self.rng.randrange(12, 20) - delay
        dut = self.dut
        dut.s_rx_valid.value = valid
        dut.s_rx_first.value = first
        dut.s_rx_last.value = last
        dut.s_rx_data.value = data
        dut.s_rx_keep.value = keep
        dut.s_rx_status.value = status
        dut.host_fwd_valid.value = fwd_valid
        dut.host_fwd.value = fwd

    def drive(self):
        dut = self.dut
        dut.rst.value = self.rst
        dut.cnt_clear.value = self.cnt_clear
        self.drive_tx()
        ready = 0
        for p in range(self.ports):
            ready |= int(self.rng.random() < self.mac_ready_prob[p]) << p
        dut.m_tx_ready.value = ready
        dut.m_axis_tready.value = int(self.rng.random() < self.host_ready_prob)
        self.drive_rx()

    # ---- sample ------------------------------------------------------------
    def sample(self):
        dut = self.dut
        if self.rst:
            assert int(dut.s_axis_tready.value) == 0, "s_axis_tready in reset"
            assert int(dut.m_axis_tvalid.value) == 0, "m_axis_tvalid in reset"
            if self.tx_beat is not None:
                self.tx_aborted += 1
                self.tx_index = self.tx_beat[0] + 1
                self.tx_beat = None
            self.mac_partial = [None] * self.ports
            self.host_partial = None
            return
        if self.tx_beat is not None and int(dut.s_axis_tready.value):
            index, beat = self.tx_beat
            dest, data = self.tx_frames[index]
            if beat == 0:
                self.tx_first_take_cycle[index] = self.cycle
            if (beat + 1) * 4 >= len(data):
                self.tx_done.append((dest, data))
                self.tx_index = index + 1
                self.tx_beat = None
            else:
                self.tx_beat = (index, beat + 1)
        valid = int(dut.m_tx_valid.value)
        ready = int(dut.m_tx_ready.value)
        if valid & ready:
            tx_data = int(dut.m_tx_data.value)
            tx_first = int(dut.m_tx_first.value)
            tx_last = int(dut.m_tx_last.value)
            tx_keep = int(dut.m_tx_keep.value)
            for p in range(self.ports):
                if not (valid & ready) >> p & 1:
                    continue
                word = (tx_data >> (16 * p)) & 0xFFFF
                nbytes = 1 if ((tx_keep >> (2 * p)) & 3) == 1 else 2
                if tx_first >> p & 1:
                    assert self.mac_partial[p] is None, f"port {p}: first inside a frame"
                    self.mac_partial[p] = b""
                assert self.mac_partial[p] is not None, f"port {p}: word outside a frame"
                self.mac_partial[p] += word.to_bytes(2, "little")[:nbytes]
                if tx_last >> p & 1:
                    self.mac_frames[p].append(self.mac_partial[p])
                    self.mac_partial[p] = None
        if int(dut.m_axis_tvalid.value) and int(dut.m_axis_tready.value):
            keep = int(dut.m_axis_tkeep.value)
            nbytes = bin(keep).count("1")
            assert keep == (1 << nbytes) - 1, f"tkeep {keep:x} not contiguous"
            chunk = int(dut.m_axis_tdata.value).to_bytes(4, "little")[:nbytes]
            dest = int(dut.m_axis_tdest.value)
            if self.host_partial is None:
                self.host_partial = [dest, b""]
            assert self.host_partial[0] == dest, "tdest changed inside a frame"
            self.host_partial[1] += chunk
            if int(dut.m_axis_tlast.value):
                self.host_frames.append(tuple(self.host_partial))
                self.host_partial = None

    async def step(self, cycles=1):
        for _ in range(cycles):
            await RisingEdge(self.dut.clk)
            self.cycle += 1
            self.drive()
            await FallingEdge(self.dut.clk)
            self.sample()

    async def wait_for(self, condition, limit):
        for _ in range(limit):
            if condition():
                return
            await self.step()
        assert condition(), "timed out"

    def tx_idle(self):
        return self.tx_index >= len(self.tx_frames) and self.tx_beat is None

    def rx_idle(self):
        return all(s is None and not f for s, f in zip(self.rx_state, self.rx_frames))

    def counter(self, name, port=0):
        return (int(getattr(self.dut, name).value) >> (32 * port)) & 0xFFFFFFFF


async def setup(dut, seed, max_len=1522):
    dut.rst.value = 1
    dut.cfg_max_frame_len.value = max_len
    for name in ["s_axis_tvalid", "s_axis_tdata", "s_axis_tkeep", "s_axis_tlast", "s_axis_tdest",
                 "m_tx_ready", "s_rx_valid", "s_rx_first", "s_rx_last", "s_rx_data", "s_rx_keep",
                 "s_rx_status", "host_fwd_valid", "host_fwd", "m_axis_tready", "cnt_clear"]:
        getattr(dut, name).value = 0
    await Timer(1, unit="ns")
    Clock(dut.clk, PERIOD_NS, unit="ns").start()
    env = Env(dut, seed)
    env.rst = 1
    await env.step(8)
    env.rst = 0
    await env.step(2)
    return env


def random_payload(rng, length):
    return bytes(rng.randrange(256) for _ in range(length))


def tx_expected(env, frames, max_len):
    """Per-port frames and counters from the drop rules."""
    expected = [[] for _ in range(env.ports)]
    counts = {"drop_port": 0, "drop_len": [0] * env.ports, "drop_full": [0] * env.ports}
    for dest, data in frames:
        if dest >= env.ports:
            counts["drop_port"] += 1
        elif len(data) == 0 or len(data) > max_len - 4:
            counts["drop_len"][dest] += 1
        elif words_of(len(data), 4) > FIFO_WORDS:
            counts["drop_full"][dest] += 1
        else:
            expected[dest].append(data)
    return expected, counts


def check_tx(env, expected, counts):
    for p in range(env.ports):
        got = env.mac_frames[p]
        assert len(got) == len(expected[p]), \
            f"port {p}: {len(got)} frames at the MAC, expected {len(expected[p])}"
        for i, (a, b) in enumerate(zip(got, expected[p])):
            assert a == b, f"port {p} frame {i}: {len(a)} bytes differ from {len(b)} expected"
        assert env.counter("cnt_tx_frames", p) == len(expected[p])
        assert env.counter("cnt_tx_drop_len", p) == counts["drop_len"][p]
        assert env.counter("cnt_tx_drop_full", p) == counts["drop_full"][p]
    assert env.counter("cnt_tx_drop_port") == counts["drop_port"]


@cocotb.test()
async def tx_random_frames(dut):
    """Random sizes and ports with random MAC backpressure, drops counted."""
    env = await setup(dut, 11)
    rng = env.rng
    for _ in range(120):
        length = rng.choice([0, 1, 2, 3, 5, 59, 60, 64, 1518, 1519, 1600]) \
            if rng.random() < 0.25 else rng.randrange(1, 400)
        env.tx_frames.append((rng.randrange(2), random_payload(rng, length)))
    env.mac_ready_prob = [0.6, 0.9][:env.ports]
    await env.wait_for(env.tx_idle, 40000)
    await env.step(1200)
    expected, counts = tx_expected(env, env.tx_frames, 1522)
    check_tx(env, expected, counts)
    dut._log.info(f"{sum(map(len, expected))} frames delivered, drops: {counts}")


@cocotb.test()
async def tx_line_rate(dut):
    """Both ports stay busy when the host streams back to back."""
    env = await setup(dut, 12)
    rng = env.rng
    length = 1000
    for i in range(40):
        env.tx_frames.append((i % env.ports, random_payload(rng, length)))
    env.tx_valid_prob = 1.0
    start = env.cycle
    await env.wait_for(lambda: sum(map(len, env.mac_frames)) == 40, 40000)
    elapsed = env.cycle - start
    ideal = 40 * words_of(length, 2) // env.ports
    dut._log.info(f"{elapsed} cycles for 40 frames, ideal {ideal}")
    assert elapsed < ideal * 1.05 + 600, f"{elapsed} cycles, ideal {ideal}"
    expected, counts = tx_expected(env, env.tx_frames, 1522)
    check_tx(env, expected, counts)


@cocotb.test()
async def tx_frames_that_cannot_fit(dut):
    """With a large maximum, a frame over the FIFO size is dropped, 4 KB exactly fits."""
    env = await setup(dut, 13, max_len=9000)
    rng = env.rng
    for length in [4096, 4097, 5000, 300, 4096]:
        env.tx_frames.append((0, random_payload(rng, length)))
    env.mac_ready_prob = [1.0] * env.ports
    await env.wait_for(env.tx_idle, 40000)
    await env.step(3000)
    expected, counts = tx_expected(env, env.tx_frames, 9000)
    check_tx(env, expected, counts)


@cocotb.test()
async def tx_stuck_port_does_not_block(dut):
    """A port whose MAC never takes a word costs one stall, then its frames drop."""
    env = await setup(dut, 14)
    if env.ports < 2:
        dut._log.info("one port: the stuck port case is the same as a full FIFO, checked below")
    rng = env.rng
    stuck = env.ports - 1
    env.mac_ready_prob = [1.0] * env.ports
    env.mac_ready_prob[stuck] = 0.0
    for i in range(60):
        env.tx_frames.append((i % env.ports, random_payload(rng, rng.randrange(200, 500))))
    await env.wait_for(env.tx_idle, 20000)
    taken_at = env.cycle
    # the stuck port keeps what fits, in order, and drops the rest
    stored, used = [], 0
    for dest, data in env.tx_frames:
        if dest == stuck:
            if used + words_of(len(data), 4) <= FIFO_WORDS and len(stored) < TX_DESCRIPTORS:
                stored.append(data)
                used += words_of(len(data), 4)
    stuck_sent = sum(1 for d, _ in env.tx_frames if d == stuck)
    assert env.counter("cnt_tx_drop_full", stuck) == stuck_sent - len(stored)
    # one stall of STALL_LIMIT at most, then the other port runs freely
    limit = int(dut.STALL_LIMIT.value)
    bytes_in = sum(len(d) for _, d in env.tx_frames)
    assert taken_at < bytes_in // 4 + 2 * limit + 400, f"host stream took {taken_at} cycles"
    # release the stuck port, everything stored comes out intact
    env.mac_ready_prob[stuck] = 1.0
    await env.step(3000)
    for p in range(env.ports):
        want = stored if p == stuck else [d for dest, d in env.tx_frames if dest == p]
        assert env.mac_frames[p] == want, f"port {p}: frames differ"


@cocotb.test()
async def tx_reset_mid_frame(dut):
    """Reset inside a frame, then a beat in the first cycle after reset."""
    env = await setup(dut, 15)
    rng = env.rng
    for _ in range(20):
        env.tx_frames.append((rng.randrange(env.ports), random_payload(rng, rng.randrange(100, 600))))
    env.mac_ready_prob = [0.5] * env.ports
    await env.wait_for(lambda: env.tx_beat is not None and env.tx_beat[1] > 20, 5000)
    env.rst = 1
    await env.step(4)
    env.rst = 0
    # frames after the reset, the first beat offered in the first cycle out of reset
    resume = env.tx_index
    env.tx_frames = env.tx_frames[:resume]
    for _ in range(10):
        env.tx_frames.append((rng.randrange(env.ports), random_payload(rng, rng.randrange(60, 300))))
    env.tx_beat = (resume, 0)
    env.mac_frames = [[] for _ in range(env.ports)]
    await env.step()
    assert env.tx_first_take_cycle.get(resume) == env.cycle, "first beat after reset not taken"
    await env.wait_for(env.tx_idle, 20000)
    expected, counts = tx_expected(env, env.tx_frames[resume:], 1522)
    await env.wait_for(lambda: sum(map(len, env.mac_frames)) >= sum(map(len, expected)), 20000)
    await env.step(20)
    check_tx(env, expected, counts)
    assert env.tx_aborted == 1


def rx_outcome(frame, max_len):
    payload, status, fwd, _ = frame
    if not fwd:
        return None
    if status & (STATUS_CRC | STATUS_CODE | STATUS_RUNT):
        return "crc"
    if status & STATUS_LONG or len(payload) > max_len - 4:
        return "long"
    return "keep"


def make_rx_frame(rng, max_len):
    length = rng.choice([60, 61, 62, 63, 64, 1517, 1518, 1519, 1530]) \
        if rng.random() < 0.2 else rng.randrange(60, 700)
    status = 0
    if rng.random() < 0.1:
        status |= rng.choice([STATUS_CRC, STATUS_CODE, STATUS_RUNT])
    if length > max_len - 4 and rng.random() < 0.5:
        status |= STATUS_LONG
    return (random_payload(rng, length), status, rng.random() < 0.85, rng.randrange(1, 5))


def check_rx(env, max_len):
    for p in range(env.ports):
        outcomes = [rx_outcome(f, max_len) for f in env.rx_offered[p]]
        keep = [f[0] for f, o in zip(env.rx_offered[p], outcomes) if o == "keep"]
        got = [data for dest, data in env.host_frames if dest == p]
        overflow = env.counter("cnt_rx_drop_overflow", p)
        # overflow may drop a kept frame, but only counted, and never reorder
        position = 0
        for data in got:
            while position < len(keep) and keep[position] != data:
                position += 1
            assert position < len(keep), f"port {p}: frame not expected or out of order"
            position += 1
        assert len(keep) - len(got) == overflow, \
            f"port {p}: {len(keep)} kept, {len(got)} delivered, {overflow} overflow"
        assert env.counter("cnt_rx_frames", p) == len(got)
        assert env.counter("cnt_rx_drop_crc", p) == outcomes.count("crc")
        assert env.counter("cnt_rx_drop_long", p) == outcomes.count("long")
    return sum(len(x) for x in env.rx_offered)


@cocotb.test()
async def rx_line_rate_all_ports(dut):
    """Every port at line rate with random host backpressure, drops counted."""
    env = await setup(dut, 21)
    rng = env.rng
    for p in range(env.ports):
        env.rx_frames[p] = [make_rx_frame(rng, 1522) for _ in range(60)]
    env.host_ready_prob = 0.9
    await env.wait_for(env.rx_idle, 60000)
    env.host_ready_prob = 1.0
    await env.step(600)
    offered = check_rx(env, 1522)
    overflow = sum(env.counter("cnt_rx_drop_overflow", p) for p in range(env.ports))
    assert overflow == 0, f"{overflow} frames lost to overflow at 90% host ready"
    dut._log.info(f"{offered} frames offered, {len(env.host_frames)} to the host")


@cocotb.test()
async def rx_overflow_and_round_robin(dut):
    """A stopped host fills the stores, later frames are counted, ports then alternate."""
    env = await setup(dut, 22)
    rng = env.rng
    for p in range(env.ports):
        env.rx_frames[p] = [(random_payload(rng, rng.randrange(200, 400)), 0, True, 2)
                            for _ in range(20)]
    env.host_ready_prob = 0.0
    await env.wait_for(env.rx_idle, 60000)
    await env.step(10)
    fits = []
    for p in range(env.ports):
        used, count = 0, 0
        for payload, _, _, _ in env.rx_offered[p]:
            words = words_of(len(payload), 4)
            if used + words <= FIFO_WORDS and count < RX_DESCRIPTORS:
                used += words
                count += 1
        fits.append(count)
        assert env.counter("cnt_rx_drop_overflow", p) == 20 - count
    env.host_ready_prob = 1.0
    await env.step(4000)
    check_rx(env, 1522)
    order = [dest for dest, _ in env.host_frames]
    if env.ports == 2:
        both = 2 * min(fits)
        assert order[:both] == [0, 1] * min(fits) or order[:both] == [1, 0] * min(fits), \
            f"ports did not alternate: {order}"


@cocotb.test()
async def rx_reset_mid_frame(dut):
    """Reset inside a frame, the frame's remaining words are ignored after it."""
    env = await setup(dut, 23)
    rng = env.rng
    env.rx_frames[0] = [(random_payload(rng, 300), 0, True, 2)]
    await env.wait_for(lambda: env.rx_state[0] is not None and env.rx_state[0]["word"] > 40, 500)
    env.rst = 1
    await env.step(3)
    env.rst = 0
    # the frame engine shares the reset, so the cut frame gets no decision
    payload, status, fwd, _ = env.rx_state[0]["frame"]
    env.rx_state[0]["frame"] = (payload, status, fwd, None)
    env.host_ready_prob = 1.0
    env.rx_offered[0] = []
    env.rx_frames[0] = [(random_payload(rng, rng.randrange(60, 300)), 0, True, 3)
                        for _ in range(5)]
    await env.wait_for(env.rx_idle, 5000)
    await env.step(300)
    got = [data for dest, data in env.host_frames]
    assert got == [f[0] for f in env.rx_offered[0]], "frames after reset differ"
    assert env.counter("cnt_rx_frames", 0) == 5


@cocotb.test()
async def counters_clear_with_increment(dut):
    """A clear in the cycle of a count leaves 1, a clear alone leaves 0."""
    env = await setup(dut, 24)
    rng = env.rng
    env.rx_frames[0] = [(random_payload(rng, 100), 0, True, 2) for _ in range(3)]
    await env.wait_for(lambda: len(env.decision_cycles[0]) == 2, 2000)
    await env.step(30)
    assert env.counter("cnt_rx_frames", 0) == 2
    # clear exactly in the decision cycle of the third frame
    await env.wait_for(lambda: env.rx_state[0] is not None and env.rx_state[0]["after"] == 1, 2000)
    env.cnt_clear = 1
    await env.step()
    env.cnt_clear = 0
    assert env.decision_cycles[0][-1] == env.cycle
    await env.step(30)
    assert env.counter("cnt_rx_frames", 0) == 1
    env.cnt_clear = 1
    await env.step()
    env.cnt_clear = 0
    await env.step(2)
    assert env.counter("cnt_rx_frames", 0) == 0


@cocotb.test()
async def latencies(dut):
    """Cycles from the last TX beat to the MAC, and from an RX decision to m_axis."""
    env = await setup(dut, 25)
    env.tx_valid_prob = 1.0
    env.tx_frames = [(0, random_payload(env.rng, 40))]
    await env.wait_for(env.tx_idle, 200)
    last_taken = env.cycle
    await env.wait_for(lambda: int(dut.m_tx_valid.value) & 1, 50)
    tx_latency = env.cycle - last_taken
    env.rx_frames[0] = [(random_payload(env.rng, 60), 0, True, 2)]
    await env.wait_for(lambda: env.decision_cycles[0], 200)
    decided = env.cycle
    await env.wait_for(lambda: int(dut.m_axis_tvalid.value), 50)
    rx_latency = env.cycle - decided
    dut._log.info(f"TX last beat to m_tx_valid {tx_latency} cycles, "
                  f"RX decision to m_axis_tvalid {rx_latency} cycles")
    assert tx_latency == 5 and rx_latency == 3
