"""Transmit path: ordered sets, encoding, fixed latency, and idle in and after reset."""

import random
import sys
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))

from sqmodel import code8b10b as m  # noqa: E402
from sqmodel.pcs import TxModel  # noqa: E402

LATENCY = 4  # SQ_PCS_TX_LATENCY: driven in cycle c, sampled by the SerDes at edge c + 4


def idle_stim(xmit="DATA", cfg=0):
    return dict(en=(0, 0), er=(0, 0), d=(0, 0), xmit=xmit, cfg=cfg)


def frame_stim(payload, xmit="DATA", errors=(), extend=0, extend_bad=()):
    """GMII words of one frame: 7 preamble octets, SFD, payload, then extension."""
    octets = [0x55] * 7 + [0xD5] + list(payload)
    lanes = [(1, 1 if i in errors else 0, o) for i, o in enumerate(octets)]
    lanes += [(0, 1, 0x0F if i not in extend_bad else 0x1F) for i in range(extend)]
    if len(lanes) % 2:
        lanes.append((0, 0, 0))
    words = []
    for i in range(0, len(lanes), 2):
        a, b = lanes[i], lanes[i + 1]
        words.append(dict(en=(a[0], b[0]), er=(a[1], b[1]), d=(a[2], b[2]), xmit=xmit, cfg=0))
    return words


async def start(dut):
    cocotb.start_soon(Clock(dut.clk, 16, unit="ns").start())
    dut.rst.value = 1
    dut.tx_en.value = 0
    dut.tx_er.value = 0
    dut.txd.value = 0
    dut.xmit_data.value = 0
    dut.xmit_config.value = 1
    dut.tx_config.value = 0
    for _ in range(3):
        await FallingEdge(dut.clk)


def apply(dut, s):
    dut.tx_en.value = s["en"][0] | (s["en"][1] << 1)
    dut.tx_er.value = s["er"][0] | (s["er"][1] << 1)
    dut.txd.value = s["d"][0] | (s["d"][1] << 8)
    dut.xmit_data.value = int(s["xmit"] == "DATA")
    dut.xmit_config.value = int(s["xmit"] == "CONFIG")


async def run(dut, stim, tail=4):
    """Release reset with stim[0] driven in cycle 0 and return the words read
    mid-cycle. outputs[i] is registered at edge i + 1 and sampled by the
    SerDes at edge i + 2."""
    stim = stim + [idle_stim(stim[-1]["xmit"])] * tail
    outputs = []
    dut.rst.value = 0
    for i, s in enumerate(stim):
        apply(dut, s)
        # tx_config reaches stage 2 one cycle after the other inputs
        dut.tx_config.value = stim[i]["cfg"]
        await FallingEdge(dut.clk)
        outputs.append(int(dut.serdes_tx_data.value))
    return outputs, stim


def expected(stim):
    """Word i of the result is read at the falling edge i cycles after release."""
    model = TxModel()
    out = [None] * len(stim)
    # the reset contents of stage 2 are an /I2/ and those of stage 1 ask for /C/
    out[0] = model.word((0, 0), (0, 0), (0, 0), "IDLE", 0)[0]
    out[1] = model.word((0, 0), (0, 0), (0, 0), "CONFIG", stim[0]["cfg"])[0]
    for i in range(2, len(stim)):
        k = i - 2
        cfg = stim[k + 1]["cfg"] if k + 1 < len(stim) else stim[k]["cfg"]
        out[i] = model.word(stim[k]["en"], stim[k]["er"], stim[k]["d"], stim[k]["xmit"], cfg)[0]
    return out


def check_stream(outputs, want):
    for i, (got, exp) in enumerate(zip(outputs, want)):
        assert got == exp, f"word {i}: got {got:05x}, want {exp:05x}"


def decode_stream(words, rd=0):
    """Decode with the model, checking every group is in the right column."""
    groups = []
    for w in words:
        for lane in (w & 0x3FF, w >> 10):
            status, octet, is_k = m.classify(lane, rd)
            assert status == "ok", f"group {lane:03x} is {status} at rd {rd}"
            rd = m.rd_after(lane, rd)
            groups.append((octet, is_k))
    return groups


@cocotb.test()
async def tx_frames_and_latency(dut):
    """Random frames at minimum gap, starting in the first cycle after reset."""
    rng = random.Random(0x7100)
    await start(dut)
    stim = []
    frames = []
    for n in range(70):
        payload = [rng.randrange(256) for _ in range(rng.randrange(46, 300))]
        frames.append(payload)
        stim += frame_stim(payload)
        stim += [idle_stim()] * rng.randrange(6, 10)
    outputs, stim = await run(dut, stim)
    check_stream(outputs, expected(stim))

    # the first frame met IDLE (its tx_en was up when DATA arrived) and is not sent
    groups = decode_stream(outputs[1:])
    starts = [i for i, g in enumerate(groups) if g == (m.K27_7, True)]
    assert len(starts) == len(frames) - 1, f"{len(starts)} frames sent"
    for s, payload in zip(starts, frames[1:]):
        assert s % 2 == 0
        body = [g[0] for g in groups[s + 1:s + 8 + len(payload)]]
        assert body == [0x55] * 6 + [0xD5] + payload
        end = s + 8 + len(payload)
        assert groups[end] == (m.K29_7, True) and groups[end + 1] == (m.K23_7, True)
        if end % 2:
            assert groups[end + 2] == (m.K23_7, True)
        nxt = end + 2 + (end % 2)
        assert nxt % 2 == 0 and groups[nxt] == (m.K28_5, True)

    # every byte value went out in both disparities
    seen = set()
    rd = 0
    for w in outputs[1:]:
        for lane in (w & 0x3FF, w >> 10):
            status, octet, is_k = m.classify(lane, rd)
            if not is_k:
                seen.add((octet, rd))
            rd = m.rd_after(lane, rd)
    assert len(seen) == 512, f"only {len(seen)} of 512 data groups seen"


@cocotb.test()
async def tx_latency_exact(dut):
    """/S/ of a frame driven in cycle c is sampled by the SerDes at edge c + 4."""
    await start(dut)
    stim = [idle_stim()] * 10 + frame_stim([0xA5] * 60) + [idle_stim()] * 8
    c = 10
    outputs, _ = await run(dut, stim)
    s_word = [i for i, w in enumerate(outputs) if (w & 0x3FF) in
              (m.encode(m.K27_7, True, 0)[0], m.encode(m.K27_7, True, 1)[0])]
    assert s_word, "no /S/ sent"
    assert s_word[0] + 2 == c + LATENCY, f"/S/ sampled at edge {s_word[0] + 2}, want {c + LATENCY}"


@cocotb.test()
async def tx_config_and_switch(dut):
    """/C1/ /C2/ with the word, a change of word, then IDLE in the middle of a set."""
    await start(dut)
    stim = [idle_stim("CONFIG", 0x0020)] * 9 + [idle_stim("CONFIG", 0x4020)] * 7
    stim += [idle_stim("IDLE", 0x4020)] * 5 + [idle_stim("DATA")] * 4
    stim += frame_stim([1, 2, 3, 4] * 12) + [idle_stim()] * 4
    outputs, stim = await run(dut, stim)
    check_stream(outputs, expected(stim))
    groups = decode_stream(outputs[1:])
    # every /C/ carries one word, both halves from the same value
    for i in range(0, 28, 4):
        if groups[i] == (m.K28_5, True) and groups[i + 1][0] in (m.D21_5, m.D2_2):
            word = groups[i + 2][0] | (groups[i + 3][0] << 8)
            assert word in (0x0020, 0x4020), hex(word)


@cocotb.test()
async def tx_errors_and_extension(dut):
    """tx_er in a frame, start error, a start in lane 1 and carrier extension."""
    rng = random.Random(0x7101)
    await start(dut)
    stim = [idle_stim()] * 6
    stim += frame_stim([rng.randrange(256) for _ in range(50)], errors=(0, 20, 33))
    stim += [idle_stim()] * 6
    stim += frame_stim([rng.randrange(256) for _ in range(51)], extend=5)
    stim += [idle_stim()] * 6
    stim += frame_stim([rng.randrange(256) for _ in range(50)], extend=4, extend_bad=(2,))
    stim += [idle_stim()] * 6
    late = frame_stim([rng.randrange(256) for _ in range(47)])
    late[0] = dict(late[0], en=(0, 1))
    stim += late + [idle_stim()] * 6
    outputs, stim = await run(dut, stim)
    check_stream(outputs, expected(stim))
    groups = decode_stream(outputs[1:])
    assert (m.K30_7, True) in groups


def idle_words(rd, count):
    """What Clause 36 sends as idle from running disparity rd: /I1/ first when
    rd is positive, /I2/ after that."""
    enc = m.Encoder(rd)
    words = []
    for _ in range(count):
        second = m.D5_6 if enc.rd == 1 else m.D16_2
        words.append(enc.code(m.K28_5, True) | (enc.code(second) << 10))
    return words


def decode_from(words, rd):
    """Decode like a partner already in step, returning the groups and the
    running disparity after the last one."""
    groups = []
    for w in words:
        for lane in (w & 0x3FF, w >> 10):
            status, octet, is_k = m.classify(lane, rd)
            assert status == "ok", f"group {len(groups)} ({lane:03x}) is {status} at rd {rd}"
            rd = m.rd_after(lane, rd)
            groups.append((octet, is_k))
    return groups, rd


async def hold_reset(dut, cycles):
    """Raise rst for `cycles` edges and return the words registered in it."""
    dut.rst.value = 1
    apply(dut, idle_stim("CONFIG"))
    words = []
    for _ in range(cycles):
        await FallingEdge(dut.clk)
        words.append(int(dut.serdes_tx_data.value))
    return words


@cocotb.test()
async def tx_idle_in_reset(dut):
    """Every word registered while rst is high is /I2/, and the words after
    the release carry on from its negative disparity."""
    cocotb.start_soon(Clock(dut.clk, 16, unit="ns").start())
    dut.rst.value = 1
    dut.tx_config.value = 0
    apply(dut, idle_stim("CONFIG"))
    await RisingEdge(dut.clk)
    await FallingEdge(dut.clk)
    # the first reset word follows the power-up disparity, which is arbitrary
    first = int(dut.serdes_tx_data.value)
    start_rd = 0 if m.classify(first & 0x3FF, 0)[0] == "ok" else 1
    assert first == idle_words(start_rd, 1)[0], f"first word in reset {first:05x}"
    in_reset = [first] + await hold_reset(dut, 23)

    i2 = idle_words(0, 1)[0]
    assert in_reset[1:] == [i2] * 23, [f"{w:05x}" for w in in_reset]
    groups, rd = decode_from(in_reset, start_rd)
    assert groups[2:] == [(m.K28_5, True), (m.D16_2, False)] * 23
    assert rd == 0

    # after the release, /C/ and then DATA with frames, from the same disparity
    stim = [idle_stim("CONFIG", 0x0020)] * 4 + [idle_stim()] * 4
    stim += frame_stim([0x3C] * 50) + [idle_stim()] * 6
    outputs, stim = await run(dut, stim)
    check_stream(outputs, expected(stim))
    after, _ = decode_from(outputs, rd)
    assert (m.K27_7, True) in after


@cocotb.test()
async def tx_reset_mid_frame(dut):
    """Reset in the middle of a frame: the frame is cut by idle with no /T/,
    the disparity stays legal across the reset, and the next frame goes out
    whole."""
    rng = random.Random(0x7102)
    await start(dut)
    stream = []
    rd = 0
    first_reset_words = set()
    for cut in (11, 16, 23, 24, 31, 38, 45, 52):
        payload = [rng.randrange(256) for _ in range(120)]
        stim = [idle_stim()] * 4 + frame_stim(payload)[:cut]
        outputs, stim = await run(dut, stim, tail=0)
        check_stream(outputs, expected(stim)[:len(outputs)])
        before, rd = decode_from(outputs, rd)
        assert (m.K27_7, True) in before and (m.K29_7, True) not in before

        in_reset = await hold_reset(dut, rng.randrange(2, 9))
        assert in_reset == idle_words(rd, len(in_reset)), f"cut {cut}: {in_reset}"
        first_reset_words.add(in_reset[0])
        _, rd = decode_from(in_reset, rd)
        assert rd == 0
        stream += outputs + in_reset

    # resets came both after a positive and after a negative disparity
    assert len(first_reset_words) == 2

    payload = [rng.randrange(256) for _ in range(80)]
    stim = [idle_stim("CONFIG")] * 4 + [idle_stim()] * 4 + frame_stim(payload) + [idle_stim()] * 6
    outputs, stim = await run(dut, stim)
    check_stream(outputs, expected(stim))
    stream += outputs

    # as the partner sees it: every cut frame ends in /K28.5/, the last one in /T/ /R/
    groups, _ = decode_from(stream, 0)
    starts = [i for i, g in enumerate(groups) if g == (m.K27_7, True)]
    assert len(starts) == 9
    for n, s in enumerate(starts):
        end = next(i for i in range(s + 1, len(groups)) if groups[i][1])
        if n < 8:
            assert groups[end] == (m.K28_5, True), f"frame {n} ends in {groups[end]}"
        else:
            assert groups[end] == (m.K29_7, True) and groups[end + 1] == (m.K23_7, True)
            assert [g[0] for g in groups[s + 1:end]] == [0x55] * 6 + [0xD5] + payload
