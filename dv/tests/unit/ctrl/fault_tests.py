"""Beam states, fault reactions, the coalescing error log and the patrol scrub of nsp_ctrl."""

import random

import cocotb
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly

from ctrl_bench import (
    BEAM_W, IRQ_LOG_NOT_EMPTY, IRQ_LOG_OVERFLOW, IRQ_QUARANTINE, LOG_DEPTH, LOOKUP_LATENCY,
    MAX_BEAMS, value,
)
from ctrl_tests import Harness, write_entry
from fault_model import (
    COMMAND_QUARANTINE, COMMAND_RELEASE, ERR_CORRECTABLE, ERR_READ_RESPONSE, ERR_REGION,
    ERR_SCRUB_CORRECTABLE, ERR_SCRUB_UNCORRECTABLE, ERR_SEQ_JUMP, ERR_STALL, ERR_UNCORRECTABLE,
    ERR_WRITE_RESPONSE, EVENT_SPAN_MAX, FOLLOW_GRAINS, LOG_BEAM_PAIRS, LOG_PLAIN_PAIRS, MASK32,
    OFF, PRIME, QUARANTINE, REJOIN, RUN, UNIT_CTRL, BeamModel, LogModel, far_span, log_key,
)

NUM_SCRUB_GROUPS = 7
NUM_SCRUB_TARGETS = NUM_SCRUB_GROUPS + 3
STORE_DEPTH = len(LOG_BEAM_PAIRS) * MAX_BEAMS + len(LOG_PLAIN_PAIRS)
RAM_MASK, RAM_STORE, RAM_COPY = 4, 7, 8
UNIT_INGEST, UNIT_FAR, UNIT_MEM, UNIT_BOXCAR = 0, 4, 5, 6
STATE_NAMES = {OFF: "OFF", PRIME: "PRIME", RUN: "RUN", QUARANTINE: "QUARANTINE",
               REJOIN: "REJOIN"}


def pack_event(kind, unit, beam, grain, detail):
    detail_w, grain_w = 16, 32
    return ((((kind << 4 | unit) << BEAM_W | beam) << grain_w | (grain & MASK32)) << detail_w
            | detail)


def pack_span(beam, grain, missing, complete):
    return (1 << (BEAM_W + 34)) | (beam << 34) | ((grain & MASK32) << 2) | (missing << 1) \
        | complete


class FaultHarness(Harness):
    """Harness with event, span and command drivers and a log reader."""

    async def events(self, events):
        """Offer events back to back, one a cycle while the port is ready.

        Each event is (kind, unit, beam, grain, detail) with an optional span.
        """
        dut = self.dut
        for event in events:
            kind, unit, beam, grain, detail = event[:5]
            span = event[5] if len(event) > 5 else 0
            await FallingEdge(dut.clk_i)
            dut.error_i.value = pack_event(kind, unit, beam, grain, detail)
            dut.error_span_i.value = span
            dut.error_valid_i.value = 1
            for _ in range(1000):
                await ReadOnly()
                if value(dut.error_ready_o):
                    break
                await FallingEdge(dut.clk_i)
            else:
                raise AssertionError("error port never ready")
        await FallingEdge(dut.clk_i)
        dut.error_valid_i.value = 0

    async def span(self, beam, grain, missing, complete):
        dut = self.dut
        await FallingEdge(dut.clk_i)
        dut.span_report_i.value = pack_span(beam, grain, int(missing), int(complete))
        await FallingEdge(dut.clk_i)
        dut.span_report_i.value = 0

    async def command(self, command, beam):
        await self.apb.reg_write("BEAM_SELECT", beam)
        await self.apb.reg_write("BEAM_COMMAND", command)

    async def query_burst(self, beam, grains):
        """Look one beam up through the ingest port once a cycle; return the replies."""
        dut = self.dut
        replies = []
        for cycle in range(len(grains) + LOOKUP_LATENCY):
            await FallingEdge(dut.clk_i)
            if cycle >= LOOKUP_LATENCY:
                reply = value(dut.beam_reply_o)
                assert reply >> 35, f"no beam reply {cycle} cycles into the burst"
                replies.append(((reply >> 32) & 0x7, reply & MASK32))
            dut.beam_query_i.value = ((1 << 34) | (beam << 32) | grains[cycle]
                                      if cycle < len(grains) else 0)
        return replies

    async def set_grain(self, grain):
        await FallingEdge(self.dut.clk_i)
        self.grain = grain
        self.dut.grain_i.value = grain

    async def retire_grain(self, grain, settle=2 * STORE_DEPTH + 16):
        """Retire an item of the grain from the cluster while another item stays in flight, so
        that the retired grain is exactly the item's, and let the scan visit every entry."""
        dut = self.dut
        epoch = value(dut.epoch_o)
        if not any(self.inflight):
            await self.issue(epoch)
        await FallingEdge(dut.clk_i)
        dut.issue_i.value = 4 | epoch
        dut.retire_i.value = 4 | epoch
        await FallingEdge(dut.clk_i)
        dut.issue_i.value = 0
        dut.retire_i.value = 0
        dut.retire_grain_i.value = grain & MASK32
        await ClockCycles(dut.clk_i, settle)

    async def read_log(self, limit=10_000):
        """Pop every queued entry; return them as dictionaries in queue order."""
        apb = self.apb
        entries = []
        for _ in range(limit):
            if not await apb.reg_read("LOG_LEVEL"):
                return entries
            word0 = await apb.reg_read("LOG_WORD0")
            first = await apb.reg_read("LOG_WORD1")
            last = await apb.reg_read("LOG_WORD2")
            word3 = await apb.reg_read("LOG_WORD3")
            await apb.reg_write("LOG_POP", 0)
            entries.append({"key": (word0 & 0x1F, (word0 >> 8) & 0xF, word0 >> 16),
                            "first": first, "last": last, "count": word3 >> 16,
                            "detail": word3 & 0xFFFF})
        raise AssertionError("log never emptied")


def group(entries):
    groups = {}
    for entry in entries:
        groups.setdefault(entry["key"], []).append(entry)
    return groups


def compare_logs(dut, got, model):
    """Every key's entries must match the model in order. The order between keys is free."""
    want = model.by_key()
    got_groups = group(got)
    assert set(got_groups) == set(want), \
        f"keys {sorted(got_groups)} differ from the model's {sorted(want)}"
    for key, entries in want.items():
        assert got_groups[key] == entries, \
            f"key {key}: log {got_groups[key]}, model {entries}"
    dut._log.info("log matches the model: %d entries over %d keys", len(got), len(want))


async def setup(dut):
    harness = FaultHarness(dut)
    await harness.start()
    await harness.apb.reg_write("IRQ_STATUS", 0x7F)

    # Give bank 0 the final entry of D = 64 and bank 1 that of D = 128 with 64 channels
    for bank, delay in ((0, 64), (1, 128)):
        await write_entry(harness.apb, bank, 62,
                          (delay - 1) << 16 | (delay // 2) << 29 | (delay // 2) << 42)
    return harness


async def configure(harness, model, enable, grain, delay_log2=6):
    """Enable beams with four beams configured and D = 2^delay_log2, applied at `grain`."""
    apb = harness.apb
    await apb.reg_write("MODE", 2 | (6 << 4) | (delay_log2 << 8) | (delay_log2 - 6) << 16)
    await apb.reg_write("BEAM_ENABLE0", enable)
    await apb.reg_write("STALL_GRAINS", model.stall_grains)
    await apb.reg_write("QUAR_GRAINS", model.quar_grains)
    await apb.reg_write("ERR_LIMIT", model.err_limit)
    shape = model.delay_log2 != delay_log2 or not any(model.enabled)
    model.delay_log2 = delay_log2
    await harness.commit(grain, load_plan=False)
    model.frame_tick()
    model.commit(enable, 2, shape, grain)
    await harness.set_grain(grain)


async def check_beams(harness, model, grain, host_beam=None):
    """Look every beam up through the ingest port and one through the host registers."""
    for beam in range(MAX_BEAMS):
        want = model.lookup(beam, grain)
        got = await harness.query(beam, grain)
        assert got == want, (f"beam {beam} grain {grain}: {STATE_NAMES.get(got[0])} {got[1]}, "
                             f"model {STATE_NAMES[want[0]]} {want[1]}")
    if host_beam is not None:
        await harness.set_grain(grain)
        await harness.apb.reg_write("BEAM_SELECT", host_beam)
        want = model.lookup(host_beam, grain, ingest=False)
        state = await harness.apb.reg_read("BEAM_STATE")
        start = await harness.apb.reg_read("BEAM_PRIME_START")
        assert (state, start) == want, \
            f"host beam {host_beam}: {state} {start}, model {want}"


async def check_quarantine_irq(harness, model, seen):
    """The QUARANTINE status bit is set exactly when a beam entered quarantine."""
    apb = harness.apb
    status = await apb.reg_read("IRQ_STATUS")
    entered = model.entered > seen
    assert bool(status >> IRQ_QUARANTINE & 1) == entered, \
        f"QUARANTINE status {status >> IRQ_QUARANTINE & 1}, model entries {seen} -> {model.entered}"
    if entered:
        await apb.reg_write("IRQ_STATUS", 1 << IRQ_QUARANTINE)
    return model.entered


@cocotb.test()
async def beam_states_random(dut):
    """Random spans, errors, commands, commits and jumps against the beam state model."""
    harness = await setup(dut)
    model = BeamModel(MAX_BEAMS)
    model.stall_grains, model.quar_grains, model.err_limit = 3, 5, 2
    grain = 100
    await configure(harness, model, 0b1111, grain)
    seen = 0
    log = LogModel(span_max=0xFFFF)
    await harness.apb.reg_write("LOG_SPAN_MAX", 0xFFFF)
    counted_kinds = [ERR_UNCORRECTABLE, ERR_READ_RESPONSE, ERR_CORRECTABLE]
    stalls = []

    for round_index in range(120):
        # One round of spans in beam order, each looked up first and reported after
        for beam in range(MAX_BEAMS):
            want = model.lookup(beam, grain)
            got = await harness.query(beam, grain)
            assert got == want, (f"round {round_index} beam {beam} grain {grain}: "
                                 f"{STATE_NAMES.get(got[0])} {got[1]}, model "
                                 f"{STATE_NAMES[want[0]]} {want[1]}")
            roll = random.random()
            missing = roll < 0.35
            complete = roll > 0.5
            await harness.span(beam, grain, missing, complete)
            model.span(beam, grain, missing, complete)

        # A burst of events back to back, often on one beam
        if random.random() < 0.5:
            beams = random.sample(range(MAX_BEAMS), 2)
            burst = []
            for _ in range(random.randint(1, 6)):
                kind = random.choice(counted_kinds * 3 + [ERR_WRITE_RESPONSE, ERR_REGION])
                unit = random.choice([UNIT_MEM, UNIT_CTRL])
                burst.append((kind, unit, random.choice(beams), grain, random.getrandbits(15) << 1))
            await harness.events(burst)
            for kind, unit, beam, *_ in burst:
                model.event(kind, unit, beam)

        # Host commands, frame ticks, commits and jumps now and then
        roll = random.random()
        if roll < 0.15:
            command = random.choice([COMMAND_QUARANTINE, COMMAND_RELEASE])
            beam = random.randrange(MAX_BEAMS)
            await harness.command(command, beam)
            model.command(command, beam)
        elif roll < 0.22:
            await harness.frame_tick(grain)
            model.frame_tick()
        elif roll < 0.27:
            enable = random.getrandbits(MAX_BEAMS) | 1
            delay_log2 = random.choice([6, 6, 7])
            await harness.retire_all()
            await configure(harness, model, enable, grain, delay_log2)
        elif roll < 0.30:
            await harness.events([(ERR_SEQ_JUMP, UNIT_INGEST, 0, grain + 1, 1)])
            model.jump(grain + 1)
        await ClockCycles(dut.clk_i, 8)
        seen = await check_quarantine_irq(harness, model, seen)
        if round_index % 10 == 0:
            await check_beams(harness, model, grain + 1, host_beam=random.randrange(MAX_BEAMS))
            stalls += [entry for entry in await harness.read_log()
                       if entry["key"][0] == ERR_STALL]
        grain += 1
        await harness.set_grain(grain)

    dut._log.info("%d rounds match the model, %d quarantines, %d stalls", 120, model.entered,
                  len(model.stalls))
    assert model.entered >= 3, "the random run quarantined too few beams to mean anything"

    # Every stall is logged once with its grains
    await harness.retire_grain(grain + 10)
    stalls += [entry for entry in await harness.read_log() if entry["key"][0] == ERR_STALL]
    for beam, first, total in model.stalls:
        log.event(ERR_STALL, UNIT_CTRL, beam, first, total, total - 1)
    log.retire(grain + 10)
    compare_logs(dut, stalls, log)


@cocotb.test()
async def long_search_follows(dut):
    """A beam that searches for 2^31 grains and more stays in RUN. From 2^30 grains of search on,
    every ingest lookup moves the prime start up to 2^30 grains behind its grain, across the wrap
    of the grain index, back to back, around a quarantine and under a commit and a jump that
    stamp the beam while lookups are in flight."""
    harness = await setup(dut)
    apb = harness.apb
    model = BeamModel(MAX_BEAMS)
    model.stall_grains, model.quar_grains, model.err_limit = 0xFFFF, 4, 0xFFFF
    start = 1000
    await configure(harness, model, 0b1111, start)

    async def check_running(grain):
        for beam in range(MAX_BEAMS):
            want = model.lookup(beam, grain)
            state, prime = await harness.query(beam, grain)
            age = (grain - prime) & MASK32
            assert state == RUN and age < 1 << 31, \
                f"beam {beam} grain {grain:#x}: state {state}, prime start {prime:#x}"
            assert (state, prime) == want, f"beam {beam} grain {grain:#x}: model {want}"
        host_beam = random.randrange(MAX_BEAMS)
        await harness.set_grain(grain)
        await apb.reg_write("BEAM_SELECT", host_beam)
        got = (await apb.reg_read("BEAM_STATE"), await apb.reg_read("BEAM_PRIME_START"))
        want = model.lookup(host_beam, grain, ingest=False)
        assert got == want, f"host beam {host_beam} grain {grain:#x}: {got}, model {want}"

    # Step past 2^30, 2^31 and the wrap of the grain index in steps below 2^30
    grains = [start + 32, start + FOLLOW_GRAINS - 1, start + FOLLOW_GRAINS,
              start + FOLLOW_GRAINS + 1, start + 2 * FOLLOW_GRAINS - 1,
              start + 2 * FOLLOW_GRAINS, start + 2 * FOLLOW_GRAINS + 7]
    while grains[-1] < start + 6 * FOLLOW_GRAINS:
        grains.append(grains[-1] + random.randrange(1 << 28, FOLLOW_GRAINS))
    for grain in grains:
        await check_running(grain & MASK32)
    grain = grains[-1] & MASK32
    dut._log.info("four beams stay in RUN over %d lookups up to %#x grains past their prime "
                  "start", len(grains), grains[-1] - start)

    # Look one beam up every cycle, each lookup reading the prime start before the last write
    burst = [(grain + step) & MASK32 for step in range(1, 9)]
    replies = await harness.query_burst(0, burst)
    for lookup, got in zip(burst, replies):
        want = model.lookup(0, lookup)
        assert got == want, f"burst grain {lookup:#x}: {got}, model {want}"
    grain = burst[-1]

    # Keep beam 2 quarantined for more than 2^31 grains, then release it
    await harness.command(COMMAND_QUARANTINE, 2)
    model.command(COMMAND_QUARANTINE, 2)
    for _ in range(3):
        grain = (grain + FOLLOW_GRAINS - 5) & MASK32
        await check_beams(harness, model, grain, host_beam=2)
    await harness.command(COMMAND_RELEASE, 2)
    model.command(COMMAND_RELEASE, 2)
    for step in (1, 32, FOLLOW_GRAINS - 3, FOLLOW_GRAINS - 3, FOLLOW_GRAINS - 3):
        grain = (grain + step) & MASK32
        await check_beams(harness, model, grain, host_beam=2)
    assert model.prime[2] == (grain - FOLLOW_GRAINS) & MASK32, "beam 2 never followed"
    dut._log.info("beam 2 kept its prime start in quarantine and follows again after rejoin")

    # Stamp beam 0 alone with a commit while lookups of it that follow are in flight. The walk
    # passes beams 1 to 3 without a write right after it stamps beam 0.
    stream = LookupStream(dut, (grain + 1) & MASK32)
    grain = (grain + 16) & MASK32
    await harness.retire_all()
    await configure(harness, model, 0b0001, grain, delay_log2=7)
    commit_skips = await stream.stop()
    await check_stamped(harness, model, grain)

    # Then with a sequence jump
    stream = LookupStream(dut, (grain + 2 * FOLLOW_GRAINS - 100) & MASK32)
    await ClockCycles(dut.clk_i, 4)
    grain = (grain + 2 * FOLLOW_GRAINS - 64) & MASK32
    await harness.events([(ERR_SEQ_JUMP, UNIT_INGEST, 0, grain, 1)])
    model.jump(grain)
    await ClockCycles(dut.clk_i, 4 * MAX_BEAMS)
    jump_skips = await stream.stop()
    await check_stamped(harness, model, grain)
    assert commit_skips and jump_skips, "no follow write met a walk, the case tests nothing"
    dut._log.info("a commit and a jump stamp beam 0, %d and %d follow writes held back",
                  commit_skips, jump_skips)


async def check_stamped(harness, model, grain):
    """Beam 0 replies PRIME with the stamp, so no follow write overwrote it."""
    assert model.lookup(0, grain) == (PRIME, grain), "the model missed the stamp"
    await check_beams(harness, model, grain)


class LookupStream:
    """Look beam 0 up once a cycle at one grain, and count the follow writes that the beam unit
    holds back. The replies are not checked."""

    def __init__(self, dut, grain):
        self.dut = dut
        self.grain = grain
        self.skipped = 0
        self.running = True
        self.task = cocotb.start_soon(self.run())

    async def run(self):
        dut = self.dut
        beam_unit = dut.u_beam
        while self.running:
            await FallingEdge(dut.clk_i)
            if value(beam_unit.follow_due) and not value(beam_unit.follow_write):
                self.skipped += 1
            dut.beam_query_i.value = (1 << 34) | self.grain
        dut.beam_query_i.value = 0

    async def stop(self):
        """Stop the lookups, let the last replies leave and return the held-back writes."""
        self.running = False
        await self.task
        await ClockCycles(self.dut.clk_i, 4)
        return self.skipped


@cocotb.test()
async def jump_behind_release(dut):
    """A confirmed jump right behind the spans and the frame boundary that its release carries.
    The stall of those spans and the commit applied at the boundary land first, then every
    searching beam primes at the jump's grain, and the control unit tells ingest once, when a
    lookup already sees the new prime start."""
    harness = await setup(dut)
    model = BeamModel(MAX_BEAMS)
    model.stall_grains = 2
    await configure(harness, model, 0b0011, 100)
    await harness.set_grain(200)
    await harness.apb.reg_write("BEAM_ENABLE0", 0b0111)
    await harness.apb.reg_write("CONTROL", 1)
    jump_grain = 900

    # Release two missing spans of beam 1, a frame boundary and a span of beam 0, back to back
    await FallingEdge(dut.clk_i)
    assert not value(dut.jump_taken_o), "jump taken before any jump"
    for beam, grain, missing in ((1, 202, 1), (1, 203, 1)):
        dut.span_report_i.value = pack_span(beam, grain, missing, 0)
        model.span(beam, grain, missing, 0)
        await FallingEdge(dut.clk_i)
    dut.span_report_i.value = 0
    dut.grain_i.value = 204
    dut.frame_tick_i.value = 1
    model.frame_tick()
    model.commit(0b0111, 2, False, 204)
    await FallingEdge(dut.clk_i)
    dut.frame_tick_i.value = 0

    # Offer the jump in the cycle of the last span report
    dut.span_report_i.value = pack_span(0, 204, 0, 1)
    model.span(0, 204, 0, 1)
    dut.error_i.value = pack_event(ERR_SEQ_JUMP, UNIT_INGEST, 0, jump_grain, 1)
    dut.error_span_i.value = 0
    dut.error_valid_i.value = 1
    model.jump(jump_grain)
    offered = 0
    taken = []
    for cycle in range(200):
        await ReadOnly()
        if value(dut.jump_taken_o):
            taken.append(cycle)
            break
        ready = value(dut.error_ready_o)
        await FallingEdge(dut.clk_i)
        dut.span_report_i.value = 0
        if ready:
            dut.error_valid_i.value = 0
            offered = cycle
    assert len(taken) == 1, "the jump was never reported as taken"
    dut._log.info("jump offered at cycle 0, taken from the port at cycle %d, reported at %d",
                  offered, taken[0])

    # Look every beam up from the cycle of the report on, as ingest does for the new head
    for beam in range(MAX_BEAMS):
        want = model.lookup(beam, jump_grain)
        got = await harness.query(beam, jump_grain)
        assert got == want, (f"beam {beam}: {STATE_NAMES.get(got[0])} {got[1]}, "
                             f"model {STATE_NAMES[want[0]]} {want[1]}")
    assert model.quarantined[1] and model.prime[2] == jump_grain, "the case tests nothing"
    for _ in range(4 * MAX_BEAMS):
        await FallingEdge(dut.clk_i)
        assert not value(dut.jump_taken_o), "jump reported as taken twice"


@cocotb.test()
async def jump_after_quarantine(dut):
    """A confirmed jump right behind a quarantining event leaves the quarantined beam alone."""
    harness = await setup(dut)
    model = BeamModel(MAX_BEAMS)
    await configure(harness, model, 0b1111, 100)
    for gap in range(4):
        grain = 100 + 10 * gap
        await harness.set_grain(grain)
        beam = gap % MAX_BEAMS
        events = [(ERR_WRITE_RESPONSE, UNIT_MEM, beam, grain, 0)]
        events += [(ERR_CORRECTABLE, UNIT_MEM, 0, grain, 0)] * gap
        events += [(ERR_SEQ_JUMP, UNIT_INGEST, 0, grain + 1, 1)]
        await harness.events(events)
        for kind, unit, event_beam, *_ in events[:-1]:
            model.event(kind, unit, event_beam)
        model.jump(grain + 1)
        await ClockCycles(dut.clk_i, 2 * MAX_BEAMS + 8)
        for probe in range(MAX_BEAMS):
            want = model.lookup(probe, grain + 1)
            got = await harness.query(probe, grain + 1)
            assert got == want, (f"gap {gap} beam {probe}: {STATE_NAMES.get(got[0])} {got[1]}, "
                                 f"model {STATE_NAMES[want[0]]} {want[1]}")
        dut._log.info("jump %d events behind the quarantine of beam %d matches the model", gap + 1,
                      beam)
        await harness.command(COMMAND_RELEASE, beam)
        model.command(COMMAND_RELEASE, beam)


@cocotb.test()
async def error_limit_burst(dut):
    """Back-to-back read errors count exactly against ERR_LIMIT per frame, and write errors
    quarantine at once."""
    harness = await setup(dut)
    model = BeamModel(MAX_BEAMS)
    model.err_limit = 3
    grain = 40
    await configure(harness, model, 0b1111, grain)

    # ERR_LIMIT errors in one frame leave the beam searching, one more quarantines it
    burst = [(ERR_UNCORRECTABLE, UNIT_FAR, 1, grain, 0)] * 3
    await harness.events(burst)
    await ClockCycles(dut.clk_i, 8)
    state, _ = await harness.query(1, grain)
    assert state == PRIME, f"beam 1 state {state} after ERR_LIMIT errors"
    await harness.events([(ERR_READ_RESPONSE, UNIT_MEM, 1, grain, 0)])
    await ClockCycles(dut.clk_i, 8)
    state, _ = await harness.query(1, grain)
    assert state == QUARANTINE, f"beam 1 state {state} after ERR_LIMIT + 1 errors"
    dut._log.info("beam 1 quarantined by the error after ERR_LIMIT")

    # Interleaved beams, and a new frame that restarts the count
    burst = [(ERR_UNCORRECTABLE, UNIT_BOXCAR, beam, grain, 0) for beam in (2, 3, 2, 3, 2, 3)]
    await harness.events(burst)
    await harness.frame_tick(grain)
    await harness.events(burst)
    await ClockCycles(dut.clk_i, 8)
    for beam in (2, 3):
        state, _ = await harness.query(beam, grain)
        assert state == PRIME, f"beam {beam} state {state}, the frame should restart its count"
    await harness.events([(ERR_UNCORRECTABLE, UNIT_BOXCAR, 2, grain, 0)] * 2)
    await ClockCycles(dut.clk_i, 8)
    assert (await harness.query(2, grain))[0] == QUARANTINE, "beam 2 not quarantined"
    assert (await harness.query(3, grain))[0] == PRIME, "beam 3 touched by beam 2's errors"

    # Errors of the control unit's own RAMs and correctable errors never count
    await harness.events([(ERR_UNCORRECTABLE, UNIT_CTRL, 0, grain, 0)] * 8
                         + [(ERR_CORRECTABLE, UNIT_FAR, 0, grain, 0)] * 8)
    await ClockCycles(dut.clk_i, 8)
    assert (await harness.query(0, grain))[0] == PRIME, "beam 0 quarantined by uncounted errors"

    # A write response error or a region violation quarantines at once
    await harness.events([(ERR_WRITE_RESPONSE, UNIT_MEM, 3, grain, 0)])
    await ClockCycles(dut.clk_i, 8)
    assert (await harness.query(3, grain))[0] == QUARANTINE, "write error did not quarantine"
    await harness.events([(ERR_REGION, UNIT_MEM, 0, grain, 0)])
    await ClockCycles(dut.clk_i, 8)
    assert (await harness.query(0, grain))[0] == QUARANTINE, "region error did not quarantine"
    status = await harness.apb.reg_read("IRQ_STATUS")
    assert status >> IRQ_QUARANTINE & 1, f"IRQ_STATUS {status:#x} lacks QUARANTINE"
    dut._log.info("read errors count per frame, write and region errors quarantine at once")


@cocotb.test()
async def stall_and_rejoin(dut):
    """A stall quarantines and is logged, and the beam rejoins after QUAR_GRAINS with a whole
    span."""
    harness = await setup(dut)
    model = BeamModel(MAX_BEAMS)
    model.stall_grains, model.quar_grains = 4, 3
    apb = harness.apb
    await configure(harness, model, 0b0011, 2)

    # Four missing spans of beam 0 from grain 10 quarantine it at the fourth
    for grain in range(10, 14):
        await harness.query(0, grain)
        await harness.span(0, grain, missing=True, complete=False)
        await harness.span(1, grain, missing=False, complete=True)
    await ClockCycles(dut.clk_i, 8)
    assert await harness.query(0, 14) == (QUARANTINE, 2)
    assert (await harness.query(1, 14))[0] == PRIME, "beam 1 touched by beam 0's stall"

    # Three grains served, the third with a gap, then a whole span
    await harness.span(0, 14, missing=False, complete=True)
    await harness.span(0, 15, missing=False, complete=False)
    await harness.span(0, 16, missing=True, complete=False)
    await ClockCycles(dut.clk_i, 8)
    assert (await harness.query(0, 17))[0] == QUARANTINE, "rejoined without a whole span"
    await harness.span(0, 17, missing=False, complete=True)
    await ClockCycles(dut.clk_i, 8)

    # The next ingest lookup takes its grain as the prime start
    await apb.reg_write("BEAM_SELECT", 0)
    assert await apb.reg_read("BEAM_STATE") == REJOIN
    assert await harness.query(0, 18) == (REJOIN, 18)
    assert await harness.query(0, 18 + 31) == (REJOIN, 18)
    assert await harness.query(0, 18 + 32) == (RUN, 18)
    assert await apb.reg_read("BEAM_PRIME_START") == 18
    dut._log.info("stall at grain 13, rejoin with prime start 18, run from grain 50")

    # The stall entry covers grains 10 to 13
    await harness.retire_grain(30)
    stalls = [entry for entry in await harness.read_log() if entry["key"][0] == ERR_STALL]
    assert stalls == [{"key": (ERR_STALL, UNIT_CTRL, 0), "first": 10, "last": 13, "count": 1,
                       "detail": 4}], f"stall entries {stalls}"

    # The host quarantines and releases beam 1
    await harness.command(COMMAND_QUARANTINE, 1)
    await ClockCycles(dut.clk_i, 8)
    assert (await harness.query(1, 60))[0] == QUARANTINE
    await harness.command(COMMAND_RELEASE, 1)
    await ClockCycles(dut.clk_i, 8)
    assert await harness.query(1, 61) == (REJOIN, 61)
    await harness.command(COMMAND_RELEASE, 2)
    await ClockCycles(dut.clk_i, 8)
    assert (await harness.query(2, 61))[0] == OFF, "release woke a beam that is off"
    dut._log.info("host quarantine and release apply at the next lookup")


@cocotb.test()
async def quarantine_serves_looked_up_spans(dut):
    """A span that ingest looked up before the quarantine does not count toward QUAR_GRAINS,
    although its report arrives after the quarantine."""
    harness = await setup(dut)
    model = BeamModel(MAX_BEAMS)
    model.stall_grains, model.quar_grains = 0, 2
    await configure(harness, model, 0b0011, 2)
    for grain in range(10, 12):
        for beam in (0, 1):
            assert (await harness.query(beam, grain))[0] == PRIME
            await harness.span(beam, grain, missing=False, complete=True)

    # Beam 1's span of grain 12 is looked up, then a write error quarantines the beam
    assert (await harness.query(1, 12))[0] == PRIME
    await harness.events([(ERR_WRITE_RESPONSE, UNIT_MEM, 1, 12, 0)])
    await ClockCycles(dut.clk_i, 8)
    await harness.span(1, 12, missing=False, complete=True)

    # It serves grains 13 and 14 and rejoins at 15
    for grain in (13, 14):
        assert (await harness.query(1, grain))[0] == QUARANTINE, \
            f"beam 1 not quarantined at grain {grain}"
        await harness.span(1, grain, missing=False, complete=True)
        await ClockCycles(dut.clk_i, 8)
    assert await harness.query(1, 15) == (REJOIN, 15), "beam 1 did not rejoin at grain 15"
    assert (await harness.query(0, 15))[0] == PRIME, "beam 0 touched by beam 1's quarantine"
    dut._log.info("quarantine from grain 13 served two grains and rejoined at grain 15")


@cocotb.test()
async def log_coalescing_random(dut):
    """Random event streams over 24 keys against the log model."""
    harness = await setup(dut)
    apb = harness.apb
    span_max = 6
    await apb.reg_write("LOG_SPAN_MAX", span_max)
    model = LogModel(span_max)
    pairs = [(ERR_CORRECTABLE, UNIT_FAR), (ERR_UNCORRECTABLE, UNIT_FAR),
             (ERR_CORRECTABLE, UNIT_BOXCAR), (ERR_UNCORRECTABLE, UNIT_BOXCAR), (17, UNIT_BOXCAR),
             (ERR_READ_RESPONSE, UNIT_MEM)]
    keys = [pair + (beam,) for pair in pairs for beam in range(MAX_BEAMS)]
    grain = {key: 1000 + random.randrange(4) for key in keys}
    got = []
    for step in range(40):
        burst = []
        for _ in range(random.randint(1, 12)):
            key = random.choice(keys)
            grain[key] += random.choice([0, 0, 1, 1, 2, 3])
            burst.append(key + (grain[key], random.getrandbits(16), random.choice([0, 0, 1])))
        await harness.events(burst)
        for kind, unit, beam, event_grain, detail, span in burst:
            model.event(kind, unit, beam, event_grain, detail, span)
        if step % 5 == 4:
            retire = min(grain.values()) - 1
            await harness.retire_grain(retire)
            model.retire(retire)
        got += await harness.read_log()
    await harness.retire_grain(max(grain.values()) + 8)
    model.retire(max(grain.values()) + 8)
    got += await harness.read_log()
    assert not model.open
    compare_logs(dut, got, model)
    assert await apb.reg_read("LOG_OVERFLOW") == 0


@cocotb.test()
async def log_queue_overflow(dut):
    """Entries that find the queue full are lost and their events counted."""
    harness = await setup(dut)
    apb = harness.apb
    await apb.reg_write("LOG_SPAN_MAX", 1000)
    model = LogModel(1000)
    events = [(ERR_UNCORRECTABLE, UNIT_FAR, 2, 500 + 2 * n, n) for n in range(LOG_DEPTH + 7)]
    await harness.events(events)
    for event in events:
        model.event(*event)
    await ClockCycles(dut.clk_i, 4)
    lost = len(model.closed) - LOG_DEPTH
    assert await apb.reg_read("LOG_LEVEL") == LOG_DEPTH
    assert await apb.reg_read("LOG_OVERFLOW") == lost, "LOG_OVERFLOW does not count the loss"
    status = await apb.reg_read("IRQ_STATUS")
    assert status >> IRQ_LOG_OVERFLOW & 1 and status >> IRQ_LOG_NOT_EMPTY & 1, \
        f"IRQ_STATUS {status:#x}"
    got = await harness.read_log()
    assert got == model.closed[:LOG_DEPTH], "queued entries differ from the first entries"
    raw = await apb.reg_read("IRQ_RAW")
    assert not raw >> IRQ_LOG_NOT_EMPTY & 1, f"IRQ_RAW {raw:#x} with an empty queue"
    await harness.retire_grain(10_000)
    model.retire(10_000)
    assert await harness.read_log() == model.closed[-1:], "last open entry not closed"
    await apb.reg_write("LOG_OVERFLOW", 0)
    assert await apb.reg_read("LOG_OVERFLOW") == 0
    dut._log.info("%d entries queued, %d lost and counted", LOG_DEPTH, lost)


@cocotb.test()
async def log_every_key(dut):
    """Every key of the store open at once: one entry per key, none pushed early."""
    harness = await setup(dut)
    apb = harness.apb
    await apb.reg_write("LOG_SPAN_MAX", 100)
    keys = [pair + (beam,) for pair in LOG_BEAM_PAIRS for beam in range(MAX_BEAMS)]
    keys += [pair + (0,) for pair in LOG_PLAIN_PAIRS]
    random.shuffle(keys)
    dut._log.info("opening all %d keys of the store", len(keys))
    for grain in (200, 200, 201):
        await harness.events([key + (grain, 200) for key in keys])
    await ClockCycles(dut.clk_i, 2 * STORE_DEPTH)
    assert await apb.reg_read("LOG_LEVEL") == 0, "an open entry was pushed before it closed"

    # Events that the store does not keep become entries of their own
    others = [(13, UNIT_FAR, 1, 300, 7), (ERR_SCRUB_CORRECTABLE, UNIT_MEM, 0, 300, 8),
              (ERR_SCRUB_UNCORRECTABLE, UNIT_FAR, 2, 301, 9)]
    assert all(log_key(*event[:3], MAX_BEAMS) is None for event in others)
    await harness.events(others)
    await ClockCycles(dut.clk_i, 8)
    single = await harness.read_log()
    assert single == [{"key": event[:3], "first": event[3], "last": event[3], "count": 1,
                       "detail": event[4]} for event in others], f"single entries {single}"

    await harness.retire_grain(300)
    got = await harness.read_log()
    assert await apb.reg_read("LOG_OVERFLOW") == 0, "entries lost although the host kept up"
    want = sorted([{"key": key, "first": 200, "last": 201 + (far_span(*key[:2], 200, 6) or 0),
                    "count": 3, "detail": 200} for key in keys], key=str)
    assert sorted(got, key=str) == want, "entries differ from one per key"
    dut._log.info("%d keys held open together and closed once each", len(keys))


@cocotb.test()
async def log_events_every_cycle(dut):
    """The log takes an event in every cycle, and entries that the retired grain closes meanwhile
    reach the queue within the store depth plus eight cycles."""
    harness = await setup(dut)
    apb = harness.apb
    await apb.reg_write("LOG_SPAN_MAX", 0xFFFF)
    await harness.retire_grain(0, settle=1)
    dead = [(ERR_CORRECTABLE, UNIT_MEM, beam) for beam in range(MAX_BEAMS)]
    await harness.events([key + (100, 0, 1) for key in dead])
    await ClockCycles(dut.clk_i, 8)
    assert await apb.reg_read("LOG_LEVEL") == 0

    # Count the cycles in which an offered event is refused
    refused = 0

    async def watch():
        nonlocal refused
        while True:
            await ReadOnly()
            if value(dut.error_valid_i) and not value(dut.error_ready_o):
                refused += 1
            await FallingEdge(dut.clk_i)

    watcher = cocotb.start_soon(watch())

    # Keep one other key busy in every cycle while the retired grain passes the first keys. The
    # bound counts from the cycle in which the item leaves nsp_cluster.
    busy = [(6, 0, 1, 1000 + n // 64, n & 0xFFFF) for n in range(6 * STORE_DEPTH)]
    task = cocotb.start_soon(harness.events(busy))
    await ClockCycles(dut.clk_i, 16)
    bound = STORE_DEPTH + 8
    await harness.retire_grain(200, settle=1)
    for cycle in range(2, bound + 1):
        await ReadOnly()
        if value(dut.u_log.level_o) == len(dead):
            break
        await FallingEdge(dut.clk_i)
    else:
        raise AssertionError(f"closed entries not queued within {bound} cycles")
    assert not task.done(), "the event burst ended before the closed entries were queued"
    dut._log.info("%d closed entries queued %d cycles after their item left, bound %d, while "
                  "events arrive in every cycle", len(dead), cycle, bound)
    await task
    watcher.cancel()
    assert refused == 0, f"the log refused an event in {refused} cycles"
    dut._log.info("%d events taken in consecutive cycles", len(busy))
    got = await harness.read_log()
    assert sorted(entry["key"] for entry in got) == sorted(dead)
    assert all(entry["count"] == 1 and entry["last"] == 101 for entry in got), f"{got}"
    await harness.retire_grain(5000)
    rest = await harness.read_log()
    model = LogModel(0xFFFF)
    for event in busy:
        model.event(*event)
    model.retire(5000)
    assert rest == model.closed, f"busy key entries {rest}, model {model.closed}"


async def wait_scrub_past(dut, index):
    """Wait until the store's patrol scrub has visited the key."""
    position = dut.u_log.u_store.scrub_q
    while value(position) != index:
        await FallingEdge(dut.clk_i)
    while value(position) == index:
        await FallingEdge(dut.clk_i)


@cocotb.test()
async def log_store_word_errors(dut):
    """A flipped bit in the store is corrected in place, and two flipped bits lose one entry."""
    harness = await setup(dut)
    apb = harness.apb
    await apb.reg_write("LOG_SPAN_MAX", 100)
    await apb.reg_write("SCRUB_INTERVAL", 1)
    await harness.retire_grain(0, settle=1)
    kept = (ERR_CORRECTABLE, UNIT_FAR, 1)
    lost = (ERR_UNCORRECTABLE, UNIT_FAR, 2)
    await harness.events([kept + (50, 0x1234), lost + (50, 0x5678)])
    await ClockCycles(dut.clk_i, 8)

    # Flip bits of the stored detail and count, which sit in the first macro column, once the
    # scrub's write-back of the entry has landed, so that its next visit finds them
    for key, bits in ((kept, (3,)), (lost, (4, 20))):
        index = log_key(*key, MAX_BEAMS)
        word = dut.u_log.u_store.u_ram.gen_macro.gen_row[index // 128].gen_column[0].gen_128x64 \
            .u_macro.mem[index % 128]
        await wait_scrub_past(dut, index)
        await ClockCycles(dut.clk_i, 8)
        await FallingEdge(dut.clk_i)
        flipped = value(word)
        for bit in bits:
            flipped ^= 1 << bit
        word.value = flipped
        dut._log.info("flipped bits %s of store entry %d", bits, index)
    for key in (kept, lost):
        await wait_scrub_past(dut, log_key(*key, MAX_BEAMS))
    await ClockCycles(dut.clk_i, 8)

    await harness.events([lost + (51, 0x9ABC)])
    await harness.retire_grain(60)
    got = await harness.read_log()
    index = {name: log_key(*key, MAX_BEAMS) for name, key in (("kept", kept), ("lost", lost))}
    want = [
        {"key": kept, "first": 50, "last": 50, "count": 1, "detail": 0x1234},
        {"key": lost, "first": 51, "last": 51, "count": 1, "detail": 0x9ABC},
        {"key": (ERR_SCRUB_CORRECTABLE, UNIT_CTRL, 0), "first": index["kept"],
         "last": index["kept"], "count": 1, "detail": RAM_STORE},
        {"key": (ERR_SCRUB_UNCORRECTABLE, UNIT_CTRL, 0), "first": index["lost"],
         "last": index["lost"], "count": 1, "detail": RAM_STORE},
    ]
    assert sorted(got, key=str) == sorted(want, key=str), f"log {got}"
    dut._log.info("corrected entry kept, poisoned entry reported once and its key reopened")


async def wait_scan_past(dut, index):
    """Wait until the closing scan has read the key's copy."""
    position = dut.u_log.u_store.scan_q
    while value(position) != index:
        await FallingEdge(dut.clk_i)
    while value(position) == index:
        await FallingEdge(dut.clk_i)


def copy_word(dut, index):
    """The macro word of the scan's copy that holds the key's low 64 code bits."""
    ram = dut.u_log.u_store.u_copy_ram
    if hasattr(ram, "gen_flops"):
        return ram.gen_flops.mem_q[index]
    return ram.gen_macro.gen_row[index // 128].gen_column[0].gen_128x64.u_macro.mem[index % 128]


@cocotb.test()
async def log_copy_word_errors(dut):
    """A flipped bit in the scan's copy is reported once with the key, and the entry still
    closes with its own count and grains."""
    harness = await setup(dut)
    apb = harness.apb
    await apb.reg_write("LOG_SPAN_MAX", 100)
    await harness.retire_grain(0, settle=1)
    keys = [(ERR_CORRECTABLE, UNIT_FAR, 1), (ERR_UNCORRECTABLE, UNIT_FAR, 2)]
    await harness.events([keys[0] + (50, 0x1111), keys[1] + (50, 0x2222),
                          keys[1] + (51, 0x3333)])
    await ClockCycles(dut.clk_i, 8)

    # Flip one bit of the first key's copy and two bits of the second's, just after the scan
    # has read them, so that the next pass finds them
    for key, bits in zip(keys, ((3,), (4, 20))):
        index = log_key(*key, MAX_BEAMS)
        await wait_scan_past(dut, index)
        await FallingEdge(dut.clk_i)
        word = copy_word(dut, index)
        flipped = value(word)
        for bit in bits:
            flipped ^= 1 << bit
        word.value = flipped
        dut._log.info("flipped bits %s of the copy of store entry %d", bits, index)

    # Let the scan pass every key three more times before reading the log
    await ClockCycles(dut.clk_i, 3 * STORE_DEPTH + 64)
    got = await harness.read_log()
    index = [log_key(*key, MAX_BEAMS) for key in keys]
    want = [{"key": (ERR_SCRUB_CORRECTABLE, UNIT_CTRL, 0), "first": index[0], "last": index[0],
             "count": 1, "detail": RAM_COPY},
            {"key": (ERR_SCRUB_UNCORRECTABLE, UNIT_CTRL, 0), "first": index[1],
             "last": index[1], "count": 1, "detail": RAM_COPY}]
    assert sorted(got, key=str) == sorted(want, key=str), f"copy reports {got}"
    dut._log.info("each damaged copy word reported once after three passes")

    await harness.retire_grain(60)
    got = await harness.read_log()
    want = [{"key": keys[0], "first": 50, "last": 50, "count": 1, "detail": 0x1111},
            {"key": keys[1], "first": 50, "last": 51, "count": 2, "detail": 0x2222}]
    assert sorted(got, key=str) == sorted(want, key=str), f"entries after repair {got}"
    assert await apb.reg_read("LOG_OVERFLOW") == 0
    dut._log.info("both entries closed whole after their copies were rewritten")


@cocotb.test()
async def log_close_waits_for_room(dut):
    """LOG_CLOSE with the log queue full stays busy, loses nothing and completes once you pop."""
    harness = await setup(dut)
    apb = harness.apb
    await apb.reg_write("LOG_SPAN_MAX", 100)
    await harness.retire_grain(0, settle=1)
    kept = [(ERR_CORRECTABLE, UNIT_MEM, beam) for beam in range(MAX_BEAMS)]
    await harness.events([key + (20, beam) for beam, key in enumerate(kept)])

    # Fill the queue with entries of a pair that the store does not keep
    single = (13, UNIT_FAR, 1)
    await harness.events([single + (30 + n, n) for n in range(LOG_DEPTH)])
    await ClockCycles(dut.clk_i, 8)
    assert await apb.reg_read("LOG_LEVEL") == LOG_DEPTH

    await apb.reg_write("LOG_CLOSE", 1)
    for check in range(4):
        await ClockCycles(dut.clk_i, 2 * STORE_DEPTH)
        assert await apb.reg_read("LOG_CLOSE") == 1, "LOG_CLOSE ended with the queue full"
    assert await apb.reg_read("LOG_LEVEL") == LOG_DEPTH
    assert await apb.reg_read("LOG_OVERFLOW") == 0, "an entry was lost while the queue was full"
    dut._log.info("LOG_CLOSE held for %d cycles with the queue full", 8 * STORE_DEPTH)

    # Pop a few entries and poll until the command completes
    for _ in range(8):
        await apb.reg_write("LOG_POP", 0)
    for reads in range(1, 200):
        if not await apb.reg_read("LOG_CLOSE"):
            break
    else:
        raise AssertionError("LOG_CLOSE never completed after room appeared")
    got = await harness.read_log()
    closed = [entry for entry in got if entry["key"] != single]
    assert sorted(closed, key=str) == sorted(
        [{"key": key, "first": 20, "last": 20, "count": 1, "detail": beam}
         for beam, key in enumerate(kept)], key=str), f"closed entries {closed}"
    assert len(got) == LOG_DEPTH - 8 + len(kept)
    assert await apb.reg_read("LOG_OVERFLOW") == 0
    dut._log.info("LOG_CLOSE completed %d status reads after room appeared", reads)


@cocotb.test()
async def log_far_history_span(dut):
    """A far-engine read error in nsp_mem is logged with a span of D x 2^level / 8 grains, and a
    boxcar read error with the largest span an event carries."""
    harness = await setup(dut)
    apb = harness.apb
    model = BeamModel(MAX_BEAMS)
    await apb.reg_write("LOG_SPAN_MAX", 0xFFFF)
    client_far, client_boxcar = 0, 1
    for delay_log2, grain in ((6, 16), (7, 32)):
        await configure(harness, model, 0, grain, delay_log2)
        await harness.retire_grain(grain, settle=1)
        base = 100 * delay_log2
        events = [(ERR_UNCORRECTABLE, UNIT_MEM, 1, base, 1 | client_far << 12 | 0 << 14),
                  (ERR_READ_RESPONSE, UNIT_MEM, 2, base, 2 << 7 | client_far << 12 | 1 << 14),
                  (ERR_UNCORRECTABLE, UNIT_MEM, 3, base, 4 | client_far << 12 | 2 << 14),
                  (ERR_UNCORRECTABLE, UNIT_MEM, 0, base, 1 | client_boxcar << 12 | 2 << 14),
                  (ERR_CORRECTABLE, UNIT_MEM, 3, base, 1 | client_far << 12 | 2 << 14)]
        await harness.events(events)
        await harness.retire_grain(base + 1000)
        got = await harness.read_log()
        delay = 1 << delay_log2
        spans = [(delay << (event[4] >> 14)) // 8 for event in events[:3]] + [EVENT_SPAN_MAX, 0]
        want = [{"key": event[:3], "first": base, "count": 1, "detail": event[4],
                 "last": base + span} for event, span in zip(events, spans)]
        assert sorted(got, key=str) == sorted(want, key=str), f"D = {delay}: log {got}"
        dut._log.info("D = %d: far read errors span %s grains", delay,
                      [entry["last"] - entry["first"] for entry in want[:3]])


@cocotb.test()
async def log_close_command(dut):
    """LOG_CLOSE pushes every open entry once, and later events open new entries."""
    harness = await setup(dut)
    apb = harness.apb
    await apb.reg_write("LOG_SPAN_MAX", 100)
    await harness.retire_grain(0, settle=1)
    model = LogModel(100)
    keys = [pair + (beam,) for pair in LOG_BEAM_PAIRS[:6] for beam in range(MAX_BEAMS)]
    keys += [pair + (0,) for pair in LOG_PLAIN_PAIRS[:4]]
    events = [random.choice(keys) + (300 + random.randrange(2), random.getrandbits(16))
              for _ in range(60)]
    await harness.events(events)
    for event in events:
        model.event(*event)
    await ClockCycles(dut.clk_i, 2 * STORE_DEPTH)
    assert await apb.reg_read("LOG_LEVEL") == 0, "an open entry was pushed before the command"

    await apb.reg_write("LOG_CLOSE", 1)
    assert await apb.reg_read("LOG_CLOSE") == 1, "LOG_CLOSE does not show the pass running"
    for reads in range(1, 200):
        if not await apb.reg_read("LOG_CLOSE"):
            break
    else:
        raise AssertionError("the close pass never ended")
    model.close_all()
    got = await harness.read_log()
    dut._log.info("close pass ended after %d status reads with %d entries", reads, len(got))
    compare_logs(dut, got, model)

    # A later event of a closed key opens a new entry that the retired grain closes
    later = keys[0] + (302, 0x55)
    await harness.events([later])
    await harness.retire_grain(400)
    got = await harness.read_log()
    assert got == [{"key": keys[0], "first": 302, "last": 302, "count": 1, "detail": 0x55}], \
        f"log after the pass {got}"


@cocotb.test()
async def log_close_at_first_key(dut):
    """A LOG_CLOSE whose pass starts while the scan reads key 0 pushes a dead entry of key 0 once.

    The restarted pass reads key 0 in two consecutive cycles. The command is started at every
    lead in turn, so that one of them meets the scan's read of key 0."""
    harness = await setup(dut)
    apb = harness.apb
    await apb.reg_write("LOG_SPAN_MAX", 100)
    await harness.retire_grain(0, settle=1)
    scan = dut.u_log.u_store.scan_q
    key = LOG_BEAM_PAIRS[0] + (0,)
    assert log_key(*key, MAX_BEAMS) == 0
    for lead in range(1, 17):
        grain = 1000 + 10 * lead

        # Open the entry, let the scan pass key 0 and retire the grain past it
        await harness.events([key + (grain, lead)])
        await wait_scan_past(dut, 0)
        await harness.retire_grain(grain + 4, settle=1)
        while value(scan) != STORE_DEPTH - lead:
            await FallingEdge(dut.clk_i)
        await apb.reg_write("LOG_CLOSE", 1)
        for _ in range(200):
            if not await apb.reg_read("LOG_CLOSE"):
                break
        else:
            raise AssertionError("the close pass never ended")
        got = await harness.read_log()
        assert got == [{"key": key, "first": grain, "last": grain, "count": 1,
                        "detail": lead}], f"lead {lead}: log {got}"
    dut._log.info("a dead entry of key 0 was pushed once at each of 16 command leads")


@cocotb.test()
async def log_retired_grain_exact(dut):
    """The retired grain is the first grain of the packet span of the latest retired item."""
    harness = await setup(dut)
    apb = harness.apb
    await apb.reg_write("LOG_SPAN_MAX", 0xFFFF)
    key = (ERR_CORRECTABLE, UNIT_FAR, 1)
    for span_code, span_grains in ((0, 1), (1, 2), (2, 4)):
        if span_code:
            await harness.retire_all()
            await apb.reg_write("MODE", 2 | (6 << 4) | (6 << 8) | (span_code << 12))
            await harness.commit(harness.grain, load_plan=False)
        base = 1000 * (span_code + 1)
        await harness.retire_grain(base - 10, settle=1)
        for last in range(base, base + 4 * span_grains):
            await harness.events([key + (last, last & 0xFFFF)])
            for item in range(last + 1, last + 2 + 2 * span_grains):
                await harness.retire_grain(item, settle=STORE_DEPTH + 16)
                start = item - item % span_grains
                level = await apb.reg_read("LOG_LEVEL")
                assert level == int(start >= last + 2), \
                    (f"{8 * span_grains}-sample span: entry ending at {last}, item grain {item}, "
                     f"{level} entries queued")
                if level:
                    break
            got = await harness.read_log()
            assert [entry["last"] for entry in got] == [last], f"log {got}"
        dut._log.info("%d-sample span: entries close once the item's span start passes them by "
                      "two", 8 * span_grains)


@cocotb.test()
async def log_retired_grain_idle(dut):
    """With no item in flight, ingest's grain closes the entries that it passes by three."""
    harness = await setup(dut)
    apb = harness.apb
    await apb.reg_write("LOG_SPAN_MAX", 0xFFFF)
    assert not any(harness.inflight)
    keys = [(ERR_REGION, UNIT_MEM, beam) for beam in range(MAX_BEAMS)]
    await harness.set_grain(40)
    await harness.events([key + (50 + 2 * n, n) for n, key in enumerate(keys)])
    closed = 0
    for grain in range(41, 60):
        await harness.set_grain(grain)
        await ClockCycles(dut.clk_i, STORE_DEPTH + 16)
        want = sum(1 for n in range(len(keys)) if grain - 1 >= 50 + 2 * n + 2)
        closed += len(await harness.read_log())
        assert closed == want, f"ingest grain {grain}: {closed} entries closed, expected {want}"
    dut._log.info("every entry closed by ingest's grain alone")

    # An item in flight holds the retired grain
    await harness.issue(value(dut.epoch_o))
    await harness.events([keys[0] + (70, 0)])
    await harness.set_grain(90)
    await ClockCycles(dut.clk_i, 2 * STORE_DEPTH)
    assert await apb.reg_read("LOG_LEVEL") == 0, "an entry closed while an item was in flight"
    await harness.retire_all()
    await ClockCycles(dut.clk_i, 2 * STORE_DEPTH)
    assert await apb.reg_read("LOG_LEVEL") == 1, "the entry stayed open after the last item left"


@cocotb.test()
async def log_retired_grain_pending(dut):
    """With no item in flight, an item that ingest still holds keeps open every entry that its
    events can extend, here one round behind ingest's grain counter."""
    harness = await setup(dut)
    apb = harness.apb
    await apb.reg_write("LOG_SPAN_MAX", 0xFFFF)
    assert not any(harness.inflight)
    epoch = value(dut.epoch_o)
    for span_code, span_grains in ((0, 1), (1, 2)):
        if span_code:
            await apb.reg_write("MODE", 2 | (6 << 4) | (6 << 8) | (span_code << 12))
            await harness.commit(harness.grain, load_plan=False)
            epoch = value(dut.epoch_o)
        base = 100 * (span_code + 1)
        held = base + span_grains - 1
        start = base
        reach = (ERR_CORRECTABLE, UNIT_BOXCAR, 1)
        behind = (ERR_CORRECTABLE, UNIT_BOXCAR, 2)
        await harness.set_grain(start - 20)
        await harness.events([reach + (start - 1, 1), behind + (start - 2, 2)])

        # Ingest's counter moves a round on while the item of grain `held` waits in its queue
        await FallingEdge(dut.clk_i)
        dut.pending_i.value = 4 | epoch
        dut.pending_grain_i.value = held
        await harness.set_grain(start + span_grains)
        await ClockCycles(dut.clk_i, 2 * STORE_DEPTH)
        got = await harness.read_log()
        assert [entry["key"] for entry in got] == [behind], \
            f"{8 * span_grains}-sample span, item of grain {held} held: log {got}"

        # An event at the first grain of the held item's span extends the entry that ends one
        # grain before it
        await harness.events([reach + (start, 3)])
        await FallingEdge(dut.clk_i)
        dut.pending_i.value = 0
        await harness.set_grain(start + 3)
        await ClockCycles(dut.clk_i, 2 * STORE_DEPTH)
        got = await harness.read_log()
        assert got == [{"key": reach, "first": start - 1, "last": start, "count": 2, "detail": 1}], \
            f"{8 * span_grains}-sample span: log after the held item {got}"
        dut._log.info("%d-sample span: the held item of grain %d kept its entry open",
                      8 * span_grains, held)



def entry(key, first, last, count, detail):
    return {"key": key, "first": first & MASK32, "last": last & MASK32, "count": count,
            "detail": detail}


@cocotb.test()
async def log_full_queue_ages(dut):
    """While the log queue is full, an open entry that the retired grain passes by more than 2^30
    grains is dropped and counted, so the key's event 2^31 grains later opens a new entry."""
    harness = await setup(dut)
    apb = harness.apb
    await apb.reg_write("LOG_SPAN_MAX", 100)
    await harness.retire_grain(90, settle=1)
    aged = (ERR_CORRECTABLE, UNIT_MEM, 1)
    await harness.events([aged + (100, 1)])

    # Fill the queue with entries of a pair that the store does not keep
    single = (13, UNIT_FAR, 1)
    await harness.events([single + (30 + n, n) for n in range(LOG_DEPTH)])
    await ClockCycles(dut.clk_i, 8)
    assert await apb.reg_read("LOG_LEVEL") == LOG_DEPTH

    # Step the retired grain forward by 2^29 grains at a time, and let the scan visit every key
    # at each step
    step = 1 << 29
    for passed in range(step, 5 * step + 1, step):
        await harness.retire_grain(100 + passed)
        lost = await apb.reg_read("LOG_OVERFLOW")
        want = int(passed > 1 << 30)
        dut._log.info("retired grain %#x past the entry: LOG_OVERFLOW %d", passed, lost)
        assert lost == want, \
            f"retired grain {passed:#x} past the entry with the queue full: LOG_OVERFLOW {lost}"
    assert await apb.reg_read("LOG_LEVEL") == LOG_DEPTH

    # The next event of the key opens an entry of its own
    grain = (100 + 5 * step) & MASK32
    await harness.events([aged + (grain, 2)])
    queued = await harness.read_log()
    assert queued == [entry(single, 30 + n, 30 + n, 1, n) for n in range(LOG_DEPTH)]
    await harness.retire_grain(grain + 10)
    got = await harness.read_log()
    assert got == [entry(aged, grain, grain, 1, 2)], f"log after the aged entry {got}"
    assert await apb.reg_read("LOG_OVERFLOW") == 1
    dut._log.info("the aged entry was dropped and counted, and the later event stands alone")


@cocotb.test()
async def log_large_moves(dut):
    """Entries far from the retired grain. A new head's entries up to nearly 2^31 grains ahead of
    it coalesce, also while the queue is full. An entry that a backward move leaves ahead stays
    open until an event 2^30 grains or more behind it arrives or the retired grain passes it
    again, and a forward move of more than 2^31 grains acts as a backward move."""
    harness = await setup(dut)
    apb = harness.apb
    await apb.reg_write("LOG_SPAN_MAX", 100)
    key = (ERR_CORRECTABLE, UNIT_MEM, 2)
    other = (ERR_CORRECTABLE, UNIT_MEM, 3)
    single = (13, UNIT_FAR, 1)

    # Send eight events of a new head after a forward jump while the items in flight lag behind
    for jump, full in ((1 << 30, False), ((1 << 31) - 64, True)):
        await harness.retire_grain(4990, settle=1)
        if full:
            await harness.events([single + (30 + n, n) for n in range(LOG_DEPTH)])
        head = (5000 + jump) & MASK32
        await harness.events([key + (head + n, n) for n in range(8)])
        await ClockCycles(dut.clk_i, 2 * STORE_DEPTH + 16)
        level = await apb.reg_read("LOG_LEVEL")
        assert level == (LOG_DEPTH if full else 0), \
            f"jump of {jump:#x} grains: {level} entries queued before the head retired"
        if full:
            queued = await harness.read_log()
            assert queued == [entry(single, 30 + n, 30 + n, 1, n) for n in range(LOG_DEPTH)]
        await harness.retire_grain(head + 10)
        got = await harness.read_log()
        assert got == [entry(key, head, head + 7, 8, 0)], f"jump of {jump:#x} grains: log {got}"
        assert await apb.reg_read("LOG_OVERFLOW") == 0
        dut._log.info("jump of %#x grains%s: the new head's events coalesced", jump,
                      " with the queue full" if full else "")

    # Move the retired grain back by 1.5 x 2^30 grains in one step, leaving two entries ahead
    await harness.retire_grain(4990, settle=1)
    await harness.events([key + (5000, 1), other + (5000, 7)])
    back = (4990 - 3 * (1 << 29)) & MASK32
    await harness.retire_grain(back)
    level = await apb.reg_read("LOG_LEVEL")
    assert level == 0, f"backward move: {level} entries closed by the move"
    await harness.events([key + (back + 1, 2)])
    await harness.retire_grain(back + 10)
    got = await harness.read_log()
    assert got == [entry(key, 5000, 5000, 1, 1), entry(key, back + 1, back + 1, 1, 2)], \
        f"backward move: log {got}"
    await harness.retire_grain(5010)
    got = await harness.read_log()
    assert got == [entry(other, 5000, 5000, 1, 7)], f"backward move and return: log {got}"
    dut._log.info("backward move of %#x grains: an event far behind closed one entry and the "
                  "returning retired grain the other", 3 << 29)

    # Send an event 1.5 x 2^30 grains behind an open entry while the retired grain stays
    base = (back + 100) & MASK32
    await harness.retire_grain(base - 5, settle=1)
    await harness.events([key + (base, 3), key + (base - 3 * (1 << 29), 4)])
    await harness.retire_grain(base + 10)
    got = await harness.read_log()
    assert sorted(got, key=str) == sorted(
        [entry(key, base, base, 1, 3),
         entry(key, base - 3 * (1 << 29), base - 3 * (1 << 29), 1, 4)], key=str), \
        f"event far behind: log {got}"
    dut._log.info("an event %#x grains behind the entry opened one of its own", 3 << 29)

    # Move the retired grain forward by half the grain wrap and more in one step
    base = (base + 100) & MASK32
    await harness.retire_grain(base - 5, settle=1)
    await harness.events([key + (base, 5)])
    ahead = (base + (1 << 31) + (1 << 29)) & MASK32
    await harness.retire_grain(ahead - 1)
    level = await apb.reg_read("LOG_LEVEL")
    assert level == 0, f"forward move: {level} entries closed by the move"
    await harness.events([key + (ahead, 6)])
    await harness.retire_grain(ahead + 10)
    got = await harness.read_log()
    assert got == [entry(key, base, base, 1, 5), entry(key, ahead, ahead, 1, 6)], \
        f"forward move: log {got}"
    assert await apb.reg_read("LOG_OVERFLOW") == 0
    dut._log.info("forward move of %#x grains left the entry open until an event far behind it",
                  (1 << 31) + (1 << 29))


@cocotb.test()
async def log_retired_grain_idle_far(dut):
    """With no item in flight the retired grain follows ingest's grain whatever the distance,
    from its reset value to a grain 2^31 ahead, and back by a million grains."""
    harness = await setup(dut)
    apb = harness.apb
    await apb.reg_write("LOG_SPAN_MAX", 100)
    assert not any(harness.inflight)
    key = (ERR_CORRECTABLE, UNIT_FAR, 3)
    for grain in ((1 << 31) + 1000, (1 << 31) + 1000 - 1_000_000):
        await harness.set_grain(grain)
        await ClockCycles(dut.clk_i, 8)
        await harness.events([key + (grain, 1), key + (grain + 1, 2)])
        await ClockCycles(dut.clk_i, 2 * STORE_DEPTH + 16)
        level = await apb.reg_read("LOG_LEVEL")
        assert level == 0, f"ingest grain {grain:#x}: {level} entries closed at once"
        await harness.set_grain(grain + 10)
        await ClockCycles(dut.clk_i, 2 * STORE_DEPTH + 16)
        got = await harness.read_log()
        assert got == [entry(key, grain, grain + 1, 2, 1)], f"ingest grain {grain:#x}: log {got}"
        dut._log.info("ingest grain %#x: events coalesced and closed by ingest's grain", grain)

@cocotb.test()
async def log_ingest_drops_counted(dut):
    """Events that ingest's holders drop add to LOG_OVERFLOW and raise its interrupt."""
    harness = await setup(dut)
    apb = harness.apb
    total = 0
    for step in (1, 3, 2, 4):
        await FallingEdge(dut.clk_i)
        total += step
        dut.event_lost_i.value = total
        await ClockCycles(dut.clk_i, random.randint(1, 5))
    await ClockCycles(dut.clk_i, 4)
    assert await apb.reg_read("LOG_OVERFLOW") == total, "LOG_OVERFLOW misses ingest's drops"
    status = await apb.reg_read("IRQ_STATUS")
    assert status >> IRQ_LOG_OVERFLOW & 1, f"IRQ_STATUS {status:#x}"
    await apb.reg_write("LOG_OVERFLOW", 0)
    await apb.reg_write("IRQ_STATUS", 1 << IRQ_LOG_OVERFLOW)
    await ClockCycles(dut.clk_i, 4)
    assert await apb.reg_read("LOG_OVERFLOW") == 0, "a held count came back"
    dut._log.info("%d dropped events counted", total)


@cocotb.test()
async def log_cand_drops_counted(dut):
    """Events that nsp_cand's queues drop add to LOG_OVERFLOW beside ingest's drops."""
    harness = await setup(dut)
    apb = harness.apb
    ingest_total = 0
    cand_total = 0
    for ingest_step, cand_step in ((0, 1), (2, 3), (0, 2), (1, 1), (0, 3)):
        await FallingEdge(dut.clk_i)
        ingest_total += ingest_step
        cand_total += cand_step
        dut.event_lost_i.value = ingest_total
        dut.cand_event_lost_i.value = cand_total
        await ClockCycles(dut.clk_i, random.randint(0, 3))
    await ClockCycles(dut.clk_i, 4)
    got = await apb.reg_read("LOG_OVERFLOW")
    dut._log.info("LOG_OVERFLOW %d after %d drops in ingest and %d in nsp_cand", got,
                  ingest_total, cand_total)
    assert got == ingest_total + cand_total, "LOG_OVERFLOW misses nsp_cand's drops"
    status = await apb.reg_read("IRQ_STATUS")
    assert status >> IRQ_LOG_OVERFLOW & 1, f"IRQ_STATUS {status:#x}"


@cocotb.test()
async def scrub_pacing(dut):
    """One scrub step every SCRUB_INTERVAL cycles, to the targets in turn, held until granted."""
    harness = await setup(dut)
    apb = harness.apb
    interval = 7
    await apb.reg_write("SCRUB_INTERVAL", 0)
    await ClockCycles(dut.clk_i, 4)
    before = await apb.reg_read("SCRUB_WORDS")
    await apb.reg_write("SCRUB_INTERVAL", interval)

    # Groups answer after their own delay, and group 2 never does
    delays = [0, 3, None, 1, 12, 5, 2]
    rises = []
    grants = [0] * NUM_SCRUB_GROUPS
    wait = [0] * NUM_SCRUB_GROUPS

    # A request left from before the interval changed is granted but not counted as a rise
    await FallingEdge(dut.clk_i)
    previous = value(dut.scrub_req_o)
    for cycle in range(interval * NUM_SCRUB_TARGETS * 12):
        await FallingEdge(dut.clk_i)
        req = value(dut.scrub_req_o)
        answer = 0
        for g in range(NUM_SCRUB_GROUPS):
            if req >> g & 1:
                if delays[g] is not None and wait[g] >= delays[g]:
                    answer |= 2 << (2 * g)
                    grants[g] += 1
                    wait[g] = 0
                else:
                    wait[g] += 1
            if req >> g & 1 and not previous >> g & 1:
                rises.append((cycle, g))
        dut.scrub_answer_i.value = answer
        previous = req
    dut.scrub_answer_i.value = 0
    await apb.reg_write("SCRUB_INTERVAL", 0)
    await ClockCycles(dut.clk_i, 4)
    words = (await apb.reg_read("SCRUB_WORDS") - before) & MASK32

    # Rises of one group are NUM_SCRUB_TARGETS intervals apart, and group 2 rose once
    for g in range(NUM_SCRUB_GROUPS):
        cycles = [cycle for cycle, target in rises if target == g]
        if delays[g] is None:
            assert len(cycles) == 1, f"group 2 rose {len(cycles)} times"
            continue
        gaps = {b - a for a, b in zip(cycles, cycles[1:])}
        assert gaps == {interval * NUM_SCRUB_TARGETS}, f"group {g} request gaps {gaps}"
    group_words = sum(grants)
    internal = words - group_words
    assert 3 * 11 <= internal <= 3 * 13, f"{internal} internal words in 12 rounds"
    dut._log.info("scrub steps every %d cycles in turn, %d group and %d internal words", interval,
                  group_words, internal)


@cocotb.test()
async def scrub_repairs_mask_word(dut):
    """The scrub finds a flipped bit in a host-mask RAM, logs it and writes the word back."""
    harness = await setup(dut)
    apb = harness.apb
    await harness.retire_grain(0, settle=1)
    await apb.reg_write("SCRUB_INTERVAL", 2)
    ram, word, bit = 1, 5, 9
    memory = dut.u_mask.gen_ram[ram].u_ram.u_ram.gen_flops.mem_q
    await FallingEdge(dut.clk_i)
    memory[word].value = value(memory[word]) ^ (1 << bit)
    dut._log.info("flipped bit %d of mask RAM %d word %d", bit, ram, word)

    # One pass over the three mask RAMs takes 3 x 32 steps of the mask target
    await ClockCycles(dut.clk_i, 2 * NUM_SCRUB_TARGETS * 3 * 32 + 200)
    await harness.retire_grain(10)
    entries = await harness.read_log()
    assert entries == [{"key": (ERR_SCRUB_CORRECTABLE, UNIT_CTRL, 0), "first": word,
                        "last": word, "count": 1, "detail": RAM_MASK + ram}], f"log {entries}"

    # The next pass finds the word clean
    await harness.retire_grain(0, settle=1)
    await ClockCycles(dut.clk_i, 2 * NUM_SCRUB_TARGETS * 3 * 32 + 200)
    await harness.retire_grain(10)
    assert await harness.read_log() == [], "the scrub found the word again after write-back"
    dut._log.info("scrub corrected the word once and logged it once")


@cocotb.test()
async def reset_mid_events(dut):
    """A reset in the middle of an event burst empties the log and turns every beam off."""
    harness = await setup(dut)
    model = BeamModel(MAX_BEAMS)
    await configure(harness, model, 0b1111, 8)
    burst = [(ERR_UNCORRECTABLE, UNIT_FAR, n % MAX_BEAMS, 8 + 2 * n, n) for n in range(40)]
    task = cocotb.start_soon(harness.events(burst))
    await ClockCycles(dut.clk_i, 15)
    task.cancel()
    await harness.reset()

    # No event is taken while the control unit initializes
    dut.error_valid_i.value = 1
    dut.error_i.value = pack_event(ERR_UNCORRECTABLE, UNIT_FAR, 1, 3, 0)
    while True:
        await ReadOnly()
        if value(dut.error_ready_o):
            assert not value(dut.init_busy_o), "event taken during initialization"
            break
        await FallingEdge(dut.clk_i)
    await FallingEdge(dut.clk_i)
    dut.error_valid_i.value = 0
    await harness.retire_grain(100)
    entries = await harness.read_log()
    assert [entry["key"] for entry in entries] == [(ERR_UNCORRECTABLE, UNIT_FAR, 1)], \
        f"log after reset {entries}"
    for beam in range(MAX_BEAMS):
        assert await harness.query(beam, 9) == (OFF, 0), f"beam {beam} not off after reset"
    dut._log.info("reset emptied the log, and the first event after init was logged alone")
