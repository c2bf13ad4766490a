"""Far engine streaming against a late, slow and stalling memory"""

import dataclasses

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly

from nspmodel import Model
from nspmodel.config import register_values
from nspmodel.packets import build_packet
from nspmodel.plan import compute_plan
from nsptb.bench import MEMORY_RULES, Bench
from nsptb.bringup import (DATA_BASE, commit, epoch_of, frame_packet, load_plan, set_regions,
                           wait_applied, write_enables)
from nsptb.clocking import value_of
from nsptb.counters import read_counter
from nsptb.hazards import HazardMemory
from nsptb.invariants import close_log, compare_rows, drain_log
from nsptb.svpackage import nsp_pkg
from tb_census import (COMMAND_QUARANTINE, COMMAND_RELEASE, FAULTED, HEALTHY, NO_LINKS,
                       RING_POLL_CYCLES, STATE_QUARANTINE, STATE_REJOIN, Census, as_power,
                       command, first_item, garbage_fill, noise_power, ring_share_problems,
                       run_burst, stop_reader)
from tb_datapath import BAND, GRAIN_SAMPLES, expected_items, run_config
from tb_e2e import CYCLE_LIMIT, Run, search_config

CHANNELS = 256
WIDE_CHANNELS = 1024
DELAY = 64
TAGS = 64
LATEST_WRITE_RESPONSE = 4000
BEAT_BYTES = 64
FAR_ID = 0
BOXCAR_ID = 1
WRITE_DELAY = 8000


def hazard_run(dut, beams, grains, seed, channels=CHANNELS, config=None, power=None, **memory):
    """A run whose memory makes writes visible only with their response."""
    config = config or run_config(beams, channels, DELAY, seed)
    bench = Bench(dut, seed=seed, cycle_limit=CYCLE_LIMIT)
    bench.memory = HazardMemory(dut, bench.clock, bench.watchdog, seed=seed + 2,
                                **MEMORY_RULES, **memory)
    run = Run(dut, config, grains, seed, power, bench=bench)
    dut._log.info("%d beams of %d channels, D = %d, %d grains, memory %s", config.beams,
                  config.channels, config.delay, grains, memory)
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
    assert not memory.write_after_write, \
        (f"{len(memory.write_after_write)} search writes were issued while a write of another "
         f"client to the same beat waited for its response, first "
         f"{memory.write_after_write[0]}")


class ClientPorts:
    """Records the memory requests of the far engine and the boxcar at their ports into nsp_mem,
    with their epochs, and the cycle of every write response that each of them receives."""

    def __init__(self, dut, clock):
        self.clock = clock
        self.package = nsp_pkg()
        self.ports = {FAR_ID: (dut.u_far.req_valid_o, dut.u_far.req_ready_i, dut.u_far.req_o,
                               dut.u_far.response_valid_i),
                      BOXCAR_ID: (dut.u_boxcar.mem_req_valid_o, dut.u_boxcar.mem_req_ready_i,
                                  dut.u_boxcar.mem_req_o, dut.u_boxcar.mem_response_valid_i)}
        self.requests = {client: [] for client in self.ports}
        self.responses = {client: [] for client in self.ports}

    def start(self):
        cocotb.start_soon(self._run())

    async def _run(self):
        while True:
            await FallingEdge(self.clock.clk)
            await ReadOnly()
            if self.clock.in_reset:
                continue
            for client, (valid, ready, request, response) in self.ports.items():
                if value_of(valid) and value_of(ready):
                    fields = self.package.decode("mem_request_t", value_of(request))
                    fields["cycle"] = self.clock.cycle
                    self.requests[client].append(fields)
                if value_of(response):
                    self.responses[client].append(self.clock.cycle)

    def last_response(self, client, epoch):
        """Cycle of the response to the client's last write of an epoch, None if it has none
        yet, and the number of such writes. Each client's responses come in its request
        order."""
        writes = [request["epoch"] for request in self.requests[client] if request["write"]]
        numbers = [number for number, written in enumerate(writes) if written == epoch]
        if not numbers or numbers[-1] >= len(self.responses[client]):
            return None, len(numbers)
        return self.responses[client][numbers[-1]], len(numbers)

    def first_request(self, client, epoch):
        return next((request for request in self.requests[client] if request["epoch"] == epoch),
                    None)

    def written_beats(self, client, epoch):
        """Memory beat indexes that the client's write requests of an epoch name."""
        first = DATA_BASE // BEAT_BYTES
        return {first + request["beat_addr"] + beat for request in self.requests[client]
                if request["write"] and request["epoch"] == epoch
                for beat in range(request["beats"])}


def order_problems(ports, old_epoch, new_epoch, log):
    """Every access of either client under the new layout starts after the response to the
    other client's last write under the old layout."""
    problems = []
    for writer, other in ((FAR_ID, BOXCAR_ID), (BOXCAR_ID, FAR_ID)):
        names = {FAR_ID: "far engine", BOXCAR_ID: "boxcar"}
        answered, writes = ports.last_response(writer, old_epoch)
        first = ports.first_request(other, new_epoch)
        if not writes or first is None:
            problems.append(f"no {names[writer]} write of epoch {old_epoch} ({writes}) or no "
                            f"{names[other]} request of epoch {new_epoch}")
            continue
        if answered is None:
            problems.append(f"the last {names[writer]} write of epoch {old_epoch} has no "
                            f"response")
            continue
        log.info("last of %d %s writes of epoch %d answered at cycle %d, first %s %s of epoch "
                 "%d at cycle %d", writes, names[writer], old_epoch, answered, names[other],
                 "write" if first["write"] else "read", new_epoch, first["cycle"])
        if first["cycle"] <= answered:
            problems.append(f"{names[other]} {'write' if first['write'] else 'read'} of beat "
                            f"{first['beat_addr']} under epoch {new_epoch} at cycle "
                            f"{first['cycle']}, before the response at cycle {answered} to the "
                            f"last {names[writer]} write of epoch {old_epoch}")
    return problems


def ownership_problems(ports, memory, new_epoch, log):
    """Once a client's write under the new layout has reached a beat, no write of another ID
    replaces it and every read of the beat finds that client's data."""
    problems = []
    for client in (FAR_ID, BOXCAR_ID):
        beats = ports.written_beats(client, new_epoch)
        start = ports.first_request(client, new_epoch)["cycle"]
        taken = {}
        for beat in beats:
            changes = [(cycle, ident) for cycle, ident in memory.writers[beat] if cycle > start]
            owned = next((cycle for cycle, ident in changes if ident == client), None)
            if owned is None:
                problems.append(f"beat 0x{beat * BEAT_BYTES:x} never took a write of ID {client}")
                continue
            taken[beat] = owned
            problems += [f"beat 0x{beat * BEAT_BYTES:x} took data of ID {ident} at cycle "
                         f"{cycle}, after ID {client} wrote it at cycle {owned}"
                         for cycle, ident in changes if cycle > owned and ident != client]
        reads = [(cycle, beat, owner) for cycle, beat, owner in memory.read_owners
                 if beat in taken and cycle > taken[beat]]
        problems += [f"read of beat 0x{beat * BEAT_BYTES:x} at cycle {cycle} found data of ID "
                     f"{owner}, not of ID {client}" for cycle, beat, owner in reads
                     if owner != client]
        log.info("ID %d wrote %d beats under epoch %d, read back %d times", client, len(beats),
                 new_epoch, len(reads))
    return problems


@cocotb.test()
async def late_write_responses(dut):
    """One beam, so that the same beam and level return every third item, with write
    responses 5,000 to 5,300 cycles late, longer than three items. Each item's history reads
    must wait for the previous item's writes of its beam and level, and no read may meet a
    waiting write."""
    run = hazard_run(dut, beams=1, grains=10, seed=71, latency=300, jitter=300,
                     write_latency=5000)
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
    run = hazard_run(dut, beams=1, grains=4, seed=72, channels=WIDE_CHANNELS, latency=1500,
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

    # Check that no read before a prime start raised an error
    await close_log(run.bench)
    entries, overflow = await drain_log(run.bench)
    if entries or overflow:
        problems.append(f"log entries {[str(entry) for entry in entries]}, LOG_OVERFLOW "
                        f"{overflow}")
    for problem in problems[:20]:
        dut._log.error("%s", problem)
    assert not problems, f"{len(problems)} problems, first: {problems[0]}"
    check_hazards(run)


@cocotb.test()
async def stalling_port(dut):
    """Two beams with every address and write data channel ready in only a third of the
    cycles, reads returned out of order and write responses 400 to 700 cycles late. The far
    engine's write queue and read-ahead run against a port that stalls at every handshake."""
    run = hazard_run(dut, beams=2, grains=8, seed=74, latency=300, jitter=300,
                     write_latency=400, ready_probability=0.35)
    await run.bring_up()
    run.model()
    await run.send()
    await run.check_rows()
    check_hazards(run)


async def bring_up_two_plans(run, new_plan, new_bank, frame_grains):
    """Bring the run up on its plan with the new plan in the other bank and beam regions
    large enough for the larger layout."""
    bench = run.bench
    registers = bench.registers
    bench.start()
    run.monitor.start()
    await bench.reset()
    await bench.wait_init()
    await run.ring.configure()
    bench.memory.add_client("ring", run.ring.base, run.ring.base + run.ring.slots * 64)
    await load_plan(bench, run.plan, run.config.plan_bank)
    await load_plan(bench, new_plan, new_bank)
    for name, value in register_values(run.config).items():
        if not name.startswith("BEAM_ENABLE"):
            await registers.write(name, value)
    await registers.write("FRAME_GRAINS", frame_grains)
    await write_enables(bench, ())
    larger = max(run.plan, new_plan, key=lambda plan: plan.region_beats)
    await set_regions(bench, larger, run.config.beams)
    await commit(bench)
    assert await bench.axis.send([frame_packet()]), "reset cut the frame packet short"
    status = await wait_applied(bench)
    await write_enables(bench, run.config.enabled)
    await commit(bench)
    run.epoch = (epoch_of(bench, status) + 1) % 4


@dataclasses.dataclass
class DelayChange:
    """A run whose commit under traffic changes D and switches the plan bank, with the rows
    of both epochs checked against the models of their configurations."""
    run: Run
    config: object
    new_config: object
    new_plan: object
    new_epoch: int
    switch: int
    problems: list


async def change_delay(dut, seed, grains, commit_after, delay, new_delay, ports=False,
                       **memory):
    """Run two beams of 256 channels at D = delay, commit D = new_delay on plan bank 1 after
    commit_after grains, and compare every row of both epochs with the model of its epoch.
    The commit applies at the next frame boundary, every 4 grains, and the new epoch's beams
    prime there."""
    frame_grains = 4
    new_bank = 1
    config = search_config(2, CHANNELS, delay, seed=seed, cand_threshold=3 * 64, **NO_LINKS)
    new_config = dataclasses.replace(config, delay=new_delay, plan_bank=new_bank)
    new_plan = compute_plan(CHANNELS, new_delay, *BAND)
    power = as_power(noise_power(config, grains, seed))
    run = hazard_run(dut, 2, grains, seed, config=config, power=power, **memory)
    run.ports = ClientPorts(dut, run.bench.clock) if ports else None
    run.ring.poll_cycles = RING_POLL_CYCLES
    await bring_up_two_plans(run, new_plan, new_bank, frame_grains)
    if run.ports is not None:
        run.ports.start()
    run.ring.start()
    await run.send(0, commit_after)
    await run.bench.registers.write("MODE", register_values(new_config)["MODE"])
    await commit(run.bench)
    dut._log.info("D = %d on plan bank %d committed at cycle %d", new_delay, new_bank,
                  run.bench.clock.cycle)
    await run.send(commit_after, grains)

    # Take the switch from the first item of the new epoch
    new_epoch = (run.epoch + 1) % 4
    await run.bench.watchdog.wait_for(
        lambda: any(item["header"]["epoch"] == new_epoch for item in run.monitor.items),
        "the first item of the new epoch")
    switch = min(item["header"]["grain"] for item in run.monitor.items
                 if item["header"]["epoch"] == new_epoch)
    dut._log.info("the new epoch starts at grain %d", switch)
    packets = [build_packet(packet.beam, packet.first_channel, packet.sequence, packet.power)
               for packet in run.packets]
    old = Model(config, plan=run.plan, epoch=run.epoch).run(packets)
    new = Model(new_config, plan=new_plan, epoch=new_epoch, prime_start=switch).run(packets)
    expected = [item for item in expected_items(old.row_beats)
                if item["header"]["grain"] < switch]
    expected += [item for item in expected_items(new.row_beats)
                 if item["header"]["grain"] >= switch]
    await run.bench.watchdog.wait_for(
        lambda: len(run.monitor.items) >= len(expected) and
        run.monitor.items[-1]["rows"] and run.monitor.items[-1]["rows"][-1]["last"],
        f"{len(expected)} row-stream items")
    problems = compare_rows(expected, run.monitor.items, {HEALTHY, FAULTED}, dut._log)
    dut._log.info("rows of both epochs compared at cycle %d", run.bench.clock.cycle)
    return DelayChange(run, config, new_config, new_plan, new_epoch, switch, problems)


@cocotb.test()
async def delay_change_under_traffic(dut):
    """A commit under traffic doubles D and switches the plan bank, so the boxcar area of
    each beam grows over the far history of the old layout. The old epoch's far writes and
    the new epoch's boxcar writes use different write IDs, which the memory may complete in
    either order, and their responses come 1,500 to 3,500 cycles late. Rows of both epochs
    and every hit, each its own candidate, equal the models of the two configurations, and
    no write may meet a waiting write of another client to the same beat."""
    change = await change_delay(dut, seed=75, grains=9, commit_after=5, delay=DELAY,
                                new_delay=2 * DELAY, latency=300, jitter=2000,
                                write_latency=1500)
    run = change.run
    problems = change.problems
    await stop_reader(run)
    await run.settle()

    # Read the ring once more after the latest write response can have come back, because the
    # write index moves only with the response
    await run.bench.clock.cycles(LATEST_WRITE_RESPONSE)
    await run.ring.drain()

    # Compare every hit with the model of its epoch
    beams = range(change.config.beams)
    census = Census(change.config, run.plan, run.epoch, run.packets, dut._log, beams)
    later = Census(change.new_config, change.new_plan, change.new_epoch, run.packets, dut._log,
                   beams, prime_start=change.switch)
    census.split(later, change.switch * GRAIN_SAMPLES)
    dropped = await read_counter(run.bench.registers, "CountCandOverflow")
    problems += census.problems(run.ring.descriptors, dropped, flushed=False)
    for problem in problems[:20]:
        dut._log.error("%s", problem)
    assert not problems, f"{len(problems)} problems, first: {problems[0]}"
    check_hazards(run)


async def check_layout_barrier(dut, change, late_client):
    """Wait until every write of the late client has its response, then check the order of
    the two layouts' accesses, the data that each client's new beats hold and the rows."""
    run = change.run
    ports = run.ports
    await run.bench.watchdog.wait_for(
        lambda: len(ports.responses[late_client]) ==
        sum(request["write"] for request in ports.requests[late_client]),
        "a response to every write of the delayed client")
    await run.bench.clock.cycles(LATEST_WRITE_RESPONSE)
    dut._log.info("every write answered at cycle %d", run.bench.clock.cycle)
    problems = order_problems(ports, run.epoch, change.new_epoch, dut._log)
    problems += ownership_problems(ports, run.bench.memory, change.new_epoch, dut._log)
    problems += change.problems
    for line in run.bench.memory.hazard_report():
        dut._log.info("memory %s", line)
    for problem in problems[:20]:
        dut._log.error("%s", problem)
    assert not problems, f"{len(problems)} problems, first: {problems[0]}"
    check_hazards(run)


@cocotb.test()
async def delay_doubling_barrier(dut):
    """A commit under traffic doubles D, so the boxcar area of each beam grows over the far
    history of the old layout, while the far engine's write responses come 8,000 cycles
    later than the boxcar's, far longer than an item. No access of either client under the
    new layout may start before the response to the other client's last write under the
    old layout, no beat that a client has written under the new layout may take the other
    client's data, and rows of both epochs equal the models."""
    change = await change_delay(dut, seed=77, grains=10, commit_after=5, delay=DELAY,
                                new_delay=2 * DELAY, ports=True, latency=300, jitter=300,
                                write_latency=300, write_delays={FAR_ID: WRITE_DELAY})
    await check_layout_barrier(dut, change, FAR_ID)


@cocotb.test()
async def delay_halving_barrier(dut):
    """A commit under traffic halves D, so the far history of the new layout lies over the
    boxcar area of the old one, while the boxcar's write responses come 8,000 cycles later
    than the far engine's. The far engine runs up to two items ahead of the boxcar, so
    without a barrier its first writes under the new layout meet the boxcar's last writes
    under the old one. The same order, data and row checks as the doubling case apply."""
    change = await change_delay(dut, seed=78, grains=8, commit_after=2, delay=2 * DELAY,
                                new_delay=DELAY, ports=True, latency=300, jitter=300,
                                write_latency=300, write_delays={BOXCAR_ID: WRITE_DELAY})
    await check_layout_barrier(dut, change, BOXCAR_ID)


@cocotb.test()
async def ring_burst_over_far_history(dut):
    """A broadband burst fills the candidate queue on two beams of 256 channels while the far
    engine writes and reads its history, with write responses 600 to 900 cycles late. The
    ring's responses (ID 2) arrive among the far engine's (ID 0), and only the far engine's
    may count toward its read barrier. Rows against the model, the hazard checks, one ring
    write in every 256 cycles at most, and written plus dropped candidates within the
    model's."""
    seed = 76
    grains = 8
    config = search_config(2, CHANNELS, DELAY, seed=seed, cand_threshold=5 * 64, **NO_LINKS)
    sigma_units = noise_power(config, grains, seed)
    for start in range(16, grains * GRAIN_SAMPLES - 4, 4):
        sigma_units[:, :96, start:start + 2] += 6.0
    run = hazard_run(dut, 2, grains, seed, config=config, power=as_power(sigma_units),
                     latency=300, jitter=300, write_latency=600)
    census = await run_burst(run, dut._log)
    await run.bench.clock.cycles(LATEST_WRITE_RESPONSE)
    await run.ring.drain()

    # Check the ring's share and the candidates
    dropped = await read_counter(run.bench.registers, "CountCandOverflow")
    problems = [] if dropped else ["no candidate was dropped, so the queue never filled"]
    problems += census.problems(run.ring.descriptors, dropped)
    problems += ring_share_problems(run.bench.memory, dut._log)
    for problem in problems[:20]:
        dut._log.error("%s", problem)
    assert not problems, f"{len(problems)} problems, first: {problems[0]}"
    check_hazards(run)
