"""nsp_top testbench"""

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly

from .apb import ApbDriver, Registers
from .axi_memory import AxiMemory
from .axis import AxisDriver
from .clocking import ClockReset, Watchdog, value_of
from .monitors import TriggerMonitor

INIT_LIMIT = 200_000

# Memory port rules of the interface specification
MEMORY_RULES = {"max_burst_beats": 16, "unique_read_ids": True, "write_ids": (0, 1, 2)}

# The synchronizer releases the internal reset two edges after rst_ni, so a test that checks
# rready and bready out of reset requires them from the fourth cycle.
READY_AFTER_RESET = 4
WINDOW_DATA = ("PLAN_DATA", "MASK_DATA", "COUNTER_DATA")
READ_SIDE_EFFECT = ("LOG_POP",)


# Cycles between two STATUS polls, the uncertainty of the end of initialization
POLL_SLACK = 32


class Bench:
    """Every port-level component of the nsp_top bench, wired to one design instance."""

    def __init__(self, dut, seed=1, idle_limit=20000, cycle_limit=2_000_000, apb_idle=(0, 0),
                 gap_probability=0.0, memory_options=None, trigger_ready=1.0):
        self.dut = dut
        self.log = dut._log
        self.clock = ClockReset(dut)
        self.watchdog = Watchdog(self.clock, idle_limit, cycle_limit)
        self.apb = ApbDriver(dut, self.clock, self.watchdog, apb_idle, seed)
        self.registers = Registers(self.apb)
        self.axis = AxisDriver(dut, self.clock, self.watchdog, gap_probability, seed + 1)
        options = dict(MEMORY_RULES)
        options.update(memory_options or {})
        self.memory = AxiMemory(dut, self.clock, self.watchdog, seed=seed + 2, **options)
        self.triggers = TriggerMonitor(dut, self.clock, self.watchdog, trigger_ready, seed + 3)
        self.interrupts = []

    def start(self):
        self.clock.start()
        self.watchdog.start()
        self.memory.start()
        self.triggers.start()
        cocotb.start_soon(self._watch_irq())

    async def _watch_irq(self):
        previous = None
        while True:
            await FallingEdge(self.clock.clk)
            await ReadOnly()
            level = value_of(self.dut.irq_o)
            if not self.clock.in_reset and level is None:
                raise AssertionError(f"irq_o is X at cycle {self.clock.cycle} outside reset")
            if level != previous:
                self.interrupts.append((self.clock.cycle, level))
                previous = level

    async def reset(self, length=8):
        await self.clock.reset(length)

    def init_done_bit(self):
        return self.registers.const("StatusInitDoneBit")

    async def wait_init(self, poll=16, limit=INIT_LIMIT):
        """Poll STATUS until the init-done bit is set and return the cycle it was seen."""
        bit = self.init_done_bit()
        start = self.clock.cycle
        while True:
            status = await self.registers.read("STATUS")
            if status >> bit & 1:
                self.log.info("initialization done, seen at cycle %d", self.clock.cycle)
                return self.clock.cycle
            if self.clock.cycle - start > limit:
                raise AssertionError(f"STATUS init-done still clear {limit} cycles after reset")
            await self.clock.cycles(poll)

    def plain_registers(self):
        """Names of every register that a read leaves unchanged, outside the table windows."""
        names = []
        for name, address in sorted(self.registers.addresses.items(), key=lambda item: item[1]):
            if name in WINDOW_DATA or name in READ_SIDE_EFFECT:
                continue
            names.append(name)
            if name == "BEAM_ENABLE":
                names += [f"BEAM_ENABLE+{4 * word}" for word in
                          range(1, self.registers.const("BeamEnableWords"))]
        return names

    async def read_named(self, name, expect_error=False):
        base, _, offset = name.partition("+")
        return await self.apb.read(self.registers.address(base) + int(offset or 0), expect_error)

    async def snapshot(self):
        """Read every plain register."""
        return {name: await self.read_named(name) for name in self.plain_registers()}

    async def watch_quiet(self, until, what="reset and initialization"):
        """Check every cycle until `until()` that the input is not ready and no AXI request
        or trigger is valid. Returns the number of cycles checked.

        `until()` turns true when a STATUS read returns init done, which is up to one poll
        period after initialization really ended, so a port that opens within POLL_SLACK
        cycles before that read is not counted as opening during initialization."""
        checked = 0
        opened = None
        while True:
            await FallingEdge(self.clock.clk)
            await ReadOnly()
            if until():
                if opened is not None and opened[2] < self.clock.cycle - POLL_SLACK:
                    name, level, cycle = opened
                    raise AssertionError(f"{name} is {level} at cycle {cycle} during {what}, "
                                         f"which STATUS showed ended at cycle {self.clock.cycle}")
                return checked
            checked += 1
            names = ["s_axis_tready_o", "m_axi_awvalid_o", "m_axi_wvalid_o", "m_axi_arvalid_o",
                     "trig_valid_o"]
            if self.clock.in_reset:
                names += ["irq_o", "pready_o"]
            for name in names:
                level = value_of(getattr(self.dut, name))
                if level != 0 and self.clock.in_reset:
                    raise AssertionError(f"{name} is {level} at cycle {self.clock.cycle} during reset")
                if level != 0 and opened is None:
                    opened = (name, level, self.clock.cycle)
