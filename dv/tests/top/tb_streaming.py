"""Far engine streaming against late write responses and a full tag pool"""

import cocotb

from nspmodel import Model
from nspmodel.packets import build_packet
from nsptb.bench import MEMORY_RULES, Bench
from nsptb.hazards import HazardMemory
from nsptb.invariants import close_log, compare_rows, drain_log
from tb_census import (COMMAND_QUARANTINE, COMMAND_RELEASE, FAULTED, HEALTHY, STATE_QUARANTINE,
                       STATE_REJOIN, command, first_item, garbage_fill)
from tb_datapath import expected_items, run_config
from tb_e2e import CYCLE_LIMIT, Run

CHANNELS = 256
WIDE_CHANNELS = 1024
DELAY = 64
TAGS = 64


def hazard_run(dut, beams, grains, seed, channels=CHANNELS, **memory):
    """A run whose memory makes writes visible only with their response."""
    config = run_config(beams, channels, DELAY, seed)
    bench = Bench(dut, seed=seed, cycle_limit=CYCLE_LIMIT)
    bench.memory = HazardMemory(dut, bench.clock, bench.watchdog, seed=seed + 2,
                                **MEMORY_RULES, **memory)
    run = Run(dut, config, grains, seed, bench=bench)
    dut._log.info("%d beams of %d channels, D = %d, %d grains, memory %s", beams, channels,
                  DELAY, grains, memory)
    return run


def check_hazards(run):
    memory = run.bench.memory
    for line in memory.hazard_report():
        run.dut._log.info("memory %s", line)
    assert not memory.read_after_write, \
        (f"{len(memory.read_after_write)} search reads were issued while a write to the same "
         f"beat waited for its response, first {memory.read_after_write[0]}")
    assert not memory.write_after_read, \
        (f"{len(memory.write_after_read)} search writes were issued while a read of the same "
         f"beat waited for its data, first {memory.write_after_read[0]}")


@cocotb.test()
async def late_write_responses(dut):
    """One beam, so that the same beam and level return every third item, with write
    responses 1,500 to 1,800 cycles late. Each item's history reads must wait for the
    previous item's writes of its beam and level, and no read may meet a waiting write."""
    run = hazard_run(dut, beams=1, grains=14, seed=71, latency=300, jitter=300,
                     write_latency=1500)
    await run.bring_up()
    run.model()
    await run.send()
    await run.check_rows()
    check_hazards(run)


@cocotb.test()
async def full_tag_pool(dut):
    """One beam of 1,024 channels, whose four far stages read enough history per item to use
    every read tag while reads take 1,500 to 3,000 cycles and return out of order, and the far
    engine and the boxcar read ahead across items."""
    run = hazard_run(dut, beams=1, grains=5, seed=72, channels=WIDE_CHANNELS, latency=1500,
                     jitter=1500, write_latency=200)
    await run.bring_up()
    run.model()
    await run.send()
    await run.check_rows()
    check_hazards(run)
    most = run.bench.memory.max_outstanding_reads
    dut._log.info("most reads outstanding %d of %d tags", most, TAGS)
    assert most == TAGS, f"at most {most} reads were outstanding, so the tag pool never filled"


def leaving(header):
    return header["flush"] and header["state"] == STATE_QUARANTINE


def rejoining(header):
    return header["state"] == STATE_REJOIN


@cocotb.test()
async def rejoin_reads_ahead(dut):
    """Two beams with random power-up contents in external memory, write responses 600 to
    900 cycles late and beam 1 quarantined and released by the host while its items run. The
    far engine reads the history of the next item while the current one runs, so the reads
    of beam 1's first item after the rejoin go out behind beam 0's item. Every read of
    history before a prime start must be taken as empty and raise no error, and both beams'
    rows equal the model."""
    seed = 73
    grains = 12
    run = hazard_run(dut, beams=2, grains=grains, seed=seed, latency=300, jitter=300,
                     write_latency=600, fill=garbage_fill(seed))
    await run.bring_up()
    await run.send(0, 5)
    await run.wait_grain(FAULTED, 2)
    await command(run.bench, FAULTED, COMMAND_QUARANTINE)
    dut._log.info("quarantine command at cycle %d", run.bench.clock.cycle)
    await run.send(5, 8)
    await run.bench.watchdog.wait_for(lambda: first_item(run, FAULTED, leaving) is not None,
                                      "the flush item of beam 1")
    await command(run.bench, FAULTED, COMMAND_RELEASE)
    dut._log.info("release command at cycle %d", run.bench.clock.cycle)
    await run.send(8, grains)
    await run.bench.watchdog.wait_for(lambda: first_item(run, FAULTED, rejoining) is not None,
                                      "the first item of beam 1 in REJOIN")
    leave = first_item(run, FAULTED, leaving)["grain"]
    rejoin = first_item(run, FAULTED, rejoining)["prime_start"]
    dut._log.info("beam 1 left at grain %d and rejoined at grain %d", leave, rejoin)

    # Compare each beam's rows with its model
    packets = [build_packet(packet.beam, packet.first_channel, packet.sequence, packet.power)
               for packet in run.packets]
    clean = Model(run.config, plan=run.plan, epoch=run.epoch).run(packets)
    faulted = Model(run.config, plan=run.plan, epoch=run.epoch,
                    state_changes={leave: {FAULTED: "quarantine"},
                                   rejoin: {FAULTED: "rejoin"}}).run(packets)
    expected = expected_items(faulted.row_beats)
    await run.bench.watchdog.wait_for(
        lambda: len(run.monitor.items) >= len(expected) and
        run.monitor.items[-1]["rows"] and run.monitor.items[-1]["rows"][-1]["last"],
        f"{len(expected)} row-stream items")
    await run.bench.clock.cycles(2000)
    problems = compare_rows(expected_items(clean.row_beats), run.monitor.items, {HEALTHY},
                            dut._log)
    problems += compare_rows(expected, run.monitor.items, {FAULTED}, dut._log)
    for line in run.bench.memory.report():
        dut._log.info("memory %s", line)

    # Nothing read before a prime start is an error
    await close_log(run.bench)
    entries, overflow = await drain_log(run.bench)
    if entries or overflow:
        problems.append(f"log entries {[str(entry) for entry in entries]}, LOG_OVERFLOW "
                        f"{overflow}")
    for problem in problems[:20]:
        dut._log.error("%s", problem)
    assert not problems, f"{len(problems)} problems, first: {problems[0]}"
    check_hazards(run)
