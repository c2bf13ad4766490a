"""Patrol scrub and host quarantine of one beam at the top level"""

import cocotb

from nspmodel.plan import compute_plan
from nsptb.bench import Bench
from nsptb.bringup import bring_up, wait_applied
from nsptb.monitors import RowStreamMonitor
from nsptb.packets import PacketStream
from nsptb.svpackage import nsp_pkg
from tb_datapath import run_config

BEAMS = 2
CHANNELS = 64
DELAY = 64
PHASE_SEQUENCES = 4
LEVELS = 3
FLUSH_TIMEOUT = 2000
QUIET_CYCLES = 4000
QUIET_LIMIT = 40
QUARANTINED = 1
KEPT = 0

# Patrol scrub while the single-bit errors are found, and in the rest of the run
FAST_SCRUB_INTERVAL = 8
FAST_SCRUB_CYCLES = 2000
SCRUB_INTERVAL = 64

# First RAM of every unit's scrub group, where the walk starts after reset
SCRUB_TARGETS = {
    "UnitIngest": "u_ingest.u_store.gen_half[0].gen_bank[0].u_ram.u_ram",
    "UnitRfi": "u_rfi.gen_state[0].u_state.u_ram",
    "UnitLadder": "u_ladder.u_level1_buffer",
    "UnitNear": "u_near.u_history.gen_bank[0].u_sample_ram.u_ram",
    "UnitFar": "u_far.u_buffers.gen_buffer[0].gen_bank[0].u_ram.u_low.u_ram",
    "UnitCluster": "u_cluster.u_store.gen_bank[0].u_ram.u_ram",
}
MACRO_SCOPES = ("gen_2048x39", "gen_256x256", "gen_64x256", "gen_256x32", "gen_128x64")

# Beam states and commands as the register map gives them
STATE_QUARANTINE = 3
STATE_REJOIN = 4
COMMAND_QUARANTINE = 1
COMMAND_RELEASE = 2


async def settle(bench, monitor):
    """Wait until neither the row stream nor the memory port has moved for QUIET_CYCLES."""
    previous = None
    for _ in range(QUIET_LIMIT):
        now = (len(monitor.beats), memory_bursts(bench, 0), memory_bursts(bench, 1))
        if now == previous:
            bench.log.info("quiet at cycle %d after %d row beats", bench.clock.cycle, now[0])
            return
        previous = now
        bench.watchdog.progress("settle poll")
        await bench.clock.cycles(QUIET_CYCLES)
    raise AssertionError(f"the row stream or the memory port still moves at cycle "
                         f"{bench.clock.cycle}")


def memory_bursts(bench, beam):
    stats = bench.memory.stats[f"beam {beam}"]
    return stats.read_bursts + stats.write_bursts


async def flagged_quarantine(bench, beam):
    registers = bench.registers
    select = beam << registers.const("CounterBeamLsb") \
        | registers.const("CountFlaggedQuar") << registers.const("CounterIndexLsb")
    await registers.write("COUNTER_SELECT", select)
    return await registers.read("COUNTER_DATA")


async def beam_state(bench, beam):
    await bench.registers.write("BEAM_SELECT", beam)
    return await bench.registers.read("BEAM_STATE")


async def command(bench, beam, value):
    await bench.registers.write("BEAM_SELECT", beam)
    await bench.registers.write("BEAM_COMMAND", value)


async def send_phase(bench, monitor, stream, name):
    """Send PHASE_SEQUENCES rounds, let the flush timer release them and wait for quiet.
    Returns the items that the phase put on the row stream."""
    first_item = len(monitor.items)
    packets = stream.ordered(PHASE_SEQUENCES)
    bench.log.info("%s: sending %d packets of sequences %d to %d", name, len(packets),
                   packets[0].sequence, packets[-1].sequence)
    assert await bench.axis.send(packets, stream), "reset cut the packet input short"
    await settle(bench, monitor)
    return monitor.items[first_item:]


def handle(dut, path):
    """Follow a dotted path with indices from the top level."""
    node = dut
    for part in path.split("."):
        name, _, index = part.partition("[")
        node = getattr(node, name)
        if index:
            node = node[int(index.rstrip("]"))]
    return node


def first_word(ram):
    """Word 0 of an nsp_ram_1rw, in its flops or in the first column of its macros."""
    try:
        return ram.gen_flops.mem_q[0]
    except AttributeError:
        column = ram.gen_macro.gen_row[0].gen_column[0]
    for scope in MACRO_SCOPES:
        try:
            return getattr(column, scope).u_macro.mem[0]
        except AttributeError:
            continue
    raise AssertionError(f"no macro model found in {ram._path}")


async def read_log(bench):
    """Pop every error log entry as (kind, unit, beam, detail, count)."""
    registers = bench.registers
    entries = []
    while await registers.read("LOG_LEVEL"):
        first = await registers.read("LOG_WORD0")
        last = await registers.read("LOG_WORD3")
        entries.append((first & 0x1F, first >> 8 & 0xF, first >> 16, last & 0xFFFF, last >> 16))
        await registers.write("LOG_POP", 0)
    return entries


def items_of(items, beam):
    return [item for item in items if item["header"]["beam"] == beam]


@cocotb.test()
async def quarantine_and_release(dut):
    """Quarantine beam 1 through BEAM_COMMAND, then release it, with beam 0 searching, after
    the patrol scrub has found one single-bit error in every unit's scrub group."""
    config = run_config(BEAMS, CHANNELS, DELAY, seed=31)
    plan = compute_plan(config.channels, config.delay, config.top_frequency,
                        config.bottom_frequency)
    bench = Bench(dut, seed=31, cycle_limit=3_000_000)
    monitor = RowStreamMonitor(dut, bench.clock, bench.watchdog)
    bench.start()
    monitor.start()
    await bench.reset()
    await bench.wait_init()

    # Flip one data bit in the first word of every unit's first scrubbed RAM and scrub fast
    for unit, path in SCRUB_TARGETS.items():
        word = first_word(handle(dut, path))
        word.value = int(word.value) ^ 1
        bench.log.info("%s: flipped bit 0 of word 0 in %s", unit, path)
    await bench.registers.write("SCRUB_INTERVAL", FAST_SCRUB_INTERVAL)
    await bench.clock.cycles(FAST_SCRUB_CYCLES)
    await bench.registers.write("SCRUB_INTERVAL", SCRUB_INTERVAL)
    scrubbed = await bench.registers.read("SCRUB_WORDS")
    bench.log.info("%d words scrubbed before bring-up", scrubbed)

    await bring_up(bench, config, plan)
    await bench.registers.write("FLUSH_TIMEOUT", FLUSH_TIMEOUT)
    stream = PacketStream(beams=BEAMS, channels=CHANNELS, span=config.span, seed=31)
    problems = []

    # Search both beams for one phase
    sender = cocotb.start_soon(send_phase(bench, monitor, stream, "search"))
    await wait_applied(bench)
    searched = await sender
    for beam in range(BEAMS):
        count = len(items_of(searched, beam))
        bench.log.info("search phase: beam %d has %d items", beam, count)
        if count != PHASE_SEQUENCES * LEVELS:
            problems.append(f"search phase: beam {beam} has {count} items, "
                            f"expected {PHASE_SEQUENCES * LEVELS}")

    # Quarantine beam 1 and send the next phase
    bursts = [memory_bursts(bench, beam) for beam in range(BEAMS)]
    flagged = await flagged_quarantine(bench, QUARANTINED)
    await command(bench, QUARANTINED, COMMAND_QUARANTINE)
    bench.log.info("quarantine command to beam %d at cycle %d", QUARANTINED, bench.clock.cycle)
    quarantined = await send_phase(bench, monitor, stream, "quarantine")

    state = await beam_state(bench, QUARANTINED)
    bench.log.info("quarantine phase: beam %d state %d", QUARANTINED, state)
    if state != STATE_QUARANTINE:
        problems.append(f"beam {QUARANTINED} state {state} after the command, "
                        f"expected {STATE_QUARANTINE}")

    # Expect one header-only flush item and nothing else of the quarantined beam
    away = items_of(quarantined, QUARANTINED)
    shapes = [(item["header"]["flush"], len(item["rows"])) for item in away]
    bench.log.info("quarantine phase: beam %d items (flush, rows) %s", QUARANTINED, shapes)
    if shapes != [(1, 0)]:
        problems.append(f"beam {QUARANTINED} items (flush, rows) {shapes} while quarantined, "
                        f"expected one header-only flush item")
    kept = len(items_of(quarantined, KEPT))
    if kept != PHASE_SEQUENCES * LEVELS:
        problems.append(f"beam {KEPT} has {kept} items while beam {QUARANTINED} is "
                        f"quarantined, expected {PHASE_SEQUENCES * LEVELS}")

    # Check the memory traffic and the flagged count of the quarantined beam
    moved = [memory_bursts(bench, beam) - bursts[beam] for beam in range(BEAMS)]
    bench.log.info("quarantine phase: memory bursts per beam %s", moved)
    if moved[QUARANTINED] != 0:
        problems.append(f"beam {QUARANTINED} made {moved[QUARANTINED]} memory bursts while "
                        f"quarantined")
    if moved[KEPT] == 0:
        problems.append(f"beam {KEPT} made no memory bursts, so the traffic check tests nothing")
    added = await flagged_quarantine(bench, QUARANTINED) - flagged
    expected = PHASE_SEQUENCES * config.groups * config.span * 32
    bench.log.info("quarantine phase: %d channel-samples flagged (quarantine)", added)
    if added != expected:
        problems.append(f"{added} channel-samples flagged (quarantine), expected {expected}")

    # Release beam 1 and send the last phase
    bursts = [memory_bursts(bench, beam) for beam in range(BEAMS)]
    await command(bench, QUARANTINED, COMMAND_RELEASE)
    bench.log.info("release command to beam %d at cycle %d", QUARANTINED, bench.clock.cycle)
    released = await send_phase(bench, monitor, stream, "rejoin")
    state = await beam_state(bench, QUARANTINED)
    bench.log.info("rejoin phase: beam %d state %d", QUARANTINED, state)
    if state != STATE_REJOIN:
        problems.append(f"beam {QUARANTINED} state {state} after the release, "
                        f"expected {STATE_REJOIN}")

    # Expect the beam's items back, primed at the first grain after the release
    back = items_of(released, QUARANTINED)
    bench.log.info("rejoin phase: beam %d has %d items", QUARANTINED, len(back))
    if len(back) != PHASE_SEQUENCES * LEVELS:
        problems.append(f"beam {QUARANTINED} has {len(back)} items after the release, "
                        f"expected {PHASE_SEQUENCES * LEVELS}")
    if back:
        header = back[0]["header"]
        first_grain = 2 * PHASE_SEQUENCES * config.span // 8
        bench.log.info("rejoin phase: first header %s", header)
        wanted = {"grain": first_grain, "state": STATE_REJOIN, "prime_start": first_grain,
                  "flush": 1}
        seen = {name: header[name] for name in wanted}
        if seen != wanted:
            problems.append(f"first item after the release has {seen}, expected {wanted}")
    moved = memory_bursts(bench, QUARANTINED) - bursts[QUARANTINED]
    bench.log.info("rejoin phase: beam %d made %d memory bursts", QUARANTINED, moved)
    if moved == 0:
        problems.append(f"beam {QUARANTINED} made no memory bursts after the release")

    # Expect one corrected scrub find of every unit, logged with beam 0, RAM 0 and word 0
    package = nsp_pkg()
    kind = package.constants["ErrScrubCorrectable"]
    entries = await read_log(bench)
    for entry in entries:
        bench.log.info("log entry (kind, unit, beam, detail, count) %s", entry)
    found = {(entry[1], entry[2], entry[3]) for entry in entries if entry[0] == kind}
    for unit in SCRUB_TARGETS:
        if (package.constants[unit], 0, 0) not in found:
            problems.append(f"no ErrScrubCorrectable entry of {unit} with beam 0 and detail 0")

    for problem in problems:
        dut._log.error("%s", problem)
    assert not problems, f"{len(problems)} problems, first: {problems[0]}"
