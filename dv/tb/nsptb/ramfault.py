"""Bit errors planted in RAM macro models"""

import re

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly

from .clocking import value_of


def child(handle, name):
    """Sub-handle by its simulator name, which for a generate block holds brackets."""
    for sub in handle:
        if sub._name == name:
            return sub
    raise AssertionError(f"no {name} below {handle._path}")


def find(dut, path):
    """Handle of a dotted path below the top, e.g. "u_ctrl.u_plan.gen_bank.gen_bank[1]"."""
    handle = dut
    for name in re.findall(r"[^.\[\]]+(?:\[\d+\])?", path):
        handle = child(handle, name)
    return handle


class MacroWord:
    """One word of a behavioral macro model, read and changed through its mem array."""

    def __init__(self, macro, word):
        self.macro = macro
        self.word = word
        self.reads = 0
        self.history = []

    def value(self):
        return value_of(self.macro.mem[self.word])

    def flip(self, bits):
        before = self.value()
        assert before is not None, f"{self.macro._path} word {self.word} holds X bits"
        self.macro.mem[self.word].value = before ^ sum(1 << bit for bit in bits)
        return before

    def start_counting(self, clock):
        """Count the cycles in which the macro reads this word."""
        cocotb.start_soon(self._count(clock))

    async def _count(self, clock):
        while True:
            await FallingEdge(clock.clk)
            await ReadOnly()
            if clock.in_reset:
                continue
            if value_of(self.macro.ce_in) and value_of(self.macro.addr_in) == self.word:
                kind = "write" if value_of(self.macro.we_in) else "read"
                self.reads += kind == "read"
                self.history.append((clock.cycle, kind, self.value(),
                                     value_of(self.macro.wd_in) if kind == "write" else None))
