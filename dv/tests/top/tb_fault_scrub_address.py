"""Scrub finds by word address and RAM number"""

import cocotb

from nsptb.bench import Bench
from nsptb.invariants import drain_log

MACRO_SCOPES = ("gen_2048x39", "gen_256x256", "gen_64x256", "gen_256x32", "gen_128x64")
DEEP_WORDS = 2048
DEEP_OFFSET = 5
SPAN_WORD = 3
SINGLE_BIT = (2,)
NEAR_RAM = 0
SPAN_BUFFER_RAM = 32
SCRUB_INTERVAL = 1
FIND_LIMIT = 400_000
POLL = 2000


def is_ram(scope):
    return hasattr(scope, "gen_macro") or hasattr(scope, "gen_flops")


def ram_below(scope):
    """The RAM wrapper at or below a scope, following u_ram instances."""
    while not is_ram(scope):
        scope = scope.u_ram
    return scope


def rams_below(scope, depth=4, path=""):
    """(path, RAM wrapper) of every nsp_ram_1rw within depth scopes below a scope."""
    found = []
    for child in scope:
        name = child._name
        if not hasattr(child, "_sub_handles") or name.startswith(("gen_macro", "gen_flops")):
            continue
        here = f"{path}.{name}" if path else name
        if is_ram(child):
            found.append((here, child))
        elif depth > 1:
            found += rams_below(child, depth - 1, here)
    return found


def span_buffer(dut, index):
    """nsp_rfi's span buffer RAM of the given index, found by name below the unit."""
    rams = rams_below(dut.u_rfi)
    spans = sorted((path, ram) for path, ram in rams if path.startswith("gen_buffer"))
    assert len(spans) > index, f"span buffers below u_rfi among {[path for path, _ in rams]}"
    return spans[index]


def macro_word(ram, address):
    """(depth, handle) of one word's first column in an nsp_ram_1rw wrapper."""
    if hasattr(ram, "gen_flops"):
        words = ram.gen_flops.mem_q
        return len(words), words[address]
    rows = ram.gen_macro.gen_row
    for scope in MACRO_SCOPES:
        column = rows[0].gen_column[0]
        if hasattr(column, scope):
            depth = len(getattr(column, scope).u_macro.mem)
            row = rows[address // depth].gen_column[0]
            return depth * len(rows), getattr(row, scope).u_macro.mem[address % depth]
    raise AssertionError(f"no macro model found in {ram._path}")


def flip(word, bits):
    before = int(word.value)
    word.value = before ^ sum(1 << bit for bit in bits)
    return before


@cocotb.test()
async def scrub_word_address_and_ram(dut):
    """Plant a single-bit error past word 2,048 of the near engine's first history RAM and one
    in nsp_rfi's span buffer 0 of an idle block. The scrub logs each once, with the whole word
    address as the entry's grains and the RAM number (0, and 32 for the span buffer) as its
    detail, and writes the corrected words back."""
    bench = Bench(dut, seed=81, idle_limit=FIND_LIMIT)
    bench.start()
    await bench.reset()
    await bench.wait_init()
    await bench.registers.write("SCRUB_INTERVAL", 0)

    # Plant both errors while the scrub is stopped
    near = ram_below(dut.u_near.u_history.gen_bank[0].u_sample_ram)
    deep_address = DEEP_WORDS + DEEP_OFFSET
    depth, deep = macro_word(near, deep_address)
    assert depth > DEEP_WORDS, f"near history RAM 0 holds {depth} words, not more than 2,048"
    name, buffer = span_buffer(dut, 0)
    _, shallow = macro_word(buffer, SPAN_WORD)
    deep_good = flip(deep, SINGLE_BIT)
    shallow_good = flip(shallow, SINGLE_BIT)
    dut._log.info("planted bit %s in word %d of the %d-word near RAM %d and in word %d of %s",
                  SINGLE_BIT, deep_address, depth, NEAR_RAM, SPAN_WORD, name)

    # Scrub until both finds are queued
    await bench.registers.write("SCRUB_INTERVAL", SCRUB_INTERVAL)
    start = bench.clock.cycle
    while await bench.registers.read("LOG_LEVEL") < 2:
        assert bench.clock.cycle - start < FIND_LIMIT, \
            f"fewer than two scrub finds after {FIND_LIMIT} cycles"
        bench.watchdog.progress("scrub poll")
        await bench.clock.cycles(POLL)
    await bench.registers.write("SCRUB_INTERVAL", 0)
    words = await bench.registers.read("SCRUB_WORDS")
    dut._log.info("both finds queued by cycle %d, SCRUB_WORDS %d", bench.clock.cycle, words)

    entries, overflow = await drain_log(bench)
    found = sorted((entry.kind, entry.unit, entry.beam, entry.first, entry.last, entry.count,
                    entry.detail) for entry in entries)
    want = sorted([("ErrScrubCorrectable", "UnitNear", 0, deep_address, deep_address, 1,
                    NEAR_RAM),
                   ("ErrScrubCorrectable", "UnitRfi", 0, SPAN_WORD, SPAN_WORD, 1,
                    SPAN_BUFFER_RAM)])
    problems = []
    if found != want:
        problems.append(f"log {found}, expected {want}")
    if overflow:
        problems.append(f"LOG_OVERFLOW {overflow}")
    if int(deep.value) != deep_good or int(shallow.value) != shallow_good:
        problems.append("a planted word was not written back corrected")
    for problem in problems:
        dut._log.error("%s", problem)
    assert not problems, f"{len(problems)} problems, first: {problems[0]}"
