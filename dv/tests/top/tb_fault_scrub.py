"""Patrol scrub at the top level"""

import cocotb

from nspmodel.plan import compute_plan
from nsptb.bench import Bench
from nsptb.bringup import bring_up, load_plan
from nsptb.invariants import Injected, check_log, drain_log
from nsptb.monitors import RowStreamMonitor
from nsptb.packets import PacketStream
from nsptb.ramfault import MacroWord, find
from tb_datapath import BAND, run_config

CHANNELS = 64
DELAY = 64
SPARE_BANK = 1
SCRUB_INTERVAL = 1
PASSES = 2
GRAINS = 12
CLOSE_CYCLES = 2000

# Plan bank 1 is idle while the run uses bank 0. Its first 256 entries sit in word e of the
# row-0 macros, and column 0 of half 0 holds the low data bits of the entry's first codeword.
PLAN_MACRO = ("u_ctrl.u_plan.gen_bank.gen_bank[1].gen_half.gen_half[0].u_ram.u_ram.gen_macro."
              "gen_row.gen_row[0].gen_column.gen_column[0].gen_256x32.u_macro")
SINGLE_ENTRY = 5
DOUBLE_ENTRY = 9
SINGLE_BIT = (3,)
DOUBLE_BITS = (3, 4)


# A scrub find gives the word address as its grain and the RAM number as its detail. Plan bank b
# half h is RAM 2b + h of the control unit.
PLAN_RAM = 2 * SPARE_BANK


@cocotb.test()
async def scrub_repairs_and_reports(dut):
    """A single-bit error planted in an idle plan-bank word is corrected by the scrub alone and
    logged once. A double-bit error is logged once per scrub pass that reads it."""
    bench = Bench(dut, seed=51, idle_limit=100_000)
    monitor = RowStreamMonitor(dut, bench.clock)
    bench.start()
    monitor.start()
    await bench.reset()
    await bench.wait_init()
    await bench.registers.write("SCRUB_INTERVAL", 0)
    config = run_config(1, CHANNELS, DELAY, seed=51)
    plan = compute_plan(CHANNELS, DELAY, *BAND)
    await load_plan(bench, plan, SPARE_BANK)

    # Plant both errors while the scrub is stopped
    macro = find(dut, PLAN_MACRO)
    single = MacroWord(macro, SINGLE_ENTRY)
    double = MacroWord(macro, DOUBLE_ENTRY)
    single_good = single.flip(SINGLE_BIT)
    double_good = double.flip(DOUBLE_BITS)
    single.start_counting(bench.clock)
    double.start_counting(bench.clock)
    dut._log.info("planted bit %s in entry %d and bits %s in entry %d of plan bank %d",
                  SINGLE_BIT, SINGLE_ENTRY, DOUBLE_BITS, DOUBLE_ENTRY, SPARE_BANK)

    # Let the scrub find the single-bit error and write it back
    await bench.registers.write("SCRUB_INTERVAL", SCRUB_INTERVAL)
    await bench.watchdog.wait_for(lambda: single.reads >= 1, "a scrub read of the planted word")
    dut._log.info("scrub read entry %d at cycle %d", SINGLE_ENTRY, bench.clock.cycle)
    await bench.watchdog.wait_for(lambda: single.value() == single_good,
                                  "the corrected word written back")
    dut._log.info("entry %d corrected in the macro at cycle %d, %d reads of it", SINGLE_ENTRY,
                  bench.clock.cycle, single.reads)

    # Count the passes over the double-bit word, then repair it by hand
    await bench.watchdog.wait_for(lambda: double.reads >= PASSES, f"{PASSES} scrub passes")
    await bench.clock.cycles(1)
    double.flip(DOUBLE_BITS)
    passes = double.reads
    await bench.clock.cycles(1)
    problems = []
    for cycle, kind, value, written in double.history:
        dut._log.info("entry %d: %s at cycle %d, word 0x%08x%s", DOUBLE_ENTRY, kind, cycle, value,
                      f", writes 0x{written:08x}" if written is not None else "")
    if double.value() != double_good:
        problems.append(f"entry {DOUBLE_ENTRY} holds 0x{double.value():08x} after the planted bits "
                        f"were flipped back, 0x{double_good:08x} was written, so the scrub wrote "
                        f"the uncorrectable word")
    await bench.registers.write("SCRUB_INTERVAL", 0)
    words = await bench.registers.read("SCRUB_WORDS")
    dut._log.info("%d passes read entry %d, SCRUB_WORDS %d at cycle %d", passes, DOUBLE_ENTRY,
                  words, bench.clock.cycle)
    if single.value() != single_good:
        problems.append(f"entry {SINGLE_ENTRY} changed again after its correction")

    # Run grains until their items have left the search, so the retired grain closes the
    # open log entries
    await bring_up(bench, config, plan)
    stream = PacketStream(beams=1, channels=CHANNELS, span=config.span, seed=51)
    assert await bench.axis.send(stream.ordered(GRAINS), stream), "reset cut the input short"
    await bench.watchdog.wait_for(lambda: any(item["header"]["grain"] == GRAINS - 1
                                              and item["header"]["level"] == 2
                                              for item in monitor.items),
                                  f"the items of grain {GRAINS - 1}")
    await bench.clock.cycles(CLOSE_CYCLES)
    entries, overflow = await drain_log(bench)
    injected = [Injected("ErrScrubCorrectable", "UnitCtrl", 0, SINGLE_ENTRY, SINGLE_ENTRY, 1),
                Injected("ErrScrubUncorrectable", "UnitCtrl", 0, DOUBLE_ENTRY, DOUBLE_ENTRY,
                         passes)]
    problems += check_log(entries, overflow, injected, dut._log, coalesced=False)
    for entry in (entry for entry in entries if entry.unit == "UnitCtrl"):
        if entry.kind in ("ErrScrubCorrectable", "ErrScrubUncorrectable") \
                and (entry.detail, entry.count) != (PLAN_RAM, 1):
            problems.append(f"scrub find entry with detail {entry.detail} and count "
                            f"{entry.count}, expected RAM {PLAN_RAM} and one find per entry")
    for problem in problems:
        dut._log.error("%s", problem)
    assert not problems, f"{len(problems)} problems, first: {problems[0]}"
