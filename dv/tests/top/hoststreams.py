"""AXI4-Stream host traffic in both directions, with backpressure."""

import struct

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge


ETHERTYPE_TEST = 0x88B5


def test_frame(rng, length, port, number):
    dst = bytes([0x02, 0xAA, 0xBB, 0xCC, 0xDD, port])
    src = bytes([0x02, 0x11, 0x22, 0x33, 0x44, 0x55])
    body = struct.pack(">HI", ETHERTYPE_TEST, number)
    return dst + src + body + bytes(rng.getrandbits(8) for _ in range(max(0, length - 20)))


class HostStreams:
    def __init__(self, env, rng):
        self.env = env
        self.rng = rng
        self.dut = env.dut
        self.clk = env.dut.clk_ref
        self.received = []

    async def send(self, frame, port=0):
        dut = self.dut
        beats = [frame[i:i + 4] for i in range(0, len(frame), 4)]
        for n, beat in enumerate(beats):
            while self.rng.random() < 0.3:
                dut.s_axis_tvalid.value = 0
                await RisingEdge(self.clk)
            dut.s_axis_tdata.value = int.from_bytes(beat.ljust(4, b"\0"), "little")
            dut.s_axis_tkeep.value = (1 << len(beat)) - 1
            dut.s_axis_tlast.value = int(n == len(beats) - 1)
            dut.s_axis_tdest.value = port
            dut.s_axis_tvalid.value = 1
            while True:
                await ReadOnly()
                ready = dut.s_axis_tready.value == 1
                await RisingEdge(self.clk)
                if ready:
                    break
        dut.s_axis_tvalid.value = 0

    async def receive_loop(self, stop):
        dut = self.dut
        frame = bytearray()
        while not stop():
            dut.m_axis_tready.value = int(self.rng.random() < 0.6)
            await ReadOnly()
            if dut.m_axis_tvalid.value == 1 and dut.m_axis_tready.value == 1:
                keep = int(dut.m_axis_tkeep.value)
                data = int(dut.m_axis_tdata.value).to_bytes(4, "little")
                last = dut.m_axis_tlast.value == 1
                if not last and keep != 0xF:
                    self.env.fail(f"m_axis tkeep {keep:#x} before the last beat")
                if keep not in (0x1, 0x3, 0x7, 0xF):
                    self.env.fail(f"m_axis tkeep {keep:#x} not contiguous from bit 0")
                frame += data[:bin(keep).count("1")]
                if last:
                    self.received.append((int(dut.m_axis_tdest.value), bytes(frame)))
                    frame = bytearray()
            await RisingEdge(self.clk)
        dut.m_axis_tready.value = 1

    async def run(self, frames=24, port=0):
        env = self.env
        far = env.far[port]
        rng = self.rng
        to_block = []
        lengths = [60, 61, 62, 63, 64, 1514, 1518] + [rng.randint(14, 1514) for _ in range(frames)]
        for n, length in enumerate(lengths):
            frame = test_frame(rng, length, port, 1000 + n)
            # the line pads to 60 bytes and the receiver cannot tell padding from data
            to_block.append(frame + bytes(max(0, 60 - len(frame))))
            far.send_raw(frame)
        # a corrupt FCS and an over-long frame never reach the host
        bad = test_frame(rng, 200, port, 1)
        far.tx.queue(bad + bytes(4))
        far.send_raw(test_frame(rng, 1600, port, 2))
        done = False
        receiver = cocotb.start_soon(self.receive_loop(lambda: done))
        from_host = []
        for n in range(frames):
            length = rng.choice([14, 40, 59, 60, 64, 100, 1514, rng.randint(14, 1514)])
            frame = test_frame(rng, length, 0x20 + port, 5000 + n)
            from_host.append(frame)
            await self.send(frame, port)
        for _ in range(200):
            await env.wait_cycles(1024)
            sent = [f for _, f in far.frames_in if f[12:14] == struct.pack(">H", ETHERTYPE_TEST)]
            if len(self.received) >= len(to_block) and len(sent) >= len(from_host):
                break
        await env.wait_cycles(4096)
        done = True
        await receiver
        got = [f for d, f in self.received]
        if got != to_block:
            first = next((i for i, (a, b) in enumerate(zip(got, to_block)) if a != b),
                         min(len(got), len(to_block)))
            detail = ""
            if first < min(len(got), len(to_block)):
                a, b = got[first], to_block[first]
                byte = next((i for i, (x, y) in enumerate(zip(a, b)) if x != y), min(len(a), len(b)))
                detail = (f"; frame {first}: {len(a)} bytes received, {len(b)} sent, first "
                          f"difference at byte {byte}: {a[byte:byte + 8].hex()} for "
                          f"{b[byte:byte + 8].hex()}")
            env.fail(f"host RX: {len(got)} frames received, {len(to_block)} expected{detail}")
        if any(d != port for d, _ in self.received):
            env.fail("host RX tdest is not the port number")
        sent = [f for _, f in far.frames_in if f[12:14] == struct.pack(">H", ETHERTYPE_TEST)]
        padded = [f + bytes(max(0, 60 - len(f))) for f in from_host]
        if sent != padded:
            env.fail(f"host TX: {len(sent)} frames on the line, {len(padded)} expected")
