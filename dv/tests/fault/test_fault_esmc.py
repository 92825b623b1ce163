"""Fault manager, ESMC: block QL, the three ESMC events, IRQ_STATUS.QL_CHANGE and loss of eligibility."""

import random
import sys
from pathlib import Path

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))

from sqmodel import esmc  # noqa: E402
from test_fault_mgr import (BOUND, CAUSE_MASTER_LOSS, FREE_RUN, HELPER_ACQUIRE, HELPER_TIMEOUT, HOLDOVER, LOCKED,
                            MAIN_ACQUIRE, STAGES, TIME_ACQUIRE, Bench, check_w1c_sweep, clear_irq_status,
                            lock_up, w1c_trial)

# QL codes of G.781 option I
QL_PRC, QL_SSU_A, QL_SSU_B, QL_SEC, QL_DNU = 0x2, 0x4, 0x8, 0xB, 0xF
LOCKED_QL, HOLDOVER_QL, FREE_RUN_QL = QL_SSU_A, QL_SSU_B, QL_SEC
ESMC_CODES = {"esmc_timeout": 0x24, "esmc_ql_fall": 0x25, "esmc_ineligible": 0x26}
QL_CHANGE_BIT = 7
PARTNER = bytes.fromhex("001122334455")


def expected_block_ql(stage, freq_mem, eligible, rx_enable, rx_valid, rx_ql, qualify):
    """Block QL of the ESMC description, Transmit. eligible is the locked port's eligibility in the cycle,
    rx_enable, rx_valid, rx_ql and qualify its RX_ENABLE, received QL and QUALIFY one cycle earlier, the QL
    that eligibility was judged from. The locked QL is for a port without qualification, because a
    qualified port with RX_ENABLE clear is eligible only until its eligibility catches up with the clear."""
    if stage == LOCKED and eligible:
        if rx_valid:
            return rx_ql
        return HOLDOVER_QL if rx_enable or qualify else LOCKED_QL
    if stage in (LOCKED, HOLDOVER) or (stage in (HELPER_ACQUIRE, MAIN_ACQUIRE, TIME_ACQUIRE) and freq_mem):
        return HOLDOVER_QL
    return FREE_RUN_QL


def expected_from_rx(stage, eligible, rx_valid):
    """block_from_rx: the block QL is the locked port's received QL."""
    return int(stage == LOCKED and bool(eligible) and bool(rx_valid))


def data_word(new_ql, new_valid, old_ql, old_valid, new_eligible, old_eligible):
    return (new_ql | new_valid << 4 | old_ql << 8 | old_valid << 12 | new_eligible << 16 | old_eligible << 17)


class QlBench(Bench):
    """Drives the received QL, RX_ENABLE and eligibility of every port and checks block_ql and block_from_rx
    against the previous cycle, every cycle."""

    async def start(self):
        dut = self.dut
        await super().start()
        dut.cfg_locked_ql.value = LOCKED_QL
        dut.cfg_holdover_ql.value = HOLDOVER_QL
        dut.cfg_free_run_ql.value = FREE_RUN_QL
        self.rx_enable = [1] * self.ports
        self.qualify = [0] * self.ports
        self.rx_valid = [0] * self.ports
        self.rx_ql = [QL_DNU] * self.ports
        self.eligible = [1] * self.ports
        self.recovery = 0
        self.seen = set()
        self.mismatches = []
        self.drive_rx()
        cocotb.start_soon(self.watch_block_ql())

    def drive_rx(self):
        """The received QL is valid only with RX_ENABLE set, as the top drives it."""
        dut = self.dut
        dut.cfg_esmc_rx_enable.value = sum(e << p for p, e in enumerate(self.rx_enable))
        dut.cfg_esmc_qualify.value = sum(q << p for p, q in enumerate(self.qualify))
        dut.esmc_rx_valid.value = sum((v & e) << p for p, (v, e) in enumerate(zip(self.rx_valid, self.rx_enable)))
        dut.esmc_rx_ql.value = sum(q << (4 * p) for p, q in enumerate(self.rx_ql))
        dut.esmc_eligible.value = sum(e << p for p, e in enumerate(self.eligible))

    async def watch_block_ql(self):
        """Samples after every falling edge, once the testbench has driven the inputs of the next rising edge.
        The received QL, RX_ENABLE and QUALIFY are taken from the sample before, and the port from ref_port,
        the port locked on."""
        dut = self.dut
        last = None
        rx_before = None
        while True:
            await FallingEdge(dut.clk)
            await ReadOnly()
            if last is not None:
                got = (int(dut.block_ql.value), int(dut.block_from_rx.value))
                want = (expected_block_ql(*last[:7]), expected_from_rx(last[0], last[2], last[4]))
                if got != want and len(self.mismatches) < 10:
                    self.mismatches.append((self.cycle, STAGES[last[0]], last[1:], got, want))
                self.seen.add((last[0], last[1], last[2:5] + last[6:7] if last[0] == LOCKED else None, last[7]))
            ref = int(dut.ref_port.value)
            rx_now = (int(dut.cfg_esmc_rx_enable.value), int(dut.esmc_rx_valid.value), int(dut.esmc_rx_ql.value),
                      int(dut.cfg_esmc_qualify.value))
            if rx_before is not None:
                last = (int(dut.stage.value), int(dut.freq_mem_valid.value), int(dut.esmc_eligible.value) >> ref & 1,
                        rx_before[0] >> ref & 1, rx_before[1] >> ref & 1, rx_before[2] >> (4 * ref) & 0xF,
                        rx_before[3] >> ref & 1, int(dut.recovery_port.value))
            rx_before = rx_now


@cocotb.test()
async def block_ql_table(dut):
    """Block QL and block_from_rx in every stage, with and without frequency memory, received QL, RX_ENABLE,
    QUALIFY and eligibility, on every recovery port. Each input moves on its own, so the one-cycle delay of
    the received QL, RX_ENABLE and QUALIFY is checked too."""
    bench = QlBench(dut)
    await bench.start()
    rng = random.Random(8264)
    ports = bench.ports

    async def wander(cycles):
        """Random received QLs, RX_ENABLE, QUALIFY and eligibility on every port and a random frequency
        memory flag, each held for one to four cycles."""
        left = cycles
        while left > 0:
            for p in range(ports):
                bench.rx_enable[p] = int(rng.random() < 0.75)
                bench.rx_valid[p] = rng.randrange(2)
                bench.rx_ql[p] = rng.choice([QL_PRC, QL_SSU_A, QL_SSU_B, QL_SEC, QL_DNU, 0x0, 0x7])
                bench.eligible[p] = int(rng.random() < 0.75)
                bench.qualify[p] = rng.randrange(2)
            bench.drive_rx()
            dut.freq_mem_valid.value = rng.randrange(2)
            hold = rng.randint(1, 4)
            await bench.wait(hold)
            left -= hold

    # free run with no recovery port
    await wander(64)
    for port in range(ports):
        bench.recovery = port
        dut.recovery_port.value = port
        # each acquiring stage held by its own detector
        for stuck in (HELPER_ACQUIRE, MAIN_ACQUIRE, TIME_ACQUIRE):
            bench.helper_good = stuck != HELPER_ACQUIRE
            bench.main_good = stuck != MAIN_ACQUIRE
            bench.time_good = stuck != TIME_ACQUIRE
            dut.recovery_valid.value = 0
            await bench.wait(4)
            dut.recovery_valid.value = 1
            await bench.wait_stage(stuck, BOUND)
            await wander(min(HELPER_TIMEOUT - 40, 200))
        bench.helper_good = bench.main_good = bench.time_good = True
        dut.recovery_valid.value = 0
        await bench.wait(4)
        await lock_up(bench, port)
        await wander(400)
        assert bench.stage() == LOCKED
        # holdover with the frequency memory flag moving underneath it
        dut.freq_mem_valid.value = 1
        await bench.wait(1)
        dut.recovery_valid.value = 0
        await bench.wait_stage(HOLDOVER, 4)
        await wander(200)
        assert bench.stage() == HOLDOVER
    # free run again, from a fall without frequency memory
    bench.recovery = 0
    await lock_up(bench, 0)
    dut.freq_mem_valid.value = 0
    await bench.wait(1)
    dut.recovery_valid.value = 0
    await bench.wait_stage(FREE_RUN, 4)
    await wander(64)

    assert not bench.mismatches, f"block QL mismatches (cycle, stage, inputs, got, want): {bench.mismatches}"
    for port in range(ports):
        for stage in (HELPER_ACQUIRE, MAIN_ACQUIRE, TIME_ACQUIRE, HOLDOVER):
            for freq_mem in (0, 1):
                assert (stage, freq_mem, None, port) in bench.seen, (STAGES[stage], freq_mem, port)
        # RX_ENABLE clear, set with the QL failed, set with the QL valid, each with and without QUALIFY
        for eligible in (0, 1):
            for rx_enable, rx_valid in ((0, 0), (1, 0), (1, 1)):
                for qualify in (0, 1):
                    assert any(s[0] == LOCKED and s[2] == (eligible, rx_enable, rx_valid, qualify) and s[3] == port
                               for s in bench.seen), (eligible, rx_enable, rx_valid, qualify, port)
    assert any(s[0] == FREE_RUN and s[1] == 1 for s in bench.seen)
    assert any(s[0] == FREE_RUN and s[1] == 0 for s in bench.seen)
    dut._log.info(f"{len(bench.seen)} combinations of stage, frequency memory, eligibility, RX_ENABLE, "
                  f"received QL, QUALIFY and port")


@cocotb.test()
async def block_ql_follows_recovery_port(dut):
    """In LOCKED the block QL is the locked port's received QL, two cycles after it, never the other port's.
    A failed QL gives the holdover QL while RX_ENABLE is set and the locked QL once it is clear."""
    bench = QlBench(dut)
    await bench.start()
    ports = bench.ports

    def expect(ql, from_rx):
        assert (int(dut.block_ql.value), int(dut.block_from_rx.value)) == (ql, from_rx)

    for port in range(ports):
        bench.recovery = port
        bench.rx_enable = [1] * ports
        bench.rx_valid = [1] * ports
        bench.rx_ql = [QL_PRC if p == port else QL_DNU for p in range(ports)]
        bench.drive_rx()
        dut.recovery_valid.value = 0
        await bench.wait(4)
        await lock_up(bench, port)
        await bench.wait(2)
        expect(QL_PRC, 1)
        # a change of the received QL shows two cycles after it, aligned with the eligibility judged from it
        bench.rx_ql[port] = QL_SSU_B
        bench.drive_rx()
        await bench.wait(1)
        expect(QL_PRC, 1)
        await bench.wait(1)
        expect(QL_SSU_B, 1)
        # the QL fails with RX_ENABLE set
        bench.rx_valid[port] = 0
        bench.drive_rx()
        await bench.wait(1)
        expect(QL_SSU_B, 1)
        await bench.wait(1)
        expect(HOLDOVER_QL, 0)
        # RX_ENABLE cleared: the port receives no ESMC at all
        bench.rx_enable[port] = 0
        bench.drive_rx()
        await bench.wait(1)
        expect(HOLDOVER_QL, 0)
        await bench.wait(1)
        expect(LOCKED_QL, 0)
        # the other port's QL and RX_ENABLE change nothing
        if ports > 1:
            other = 1 - port
            for ql, enable in ((QL_PRC, 1), (QL_SSU_A, 0), (QL_DNU, 1)):
                bench.rx_ql[other] = ql
                bench.rx_enable[other] = enable
                bench.drive_rx()
                await bench.wait(2)
                expect(LOCKED_QL, 0)
        # RX_ENABLE set again, the QL still failed, then the first PDU
        bench.rx_enable[port] = 1
        bench.drive_rx()
        await bench.wait(2)
        expect(HOLDOVER_QL, 0)
        bench.rx_valid[port] = 1
        bench.drive_rx()
        await bench.wait(2)
        expect(QL_SSU_B, 1)
    assert not bench.mismatches, bench.mismatches


async def fall_on_locked_port(bench, port, fall, qualified):
    """The received QL of the locked port falls, with the timing of sq_esmc: the new QL (or its loss) in one
    cycle, and for a qualified port the loss of eligibility with the ineligible pulse, the fault event and
    the QL change in the next. Returns block_ql after each of the following eight edges."""
    dut = bench.dut
    if fall == "dnu":
        bench.rx_ql[port] = QL_DNU
        event = "evt_esmc_ql_fall"
        data = data_word(QL_DNU, 1, QL_PRC, 1, 0, 1)
    else:
        bench.rx_valid[port] = 0
        event = "evt_esmc_timeout"
        data = data_word(QL_PRC, 0, QL_PRC, 1, 0, 1)
    bench.drive_rx()
    await bench.wait(1)
    seen = [int(dut.block_ql.value)]
    if qualified:
        bench.eligible[port] = 0
        bench.drive_rx()
        dut.evt_esmc_ineligible.value = 1 << port
        getattr(dut, event).value = 1 << port
        dut.evt_esmc_data.value = data << (32 * port)
    dut.esmc_ql_change.value = 1 << port
    await bench.wait(1)
    seen.append(int(dut.block_ql.value))
    dut.evt_esmc_ineligible.value = 0
    getattr(dut, event).value = 0
    dut.evt_esmc_data.value = 0
    dut.esmc_ql_change.value = 0
    for _ in range(6):
        await bench.wait(1)
        seen.append(int(dut.block_ql.value))
    return seen


@cocotb.test()
async def qualified_fall_never_dnu(dut):
    """A qualified locked port whose QL falls to QL-DNU, or fails, never puts the fallen QL on block_ql, in
    any cycle, on every port, with and without frequency memory. Without qualification the block QL passes
    QL-DNU on, and a failed QL with RX_ENABLE set gives the holdover QL."""
    bench = QlBench(dut)
    await bench.start()
    ports = bench.ports
    dut.time_valid.value = 1
    blocks = []

    async def record():
        while True:
            await FallingEdge(dut.clk)
            blocks.append(int(dut.block_ql.value))

    cocotb.start_soon(record())

    async def relock(port):
        dut.recovery_valid.value = 0
        bench.rx_enable = [1] * ports
        bench.rx_valid = [1] * ports
        bench.rx_ql = [QL_PRC if p == port else QL_DNU for p in range(ports)]
        bench.eligible = [int(p == port) for p in range(ports)]
        bench.drive_rx()
        await bench.wait(4)
        bench.recovery = port
        await lock_up(bench, port)
        await bench.wait(4)
        assert int(dut.block_ql.value) == QL_PRC

    for port in range(ports):
        for freq_mem in (1, 0):
            fallback_ql = HOLDOVER_QL if freq_mem else FREE_RUN_QL
            for fall in ("dnu", "timeout"):
                dut.freq_mem_valid.value = freq_mem
                await relock(port)
                seen = await fall_on_locked_port(bench, port, fall, qualified=True)
                # Edge 1 still sees the old QL (the new one is one cycle late, eligibility still high).
                # Edge 2 sees LOCKED with the port ineligible, edge 3 the fallback stage.
                want = [QL_PRC, HOLDOVER_QL] + [fallback_ql] * 6
                assert seen == want, f"port {port}, memory {freq_mem}, {fall}: got {seen}, want {want}"
                assert bench.stage() == (HOLDOVER if freq_mem else FREE_RUN)
    await bench.wait(2)
    assert len(blocks) > 8 * 4 * ports
    assert QL_DNU not in blocks, f"block QL carried QL-DNU: {blocks}"

    # qualification off: the port stays eligible, so LOCKED stays. QL-DNU is passed on, and a failed QL
    # with RX_ENABLE set gives the holdover QL.
    dut.freq_mem_valid.value = 1
    for port in range(ports):
        for fall in ("dnu", "timeout"):
            await relock(port)
            bench.eligible = [1] * ports
            bench.drive_rx()
            seen = await fall_on_locked_port(bench, port, fall, qualified=False)
            passed = QL_DNU if fall == "dnu" else HOLDOVER_QL
            want = [QL_PRC, passed] + [passed] * 6
            assert seen == want, f"port {port}, unqualified {fall}: got {seen}, want {want}"
            assert bench.stage() == LOCKED
    assert not bench.mismatches, bench.mismatches


@cocotb.test()
async def link_drop_never_locked_ql(dut):
    """The locked port's link drops with qualification off. sq_esmc fails the received QL one cycle after
    the link, and the link_up of the fault manager falls zero to four cycles after that, so the sequencer
    can still be LOCKED when the failed QL arrives. With RX_ENABLE set the block QL goes from the received
    QL to the holdover QL and then to the QL of the fallback stage, and the locked QL appears in no cycle,
    on every port, with and without frequency memory. With RX_ENABLE clear the same drop goes from the
    locked QL to the QL of the fallback stage."""
    bench = QlBench(dut)
    await bench.start()
    ports = bench.ports
    all_up = (1 << ports) - 1
    dut.time_valid.value = 1
    blocks = []

    async def record():
        while True:
            await FallingEdge(dut.clk)
            blocks.append(int(dut.block_ql.value))

    cocotb.start_soon(record())

    for rx_enable in (1, 0):
        blocks.clear()
        for port in range(ports):
            for freq_mem in (1, 0):
                fallback_ql = HOLDOVER_QL if freq_mem else FREE_RUN_QL
                for lag in range(5):
                    dut.freq_mem_valid.value = freq_mem
                    dut.recovery_valid.value = 0
                    dut.link_up.value = all_up
                    bench.rx_enable = [rx_enable] * ports
                    bench.rx_valid = [1] * ports
                    bench.rx_ql = [QL_PRC if p == port else QL_DNU for p in range(ports)]
                    bench.eligible = [1] * ports
                    bench.drive_rx()
                    await bench.wait(4)
                    bench.recovery = port
                    await lock_up(bench, port)
                    await bench.wait(4)

                    bench.rx_valid[port] = 0
                    bench.drive_rx()
                    dut.esmc_ql_change.value = (1 << port) if rx_enable else 0
                    seen = []
                    for edge in range(8):
                        if edge == lag:
                            dut.link_up.value = all_up & ~(1 << port)
                        await bench.wait(1)
                        dut.esmc_ql_change.value = 0
                        seen.append(int(dut.block_ql.value))
                    # worked from the table: the old QL while the failed one is one cycle late, LOCKED with
                    # a failed QL until the edge that sees the link down, then the fallback stage
                    first = QL_PRC if rx_enable else LOCKED_QL
                    failed = HOLDOVER_QL if rx_enable else LOCKED_QL
                    want = [first] + [failed] * lag + [fallback_ql] * (7 - lag)
                    assert seen == want, f"RX_ENABLE {rx_enable}, port {port}, memory {freq_mem}, lag {lag}: " \
                        f"got {seen}, want {want}"
                    assert bench.stage() == (HOLDOVER if freq_mem else FREE_RUN)
        if rx_enable:
            assert len(blocks) > 40 * 10 * ports
            assert LOCKED_QL not in blocks, f"the locked QL appeared with RX_ENABLE set: {blocks}"
    assert not bench.mismatches, bench.mismatches


@cocotb.test()
async def esmc_events(dut):
    """The three ESMC faults log code, port and data word, alone and together."""
    bench = QlBench(dut)
    await bench.start()
    rng = random.Random(781)
    await bench.wait(8)
    bench.log.clear()
    expected = []
    for p in range(bench.ports):
        for name, code in ESMC_CODES.items():
            data = data_word(rng.choice([QL_DNU, QL_SEC, 0x7]), rng.randrange(2), rng.choice([QL_PRC, QL_SSU_A]),
                             1, int(name != "esmc_ineligible" and rng.random() < 0.5), 1)
            getattr(dut, f"evt_{name}").value = 1 << p
            dut.evt_esmc_data.value = data << (32 * p)
            await bench.wait(1)
            getattr(dut, f"evt_{name}").value = 0
            dut.evt_esmc_data.value = 0
            expected.append((code, p, data))
            await bench.wait(3)
    # all three in one cycle on every port, with the shared data word of each port
    words = [rng.getrandbits(18) & 0x3_1F1F for _ in range(bench.ports)]
    for name in ESMC_CODES:
        getattr(dut, f"evt_{name}").value = (1 << bench.ports) - 1
    dut.evt_esmc_data.value = sum(w << (32 * p) for p, w in enumerate(words))
    await bench.wait(1)
    for name in ESMC_CODES:
        getattr(dut, f"evt_{name}").value = 0
    dut.evt_esmc_data.value = 0
    await bench.wait(3 * bench.ports * 2 + 8)
    got = [(e["code"], e["port"], e["data"]) for _, e in bench.log]
    assert got[:len(expected)] == expected, f"got {got}\nwant {expected}"
    together = sorted(got[len(expected):])
    want = sorted((code, p, words[p]) for p in range(bench.ports) for code in ESMC_CODES.values())
    assert together == want, f"got {together}\nwant {want}"
    # faults: both log bits are set
    assert int(dut.sts_irq_status.value) & 0b11 == 0b11
    # a fault of a port that is not the recovery port leaves the sequencer alone
    assert bench.stage() == FREE_RUN


@cocotb.test()
async def ql_change_irq(dut):
    """IRQ_STATUS.QL_CHANGE (bit 7): set by a QL change on any port and by the faults, masked, W1C."""
    bench = QlBench(dut)
    await bench.start()
    await bench.wait(8)
    bench.log.clear()
    bit = 1 << QL_CHANGE_BIT

    async def clear_all():
        dut.sts_w1c_value.value = 0xFF
        dut.sts_w1c_strobe.value = 1
        await bench.wait(1)
        dut.sts_w1c_strobe.value = 0
        dut.sts_w1c_value.value = 0
        await bench.wait(1)
        assert int(dut.sts_irq_status.value) & bit == 0

    sources = [("esmc_ql_change", p) for p in range(bench.ports)]
    sources += [(f"evt_{name}", p) for name in ESMC_CODES for p in range(bench.ports)]
    for name, p in sources:
        await clear_all()
        getattr(dut, name).value = 1 << p
        await bench.wait(1)
        getattr(dut, name).value = 0
        await bench.wait(1)
        assert int(dut.sts_irq_status.value) & bit, f"{name} on port {p} did not set QL_CHANGE"
        assert int(dut.irq.value) == 0, "QL_CHANGE raised irq with the mask clear"
    # a QL change alone writes no record and sets no other bit
    await clear_all()
    await bench.wait(2)
    bench.log.clear()
    status = int(dut.sts_irq_status.value)
    dut.esmc_ql_change.value = (1 << bench.ports) - 1
    await bench.wait(1)
    dut.esmc_ql_change.value = 0
    await bench.wait(8)
    assert bench.log == [], f"a QL change wrote a record: {bench.log}"
    assert int(dut.sts_irq_status.value) == status | bit, bin(int(dut.sts_irq_status.value))
    # the mask: bit 7 alone raises irq, the other bits do not
    dut.cfg_irq_mask.value = 0x7F
    await bench.wait(1)
    assert int(dut.irq.value) == int(status & 0x7F != 0)
    dut.cfg_irq_mask.value = bit
    await bench.wait(1)
    assert int(dut.irq.value) == 1
    # clearing the other bits leaves it, clearing it drops the line
    dut.sts_w1c_value.value = 0x7F
    dut.sts_w1c_strobe.value = 1
    await bench.wait(1)
    dut.sts_w1c_strobe.value = 0
    await bench.wait(1)
    assert int(dut.sts_irq_status.value) == bit and int(dut.irq.value) == 1
    dut.sts_w1c_value.value = bit
    dut.sts_w1c_strobe.value = 1
    await bench.wait(1)
    dut.sts_w1c_strobe.value = 0
    await bench.wait(1)
    assert int(dut.sts_irq_status.value) == 0 and int(dut.irq.value) == 0

    # a clear in the cycle of a change keeps the bit, one cycle later clears it
    trials = []
    for offset in range(-2, 3):
        await clear_irq_status(bench)
        dut.sts_w1c_value.value = 0xFF
        dut.sts_w1c_strobe.value = 1
        await bench.wait(1)
        dut.sts_w1c_strobe.value = 0

        def change(cycle):
            dut.esmc_ql_change.value = int(cycle == 2) << (bench.ports - 1)

        _, value = await w1c_trial(bench, QL_CHANGE_BIT, change, lambda: True, offset + 2)
        trials.append((2, offset + 2, value))
    check_w1c_sweep("QL_CHANGE", trials)


async def ineligible_pulse(bench, port, data):
    """The pulse of sq_esmc, with the port's eligibility falling in the same cycle and staying low."""
    dut = bench.dut
    bench.eligible[port] = 0
    bench.drive_rx()
    dut.evt_esmc_ineligible.value = 1 << port
    dut.evt_esmc_data.value = data << (32 * port)
    dut.esmc_ql_change.value = 1 << port
    await bench.wait(1)
    dut.evt_esmc_ineligible.value = 0
    dut.evt_esmc_data.value = 0
    dut.esmc_ql_change.value = 0


@cocotb.test()
async def ineligible_is_loss(dut):
    """Loss of eligibility of the recovery port is a loss of reference in the same cycle, from LOCKED and
    from an acquiring stage, the port stays unusable while it is still the recovery port, and the block
    re-acquires once the reference is usable again, on the same or on the other port."""
    bench = QlBench(dut)
    await bench.start()
    ports = bench.ports
    data = data_word(QL_DNU, 1, QL_PRC, 1, 0, 1)
    dut.time_valid.value = 1
    for freq_mem in (1, 0):
        dut.freq_mem_valid.value = freq_mem
        fallback = HOLDOVER if freq_mem else FREE_RUN
        for port in range(ports):
            bench.recovery = port
            dut.recovery_valid.value = 0
            await bench.wait(4)
            await lock_up(bench, port)
            await bench.wait(16)
            since = bench.cycle
            # same cycle as a master loss: the stage has left LOCKED one edge after the pulse
            await ineligible_pulse(bench, port, data)
            assert bench.stage() == fallback, f"port {port}: {STAGES[bench.stage()]} after the pulse"
            assert int(dut.locked.value) == 0 and int(dut.holdover.value) == freq_mem
            # port selection still reports the port for a while, which must not restart acquisition
            for _ in range(40):
                await bench.wait(1)
                assert bench.stage() == fallback, f"acquisition restarted on the ineligible port {port}"
            await bench.wait(8)
            lost = bench.events("lock_lost", since)
            assert len(lost) == 1 and lost[0]["data"] & 0xFF == CAUSE_MASTER_LOSS, lost
            assert (lost[0]["data"] >> 8) & 7 == LOCKED and (lost[0]["data"] >> 16) & 1 == port, lost
            assert len(bench.events("holdover_entry", since)) == freq_mem
            records = [e for c, e in bench.log if c >= since and e["code"] == ESMC_CODES["esmc_ineligible"]]
            assert [(e["port"], e["data"]) for e in records] == [(port, data)], records
            assert int(dut.sts_irq_status.value) >> QL_CHANGE_BIT & 1

            # port selection moves off the port, then takes it again once it is eligible
            dut.recovery_valid.value = 0
            await bench.wait(8)
            assert bench.stage() == fallback
            bench.eligible[port] = 1
            bench.drive_rx()
            back = bench.cycle
            dut.recovery_valid.value = 1
            await bench.wait_stage(HELPER_ACQUIRE, 4)
            await bench.wait_stage(LOCKED, BOUND + 64)
            dut._log.info(f"port {port}, holdover {freq_mem}: re-locked {bench.cycle - back} cycles after the "
                          f"port returned")

    # from an acquiring stage, and a pulse of a port that is not the recovery port
    bench.main_good = False
    dut.freq_mem_valid.value = 1
    dut.recovery_valid.value = 0
    await bench.wait(4)
    dut.recovery_port.value = 0
    bench.recovery = 0
    dut.recovery_valid.value = 1
    await bench.wait_stage(MAIN_ACQUIRE, BOUND)
    await bench.wait(4)
    if ports > 1:
        await ineligible_pulse(bench, 1, data)
        await bench.wait(4)
        assert bench.stage() == MAIN_ACQUIRE, "a pulse of the other port ended the acquisition"
    since = bench.cycle
    await ineligible_pulse(bench, 0, data)
    assert bench.stage() == HOLDOVER
    await bench.wait(8)
    bench.eligible = [1] * ports
    bench.drive_rx()
    lost = bench.events("lock_lost", since)
    assert [(e["data"] & 0xFF, (e["data"] >> 8) & 7) for e in lost] == [(CAUSE_MASTER_LOSS, MAIN_ACQUIRE)], lost
    bench.main_good = True

    # failover: port selection hands the reference to the other port at once
    if ports > 1:
        dut.recovery_valid.value = 0
        await bench.wait(4)
        await lock_up(bench, 0)
        assert int(dut.step_allow.value) == 1
        since = bench.cycle
        await ineligible_pulse(bench, 0, data)
        assert bench.stage() == HOLDOVER
        await bench.wait(12)
        dut.recovery_port.value = 1
        bench.recovery = 1
        await bench.wait_stage(HELPER_ACQUIRE, 4)
        assert int(dut.ref_port.value) == 1
        # no time step on the new port until it is locked there, as for any failover
        assert int(dut.step_allow.value) == 0
        engage = None
        while bench.stage() != LOCKED:
            if int(dut.main_engage.value) and engage is None:
                engage = bench.cycle
            assert bench.cycle - since < BOUND + 100, "no lock on the other port"
            await bench.wait(1)
        assert engage is not None, "the main loop did not re-engage on the other port"
        await bench.wait(2)
        assert int(dut.step_allow.value) == 1
        assert int(dut.block_ql.value) == expected_block_ql(LOCKED, 1, 1, bench.rx_enable[1], bench.rx_valid[1],
                                                            bench.rx_ql[1], bench.qualify[1])
    assert not bench.mismatches, bench.mismatches
    assert not bench.bound_errors, bench.bound_errors


async def relock_with_model(bench, port, qualify, freq_mem):
    """LOCKED on port with QL-PRC there and QL-SSU-A on the other port, every port eligible. Returns the
    model of every port's ESMC unit and of the block QL in the same state."""
    dut = bench.dut
    ports = bench.ports
    dut.freq_mem_valid.value = freq_mem
    dut.recovery_valid.value = 0
    bench.rx_enable = [1] * ports
    bench.qualify = [int(qualify)] * ports
    bench.rx_valid = [1] * ports
    bench.rx_ql = [QL_PRC if p == port else QL_SSU_A for p in range(ports)]
    bench.eligible = [1] * ports
    bench.drive_rx()
    await bench.wait(4)
    bench.recovery = port
    await lock_up(bench, port)
    await bench.wait(4)

    units = []
    for p in range(ports):
        unit = esmc.EsmcPort(p, esmc.EsmcConfig(rx_enable=True, qualify=qualify))
        unit.set_link(True)
        unit.receive(esmc.build_pdu(PARTNER, bench.rx_ql[p]))
        units.append(unit)
    block = esmc.EsmcBlock(units, stage=LOCKED, freq_mem_valid=bool(freq_mem), recovery_valid=True,
                           recovery_port=port, ref_port=port, locked_ql=LOCKED_QL, holdover_ql=HOLDOVER_QL,
                           free_run_ql=FREE_RUN_QL)
    block.update()
    assert [int(u.eligible) for u in units] == bench.eligible
    assert block.block_state() == (QL_PRC, True)
    assert (int(dut.block_ql.value), int(dut.block_from_rx.value)) == (QL_PRC, 1)
    return block


async def clear_rx_enable(bench, block, port, cycles=8):
    """RX_ENABLE of one port is cleared in cycle 0, as the top drives it (esmc_rx_valid falls with it),
    and the port's sq_esmc answers with the timing of its pipeline table: the QL fails in cycle 1, and the
    eligibility, ql_change and the events of the model fall and pulse in cycle 2. The model takes the
    change at once, and the block QL follows RX_ENABLE two cycles later and the stage one cycle later.

    Returns the observed and the expected (block_ql, block_from_rx, stage, irq) of cycles 0 to cycles - 1,
    with the interrupt masked to QL_CHANGE, the model's events and whether the sequencer must fall back."""
    dut = bench.dut
    unit = block.ports[port]
    before = block.block_state()
    events = len(unit.events)
    changes = unit.ql_changes
    unit.set_config(rx_enable=False)
    raised = unit.events[events:]
    changed = unit.ql_changes > changes
    after = block.block_state()
    lost = port == block.recovery_port and any(e.code == esmc.EVT_ESMC_INELIGIBLE for e in raised)
    fallback = HOLDOVER if block.freq_mem_valid else FREE_RUN
    if lost:
        block.stage = fallback
    fallen = block.block_state()

    want = []
    for cycle in range(cycles):
        state = before if cycle < 2 else after if cycle < 4 or not lost else fallen
        stage = fallback if lost and cycle >= 3 else LOCKED
        irq = int(cycle >= 3 and (changed or bool(raised)))
        want.append((state[0], int(state[1]), stage, irq))

    dut.cfg_irq_mask.value = 1 << QL_CHANGE_BIT
    dut.sts_w1c_value.value = 0xFF
    dut.sts_w1c_strobe.value = 1
    await bench.wait(1)
    dut.sts_w1c_strobe.value = 0
    dut.sts_w1c_value.value = 0
    await bench.wait(2)
    seen = []
    bench.rx_enable[port] = 0
    bench.drive_rx()
    for cycle in range(cycles):
        seen.append((int(dut.block_ql.value), int(dut.block_from_rx.value), bench.stage(), int(dut.irq.value)))
        if cycle == 2:
            bench.eligible[port] = int(unit.eligible)
            bench.drive_rx()
            dut.esmc_ql_change.value = int(changed) << port
            for name, code in ESMC_CODES.items():
                getattr(dut, f"evt_{name}").value = int(any(e.code == code for e in raised)) << port
            dut.evt_esmc_data.value = (raised[0].data if raised else 0) << (32 * port)
        else:
            dut.esmc_ql_change.value = 0
            for name in ESMC_CODES:
                getattr(dut, f"evt_{name}").value = 0
            dut.evt_esmc_data.value = 0
        await bench.wait(1)
    dut.cfg_irq_mask.value = 0
    return seen, want, raised, lost


def check_rx_enable_records(bench, since, port, raised, lost, freq_mem):
    """The records written since a clear of RX_ENABLE: the port's ESMC events from the model, and for a
    loss of the locked port the lock lost record with cause bit 1 and the holdover entry with memory."""
    esmc_records = [(e["code"], e["port"], e["data"]) for c, e in bench.log
                    if c >= since and e["code"] in ESMC_CODES.values()]
    want = [(e.code, port, e.data) for e in raised]
    problems = []
    if sorted(esmc_records) != sorted(want):
        problems.append(f"ESMC records {esmc_records}, want {want}")
    lost_records = bench.events("lock_lost", since)
    if lost:
        if [(e["data"] & 0xFF, (e["data"] >> 8) & 7, (e["data"] >> 16) & 1) for e in lost_records] != \
                [(CAUSE_MASTER_LOSS, LOCKED, port)]:
            problems.append(f"lock lost records {lost_records}")
    elif lost_records:
        problems.append(f"lock lost without a loss: {lost_records}")
    entries = len(bench.events("holdover_entry", since))
    if entries != int(lost and bool(freq_mem)):
        problems.append(f"{entries} holdover entries")
    faults = {e["code"] for c, e in bench.log if c >= since and e["code"] < 0x80}
    if faults - {0x26, 0x79}:
        problems.append(f"other fault records {sorted(faults)}")
    return problems


@cocotb.test()
async def rx_enable_clear_without_loss(dut):
    """RX_ENABLE cleared where it costs no eligibility of the locked port. Without qualification the locked
    port keeps LOCKED, and the block QL goes from its received QL to the locked QL two cycles after the
    clear. With qualification, a clear on the port that is not the recovery port changes neither the block
    QL nor the stage in any cycle. Neither writes a record, and both set QL_CHANGE."""
    bench = QlBench(dut)
    await bench.start()
    ports = bench.ports
    dut.time_valid.value = 1
    cases = [(port, port, False) for port in range(ports)]
    cases += [(port, 1 - port, True) for port in range(ports) if ports > 1]
    for locked, cleared, qualify in cases:
        block = await relock_with_model(bench, locked, qualify, freq_mem=1)
        since = bench.cycle
        seen, want, raised, lost = await clear_rx_enable(bench, block, cleared)
        await bench.wait(3 * ports * 2 + 8)
        case = f"locked on {locked}, RX_ENABLE cleared on {cleared}, qualify {int(qualify)}"
        assert not lost and not raised, f"{case}: the model raised {raised}"
        assert seen == want, f"{case}: (block QL, from_rx, stage, irq) got {seen}, want {want}"
        assert [w[0] for w in want] == [QL_PRC] * 2 + [QL_PRC if qualify else LOCKED_QL] * 6
        problems = check_rx_enable_records(bench, since, cleared, raised, lost, 1)
        assert not problems, f"{case}: {problems}"
        assert not [e for c, e in bench.log if c >= since], f"{case}: records {bench.log}"
        assert bench.stage() == LOCKED
        assert int(dut.sts_irq_status.value) >> QL_CHANGE_BIT & 1
    assert not bench.mismatches, bench.mismatches
