"""Register block tests against the register tables of the interface specification."""

import csv
import os
import random
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge, ReadOnly

ROOT = Path(os.environ["SQ_ROOT"])
PORT_BASE, PORT_STRIDE = 0x400, 0x100


def load_table(name):
    with open(ROOT / "doc" / name, newline="") as handle:
        return list(csv.DictReader(handle))


def expected_registers(dut, num_ports):
    """Map address -> (access per bit mask, reset value) built from the tables."""
    params = {k: int(v) for k, v in PARAMS.items()}
    regs = {}

    def add(base, rows, port):
        for row in rows:
            addr = base + int(row["offset"], 16)
            msb, lsb = int(row["msb"]), int(row["lsb"])
            width = msb - lsb + 1
            mask = ((1 << width) - 1) << lsb
            reset = row["reset"]
            if reset in params:
                value = params[reset]
            elif reset == "PPS_PERIOD_NS/32":
                value = params["PPS_PERIOD_NS"] // 32
            else:
                value = int(reset, 0)
            if "plus port number" in row["description"]:
                value += port
            value &= (1 << width) - 1
            access = row["access"]
            # a field that the build does not have reads 0 and ignores writes
            if num_ports == 1 and "ignores writes in the one-port build" in row["description"]:
                access, value = "RO", 0
            entry = regs.setdefault(addr, {"name": row["register"], "fields": []})
            entry["fields"].append((row["field"], mask, lsb, value, access, row["shadowed"]))

    add(0, load_table("registers.csv"), 0)
    for port in range(num_ports):
        add(PORT_BASE + PORT_STRIDE * port, load_table("registers_port.csv"), port)
    return regs


PARAMS = {}


class Apb:
    def __init__(self, dut):
        self.dut = dut

    async def access(self, addr, data=None):
        dut = self.dut
        await FallingEdge(dut.clk)
        dut.s_apb_psel.value = 1
        dut.s_apb_penable.value = 0
        dut.s_apb_pwrite.value = 0 if data is None else 1
        dut.s_apb_paddr.value = addr
        dut.s_apb_pwdata.value = 0 if data is None else data
        await FallingEdge(dut.clk)
        dut.s_apb_penable.value = 1
        await ReadOnly()
        assert int(dut.s_apb_pready.value) == 1, "pready low in the access phase"
        rdata = int(dut.s_apb_prdata.value)
        err = int(dut.s_apb_pslverr.value)
        await FallingEdge(dut.clk)
        dut.s_apb_psel.value = 0
        dut.s_apb_penable.value = 0
        return rdata, err

    async def read(self, addr):
        return await self.access(addr)

    async def write(self, addr, data):
        return await self.access(addr, data)


async def start(dut, hold_reset_low=True):
    cocotb.start_soon(Clock(dut.clk, 16, unit="ns").start())
    for name in ("s_apb_psel", "s_apb_penable", "s_apb_pwrite", "s_apb_paddr", "s_apb_pwdata",
                 "pps_tick", "sts_irq_status"):
        getattr(dut, name).value = 0
    dut.rst.value = 1
    await ClockCycles(dut.clk, 3)
    await ReadOnly()
    assert int(dut.s_apb_pready.value) == 0, "pready must stay low in reset"
    await FallingEdge(dut.clk)
    dut.rst.value = 0


def setup_params(dut):
    PARAMS.clear()
    for name in ("NUM_PORTS", "DMTD_LOG2N", "PPS_PERIOD_NS", "SYNC_INTERVAL_RESET",
                 "LOG_SYNC_INTERVAL_RESET", "ANNOUNCE_INTERVAL_RESET",
                 "LOG_ANNOUNCE_INTERVAL_RESET", "ANNOUNCE_TIMEOUT_RESET", "HELPER_KP_RESET",
                 "HELPER_KI_RESET", "MAIN_KP_RESET", "MAIN_KI_RESET", "TIME_KP_RESET",
                 "TIME_KI_RESET", "SLEW_LIMIT_RESET", "DEGLITCH_THR_RESET",
                 "HELPER_TIMEOUT_RESET", "MAIN_TIMEOUT_RESET", "TIME_TIMEOUT_RESET"):
        PARAMS[name] = int(getattr(dut, name).value.to_signed()) if name.startswith("LOG_") \
            else int(getattr(dut, name).value)


async def pulse_pps(dut):
    await FallingEdge(dut.clk)
    dut.pps_tick.value = 1
    await FallingEdge(dut.clk)
    dut.pps_tick.value = 0


# ESMC status fields and the inputs that drive them, per port unless global
ESMC_STATUS_INPUTS = [
    ("registers.csv", "ESMC_STATUS", "BLOCK_QL", "sts_block_ql"),
    ("registers_port.csv", "ESMC_STATUS", "RX_QL", "sts_esmc_rx_ql"),
    ("registers_port.csv", "ESMC_STATUS", "RX_VALID", "sts_esmc_rx_valid"),
    ("registers_port.csv", "ESMC_STATUS", "ELIGIBLE", "sts_esmc_eligible"),
    ("registers_port.csv", "ESMC_STATUS", "RX_EXT_VALID", "sts_esmc_rx_ext_valid"),
    ("registers_port.csv", "ESMC_STATUS", "TX_QL", "sts_esmc_tx_ql"),
    ("registers_port.csv", "ESMC_RX_EXT", "ESSM", "sts_esmc_rx_essm"),
    ("registers_port.csv", "ESMC_RX_EXT", "FLAGS", "sts_esmc_rx_flags"),
    ("registers_port.csv", "ESMC_RX_EXT", "EEEC_COUNT", "sts_esmc_rx_eeec"),
    ("registers_port.csv", "ESMC_RX_EXT", "EEC_COUNT", "sts_esmc_rx_eec"),
]
ESMC_ID_INPUT = "sts_esmc_rx_identity"


def table_row(table, register, field):
    return next(r for r in load_table(table) if r["register"] == register and r["field"] == field)


def row_width(row):
    return int(row["msb"]) - int(row["lsb"]) + 1


def esmc_status_resets(num_ports):
    """Values per input and port that make the block read its table resets."""
    values = {}
    for table, register, field, name in ESMC_STATUS_INPUTS:
        row = table_row(table, register, field)
        ports = 1 if table == "registers.csv" else num_ports
        values[name] = [int(row["reset"], 0)] * ports
    values[ESMC_ID_INPUT] = [0] * num_ports
    return values


def drive_esmc_status(dut, num_ports, values):
    for table, register, field, name in ESMC_STATUS_INPUTS:
        width = row_width(table_row(table, register, field))
        getattr(dut, name).value = sum(v << (width * p) for p, v in enumerate(values[name]))
    dut.sts_esmc_rx_identity.value = sum(v << (64 * p)
                                         for p, v in enumerate(values[ESMC_ID_INPUT]))


@cocotb.test()
async def reset_values_and_access(dut):
    """Every field resets to the table's value, RW fields hold what is written, RO fields do not."""
    setup_params(dut)
    num_ports = PARAMS["NUM_PORTS"]
    # status inputs read as zero; the tables give the status reset as the block's own
    dut.evt_empty.value = 1
    dut.sts_main_dac.value = 0x8000
    dut.sts_helper_dac.value = 0x8000
    dut.sts_on_grid.value = int(table_row("registers.csv", "STATUS", "ON_GRID")["reset"], 0)
    state = table_row("registers_port.csv", "PORT_STATUS", "STATE")
    dut.sts_port_state.value = sum(int(state["reset"], 0) << (row_width(state) * p)
                                   for p in range(num_ports))
    drive_esmc_status(dut, num_ports, esmc_status_resets(num_ports))
    await start(dut)
    apb = Apb(dut)
    regs = expected_registers(dut, num_ports)
    for addr, reg in sorted(regs.items()):
        rdata, err = await apb.read(addr)
        assert err == 0, f"{reg['name']} at 0x{addr:03X} gave pslverr"
        for field, mask, lsb, value, access, _ in reg["fields"]:
            if access in ("WO",):
                assert rdata & mask == 0, f"{reg['name']}.{field} command bit reads non-zero"
            elif access in ("RW", "RO", "W1C") and reg["name"] not in ("TOD_NS",):
                got = (rdata & mask) >> lsb
                assert got == value, \
                    f"{reg['name']}.{field} reset 0x{got:X}, table says 0x{value:X}"
    # write a pattern to every RW field, RO fields keep their value
    for addr, reg in sorted(regs.items()):
        rw_mask = sum(m for _, m, _, _, a, _ in reg["fields"] if a == "RW")
        if not rw_mask or reg["name"] == "IRQ_MASK":
            continue
        pattern = 0xA5C3_5A3C ^ addr
        await apb.write(addr, pattern)
        rdata, _ = await apb.read(addr)
        assert rdata & rw_mask == pattern & rw_mask, f"{reg['name']} RW readback"
    # every RO register ignores writes
    for addr, reg in sorted(regs.items()):
        if all(a == "RO" for _, _, _, _, a, _ in reg["fields"]) and reg["name"] != "TOD_NS":
            before, _ = await apb.read(addr)
            await apb.write(addr, 0xFFFF_FFFF)
            after, _ = await apb.read(addr)
            assert before == after, f"{reg['name']} changed on a write"


@cocotb.test()
async def unmapped_addresses(dut):
    """An address outside the map answers with pslverr and reads zero."""
    setup_params(dut)
    await start(dut)
    apb = Apb(dut)
    regs = expected_registers(dut, PARAMS["NUM_PORTS"])
    holes = [a for a in range(0, 0x1000, 4) if a not in regs]
    for addr in holes[::7] + [0xFFC, PORT_BASE + PORT_STRIDE * PARAMS["NUM_PORTS"]]:
        if addr in regs:
            continue
        rdata, err = await apb.read(addr)
        assert err == 1 and rdata == 0, f"0x{addr:03X}: err {err} data 0x{rdata:X}"
        _, err = await apb.write(addr, 0x1234)
        assert err == 1


@cocotb.test()
async def shadow_commit_at_pps(dut):
    """Shadow writes take effect together at the first PPS tick after COMMIT."""
    setup_params(dut)
    await start(dut)
    apb = Apb(dut)
    await apb.write(0x294, 8192)  # SYNC_INTERVAL
    await apb.write(0x120, 77)  # STEP_THRESHOLD
    assert int(dut.cfg_sync_interval.value) == PARAMS["SYNC_INTERVAL_RESET"]
    await apb.write(0x008, 1)
    status, _ = await apb.read(0x00C)
    assert status >> 11 & 1, "commit pending not shown"
    await ClockCycles(dut.clk, 5)
    assert int(dut.cfg_sync_interval.value) == PARAMS["SYNC_INTERVAL_RESET"], "applied before the tick"
    await pulse_pps(dut)
    await RisingEdge(dut.clk)
    assert int(dut.cfg_sync_interval.value) == 8192
    assert int(dut.cfg_step_threshold.value) == 77
    status, _ = await apb.read(0x00C)
    assert not status >> 11 & 1, "commit still pending"


@cocotb.test()
async def shadow_write_in_commit_cycle(dut):
    """A shadow write in the cycle of the copy lands after it and waits for the next commit."""
    setup_params(dut)
    await start(dut)
    apb = Apb(dut)
    await apb.write(0x120, 100)
    await apb.write(0x008, 1)
    # the access phase of this write coincides with the PPS tick
    await FallingEdge(dut.clk)
    dut.s_apb_psel.value = 1
    dut.s_apb_pwrite.value = 1
    dut.s_apb_paddr.value = 0x120
    dut.s_apb_pwdata.value = 200
    await FallingEdge(dut.clk)
    dut.s_apb_penable.value = 1
    dut.pps_tick.value = 1
    await FallingEdge(dut.clk)
    dut.s_apb_psel.value = 0
    dut.s_apb_penable.value = 0
    dut.pps_tick.value = 0
    assert int(dut.cfg_step_threshold.value) == 100, "copy must take the value before the write"
    shadow, _ = await apb.read(0x120)
    assert shadow == 200
    await pulse_pps(dut)
    assert int(dut.cfg_step_threshold.value) == 100, "no commit pending, nothing copied"
    await apb.write(0x008, 1)
    await pulse_pps(dut)
    await RisingEdge(dut.clk)
    assert int(dut.cfg_step_threshold.value) == 200


@cocotb.test()
async def commit_in_tick_cycle(dut):
    """CTRL.COMMIT written in the cycle of a PPS tick waits for the next tick.

    The tick is placed one cycle before, in and one cycle after the access
    phase of the commit write. Only the tick after the write copies.
    """
    setup_params(dut)
    await start(dut)
    apb = Apb(dut)
    value = PARAMS["SYNC_INTERVAL_RESET"]
    for tick_at, copied in ((-1, False), (0, False), (1, True)):
        value += 1024
        await apb.write(0x294, value)
        await ClockCycles(dut.clk, 3)
        before = int(dut.cfg_sync_interval.value)
        await write_with_tick(dut, 0x008, 1, tick_at)
        await ClockCycles(dut.clk, 3)
        status, _ = await apb.read(0x00C)
        got = int(dut.cfg_sync_interval.value)
        if copied:
            assert got == value and not status >> 11 & 1, \
                f"tick after the write: SYNC_INTERVAL {got}, pending {status >> 11 & 1}"
        else:
            assert got == before, f"tick {tick_at} cycles from the write copied {got}"
            assert status >> 11 & 1, f"tick {tick_at} cycles from the write: commit no longer pending"
            await pulse_pps(dut)
            await ClockCycles(dut.clk, 2)
            status, _ = await apb.read(0x00C)
            assert int(dut.cfg_sync_interval.value) == value and not status >> 11 & 1, \
                f"the next tick did not copy after a commit {tick_at} cycles from a tick"


@cocotb.test()
async def irq_status_and_mask(dut):
    """IRQ_STATUS reads the fault manager's sticky bits and a write passes the W1C strobe."""
    setup_params(dut)
    await start(dut)
    apb = Apb(dut)
    dut.sts_irq_status.value = 0b100101
    rdata, _ = await apb.read(0x010)
    assert rdata == 0b100101
    strobes = []

    async def watch():
        while True:
            await RisingEdge(dut.clk)
            if int(dut.irq_w1c_strobe.value):
                strobes.append(int(dut.irq_w1c_value.value))
    cocotb.start_soon(watch())
    await apb.write(0x010, 0b000101)
    await ClockCycles(dut.clk, 2)
    assert strobes == [0b000101], strobes
    await apb.write(0x014, 0b110011)
    await RisingEdge(dut.clk)
    assert int(dut.cfg_irq_mask.value) == 0b110011
    rdata, _ = await apb.read(0x014)
    assert rdata == 0b110011


@cocotb.test()
async def irq_time_refused_bit(dut):
    """IRQ_STATUS.TIME_REFUSED is bit 6: it reads, clears by W1C and has its own mask bit."""
    setup_params(dut)
    await start(dut)
    apb = Apb(dut)
    table = {row["field"]: row for row in load_table("registers.csv")
             if row["register"] in ("IRQ_STATUS", "IRQ_MASK")}
    bit = int(table["TIME_REFUSED"]["lsb"])
    assert bit == 6 and table["TIME_REFUSED"]["access"] == "W1C"
    mask_width = int(table["IRQ_MASK"]["msb"]) - int(table["IRQ_MASK"]["lsb"]) + 1
    dut.sts_irq_status.value = 1 << bit
    rdata, _ = await apb.read(0x010)
    assert rdata == 1 << bit, hex(rdata)
    strobes = []

    async def watch():
        while True:
            await RisingEdge(dut.clk)
            if int(dut.irq_w1c_strobe.value):
                strobes.append(int(dut.irq_w1c_value.value))
    cocotb.start_soon(watch())
    await apb.write(0x010, 0xFFFF_FFFF)
    await apb.write(0x010, 1 << bit)
    await ClockCycles(dut.clk, 2)
    assert strobes == [(1 << mask_width) - 1, 1 << bit], strobes
    await apb.write(0x014, 0xFFFF_FFFF)
    rdata, _ = await apb.read(0x014)
    assert rdata == (1 << mask_width) - 1, hex(rdata)
    assert int(dut.cfg_irq_mask.value) == (1 << mask_width) - 1
    await apb.write(0x014, 1 << bit)
    rdata, _ = await apb.read(0x014)
    assert rdata == 1 << bit and int(dut.cfg_irq_mask.value) == 1 << bit


@cocotb.test()
async def commands_and_snapshot(dut):
    """Command bits pulse once; reading TOD_NS latches the whole time of day."""
    setup_params(dut)
    await start(dut)
    apb = Apb(dut)
    seen = {"cnt_clear": 0, "evt_pop": 0, "host_step_valid": 0}

    async def count():
        while True:
            await RisingEdge(dut.clk)
            for k in seen:
                seen[k] += int(getattr(dut, k).value)
    cocotb.start_soon(count())
    await apb.write(0x05C, 0xFFFF_FFF0)
    await apb.write(0x060, 0xFFFF_FFFF)
    await apb.write(0x064, 0b10)
    await apb.write(0x008, (1 << 1) | (1 << 5))
    await ClockCycles(dut.clk, 2)
    assert seen == {"cnt_clear": 1, "evt_pop": 1, "host_step_valid": 1}, seen
    assert int(dut.host_step_ns.value.to_signed()) == -16
    sec, ns, frac = 1_800_000_123, 999_999_984, 0x1234
    dut.tod.value = (sec << 46) | (ns << 16) | frac
    dut.tod_epoch.value = 5
    rdata, _ = await apb.read(0x040)
    assert rdata == ns
    dut.tod.value = 0
    lo, _ = await apb.read(0x044)
    hi, _ = await apb.read(0x048)
    fr, _ = await apb.read(0x04C)
    assert lo == sec & 0xFFFF_FFFF and hi & 0xFFFF == sec >> 32 and hi >> 16 & 0xF == 5
    assert fr == frac


def port_counter_offsets():
    """Offsets of the port counters, in the order of the port table."""
    offsets = sorted({int(row["offset"], 16) for row in load_table("registers_port.csv")
                      if row["register"].startswith("CNT_")})
    assert offsets == list(range(0x80, 0x80 + 4 * len(offsets), 4)), "counters not contiguous"
    return offsets


@cocotb.test()
async def port_counters_and_status(dut):
    """Every port counter and the port status read from the right port."""
    setup_params(dut)
    await start(dut)
    apb = Apb(dut)
    num_ports = PARAMS["NUM_PORTS"]
    offsets = port_counter_offsets()
    value = 0
    for port in range(num_ports):
        for index in range(len(offsets)):
            value |= (port * 1000 + index + 1) << (32 * (port * len(offsets) + index))
    dut.cnt_port.value = value
    dut.sts_port_state.value = sum((6 + p) << (4 * p) for p in range(num_ports))
    for port in range(num_ports):
        base = PORT_BASE + PORT_STRIDE * port
        for index, offset in enumerate(offsets):
            rdata, err = await apb.read(base + offset)
            assert err == 0 and rdata == port * 1000 + index + 1, \
                f"port {port} counter at 0x{offset:02X}: err {err} data {rdata}"
        rdata, err = await apb.read(base + offsets[-1] + 4)
        assert err == 1 and rdata == 0, "address after the last counter must be unmapped"
        rdata, _ = await apb.read(base + 0x40)
        assert rdata & 0xF == 6 + port


def port_field(name, field):
    row = next(r for r in load_table("registers_port.csv")
               if r["register"] == name and r["field"] == field)
    return int(row["offset"], 16), int(row["msb"]), int(row["lsb"])


def port_output(dut, name, port, width):
    return int(getattr(dut, name).value) >> (port * width) & ((1 << width) - 1)


@cocotb.test()
async def port_ip6_configuration(dut):
    """Transport, IPv6 source address and scope reach the port outputs at a commit.

    IP6_ADDR_0 holds address bits 127:96, the first on the wire, so it lands
    in the top bits of cfg_ip6_addr. Every transport code, reserved 3
    included, passes through as written.
    """
    setup_params(dut)
    await start(dut)
    apb = Apb(dut)
    num_ports = PARAMS["NUM_PORTS"]
    regs = expected_registers(dut, num_ports)
    ctrl_offset, transport_msb, transport_lsb = port_field("PORT_CTRL", "TRANSPORT")
    transport_w = transport_msb - transport_lsb + 1
    scope_offset, scope_msb, scope_lsb = port_field("IP6_SCOPE", "SCOPE")
    scope_w = scope_msb - scope_lsb + 1
    address_offsets = [port_field(f"IP6_ADDR_{n}", "ADDR")[0] for n in range(4)]

    def reset_of(port, offset):
        return sum(value << lsb for _, _, lsb, value, _, _ in
                   regs[PORT_BASE + PORT_STRIDE * port + offset]["fields"])

    def expected(words):
        return sum(word << (32 * (3 - n)) for n, word in enumerate(words))

    def scope(transport, port):
        return (3 * transport + port + 2) & ((1 << scope_w) - 1)

    async def check(port, transport, address, scope, when):
        await RisingEdge(dut.clk)
        await ReadOnly()
        got = (port_output(dut, "cfg_transport", port, transport_w),
               port_output(dut, "cfg_ip6_addr", port, 128),
               port_output(dut, "cfg_ip6_scope", port, scope_w))
        assert got == (transport, address, scope), \
            f"port {port} {when}: transport {got[0]}, address {got[1]:032X}, scope {got[2]:X}"

    for port in range(num_ports):
        await check(port, reset_of(port, ctrl_offset) >> transport_lsb & ((1 << transport_w) - 1),
                    expected([reset_of(port, o) for o in address_offsets]),
                    reset_of(port, scope_offset) >> scope_lsb, "after reset")

    for transport in range(1 << transport_w):
        words = {}
        for port in range(num_ports):
            base = PORT_BASE + PORT_STRIDE * port
            ctrl = reset_of(port, ctrl_offset) & ~(((1 << transport_w) - 1) << transport_lsb)
            await apb.write(base + ctrl_offset, ctrl | (transport ^ port) << transport_lsb)
            words[port] = [0x2001_0DB8 + 0x1111 * transport, 0x0000_0100 + port,
                           0x8000_0000 | transport << 8 | port, 0x0000_00FF ^ transport]
            for offset, word in zip(address_offsets, words[port]):
                await apb.write(base + offset, word)
            await apb.write(base + scope_offset, 0xFFFF_FFF0 | scope(transport, port))
            rdata, _ = await apb.read(base + scope_offset)
            assert rdata == scope(transport, port), f"IP6_SCOPE reads 0x{rdata:X}"
        before = [(port_output(dut, "cfg_transport", p, transport_w),
                   port_output(dut, "cfg_ip6_addr", p, 128),
                   port_output(dut, "cfg_ip6_scope", p, scope_w)) for p in range(num_ports)]
        await apb.write(0x008, 1)
        await ClockCycles(dut.clk, 3)
        for port in range(num_ports):
            await check(port, *before[port], "before the PPS tick")
        await pulse_pps(dut)
        for port in range(num_ports):
            await check(port, transport ^ port, expected(words[port]), scope(transport, port),
                        f"after the commit of transport {transport}")


@cocotb.test()
async def unused_bits_read_zero(dut):
    """Bits outside the fields of a RW register read as zero after writing ones.

    PORT_CTRL bit 1, the transport bit of the earlier map, is one of them.
    """
    setup_params(dut)
    await start(dut)
    apb = Apb(dut)
    regs = expected_registers(dut, PARAMS["NUM_PORTS"])
    for addr, reg in sorted(regs.items()):
        if not all(a == "RW" for _, _, _, _, a, _ in reg["fields"]) or reg["name"] == "IRQ_MASK":
            continue
        field_mask = sum(m for _, m, _, _, _, _ in reg["fields"])
        await apb.write(addr, 0xFFFF_FFFF)
        rdata, _ = await apb.read(addr)
        assert rdata == field_mask, \
            f"{reg['name']} at 0x{addr:03X} reads 0x{rdata:08X}, fields 0x{field_mask:08X}"


@cocotb.test()
async def access_right_after_reset(dut):
    """An access in the first cycle after reset ends completes normally."""
    setup_params(dut)
    cocotb.start_soon(Clock(dut.clk, 16, unit="ns").start())
    for name in ("s_apb_penable", "s_apb_pwrite", "s_apb_pwdata", "pps_tick", "sts_irq_status"):
        getattr(dut, name).value = 0
    dut.rst.value = 1
    dut.s_apb_psel.value = 1
    dut.s_apb_paddr.value = 0x000
    await ClockCycles(dut.clk, 3)
    await FallingEdge(dut.clk)
    dut.rst.value = 0
    await FallingEdge(dut.clk)
    dut.s_apb_penable.value = 1
    await ReadOnly()
    assert int(dut.s_apb_pready.value) == 1
    identity = expected_registers(dut, PARAMS["NUM_PORTS"])[0x000]["fields"]
    assert int(dut.s_apb_prdata.value) == sum(value << lsb for _, _, lsb, value, _, _ in identity)
    await FallingEdge(dut.clk)
    dut.s_apb_psel.value = 0
    dut.s_apb_penable.value = 0


# ESMC configuration fields and the outputs that carry them
ESMC_CONFIG_OUTPUTS = [
    ("registers.csv", "ESMC_TIMERS", "INTERVAL", "cfg_esmc_interval"),
    ("registers.csv", "ESMC_TIMERS", "TIMEOUT", "cfg_esmc_timeout"),
    ("registers.csv", "ESMC_TIMERS", "WAIT_TO_RESTORE", "cfg_esmc_wait_to_restore"),
    ("registers.csv", "ESMC_QL", "MIN_QL", "cfg_min_ql"),
    ("registers.csv", "ESMC_QL", "LOCKED_QL", "cfg_locked_ql"),
    ("registers.csv", "ESMC_QL", "HOLDOVER_QL", "cfg_holdover_ql"),
    ("registers.csv", "ESMC_QL", "FREE_RUN_QL", "cfg_free_run_ql"),
    ("registers_port.csv", "ESMC_CTRL", "TX_ENABLE", "cfg_esmc_tx_enable"),
    ("registers_port.csv", "ESMC_CTRL", "RX_ENABLE", "cfg_esmc_rx_enable"),
    ("registers_port.csv", "ESMC_CTRL", "QUALIFY", "cfg_esmc_qualify"),
    ("registers_port.csv", "ESMC_CTRL", "EXT_TLV", "cfg_esmc_ext_tlv"),
]


def esmc_config(dut, num_ports):
    """Every ESMC configuration output, per field and port."""
    got = {}
    for table, register, field, name in ESMC_CONFIG_OUTPUTS:
        width = row_width(table_row(table, register, field))
        ports = 1 if table == "registers.csv" else num_ports
        for port in range(ports):
            got[(field, port)] = port_output(dut, name, port, width)
    return got


def esmc_words(num_ports, fields):
    """APB words of the ESMC configuration registers from field values."""
    words = {}
    for table, register, field, _ in ESMC_CONFIG_OUTPUTS:
        row = table_row(table, register, field)
        ports = 1 if table == "registers.csv" else num_ports
        for port in range(ports):
            base = 0 if table == "registers.csv" else PORT_BASE + PORT_STRIDE * port
            addr = base + int(row["offset"], 16)
            words[addr] = words.get(addr, 0) | fields[(field, port)] << int(row["lsb"])
    return words


@cocotb.test()
async def esmc_shadow_commit(dut):
    """The ESMC configuration resets to its table values and changes only at
    the PPS tick after a commit, all fields together. A minimum QL of 0xF or
    0x0 is held as written."""
    setup_params(dut)
    await start(dut)
    apb = Apb(dut)
    num_ports = PARAMS["NUM_PORTS"]
    rng = random.Random(8264)

    expected = {}
    for table, register, field, _ in ESMC_CONFIG_OUTPUTS:
        row = table_row(table, register, field)
        for port in range(1 if table == "registers.csv" else num_ports):
            expected[(field, port)] = int(row["reset"], 0)
    await RisingEdge(dut.clk)
    await ReadOnly()
    got = esmc_config(dut, num_ports)
    assert got == expected, f"after reset {got}, tables {expected}"

    for minimum in (0xF, 0x0, None):
        fields = {}
        for table, register, field, _ in ESMC_CONFIG_OUTPUTS:
            width = row_width(table_row(table, register, field))
            for port in range(1 if table == "registers.csv" else num_ports):
                fields[(field, port)] = rng.randrange(1 << width)
        if minimum is not None:
            fields[("MIN_QL", 0)] = minimum
        for addr, word in esmc_words(num_ports, fields).items():
            await apb.write(addr, word)
            rdata, err = await apb.read(addr)
            assert err == 0 and rdata == word, f"0x{addr:03X} reads 0x{rdata:X}, wrote 0x{word:X}"
        await apb.write(0x008, 1)
        await ClockCycles(dut.clk, 3)
        await ReadOnly()
        got = esmc_config(dut, num_ports)
        assert got == expected, f"changed before the tick: {got}"
        await pulse_pps(dut)
        await ReadOnly()
        got = esmc_config(dut, num_ports)
        assert got == fields, f"after the commit {got}, written {fields}"
        expected = fields


@cocotb.test()
async def esmc_status_read_only(dut):
    """ESMC_STATUS, ESMC_RX_EXT and ESMC_RX_ID_LO/HI show their inputs at the
    field positions of the tables, for the right port, and ignore writes."""
    setup_params(dut)
    await start(dut)
    apb = Apb(dut)
    num_ports = PARAMS["NUM_PORTS"]
    rng = random.Random(781)
    for _ in range(8):
        values = {}
        for table, register, field, name in ESMC_STATUS_INPUTS:
            width = row_width(table_row(table, register, field))
            ports = 1 if table == "registers.csv" else num_ports
            values[name] = [rng.randrange(1 << width) for _ in range(ports)]
        values[ESMC_ID_INPUT] = [rng.randrange(1 << 64) for _ in range(num_ports)]
        drive_esmc_status(dut, num_ports, values)

        words = {}
        for table, register, field, name in ESMC_STATUS_INPUTS:
            row = table_row(table, register, field)
            ports = 1 if table == "registers.csv" else num_ports
            for port in range(ports):
                base = 0 if table == "registers.csv" else PORT_BASE + PORT_STRIDE * port
                addr = base + int(row["offset"], 16)
                words[addr] = words.get(addr, 0) | values[name][port] << int(row["lsb"])
        for port in range(num_ports):
            base = PORT_BASE + PORT_STRIDE * port
            identity = values[ESMC_ID_INPUT][port]
            words[base + port_field("ESMC_RX_ID_LO", "ID_LO")[0]] = identity & 0xFFFF_FFFF
            words[base + port_field("ESMC_RX_ID_HI", "ID_HI")[0]] = identity >> 32

        for addr, word in sorted(words.items()):
            rdata, err = await apb.read(addr)
            assert err == 0 and rdata == word, \
                f"0x{addr:03X}: err {err}, reads 0x{rdata:08X}, expected 0x{word:08X}"
            await apb.write(addr, ~word & 0xFFFF_FFFF)
            rdata, _ = await apb.read(addr)
            assert rdata == word, f"0x{addr:03X} changed on a write to 0x{rdata:08X}"


@cocotb.test()
async def esmc_counters_and_clear(dut):
    """The five ESMC counters follow CNT_RX_IP6_ERR in the port block and read
    their own inputs. CTRL.CNT_CLEAR gives one cnt_clear pulse, which clears
    them in the units."""
    setup_params(dut)
    await start(dut)
    apb = Apb(dut)
    num_ports = PARAMS["NUM_PORTS"]
    offsets = port_counter_offsets()
    names = {int(r["offset"], 16): r["register"] for r in load_table("registers_port.csv")}
    esmc = [o for o in offsets if names[o].startswith("CNT_ESMC_")]
    assert [names[o] for o in esmc] == ["CNT_ESMC_TX_INFO", "CNT_ESMC_TX_EVENT", "CNT_ESMC_RX",
                                        "CNT_ESMC_FORMAT_ERR", "CNT_ESMC_TIMEOUT"]
    assert esmc[0] == port_field("CNT_RX_IP6_ERR", "COUNT")[0] + 4
    assert esmc[-1] == offsets[-1], "the ESMC counters are the last of the port"
    assert len(offsets) == int(dut.PORT_COUNTERS.value), \
        f"{len(offsets)} counters in the table, PORT_COUNTERS {int(dut.PORT_COUNTERS.value)}"

    pulses = []

    async def watch():
        while True:
            await RisingEdge(dut.clk)
            if int(dut.cnt_clear.value):
                pulses.append(1)
    cocotb.start_soon(watch())

    rng = random.Random(8265)
    value = {}
    for port in range(num_ports):
        for index in range(len(offsets)):
            value[(port, index)] = rng.randrange(1, 1 << 32)
    dut.cnt_port.value = sum(v << (32 * (port * len(offsets) + index))
                             for (port, index), v in value.items())
    for port in range(num_ports):
        for offset in esmc:
            rdata, err = await apb.read(PORT_BASE + PORT_STRIDE * port + offset)
            index = offsets.index(offset)
            assert err == 0 and rdata == value[(port, index)], \
                f"port {port} {names[offset]}: err {err}, reads 0x{rdata:X}"
    await apb.write(0x008, 1 << 1)
    await ClockCycles(dut.clk, 3)
    assert pulses == [1], f"{len(pulses)} cnt_clear pulses"


@cocotb.test()
async def irq_ql_change_bit(dut):
    """IRQ_STATUS.QL_CHANGE is bit 7: it reads, clears by W1C, and IRQ_MASK
    has its own bit for it."""
    setup_params(dut)
    await start(dut)
    apb = Apb(dut)
    row = table_row("registers.csv", "IRQ_STATUS", "QL_CHANGE")
    bit = int(row["lsb"])
    assert bit == 7 and row["access"] == "W1C"
    mask = table_row("registers.csv", "IRQ_MASK", "IRQ_MASK")
    assert int(mask["lsb"]) == 0
    every = (1 << row_width(mask)) - 1
    dut.sts_irq_status.value = 1 << bit
    rdata, _ = await apb.read(0x010)
    assert rdata == 1 << bit, hex(rdata)
    strobes = []

    async def watch():
        while True:
            await RisingEdge(dut.clk)
            if int(dut.irq_w1c_strobe.value):
                strobes.append(int(dut.irq_w1c_value.value))
    cocotb.start_soon(watch())
    await apb.write(0x010, 1 << bit)
    await ClockCycles(dut.clk, 2)
    assert strobes == [1 << bit], strobes
    await apb.write(0x014, 1 << bit)
    rdata, _ = await apb.read(0x014)
    assert rdata == 1 << bit and int(dut.cfg_irq_mask.value) == 1 << bit
    await apb.write(0x014, 0xFFFF_FF7F)
    rdata, _ = await apb.read(0x014)
    assert rdata == every & ~(1 << bit) and int(dut.cfg_irq_mask.value) == every & ~(1 << bit)


def register_address(register):
    return int(next(r for r in load_table("registers.csv") if r["register"] == register)["offset"], 16)


def field_value(register, field, rdata):
    row = table_row("registers.csv", register, field)
    return rdata >> int(row["lsb"]) & ((1 << row_width(row)) - 1)


async def write_with_tick(dut, addr, data, tick_at):
    """APB write with a one-cycle PPS tick `tick_at` cycles from its access phase."""
    await FallingEdge(dut.clk)
    dut.s_apb_psel.value = 1
    dut.s_apb_penable.value = 0
    dut.s_apb_pwrite.value = 1
    dut.s_apb_paddr.value = addr
    dut.s_apb_pwdata.value = data
    dut.pps_tick.value = int(tick_at == -1)
    await FallingEdge(dut.clk)
    dut.s_apb_penable.value = 1
    dut.pps_tick.value = int(tick_at == 0)
    await FallingEdge(dut.clk)
    dut.s_apb_psel.value = 0
    dut.s_apb_penable.value = 0
    dut.pps_tick.value = int(tick_at == 1)
    await FallingEdge(dut.clk)
    dut.pps_tick.value = 0


@cocotb.test()
async def commit_in_tick_cycle_with_pending(dut):
    """A commit in the tick cycle waits for the next tick, also with a commit pending.

    With nothing pending and with a commit already pending, CTRL.COMMIT is
    written one cycle before, in and one cycle after the access phase of a
    tick. The pending commit copies at that tick. A commit written in the
    tick cycle or after it stays pending and copies at the next tick,
    together with the shadow writes made between the two ticks.
    """
    setup_params(dut)
    await start(dut)
    apb = Apb(dut)
    sync_addr = register_address("SYNC_INTERVAL")
    ctrl_addr = register_address("CTRL")
    status_addr = register_address("STATUS")
    commit_bit = 1 << int(table_row("registers.csv", "CTRL", "COMMIT")["lsb"])
    commits = []

    async def watch():
        while True:
            await RisingEdge(dut.clk)
            if int(dut.cfg_commit.value):
                commits.append(1)
    cocotb.start_soon(watch())

    async def pending():
        rdata, _ = await apb.read(status_addr)
        return field_value("STATUS", "COMMIT_PENDING", rdata)

    active = PARAMS["SYNC_INTERVAL_RESET"]
    value = active
    for already_pending in (False, True):
        for tick_at in (1, 0, -1):
            case = f"pending {int(already_pending)}, tick {tick_at} cycles from the commit write"
            value += 4096
            await apb.write(sync_addr, value)
            if already_pending:
                await apb.write(ctrl_addr, commit_bit)
                assert await pending() == 1, f"{case}: first commit not pending"
            await ClockCycles(dut.clk, 3)
            before = len(commits)

            # tick with the commit write around it
            await write_with_tick(dut, ctrl_addr, commit_bit, tick_at)
            await ClockCycles(dut.clk, 3)
            copied = already_pending or tick_at == 1
            if copied:
                active = value
            left_pending = tick_at != 1
            got = int(dut.cfg_sync_interval.value)
            assert got == active, f"{case}: SYNC_INTERVAL {got} after the tick, expected {active}"
            assert len(commits) - before == int(copied), \
                f"{case}: {len(commits) - before} cfg_commit pulses at the tick"
            assert await pending() == int(left_pending), \
                f"{case}: COMMIT_PENDING after the tick, expected {int(left_pending)}"

            # shadow write between the two ticks
            value += 4096
            await apb.write(sync_addr, value)
            await ClockCycles(dut.clk, 3)
            assert int(dut.cfg_sync_interval.value) == active, f"{case}: changed between ticks"
            before = len(commits)
            await pulse_pps(dut)
            await ClockCycles(dut.clk, 3)
            if left_pending:
                active = value
            got = int(dut.cfg_sync_interval.value)
            assert got == active, f"{case}: SYNC_INTERVAL {got} after the next tick, expected {active}"
            assert len(commits) - before == int(left_pending), \
                f"{case}: {len(commits) - before} cfg_commit pulses at the next tick"
            assert await pending() == 0, f"{case}: COMMIT_PENDING after the next tick"

            # leave every case with the shadow and active sets equal
            if not left_pending:
                await apb.write(ctrl_addr, commit_bit)
                await pulse_pps(dut)
                await ClockCycles(dut.clk, 3)
                active = value
                assert int(dut.cfg_sync_interval.value) == active, f"{case}: final commit"


EVENT_LOG_FIELDS = [
    ("EVT_DATA", "DATA", "data"), ("EVT_NS", "NS", "ns"), ("EVT_SEC_LO", "SEC_LO", "sec_lo"),
    ("EVT_CODE", "SEC_HI", "sec_hi"), ("EVT_CODE", "PORT", "port"), ("EVT_CODE", "CODE", "code"),
]
EXT_STAMP_FIELDS = [
    ("EXT_TS_NS", "NS", "ns"), ("EXT_TS_SEC_LO", "SEC_LO", "sec_lo"),
    ("EXT_TS_SEC_HI", "SEC_HI", "sec_hi"), ("EXT_TS_FRAC", "FRAC", "frac"),
]


def event_record(code, port, sec, ns, data):
    """Event log record as the fault manager writes it."""
    return code << 120 | port << 116 | sec << 64 | ns << 34 | data


def time_stamp(sec, ns, frac):
    return sec << 46 | ns << 16 | frac


@cocotb.test()
async def empty_log_and_stamp_read_zero(dut):
    """EVT_* read 0 while the log is empty and EXT_TS_* while no stamp is valid.

    The record and stamp behind them are RAM without reset, so they are
    driven with nonzero patterns throughout. Once the log holds a record and
    a stamp is valid, every field reads its part of them.
    """
    setup_params(dut)
    await start(dut)
    apb = Apb(dut)
    rng = random.Random(6120)
    event_regs = sorted({register_address(r) for r, _, _ in EVENT_LOG_FIELDS})
    stamp_regs = sorted({register_address(r) for r, _, _ in EXT_STAMP_FIELDS})
    assert len(event_regs) == 4 and len(stamp_regs) == 4
    dut.evt_overflow.value = 0
    dut.ext_overflow.value = 0

    for round_index in range(6):
        event = dict(code=rng.randrange(1, 256), port=rng.randrange(1, 16),
                     sec=rng.randrange(1, 1 << 48), ns=rng.randrange(1, 10**9),
                     data=rng.randrange(1, 1 << 32))
        stamp = dict(sec=rng.randrange(1, 1 << 48), ns=rng.randrange(1, 10**9),
                     frac=rng.randrange(1, 1 << 16))
        if round_index == 0:
            held_record, held_stamp = (1 << 128) - 1, (1 << 94) - 1
        else:
            held_record = event_record(**event)
            held_stamp = time_stamp(**stamp)

        # empty log, no valid stamp
        dut.evt_head.value = held_record
        dut.evt_empty.value = 1
        dut.evt_level.value = 0
        dut.ext_ts.value = held_stamp
        dut.ext_valid.value = 0
        rdata, _ = await apb.read(register_address("EVT_STATUS"))
        assert field_value("EVT_STATUS", "EMPTY", rdata) == 1
        rdata, _ = await apb.read(register_address("EXT_STATUS"))
        assert field_value("EXT_STATUS", "VALID", rdata) == 0
        for addr in event_regs + stamp_regs:
            rdata, err = await apb.read(addr)
            assert err == 0 and rdata == 0, \
                f"round {round_index}: 0x{addr:03X} reads 0x{rdata:08X} while empty or invalid"

        # one record held, one stamp valid
        dut.evt_head.value = event_record(**event)
        dut.evt_empty.value = 0
        dut.evt_level.value = 1 + round_index
        dut.ext_ts.value = time_stamp(**stamp)
        dut.ext_valid.value = 1
        rdata, _ = await apb.read(register_address("EVT_STATUS"))
        assert field_value("EVT_STATUS", "EMPTY", rdata) == 0
        assert field_value("EVT_STATUS", "LEVEL", rdata) == 1 + round_index
        rdata, _ = await apb.read(register_address("EXT_STATUS"))
        assert field_value("EXT_STATUS", "VALID", rdata) == 1
        expected_event = dict(event, sec_lo=event["sec"] & 0xFFFF_FFFF, sec_hi=event["sec"] >> 32)
        expected_stamp = dict(stamp, sec_lo=stamp["sec"] & 0xFFFF_FFFF, sec_hi=stamp["sec"] >> 32)
        for fields, expected in ((EVENT_LOG_FIELDS, expected_event),
                                 (EXT_STAMP_FIELDS, expected_stamp)):
            for register, field, key in fields:
                rdata, err = await apb.read(register_address(register))
                got = field_value(register, field, rdata)
                assert err == 0 and got == expected[key], \
                    f"round {round_index}: {register}.{field} 0x{got:X}, expected 0x{expected[key]:X}"


@cocotb.test()
async def command_acts_with_write(dut):
    """A command acts at the edge that completes its write, so a read whose setup
    phase follows the write's access phase at once sees its effect. Here the
    testbench holds a log of three records that pops at the edge where evt_pop
    is high, and EVT_POP is followed back to back by reads of EVT_STATUS and
    EVT_DATA, which must show the second record and a level of two."""
    setup_params(dut)
    await start(dut)
    ctrl = register_address("CTRL")
    records = [0x1111_0001, 0x2222_0002, 0x3333_0003]
    level = len(records)

    def show():
        dut.evt_level.value = level
        dut.evt_empty.value = int(level == 0)
        dut.evt_head.value = records[len(records) - level] if level else 0

    show()

    async def log():
        nonlocal level
        while True:
            await FallingEdge(dut.clk)
            pop = int(dut.evt_pop.value)
            await RisingEdge(dut.clk)
            if pop and level:
                level -= 1
                show()
    cocotb.start_soon(log())

    async def phase(addr, write, data, enable):
        dut.s_apb_psel.value = 1
        dut.s_apb_penable.value = enable
        dut.s_apb_pwrite.value = write
        dut.s_apb_paddr.value = addr
        dut.s_apb_pwdata.value = data

    pulses = []
    await FallingEdge(dut.clk)
    await phase(ctrl, 1, 1 << 5, 0)
    await FallingEdge(dut.clk)
    await phase(ctrl, 1, 1 << 5, 1)
    await ReadOnly()
    pulses.append(int(dut.evt_pop.value))
    await FallingEdge(dut.clk)
    pulses.append(int(dut.evt_pop.value))
    await phase(register_address("EVT_STATUS"), 0, 0, 0)
    await FallingEdge(dut.clk)
    await phase(register_address("EVT_STATUS"), 0, 0, 1)
    await ReadOnly()
    status = int(dut.s_apb_prdata.value)
    await FallingEdge(dut.clk)
    await phase(register_address("EVT_DATA"), 0, 0, 0)
    await FallingEdge(dut.clk)
    await phase(register_address("EVT_DATA"), 0, 0, 1)
    await ReadOnly()
    data = int(dut.s_apb_prdata.value)
    await FallingEdge(dut.clk)
    dut.s_apb_psel.value = 0
    dut.s_apb_penable.value = 0
    assert pulses == [1, 0], f"evt_pop in the access phase and the cycle after: {pulses}"
    assert field_value("EVT_STATUS", "LEVEL", status) == 2 and \
        field_value("EVT_STATUS", "EMPTY", status) == 0, f"EVT_STATUS 0x{status:X} right after the pop"
    assert data == records[1], f"EVT_DATA 0x{data:X} right after the pop, want 0x{records[1]:X}"


@cocotb.test()
async def transfer_meeting_reset_refused(dut):
    """A transfer that meets rst is refused with PSLVERR and has no effect:
    first a CTRL write set up in the last reset cycle, then one whose access
    phase sees rst rise. Neither may commit or pop."""
    setup_params(dut)
    cocotb.start_soon(Clock(dut.clk, 16, unit="ns").start())
    for name in ("s_apb_psel", "s_apb_penable", "s_apb_pwrite", "s_apb_paddr", "s_apb_pwdata",
                 "pps_tick", "sts_irq_status"):
        getattr(dut, name).value = 0
    ctrl = register_address("CTRL")
    commit_bit = 1 << int(table_row("registers.csv", "CTRL", "COMMIT")["lsb"])
    pop_bit = 1 << int(table_row("registers.csv", "CTRL", "EVT_POP")["lsb"])
    pops = 0

    # sampled late in the cycle, as the event log sees it at the next edge
    async def count_pops():
        nonlocal pops
        while True:
            await FallingEdge(dut.clk)
            await ReadOnly()
            pops += int(dut.evt_pop.value)
    cocotb.start_soon(count_pops())

    async def finish_access():
        for _ in range(8):
            await ReadOnly()
            ready = int(dut.s_apb_pready.value)
            err = int(dut.s_apb_pslverr.value)
            await FallingEdge(dut.clk)
            if ready:
                dut.s_apb_psel.value = 0
                dut.s_apb_penable.value = 0
                return err
        raise AssertionError("the access phase never completed")

    async def check_no_effect(case):
        await ClockCycles(dut.clk, 3)
        status, _ = await Apb(dut).read(register_address("STATUS"))
        pending = field_value("STATUS", "COMMIT_PENDING", status)
        assert pending == 0 and pops == 0, \
            f"{case}: COMMIT_PENDING {pending}, evt_pop pulses {pops}"

    # setup cycle in the last reset cycle
    dut.rst.value = 1
    await ClockCycles(dut.clk, 3)
    await FallingEdge(dut.clk)
    dut.s_apb_psel.value = 1
    dut.s_apb_penable.value = 0
    dut.s_apb_pwrite.value = 1
    dut.s_apb_paddr.value = ctrl
    dut.s_apb_pwdata.value = commit_bit | pop_bit
    await FallingEdge(dut.clk)
    dut.rst.value = 0
    dut.s_apb_penable.value = 1
    assert await finish_access() == 1, "a write set up in reset was not refused"
    await check_no_effect("write set up in reset")

    # reset rises in the access phase
    await FallingEdge(dut.clk)
    dut.s_apb_psel.value = 1
    dut.s_apb_penable.value = 0
    dut.s_apb_pwrite.value = 1
    dut.s_apb_paddr.value = ctrl
    dut.s_apb_pwdata.value = commit_bit | pop_bit
    await FallingEdge(dut.clk)
    dut.s_apb_penable.value = 1
    dut.rst.value = 1
    await ReadOnly()
    assert int(dut.s_apb_pready.value) == 0, "PREADY high while rst is high"
    await FallingEdge(dut.clk)
    await FallingEdge(dut.clk)
    dut.rst.value = 0
    assert await finish_access() == 1, "a write whose access phase met reset was not refused"
    await check_no_effect("write whose access phase met reset")


# command fields and the pulse each one gives, in the order of the port list of the registers description
COMMAND_PULSES = [
    ("CTRL", "CNT_CLEAR", "cnt_clear"), ("CTRL", "TIME_INVALIDATE", "time_invalidate"),
    ("CTRL", "EXT_POP", "ext_pop"), ("CTRL", "EXT_OVF_CLEAR", "ext_overflow_clear"),
    ("CTRL", "EVT_POP", "evt_pop"), ("TOD_CMD", "SET", "host_set_valid"), ("TOD_CMD", "STEP", "host_step_valid"),
]


@cocotb.test()
async def every_command_in_access_phase(dut):
    """Every WO bit of both tables, and the IRQ_STATUS W1C strobe, pulses in exactly the access phase of a
    write that sets it, and in no other cycle. The bits are written one at a time, all at once, and back to
    back with no idle cycle, between writes to other registers and writes of zeros."""
    setup_params(dut)
    await start(dut)
    num_ports = PARAMS["NUM_PORTS"]
    rng = random.Random(4417)
    table = load_table("registers.csv") + load_table("registers_port.csv")
    assert sorted((r["register"], r["field"]) for r in table if r["access"] == "WO") == \
        sorted([(r, f) for r, f, _ in COMMAND_PULSES] + [("CTRL", "COMMIT"), ("AN_CMD", "RESTART")])
    an_offset = int(table_row("registers_port.csv", "AN_CMD", "RESTART")["offset"], 16)
    an_bit = 1 << int(table_row("registers_port.csv", "AN_CMD", "RESTART")["lsb"])
    irq_addr = register_address("IRQ_STATUS")

    # (output, bit within it, address, data bit)
    pulses = [(name, 0, register_address(register), 1 << int(table_row("registers.csv", register, field)["lsb"]))
              for register, field, name in COMMAND_PULSES]
    pulses += [("an_restart", port, PORT_BASE + PORT_STRIDE * port + an_offset, an_bit) for port in range(num_ports)]
    outputs = sorted({name for name, _, _, _ in pulses} | {"irq_w1c_strobe"})

    writes = [(addr, data) for _, _, addr, data in pulses]
    for register in ("CTRL", "TOD_CMD"):
        writes.append((register_address(register), sum(d for _, _, a, d in pulses if a == register_address(register))))
    # a W1C write of zeros may or may not strobe, so IRQ_STATUS is written with ones only
    writes += [(irq_addr, 0x01), (irq_addr, 0x80), (register_address("CTRL"), 0), (register_address("TOD_CMD"), 0)]
    writes += [(register_address("IRQ_MASK"), 0xFF), (register_address("IRQ_MASK"), 0)]
    # port 1 of the OC build is beyond NUM_PORTS, so this write must do nothing there
    writes.append((PORT_BASE + PORT_STRIDE + an_offset, an_bit))
    writes += [rng.choice(writes) for _ in range(40)]

    got = []
    want = []

    async def sample():
        while True:
            await FallingEdge(dut.clk)
            await ReadOnly()
            values = {name: int(getattr(dut, name).value) for name in outputs}
            access = int(dut.s_apb_psel.value) and int(dut.s_apb_penable.value) and int(dut.s_apb_pwrite.value)
            addr, data = int(dut.s_apb_paddr.value), int(dut.s_apb_pwdata.value)
            expected = {name: 0 for name in outputs}
            if access:
                for name, bit, pulse_addr, pulse_bit in pulses:
                    if addr == pulse_addr and data & pulse_bit:
                        expected[name] |= 1 << bit
                expected["irq_w1c_strobe"] = int(addr == irq_addr)
            got.append(values)
            want.append(expected)
    cocotb.start_soon(sample())

    # each write with an idle cycle after it, then all of them back to back
    apb = Apb(dut)
    for addr, data in writes:
        await apb.write(addr, data)
    for addr, data in writes:
        await FallingEdge(dut.clk)
        dut.s_apb_psel.value = 1
        dut.s_apb_penable.value = 0
        dut.s_apb_pwrite.value = 1
        dut.s_apb_paddr.value = addr
        dut.s_apb_pwdata.value = data
        await FallingEdge(dut.clk)
        dut.s_apb_penable.value = 1
    await FallingEdge(dut.clk)
    dut.s_apb_psel.value = 0
    dut.s_apb_penable.value = 0
    await ClockCycles(dut.clk, 4)

    wrong = [(n, want[n], got[n]) for n in range(len(got)) if got[n] != want[n]]
    assert not wrong, f"{len(wrong)} cycles with the wrong pulses, first (cycle, want, got) {wrong[:3]}"
    for name in outputs:
        assert sum(w[name] != 0 for w in want) >= 2, f"{name} never pulsed"


# transparent clock counters in the order of the tc_counters input, index d * 6 + k
TC_COUNTERS = ["FWD", "CORRECTED", "DROP_SPACE", "DROP_TS", "DROP_AGE", "DROP_FLUSH"]
# the largest maximum residence that acts (Transparent clock, Correction)
TC_MAX_RESIDENCE_LIMIT = 999_999_999


async def commit(dut, apb):
    await apb.write(register_address("CTRL"), 1 << int(table_row("registers.csv", "CTRL", "COMMIT")["lsb"]))
    await pulse_pps(dut)
    await RisingEdge(dut.clk)


@cocotb.test()
async def tc_mode_and_max_residence(dut):
    """TC_CTRL.MODE and TC_MAX_RESIDENCE.NS are shadowed and reset to the table's values. MODE exists
    only in the two-port build: in the one-port build it reads 0 and ignores writes, with no pslverr."""
    setup_params(dut)
    await start(dut)
    apb = Apb(dut)
    two_ports = PARAMS["NUM_PORTS"] == 2
    mode = table_row("registers.csv", "TC_CTRL", "MODE")
    residence = table_row("registers.csv", "TC_MAX_RESIDENCE", "NS")
    assert mode["shadowed"] == "yes" and residence["shadowed"] == "yes"
    mode_addr, residence_addr = int(mode["offset"], 16), int(residence["offset"], 16)
    residence_reset = int(residence["reset"], 0)
    assert residence_reset == 1_000_000

    rdata, err = await apb.read(mode_addr)
    assert err == 0 and rdata == int(mode["reset"], 0), f"TC_CTRL reset: err {err}, 0x{rdata:X}"
    rdata, err = await apb.read(residence_addr)
    assert err == 0 and rdata == residence_reset, f"TC_MAX_RESIDENCE reset: err {err}, {rdata}"
    assert int(dut.cfg_tc_transparent.value) == 0
    assert int(dut.cfg_tc_max_residence.value) == residence_reset

    # to transparent mode and back, each taking effect at the tick after the commit
    for value in (1, 0, 0xFFFF_FFFF, 0xFFFF_FFFE):
        want = value & 1 if two_ports else 0
        before = int(dut.cfg_tc_transparent.value)
        _, err = await apb.write(mode_addr, value)
        assert err == 0, f"TC_CTRL write 0x{value:X} gave pslverr"
        rdata, err = await apb.read(mode_addr)
        assert err == 0 and rdata == want, f"TC_CTRL after 0x{value:X}: err {err}, reads 0x{rdata:X}"
        await ClockCycles(dut.clk, 3)
        assert int(dut.cfg_tc_transparent.value) == before, "TC_CTRL.MODE acted before the commit"
        await commit(dut, apb)
        assert int(dut.cfg_tc_transparent.value) == want, \
            f"TC_CTRL 0x{value:X} committed: cfg_tc_transparent {int(dut.cfg_tc_transparent.value)}"

    _, err = await apb.write(residence_addr, 4096)
    assert err == 0
    rdata, _ = await apb.read(residence_addr)
    assert rdata == 4096
    await ClockCycles(dut.clk, 3)
    assert int(dut.cfg_tc_max_residence.value) == residence_reset, "TC_MAX_RESIDENCE acted before the commit"
    await commit(dut, apb)
    assert int(dut.cfg_tc_max_residence.value) == 4096


@cocotb.test()
async def tc_max_residence_clamp(dut):
    """TC_MAX_RESIDENCE.NS reads back what was written, within its field, and the active value goes out
    clamped to 999,999,999."""
    setup_params(dut)
    await start(dut)
    apb = Apb(dut)
    row = table_row("registers.csv", "TC_MAX_RESIDENCE", "NS")
    addr, field = int(row["offset"], 16), (1 << row_width(row)) - 1
    for value in (0, 1, 999_999_998, 999_999_999, 1_000_000_000, field, 0xFFFF_FFFF, 0xC000_0005, 123_456):
        await apb.write(addr, value)
        rdata, err = await apb.read(addr)
        assert err == 0 and rdata == value & field, f"wrote {value}, reads {rdata}"
        await commit(dut, apb)
        want = min(value & field, TC_MAX_RESIDENCE_LIMIT)
        got = int(dut.cfg_tc_max_residence.value)
        assert got == want, f"TC_MAX_RESIDENCE {value & field}: cfg_tc_max_residence {got}, want {want}"
        rdata, _ = await apb.read(addr)
        assert rdata == value & field, "the clamp changed the register"


def tc_rows():
    """Address, direction and source of every transparent clock status register of the table."""
    rows = []
    for row in load_table("registers.csv"):
        name = row["register"]
        if name.startswith("CNT_TC_"):
            kind, direction = name[len("CNT_TC_"):].rsplit("_", 1)
            rows.append((int(row["offset"], 16), name, int(direction), TC_COUNTERS.index(kind)))
        elif name.startswith("TC_RESIDENCE_"):
            half, direction = name[len("TC_RESIDENCE_"):].rsplit("_", 1)
            rows.append((int(row["offset"], 16), name, int(direction), half))
    return rows


@cocotb.test()
async def tc_counters_and_residence(dut):
    """The six counters and the residence of each direction read from tc_counters and tc_residence at
    0x320 + 0x20 * d, as they are in the read cycle. They read 0 in the one-port build, never give
    pslverr and ignore writes. CTRL.CNT_CLEAR gives the one cnt_clear pulse that clears them in the
    unit that holds them."""
    setup_params(dut)
    await start(dut)
    apb = Apb(dut)
    two_ports = PARAMS["NUM_PORTS"] == 2
    rows = tc_rows()
    assert len(rows) == 2 * (len(TC_COUNTERS) + 2), [r[1] for r in rows]
    for addr, name, direction, source in rows:
        assert 0x320 + 0x20 * direction <= addr < 0x340 + 0x20 * direction, f"{name} at 0x{addr:03X}"

    pulses = []

    async def watch():
        while True:
            await RisingEdge(dut.clk)
            if int(dut.cnt_clear.value):
                pulses.append(1)
    cocotb.start_soon(watch())

    rng = random.Random(1588)
    for trial in range(3):
        counters = [[rng.randrange(1 << 32) for _ in TC_COUNTERS] for _ in range(2)]
        residence = [rng.randrange(1 << 64) for _ in range(2)]
        if trial == 0:
            counters[1][5] = 0xFFFF_FFFF
            residence[0] = 0x8000_0000_0000_0001
        dut.tc_counters.value = sum(v << (32 * (d * len(TC_COUNTERS) + k))
                                    for d in range(2) for k, v in enumerate(counters[d]))
        dut.tc_residence.value = residence[0] | residence[1] << 64
        for addr, name, direction, source in rows:
            if source == "LO":
                value = residence[direction] & 0xFFFF_FFFF
            elif source == "HI":
                value = residence[direction] >> 32
            else:
                value = counters[direction][source]
            want = value if two_ports else 0
            rdata, err = await apb.read(addr)
            assert err == 0 and rdata == want, f"{name}: err {err}, reads 0x{rdata:X}, want 0x{want:X}"
            _, err = await apb.write(addr, rdata ^ 0xFFFF_FFFF)
            assert err == 0, f"{name}: write gave pslverr"
            rdata, _ = await apb.read(addr)
            assert rdata == want, f"{name} changed on a write"

    # the words around the block are not in the map
    for addr in (0x308, 0x31C, 0x360):
        rdata, err = await apb.read(addr)
        assert err == 1 and rdata == 0, f"0x{addr:03X}: err {err}, data 0x{rdata:X}"

    await apb.write(register_address("CTRL"), 1 << int(table_row("registers.csv", "CTRL", "CNT_CLEAR")["lsb"]))
    await ClockCycles(dut.clk, 3)
    assert pulses == [1], f"{len(pulses)} cnt_clear pulses"


@cocotb.test()
async def irq_tc_drop_bit(dut):
    """IRQ_STATUS.TC_DROP is bit 8: it reads, clears by W1C, and IRQ_MASK is 9 bits wide with its own bit
    for it."""
    setup_params(dut)
    await start(dut)
    apb = Apb(dut)
    row = table_row("registers.csv", "IRQ_STATUS", "TC_DROP")
    bit = int(row["lsb"])
    assert bit == 8 and row["access"] == "W1C"
    mask = table_row("registers.csv", "IRQ_MASK", "IRQ_MASK")
    assert (int(mask["msb"]), int(mask["lsb"])) == (8, 0)
    dut.sts_irq_status.value = 1 << bit
    rdata, _ = await apb.read(register_address("IRQ_STATUS"))
    assert rdata == 1 << bit, hex(rdata)
    dut.sts_irq_status.value = (1 << 9) - 1
    rdata, _ = await apb.read(register_address("IRQ_STATUS"))
    assert rdata == (1 << 9) - 1, hex(rdata)
    strobes = []

    async def watch():
        while True:
            await RisingEdge(dut.clk)
            if int(dut.irq_w1c_strobe.value):
                strobes.append(int(dut.irq_w1c_value.value))
    cocotb.start_soon(watch())
    await apb.write(register_address("IRQ_STATUS"), 1 << bit)
    await apb.write(register_address("IRQ_STATUS"), 0xFFFF_FFFF)
    await ClockCycles(dut.clk, 2)
    assert strobes == [1 << bit, (1 << 9) - 1], strobes
    await apb.write(register_address("IRQ_MASK"), 0xFFFF_FFFF)
    rdata, _ = await apb.read(register_address("IRQ_MASK"))
    assert rdata == (1 << 9) - 1 and int(dut.cfg_irq_mask.value) == (1 << 9) - 1, hex(rdata)
    await apb.write(register_address("IRQ_MASK"), 1 << bit)
    rdata, _ = await apb.read(register_address("IRQ_MASK"))
    assert rdata == 1 << bit and int(dut.cfg_irq_mask.value) == 1 << bit, hex(rdata)
    await apb.write(register_address("IRQ_MASK"), 0xFF)
    rdata, _ = await apb.read(register_address("IRQ_MASK"))
    assert rdata == 0xFF and int(dut.cfg_irq_mask.value) == 0xFF, hex(rdata)


@cocotb.test()
async def phase_jump_thr_reset_detects(dut):
    """The reset PHASE_JUMP_THR lies inside the range of the main loop error
    (signed 20 bits, so at most 2^19 in magnitude, compared strictly above the
    threshold) and above the main lock threshold, on the bus and on
    cfg_phase_jump_thr."""
    setup_params(dut)
    await start(dut)
    apb = Apb(dut)
    jump_thr, err = await apb.read(0x1A4)
    assert err == 0
    lock_thr, _ = await apb.read(0x194)
    await ReadOnly()
    assert int(dut.cfg_phase_jump_thr.value) == jump_thr
    largest_error = 1 << 19
    assert jump_thr < largest_error, \
        f"PHASE_JUMP_THR resets to 0x{jump_thr:X}, no main error can exceed it"
    assert jump_thr > lock_thr, \
        f"PHASE_JUMP_THR 0x{jump_thr:X} at or below MAIN_LOCK_THR 0x{lock_thr:X}"
