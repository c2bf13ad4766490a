"""Clock, reset and watchdog"""

import cocotb
from cocotb.clock import Clock
from cocotb.handle import Immediate
from cocotb.simtime import get_sim_time
from cocotb.triggers import Event, FallingEdge, ReadOnly, RisingEdge, Timer

CLOCK_PERIOD_PS = 1666


def value_of(handle):
    """Return the integer value of a signal, or None when any bit is X or Z."""
    value = handle.value
    try:
        return int(value)
    except ValueError:
        return None


class ClockReset:
    """Drives clk_i and rst_ni and counts rising edges.

    Every testbench component drives its inputs at the falling edge and samples at the read-only
    phase after it. A handshake seen there completes at the next rising edge, so no component
    depends on the order in which the simulator runs callbacks at a rising edge.

    The clock toggles inside the simulator interface, and the cycle count follows from the
    simulation time, so neither wakes Python at every edge.
    """

    def __init__(self, dut, clock="clk_i", reset="rst_ni"):
        self.dut = dut
        self.clk = getattr(dut, clock)
        self.rst_n = getattr(dut, reset)
        self.in_reset = True
        self.reset_released = Event()
        self._clock = Clock(self.clk, CLOCK_PERIOD_PS, unit="ps", impl="gpi")
        self._first_rise = None

    def start(self):
        self.clk.value = Immediate(0)
        self.rst_n.value = Immediate(1)
        cocotb.start_soon(self._start())

    # Give rst_ni a falling edge before the first clock edge. A reset that merely starts low is no
    # event, so flops that start from random state would keep it until the first clock edge.
    async def _start(self):
        await Timer(1, unit="ps")
        self.rst_n.value = Immediate(0)
        self._clock.start(start_high=False)
        self._first_rise = int(get_sim_time("ps")) + CLOCK_PERIOD_PS // 2

    @property
    def cycle(self):
        """Rising edges of clk_i so far, the edge of the current time step included."""
        if self._first_rise is None:
            return 0
        elapsed = int(get_sim_time("ps")) - self._first_rise
        return elapsed // CLOCK_PERIOD_PS + 1 if elapsed >= 0 else 0

    async def rising(self, cycle):
        """Wait until the rising edge that starts `cycle`, or the next edge once it has passed."""
        if self._first_rise is None:
            await RisingEdge(self.clk)
            return
        wait = self._first_rise + (cycle - 1) * CLOCK_PERIOD_PS - int(get_sim_time("ps"))
        if wait > 0:
            await Timer(wait, unit="ps")
        else:
            await RisingEdge(self.clk)

    async def falling(self):
        await FallingEdge(self.clk)

    async def settle(self):
        await ReadOnly()

    async def cycles(self, count):
        for _ in range(count):
            await FallingEdge(self.clk)

    # Assert reset asynchronously, between clock edges
    async def assert_reset(self, now=False):
        if not now:
            await FallingEdge(self.clk)
        self.rst_n.value = 0
        self.in_reset = True
        self.reset_released.clear()
        self.dut._log.info("reset asserted at cycle %d", self.cycle)

    # Release reset at a falling edge
    async def release_reset(self):
        await FallingEdge(self.clk)
        self.rst_n.value = 1
        self.in_reset = False
        self.reset_released.set()
        self.dut._log.info("reset released at cycle %d", self.cycle)

    async def reset(self, length=8):
        await self.assert_reset()
        await self.cycles(length)
        await self.release_reset()


class Watchdog:
    """Fails the test when no component reports progress for `idle_limit` cycles,
    or when the run passes `cycle_limit` cycles. It is the only time-out in the bench."""

    def __init__(self, clock, idle_limit=20000, cycle_limit=2_000_000, name="watchdog"):
        self.clock = clock
        self.idle_limit = idle_limit
        self.cycle_limit = cycle_limit
        self.name = name
        self.last_progress = 0
        self.last_reason = "start"
        self.paused = False
        self._task = None

    def start(self):
        self._task = cocotb.start_soon(self._run())

    def stop(self):
        if self._task is not None:
            self._task.cancel()
            self._task = None

    def progress(self, reason=""):
        self.last_progress = self.clock.cycle
        self.last_reason = reason

    # Sleep until the first cycle at which a limit can be reached, and step cycle by cycle only
    # while paused
    async def _run(self):
        self.last_progress = self.clock.cycle
        while True:
            if self.paused:
                target = self.clock.cycle + 1
            else:
                target = min(self.last_progress + self.idle_limit + 1, self.cycle_limit)
            await self.clock.rising(max(target, self.clock.cycle + 1))
            cycle = self.clock.cycle
            if cycle >= self.cycle_limit:
                raise AssertionError(f"{self.name}: cycle limit {self.cycle_limit} reached")
            if not self.paused and cycle - self.last_progress > self.idle_limit:
                raise AssertionError(
                    f"{self.name}: no progress for {self.idle_limit} cycles at cycle {cycle}, "
                    f"last progress '{self.last_reason}' at cycle {self.last_progress}")

    # Wait until `condition()` holds, sampled after each falling edge
    async def wait_for(self, condition, what):
        start = self.clock.cycle
        while True:
            await FallingEdge(self.clock.clk)
            await ReadOnly()
            if condition():
                self.progress(what)
                return self.clock.cycle - start
