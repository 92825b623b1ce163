"""Register access by name, from the register tables of the interface specification."""

import csv
from dataclasses import dataclass
from pathlib import Path

PORT_BASE = 0x400
PORT_STRIDE = 0x100


@dataclass
class Field:
    register: str
    name: str
    offset: int
    msb: int
    lsb: int
    access: str
    shadowed: bool
    reset: str

    @property
    def mask(self):
        return ((1 << (self.msb - self.lsb + 1)) - 1) << self.lsb


class RegisterMap:
    def __init__(self, root, parameters=None):
        self.parameters = dict(parameters or {})
        self.glob = self._load(Path(root) / "doc" / "registers.csv")
        self.port = self._load(Path(root) / "doc" / "registers_port.csv")

    @staticmethod
    def _load(path):
        table = {}
        with open(path, newline="") as handle:
            for row in csv.DictReader(handle):
                field = Field(row["register"], row["field"], int(row["offset"], 16),
                              int(row["msb"]), int(row["lsb"]), row["access"],
                              row["shadowed"] == "yes", row["reset"])
                table.setdefault(field.register, {})[field.name] = field
        return table

    def fields(self, register, port=None):
        table = self.glob if port is None else self.port
        if register not in table:
            raise KeyError(f"no {'port ' if port is not None else ''}register {register}")
        return table[register]

    def address(self, register, port=None):
        offset = next(iter(self.fields(register, port).values())).offset
        return offset if port is None else PORT_BASE + PORT_STRIDE * port + offset

    def reset_value(self, register, field, port=None):
        text = self.fields(register, port)[field].reset
        try:
            return int(text, 0)
        except ValueError:
            return self._evaluate(text)

    def register_reset(self, register, port=None):
        word = 0
        for name, field in self.fields(register, port).items():
            word |= (self.reset_value(register, name, port) << field.lsb) & field.mask
        return word

    def _evaluate(self, text):
        if "/" in text:
            left, right = text.split("/", 1)
            return self._evaluate(left) // self._evaluate(right)
        if text in self.parameters:
            return int(self.parameters[text])
        return int(text, 0)

    def extract(self, register, field, value, port=None):
        f = self.fields(register, port)[field]
        return (value & f.mask) >> f.lsb

    def compose(self, register, port=None, base=0, **values):
        word = base
        table = self.fields(register, port)
        for name, value in values.items():
            f = table[name]
            word = (word & ~f.mask) | ((value << f.lsb) & f.mask)
        return word


class Registers:
    """Name-based access through an APB master with read(addr) and write(addr, data)."""

    def __init__(self, regmap, apb):
        self.map = regmap
        self.apb = apb

    async def read(self, register, port=None):
        return await self.apb.read(self.map.address(register, port))

    async def write(self, register, value, port=None):
        await self.apb.write(self.map.address(register, port), value)

    async def field(self, register, field, port=None):
        return self.map.extract(register, field, await self.read(register, port), port)

    async def update(self, register, port=None, **values):
        """Read-modify-write of named fields. Shadowed fields read back the shadow copy."""
        current = await self.read(register, port)
        await self.write(register, self.map.compose(register, port, current, **values), port)

    async def read64(self, low, high, port=None):
        value = await self.read(low, port) | (await self.read(high, port) << 32)
        return value - (1 << 64) if value >> 63 else value
