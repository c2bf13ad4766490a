"""Bring-up through the registers"""

import numpy as np

from nspmodel.config import plan_writes, register_values
from nspmodel.plan import plan_table

from .packets import GROUP_CHANNELS, Packet

PAGE_BYTES = 4096
BEAT_BYTES = 64
DATA_BASE = 0x0100_0000
STATUS_POLL = 64

# Reset geometry of the MODE register: one beam, 64 channels, packets of 8 samples
RESET_SPAN = 8
RESET_CHANNELS = 64


def beam_stride(plan):
    """Smallest 4 KB multiple that holds one beam's region."""
    region = plan.region_beats * BEAT_BYTES
    return max(PAGE_BYTES, -(-region // PAGE_BYTES) * PAGE_BYTES)


def epoch_of(bench, status):
    return status >> bench.registers.const("StatusEpochLsb") & 0x3


def pending_of(bench, status):
    return status >> bench.registers.const("StatusCommitPendingBit") & 1


async def commit(bench):
    """Set CONTROL.COMMIT and check that the commit is pending."""
    registers = bench.registers
    await registers.write("CONTROL", 1 << registers.const("ControlCommitBit"))
    status = await registers.read("STATUS")
    assert pending_of(bench, status), f"COMMIT did not set the pending flag, STATUS 0x{status:08x}"


async def wait_applied(bench, sender=None):
    """Poll STATUS until the pending commit is applied and return STATUS.

    With a sender task, fail once it has sent everything and the commit is still pending."""
    registers = bench.registers
    while True:
        status = await registers.read("STATUS")
        if not pending_of(bench, status):
            bench.log.info("commit applied, epoch %d, seen at cycle %d", epoch_of(bench, status),
                           bench.clock.cycle)
            return status
        if sender is not None:
            assert not sender.done(), "every packet was sent and the commit is still pending"
        await bench.clock.cycles(STATUS_POLL)


async def load_plan(bench, plan, bank):
    entries = plan_table(plan)
    for address, data in plan_writes(entries, bank):
        await bench.apb.write(address, data)
    bench.log.info("plan bank %d loaded with %d entries", bank, len(entries))


async def set_regions(bench, plan, beams):
    """Place the beam regions from DATA_BASE and open them in the memory model."""
    registers = bench.registers
    stride = beam_stride(plan)
    await registers.write("DATA_BASE_LOW", DATA_BASE & 0xFFFF_FFFF)
    await registers.write("DATA_BASE_HIGH", DATA_BASE >> 32)
    await registers.write("BEAM_STRIDE_LOW", stride & 0xFFFF_FFFF)
    await registers.write("BEAM_STRIDE_HIGH", stride >> 32)
    for beam in range(beams):
        low = DATA_BASE + beam * stride
        bench.memory.add_client(f"beam {beam}", low, low + stride)
    bench.log.info("data base 0x%x, beam stride 0x%x (%d beats of %d used)", DATA_BASE, stride,
                   stride // BEAT_BYTES, plan.region_beats)


async def write_enables(bench, enabled):
    registers = bench.registers
    words = {}
    for beam in enabled:
        words[beam // 32] = words.get(beam // 32, 0) | 1 << (beam % 32)
    for word in range(registers.const("BeamEnableWords")):
        await bench.apb.write(registers.address("BEAM_ENABLE") + 4 * word, words.get(word, 0))


def frame_packet():
    """One packet of beam 0 and channel group 0 in the reset geometry, sequence 0."""
    power = np.full((RESET_SPAN, 32), 1000, dtype=np.uint16)
    return Packet(0, 0, 0, RESET_SPAN, power)


def needs_frame_packet(config):
    """True when bring_up applies the geometry with a frame packet in the reset geometry."""
    return (config.beams, config.channels, config.span) != (1, RESET_CHANNELS, RESET_SPAN)


def expected_received(config, sequences, beam):
    """CountReceived of a beam after bring_up and a run of whole rounds with no packet lost.

    The window stores the frame packet of bring_up like any other, so beam 0 counts it too."""
    groups = config.channels // GROUP_CHANNELS
    frame = 1 if beam == 0 and needs_frame_packet(config) else 0
    return sequences * groups + frame


async def bring_up(bench, config, plan, frame_grains=None):
    """Apply a configuration from reset and enable its beams at the next frame boundary.

    Ingest checks packets against the applied geometry and restarts its window when the
    geometry changes, so a geometry other than the reset one is applied first with every beam
    disabled. One packet in the reset geometry makes the frame boundary that applies it. The
    beams are then enabled by a commit that the run's first round applies, so every enabled
    beam primes at the run's first grain. Returns the epoch that the run's items carry."""
    registers = bench.registers
    status = await registers.read("STATUS")
    assert epoch_of(bench, status) == 0, "STATUS.EPOCH is not 0 before the first commit"

    # Write the geometry and run-time registers with every beam disabled
    await load_plan(bench, plan, config.plan_bank)
    for name, value in register_values(config).items():
        if not name.startswith("BEAM_ENABLE"):
            await registers.write(name, value)
    if frame_grains is not None:
        await registers.write("FRAME_GRAINS", frame_grains)
    await write_enables(bench, ())
    await set_regions(bench, plan, config.beams)

    # Apply a new geometry at a frame boundary of the reset geometry
    if needs_frame_packet(config):
        await commit(bench)
        assert await bench.axis.send([frame_packet()]), "reset cut the frame packet short"
        status = await wait_applied(bench)
        bench.log.info("geometry applied: %d beams, %d channels, D = %d, span %d",
                       config.beams, config.channels, config.delay, config.span)

    # Enable the beams for the next frame boundary
    await write_enables(bench, config.enabled)
    await commit(bench)
    return (epoch_of(bench, status) + 1) % 4
