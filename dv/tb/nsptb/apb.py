"""APB4 driver and register helper"""

import random
import re
from dataclasses import dataclass

from cocotb.triggers import FallingEdge, Lock, ReadOnly

from .clocking import value_of
from .svpackage import nsp_reg_pkg


class ApbAborted(Exception):
    """A transfer was cut short by reset."""


class ApbError(AssertionError):
    """PSLVERR differed from what the caller expected."""


@dataclass
class ApbResult:
    address: int
    write: bool
    data: int
    error: bool
    wait_cycles: int
    cycle: int


class ApbDriver:
    """APB4 requester on the psel_i/penable_i/... ports of nsp_top."""

    def __init__(self, dut, clock, watchdog=None, idle_range=(0, 0), seed=1, max_wait=1000):
        self.dut = dut
        self.clock = clock
        self.watchdog = watchdog
        self.idle_range = idle_range
        self.random = random.Random(seed)
        self.max_wait = max_wait
        self.log = []
        self._lock = Lock()
        self.idle()

    def idle(self):
        self.dut.psel_i.value = 0
        self.dut.penable_i.value = 0
        self.dut.pwrite_i.value = 0
        self.dut.paddr_i.value = 0
        self.dut.pwdata_i.value = 0
        self.dut.pstrb_i.value = 0
        self.dut.pprot_i.value = 0

    async def read(self, address, expect_error=False):
        result = await self.transfer(address, write=False, expect_error=expect_error)
        return result.data if expect_error is False else result

    async def write(self, address, data, strobe=0xF, expect_error=False):
        return await self.transfer(address, write=True, data=data, strobe=strobe,
                                   expect_error=expect_error)

    async def transfer(self, address, write, data=0, strobe=0xF, expect_error=False,
                       idle_cycles=None, now=False, through_reset=False):
        """Run one transfer. expect_error is False or True to check PSLVERR, None to report it.
        With now set, the caller is at a falling edge and the setup phase starts there.
        With through_reset set, the transfer is held across a reset instead of abandoned."""
        async with self._lock:
            if idle_cycles is None:
                idle_cycles = 0 if now else self.random.randint(*self.idle_range)
            for _ in range(idle_cycles):
                await FallingEdge(self.clock.clk)

            # Setup phase
            if not now:
                await FallingEdge(self.clock.clk)
            self._check_reset(address, through_reset)
            self.dut.psel_i.value = 1
            self.dut.penable_i.value = 0
            self.dut.pwrite_i.value = int(write)
            self.dut.paddr_i.value = address
            self.dut.pwdata_i.value = data if write else 0
            self.dut.pstrb_i.value = strobe if write else 0
            self.dut.pprot_i.value = 0

            # Access phase until PREADY
            await FallingEdge(self.clock.clk)
            self._check_reset(address, through_reset)
            self.dut.penable_i.value = 1
            wait_cycles = 0
            while True:
                await ReadOnly()
                ready = value_of(self.dut.pready_o)
                if ready is None:
                    raise AssertionError(f"PREADY is X during access to 0x{address:04x}")
                if ready:
                    error = value_of(self.dut.pslverr_o)
                    read_data = value_of(self.dut.prdata_o)
                    break
                wait_cycles += 1
                if wait_cycles > self.max_wait:
                    raise AssertionError(f"PREADY low for {self.max_wait} cycles at 0x{address:04x}")
                await FallingEdge(self.clock.clk)
                self._check_reset(address, through_reset)
            await FallingEdge(self.clock.clk)
            self.idle()

        if error is None:
            raise AssertionError(f"PSLVERR is X at the end of the access to 0x{address:04x}")
        if not write and not error and read_data is None:
            raise AssertionError(f"PRDATA has X or Z bits in the read of 0x{address:04x}")
        result = ApbResult(address, write, data if write else (read_data or 0), bool(error),
                           wait_cycles, self.clock.cycle)
        self.log.append(result)
        if self.watchdog is not None:
            self.watchdog.progress(f"APB {'write' if write else 'read'} 0x{address:04x}")
        kind = "write" if write else "read"
        if expect_error is not None and bool(error) != expect_error:
            raise ApbError(f"APB {kind} 0x{address:04x}: PSLVERR {int(bool(error))}, "
                           f"expected {int(expect_error)}")
        return result

    def _check_reset(self, address, through_reset=False):
        if self.clock.in_reset and not through_reset:
            self.idle()
            raise ApbAborted(f"reset during the transfer to 0x{address:04x}")


def register_name(constant):
    """Turn RegRingReadIndex into RING_READ_INDEX."""
    words = re.findall(r"[A-Z][a-z0-9]*", constant[3:])
    return "_".join(word.upper() for word in words)


class Registers:
    """Register access by name, with addresses read from nsp_reg_pkg."""

    def __init__(self, apb):
        self.apb = apb
        self.package = nsp_reg_pkg()
        self.addresses = {}
        for constant, value in self.package.constants.items():
            if re.fullmatch(r"Reg[A-Z]\w*", constant) and constant != "RegAddrW":
                self.addresses[register_name(constant)] = value
        self.names = {address: name for name, address in self.addresses.items()}

    def address(self, name):
        return self.addresses[name]

    def const(self, name):
        return self.package.constants[name]

    async def read(self, name, expect_error=False):
        return await self.apb.read(self.address(name), expect_error)

    async def write(self, name, data, expect_error=False):
        return await self.apb.write(self.address(name), data, expect_error=expect_error)

    def unmapped(self, count=8, seed=1):
        """Return word addresses outside every register and window of the map."""
        generator = random.Random(seed)
        mapped = set(self.addresses.values())
        enable = self.addresses["BEAM_ENABLE"]
        mapped.update(enable + 4 * word for word in range(self.const("BeamEnableWords")))
        highest = max(mapped)
        picks = [highest + 4, 0xFFFC, 0x8000]
        while len(picks) < count:
            candidate = generator.randrange(0, 1 << 16, 4)
            if candidate not in mapped and candidate not in picks:
                picks.append(candidate)
        return [address for address in picks if address not in mapped]
