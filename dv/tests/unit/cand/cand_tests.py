"""nsp_cand unit tests"""

import collections
import random

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly

from cand_model import (GRAIN_SAMPLES, TIME_MODULUS, RingChecker, TriggerModel, grain_of,
                        time_difference)
from nsptb.clocking import ClockReset, Watchdog, value_of
from nsptb.svpackage import nsp_pkg, nsp_reg_pkg

PKG = nsp_pkg()
REG = nsp_reg_pkg()
MAX_BEAMS = PKG.constants["MaxBeams"]
SWEEP_W = PKG.constants["SweepW"]
TIME_W = PKG.constants["SampleTimeW"]
CLIENT_CAND = PKG.constants["ClientCand"]
ERR_RING_WRITE = PKG.constants["ErrRingWrite"]
ERR_CAND_OVERFLOW = PKG.constants["ErrCandOverflow"]
ERR_TRIGGER_OVERFLOW = PKG.constants["ErrTriggerOverflow"]
UNIT_CAND = PKG.constants["UnitCand"]
COUNT_CANDIDATES = REG.constants["CountCandidates"]
COUNT_TRIGGERS = REG.constants["CountTriggers"]
COUNT_HOLDOFF = REG.constants["CountTriggerHoldoff"]
COUNT_CAND_OVERFLOW = REG.constants["CountCandOverflow"]
COUNT_TRIGGER_OVERFLOW = REG.constants["CountTriggerOverflow"]
COUNT_RECEIVED = REG.constants["CountReceived"]
NUM_EPOCHS = PKG.constants["NumEpochs"]
MAX_SPAN = PKG.constants["MaxSpan"]
TRIGGER_HIT = PKG.constants["TriggerHit"]
TRIGGER_PROGRESS = PKG.constants["TriggerProgress"]
WALK_CYCLES = 17 * MAX_BEAMS
WALK_MARGIN = 16
EVENT_SOURCES = 3
RING_BASE = 0x12_3456_7000
BEAT = 64


def random_candidate(rng, time=None):
    sweep = rng.randrange(1 << SWEEP_W)
    sample_time = time if time is not None else rng.randrange(1 << 30)
    return {
        "beam": rng.randrange(MAX_BEAMS), "level": rng.randrange(3), "epoch": rng.randrange(4),
        "sweep": sweep, "sample_time": sample_time, "width": rng.randrange(9),
        "snr": rng.randrange(1 << 16), "sweep_low": rng.randrange(1 << SWEEP_W),
        "sweep_high": rng.randrange(1 << SWEEP_W), "time_low": rng.randrange(1 << TIME_W),
        "time_high": rng.randrange(1 << TIME_W), "hits": rng.randrange(1 << 16),
        "forced": rng.randrange(2), "flushed": rng.randrange(2),
    }


def progress_event(time, beam=0, epoch=0):
    """The fields of a progress event, which are zero but for beam, epoch and sample time."""
    return {"beam": beam, "epoch": epoch, "sample_time": time % TIME_MODULUS}


def encode_event(kind, fields):
    return PKG.encode("trigger_event_t", {"kind": kind, "candidate": fields})


class Bench:
    """Drives every input at the falling edge and samples every output in ReadOnly."""

    def __init__(self, dut, seed=1, ring_size=8, retries=4, holdoff=0, dump_pre=0, dump_post=0,
                 epochs=None):
        self.dut = dut
        self.rng = random.Random(seed)
        self.clock = ClockReset(dut)
        self.ring_size = ring_size
        self.retries = retries
        same = {"trigger_holdoff": holdoff, "dump_pre": dump_pre, "dump_post": dump_post}
        self.epochs = epochs if epochs is not None else [same] * NUM_EPOCHS
        self.checker = RingChecker()
        self.cand_pending = []
        self.trigger_pending = []
        self.trigger_offered = []
        self.stream_offered = []
        self.trigger_taken = 0
        self.last_progress = None
        self.walk_fill = 0.0
        self.fillers = 0
        self.watchdog = None
        self.trigger_accept_cycle = []
        self.records = []
        self.errors = []
        self.overflow_pulses = 0
        self.error_lost = 0
        self.mem_ready = 0.7
        self.write_ready = 0.7
        self.delay = (1, 20)
        self.host_rate = 0.8
        self.host_blocked = False
        self.trig_ready = 1.0
        self.error_ready = 1.0
        self.fail = lambda slot, attempt: False
        self.requests = []
        self.beats = []
        self.responses = []
        self.last_due = 0
        self.memory = {}
        self.attempts = {}
        self.read_index = 0
        self.clear_request = False
        self.init_request = False
        self.counter_request = None
        self.counter_trace = {}
        self.fault_cycle = None
        self.requests_after_fault = 0
        self.held_record = None
        self.in_reset = True

    async def start(self):
        self.clock.start()
        self.drive_idle()
        await self.clock.cycles(4)
        await self.clock.release_reset()
        self.in_reset = False
        await self.initialize()

    def drive_idle(self):
        dut = self.dut
        dut.init_i.value = 0
        dut.cand_valid_i.value = 0
        dut.cand_i.value = 0
        dut.trigger_valid_i.value = 0
        dut.trigger_i.value = 0
        dut.mem_req_ready_i.value = 0
        dut.mem_write_ready_i.value = 0
        dut.mem_response_valid_i.value = 0
        dut.mem_response_i.value = 0
        dut.trig_ready_i.value = 0
        dut.error_ready_i.value = 0
        dut.ring_clear_i.value = 0
        dut.counter_read_i.value = 0
        dut.config_i.value = self.config_word()
        dut.ring_config_i.value = self.ring_config()

    def config_word(self):
        width = PKG.widths["config_t"]
        return sum(PKG.encode("config_t", config) << (width * epoch)
                   for epoch, config in enumerate(self.epochs))

    def ring_config(self):
        return REG.encode("ring_config_t", {"base": RING_BASE, "size": self.ring_size,
                                            "read_index": self.read_index,
                                            "retries": self.retries})

    async def initialize(self):
        """Pulse the initialization request as the control unit does, then wait for done."""
        self.init_request = True
        for _ in range(2 * MAX_BEAMS + 20):
            await self.step()
            if value_of(self.dut.init_done_o) == 1:
                self.dut._log.info("initialized at cycle %d", self.clock.cycle)
                return
        raise AssertionError("init_done_o never rose")

    # One clock cycle of every component
    async def step(self):
        await FallingEdge(self.dut.clk_i)
        self.drive()
        await ReadOnly()
        self.sample()

    def drive(self):
        dut = self.dut
        rng = self.rng
        cycle = self.clock.cycle
        dut.init_i.value = int(self.init_request)
        self.init_request = False
        dut.ring_clear_i.value = int(self.clear_request)
        self.clear_request = False
        dut.config_i.value = self.config_word()
        dut.ring_config_i.value = self.ring_config()

        # Offer candidates and trigger events
        if self.cand_pending and self.cand_pending[0][0] <= cycle:
            dut.cand_valid_i.value = 1
            dut.cand_i.value = PKG.encode("candidate_t", self.cand_pending[0][1])
        else:
            dut.cand_valid_i.value = 0
        if (self.trigger_pending and self.trigger_pending[0][0] <= cycle
                and self.trigger_taken + self.trigger_pending[0][3] <= cycle):
            _, kind, fields, _, _ = self.trigger_pending[0]
            dut.trigger_valid_i.value = 1
            dut.trigger_i.value = encode_event(kind, fields)
        else:
            dut.trigger_valid_i.value = 0

        # Memory client
        dut.mem_req_ready_i.value = int(rng.random() < self.mem_ready)
        dut.mem_write_ready_i.value = int(rng.random() < self.write_ready)
        if self.responses and self.responses[0][0] <= cycle:
            _, slot, okay, data = self.responses.pop(0)
            dut.mem_response_valid_i.value = 1
            dut.mem_response_i.value = okay
            self.memory[slot] = data if okay else bytes(rng.randrange(256) for _ in range(64))
        else:
            dut.mem_response_valid_i.value = 0

        dut.trig_ready_i.value = int(rng.random() < self.trig_ready)
        dut.error_ready_i.value = int(rng.random() < self.error_ready)

        # Counter select
        if self.counter_request is not None:
            beam, index = self.counter_request
            dut.counter_read_i.value = REG.encode("counter_read_t",
                                                  {"valid": 1, "beam": beam, "index": index})
            self.counter_request = None
        else:
            dut.counter_read_i.value = 0

    def sample(self):
        dut = self.dut
        cycle = self.clock.cycle
        if self.in_reset:
            return
        if dut.cand_valid_i.value == 1 and dut.cand_ready_o.value == 1:
            self.checker.offer(self.cand_pending.pop(0)[1])
        if dut.trigger_valid_i.value == 1 and dut.trigger_ready_o.value == 1:
            _, kind, fields, _, filler = self.trigger_pending.pop(0)
            self.trigger_taken = cycle
            if filler:
                self.fillers += 1
            else:
                self.stream_offered.append((kind, fields))
            if kind == TRIGGER_HIT:
                self.trigger_offered.append(fields)
                self.trigger_accept_cycle.append(cycle)
            if self.watchdog is not None:
                self.watchdog.progress("trigger stream event taken")

        # Requests and write beats
        if dut.mem_req_valid_o.value == 1 and dut.mem_req_ready_i.value == 1:
            request = PKG.decode("mem_request_t", int(dut.mem_req_o.value))
            assert request["client"] == CLIENT_CAND and request["write"] == 1
            assert request["raw"] == 1 and request["search"] == 0 and request["beats"] == 1
            self.requests.append(request)
            if self.fault_cycle is not None:
                self.requests_after_fault += 1
        if dut.mem_write_valid_o.value == 1 and dut.mem_write_ready_i.value == 1:
            beat = PKG.decode("mem_write_t", int(dut.mem_write_o.value))
            assert beat["last"] == 1
            self.beats.append(beat["data"].to_bytes(64, "little"))
        while self.requests and self.beats:
            self.complete_write(self.requests.pop(0), self.beats.pop(0))

        # Host reads what the write index releases
        write_index = int(dut.ring_write_index_o.value)
        if (not self.host_blocked and write_index != self.read_index
                and self.rng.random() < self.host_rate):
            self.checker.host_reads(self.memory[self.read_index])
            self.read_index = (self.read_index + 1) % self.ring_size

        if dut.ring_fault_o.value == 1 and self.fault_cycle is None:
            self.fault_cycle = cycle
            dut._log.info("ring faulted at cycle %d", cycle)

        # Trigger port, held stable while not taken
        if dut.trig_valid_o.value == 1:
            data = int(dut.trig_data_o.value)
            if self.held_record is not None:
                assert data == self.held_record, "trigger record changed while not taken"
            if dut.trig_ready_i.value == 1:
                self.records.append(PKG.decode("trigger_t", data))
                self.held_record = None
                if self.watchdog is not None:
                    self.watchdog.progress("trigger record sent")
            else:
                self.held_record = data
        if dut.error_valid_o.value == 1 and dut.error_ready_i.value == 1:
            self.errors.append(PKG.decode("error_event_t", int(dut.error_o.value)))
        if dut.cand_overflow_o.value == 1:
            self.overflow_pulses += 1

        # Dropped events only add up, at most one per source a cycle
        lost = int(dut.error_lost_o.value)
        assert 0 <= lost - self.error_lost <= EVENT_SOURCES, \
            f"error_lost_o stepped from {self.error_lost} to {lost}"
        self.error_lost = lost
        self.counter_trace[cycle] = int(dut.counter_data_o.value)

    def complete_write(self, request, data):
        slot = request["beat_addr"] - RING_BASE // BEAT
        assert 0 <= slot < self.ring_size, f"write outside the ring at slot {slot}"
        attempt = self.attempts.get(slot, 0)
        self.attempts[slot] = attempt + 1
        okay = 0 if self.fail(slot, attempt) else 1
        due = max(self.clock.cycle + self.rng.randint(*self.delay), self.last_due + 1)
        self.last_due = due
        self.responses.append((due, slot, okay, data))

    def send(self, candidates, gap=(0, 0)):
        cycle = max([self.clock.cycle] + [entry[0] for entry in self.cand_pending])
        for candidate in candidates:
            cycle += self.rng.randint(*gap)
            self.cand_pending.append((cycle, candidate))

    def send_triggers(self, events, gap=(0, 0)):
        self.send_stream([(TRIGGER_HIT, event) for event in events], gap)

    def send_stream(self, events, gap=(0, 0)):
        """Queue trigger and progress events in order, as (kind, candidate fields).

        A progress move that is not a small step forward comes one walk over every beam after
        the event before it. So the block has dropped every end that the progress passed
        before the move can bring the end back in front of a trigger. A real nsp_cluster spends
        far longer than that on the items around a jump. The events after a jump follow at
        once, so that their decisions meet ends that the walk has not reached yet."""
        cycle = max([self.clock.cycle] + [entry[0] for entry in self.trigger_pending])
        for kind, fields in events:
            cycle += self.rng.randint(*gap)
            pause = 0
            if kind == TRIGGER_PROGRESS and self.last_progress is not None and \
                    not 0 <= time_difference(fields["sample_time"], self.last_progress) <= MAX_SPAN:
                pause = self.leave_walk_time(cycle)
            if kind == TRIGGER_PROGRESS:
                self.last_progress = fields["sample_time"]
            self.trigger_pending.append((cycle, kind, fields, pause, False))

    def leave_walk_time(self, cycle):
        """Leave the block the time of one walk, and return the pause of the next event.

        With the chance `walk_fill` the time is filled with progress events back to back that
        repeat the last progress, so the walk must take its cycles from the event stream.
        Otherwise the next event waits that many cycles after the block takes the one before."""
        walk = WALK_CYCLES + WALK_MARGIN
        if self.rng.random() >= self.walk_fill:
            return walk
        filler = progress_event(self.last_progress)
        for _ in range(walk):
            self.trigger_pending.append((cycle, TRIGGER_PROGRESS, filler, 0, True))
        return 0

    def forget_traffic(self):
        """Clear every queue and record of the bench, for a reset of the block."""
        self.cand_pending.clear()
        self.trigger_pending.clear()
        self.requests.clear()
        self.beats.clear()
        self.responses.clear()
        self.memory.clear()
        self.attempts.clear()
        self.read_index = 0
        self.last_due = 0
        self.checker = RingChecker()
        self.trigger_offered.clear()
        self.stream_offered.clear()
        self.trigger_taken = 0
        self.last_progress = None
        self.fillers = 0
        self.records.clear()
        self.errors.clear()
        self.held_record = None
        self.overflow_pulses = 0
        self.error_lost = 0

    async def run(self, cycles):
        for _ in range(cycles):
            await self.step()

    async def drain(self, limit=20000):
        """Run until inputs, memory and host are idle."""
        quiet = 0
        for _ in range(limit):
            await self.step()
            busy = (self.cand_pending or self.trigger_pending or self.responses or self.requests
                    or int(self.dut.ring_write_index_o.value) != self.read_index
                    or self.dut.trig_valid_o.value == 1 or self.dut.mem_req_valid_o.value == 1)
            quiet = 0 if busy else quiet + 1
            if quiet > 40:
                return
        raise AssertionError("traffic did not drain")

    async def read_counter(self, index, beam=0):
        """Select a counter and return the data seen exactly two cycles later."""
        await self.run(3)
        self.counter_request = (beam, index)
        await self.step()
        select_cycle = self.clock.cycle
        await self.run(3)
        assert self.counter_trace[select_cycle] == 0, "counter data before the select"
        assert self.counter_trace[select_cycle + 1] == 0, "counter data one cycle early"
        assert self.counter_trace[select_cycle + 3] == 0, "counter data held too long"
        return self.counter_trace[select_cycle + 2]

    async def check_counters(self, candidates_per_beam, cand_overflow, triggers_per_beam=None,
                             holdoff_per_beam=None, trigger_overflow=0):
        for beam in range(MAX_BEAMS):
            value = await self.read_counter(COUNT_CANDIDATES, beam)
            assert value == candidates_per_beam.get(beam, 0), \
                f"CANDIDATES beam {beam}: {value}, expected {candidates_per_beam.get(beam, 0)}"
            if triggers_per_beam is not None:
                value = await self.read_counter(COUNT_TRIGGERS, beam)
                assert value == triggers_per_beam.get(beam, 0), f"TRIGGERS beam {beam}: {value}"
            if holdoff_per_beam is not None:
                value = await self.read_counter(COUNT_HOLDOFF, beam)
                assert value == holdoff_per_beam.get(beam, 0), \
                    f"TRIGGER_HOLDOFF beam {beam}: {value}, expected {holdoff_per_beam.get(beam, 0)}"
        for beam in range(MAX_BEAMS):
            value = await self.read_counter(COUNT_CAND_OVERFLOW, beam)
            assert value == cand_overflow, f"CAND_OVERFLOW {value}, expected {cand_overflow}"
        value = await self.read_counter(COUNT_TRIGGER_OVERFLOW, MAX_BEAMS - 1)
        assert value == trigger_overflow, f"TRIGGER_OVERFLOW {value}, expected {trigger_overflow}"
        assert await self.read_counter(COUNT_RECEIVED, 0) == 0, "foreign counter index answered"
        self.dut._log.info("counters match the model")

    def errors_of(self, kind):
        return [event for event in self.errors if event["kind"] == kind]


def expected_triggers(bench, model, queued=None):
    """Replay the events that the block took through the model and return its records."""
    records = []
    position = 0
    for kind, event in bench.stream_offered:
        if kind == TRIGGER_PROGRESS:
            model.progress(event["sample_time"])
            continue
        record = model.offer(event, True if queued is None else queued(position))
        position += 1
        if record is not None:
            records.append(record)
    return records


def compare_records(records, expected):
    """Assert that the trigger records equal the model's, field by field and in number."""
    for index, (record, want) in enumerate(zip(records, expected)):
        assert record == want, f"record {index}: {record}, expected {want}"
    assert len(records) == len(expected), \
        f"{len(records)} records, expected {len(expected)}: " \
        f"{[record['sample_time'] for record in records]}"


def records_per_beam(records):
    """Count the trigger records of each beam."""
    counts = {}
    for record in records:
        counts[record["beam"]] = counts.get(record["beam"], 0) + 1
    return counts


@cocotb.test()
async def descriptors_random(dut):
    """Random candidates through a wrapping ring with random memory and host timing."""
    bench = Bench(dut, seed=cocotb.RANDOM_SEED, ring_size=7)
    await bench.start()
    rng = random.Random(cocotb.RANDOM_SEED + 5)
    candidates = [random_candidate(rng) for _ in range(200)]
    bench.send(candidates, gap=(0, 12))
    await bench.drain()
    lost = bench.checker.settle()
    dut._log.info("%d candidates, %d written, %d lost", len(candidates),
                  bench.checker.normals(), lost)
    assert lost == 0, "candidates lost although the host kept up"
    assert len(bench.errors) == 0
    await bench.check_counters(bench.checker.normals_per_beam, 0)


@cocotb.test()
async def ring_full_burst(dut):
    """A burst while the host reads nothing: drops are counted and reported afterwards."""
    size = 6
    bench = Bench(dut, seed=12, ring_size=size)
    bench.host_blocked = True
    await bench.start()
    rng = random.Random(6)
    burst = [random_candidate(rng) for _ in range(48)]
    bench.send(burst)
    await bench.run(400)
    assert int(dut.ring_write_index_o.value) == size - 1, "ring did not fill to RING_SIZE - 1"
    drops = bench.errors_of(ERR_CAND_OVERFLOW)
    dut._log.info("ring full with %d candidates dropped", len(drops))
    assert len(drops) > 0

    bench.host_blocked = False
    await bench.drain()
    seen = bench.checker.seen
    normal_before = size - 1
    assert all(kind == 0 for kind, _ in seen[:normal_before])
    kind, lost = seen[normal_before]
    assert kind == 1, "no overflow descriptor after the ring drained"
    queued = len(seen) - normal_before - 1
    assert all(kind == 0 for kind, _ in seen[normal_before + 1:])
    kept = normal_before + queued
    assert lost == len(burst) - kept
    assert bench.checker.next_candidate == kept and bench.checker.skipped == []
    assert bench.checker.settle() == lost
    dropped = burst[kept:]
    assert [(event["beam"], event["grain"]) for event in drops] == \
        [(c["beam"], grain_of(c)) for c in dropped], "overflow events name the wrong candidates"
    assert all(event["unit"] == UNIT_CAND for event in drops)
    assert bench.overflow_pulses == lost
    dut._log.info("overflow descriptor carried %d lost candidates, %d were queued", lost, queued)

    # A second burst with the host reading loses nothing
    more = [random_candidate(rng) for _ in range(30)]
    bench.send(more, gap=(2, 6))
    await bench.drain()
    assert bench.checker.settle() == lost
    await bench.check_counters(bench.checker.normals_per_beam, lost)


@cocotb.test()
async def ring_retry_recovers(dut):
    """Failed writes within RING_RETRIES are rewritten and the host sees every descriptor."""
    bench = Bench(dut, seed=13, ring_size=9, retries=2)
    failures = {(1, 0), (2, 0), (2, 1), (5, 0)}
    bench.fail = lambda slot, attempt: (slot, attempt) in failures and bench.clock.cycle < 3000
    await bench.start()
    rng = random.Random(7)
    candidates = [random_candidate(rng) for _ in range(24)]
    bench.send(candidates, gap=(0, 3))
    await bench.drain()
    assert bench.checker.settle() == 0
    assert bench.fault_cycle is None, "ring faulted within its retries"
    ring_errors = bench.errors_of(ERR_RING_WRITE)
    assert sorted(event["detail"] for event in ring_errors) == [1, 2, 2, 5]
    for event in ring_errors:
        candidate = candidates[event["detail"]]
        assert (event["beam"], event["grain"]) == (candidate["beam"], grain_of(candidate))
    await bench.check_counters(bench.checker.normals_per_beam, 0)


@cocotb.test()
async def ring_fault_and_clear(dut):
    """A slot that fails past its retries faults the ring; a clear sets it up again."""
    retries = 2
    bench = Bench(dut, seed=14, ring_size=8, retries=retries)
    bad_slot = 3
    failing = [True]
    bench.fail = lambda slot, attempt: slot == bad_slot and failing[0]
    await bench.start()
    rng = random.Random(8)
    first = [random_candidate(rng) for _ in range(16)]
    bench.send(first, gap=(1, 4))
    await bench.run(600)
    assert bench.fault_cycle is not None, "ring never faulted"
    assert int(dut.ring_write_index_o.value) == bad_slot, "write index moved past the failed slot"
    assert bench.read_index == bad_slot and bench.checker.normals() == bad_slot
    assert bench.requests_after_fault <= 1, "slots were issued after the fault"
    ring_errors = bench.errors_of(ERR_RING_WRITE)
    assert len(ring_errors) == retries + 1, f"{len(ring_errors)} ring errors"
    assert all(event["detail"] == bad_slot for event in ring_errors)
    assert (ring_errors[0]["beam"], ring_errors[0]["grain"]) == \
        (first[bad_slot]["beam"], grain_of(first[bad_slot]))

    # Writes stop while faulted and new candidates are dropped
    requests = sum(bench.attempts.values())
    late = [random_candidate(rng) for _ in range(5)]
    bench.send(late, gap=(1, 2))
    await bench.run(200)
    assert sum(bench.attempts.values()) == requests, "a write was issued while faulted"
    assert int(dut.ring_write_index_o.value) == bad_slot
    assert len(bench.errors_of(ERR_CAND_OVERFLOW)) == len(late)

    # Set the ring up again with the read index at 0, and read once the fault is gone
    bench.host_blocked = True
    bench.attempts = {}
    failing[0] = False
    bench.read_index = 0
    await bench.run(2)
    bench.clear_request = True
    await bench.run(100)
    assert dut.ring_fault_o.value == 0, "clear left the ring faulted"
    bench.fault_cycle = None
    bench.checker.restart()
    bench.host_blocked = False
    after = [random_candidate(rng) for _ in range(6)]
    bench.send(after, gap=(1, 3))
    await bench.drain()
    assert bench.fault_cycle is None, "ring faulted again after the clear"
    lost = bench.checker.settle()
    kind, count = bench.checker.seen[bad_slot]
    assert bench.checker.next_seq == len(bench.checker.seen) - bad_slot
    assert kind == 1 and count == lost, "first descriptor after the clear is not the overflow"
    dut._log.info("clear re-armed the ring, %d candidates reported lost", lost)
    await bench.check_counters(bench.checker.normals_per_beam, lost)


@cocotb.test()
async def trigger_holdoff(dut):
    """Hold-off per beam, dump windows and counts, with random port back-pressure."""
    holdoff, pre, post = 100, 20, 3000
    bench = Bench(dut, seed=15, holdoff=holdoff, dump_pre=pre, dump_post=post)
    await bench.start()
    rng = random.Random(9)
    events = []
    time = 5000
    for _ in range(40):
        time += rng.randrange(0, 120)
        event = random_candidate(rng, time=time)
        events.append(event)
        # Same beam in the next cycles, inside and outside the hold-off
        if rng.random() < 0.3:
            for step in (rng.randrange(holdoff), holdoff + rng.randrange(3)):
                events.append(dict(event, sample_time=event["sample_time"] + step))
    bench.send_triggers(events[:20], gap=(6, 14))
    bench.send_triggers(events[20:], gap=(1, 3))
    bench.trig_ready = 0.7
    await bench.drain()
    model = TriggerModel(holdoff, pre, post)
    expected = expected_triggers(bench, model)
    assert bench.records == expected, "trigger records differ from the model"
    triggers = records_per_beam(expected)
    dut._log.info("%d events, %d records, %d held off", len(events), len(expected),
                  sum(model.holdoff_count.values()))
    assert sum(model.holdoff_count.values()) > 0
    await bench.check_counters({}, 0, triggers, model.holdoff_count, 0)

    # A port that stalls for a few cycles at a time keeps every record
    bench.trig_ready = 0.3
    more = [random_candidate(rng, time=time + 1000 + 400 * index) for index in range(20)]
    bench.send_triggers(more, gap=(10, 20))
    await bench.drain()
    expected += [model.offer(event) for event in more]
    assert bench.records == expected


@cocotb.test()
async def trigger_epochs(dut):
    """Each record takes the hold-off and dump window of its own event's epoch."""
    epochs = [
        {"trigger_holdoff": 40, "dump_pre": 16, "dump_post": 16},
        {"trigger_holdoff": 0, "dump_pre": 0, "dump_post": 0},
        {"trigger_holdoff": 300, "dump_pre": 900, "dump_post": 5},
        {"trigger_holdoff": 7, "dump_pre": 3, "dump_post": 2000},
    ]
    bench = Bench(dut, seed=17, epochs=epochs)
    await bench.start()
    rng = random.Random(11)

    # Send events of mixed epochs back to back, so each pipeline stage holds another epoch
    events = []
    time = 4000
    for _ in range(60):
        time += rng.randrange(0, 200)
        events.append(dict(random_candidate(rng, time=time), epoch=rng.randrange(NUM_EPOCHS)))
    bench.send_triggers(events, gap=(0, 2))
    bench.trig_ready = 0.8
    await bench.drain()

    # Compare with the model
    model = TriggerModel(0, 0, 0, epochs=epochs)
    expected = expected_triggers(bench, model)
    epochs_seen = {event["epoch"] for event in bench.trigger_offered}
    dut._log.info("%d events of epochs %s, %d records, %d held off", len(events),
                  sorted(epochs_seen), len(expected), sum(model.holdoff_count.values()))
    assert len(epochs_seen) == NUM_EPOCHS
    assert sum(model.holdoff_count.values()) > 0
    compare_records(bench.records, expected)
    await bench.check_counters({}, 0, records_per_beam(expected), model.holdoff_count, 0)


def wrap_event(rng, beam, time, epoch, sweep):
    """A trigger event of one beam, its sample time taken modulo 2^35."""
    event = random_candidate(rng, time=time % TIME_MODULUS)
    event.update(beam=beam, epoch=epoch, sweep=sweep)
    return event


Progress = collections.namedtuple("Progress", "time beam", defaults=(0,))


async def run_plan(bench, batches, seed):
    """Send batches of triggers (beam, epoch, time, sweep, sent) and progress events, each
    batch with its own gap in cycles, and check records and counts.

    `sent` is the outcome that Trigger records in *Search* gives, stated by hand. The model
    must reach the same outcome before the block is compared with it. Returns the records."""
    rng = random.Random(seed)
    plan = [entry for _, entries in batches for entry in entries]

    # Check the model against the stated outcome
    model = TriggerModel(0, 0, 0, epochs=bench.epochs)
    events = []
    for entry in plan:
        if isinstance(entry, Progress):
            events.append((TRIGGER_PROGRESS, progress_event(entry.time, entry.beam)))
            model.progress(entry.time % TIME_MODULUS)
            continue
        beam, epoch, time, sweep, sent = entry
        event = wrap_event(rng, beam, time, epoch, sweep)
        events.append((TRIGGER_HIT, event))
        passed = model.offer(event) is not None
        assert passed == sent, f"model {'sends' if passed else 'holds'} beam {beam} time {time}"
    stated = [entry for entry in plan if not isinstance(entry, Progress)]
    bench.dut._log.info("model agrees with the %d stated outcomes, %d ends dropped, %d triggers "
                        "sent because their end was dropped", len(stated), model.drops,
                        model.lapsed)

    # Send every batch and drain
    position = 0
    for gap, entries in batches:
        bench.send_stream(events[position:position + len(entries)], gap=gap)
        position += len(entries)
    await bench.drain()
    assert bench.stream_offered == events, "the block did not take every event"

    # Compare records with the model
    expected = expected_triggers(bench, TriggerModel(0, 0, 0, epochs=bench.epochs))
    compare_records(bench.records, expected)
    triggers, held = {}, {}
    for beam, _, _, _, sent in stated:
        counts = triggers if sent else held
        counts[beam] = counts.get(beam, 0) + 1
    bench.dut._log.info("%d records match the model, triggers %s, held off %s",
                        len(expected), triggers, held)
    await bench.check_counters({}, 0, triggers, held, 0)
    return bench.records


@cocotb.test()
async def trigger_wrap_pair(dut):
    """Triggers just before and just after the wrap of the sample time, more than the hold-off
    apart, are all sent, with dump windows that wrap."""
    holdoff, pre, post = 30, 20, 100
    bench = Bench(dut, seed=21, holdoff=holdoff, dump_pre=pre, dump_post=post)
    bench.trig_ready = 0.7
    await bench.start()
    wrap = TIME_MODULUS
    before = [
        (0, 0, wrap - 35, 12, True),
        (1, 0, wrap - 31, 40, True),
        (2, 0, wrap - 1, 0, True),
        (3, 0, wrap - 200, 100, True),
    ]
    after = [
        (0, 0, 316, 600, True),
        (1, 0, 0, 3, True),
        (2, 0, 30, (1 << SWEEP_W) - 1, True),
        (3, 0, 2000, 5, True),
    ]
    dut._log.info("four beams, one trigger before the wrap and one after it")
    records = await run_plan(bench, [((6, 12), before), ((0, 0), after)], seed=22)

    # Check dump windows by the Trigger record table
    windows = [(record["beam"], record["sample_time"], record["dump_start"],
                record["dump_length"]) for record in records]
    assert windows == [
        (0, wrap - 35, wrap - 67, 133),
        (1, wrap - 31, wrap - 91, 161),
        (2, wrap - 1, wrap - 21, 121),
        (3, wrap - 200, wrap - 320, 221),
        (0, 316, wrap - 304, 721),
        (1, 0, wrap - 23, 124),
        (2, 30, wrap - (1 << SWEEP_W) + 11, (1 << SWEEP_W) + 120),
        (3, 2000, 1975, 126),
    ], f"dump windows {windows}"
    dut._log.info("dump windows across the wrap match the Trigger record table")


@cocotb.test()
async def trigger_wrap_held(dut):
    """A trigger after the wrap within the hold-off of one before it is held off and counted,
    up to the end of the hold-off, for hold-offs of 30, 65,535 and 1."""
    epochs = [
        {"trigger_holdoff": 30, "dump_pre": 16, "dump_post": 16},
        {"trigger_holdoff": 65535, "dump_pre": 0, "dump_post": 0},
        {"trigger_holdoff": 1, "dump_pre": 5, "dump_post": 7},
        {"trigger_holdoff": 0, "dump_pre": 0, "dump_post": 0},
    ]
    bench = Bench(dut, seed=23, epochs=epochs)
    bench.trig_ready = 0.7
    await bench.start()
    wrap = TIME_MODULUS
    steps = [(wrap - 10, True), (wrap - 1, False), (0, False), (19, False), (20, True),
             (49, False), (50, True)]
    spaced = [(0, 0, time, 64, sent) for time, sent in steps]
    back_to_back = [(1, 0, time, 64, sent) for time, sent in steps]
    widest = [(2, 1, wrap - 100, 9, True), (2, 1, 0, 9, False), (2, 1, 65434, 9, False),
              (2, 1, 65435, 9, True), (2, 1, 65436, 9, False)]
    narrowest = [(3, 2, wrap - 1, 2, True), (3, 2, wrap - 1, 2, False), (3, 2, 0, 2, True),
                 (3, 2, 0, 2, False), (3, 2, 1, 2, True)]
    dut._log.info("beam 0 spaced, beam 1 back to back, beam 2 at hold-off 65,535, beam 3 at 1")
    await run_plan(bench, [((6, 12), spaced), ((0, 0), back_to_back), ((2, 4), widest),
                           ((0, 0), narrowest)], seed=24)


@cocotb.test()
async def trigger_wrap_end(dut):
    """A trigger within the hold-off of the wrap, so that its hold-off end wraps, leaves the
    later triggers of its beam to pass."""
    epochs = [{"trigger_holdoff": 30, "dump_pre": 8, "dump_post": 8}] * 2 + \
        [{"trigger_holdoff": 4000, "dump_pre": 8, "dump_post": 8}] * 2
    bench = Bench(dut, seed=25, epochs=epochs)
    bench.trig_ready = 0.7
    await bench.start()
    wrap = TIME_MODULUS
    last_sample = [(0, 0, wrap - 1, 7, True), (0, 0, 28, 7, False), (0, 0, 29, 7, True),
                   (0, 1, 1000, 7, True), (0, 1, 5000, 7, True), (0, 0, 1 << 20, 7, True),
                   (0, 1, 1 << 33, 7, True)]
    end_at_zero = [(1, 0, wrap - 30, 300, True), (1, 0, 0, 300, True), (1, 0, 29, 300, False),
                   (1, 0, 30, 300, True), (1, 0, 1000, 300, True)]
    long_holdoff = [(2, 2, wrap - 3999, 50, True), (2, 2, 0, 50, False), (2, 2, 1, 50, True),
                    (2, 3, 4000, 50, False), (2, 3, 4001, 50, True), (2, 3, 9000, 50, True)]
    back_to_back = [(3, 0, wrap - 29, 1, True), (3, 0, 0, 1, False), (3, 0, 1, 1, True),
                    (3, 0, 2, 1, False), (3, 0, 31, 1, True)]
    dut._log.info("hold-off ends that wrap, at 29, 0, 1 and 1")
    await run_plan(bench, [((6, 12), last_sample), ((3, 8), end_at_zero),
                           ((2, 5), long_holdoff), ((0, 0), back_to_back)], seed=26)


@cocotb.test()
async def trigger_wrap_beams(dut):
    """Every beam keeps its own hold-off across the wrap: one beam's wrapped hold-off holds
    no trigger of another beam."""
    holdoff = 100
    bench = Bench(dut, seed=27, holdoff=holdoff, dump_pre=40, dump_post=40)
    bench.trig_ready = 0.6
    await bench.start()
    wrap = TIME_MODULUS
    plan = [
        (0, 0, wrap - 20, 10, True),
        (1, 0, wrap - 500, 11, True),
        (3, 0, wrap - 60, 12, True),
        (2, 0, 10, 13, True),
        (1, 0, 5, 14, True),
        (0, 0, 50, 15, False),
        (2, 0, 60, 16, False),
        (3, 0, 40, 17, True),
        (1, 0, 50, 18, False),
        (0, 0, 79, 19, False),
        (0, 0, 80, 20, True),
        (2, 0, 110, 21, True),
        (3, 0, 139, 22, False),
        (1, 0, 105, 23, True),
        (3, 0, 140, 24, True),
        (2, 0, 150, 25, False),
        (0, 0, 179, 26, False),
    ]
    dut._log.info("%d triggers of %d beams around the wrap, interleaved", len(plan), MAX_BEAMS)
    await run_plan(bench, [((0, 3), plan)], seed=28)


@cocotb.test()
async def trigger_wrap_random(dut):
    """Random triggers of every beam and epoch across the wrap of the sample time."""
    epochs = [
        {"trigger_holdoff": 30, "dump_pre": 20, "dump_post": 100},
        {"trigger_holdoff": 0, "dump_pre": 0, "dump_post": 0},
        {"trigger_holdoff": 300, "dump_pre": 2000, "dump_post": 16000},
        {"trigger_holdoff": 7, "dump_pre": 65535, "dump_post": 3},
    ]
    bench = Bench(dut, seed=cocotb.RANDOM_SEED, epochs=epochs)
    bench.trig_ready = 0.8
    await bench.start()
    rng = random.Random(cocotb.RANDOM_SEED + 29)

    # Walk the sample time across the wrap, with events slightly out of time order
    events = []
    time = TIME_MODULUS - 3000
    for _ in range(200):
        time += rng.randrange(0, 40)
        jitter = rng.randrange(-20, 21)
        events.append(dict(random_candidate(rng, time=(time + jitter) % TIME_MODULUS),
                           epoch=rng.randrange(NUM_EPOCHS)))
    bench.send_triggers(events, gap=(1, 4))
    await bench.drain()
    assert bench.trigger_offered == events

    # Compare with the model
    model = TriggerModel(0, 0, 0, epochs=epochs)
    expected = expected_triggers(bench, model)
    compare_records(bench.records, expected)
    after = [record for record in expected if record["sample_time"] < TIME_MODULUS // 2]
    dut._log.info("%d events, %d records, %d after the wrap, %d held off", len(events),
                  len(expected), len(after), sum(model.holdoff_count.values()))
    assert after and len(after) < len(expected), "records do not lie on both sides of the wrap"
    assert sum(model.holdoff_count.values()) > 0
    await bench.check_counters({}, 0, records_per_beam(expected), model.holdoff_count, 0)


@cocotb.test()
async def trigger_backpressure(dut):
    """A blocked trigger port: the queue keeps the oldest records and counts the rest."""
    bench = Bench(dut, seed=16, dump_pre=7, dump_post=9)
    bench.trig_ready = 0.0
    await bench.start()
    rng = random.Random(10)
    events = [random_candidate(rng, time=1000 + index) for index in range(30)]
    bench.send_triggers(events)
    await bench.run(200)
    assert bench.records == []
    bench.trig_ready = 1.0
    await bench.drain()
    kept = len(bench.records)
    model = TriggerModel(0, 7, 9)
    assert kept > 0
    assert bench.records == [model.record(event) for event in events[:kept]]
    lost = events[kept:]
    drops = bench.errors_of(ERR_TRIGGER_OVERFLOW)
    assert [(event["beam"], event["grain"]) for event in drops] == \
        [(event["beam"], grain_of(event)) for event in lost]
    assert bench.overflow_pulses == len(lost)
    dut._log.info("%d records kept, %d counted as overflow", kept, len(lost))
    triggers = records_per_beam(bench.records)
    await bench.check_counters({}, 0, triggers, {}, len(lost))


@cocotb.test()
async def event_queues_overflow(dut):
    """Candidate and trigger overflows while the event port is blocked: every overflow event
    either leaves on the port or is counted on error_lost_o."""
    size = 6
    bench = Bench(dut, seed=17, ring_size=size)
    bench.host_blocked = True
    bench.trig_ready = 0.0
    bench.error_ready = 0.0
    await bench.start()
    rng = random.Random(18)
    burst = [random_candidate(rng) for _ in range(48)]
    events = [random_candidate(rng, time=2000 + 8 * index) for index in range(30)]
    bench.send(burst)
    bench.send_triggers(events)
    await bench.run(400)
    assert bench.errors == [], "events left while the event port was blocked"
    dut._log.info("%d overflow events counted as lost while the port was blocked",
                  bench.error_lost)

    bench.host_blocked = False
    bench.trig_ready = 1.0
    bench.error_ready = 1.0
    await bench.drain()

    # Candidates and triggers lost, from what the host and the trigger port saw
    seen = bench.checker.seen
    kind, lost = seen[size - 1]
    assert kind == 1, "no overflow descriptor after the ring drained"
    kept = len(burst) - lost
    assert bench.checker.next_candidate == kept and bench.checker.skipped == []
    dropped = burst[kept:]
    records = len(bench.records)
    assert bench.records == [TriggerModel(0, 0, 0).record(event) for event in events[:records]]
    lost_triggers = events[records:]

    # Each queue keeps its oldest events, and the rest are counted
    cand_events = bench.errors_of(ERR_CAND_OVERFLOW)
    trigger_events = bench.errors_of(ERR_TRIGGER_OVERFLOW)
    assert [(event["beam"], event["grain"]) for event in cand_events] == \
        [(c["beam"], grain_of(c)) for c in dropped[:len(cand_events)]]
    assert [(event["beam"], event["grain"]) for event in trigger_events] == \
        [(e["beam"], grain_of(e)) for e in lost_triggers[:len(trigger_events)]]
    cand_missing = len(dropped) - len(cand_events)
    trigger_missing = len(lost_triggers) - len(trigger_events)
    dut._log.info("%d candidates lost, %d logged; %d triggers lost, %d logged; error_lost_o %d",
                  len(dropped), len(cand_events), len(lost_triggers), len(trigger_events),
                  bench.error_lost)
    assert cand_missing > 0, "the candidate overflow queue never overflowed"
    assert trigger_missing > 0, "the trigger overflow queue never overflowed"
    assert bench.error_lost == cand_missing + trigger_missing, \
        f"error_lost_o {bench.error_lost}, expected {cand_missing + trigger_missing}"

    triggers = records_per_beam(bench.records)
    await bench.check_counters(bench.checker.normals_per_beam, lost, triggers, {},
                               len(lost_triggers))


@cocotb.test()
async def reset_in_traffic(dut):
    """Reset in mid-traffic, then inputs offered in the first cycle after reset."""
    bench = Bench(dut, seed=cocotb.RANDOM_SEED, ring_size=5, holdoff=10)
    bench.trig_ready = 0.6
    await bench.start()
    rng = random.Random(cocotb.RANDOM_SEED + 11)
    bench.send([random_candidate(rng) for _ in range(40)], gap=(0, 2))
    bench.send_triggers([random_candidate(rng) for _ in range(20)], gap=(0, 3))
    await bench.run(rng.randrange(40, 80))

    # Reset alone, between clock edges
    await bench.clock.assert_reset()
    bench.in_reset = True
    bench.drive_idle()
    for _ in range(4):
        await FallingEdge(dut.clk_i)
        await ReadOnly()
        for name in ("cand_ready_o", "trigger_ready_o", "mem_req_valid_o", "mem_write_valid_o",
                     "trig_valid_o", "error_valid_o", "ring_fault_o", "init_done_o",
                     "error_lost_o"):
            assert getattr(dut, name).value == 0, f"{name} high in reset"
    bench.forget_traffic()

    # Offer a candidate and a trigger in the first cycle after the release
    first = random_candidate(rng)
    trigger = random_candidate(rng)
    await FallingEdge(dut.clk_i)
    dut.rst_ni.value = 1
    bench.in_reset = False
    bench.cand_pending.append((0, first))
    bench.trigger_pending.append((0, TRIGGER_HIT, trigger, 0, False))
    dut.cand_valid_i.value = 1
    dut.cand_i.value = PKG.encode("candidate_t", first)
    dut.trigger_valid_i.value = 1
    dut.trigger_i.value = encode_event(TRIGGER_HIT, trigger)
    await ReadOnly()
    assert int(dut.ring_write_index_o.value) == 0
    assert dut.cand_ready_o.value == 0, "candidate taken before initialization"
    await bench.initialize()
    bench.trig_ready = 1.0
    await bench.drain()
    assert bench.checker.offered == [first]
    assert bench.checker.seen == [(0, 0)]
    assert bench.records == [TriggerModel(10, 0, 0).record(trigger)]
    await bench.check_counters({first["beam"]: 1}, 0, {trigger["beam"]: 1}, {}, 0)


def jumps(start, target, count):
    """Progress times from `start` to `target` in `count` forward moves, each under 2^34 samples
    and on a grain boundary but the last."""
    move = (target - start) % TIME_MODULUS
    points = [(start + move * step // count) // GRAIN_SAMPLES * GRAIN_SAMPLES % TIME_MODULUS
              for step in range(1, count)] + [target % TIME_MODULUS]
    previous = start
    for point in points:
        assert 0 < (point - previous) % TIME_MODULUS < TIME_MODULUS // 2, "jump of half the wrap"
        previous = point
    return points


@cocotb.test()
async def holdoff_lapse_forward(dut):
    """Forward jumps under 2^34 samples each carry the sample time past the hold-off ends.

    Beam 0 next triggers 2^34 + 13,969 samples after its end, and beams 1 and 3 nearly a whole
    wrap after theirs, where their ends lie 100 and 65,598 samples after the trigger and would
    hold it off had the progress not dropped them. Beam 2 triggers twice after each of the first
    two jumps, so an end set after a jump still holds off."""
    epochs = [{"trigger_holdoff": 30, "dump_pre": 16, "dump_post": 16},
              {"trigger_holdoff": 65535, "dump_pre": 16, "dump_post": 16}] * 2
    bench = Bench(dut, seed=41, epochs=epochs)
    bench.trig_ready = 0.7
    await bench.start()
    jump = (1 << 33) + 7000
    start = 33_112
    first, second, third = [start + step * jump for step in (1, 2, 3)]
    plan = [
        Progress(start),
        (0, 0, 33_118, 64, True),
        (0, 0, 33_130, 64, False),
        (1, 0, 33_119, 64, True),
        (3, 1, 33_113, 64, True),
        Progress(start + 8),
        (2, 0, start + 9, 64, True),
        Progress(first),
        (2, 0, first + 3, 64, True),
        (2, 0, first + 5, 64, False),
        Progress(second),
        (0, 0, second + 5, 64, True),
        (0, 0, second + 12, 64, False),
        Progress(second + 8),
        (2, 0, second + 9, 64, True),
        (2, 0, second + 10, 64, False),
        Progress(third),
        Progress(33_040),
        (1, 0, 33_049, 64, True),
        (3, 1, 33_050, 64, True),
        (1, 0, 33_060, 64, False),
        (3, 1, 33_051, 64, False),
    ]
    dut._log.info("four forward jumps of about 2^33 samples, the last one past the wrap")
    await run_plan(bench, [((0, 3), plan)], seed=42)


@cocotb.test()
async def holdoff_lapse_quiet_beam(dut):
    """Beams 2 and 3 stay quiet, as if off, while the items of beams 0 and 1 carry the progress
    past their ends by more than half the wrap. Beam 3 then triggers 2^34 + 40,938 samples
    after its end, and beam 2 a whole wrap later, 1,000 samples before its end. Progress events
    back to back fill the time around each jump, so the walk takes its cycles from the event
    stream."""
    epochs = [{"trigger_holdoff": 30, "dump_pre": 8, "dump_post": 8},
              {"trigger_holdoff": 65535, "dump_pre": 8, "dump_post": 8}] * 2
    bench = Bench(dut, seed=43, epochs=epochs)
    bench.trig_ready = 0.7
    bench.walk_fill = 1.0
    await bench.start()
    plan = [
        Progress(800, 0),
        Progress(800, 1),
        (3, 0, 803, 32, True),
        (2, 1, 805, 32, True),
        (0, 0, 806, 32, True),
        Progress(808, 0),
        (0, 0, 810, 32, False),
        Progress(808, 1),
        (1, 0, 812, 32, True),
    ]

    # Items of beams 0 and 1 at each jump, each beam held off once
    def items(time):
        return [
            Progress(time, 0),
            (0, 0, time + 2, 32, True),
            (0, 0, time + 4, 32, False),
            Progress(time, 1),
            (1, 0, time + 5, 32, True),
            Progress(time + 8, 0),
            Progress(time + 8, 1),
            (1, 0, time + 9, 32, False),
        ]

    half_wrap_later = 833 + (1 << 34) + 40_935
    for time in jumps(808, half_wrap_later, 3):
        plan += items(time)
    plan += [
        (3, 0, half_wrap_later + 3, 32, True),
        (3, 0, half_wrap_later + 6, 32, False),
    ]
    wrap_later = 65_336
    for time in jumps(half_wrap_later + 8, wrap_later, 3):
        plan += items(time)
    plan += [
        (2, 1, wrap_later + 4, 32, True),
        (2, 1, wrap_later + 9, 32, False),
    ]
    dut._log.info("quiet beams 2 and 3 across %d progress events",
                  sum(isinstance(entry, Progress) for entry in plan))
    await run_plan(bench, [((0, 3), plan)], seed=44)


@cocotb.test()
async def holdoff_ends_across_progress(dut):
    """Ends keep counting across progress steps and jumps that stay short of the drop bounds,
    across the wrap of the sample time too, so no trigger within a hold-off is sent. Beam 3's
    end lies 2^16 - 1 samples before a progress and is kept, beam 2's lies 2^16 before it and
    is dropped, which a backward move to both ends then shows."""
    epochs = [
        {"trigger_holdoff": 65535, "dump_pre": 4, "dump_post": 4},
        {"trigger_holdoff": 30, "dump_pre": 4, "dump_post": 4},
        {"trigger_holdoff": 31, "dump_pre": 4, "dump_post": 4},
        {"trigger_holdoff": 0, "dump_pre": 4, "dump_post": 4},
    ]
    bench = Bench(dut, seed=45, epochs=epochs)
    bench.trig_ready = 0.7
    await bench.start()
    wrap = TIME_MODULUS

    # Steps of one grain across the wrap
    plan = [
        Progress(wrap - 40),
        (0, 0, wrap - 37, 16, True),
        (1, 1, wrap - 36, 16, True),
        Progress(wrap - 32),
        (0, 0, wrap - 30, 16, False),
        (1, 1, wrap - 29, 16, False),
        Progress(wrap - 24),
        Progress(wrap - 16),
        Progress(wrap - 8),
        (1, 1, wrap - 7, 16, False),
        (1, 1, wrap - 6, 16, True),
        Progress(0),
        (0, 0, 3, 16, False),
        (1, 1, 23, 16, False),
        Progress(8),
        (1, 1, 24, 16, True),
    ]

    # Jumps of 8,000 samples up to the end of the longest hold-off
    for time in range(8_008, 64_009, 8_000):
        plan += [Progress(time), (0, 0, time + 2, 16, False)]
    plan += [
        Progress(65_488),
        (0, 0, 65_497, 16, False),
        (0, 0, 65_498, 16, True),
        Progress(131_000),
        (0, 0, 131_032, 16, False),
        Progress(131_032),
        (0, 0, 131_033, 16, True),
    ]

    # Ends at the bound behind the progress
    plan += [
        Progress(200_000),
        (2, 1, 200_002, 16, True),
        (3, 2, 200_002, 16, True),
        Progress(200_032 + (1 << 16)),
        Progress(200_008),
        (2, 1, 200_010, 16, True),
        (3, 2, 200_010, 16, False),
    ]
    dut._log.info("hold-offs of 65,535, 30 and 31 samples across %d progress events",
                  sum(isinstance(entry, Progress) for entry in plan))
    await run_plan(bench, [((0, 3), plan)], seed=46)


@cocotb.test()
async def holdoff_window_edges(dut):
    """Ends exactly 0, 1, 2^17, 2^17 + 1 and 2^34 samples after the trigger, and 1 before it,
    first before any progress event, so that nothing is dropped, then after a backward move
    that leaves the end 2^17 + 8 samples ahead of the progress."""
    epochs = [{"trigger_holdoff": 30, "dump_pre": 10, "dump_post": 10},
              {"trigger_holdoff": 65535, "dump_pre": 10, "dump_post": 10}] * 2
    bench = Bench(dut, seed=47, epochs=epochs)
    bench.trig_ready = 0.7
    await bench.start()
    window = 1 << 17

    # Before the first progress event
    before = [
        (0, 0, 1_000_000, 20, True),
        (0, 0, 1_000_029, 20, False),
        (0, 0, 1_000_030, 20, True),
        (0, 0, 1_000_061, 20, True),
        (1, 0, 2_000_000, 20, True),
        (1, 0, 2_000_030 - window, 20, False),
        (1, 0, 2_000_029 - window, 20, True),
        (1, 0, 2_000_058 - window, 20, False),
        (2, 0, 3_000_000, 20, True),
        (2, 0, 3_000_030 - (1 << 34), 20, True),
        (3, 1, 4_000_000, 20, True),
        (3, 1, 4_065_535 - window, 20, False),
        (3, 1, 4_065_534 - window, 20, True),
        (3, 1, 4_065_535 - window, 20, False),
    ]

    # After a backward move of the progress
    end = 10_000_032
    after = [
        Progress(10_000_000),
        (0, 0, 10_000_002, 20, True),
        (1, 1, 10_000_003, 20, True),
        Progress(end - window - 8),
        (0, 0, end - window, 20, False),
        (0, 0, end - window - 1, 20, True),
        (1, 1, end - window, 20, True),
        Progress(end - window),
        (0, 0, end - window + 28, 20, False),
        (1, 1, end - window + 1, 20, False),
    ]
    dut._log.info("hold window edges before and after the first progress event")
    await run_plan(bench, [((0, 3), before), ((0, 3), after)], seed=48)


@cocotb.test()
async def holdoff_backward_move(dut):
    """Backward moves of the progress: one that leaves beam 0's end 2^18 + 1 samples ahead
    drops it and keeps beam 1's, 2^18 ahead, one within the hold window keeps every end, and
    one of 2^33 samples drops them all. Forward moves then bring the ends back in front of
    triggers, which only the kept ends hold off. Progress events back to back fill the time
    around each jump, so the walk takes its cycles from the event stream."""
    epochs = [
        {"trigger_holdoff": 30, "dump_pre": 6, "dump_post": 6},
        {"trigger_holdoff": 31, "dump_pre": 6, "dump_post": 6},
        {"trigger_holdoff": 65535, "dump_pre": 6, "dump_post": 6},
        {"trigger_holdoff": 0, "dump_pre": 6, "dump_post": 6},
    ]
    bench = Bench(dut, seed=49, epochs=epochs)
    bench.trig_ready = 0.7
    bench.walk_fill = 1.0
    await bench.start()
    start = 10_000_000
    plan = [
        Progress(start),
        (0, 1, start + 1, 24, True),
        (1, 0, start + 1, 24, True),
        (2, 2, start + 2, 24, True),
        Progress(start + 31 - (1 << 18)),
        (3, 3, start + 34 - (1 << 18), 24, True),
        (3, 3, start + 33 - (1 << 18), 24, False),
        Progress(start + 8),
        (0, 1, start + 9, 24, True),
        (1, 0, start + 9, 24, False),
        (2, 2, start + 10, 24, True),
        Progress(start - 50_000),
        (2, 2, start - 49_998, 24, False),
        (0, 1, start - 49_997, 24, False),
        Progress(start - (1 << 33)),
        (3, 3, start + 1 - (1 << 33), 24, True),
        Progress(start),
        (1, 0, start + 2, 24, True),
        (2, 2, start + 3, 24, True),
        (0, 1, start + 4, 24, True),
        (0, 1, start + 5, 24, False),
    ]
    dut._log.info("backward moves of 2^18 - 31, 50,008 and 2^33 samples")
    await run_plan(bench, [((0, 3), plan)], seed=50)


@cocotb.test()
async def holdoff_decision_passed(dut):
    """Triggers far behind the progress, as from peaks of earlier items, come back to back at
    once after a jump that passed the ends of beams 0, 2 and 3 but not beam 1's, before the walk
    can reach them all. Only beam 1 is held off, and the new ends of the others hold off their
    next triggers. Beam 1 then triggers 2^17 + 1 samples before its end, and that trigger's
    own end lies so far behind the progress that it holds off nothing."""
    epochs = [{"trigger_holdoff": 30, "dump_pre": 12, "dump_post": 12},
              {"trigger_holdoff": 31, "dump_pre": 12, "dump_post": 12}] * 2
    bench = Bench(dut, seed=55, epochs=epochs)
    bench.trig_ready = 0.7
    await bench.start()
    start = 5_000_000
    setup = [
        Progress(start),
        (0, 0, start + 2, 48, True),
        (1, 1, start + 2, 48, True),
        (2, 0, start + 2, 48, True),
        (3, 0, start + 2, 48, True),
    ]
    passed = [
        Progress(start + 32 + (1 << 16)),
        (0, 0, start + 27, 48, True),
        (2, 0, start + 28, 48, True),
        (3, 0, start + 29, 48, True),
        (1, 1, start + 28, 48, False),
        (0, 0, start + 40, 48, False),
        (3, 0, start + 58, 48, False),
        (2, 0, start + 58, 48, True),
        (1, 1, start + 32 - (1 << 17), 48, True),
        (1, 1, start + 27 - (1 << 17), 48, True),
    ]
    dut._log.info("four triggers 2^16 samples behind the progress, back to back after the jump")
    await run_plan(bench, [((0, 3), setup), ((0, 0), passed)], seed=56)


@cocotb.test()
async def holdoff_after_reset(dut):
    """A reset and initialization clear the ends and the progress: a trigger before the old end
    is sent, and an end set before the first new progress event is not dropped by the progress
    from before the reset, however far that lies."""
    bench = Bench(dut, seed=51, holdoff=30, dump_pre=3, dump_post=3)
    bench.trig_ready = 0.7
    await bench.start()
    rng = random.Random(52)
    old = (1 << 34) + 5_000_000
    bench.send_stream([(TRIGGER_PROGRESS, progress_event(old)),
                       (TRIGGER_HIT, wrap_event(rng, 0, old + 2, 0, 40))])
    await bench.drain()
    assert len(bench.records) == 1, "the trigger before the reset was not sent"

    # Reset and initialize
    await bench.clock.assert_reset()
    bench.in_reset = True
    bench.drive_idle()
    await bench.clock.cycles(4)
    bench.forget_traffic()
    await bench.clock.release_reset()
    bench.in_reset = False
    await bench.initialize()

    # Check that nothing is dropped before the first progress event, then steps and a drop
    plan = [
        (0, 0, old + 5, 40, True),
        (1, 0, 1_000, 40, True),
    ]
    later = [
        (1, 0, 1_010, 40, False),
        Progress(1_008),
        (1, 0, 1_012, 40, False),
        Progress(1_016),
        (1, 0, 1_029, 40, False),
        Progress(1_030 + (1 << 16)),
        Progress(1_024),
        (1, 0, 1_025, 40, True),
    ]
    dut._log.info("triggers after the reset, %d cycles apart before the first progress event",
                  WALK_CYCLES * 3)
    await run_plan(bench, [((0, 0), plan), ((WALK_CYCLES * 3, WALK_CYCLES * 3), later[:1]),
                           ((0, 3), later[1:])], seed=53)


@cocotb.test()
async def holdoff_lapse_random(dut):
    """Random items and triggers of every beam and epoch with small steps, forward jumps under
    2^34 samples, backward jumps and excursions to the drop bounds of a stored end, half a wrap
    and a whole wrap away, each followed by triggers in front of that end, under a watchdog.
    A tenth of the triggers lie up to 2^17 samples behind the progress, as from peaks of
    earlier items. Half of the walk times before jumps are filled with progress events back to
    back."""
    epochs = [
        {"trigger_holdoff": 30, "dump_pre": 16, "dump_post": 16},
        {"trigger_holdoff": 0, "dump_pre": 0, "dump_post": 0},
        {"trigger_holdoff": 65535, "dump_pre": 200, "dump_post": 300},
        {"trigger_holdoff": 300, "dump_pre": 5, "dump_post": 5},
    ]
    bench = Bench(dut, seed=cocotb.RANDOM_SEED, epochs=epochs)
    bench.trig_ready = 0.8
    bench.walk_fill = 0.5
    await bench.start()
    watchdog = Watchdog(bench.clock, idle_limit=1000, cycle_limit=bench.clock.cycle + 30000,
                        name="holdoff_lapse_random")
    bench.watchdog = watchdog
    watchdog.start()
    rng = random.Random(cocotb.RANDOM_SEED + 31)

    # Waypoints of an excursion from an end, and the return in front of it
    excursions = [
        ("kept behind", [(1 << 16) - 1]),
        ("dropped behind", [1 << 16]),
        ("kept ahead", [-(1 << 18)]),
        ("dropped ahead", [-(1 << 18) - 1]),
        ("half a wrap", [(1 << 34) + 5_000]),
        ("a whole wrap", [(1 << 33) + 3_000, 3 * (1 << 33) + 11_000]),
    ]

    # Build the stream, following the ends in a model of its own
    planner = TriggerModel(0, 0, 0, epochs=epochs)
    stream = []
    progress = rng.randrange(TIME_MODULUS) // GRAIN_SAMPLES * GRAIN_SAMPLES
    taken = 0
    for item in range(120):
        choice = rng.random()
        focus = []
        if item % 15 == 14 and planner.end:
            name, offsets = excursions[taken % len(excursions)]
            taken += 1
            beam = rng.choice(sorted(planner.end))
            end = planner.end[beam]
            for offset in offsets:
                stream.append((TRIGGER_PROGRESS, progress_event(end + offset, beam)))
                planner.progress((end + offset) % TIME_MODULUS)
            progress = end - rng.randrange(8, 24)
            focus = [dict(random_candidate(rng, time=(end - rng.randrange(1, 16)) % TIME_MODULUS),
                          beam=beam)]
            bench.dut._log.info("excursion %s from beam %d's end at item %d", name, beam, item)
        elif choice < 0.05:
            progress += rng.randrange(1 << 16, 1 << 34)
        elif choice < 0.08:
            progress -= rng.randrange(1, 1 << rng.choice((12, 20, 33)))
        else:
            progress += rng.choice((0, GRAIN_SAMPLES))
        progress %= TIME_MODULUS
        stream.append((TRIGGER_PROGRESS, progress_event(progress, item % MAX_BEAMS)))
        planner.progress(progress)
        behind = [rng.randrange(-8, 24) if rng.random() < 0.9 else -rng.randrange(1 << 17)
                  for _ in range(rng.choice((0, 1, 1, 2)))]
        triggers = focus + [random_candidate(rng, time=(progress + offset) % TIME_MODULUS)
                            for offset in behind]
        for event in triggers:
            event["epoch"] = rng.randrange(NUM_EPOCHS)
            stream.append((TRIGGER_HIT, event))
            planner.offer(event)
    bench.send_stream(stream, gap=(0, 3))
    await bench.drain()
    watchdog.stop()
    assert bench.stream_offered == stream, "the block did not take every event"

    # Compare with the model
    model = TriggerModel(0, 0, 0, epochs=epochs)
    expected = expected_triggers(bench, model)
    compare_records(bench.records, expected)
    progress_events = sum(kind == TRIGGER_PROGRESS for kind, _ in stream)
    dut._log.info("%d events, %d progress and %d fillers, %d records, %d held off, %d ends "
                  "dropped, %d triggers sent because their end was dropped, done at cycle %d",
                  len(stream), progress_events, bench.fillers, len(expected),
                  sum(model.holdoff_count.values()), model.drops, model.lapsed,
                  bench.clock.cycle)
    assert taken >= len(excursions), f"only {taken} excursions"
    assert bench.fillers > 0, "no walk time was filled with events"
    assert sum(model.holdoff_count.values()) > 0 and model.lapsed > 0
    await bench.check_counters({}, 0, records_per_beam(expected), model.holdoff_count, 0)
