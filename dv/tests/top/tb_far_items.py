"""Pace of the far engine behind the item buffer, and its word errors"""

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly

from nsptb.clocking import value_of
from nsptb.invariants import close_log, compare_rows, drain_log
from nsptb.ramfault import WrapperWord, find
from nsptb.svpackage import nsp_pkg
from tb_datapath import expected_items, run_case, run_config
from tb_e2e import Run

BLOCKED_LIMIT = 0.10
ITEM_BUFFER_BIT = 14
LEVEL0_SPAN = 31
LOG_SPAN_MAX = 64


class HandshakeCount:
    """Counts the cycles of one valid and ready pair from its first beat to its last."""

    def __init__(self, dut, prefix):
        self.dut = dut
        self.prefix = prefix
        self.valid = getattr(dut, prefix + "valid")
        self.ready = getattr(dut, prefix + "ready")
        self.cycle = 0
        self.first = None
        self.last = None
        self.beats = 0
        self.blocked = 0
        self.blocked_at_last = 0

    async def run(self):
        while True:
            await FallingEdge(self.dut.clk_i)
            await ReadOnly()
            self.cycle += 1
            if not value_of(self.dut.rst_ni) or not value_of(self.valid):
                continue
            if value_of(self.ready):
                self.beats += 1
                self.first = self.cycle if self.first is None else self.first
                self.last = self.cycle
                self.blocked_at_last = self.blocked
            elif self.first is not None:
                self.blocked += 1

    def share(self):
        """Blocked cycles over the cycles from the first beat to the last."""
        return self.blocked_at_last / (self.last - self.first + 1)

    def report(self, log):
        log.info("%s: %d beats in %d cycles, blocked in %d cycles (%.1f%%)", self.prefix,
                 self.beats, self.last - self.first + 1, self.blocked_at_last,
                 100.0 * self.share())


async def far_pace(dut, beams, channels, delay, grains, seed):
    """Run the main path and count how often the far engine and the boxcar input wait."""
    engine = HandshakeCount(dut, "far_to_boxcar_in_")
    boxcar = HandshakeCount(dut, "far_to_boxcar_")
    cocotb.start_soon(engine.run())
    cocotb.start_soon(boxcar.run())
    await run_case(dut, run_config(beams, channels, delay, seed), grains=grains, seed=seed)
    engine.report(dut._log)
    boxcar.report(dut._log)
    assert engine.beats == boxcar.beats, "the buffer lost or added beats"
    assert engine.share() < BLOCKED_LIMIT, \
        f"far engine blocked in {100.0 * engine.share():.1f}% of its cycles"


@cocotb.test()
async def far_pace_1024_channels(dut):
    """Two beams of 1,024 channels at D = 64, the reduced build's size closest to the top size's
    balance, where the boxcar's rows of an item cost about what the far engine's do."""
    await far_pace(dut, 2, 1024, 64, grains=8, seed=21)


async def plant_item_error(dut, clock, beam, grain, row, bits):
    """Wait until the far engine has written the row of a level-0 item into the item buffer,
    then invert bits of its stored word, long before the boxcar reads the item. Return the
    half that holds it."""
    package = nsp_pkg()
    valid = dut.far_to_boxcar_in_valid
    ready = dut.far_to_boxcar_in_ready
    data = dut.far_to_boxcar_in_data
    inside = False
    while True:
        await FallingEdge(clock.clk)
        await ReadOnly()
        if clock.in_reset or not (value_of(valid) and value_of(ready)):
            continue
        beat = package.decode("row_beat_t", value_of(data))
        if beat["is_header"]:
            header = beat["header"]
            inside = (header["beam"], header["grain"], header["level"]) == (beam, grain, 0)
        elif inside and beat["row"] == row:
            half = value_of(dut.u_far_items.write_half_q)
            break
    await FallingEdge(clock.clk)
    ram = find(dut, f"u_far_items.gen_half.gen_half[{half}].gen_part.gen_part[0].u_ram.u_ram")
    WrapperWord(ram, row).flip(bits)
    dut._log.info("bits %s of the item buffer word of beam %d grain %d row %d in half %d "
                  "inverted at cycle %d", bits, beam, grain, row, half, clock.cycle)
    return half


@cocotb.test()
async def item_word_error(dut):
    """Two beams of 64 channels at D = 64. A double-bit error is planted in the item buffer
    word that holds one row of beam 1's level-0 item of grain 2. That row leaves the buffer
    with every sample 0 and count 0, every other row of both beams equals the model, and the
    log holds exactly one entry, uncorrectable in the far engine for beam 1, from the item's
    grain over the 31 grains that the widest window reaches, with the row's address and half
    in the detail."""
    seed = 82
    beam, grain, row = 1, 2, 5
    run = Run(dut, run_config(2, 64, 64, seed), 5, seed)
    await run.bring_up()
    await run.bench.registers.write("LOG_SPAN_MAX", LOG_SPAN_MAX)
    planter = cocotb.start_soon(plant_item_error(dut, run.bench.clock, beam, grain, row,
                                                 [3, 17]))
    results = run.model()
    await run.send()

    # Zero the planted row in the model's rows
    expected = expected_items(results.row_beats)
    target = next(item for item in expected
                  if (item["header"]["beam"], item["header"]["grain"],
                      item["header"]["level"]) == (beam, grain, 0))
    poisoned = next(beat for beat in target["rows"] if beat["row"] == row)
    poisoned["sample"] = [0] * len(poisoned["sample"])
    poisoned["count"] = 0
    await run.bench.watchdog.wait_for(
        lambda: len(run.monitor.items) >= len(expected) and
        run.monitor.items[-1]["rows"] and run.monitor.items[-1]["rows"][-1]["last"],
        f"{len(expected)} row-stream items")
    half = await planter
    problems = compare_rows(expected, run.monitor.items, {0, 1}, dut._log)

    # Check the log
    await close_log(run.bench)
    entries, overflow = await drain_log(run.bench)
    detail = half << 15 | 1 << ITEM_BUFFER_BIT | row
    want = ("ErrUncorrectable", "UnitFar", beam, grain, grain + LEVEL0_SPAN, detail, 1)
    got = [(entry.kind, entry.unit, entry.beam, entry.first, entry.last, entry.detail,
            entry.count) for entry in entries]
    if got != [want] or overflow:
        problems.append(f"log entries {got}, LOG_OVERFLOW {overflow}, expected {[want]}")
    for problem in problems[:20]:
        dut._log.error("%s", problem)
    assert not problems, f"{len(problems)} problems, first: {problems[0]}"
