"""Announce datasets against the configuration of the same cycle, across commits, failover and master change."""

import random

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly

from test_portsel import (ANNOUNCE_INTERVAL, ANNOUNCE_TIMEOUT, LISTENING, MASTER, PRE_MASTER,
                          UNCALIBRATED, Bench, simple_master)

# flagField of a grandmaster on the PTP timescale with a valid UTC offset
PTP_TIMESCALE = 0x0008
UTC_OFFSET_VALID = 0x0004
GM_FLAGS = PTP_TIMESCALE | UTC_OFFSET_VALID

FIELDS = ("priority1", "clock_class", "clock_accuracy", "variance", "priority2", "gm_identity",
          "steps_removed", "utc_offset", "time_source", "flags")


class Config:
    """The default dataset and time properties driven on the cfg_* inputs."""

    def __init__(self, rng):
        self.rng = rng
        self.values = {"clock_identity": 0x0200_00FF_FE00_0001, "priority1": 128,
                       "clock_class": 248, "clock_accuracy": 0xFE, "variance": 0xFFFF,
                       "priority2": 128, "utc_offset": 37, "time_source": 0xA0}

    def commit(self, dut):
        """A new identity and dataset that still loses to the masters of the test."""
        rng = self.rng
        self.values.update(clock_identity=rng.getrandbits(64), priority2=rng.randrange(256),
                           clock_accuracy=rng.randrange(0x20, 0x32),
                           variance=rng.randrange(1 << 16), utc_offset=rng.randrange(30, 45),
                           time_source=rng.choice([0x10, 0x20, 0x40, 0x50, 0x60, 0xA0]))
        self.drive(dut)

    def drive(self, dut):
        v = self.values
        dut.cfg_clock_identity.value = v["clock_identity"]
        dut.cfg_priority1.value = v["priority1"]
        dut.cfg_priority2.value = v["priority2"]
        dut.cfg_clock_class.value = v["clock_class"]
        dut.cfg_clock_accuracy.value = v["clock_accuracy"]
        dut.cfg_variance.value = v["variance"]
        dut.cfg_utc_offset.value = v["utc_offset"]
        dut.cfg_time_source.value = v["time_source"]

    def dataset(self):
        v = self.values
        return {"priority1": v["priority1"], "clock_class": v["clock_class"],
                "clock_accuracy": v["clock_accuracy"], "variance": v["variance"],
                "priority2": v["priority2"], "gm_identity": v["clock_identity"],
                "steps_removed": 0, "utc_offset": v["utc_offset"],
                "time_source": v["time_source"], "flags": GM_FLAGS}


def master_dataset(master):
    ds = master.ds
    return {"priority1": ds.priority1, "clock_class": ds.clock_class,
            "clock_accuracy": ds.clock_accuracy, "variance": ds.variance,
            "priority2": ds.priority2, "gm_identity": ds.gm_identity,
            "steps_removed": ds.steps_removed + 1, "utc_offset": master.utc_offset,
            "time_source": master.time_source, "flags": master.flags}


class DatasetMonitor:
    """Checks in every cycle what a frame engine would snapshot at the next edge.

    The cfg_* inputs are driven at the falling edge, so the values settled
    after it are the ones the next rising edge takes. The dataset must then be
    our own default dataset built from exactly those inputs, or the whole
    dataset of one foreign master.
    """

    def __init__(self, dut, config, masters):
        self.dut = dut
        self.config = config
        self.masters = masters
        self.cycles = 0
        self.own_cycles = 0
        self.errors = []

    def outputs(self):
        return {name: int(getattr(self.dut, "ds_" + name).value) for name in FIELDS}

    async def run(self):
        while True:
            await FallingEdge(self.dut.clk)
            await ReadOnly()
            got = self.outputs()
            self.cycles += 1
            if got == self.config.dataset():
                self.own_cycles += 1
                continue
            if any(got == master_dataset(m) for m in self.masters):
                continue
            own = self.config.dataset()
            diff = {k: (hex(got[k]), hex(own[k])) for k in FIELDS if got[k] != own[k]}
            self.errors.append(f"cycle {self.cycles}: dataset is neither our own nor a "
                               f"master's, (got, own) {diff}")


async def commit_burst(bench, config, rng):
    """Two commits a few cycles apart, so that the second lands inside the run the first starts."""
    config.commit(bench.dut)
    await bench.wait(rng.randrange(2, 15))
    config.commit(bench.dut)


def check(monitor):
    errors = monitor.errors
    assert not errors, f"{len(errors)} cycles wrong, the first:\n" + "\n".join(errors[:8])


@cocotb.test()
async def dataset_follows_commit(dut):
    """Commits as grandmaster, as a slave, at a failover to our own dataset and at a master change."""
    rng = random.Random(404)
    ports = int(dut.NUM_PORTS.value)
    bench = Bench(dut, ports)
    await bench.start()
    config = Config(rng)
    config.drive(dut)
    better = simple_master(0, 0xA000, priority1=100, utc_offset=35)
    better.time_source = 0x20
    worse = simple_master(ports - 1, 0xB000, priority1=110, utc_offset=36)
    worse.time_source = 0x40
    worse.flags = 0x0108
    monitor = DatasetMonitor(dut, config, [better, worse])
    await bench.wait(40)
    cocotb.start_soon(monitor.run())

    # grandmaster, commits at random cycles and in bursts
    await bench.wait_for(lambda: MASTER in bench.states(), 8 * ANNOUNCE_INTERVAL, "MASTER")
    for _ in range(12):
        await bench.wait(rng.randrange(20, 300))
        await commit_burst(bench, config, rng)
    await bench.wait(64)
    check(monitor)
    grandmaster_cycles = monitor.own_cycles
    assert grandmaster_cycles > 3000, f"own dataset in force for {grandmaster_cycles} cycles only"

    # slave of the better master, commits keep the master's dataset
    bench.masters[0] = [better]
    await bench.wait_for(lambda: bench.state(0) == UNCALIBRATED, 4 * ANNOUNCE_INTERVAL,
                         "UNCALIBRATED")
    await bench.wait(4)
    assert monitor.outputs() == master_dataset(better)
    for _ in range(4):
        await bench.wait(rng.randrange(20, 200))
        await commit_burst(bench, config, rng)
    check(monitor)

    # failover to our own dataset when the master goes silent, with commits around its apply
    better.announcing = False
    await bench.wait_for(lambda: bench.state(0) != UNCALIBRATED,
                         (ANNOUNCE_TIMEOUT + 2) * ANNOUNCE_INTERVAL, "master loss")
    for _ in range(6):
        await commit_burst(bench, config, rng)
        await bench.wait(rng.randrange(1, 12))
    await bench.wait(64)
    assert bench.state(0) in (LISTENING, PRE_MASTER, MASTER)
    assert monitor.outputs() == config.dataset()
    check(monitor)

    # master change, from the better master to the worse one on the other port
    bench.masters = [[] for _ in range(ports)]
    better.announcing = True
    bench.masters[0] = [better]
    if ports > 1:
        bench.masters[1] = [worse]
    else:
        bench.masters[0].append(worse)
    await bench.wait_for(lambda: bench.state(0) == UNCALIBRATED, 8 * ANNOUNCE_INTERVAL,
                         "UNCALIBRATED on the better master")
    await bench.wait_for(lambda: monitor.outputs() == master_dataset(better), 64,
                         "dataset of the better master")
    better.announcing = False
    await bench.wait_for(lambda: monitor.outputs() == master_dataset(worse),
                         (ANNOUNCE_TIMEOUT + 8) * ANNOUNCE_INTERVAL, "dataset of the worse master")
    for _ in range(4):
        await commit_burst(bench, config, rng)
        await bench.wait(rng.randrange(1, 40))
    await bench.wait(64)
    check(monitor)
    dut._log.info(f"{monitor.cycles} cycles checked, {monitor.own_cycles} on our own dataset")
