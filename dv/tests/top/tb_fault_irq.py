"""Interrupts at the top level"""

import cocotb

from nspmodel.dedisperse import Pulse
from nsptb.axi_memory import SLVERR
from nsptb.clocking import value_of
from nsptb.invariants import Injected, check_log, drain_log
from tb_fault_run import FAULTED, HEALTHY, RING_BASE, RING_SLOTS, FaultRun

IRQ_LAG = 4
LOG_NOT_EMPTY = 0
RING_FAULT = 2
QUARANTINE = 3
CAND_OVERFLOW = 4
INIT_DONE = 5
COMMIT_DONE = 6
COMMAND_QUARANTINE = 1
RING_RETRIES = 1
GRAINS = 12
CLOSE_GRAINS = 8
EARLY_PULSE = Pulse(20.0, 2, 40, 20.0)
STATE_QUARANTINE = 3
CAND_OVERFLOW = 4


class IrqChecker:
    """Reads the interrupt registers and irq_o together and records every mismatch.

    Each check enables only the source under test, so another source that is still set does
    not hold irq_o high."""

    def __init__(self, run):
        self.run = run
        self.registers = run.bench.registers
        self.problems = []

    async def expect(self, source, status_set, enabled, what, raw_set=None):
        await self.registers.write("IRQ_ENABLE", (1 << source) if enabled else 0)
        status = await self.registers.read("IRQ_STATUS")
        raw = await self.registers.read("IRQ_RAW")
        await self.run.bench.clock.cycles(IRQ_LAG)
        line = value_of(self.run.bench.dut.irq_o)
        self.run.log.info("%s: IRQ_STATUS 0x%02x, IRQ_RAW 0x%02x, irq_o %s", what, status, raw,
                          line)
        if bool(status >> source & 1) != status_set:
            self.problems.append(f"{what}: status bit {source} is {status >> source & 1}")
        if line != int(status_set and enabled):
            self.problems.append(f"{what}: irq_o is {line}, expected {int(status_set and enabled)}")
        if raw_set is not None and bool(raw >> source & 1) != raw_set:
            self.problems.append(f"{what}: IRQ_RAW bit {source} is {raw >> source & 1}")

    async def clear(self, source):
        await self.registers.write("IRQ_STATUS", 1 << source)

    async def raise_mask_clear(self, source, name):
        """With an event source's status set: masked the line is low, enabled it is high, and
        a clear drops both. The raw bit of an event is low once the event has passed."""
        await self.expect(source, True, False, f"{name} masked", raw_set=False)
        await self.expect(source, True, True, f"{name} enabled")
        await self.clear(source)
        await self.expect(source, False, True, f"{name} cleared")


@cocotb.test()
async def interrupt_sources(dut):
    """INIT_DONE, COMMIT_DONE, QUARANTINE, RING_FAULT, CAND_OVERFLOW and LOG_NOT_EMPTY, each
    raised, masked and cleared through IRQ_ENABLE, IRQ_STATUS, IRQ_RAW and irq_o. The ring
    errors that raise RING_FAULT are the log's only entries."""
    run = FaultRun(dut, seed=61, grains=GRAINS + CLOSE_GRAINS)
    run.add_pulse(HEALTHY, EARLY_PULSE)
    await run.start({"RING_RETRIES": RING_RETRIES})
    bench = run.bench
    irq = IrqChecker(run)

    # Initialization and the commits of the bring-up are events that stay set
    await irq.raise_mask_clear(INIT_DONE, "INIT_DONE")
    await run.send_until(2)
    await irq.raise_mask_clear(COMMIT_DONE, "COMMIT_DONE")

    # A host quarantine command on a searching beam
    await bench.registers.write("BEAM_SELECT", FAULTED)
    await bench.registers.write("BEAM_COMMAND", COMMAND_QUARANTINE)
    bench.memory.inject_response(RING_BASE, RING_BASE + RING_SLOTS * 64, SLVERR, reads=False,
                                 writes=True)
    await run.send_until(4)
    assert await run.beam_state(FAULTED) == STATE_QUARANTINE, "the command did not quarantine"
    await irq.raise_mask_clear(QUARANTINE, "QUARANTINE")

    # Run on until the healthy beam's pulse faults the ring, which fails every write
    await run.send_until(GRAINS)
    await bench.watchdog.wait_for(lambda: bench.memory.stats["ring"].write_errors > RING_RETRIES,
                                  "the ring's failed writes")
    await bench.clock.cycles(200)
    faulted = await bench.registers.read("RING_STATUS")
    run.log.info("RING_STATUS 0x%x after %d failed ring writes", faulted,
                 bench.memory.stats["ring"].write_errors)
    if not faulted & 1:
        irq.problems.append(f"RING_STATUS 0x{faulted:x} after the failed writes, not faulted")
    await irq.expect(RING_FAULT, True, False, "RING_FAULT masked", raw_set=True)
    await irq.clear(RING_FAULT)
    await irq.expect(RING_FAULT, True, True, "RING_FAULT still faulted after a clear",
                     raw_set=True)
    bench.memory.error_ranges.clear()
    await bench.registers.write("RING_STATUS", 1)
    await bench.clock.cycles(200)
    await irq.clear(RING_FAULT)
    await irq.expect(RING_FAULT, False, True, "RING_FAULT after the ring clear", raw_set=False)

    # The clear gives up the failed slot, which counts as a lost candidate
    await irq.raise_mask_clear(CAND_OVERFLOW, "CAND_OVERFLOW")

    # Run on until the retired grain closes the ring errors' entries. The log holds them, so
    # LOG_NOT_EMPTY is a level that a clear cannot drop.
    await run.send_until(GRAINS + CLOSE_GRAINS)
    await bench.clock.cycles(2000)
    await irq.clear(LOG_NOT_EMPTY)
    await irq.expect(LOG_NOT_EMPTY, True, True, "LOG_NOT_EMPTY with entries queued",
                     raw_set=True)
    # A retried ring write fails after nsp_cluster has retired the candidate's grain, so the
    # log rules let each failure open an entry of its own
    entries, overflow = await drain_log(bench)
    irq.problems += check_log(entries, overflow,
                              [Injected("ErrRingWrite", "UnitCand", HEALTHY, 0,
                                        GRAINS + CLOSE_GRAINS,
                                        RING_RETRIES + 1)], run.log, coalesced=False)
    await irq.clear(LOG_NOT_EMPTY)
    await irq.expect(LOG_NOT_EMPTY, False, True, "LOG_NOT_EMPTY after the log was emptied",
                     raw_set=False)

    for problem in irq.problems:
        dut._log.error("%s", problem)
    assert not irq.problems, f"{len(irq.problems)} problems, first: {irq.problems[0]}"

