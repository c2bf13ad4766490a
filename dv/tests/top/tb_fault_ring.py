"""Ring write errors at the top level"""

import cocotb

from nspmodel.dedisperse import Pulse
from nsptb.axi_memory import SLVERR
from nsptb.counters import read_counter
from nsptb.invariants import Injected, compare_rows
from nsptb.outputs import fields_of
from tb_fault_run import (BEAMS, DESCRIPTOR_BYTES, DRAIN_CYCLES, FAULTED, HEALTHY, QUARANTINE,
                          RING_BASE, FaultRun, compare_outputs, finish_checks, items_of)

GRAINS = 12
RING_RETRIES = 2
FAILED_SLOT = 0
POLL_CYCLES = 100
RING_FAULT_BIT = 0
QUARANTINE_IRQ = 3
RING_FAULT_IRQ = 2
EARLY_PULSES = ((HEALTHY, Pulse(20.0, 2, 40, 20.0)), (FAULTED, Pulse(30.0, 4, 64, 20.0)))


class RingWatcher:
    """Reads every slot below RING_WRITE_INDEX as soon as the index passes it, as a host that
    polls the index would, so a slot shown before its write completed is read stale."""

    def __init__(self, run):
        self.run = run
        self.running = True
        self.task = None

    def start(self):
        self.task = cocotb.start_soon(self._run())

    async def stop(self):
        self.running = False
        await self.task

    async def _run(self):
        while self.running:
            await self.run.bench.clock.cycles(POLL_CYCLES)
            await self.run.ring.drain()


@cocotb.test()
async def ring_write_retry(dut):
    """One SLVERR on the first descriptor's slot is retried and the retry succeeds. The host
    never sees the slot before its write completes, every descriptor and trigger equals the
    model, nothing is lost or faulted, no beam is quarantined, and the error is logged once
    against the candidate's beam with the slot as detail."""
    run = FaultRun(dut, seed=62, grains=GRAINS)
    for beam, pulse in EARLY_PULSES:
        run.add_pulse(beam, pulse)
    await run.start({"RING_RETRIES": RING_RETRIES})
    bench = run.bench
    slot_address = RING_BASE + FAILED_SLOT * DESCRIPTOR_BYTES
    bench.memory.inject_response(slot_address, slot_address + DESCRIPTOR_BYTES, SLVERR,
                                 reads=False, writes=True, count=1)

    # Send the run while the host polls the ring
    watcher = RingWatcher(run)
    watcher.start()
    await run.send_until(GRAINS)
    results = run.model()
    assert results.descriptors, "the model writes no descriptor, so no ring write can fail"
    first_beam = fields_of(results.descriptors[0])["beam"]
    run.log.info("model: %d descriptors, the first of beam %d goes to slot %d, which fails "
                 "once", len(results.descriptors), first_beam, FAILED_SLOT)
    expected = items_of(results)
    await bench.watchdog.wait_for(lambda: len(run.monitor.items) >= len(expected),
                                  f"{len(expected)} row-stream items")
    await bench.clock.cycles(DRAIN_CYCLES)
    await watcher.stop()
    await run.ring.drain()
    run.log.info("%d items, %d descriptors, %d triggers, %d failed ring writes",
                 len(run.monitor.items), len(run.ring.descriptors), len(bench.triggers.records),
                 bench.memory.stats["ring"].write_errors)

    # Compare the outputs with the model
    problems = compare_rows(expected, run.monitor.items, set(range(BEAMS)), run.log)
    problems += compare_outputs(run, results, set(range(BEAMS)))
    sequences = [fields_of(descriptor)["sequence"] for descriptor in run.ring.descriptors]
    if sequences != list(range(len(results.descriptors))):
        problems.append(f"descriptor sequence numbers {sequences}, model 0 to "
                        f"{len(results.descriptors) - 1}")
    if bench.memory.stats["ring"].write_errors != 1:
        problems.append(f"{bench.memory.stats['ring'].write_errors} ring writes got SLVERR, "
                        f"the test injected one")

    # Check that the ring, the counters and the beams took no harm
    status = await bench.registers.read("RING_STATUS")
    lost = await read_counter(bench.registers, "CountCandOverflow")
    irq = await bench.registers.read("IRQ_STATUS")
    states = [await run.beam_state(beam) for beam in range(BEAMS)]
    run.log.info("RING_STATUS 0x%x, CountCandOverflow %d, IRQ_STATUS 0x%02x, beam states %s",
                 status, lost, irq, states)
    if status >> RING_FAULT_BIT & 1 or irq >> RING_FAULT_IRQ & 1:
        problems.append(f"ring faulted after one failed write with {RING_RETRIES} retries")
    if lost:
        problems.append(f"CountCandOverflow {lost} after a retried write")
    if irq >> QUARANTINE_IRQ & 1 or QUARANTINE in states:
        problems.append(f"a ring error quarantined a beam: states {states}")

    # Check the log and the accounting
    injected = [Injected("ErrRingWrite", "UnitCand", first_beam, 0, GRAINS, 1)]
    more, entries = await run.invariants(run.monitor.items, injected)
    details = [entry.detail for entry in entries if entry.kind == "ErrRingWrite"]
    if details != [FAILED_SLOT]:
        problems.append(f"ErrRingWrite details {details}, expected slot {FAILED_SLOT}")
    finish_checks(run, problems + more)
