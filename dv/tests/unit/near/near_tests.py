"""Near engine tests against the reference model."""

import cocotb
import numpy as np
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge

from nspmodel.plan import high_half_lags
from nsptb.ramfault import WrapperWord, find
from near_bench import (BANKS, computed_row_samples, ERR_UNCORRECTABLE, UNIT_NEAR, NEAR_STAGES, NearBench, NearReference,
                        unpack_array)

DOUBLE_BITS = (3, 4)


async def run_schedule(bench, schedule, references=None):
    """Send (beam, grain, levels, prime_start) beam-grains at every level in work order."""
    references = {} if references is None else references
    for beam, grain, epoch, prime_start, level_list in schedule:
        _, levels = bench.make_item(beam, grain, 0, epoch, prime_start)
        for level in level_list:
            header = {"beam": beam, "grain": grain, "level": level, "epoch": epoch, "state": 2,
                      "prime_start": prime_start, "flush": 0}
            key = (beam, level, epoch)
            if key not in references:
                references[key] = NearReference(bench.plans[epoch], level)
            values, weights = levels[level]
            rows = references[key].step(grain, prime_start, values, weights.sum(axis=1))
            bench.expect(header, rows)
            await bench.send(header, values, weights)
        cocotb.log.info(f"sent beam {beam} grain {grain} levels {level_list}")
    return references


@cocotb.test()
async def level0_small(dut):
    """64 channels, D 64, level 0: consecutive items with lags below, at and above one item."""
    bench = NearBench(dut, 1)
    bench.configure(0, 0, 64, 64)
    await bench.start()
    await run_schedule(bench, [(0, grain, 0, 10, [0]) for grain in range(10, 17)])
    await bench.wait_done()


@cocotb.test()
async def levels_two_beams(dut):
    """256 channels, D 256, three levels, two beams interleaved, beam 1 primed mid-run."""
    bench = NearBench(dut, 2)
    bench.configure(1, 1, 256, 256)
    await bench.start()
    schedule = []
    for grain in range(20, 26):
        schedule.append((0, grain, 1, 20, [0, 1, 2]))
        schedule.append((1, grain, 1, 20 if grain < 23 else 23, [0, 1, 2]))
    await run_schedule(bench, schedule)
    await bench.wait_done()


@cocotb.test()
async def deep_lags(dut):
    """64 channels, D 256: lags of many items at all three levels, with back-pressure."""
    bench = NearBench(dut, 3)
    bench.configure(0, 0, 64, 256, beams_log2=0)
    bench.out_ready_rate = 0.6
    bench.plan_ready_rate = 0.5
    bench.in_valid_rate = 0.6
    await bench.start()
    await run_schedule(bench, [(0, grain, 0, 0, [0, 1, 2]) for grain in range(0, 12)])
    await bench.wait_done()


# Throughput target in row-samples a cycle, and the cycles an item may add for pipeline fill:
# the plan fetch of its first block and the depth of the row pipeline
TARGET_ROW_SAMPLES = 16
FILL_CYCLES = 160
TOP_SIZE_LEVEL0_ROWS = 28602
TOP_SIZE_SHARE = 75000
CLOCK_NS = 2


async def measure_items(bench, channels, delay, level, items=3, epoch=0):
    """Send back-to-back items of one level and return (cycles per item, row-samples per item)."""
    plan = bench.plans[epoch]
    rows, row_samples = computed_row_samples(plan, level)
    first = len(bench.item_finish_times())
    references = {}
    await run_schedule(bench, [(0, 5 + item, epoch, 5, [level]) for item in range(items)],
                       references)
    await bench.wait_done()
    finish = bench.item_finish_times()[first:]
    cycles = [int((later - earlier) // CLOCK_NS) for earlier, later in zip(finish, finish[1:])]
    steady = min(cycles)
    bench.dut._log.info(f"{channels} channels, D {delay}, level {level}: {rows} rows, "
                        f"{row_samples} row-samples, {steady} cycles per item, "
                        f"{row_samples / steady:.2f} row-samples a cycle")
    return steady, row_samples, rows


@cocotb.test()
async def wide_band(dut):
    """1,024 channels, D 1,024: cycles per item at every level, projected to the top size."""
    bench = NearBench(dut, 4)
    bench.configure(0, 0, 1024, 1024, beams_log2=0)
    await bench.start()
    steady, row_samples, rows = await measure_items(bench, 1024, 1024, 0)
    for level in (1, 2):
        await measure_items(bench, 1024, 1024, level, items=2)
    projected = TOP_SIZE_LEVEL0_ROWS * steady / rows
    dut._log.info(f"top-size level-0 item projected at {projected:.0f} cycles "
                  f"against its {TOP_SIZE_SHARE} share")
    assert projected < TOP_SIZE_SHARE / 2, "a top-size level-0 item takes over half its share"


@cocotb.test()
async def reduced_sizes(dut):
    """Cycles per level-0 item at 64 and 256 channels, then again with stalls on both streams."""
    bench = NearBench(dut, 20)
    bench.configure(0, 0, 64, 64, beams_log2=0)
    bench.configure(1, 1, 256, 256, beams_log2=0)
    await bench.start()
    await measure_items(bench, 64, 64, 0)
    await measure_items(bench, 256, 256, 0, epoch=1)
    bench.in_valid_rate = 0.7
    bench.out_ready_rate = 0.7
    dut._log.info("input and output stalled at random, 30% of cycles each")
    await measure_items(bench, 64, 64, 1)


@cocotb.test()
async def full_rate(dut):
    """1,024 channels, D 1,024, level 0: 16 row-samples a cycle in steady state."""
    bench = NearBench(dut, 8)
    bench.configure(0, 0, 1024, 1024, beams_log2=0)
    await bench.start()
    steady, row_samples, _ = await measure_items(bench, 1024, 1024, 0)
    limit = row_samples / TARGET_ROW_SAMPLES + FILL_CYCLES
    dut._log.info(f"{steady} cycles per item against {limit:.0f} "
                  f"({TARGET_ROW_SAMPLES} row-samples a cycle and {FILL_CYCLES} for fill)")
    assert steady <= limit, f"{row_samples / steady:.2f} row-samples a cycle"


@cocotb.test()
async def header_only(dut):
    """A header-only item passes as a header beat with last set, between normal items."""
    bench = NearBench(dut, 5)
    bench.configure(0, 0, 64, 128)
    await bench.start()
    await run_schedule(bench, [(0, 3, 0, 3, [0])])
    header = {"beam": 0, "grain": 4, "level": 0, "epoch": 0, "state": 3, "prime_start": 3,
              "flush": 1}
    bench.expect(header, None)
    await bench.send(header)
    await run_schedule(bench, [(1, 4, 0, 4, [0, 1])])
    await bench.wait_done()


@cocotb.test()
async def reset_mid_item(dut):
    """Reset alone in mid-item, with an input header waiting in the first cycle after reset."""
    bench = NearBench(dut, 6)
    bench.configure(0, 0, 64, 128)
    bench.out_ready_rate = 0.7
    await bench.start()
    references = await run_schedule(bench, [(0, grain, 0, 0, [0]) for grain in range(0, 3)])
    await bench.wait_done()

    # Interrupt the next item partway through its rows
    _, levels = bench.make_item(0, 3, 0, 0, 0)
    header = {"beam": 0, "grain": 3, "level": 0, "epoch": 0, "state": 2, "prime_start": 0,
              "flush": 0}
    task = cocotb.start_soon(bench.send(header, *levels[0]))
    await ClockCycles(dut.clk_i, 700)
    dut.rst_ni.value = 0
    task.cancel()
    bench.received.clear()
    bench.expected.clear()
    bench.rows_checked = 0
    dut._log.info("reset asserted in mid-item")

    # Hold the next header on the input from the first cycle after reset
    _, levels = bench.make_item(0, 4, 0, 0, 4)
    header = {"beam": 0, "grain": 4, "level": 0, "epoch": 0, "state": 1, "prime_start": 4,
              "flush": 1}
    reference = NearReference(bench.plans[0], 0)
    rows = reference.step(4, 4, levels[0][0], levels[0][1].sum(axis=1))
    bench.expect(header, rows)
    await ClockCycles(dut.clk_i, 3)
    sender = cocotb.start_soon(bench.send(header, *levels[0]))
    dut.rst_ni.value = 1
    await RisingEdge(dut.clk_i)
    await ReadOnly()
    assert not int(dut.in_ready_o.value), "input accepted before the history is initialized"
    await RisingEdge(dut.clk_i)
    dut.init_i.value = 1
    await RisingEdge(dut.clk_i)
    dut.init_i.value = 0
    await sender
    references = {(0, 0, 0): reference}
    await run_schedule(bench, [(0, grain, 0, 4, [0]) for grain in range(5, 8)], references)
    await bench.wait_done()


@cocotb.test()
async def uncorrectable_history(dut):
    """A poisoned tail word zeroes every window that reads it and is reported once per window."""
    bench = NearBench(dut, 7)
    plan = bench.configure(0, 0, 64, 64)
    await bench.start()
    references = await run_schedule(bench, [(0, grain, 0, 0, [0]) for grain in range(0, 6)])
    await bench.wait_done()

    # Locate the stage-6 tail word that the deepest row reads in the next item
    lags = high_half_lags(plan, 0, NEAR_STAGES, 0)
    offset = 0
    for row in sorted(lags):
        if row == max(lags, key=lambda h: lags[h]):
            deepest = row
            break
        offset += -(-lags[row] // 4)
    lag = lags[deepest]
    samples = 4 * (-(-lag // 4))
    position = (6 * 8) % samples
    word = ((position - lag) % samples) // 4
    offset_in_level = int(plan.base[0][NEAR_STAGES][0]) + offset + word
    bank = offset_in_level % BANKS
    beams_log2 = 2
    address = ((offset_in_level // BANKS) << beams_log2) | 0
    dut._log.info(f"flipping two bits of row {deepest} (lag {lag}) word {word} at offset "
                  f"{offset_in_level}, bank {bank} address {address}")
    ram = find(dut, f"u_history.gen_bank.gen_bank[{bank}].u_sample_ram.u_ram")
    stored = WrapperWord(ram, address)
    stored.flip(DOUBLE_BITS)

    # Expect the model's rows, or rows without their high half where the word was read
    reference = references[(0, 0, 0)]
    transform = reference.transform
    _, levels = bench.make_item(0, 6, 0, 0, 0)
    values, weights = levels[0]
    current = np.asarray(values, dtype=np.int64)[:, None, :]
    counts = weights.sum(axis=1)[:, None]
    for stage in range(1, NEAR_STAGES):
        current, counts = transform._stage(stage, current, counts)
    low_values, low_counts = current[1], counts[1]
    high_table = transform.tables[NEAR_STAGES]
    final, final_counts = transform._stage(NEAR_STAGES, current, counts)
    header = {"beam": 0, "grain": 6, "level": 0, "epoch": 0, "state": 2, "prime_start": 0,
              "flush": 0}
    rows = [(0, row, [int(v) for v in final[0, row]], int(final_counts[0, row]))
            for row in range(64)]
    bench.expect(header, rows)
    skip = len(bench.expected) - len(rows) - 1
    await bench.send(header, values, weights)
    cycles = 0
    while len(bench.received) < len(bench.expected):
        await RisingEdge(dut.clk_i)
        cycles += 1
        assert cycles < 2_000_000
    await ClockCycles(dut.clk_i, 20)

    zeroed = []

    def allow(position, got, want):
        if position <= skip or got == want:
            return False
        row = got["row"]
        low_row = int(high_table["low_row"][0, row])
        alternative = [int(v) for v in low_values[low_row]]
        got_values = unpack_array(got["sample"], 16, 8, signed=True)
        assert int(high_table["high_row"][0, row]) == deepest, f"row {row} changed"
        assert got_values == alternative and got["count"] == int(low_counts[low_row]), \
            f"row {row}: {got_values} count {got['count']} is neither the model's row nor its " \
            f"low half {alternative}"
        zeroed.append(row)
        return True

    bench.compare(allow)
    dut._log.info(f"rows with a zeroed high half: {zeroed}; events: {len(bench.errors)}")
    assert zeroed, "no window read the poisoned word"
    assert len(bench.errors) == len(zeroed), "one event per zeroed window expected"
    for event in bench.errors:
        assert event["kind"] == ERR_UNCORRECTABLE and event["unit"] == UNIT_NEAR
        assert event["beam"] == 0 and event["grain"] == 6


@cocotb.test()
async def before_prime_start(dut):
    """Items whose grain precedes their prime start read no history, across the grain wrap.

    Each beam searches from one prime start, then takes items before a later prime start, as a
    sequence jump releases them, and then the items from that prime start on. An item before
    its prime start reads every lag as value 0 and count 0, so its rows are the transform of
    its own samples alone, and a gap item's rows are all 0.
    """
    bench = NearBench(dut, 8)
    plan = bench.configure(0, 0, 64, 128)
    await bench.start()
    first = [0xFFFF_FFF8, 0xFFFF_FFE8]
    later = [12, 1]
    before = [[4, 5, 6], [0xFFFF_FFF7, 0xFFFF_FFF8, 0xFFFF_FFF9]]
    levels_sent = [0, 1]
    references = {}
    for beam in range(2):
        grain = first[beam]
        schedule = []
        for _ in range(12):
            schedule.append((beam, grain, 0, first[beam], levels_sent))
            grain = (grain + 1) & 0xFFFF_FFFF
        await run_schedule(bench, schedule, references)

    # Send gap items and one item of samples before the later prime start
    for beam in range(2):
        for position, grain in enumerate(before[beam]):
            gap = position < 2
            _, levels = bench.make_item(beam, grain, 0, 0, later[beam])
            for level in levels_sent:
                values, weights = levels[level]
                if gap:
                    values = np.zeros_like(values)
                    weights = np.zeros_like(weights)
                header = {"beam": beam, "grain": grain, "level": level, "epoch": 0, "state": 1,
                          "prime_start": later[beam], "flush": 0}
                alone = NearReference(plan, level)
                rows = alone.step(grain, grain, values, weights.sum(axis=1))
                if gap:
                    assert all(count == 0 and not any(samples)
                               for _, _, samples, count in rows), "gap rows not empty"
                bench.expect(header, rows)
                await bench.send(header, values, weights)
            dut._log.info("sent beam %d grain %#x before prime start %d (%s)", beam, grain,
                          later[beam], "gap" if gap else "samples")

    # Search again from the later prime start
    for beam in range(2):
        schedule = [(beam, (later[beam] + step) & 0xFFFF_FFFF, 0, later[beam], levels_sent)
                    for step in range(3)]
        await run_schedule(bench, schedule, references)
    await bench.wait_done()
    assert not bench.errors, f"error events: {bench.errors}"
