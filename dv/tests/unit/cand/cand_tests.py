"""nsp_cand unit tests"""

import random

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly

from cand_model import TIME_MODULUS, RingChecker, TriggerModel, grain_of
from nsptb.clocking import ClockReset, value_of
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
        if self.trigger_pending and self.trigger_pending[0][0] <= cycle:
            dut.trigger_valid_i.value = 1
            dut.trigger_i.value = PKG.encode("candidate_t", self.trigger_pending[0][1])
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
            self.trigger_offered.append(self.trigger_pending.pop(0)[1])
            self.trigger_accept_cycle.append(cycle)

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
        cycle = max([self.clock.cycle] + [entry[0] for entry in self.trigger_pending])
        for event in events:
            cycle += self.rng.randint(*gap)
            self.trigger_pending.append((cycle, event))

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
    records = []
    for position, event in enumerate(bench.trigger_offered):
        record = model.offer(event, True if queued is None else queued(position))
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


async def run_wrap_plan(bench, batches, seed):
    """Send batches of (beam, epoch, time, sweep, sent) triggers, each batch with its own gap
    in cycles, and check records and counts.

    `sent` is the outcome that Trigger records in *Search* gives, stated by hand. The model
    must reach the same outcome before the block is compared with it. Returns the records."""
    rng = random.Random(seed)
    plan = [entry for _, entries in batches for entry in entries]

    # Check the model against the stated outcome
    model = TriggerModel(0, 0, 0, epochs=bench.epochs)
    events = []
    for beam, epoch, time, sweep, sent in plan:
        event = wrap_event(rng, beam, time, epoch, sweep)
        events.append(event)
        passed = model.offer(event) is not None
        assert passed == sent, f"model {'sends' if passed else 'holds'} beam {beam} time {time}"
    bench.dut._log.info("model agrees with the %d stated outcomes", len(plan))

    # Send every batch and drain
    position = 0
    for gap, entries in batches:
        bench.send_triggers(events[position:position + len(entries)], gap=gap)
        position += len(entries)
    await bench.drain()
    assert bench.trigger_offered == events, "the block did not take every trigger event"

    # Compare records with the model
    expected = expected_triggers(bench, TriggerModel(0, 0, 0, epochs=bench.epochs))
    compare_records(bench.records, expected)
    triggers, held = {}, {}
    for beam, _, _, _, sent in plan:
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
    records = await run_wrap_plan(bench, [((6, 12), before), ((0, 0), after)], seed=22)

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
    await run_wrap_plan(bench, [((6, 12), spaced), ((0, 0), back_to_back), ((2, 4), widest),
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
    await run_wrap_plan(bench, [((6, 12), last_sample), ((3, 8), end_at_zero),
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
    await run_wrap_plan(bench, [((0, 3), plan)], seed=28)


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
    bench.cand_pending.clear()
    bench.trigger_pending.clear()
    bench.requests.clear()
    bench.beats.clear()
    bench.responses.clear()
    bench.memory.clear()
    bench.attempts.clear()
    bench.read_index = 0
    bench.last_due = 0
    bench.checker = RingChecker()
    bench.trigger_offered.clear()
    bench.records.clear()
    bench.errors.clear()
    bench.held_record = None
    bench.overflow_pulses = 0
    bench.error_lost = 0

    # Offer a candidate and a trigger in the first cycle after the release
    first = random_candidate(rng)
    trigger = random_candidate(rng)
    await FallingEdge(dut.clk_i)
    dut.rst_ni.value = 1
    bench.in_reset = False
    bench.cand_pending.append((0, first))
    bench.trigger_pending.append((0, trigger))
    dut.cand_valid_i.value = 1
    dut.cand_i.value = PKG.encode("candidate_t", first)
    dut.trigger_valid_i.value = 1
    dut.trigger_i.value = PKG.encode("candidate_t", trigger)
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
