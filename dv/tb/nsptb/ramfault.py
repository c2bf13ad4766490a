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


class WrapperWord:
    """One word of an nsp_ram_1rw wrapper, changed in the flops or the macro model that hold
    it, so that a test can plant an error behind the wrapper's ECC without knowing its tiling."""

    def __init__(self, ram, address):
        self.ram = ram
        self.address = address

    def _places(self, bits):
        """The storage array, word and bit within it of every given bit of the wrapper word."""
        names = {sub._name for sub in self.ram}
        if "gen_flops" in names:
            memory = child(self.ram, "gen_flops").mem_q
            return [(memory, self.address, bit) for bit in bits]
        places = []
        rows = child(child(self.ram, "gen_macro"), "gen_row")
        for bit in bits:
            first = self._macro(rows, 0, 0)
            depth = len(first.mem)
            width = len(first.mem[0].value)
            macro = self._macro(rows, self.address // depth, bit // width)
            places.append((macro.mem, self.address % depth, bit % width))
        return places

    @staticmethod
    def _macro(rows, row, column):
        columns = child(child(rows, f"gen_row[{row}]"), "gen_column")
        tile = child(columns, f"gen_column[{column}]")
        kind = next(sub for sub in tile if sub._name.startswith("gen_"))
        return kind.u_macro

    def value(self, width):
        """Read the low `width` bits of the stored word."""
        word = 0
        for index, (memory, address, bit) in enumerate(self._places(range(width))):
            stored = value_of(memory[address])
            assert stored is not None, f"{self.ram._path} word {self.address} holds X bits"
            word |= ((stored >> bit) & 1) << index
        return word

    def flip(self, bits):
        """Invert the given bits of the stored word.

        A deposit takes effect at the end of the time step, so the bits that fall in one
        storage word are inverted by a single write."""
        masks = {}
        for memory, word, bit in self._places(bits):
            key = (memory._path, word)
            masks.setdefault(key, [memory, word, 0])[2] |= 1 << bit
        for memory, word, mask in masks.values():
            before = value_of(memory[word])
            assert before is not None, f"{self.ram._path} word {self.address} holds X bits"
            memory[word].value = before ^ mask
