"""Dataset comparator against the 1588-2019 model over random datasets."""

import random
import sys
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))

from sqmodel.bmca import RESULT_NAMES, Dataset, compare  # noqa: E402

LATENCY = 2


def random_dataset(rng, pool):
    return Dataset(
        priority1=rng.choice(pool["priority"]),
        clock_class=rng.choice(pool["class"]),
        clock_accuracy=rng.choice(pool["accuracy"]),
        variance=rng.choice(pool["variance"]),
        priority2=rng.choice(pool["priority"]),
        gm_identity=rng.choice(pool["gm"]),
        steps_removed=rng.choice(pool["steps"]),
        sender=rng.choice(pool["sender"]),
        receiver=rng.choice(pool["receiver"]),
    )


def drive(dut, side, valid, ds):
    getattr(dut, f"{side}_valid").value = valid
    priority = 0
    for value, width in ((ds.priority1, 8), (ds.clock_class, 8), (ds.clock_accuracy, 8),
                         (ds.variance, 16), (ds.priority2, 8), (ds.gm_identity, 64)):
        priority = (priority << width) | value
    getattr(dut, f"{side}_priority").value = priority
    getattr(dut, f"{side}_steps").value = ds.steps_removed
    getattr(dut, f"{side}_sender").value = ds.sender
    getattr(dut, f"{side}_receiver").value = ds.receiver


@cocotb.test()
async def random_datasets(dut):
    rng = random.Random(1588)
    cocotb.start_soon(Clock(dut.clk, 16, unit="ns").start())
    dut.rst.value = 1
    for _ in range(3):
        await FallingEdge(dut.clk)
    dut.rst.value = 0

    # small pools so that ties and the topology branch are frequent
    gms = [rng.getrandbits(64) for _ in range(3)]
    clocks = gms + [rng.getrandbits(64) for _ in range(3)]
    pool = {
        "priority": [127, 128, 255],
        "class": [6, 7, 248, 255],
        "accuracy": [0x21, 0x22, 0xFE],
        "variance": [0x4E5D, 0xFFFF],
        "gm": gms,
        "steps": [0, 1, 2, 3, 4, 254],
        "sender": [(c << 16) | n for c in clocks for n in (1, 2)],
        "receiver": [(c << 16) | n for c in clocks for n in (0, 1, 2)],
    }

    expected = []
    seen = [0] * len(RESULT_NAMES)
    mismatches = 0
    count = 4000
    for i in range(count + LATENCY):
        await FallingEdge(dut.clk)
        if i >= LATENCY:
            want = expected[i - LATENCY]
            got = int(dut.result.value)
            seen[want] += 1
            if got != want:
                mismatches += 1
                if mismatches < 10:
                    dut._log.error(f"vector {i - LATENCY}: got {RESULT_NAMES[got]}, want {RESULT_NAMES[want]}")
        if i < count:
            a = random_dataset(rng, pool)
            b = random_dataset(rng, pool)
            if rng.random() < 0.4:
                b.gm_identity = a.gm_identity
            if rng.random() < 0.1:
                b.sender = a.sender
            if rng.random() < 0.05:
                a.receiver = a.sender
            a_valid = int(rng.random() > 0.05)
            b_valid = int(rng.random() > 0.05)
            drive(dut, "a", a_valid, a)
            drive(dut, "b", b_valid, b)
            if not b_valid:
                want = 0
            elif not a_valid:
                want = 2
            else:
                want = compare(a, b)
            expected.append(want)
    dut._log.info("results seen: " + ", ".join(f"{n} {c}" for n, c in zip(RESULT_NAMES, seen)))
    assert mismatches == 0, f"{mismatches} mismatches"
    assert all(c > 0 for c in seen), "not every comparison outcome was reached"
