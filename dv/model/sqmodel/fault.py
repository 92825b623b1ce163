"""Cycle model of the fault manager's event log."""

DEPTH = 32
MAX32 = 0xFFFF_FFFF


class LogModel:
    """Pending flags, round-robin grant after the last grant, 32-entry FIFO."""

    def __init__(self, codes, ports):
        self.n = len(codes)
        self.codes = codes
        self.ports = ports
        self.pending = [False] * self.n
        self.data = [0] * self.n
        self.pointer = self.n - 1
        self.fifo = []
        self.coalesced = 0
        self.drops = 0
        self.overflow = False

    def step(self, valid, data, pop, clear, sec, ns):
        grant = None
        for k in range(1, self.n + 1):
            c = (self.pointer + k) % self.n
            if self.pending[c]:
                grant = c
                break
        pop = pop and len(self.fifo) > 0
        full = len(self.fifo) == DEPTH
        push = grant is not None and (not full or pop)
        drop = grant is not None and full and not pop
        coalesce = sum(1 for i in range(self.n) if valid[i] and self.pending[i] and i != grant)
        if pop:
            self.fifo.pop(0)
        if push:
            self.fifo.append(self.record(grant, sec, ns))
        for i in range(self.n):
            if valid[i] and (not self.pending[i] or i == grant):
                self.data[i] = data[i]
            self.pending[i] = (self.pending[i] and i != grant) or valid[i]
        if grant is not None:
            self.pointer = grant
        self.coalesced = min(MAX32, (0 if clear else self.coalesced) + coalesce)
        self.drops = int(drop) if clear else min(MAX32, self.drops + int(drop))
        self.overflow = drop or (self.overflow and not clear)
        return push, drop

    def record(self, i, sec, ns):
        return (self.codes[i] << 120) | (self.ports[i] << 116) | (sec << 64) | (ns << 34) | self.data[i]
