"""Fault manager, ESMC: RX_ENABLE cleared on a qualified locked port."""

import cocotb

from test_fault_esmc import (FREE_RUN_QL, HOLDOVER_QL, LOCKED_QL, QL_CHANGE_BIT, QL_PRC, QlBench,
                             check_rx_enable_records, clear_rx_enable, relock_with_model)
from test_fault_mgr import FREE_RUN, HOLDOVER, LOCKED, STAGES


@cocotb.test()
async def qualified_rx_enable_clear(dut):
    """RX_ENABLE of the qualified locked port, which is the recovery port, is cleared. The model fails its QL
    and its eligibility at once and raises ESMC_INELIGIBLE alone, so the block QL goes from the received QL
    straight to the holdover QL, two cycles after the clear, and then to the QL of the fallback stage. The
    locked QL is meant for a port that receives no ESMC and is never eligible with qualification on, so it
    must appear in no cycle. Checked every cycle on every port, with and without frequency memory, with the
    records and QL_CHANGE."""
    bench = QlBench(dut)
    await bench.start()
    dut.time_valid.value = 1
    failures = []
    for port in range(bench.ports):
        for freq_mem in (1, 0):
            block = await relock_with_model(bench, port, qualify=True, freq_mem=freq_mem)
            since = bench.cycle
            seen, want, raised, lost = await clear_rx_enable(bench, block, port)
            await bench.wait(3 * bench.ports * 2 + 8)
            case = f"port {port}, memory {freq_mem}"
            assert lost and [e.code for e in raised] == [0x26], f"{case}: the model raised {raised}"
            fallback_ql = HOLDOVER_QL if freq_mem else FREE_RUN_QL
            assert [w[0] for w in want] == [QL_PRC] * 2 + [HOLDOVER_QL] * 2 + [fallback_ql] * 4
            assert [w[2] for w in want][3:] == [HOLDOVER if freq_mem else FREE_RUN] * 5
            if seen != want:
                failures.append(f"{case}: (block QL, from_rx, stage, irq) by cycle after the clear "
                                f"got {seen}, want {want}")
            if any(s[0] == LOCKED_QL for s in seen):
                cycles = [c for c, s in enumerate(seen) if s[0] == LOCKED_QL]
                failures.append(f"{case}: the locked QL in cycles {cycles}, stage "
                                f"{[STAGES[seen[c][2]] for c in cycles]}")
            failures += [f"{case}: {p}" for p in check_rx_enable_records(bench, since, port, raised, lost, freq_mem)]
            if not int(dut.sts_irq_status.value) >> QL_CHANGE_BIT & 1:
                failures.append(f"{case}: QL_CHANGE not set")
            assert bench.stage() != LOCKED
    assert not failures, "\n".join(failures)
