"""RFI channel pipeline against the model's cleaner, one channel at a time."""

import pathlib
import random
import types

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge, Timer

import nsp_sim
from nspmodel import rfi
from nsptb import svpackage

HERE = pathlib.Path(__file__).resolve().parent
TAG_W = 8


def pack_state(mean, spread, hold, seeded):
    """Pack a channel state word."""
    return mean | spread << 24 | hold << 48 | int(seeded) << 56


def unpack_state(word):
    """Unpack a channel state word."""
    return word & 0xFFFFFF, (word >> 24) & 0xFFFFFF, (word >> 48) & 0xFF, (word >> 56) & 1


def random_settings(rng):
    """Draw a cleaning configuration."""
    return types.SimpleNamespace(
        clip_threshold=rng.choice([40, 64, 100, 127, 300]),
        mean_shift=rng.choice([0, 1, 4, 8, 15, 20]),
        spread_shift=rng.choice([0, 2, 6, 15]),
        spread_low=rng.choice([0, 1, 5]),
        spread_high=rng.choice([60, 500, 65535]),
        excision_limit=rng.choice([0, 1, 2, 8, 255]),
        mask_hold=rng.choice([0, 3, 200]),
        rfi_settle=rng.choice([0, 0, 2, 6, 15]))


def random_lane(rng):
    """Draw one channel's grain and state."""
    level = rng.choice([100, 3000, 40000, 65000])
    sigma = rng.choice([1, 10, 200, 3000])
    power = [int(min(65535, max(0, rng.gauss(level, sigma)))) for _ in range(8)]
    if rng.random() < 0.2:
        power[rng.randrange(8)] = rng.choice([0, 65535])
    present = [rng.random() < 0.85 for _ in range(8)]
    if rng.random() < 0.1:
        present = [False] * 8
    seeded = rng.random() < 0.7
    mean = int(min((1 << 24) - 1, max(0, (level + rng.gauss(0, sigma)) * 256))) if seeded else 0
    spread = int(min((1 << 24) - 1, max(0, sigma * 256 * rng.uniform(0.3, 1.5)))) if seeded else 0
    hold = rng.choice([0, 0, 0, 1, 5]) if seeded else 0
    elapsed = rng.choice([0, 1, 2, 3, 6, 7, 63, 64, 65, 1000, 32767, 32768, 65535])
    return power, present, rng.random() < 0.1, (mean, spread, hold, seeded), elapsed


def expected(settings, lane):
    """Run the model's cleaner on one channel."""
    power, present, host_mask, (mean, spread, hold, seeded), elapsed = lane
    cleaner = rfi.Cleaner(settings, channels=1)
    cleaner.elapsed = elapsed
    cleaner.mean[0], cleaner.spread[0], cleaner.hold[0] = mean, spread, hold
    cleaner.seeded[0] = bool(seeded)
    values, weights = cleaner.grain(np.array([power]), np.array([present]), np.array([host_mask]))
    state = (int(cleaner.mean[0]), int(cleaner.spread[0]), int(cleaner.hold[0]),
             int(cleaner.seeded[0]))
    return ([int(v) & 0xFF for v in values[0]], [int(w) for w in weights[0]], state,
            cleaner.counters["CountExcised"], cleaner.counters["CountMasked"])


async def start(dut, settings):
    """Hold reset, start the clock, set the configuration and release reset."""
    dut.rst_ni.value = 0
    dut.clk_i.value = 0
    dut.in_valid_i.value = 0
    package = svpackage.nsp_pkg()
    dut.config_i.value = package.encode("config_t", {
        "clip_threshold": settings.clip_threshold, "mean_shift": settings.mean_shift,
        "spread_shift": settings.spread_shift, "spread_low": settings.spread_low,
        "spread_high": settings.spread_high, "excision_limit": settings.excision_limit,
        "mask_hold": settings.mask_hold, "rfi_settle": settings.rfi_settle})
    await Timer(1, unit="ns")
    cocotb.start_soon(Clock(dut.clk_i, 2, unit="ns").start())
    await ClockCycles(dut.clk_i, 3)
    dut.rst_ni.value = 1
    await RisingEdge(dut.clk_i)


async def run_lanes(dut, rng, settings, count):
    """Stream `count` random lanes, one a cycle with gaps, and check every result."""
    lanes = [random_lane(rng) for _ in range(count)]
    results = []

    async def drive():
        for tag, lane in enumerate(lanes):
            while rng.random() < 0.2:
                dut.in_valid_i.value = 0
                await RisingEdge(dut.clk_i)
            power, present, host_mask, state, elapsed = lane
            dut.in_valid_i.value = 1
            dut.in_tag_i.value = tag % (1 << TAG_W)
            dut.in_power_i.value = sum(p << (16 * k) for k, p in enumerate(power))
            dut.in_present_i.value = sum(int(p) << k for k, p in enumerate(present))
            dut.in_host_mask_i.value = int(host_mask)
            dut.in_state_i.value = pack_state(*state)
            dut.in_elapsed_i.value = elapsed
            await RisingEdge(dut.clk_i)
        dut.in_valid_i.value = 0

    driver = cocotb.start_soon(drive())
    idle = 0
    while len(results) < count:
        await ReadOnly()
        if int(dut.out_valid_o.value):
            results.append((int(dut.out_tag_o.value), int(dut.out_value_o.value),
                            int(dut.out_weight_o.value), int(dut.out_state_o.value),
                            int(dut.out_excised_o.value), int(dut.out_masked_o.value)))
            idle = 0
        idle += 1
        assert idle < 200, "the pipeline stopped producing results"
        await RisingEdge(dut.clk_i)
    await driver

    for index, (lane, result) in enumerate(zip(lanes, results)):
        tag, value_word, weight_word, state_word, excised, masked = result
        values, weights, state, count_excised, count_masked = expected(settings, lane)
        assert tag == index % (1 << TAG_W), f"lane {index} came out as tag {tag}"
        got_values = [(value_word >> (8 * k)) & 0xFF for k in range(8)]
        got_weights = [(weight_word >> k) & 1 for k in range(8)]
        assert got_values == values, f"lane {index} values {got_values} != {values} for {lane}"
        assert got_weights == weights, f"lane {index} weights {got_weights} != {weights}"
        assert unpack_state(state_word) == state, \
            f"lane {index} state {unpack_state(state_word)} != {state} for {lane}"
        assert (excised, masked) == (count_excised, count_masked), f"lane {index} counts"
    dut._log.info("%d channel grains match the model", count)


@cocotb.test()
async def lanes_random(dut):
    """Random channel grains under several configurations."""
    rng = random.Random(21)
    for round_index in range(6):
        settings = random_settings(rng)
        await start(dut, settings)
        dut._log.info("configuration %d: %s", round_index, vars(settings))
        await run_lanes(dut, rng, settings, 300)


def test_rfi_lane():
    nsp_sim.run("rfi_lane", "nsp_rfi_lane",
                nsp_sim.rtl("rfi/nsp_rfi_pkg.sv", "common/nsp_lzc.sv", "common/nsp_recip.sv",
                            "rfi/nsp_rfi_lane.sv"),
                "test_rfi_lane", HERE)
