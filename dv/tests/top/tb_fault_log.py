"""Error log at the top level"""

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge

from nsptb.clocking import value_of
from nsptb.invariants import Injected, close_log, compare_rows, drain_log
from nsptb.svpackage import nsp_pkg
from tb_fault_run import HEALTHY, FAULTED, FaultRun, finish_checks, items_of

PKG = nsp_pkg()
MAX_BEAMS = PKG.constants["MaxBeams"]
EPOCH_W = PKG.constants["EpochW"]
STORE_DEPTH = 32 * MAX_BEAMS + 2
CLOSE_BOUND = STORE_DEPTH + 8
GAP_PAIR = 6
CLUSTER_CORRECTABLE_PAIR = 26
COPY_RAM = 8
COPY_MACRO_WORDS = 128
SINGLE_BIT = (3,)
DOUBLE_BIT = (4, 20)
QUIET_CYCLES = 3000
LOG_DEPTH = 64
POPPED = 8
CLOSE_POLL = 16
CLOSE_LIMIT = 20_000

# Release the window soon after the last packet, because a lost tile at its head holds the
# rounds behind it until later packets or the flush timer move the head on
FLUSH_TIMEOUT = 3000


def copy_word(dut, key):
    """The word of the closing scan's copy that holds a key's low 64 code bits."""
    ram = dut.u_ctrl.u_log.u_store.u_copy_ram
    try:
        return ram.gen_flops.mem_q[key]
    except AttributeError:
        row = ram.gen_macro.gen_row[key // COPY_MACRO_WORDS]
        return row.gen_column[0].gen_128x64.u_macro.mem[key % COPY_MACRO_WORDS]


def flip(word, bits):
    before = int(word.value)
    word.value = before ^ sum(1 << bit for bit in bits)


async def wait_items(run, grain):
    """Wait until the items of every beam and level of a grain are on the row stream, then for
    the log to settle."""
    want = run.config.beams * 3

    def done():
        return sum(item["header"]["grain"] == grain for item in run.monitor.items) >= want

    await run.bench.watchdog.wait_for(done, f"the items of grain {grain}")
    await run.bench.clock.cycles(QUIET_CYCLES)
    run.log.info("items of grain %d seen by cycle %d", grain, run.bench.clock.cycle)


async def send_losing(run, sequences, lost_tiles):
    """Send the next rounds without the (beam, group, sequence) tiles in lost_tiles."""
    run.stream.power = run.power()
    packets = run.stream.ordered(sequences)
    kept = []
    for packet in packets:
        if (packet.beam, packet.first_channel // 32, packet.sequence) in lost_tiles:
            packet.faults.append("lost")
        else:
            kept.append(packet)
    run.packets += packets
    run.sent += sequences
    assert await run.bench.axis.send(kept, run.stream), "reset cut the packet input short"
    run.log.info("sequences up to %d sent at cycle %d, %d tiles lost", run.sent - 1,
                 run.bench.clock.cycle, len(packets) - len(kept))


@cocotb.test()
async def copy_word_errors(dut):
    """While beam 1's gap entry is open, flip one bit of its word in the closing scan's copy
    and two bits of an idle key's copy word. Each damaged copy word is logged once as a scrub
    find of RAM 8 with the key as word address, and the gap entry still closes whole."""
    run = FaultRun(dut, seed=71, grains=8, search=False)
    await run.start(registers={"SCRUB_INTERVAL": 0, "FLUSH_TIMEOUT": FLUSH_TIMEOUT})
    gap_grain = 3
    await run.send_until(gap_grain + 2, lose={(FAULTED, gap_grain)})
    await wait_items(run, gap_grain + 1)

    # Damage the copy of the open gap entry and of an idle key
    gap_key = GAP_PAIR * MAX_BEAMS + FAULTED
    idle_key = CLUSTER_CORRECTABLE_PAIR * MAX_BEAMS + MAX_BEAMS - 1
    flip(copy_word(dut, gap_key), SINGLE_BIT)
    flip(copy_word(dut, idle_key), DOUBLE_BIT)
    run.log.info("flipped bit %s of the copy of key %d and bits %s of key %d at cycle %d",
                 SINGLE_BIT, gap_key, DOUBLE_BIT, idle_key, run.bench.clock.cycle)
    await run.bench.clock.cycles(QUIET_CYCLES)

    # Let the retired grain close the gap entry, then compare the log
    await run.send_until(run.grains)
    expected = items_of(run.model())
    items = await run.finish(expected)
    problems = compare_rows(expected, items, {HEALTHY, FAULTED}, run.log)
    await close_log(run.bench)
    injected = [Injected("ErrGap", "UnitIngest", FAULTED, gap_grain, gap_grain, run.config.groups),
                Injected("ErrScrubCorrectable", "UnitCtrl", 0, gap_key, gap_key, 1),
                Injected("ErrScrubUncorrectable", "UnitCtrl", 0, idle_key, idle_key, 1)]
    more, entries = await run.invariants(items, injected)
    problems += more
    for entry in entries:
        if entry.unit == "UnitCtrl" and entry.detail != COPY_RAM:
            problems.append(f"copy word find with detail {entry.detail}, RAM {COPY_RAM} expected")
        if entry.kind == "ErrGap" and (entry.first, entry.last) != (gap_grain, gap_grain):
            problems.append(f"gap entry grains {entry.first} to {entry.last}, expected "
                            f"{gap_grain} alone")
    finish_checks(run, problems)


@cocotb.test()
async def close_with_full_queue(dut):
    """Fill the log queue with 64 gap entries of one grain each, leave a gap entry of beam 0
    open and write LOG_CLOSE. The command stays busy while the queue is full and nothing is
    lost. Once eight entries are popped, the open entry reaches the queue and the command
    completes."""
    run = FaultRun(dut, seed=73, grains=24, search=False)
    await run.start(registers={"SCRUB_INTERVAL": 0, "STALL_GRAINS": 0, "LOG_SPAN_MAX": 1,
                               "FLUSH_TIMEOUT": FLUSH_TIMEOUT})
    await run.send_until(1)

    # Lose 64 tiles, each an entry of its own with a span limit of one grain
    lost = set()
    for sequence in range(1, 23):
        lost |= {(FAULTED, 0, sequence), (FAULTED, 1, sequence), (HEALTHY, 1, sequence)}
    lost = set(sorted(lost, key=lambda tile: (tile[2], tile[0], tile[1]))[:LOG_DEPTH])
    await send_losing(run, 22, lost)
    await wait_items(run, 22)
    registers = run.bench.registers
    level = await registers.read("LOG_LEVEL")
    if level != LOG_DEPTH:
        entries, overflow = await drain_log(run.bench)
        raise AssertionError(f"LOG_LEVEL {level} and LOG_OVERFLOW {overflow} after {len(lost)} "
                             f"single-grain gap entries: {[str(entry) for entry in entries]}")

    # Leave one entry open in the last grain sent
    await registers.write("LOG_SPAN_MAX", 16)
    open_grain = run.sent
    await send_losing(run, 1, {(HEALTHY, 0, open_grain)})
    await wait_items(run, open_grain)
    problems = []
    overflow = await registers.read("LOG_OVERFLOW")
    if overflow:
        problems.append(f"LOG_OVERFLOW {overflow} before LOG_CLOSE")

    # Close with the queue full
    await registers.write("LOG_CLOSE", 1)
    for _ in range(4):
        await run.bench.clock.cycles(4 * 130)
        busy = await registers.read("LOG_CLOSE")
        level = await registers.read("LOG_LEVEL")
        if busy != 1 or level != LOG_DEPTH:
            problems.append(f"with the queue full LOG_CLOSE reads {busy} and LOG_LEVEL {level}")
            break
    run.log.info("LOG_CLOSE held with the queue full at cycle %d", run.bench.clock.cycle)
    popped, _ = await drain_log(run.bench, POPPED)
    start = run.bench.clock.cycle
    while await registers.read("LOG_CLOSE"):
        if run.bench.clock.cycle - start > CLOSE_LIMIT:
            problems.append(f"LOG_CLOSE still busy {CLOSE_LIMIT} cycles after the pops")
            break
        await run.bench.clock.cycles(CLOSE_POLL)
    run.log.info("LOG_CLOSE done %d cycles after the pops", run.bench.clock.cycle - start)
    entries, overflow = await drain_log(run.bench)
    if overflow:
        problems.append(f"LOG_OVERFLOW {overflow} after LOG_CLOSE")

    # Check every single-grain entry of the lost tiles
    single = sorted((entry.beam, entry.detail, entry.first) for entry in popped + entries
                    if entry.first != open_grain and entry.kind == "ErrGap"
                    and entry.first == entry.last and entry.count == 1)
    if single != sorted(lost):
        problems.append(f"{len(single)} single-grain gap entries match none or part of the "
                        f"{len(lost)} lost tiles")
    opened = [entry for entry in entries if entry.beam == HEALTHY and entry.first == open_grain]
    if len(opened) != 1 or opened[0].kind != "ErrGap" or opened[0].count != 1:
        problems.append(f"entries of the open gap at grain {open_grain}: "
                        f"{[str(entry) for entry in opened]}")
    if len(popped) + len(entries) != LOG_DEPTH + 1:
        problems.append(f"{len(popped) + len(entries)} entries in all, expected "
                        f"{LOG_DEPTH + 1}")
    finish_checks(run, problems)


class RetireCounter:
    """Counts the items leaving nsp_cluster and records the cycle of each."""

    def __init__(self, dut, clock):
        self.dut = dut
        self.clock = clock
        self.cycles = []

    def start(self):
        cocotb.start_soon(self._watch())

    async def _watch(self):
        pulse = 1 << EPOCH_W
        while True:
            await RisingEdge(self.clock.clk)
            await ReadOnly()
            value = value_of(self.dut.u_cluster.retire_o)
            if not self.clock.in_reset and value is not None and value & pulse:
                self.cycles.append(self.clock.cycle)


@cocotb.test()
async def closing_bound(dut):
    """Every memory read of beam 0 returns with a corrected bit, so nsp_mem reports an event on
    every read beat of the run, while beam 1's gap entry waits to close. The entry reaches the
    log queue within the store depth plus eight cycles (138 in the reduced build) of the cycle
    in which the item that closes it leaves nsp_cluster. The corrected beats read within one
    bound before the close are reported, and the control unit's own test covers events in
    every cycle."""
    run = FaultRun(dut, seed=75, grains=9, search=False)
    await run.start(registers={"SCRUB_INTERVAL": 0, "LOG_SPAN_MAX": 0xFFFF,
                               "FLUSH_TIMEOUT": FLUSH_TIMEOUT})
    retired = RetireCounter(dut, run.bench.clock)
    retired.start()
    low, high = run.region(HEALTHY)
    flips = run.bench.memory.flip_range(low, high, (0,), 1 << 30, written_only=True)
    gap_grain = 4
    await run.send_until(gap_grain + 1, lose={(FAULTED, gap_grain)})
    await run.bench.clock.cycles(QUIET_CYCLES)
    registers = run.bench.registers
    level = await registers.read("LOG_LEVEL")
    assert level == 0, f"LOG_LEVEL {level} before the closing grain, so an entry closed early"

    # Send the closing grain and poll the queue from the first item of that grain
    await run.send_until(gap_grain + 3)

    def closing_item():
        return next((index for index, item in enumerate(run.monitor.items)
                     if item["header"]["grain"] >= gap_grain + 2), None)

    await run.bench.watchdog.wait_for(lambda: closing_item() is not None,
                                      f"the first item of grain {gap_grain + 2}")
    closing = closing_item()
    await run.bench.watchdog.wait_for(lambda: len(retired.cycles) > closing,
                                      f"item {closing} leaving nsp_cluster")
    retire = retired.cycles[closing]
    previous_start = retire
    while True:
        start = run.bench.clock.cycle
        level = await registers.read("LOG_LEVEL")
        if level:
            break
        previous_start = start
        assert run.bench.clock.cycle - retire < 20 * CLOSE_BOUND, "the gap entry never closed"
    seen = run.bench.clock.cycle
    # Count the corrected read beats from one bound before the closing item to the entry
    events = sum(1 for cycle, _, _ in run.bench.memory.flipped
                 if retire - CLOSE_BOUND <= cycle <= seen)
    run.log.info("item %d left nsp_cluster at cycle %d, the queue showed an entry by cycle %d "
                 "and was empty at cycle %d, %d corrected read beats from cycle %d on", closing,
                 retire, seen, previous_start, events, retire - CLOSE_BOUND)
    problems = []
    if previous_start + 1 > retire + CLOSE_BOUND:
        problems.append(f"the queue was still empty {previous_start - retire} cycles after the "
                        f"closing item left nsp_cluster, bound {CLOSE_BOUND}")
    elif seen > retire + CLOSE_BOUND:
        problems.append(f"the entry arrived between {previous_start - retire + 1} and "
                        f"{seen - retire} cycles after the closing item, so the poll cannot "
                        f"decide the bound of {CLOSE_BOUND}")
    entries, _ = await drain_log(run.bench, 1)
    if not entries or (entries[0].kind, entries[0].beam) != ("ErrGap", FAULTED):
        problems.append(f"first entry {[str(entry) for entry in entries]}, expected beam 1's gap")

    # Finish the run and check the rows against the model
    await run.send_until(run.grains)
    expected = items_of(run.model())
    items = await run.finish(expected)
    problems += compare_rows(expected, items, {HEALTHY, FAULTED}, run.log)
    if len(retired.cycles) != len(items):
        problems.append(f"{len(retired.cycles)} items left nsp_cluster, {len(items)} on the row "
                        f"stream")
    run.log.info("%d corrected read beats of beam 0 in the run", len(run.bench.memory.flipped))
    flips["left"] = 0
    finish_checks(run, problems)
