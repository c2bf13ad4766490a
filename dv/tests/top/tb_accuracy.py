"""Reported S/N against the floating-point reference"""

import cocotb
import numpy as np

from nspmodel import accuracy
from nspmodel.plan import compute_plan
from nsptb.bench import Bench
from nsptb.bringup import bring_up, wait_applied
from nsptb.monitors import HostRingReader
from nsptb.packets import PacketStream

RING_BASE = 0x0080_0000
RING_SLOTS = 256
DESCRIPTOR_BYTES = 64
SNR_OFFSET = 8
BEAM_OFFSET = 6
DRAIN_CYCLES = 5000


def descriptor_snr(descriptors):
    """Highest S/N of each beam in normal host-ring descriptors."""
    best = {}
    for descriptor in descriptors:
        raw = descriptor["raw"].to_bytes(DESCRIPTOR_BYTES, "little")
        if raw[4] != 0:
            continue
        beam = int.from_bytes(raw[BEAM_OFFSET:BEAM_OFFSET + 2], "little")
        snr = int.from_bytes(raw[SNR_OFFSET:SNR_OFFSET + 2], "little") / accuracy.SNR_SCALE
        best[beam] = max(best.get(beam, 0.0), snr)
    return best


async def block_sweep(dut, name):
    """Send one pulse set through the block and require the ring's S/N of every beam to equal
    the model's."""
    sweep = accuracy.sweep_input(name)
    config = sweep.config
    plan = compute_plan(config.channels, config.delay, config.top_frequency,
                        config.bottom_frequency)
    bench = Bench(dut, seed=61, cycle_limit=400_000_000, idle_limit=200_000)
    ring = HostRingReader(bench.registers, bench.memory, bench.clock, RING_BASE, RING_SLOTS,
                          watchdog=bench.watchdog)
    bench.start()
    await bench.reset()
    await bench.wait_init()
    await ring.configure()
    bench.memory.add_client("ring", RING_BASE, RING_BASE + RING_SLOTS * DESCRIPTOR_BYTES)
    await bring_up(bench, config, plan)
    stream = PacketStream(beams=config.beams, channels=config.channels, span=8, seed=61,
                          power=sweep.power.astype(np.uint16))
    packets = stream.ordered(sweep.grains)
    sender = cocotb.start_soon(bench.axis.send(packets, stream))
    await wait_applied(bench, sender)
    ring.start()
    for round_index in range(0, sweep.grains, 10):
        await bench.watchdog.wait_for(
            lambda: len(bench.axis.packets) >= (round_index + 10) * config.beams * config.groups
            or sender.done(), f"packets of round {round_index + 10}")
        dut._log.info("%d of %d packets sent", len(bench.axis.packets), len(packets))
    assert await sender, "reset cut the packet input short"
    await bench.clock.cycles(DRAIN_CYCLES)
    ring.running = False
    await ring.drain()
    reported = descriptor_snr(ring.descriptors)
    dut._log.info("running the reference model on the same input")
    expected = accuracy.model_snr(config, sweep.power)
    assert reported == expected, f"block S/N {reported} differs from the model's {expected}"

    # Report the accuracy only, because test_snr_sweep_model holds the 5% check of these pulses
    found = accuracy.references(sweep.power, sweep.pulses)
    misses, checked = accuracy.compare(sweep.pulses, found, reported, dut._log.info)
    dut._log.info("%d pulses checked, %d beyond 5%%, as in the model", checked, len(misses))


@cocotb.test()
async def set0(dut):
    await block_sweep(dut, "set0")


@cocotb.test()
async def set1(dut):
    await block_sweep(dut, "set1")


@cocotb.test()
async def set2(dut):
    await block_sweep(dut, "set2")


@cocotb.test()
async def set3(dut):
    await block_sweep(dut, "set3")


@cocotb.test()
async def set4(dut):
    await block_sweep(dut, "set4")


@cocotb.test()
async def set5(dut):
    await block_sweep(dut, "set5")


@cocotb.test()
async def set6(dut):
    await block_sweep(dut, "set6")


@cocotb.test()
async def set7(dut):
    await block_sweep(dut, "set7")


@cocotb.test()
async def set8(dut):
    await block_sweep(dut, "set8")


@cocotb.test()
async def set9(dut):
    await block_sweep(dut, "set9")
