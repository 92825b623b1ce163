"""Batched exchange of SerDes words between the testbench and the model."""

from array import array

from cocotb.simtime import get_sim_time
from cocotb.triggers import ValueChange

from sqmodel.link import CYCLE_FS

BATCH = 8
TIME_MASK = (1 << 64) - 1


def to_int(value):
    """Integer of a logic vector, with X and Z read as 0 (the block before reset)."""
    try:
        return int(value)
    except ValueError:
        text = str(value).translate(str.maketrans("xXzZuUwW-", "000000000"))
        return int(text, 2)


class WordPump:
    def __init__(self, serdes, fars, edges=None):
        self.serdes = serdes
        self.fars = fars
        self.edges = edges if edges is not None else array("q")
        # absolute clk_ref edge number of edges[0]; a test can start mid-simulation
        self.first_edge = None

    async def tx_loop(self):
        strobe = self.serdes.tx_strobe
        words_sig = self.serdes.tx_batch
        times_sig = self.serdes.time_batch
        fars = self.fars
        edges = self.edges
        ports = len(fars)
        width = 20 * ports
        count_sig = self.serdes.tx_count
        while True:
            await ValueChange(strobe)
            # with random initial contents the strobe settles at time 0, which is no batch
            if get_sim_time("step") == 0:
                continue
            if self.first_edge is None:
                self.first_edge = int(count_sig.value) - BATCH
            words = to_int(words_sig.value)
            times = int(times_sig.value)
            for slot in range(BATCH):
                t = (times >> (64 * slot)) & TIME_MASK
                edges.append(t)
                group = words >> (width * slot)
                for port in range(ports):
                    fars[port].tx_word((group >> (20 * port)) & 0xFFFFF, t)

    async def rx_loop(self, port):
        rx = self.serdes.g_rx[port]
        far = self.fars[port]
        strobe = rx.rx_strobe
        count_sig = rx.rx_count
        slip_sig = rx.slip_batch
        reset_sig = rx.reset_batch
        next_sig = rx.rx_next
        while True:
            await ValueChange(strobe)
            t0 = int(get_sim_time("step"))
            if t0 == 0:
                continue
            first = int(count_sig.value) - 1
            slips = to_int(slip_sig.value)
            resets = to_int(reset_sig.value)
            if slips or resets:
                for slot in range(BATCH):
                    cycle = first - BATCH + slot
                    # a pulse sampled while rst_rx is high is not counted
                    if (resets >> slot) & 1:
                        far.rx_reset(cycle)
                    elif (slips >> slot) & 1:
                        far.bitslip(cycle, first + BATCH - cycle)
            value = 0
            for slot in range(BATCH):
                value |= far.rx_word(t0 + (BATCH + slot) * CYCLE_FS) << (20 * slot)
            next_sig.value = value
