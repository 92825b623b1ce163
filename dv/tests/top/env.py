"""Top-level environment: drivers, the far end of each link and the monitors."""

import os
import random
import sys
import time
from array import array
from bisect import bisect_right
from pathlib import Path

import cocotb
from cocotb.simtime import get_sim_time
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge, Timer

ROOT = Path(os.environ.get("SQ_ROOT", Path(__file__).resolve().parents[3]))
sys.path.insert(0, str(ROOT / "dv" / "model"))
sys.path.insert(0, str(Path(__file__).resolve().parent))

from sqmodel import ptp  # noqa: E402
from sqmodel.link import LinkConfig, MasterEnd, PeerEnd, CYCLE_FS, FS_PER_NS  # noqa: E402
from sqmodel.timefmt import FRAC, NS_PER_SEC, Timestamp  # noqa: E402
from regmap import RegisterMap, Registers  # noqa: E402
from wordpump import WordPump  # noqa: E402

STAGES = {0: "FREE_RUN", 1: "HELPER_ACQUIRE", 2: "MAIN_ACQUIRE", 3: "TIME_ACQUIRE",
          4: "LOCKED", 5: "HOLDOVER"}
STAGE_HELPER_ACQUIRE = 1
STAGE_LOCKED = 4
STAGE_HOLDOVER = 5
PS_UNCALIBRATED = 8
PS_SLAVE = 9
PS_MASTER = 6
EPOCH_FS = (1_800_000_000 * NS_PER_SEC + 777_123_456) * FS_PER_NS + 317_000


def now_fs():
    return int(get_sim_time("step"))


class Apb:
    def __init__(self, dut):
        self.dut = dut
        self.clk = dut.clk_ref
        self.errors = []
        self.access_cycle = None
        self.setup_cycle = None
        self.lock = cocotb.triggers.Lock()
        dut.s_apb_psel.value = 0
        dut.s_apb_penable.value = 0
        dut.s_apb_pwrite.value = 0
        dut.s_apb_paddr.value = 0
        dut.s_apb_pwdata.value = 0

    async def _transfer(self, addr, write, data=0):
        async with self.lock:
            dut = self.dut
            await RisingEdge(self.clk)
            dut.s_apb_psel.value = 1
            dut.s_apb_pwrite.value = int(write)
            dut.s_apb_paddr.value = addr
            dut.s_apb_pwdata.value = data
            await RisingEdge(self.clk)
            dut.s_apb_penable.value = 1
            # pready is looked at inside the access cycle, the transfer ends at the next edge
            for _ in range(16):
                await ReadOnly()
                if dut.s_apb_pready.value == 1:
                    break
                await RisingEdge(self.clk)
            else:
                raise AssertionError(f"APB access to {addr:#x} never completed")
            self.access_cycle = int(dut.u_loop.u_plant.ref_cycles.value) - 1
            self.setup_cycle = self.access_cycle - 1
            value = int(dut.s_apb_prdata.value) if not write else 0
            if dut.s_apb_pslverr.value == 1:
                self.errors.append(addr)
            await RisingEdge(self.clk)
            dut.s_apb_psel.value = 0
            dut.s_apb_penable.value = 0
            return value

    async def read(self, addr):
        return await self._transfer(addr, False)

    async def write(self, addr, data):
        await self._transfer(addr, True, data)


class BlockClock:
    """Edge times of clk_ref and the block's time of day on them.

    Cycle numbers are absolute clk_ref edge numbers of the simulation. The word
    pump fills `edges` from the edge `base()` on.
    """

    def __init__(self, period_ns):
        self.period_ns = period_ns
        self.edges = array("q")
        self.pump = None
        self.anchor = None

    def base(self):
        first = self.pump.first_edge if self.pump is not None else None
        return 0 if first is None else first

    def cycle_of(self, edge_fs):
        n = bisect_right(self.edges, edge_fs) - 1
        if n < 0 or self.edges[n] != edge_fs:
            raise KeyError(f"no clk_ref edge at {edge_fs} fs")
        return self.base() + n

    def time_of(self, cycle):
        return self.edges[cycle - self.base()]

    def anchor_tod(self, cycle, tod_ns):
        """Tie cycles to time: tod_ns is the time of day at edge `cycle`."""
        self.anchor = (cycle, tod_ns)

    def tod_at_cycle(self, n):
        """Time of day (ns) at edge n, on the 16 ns grid, from the anchor."""
        if self.anchor is None:
            return None
        cycle, tod = self.anchor
        return tod + 16 * (n - cycle)

    def tod_at(self, t_fs):
        """Time of day in fs at any simulation time, interpolated between edges."""
        n = bisect_right(self.edges, t_fs) - 1
        if n < 0 or n + 1 >= len(self.edges) or self.anchor is None:
            return None
        base = self.tod_at_cycle(self.base() + n) * FS_PER_NS
        span = self.edges[n + 1] - self.edges[n]
        return base + (t_fs - self.edges[n]) * CYCLE_FS // span


def build_parameters(path):
    """The -G values of a build file list, following its -f includes."""
    values = {}
    for raw in (ROOT / path).read_text().splitlines():
        line = raw.split("//")[0].strip()
        if line.startswith("-f "):
            values.update(build_parameters(line[3:].strip()))
        elif line.startswith("-G"):
            key, value = line[2:].split("=", 1)
            values[key] = int(value, 0)
    return values


class Env:
    def __init__(self, dut, role="slave", num_ports=1, seed=1, link=None, transport="l2",
                 vcxo_ppm=2.0, helper_ppm=-1.5, parameters=None, epoch_fs=EPOCH_FS, an=True):
        self.dut = dut
        self.role = role
        self.num_ports = num_ports
        self.rng = random.Random(seed)
        self.parameters = build_parameters(os.environ.get("SQ_BUILD_LIST", "rtl/sq_ptp_test.f"))
        # the test build list leaves the port count to the runner
        self.parameters.setdefault("NUM_PORTS", int(dut.NUM_PORTS.value))
        self.parameters.update(parameters or {})
        if self.parameters["NUM_PORTS"] != num_ports:
            raise ValueError(f"build has {self.parameters['NUM_PORTS']} ports, test wants {num_ports}")
        self.link = link or LinkConfig()
        link = self.link
        self.regs = Registers(RegisterMap(ROOT, self.parameters), None)
        self.clock = BlockClock(self.parameters["PPS_PERIOD_NS"])
        self.far = []
        roles = role if isinstance(role, (list, tuple)) else [role] * num_ports
        links = link if isinstance(link, (list, tuple)) else [self.link] * num_ports
        self.link = links[0]
        self.links = links
        for port in range(num_ports):
            cls = MasterEnd if roles[port] == "slave" else PeerEnd
            kwargs = dict(transport=transport, link_timer=self.parameters["LINK_TIMER_CYCLES"],
                          clock_identity=0x001122FFFE334455 + (port << 8))
            if roles[port] == "master":
                kwargs["block_tod"] = self.clock.tod_at
            else:
                kwargs["sync_interval"] = self.parameters["SYNC_INTERVAL_RESET"]
                kwargs["announce_interval"] = self.parameters["ANNOUNCE_INTERVAL_RESET"]
            self.far.append(cls(port, links[port], random.Random(seed * 7 + port), epoch_fs,
                                **kwargs))
        # SQ_TOP_AN_OFF=1 runs every test with auto-negotiation off on both ends, to get past
        # a link that does not come up. CI runs with the reset value.
        self.an = an and os.environ.get("SQ_TOP_AN_OFF", "0") != "1"
        for far in self.far:
            far.an.enabled = self.an
            far.an.restart()
        self.vcxo_ppm = vcxo_ppm
        self.helper_ppm = helper_ppm
        self.failures = []
        self.pps_times = []
        self.tod_reads = []
        self.status_log = []
        self.dac_range = dict(main=(0, 0xFFFF), helper=(0, 0xFFFF))
        self.dac_samples = 0
        self.spi_base = 0
        self.spi_reported = 0
        self.wall_start = None
        self.sim_start = None
        self.master_epoch_fs = epoch_fs

    def fail(self, text):
        self.dut._log.error(text)
        self.failures.append(text)

    # bring-up
    async def start(self):
        dut = self.dut
        self.attach()
        # power-on reset first, the domain resets eight cycles after it
        for _ in range(12):
            await RisingEdge(dut.clk_ref)
        await FallingEdge(dut.clk_ref)
        dut.rst_por.value = 0
        for _ in range(8):
            await RisingEdge(dut.clk_ref)
        await FallingEdge(dut.clk_ref)
        dut.rst_ref.value = 0
        await FallingEdge(dut.clk_dmtd)
        dut.rst_dmtd.value = 0
        for port in range(self.num_ports):
            await FallingEdge(dut.g_port[port].clk)
        dut.rst_rx.value = 0
        for _ in range(4):
            await RisingEdge(dut.clk_ref)
        await self.settle()

    def attach(self):
        """Plant settings, drivers and monitors, with every reset asserted."""
        dut = self.dut
        plant = dut.u_loop.u_plant
        plant.main_offset_ppt.value = int(self.vcxo_ppm * 1e6)
        plant.helper_offset_ppt.value = int(self.helper_ppm * 1e6)
        plant.noise_sigma_fs.value = self.link.noise_sigma_fs
        plant.noise_seed.value = self.rng.getrandbits(63) | 1
        plant.rx_locked.value = 0
        # kept here because a write is only seen by a read after the next write phase
        self.rx_locked_mask = 0
        dut.rst_por.value = 1
        dut.rst_ref.value = 1
        dut.rst_rx.value = (1 << self.num_ports) - 1
        dut.rst_dmtd.value = 1
        dut.ext_event_in.value = 0
        dut.s_axis_tvalid.value = 0
        dut.s_axis_tdata.value = 0
        dut.s_axis_tkeep.value = 0
        dut.s_axis_tlast.value = 0
        dut.s_axis_tdest.value = 0
        dut.m_axis_tready.value = 1
        self.regs.apb = Apb(dut)
        self.apb = self.regs.apb
        self.pump = WordPump(dut.u_loop.u_serdes, self.far, self.clock.edges)
        self.clock.pump = self.pump
        cocotb.start_soon(self.pump.tx_loop())
        for port in range(self.num_ports):
            cocotb.start_soon(self.pump.rx_loop(port))
        cocotb.start_soon(self._pps_loop())

    async def settle(self):
        """Bookkeeping once the resets are released."""
        # a reset can cut a DAC frame short, so count violations from here on
        self.spi_base = int(self.dut.u_loop.u_plant.spi_violations.value)
        if not self.an:
            for port in range(self.num_ports):
                await self.regs.update("PORT_CTRL", port, AN_ENABLE=0)
            await self.commit()
        self.wall_start = time.time()
        self.sim_start = self.cycles()

    def connect(self, port=0, divider=None):
        far = self.far[port]
        phase = far.connect(divider)
        self.dut.u_loop.u_plant.rx_phase_fs[port].value = phase
        self.rx_locked_mask |= 1 << port
        self.dut.u_loop.u_plant.rx_locked.value = self.rx_locked_mask
        return far.serdes.divider

    def disconnect(self, port=0):
        self.far[port].disconnect()
        self.rx_locked_mask &= ~(1 << port)
        self.dut.u_loop.u_plant.rx_locked.value = self.rx_locked_mask

    async def _pps_loop(self):
        while True:
            await RisingEdge(self.dut.pps_out)
            t = now_fs()
            # with random initial contents the output settles at time 0, which is no pulse
            if t == 0:
                continue
            if self.pps_times and t - self.pps_times[-1] < self.parameters["PPS_PERIOD_NS"] * FS_PER_NS // 2:
                self.fail(f"PPS edges {t - self.pps_times[-1]} fs apart")
            self.pps_times.append(t)
            self._check_dacs()

    def _check_dacs(self):
        plant = self.dut.u_loop.u_plant
        for name, code in (("main", int(plant.main_dac_code.value)),
                           ("helper", int(plant.helper_dac_code.value))):
            low, high = self.dac_range[name]
            if not low <= code <= high:
                self.fail(f"{name} DAC code {code:#06x} outside {low:#06x}..{high:#06x}")
        self.dac_samples += 1
        violations = int(plant.spi_violations.value) - self.spi_base
        if violations > self.spi_reported:
            self.spi_reported = violations
            self.fail(f"SPI framing or timing violations: {violations}")

    # time of day
    async def read_tod(self):
        """Read TOD_NS and the snapshot. Returns (setup cycle of the read, Timestamp, epoch)."""
        addr = self.regs.map.address("TOD_NS")
        ns = await self.apb.read(addr)
        cycle = self.apb.setup_cycle
        sec_lo = await self.regs.read("TOD_SEC_LO")
        hi = await self.regs.read("TOD_SEC_HI")
        frac = await self.regs.read("TOD_FRAC") & 0xFFFF
        sec = sec_lo | ((hi & 0xFFFF) << 32)
        if ns >= NS_PER_SEC:
            self.fail(f"TOD_NS reads {ns}, not below 10^9")
            ns = 0
        ts = Timestamp(sec, ns & ((1 << 30) - 1), frac)
        valid = self.regs.map.extract("STATUS", "TIME_VALID", await self.regs.read("STATUS"))
        if valid and self.tod_reads and self.tod_reads[-1][2] and ts < self.tod_reads[-1][1]:
            self.fail(f"time of day went backwards while valid: {self.tod_reads[-1][1]} then {ts}")
        self.tod_reads.append((cycle, ts, valid))
        return cycle, ts, (hi >> 16) & 0xF

    async def status(self):
        word = await self.regs.read("STATUS")
        fields = {name: self.regs.map.extract("STATUS", name, word)
                  for name in self.regs.map.fields("STATUS")}
        return fields

    async def port_state(self, port=0):
        return await self.regs.field("PORT_STATUS", "STATE", port)

    async def commit(self, timeout_cycles=20000):
        """Write CTRL.COMMIT and wait until it lands. Returns the access cycle of the write."""
        await self.regs.update("CTRL", COMMIT=1)
        access = self.apb.access_cycle
        start = self.cycles()
        while (await self.status())["COMMIT_PENDING"]:
            if self.cycles() - start > timeout_cycles:
                raise AssertionError("configuration commit never applied")
            await self.wait_cycles(200)
        return access

    async def wait_cycles(self, n):
        """About n clk_ref cycles, without a Python callback per edge."""
        if n > 4:
            await Timer(16 * (n - 2), "ns")
        await RisingEdge(self.dut.clk_ref)

    async def edge_time(self, cycle):
        """Simulation time of clk_ref edge `cycle`, once the batch holding it is in."""
        while len(self.clock.edges) + self.clock.base() <= cycle:
            await RisingEdge(self.dut.clk_ref)
        return self.clock.time_of(cycle)

    def cycles(self):
        return int(self.dut.u_loop.u_plant.ref_cycles.value)

    def cycles_per_second(self):
        wall = time.time() - self.wall_start
        return (self.cycles() - self.sim_start) / wall if wall > 0 else 0.0

    def edge_errors_ps(self, first, last):
        """Time error of edges[first:last] against the master's 16 ns grid."""
        errors = []
        for n in range(first, last):
            error = (self.master_epoch_fs + self.clock.edges[n]) % CYCLE_FS
            if error > CYCLE_FS // 2:
                error -= CYCLE_FS
            errors.append(error / 1000.0)
        return errors

    def pps_errors_ps(self, since_fs=0):
        """PPS time error against the model master, each edge should sit on a PPS multiple."""
        period_fs = self.parameters["PPS_PERIOD_NS"] * FS_PER_NS
        errors = []
        for t in self.pps_times:
            if t < since_fs:
                continue
            master_fs = self.master_epoch_fs + t
            error = master_fs % period_fs
            if error > period_fs // 2:
                error -= period_fs
            # a master time past the PPS multiple means the block's PPS is late
            errors.append(error / 1000.0)
        return errors
