"""nsp_cluster unit tests"""

import random
from dataclasses import asdict

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

from nspmodel.cluster import ClusterHit, Clusterer
from nspmodel.config import Config
from nspmodel.streams import STATE_CODES, ItemHeader
from nsptb.clocking import ClockReset, Watchdog, value_of
from nsptb.svpackage import nsp_pkg

PKG = nsp_pkg()
BEAM_RUN = PKG.constants["BeamRun"]
MAX_BEAMS = PKG.constants["MaxBeams"]
EPOCH_W = PKG.constants["EpochW"]
ERR_UNCORRECTABLE = PKG.constants["ErrUncorrectable"]
UNIT_CLUSTER = PKG.constants["UnitCluster"]
TRIGGER_HIT = PKG.constants["TriggerHit"]
TRIGGER_PROGRESS = PKG.constants["TriggerProgress"]
KIND_NAMES = {TRIGGER_HIT: "hit", TRIGGER_PROGRESS: "progress"}
CANDIDATE_FIELDS = [name for name, *_ in PKG.structs["candidate_t"]]
TIME_MASK = (1 << PKG.constants["SampleTimeW"]) - 1

BASE_CONFIG = {"link_sweep": 4, "link_time": 4, "link_width": 1,
               "trigger_threshold": 3000, "beams_log2": 2}
STATE_NAMES = {code: name for name, code in STATE_CODES.items()}
PEAK_FIELDS = ("beam", "level", "sweep", "sample_time", "width", "snr")


class ReferenceClusters:
    """The reference model's clusterer fed with the unit's beats, its output as port fields.

    Trigger events are kept twice, with their peak fields in triggers and with every field in
    trigger_events. Each item header adds the progress event that the unit sends for it, and
    trigger_order lists the kinds of the trigger stream: an item's progress event, then its trigger
    events.
    """

    def __init__(self):
        self.clusterer = None
        self.candidates = []
        self.triggers = []
        self.trigger_events = []
        self.progress = []
        self.trigger_order = []
        self.retired = 0

    def item(self, header, hits, config):
        """Run one item: header fields, a list of (row, sample, width, snr), the epoch's config."""
        settings = Config(beams=1 << config["beams_log2"], link_sweep=config["link_sweep"],
                          link_time=config["link_time"], link_width=config["link_width"],
                          trigger_threshold=config["trigger_threshold"])
        if self.clusterer is None:
            self.clusterer = Clusterer(settings)
        beam, level, grain = header["beam"], header["level"], header["grain"]
        model_header = ItemHeader(beam, grain, level, header["epoch"],
                                  STATE_NAMES[header["state"]], header["prime_start"],
                                  bool(header["flush"]))
        model_hits = [ClusterHit(beam, level, row, grain, sample, width, snr)
                      for row, sample, width, snr in hits]
        made, fired = self.clusterer.item(model_header, model_hits, settings)
        self.candidates += [port_fields(candidate) for candidate in made]
        self.progress.append(progress_fields(header))
        self.trigger_order.append("progress")
        for event in fired:
            fields = port_fields(event)
            self.trigger_events.append(fields)
            self.triggers.append({name: fields[name] for name in PEAK_FIELDS})
            self.trigger_order.append("hit")
        self.retired += 1

    def lose(self, beam, slot):
        """Forget a slot whose stored words were made uncorrectable."""
        assert self.clusterer.lose(beam, slot) is not None, f"beam {beam} slot {slot} was free"


def port_fields(candidate):
    """A model Candidate as the fields of candidate_t."""
    fields = asdict(candidate)

    # Drop the floating-point S/N, which the unit's port does not carry
    del fields["value"]
    fields["forced"] = int(fields["forced"])
    fields["flushed"] = int(fields["flushed"])
    return fields


def progress_fields(header):
    """The candidate_t fields of the progress event of an item header."""
    fields = dict.fromkeys(CANDIDATE_FIELDS, 0)
    fields.update(beam=header["beam"], epoch=header["epoch"],
                  sample_time=(8 * header["grain"]) & TIME_MASK)
    return fields


def item(beam, level, grain, hits, epoch=0, flush=0, config=None):
    header = {"beam": beam, "level": level, "grain": grain, "epoch": epoch, "state": BEAM_RUN,
              "prime_start": 0, "flush": flush}
    return header, list(hits), dict(config or BASE_CONFIG)


def random_hits(rng, level, count, rows=24, snr_max=3400):
    return [(rng.randrange(rows), rng.randrange(8 >> level), rng.randrange(9),
             rng.randrange(100, snr_max)) for _ in range(count)]


def random_traffic(rng, grains, beams=4, first_grain=0, hits_max=6, rows=24, epoch=0,
                   config=None):
    """Items in beam-major work order: per grain and beam, levels 0, 1 and 2."""
    items = []
    for grain in range(first_grain, first_grain + grains):
        for beam in range(beams):
            for level in range(3):
                hits = random_hits(rng, level, rng.randrange(hits_max + 1), rows)
                items.append(item(beam, level, grain, hits, epoch=epoch, config=config))
    return items


class Bench:
    def __init__(self, dut, seed=1, cand_ready=1.0, trigger_ready=1.0, error_ready=1.0, gap=0.0):
        self.dut = dut
        self.rng = random.Random(seed)
        self.clock = ClockReset(dut)
        self.watchdog = Watchdog(self.clock, idle_limit=5000, cycle_limit=400_000)
        self.ready = {"cand": cand_ready, "trigger": trigger_ready, "error": error_ready}
        self.gap = gap
        self.candidates = []
        self.triggers = []
        self.progress = []
        self.trigger_order = []
        self.errors = []
        self.retired = 0
        self.accepted = []
        self.stalls = 0
        self.model = ReferenceClusters()

    async def start(self):
        dut = self.dut
        dut.hit_valid_i.value = 0
        dut.hit_i.value = 0
        dut.config_i.value = 0
        dut.init_i.value = 0
        dut.scrub_req_i.value = 0
        dut.cand_ready_i.value = 0
        dut.trigger_ready_i.value = 0
        dut.error_ready_i.value = 0
        self.clock.start()
        self.watchdog.start()
        cocotb.start_soon(self._collect("cand", dut.cand_valid_o, dut.cand_ready_i, dut.cand_o,
                                        self._take_candidate))
        cocotb.start_soon(self._collect("trigger", dut.trigger_valid_o, dut.trigger_ready_i,
                                        dut.trigger_o, self._take_trigger))
        cocotb.start_soon(self._collect("error", dut.error_valid_o, dut.error_ready_i,
                                        dut.error_o, self._take_error))
        cocotb.start_soon(self._retire())
        await self.clock.reset()
        await self.initialize()

    async def initialize(self):
        await FallingEdge(self.clock.clk)
        self.dut.init_i.value = 1
        await FallingEdge(self.clock.clk)
        self.dut.init_i.value = 0
        cycles = await self.watchdog.wait_for(lambda: value_of(self.dut.init_done_o) == 1,
                                              "table initialized")
        self.dut._log.info("table initialized after %d cycles", cycles)

    async def _collect(self, name, valid, ready, data, take):
        while True:
            await FallingEdge(self.clock.clk)
            ready.value = int(self.rng.random() < self.ready[name])
            await ReadOnly()
            if self.clock.in_reset:
                continue
            if value_of(valid) and value_of(ready):
                value = value_of(data)
                assert value is not None, f"{name} data has X bits"
                take(value)
                self.watchdog.progress(name)

    def _take_candidate(self, value):
        self.candidates.append(PKG.decode("candidate_t", value))

    def _take_error(self, value):
        self.errors.append(PKG.decode("error_event_t", value))

    def _take_trigger(self, value):
        """Split the trigger stream into trigger events and progress events, keeping its order."""
        event = PKG.decode("trigger_event_t", value)
        kind = KIND_NAMES.get(event["kind"])
        assert kind is not None, f"trigger stream event of unknown kind {event['kind']}"
        self.trigger_order.append(kind)
        if kind == "progress":
            self.progress.append(event["candidate"])
        else:
            self.triggers.append(event["candidate"])

    def clear_outputs(self):
        """Forget what the outputs have given so far."""
        for store in (self.candidates, self.triggers, self.progress, self.trigger_order):
            store.clear()

    async def _retire(self):
        pulse_bit = 1 << EPOCH_W
        while True:
            await RisingEdge(self.clock.clk)
            value = value_of(self.dut.retire_o)
            if not self.clock.in_reset and value is not None and value & pulse_bit:
                self.retired += 1
                self.watchdog.progress("retire")

    def beats(self, items):
        for header, hits, config in items:
            yield {"is_header": 1, "header": header, "last": int(not hits)}, config
            for index, (row, sample, width, snr) in enumerate(hits):
                yield {"is_header": 0, "row": row, "sample": sample, "width": width, "snr": snr,
                       "last": int(index == len(hits) - 1)}, config

    async def drive(self, items, gap=None):
        """Send items beat by beat; the model takes each item as it is sent."""
        gap = self.gap if gap is None else gap
        dut = self.dut
        for header, hits, config in items:
            self.model.item(header, hits, config)
        for beat, config in self.beats(items):
            await FallingEdge(self.clock.clk)
            while self.rng.random() < gap:
                dut.hit_valid_i.value = 0
                await FallingEdge(self.clock.clk)
            dut.hit_valid_i.value = 1
            dut.hit_i.value = PKG.encode("hit_beat_t", beat)
            dut.config_i.value = PKG.encode("config_t", config)
            while True:
                await ReadOnly()
                if value_of(dut.hit_ready_o) == 1:
                    break
                self.stalls += 1
                await FallingEdge(self.clock.clk)
            self.accepted.append((self.clock.cycle, beat["is_header"]))
            self.watchdog.progress("beat")
        await FallingEdge(self.clock.clk)
        dut.hit_valid_i.value = 0

    async def settle(self, items_sent):
        """Wait until every item is retired and the output queues have drained."""
        await self.watchdog.wait_for(lambda: self.retired >= items_sent, "items retired")
        expected = (len(self.model.candidates), len(self.model.triggers),
                    len(self.model.progress))
        for _ in range(2000):
            await FallingEdge(self.clock.clk)
            if (len(self.candidates), len(self.triggers), len(self.progress)) >= expected:
                break
        for _ in range(20):
            await FallingEdge(self.clock.clk)

    def check(self, errors=()):
        log = self.dut._log
        compare("candidate", self.candidates, self.model.candidates, log)
        compare("trigger", [{name: trigger[name] for name in PEAK_FIELDS}
                            for trigger in self.triggers], self.model.triggers, log)
        assert self.retired == self.model.retired, \
            f"{self.retired} items retired, model {self.model.retired}"
        assert self.errors == list(errors), f"error events {self.errors}, expected {list(errors)}"
        self.check_progress()
        log.info("checked %d candidates (%d forced, %d flushed), %d triggers, %d items",
                 len(self.candidates), sum(c["forced"] for c in self.candidates),
                 sum(c["flushed"] for c in self.candidates), len(self.triggers), self.retired)

    def check_progress(self):
        """One progress event per item header sent, in order, each ahead of its item's trigger
        events and behind those of earlier items."""
        compare("progress event", self.progress, self.model.progress, self.dut._log)
        compare_order(self.trigger_order, self.model.trigger_order)
        self.dut._log.info("trigger stream order matches the items: %d progress and %d trigger "
                           "events", len(self.progress), len(self.triggers))


def compare_order(got, expected):
    """Compare the kinds of the trigger stream, naming the item of the first difference."""
    for position, (seen, wanted) in enumerate(zip(got, expected)):
        if seen != wanted:
            item_index = expected[:position + 1].count("progress") - 1
            raise AssertionError(f"trigger stream event {position} is a {seen} event where the "
                                 f"model has a {wanted} event, at item {item_index}")
    assert len(got) == len(expected), \
        f"{len(got)} trigger stream events, model {len(expected)}"


def compare(name, got, expected, log):
    for index, (seen, wanted) in enumerate(zip(got, expected)):
        if seen != wanted:
            fields = {key: (seen[key], wanted[key]) for key in wanted if seen[key] != wanted[key]}
            raise AssertionError(f"{name} {index} differs (design, model): {fields}\n"
                                 f"design {seen}\nmodel  {wanted}")
    assert len(got) == len(expected), f"{len(got)} {name}s, model {len(expected)}"
    log.info("%d %ss match the model", len(got), name)


async def run_items(dut, items, seed=1, **options):
    bench = Bench(dut, seed=seed, **options)
    await bench.start()
    await bench.drive(items)
    await bench.settle(len(items))
    bench.check()
    return bench


@cocotb.test()
async def single_hits(dut):
    """Isolated hits at every level, closed by later items."""
    items = [
        item(0, 0, 0, [(3, 2, 0, 500)]),
        item(0, 1, 0, [(20, 1, 4, 800)]),
        item(0, 2, 0, [(40, 0, 8, 900)]),
        item(1, 0, 0, []),
        item(1, 1, 0, [(7, 3, 2, 1200)]),
        item(1, 2, 0, []),
    ]
    for grain in range(1, 4):
        for beam in range(2):
            items += [item(beam, level, grain, []) for level in range(3)]
    bench = await run_items(dut, items)
    assert len(bench.candidates) == 4, "every isolated hit closes as one candidate"


@cocotb.test()
async def across_items_and_levels(dut):
    """Random hits over four beams and three levels with linking across items."""
    rng = random.Random(11)
    items = random_traffic(rng, grains=12, beams=4, hits_max=5, rows=12)
    items += random_traffic(rng, grains=4, beams=4, first_grain=12, hits_max=0)
    bench = await run_items(dut, items, seed=11)
    assert any(c["hits"] > 1 for c in bench.candidates), "traffic formed multi-hit clusters"


@cocotb.test()
async def merges(dut):
    """One hit merges two clusters, another merges three."""
    config = dict(BASE_CONFIG, link_sweep=2, link_time=2, link_width=0)
    hits = [
        (10, 0, 2, 400), (20, 0, 2, 700), (15, 1, 2, 300),
        (40, 3, 3, 900), (50, 3, 3, 900), (60, 3, 3, 600),
        (44, 4, 3, 200), (55, 4, 3, 800), (48, 5, 3, 500),
    ]
    # A bridge of width one joins 40..44 with 46..50; the last hit spans both gaps
    hits += [(47, 5, 3, 100)]
    items = [item(0, 0, 0, hits, config=config)]
    items += [item(0, level, grain, [], config=config) for grain in range(1, 4) for level in range(3)]
    bench = await run_items(dut, items)
    assert any(c["hits"] >= 3 for c in bench.candidates), "a merged cluster was emitted"


@cocotb.test()
async def three_way_merge(dut):
    """A single hit joins three open clusters at once."""
    config = dict(BASE_CONFIG, link_sweep=3, link_time=8, link_width=8)
    hits = [(10, 0, 1, 500), (16, 0, 1, 600), (22, 0, 1, 700), (2, 0, 1, 100),
            (13, 1, 1, 650), (19, 2, 1, 200)]
    items = [item(0, 0, 0, hits, config=config)]
    items += [item(0, level, grain, [], config=config) for grain in range(1, 5) for level in range(3)]
    bench = await run_items(dut, items)
    big = [c for c in bench.candidates if c["hits"] >= 5]
    assert big, "three clusters and two bridging hits formed one cluster"


@cocotb.test()
async def table_overflow(dut):
    """Twenty separate events in one beam force-close the oldest clusters."""
    config = dict(BASE_CONFIG, link_sweep=1, link_time=1, link_width=0)
    hits = [(row * 30 % 1000, 0, 0, 200 + row) for row in range(20)]
    hits += [(0, 1, 0, 900), (30 * 19 % 1000, 2, 0, 300)]
    items = [item(0, 0, 0, hits, config=config)]
    items += [item(0, level, grain, [], config=config) for grain in range(1, 3) for level in range(3)]
    bench = await run_items(dut, items)
    assert sum(c["forced"] for c in bench.candidates) >= 4, "full table forced closes"


@cocotb.test()
async def flush(dut):
    """A flush item closes the beam's open clusters before its own hits."""
    items = [
        item(0, 0, 0, [(5, 6, 1, 400), (30, 7, 2, 600)]),
        item(1, 0, 0, [(9, 7, 1, 500)]),
        item(0, 1, 0, [(6, 3, 1, 450)], flush=1),
        item(1, 1, 0, [(9, 3, 1, 510)]),
        item(0, 2, 0, [], flush=1),
    ]
    items += [item(b, level, 1, []) for b in range(2) for level in range(3)]
    items += [item(b, level, 2, []) for b in range(2) for level in range(3)]
    bench = await run_items(dut, items)
    assert sum(c["flushed"] for c in bench.candidates) == 3, "three clusters flushed"


@cocotb.test()
async def epoch_fewer_beams(dut):
    """An epoch with two beams instead of four closes beams 2 and 3 as flushed."""
    rng = random.Random(5)
    items = random_traffic(rng, grains=2, beams=4, hits_max=4)
    fewer = dict(BASE_CONFIG, beams_log2=1)
    items += random_traffic(rng, grains=3, beams=2, first_grain=2, epoch=1, config=fewer)
    items += random_traffic(rng, grains=3, beams=4, first_grain=5, epoch=2, hits_max=3)
    items += random_traffic(rng, grains=1, beams=1, first_grain=8, epoch=3,
                            config=dict(BASE_CONFIG, beams_log2=0))
    bench = await run_items(dut, items, seed=5)
    assert any(c["flushed"] and c["beam"] >= 2 for c in bench.candidates), "dropped beams flushed"


@cocotb.test()
async def trigger_once(dut):
    """A cluster triggers once, also after it merges with another that triggered."""
    config = dict(BASE_CONFIG, link_sweep=5, link_time=2, link_width=0, trigger_threshold=1000)

    # Clusters at sweeps 10 and 20 trigger, then merge; 40 triggers at exactly the threshold;
    # 60 stays below and merges with 70, which has triggered
    hits = [(10, 0, 1, 1500), (10, 1, 1, 1700), (20, 0, 1, 1200), (20, 1, 1, 300),
            (15, 1, 1, 100), (16, 2, 1, 2500), (40, 0, 1, 800), (40, 1, 1, 900),
            (41, 2, 1, 1000), (41, 3, 1, 1800), (60, 4, 1, 500), (70, 4, 1, 1200),
            (65, 5, 1, 100), (66, 6, 1, 1900)]
    items = [item(0, 0, 0, hits, config=config)]
    items += [item(0, level, grain, [], config=config) for grain in range(1, 3) for level in range(3)]
    bench = await run_items(dut, items)
    assert len(bench.triggers) == 4, f"{len(bench.triggers)} triggers, expected four"


@cocotb.test()
async def hit_storm(dut):
    """Hits back to back: the input takes one hit every cycle."""
    bench = Bench(dut, seed=3)
    await bench.start()
    rng = random.Random(3)

    # Each hit joins one cluster or opens one, never merging
    config = dict(BASE_CONFIG, link_sweep=0, link_time=0, link_width=0, trigger_threshold=60000)
    hits = [(rng.randrange(16) * 40, rng.randrange(8), 0, rng.randrange(1000)) for _ in range(2000)]
    items = [item(0, 0, 0, hits, config=config)]
    items += [item(0, level, grain, [], config=config) for grain in range(1, 3) for level in range(3)]
    await bench.drive(items)
    first, last = bench.accepted[1][0], bench.accepted[len(hits)][0]
    dut._log.info("storm without merges: %d hits in %d cycles from the header, "
                  "%.3f hits per cycle", len(hits), last - first + 1,
                  len(hits) / (last - first + 1))

    # After the table load at the header, every later hit is taken in the cycle it is offered
    steady = [cycle for cycle, _ in bench.accepted[32:len(hits) + 1]]
    rate = (len(steady) - 1) / (steady[-1] - steady[0])
    dut._log.info("storm without merges after the table load: %.3f hits per cycle", rate)
    await bench.settle(len(items))
    bench.check()
    assert rate == 1.0, f"storm rate {rate:.3f} hits per cycle"

    # Random hits with merges and forced closes
    bench.accepted.clear()
    hits = random_hits(rng, 0, 3000, rows=200)
    items = [item(0, 0, 3, hits)] + [item(0, level, 3, []) for level in (1, 2)]
    items += [item(0, level, grain, []) for grain in range(4, 6) for level in range(3)]
    await bench.drive(items)
    first, last = bench.accepted[1][0], bench.accepted[len(hits)][0]
    dut._log.info("random storm: %d hits in %d cycles, %.3f hits per cycle",
                  len(hits), last - first + 1, len(hits) / (last - first + 1))
    await bench.settle(bench.model.retired)
    bench.check()


@cocotb.test()
async def back_pressure(dut):
    """Random ready on the candidate and trigger outputs and gaps at the input."""
    rng = random.Random(21)
    config = dict(BASE_CONFIG, trigger_threshold=2500)
    items = random_traffic(rng, grains=10, beams=4, hits_max=8, rows=16, config=config)
    items += random_traffic(rng, grains=3, beams=4, first_grain=10, hits_max=0, config=config)
    await run_items(dut, items, seed=21, cand_ready=0.3, trigger_ready=0.2, gap=0.2)


@cocotb.test()
async def reset_in_traffic(dut):
    """Reset in mid-traffic, then a new item presented in the first cycle after reset."""
    bench = Bench(dut, seed=8, cand_ready=0.7)
    await bench.start()
    rng = random.Random(8)
    items = random_traffic(rng, grains=8, beams=4, hits_max=8, rows=10)
    drive = cocotb.start_soon(bench.drive(items))
    for _ in range(300):
        await FallingEdge(bench.clock.clk)
    drive.cancel()
    await bench.clock.assert_reset()
    dut.hit_valid_i.value = 0
    await bench.clock.cycles(5)
    assert value_of(dut.cand_valid_o) == 0 and value_of(dut.trigger_valid_o) == 0

    # Everything seen before the reset must follow the model of the traffic sent
    before = ReferenceClusters()
    for header, hits, config in items:
        before.item(header, hits, config)
    compare_prefix("candidate", bench.candidates, before.candidates)
    compare_prefix("trigger", [{name: trigger[name] for name in PEAK_FIELDS}
                               for trigger in bench.triggers], before.triggers)
    compare_prefix("progress event", bench.progress, before.progress)
    compare_prefix("trigger stream kind", bench.trigger_order, before.trigger_order)
    dut._log.info("%d candidates, %d triggers and %d progress events before reset follow the "
                  "model", len(bench.candidates), len(bench.triggers), len(bench.progress))

    # Present a header and hit from the first cycle after reset
    bench.clear_outputs()
    bench.retired = 0
    bench.model = ReferenceClusters()
    after = [item(2, 0, 100, [(3, 4, 2, 3100), (4, 5, 2, 200)])]
    after += random_traffic(rng, grains=4, beams=4, first_grain=101, hits_max=6, rows=10)
    await bench.clock.release_reset()
    drive = cocotb.start_soon(bench.drive(after))
    await FallingEdge(bench.clock.clk)
    await ReadOnly()
    assert value_of(dut.hit_valid_i) == 1, "a beat is offered in the first cycle after reset"
    assert value_of(dut.hit_ready_o) == 0, "no beat is taken before the table is initialized"
    await bench.initialize()
    await drive
    await bench.settle(len(after))
    bench.check()


def compare_prefix(name, got, expected):
    assert len(got) <= len(expected), f"{len(got)} {name}s before reset, model {len(expected)}"
    for index, (seen, wanted) in enumerate(zip(got, expected)):
        assert seen == wanted, f"{name} {index} before reset differs: {seen} vs {wanted}"


@cocotb.test()
async def random_initial_state(dut):
    """Random traffic from random register and RAM contents, seeded by the run."""
    seed = cocotb.RANDOM_SEED
    rng = random.Random(seed)
    items = random_traffic(rng, grains=8, beams=4, hits_max=10, rows=20)
    items += random_traffic(rng, grains=3, beams=4, first_grain=8, hits_max=0)
    await run_items(dut, items, seed=seed, cand_ready=0.8, trigger_ready=0.8, gap=0.1)


def table_word(dut, bank):
    """The behavioral macro that holds the low 64 bits of a table bank in the reduced build."""
    ram = getattr(dut.u_store, "gen_bank")[bank].u_ram.u_ram
    return ram.gen_macro.gen_row[0].gen_column[0].gen_128x64.u_macro.mem


@cocotb.test()
async def table_errors(dut):
    """A double-bit error loses one stored cluster and a single-bit error is corrected."""
    bench = Bench(dut, seed=4)
    await bench.start()
    hits = [(8 * slot, 7, 1, 300 + slot) for slot in range(8)]
    await bench.drive([item(0, 0, 0, hits), item(1, 0, 0, [(3, 7, 1, 200)])])
    await bench.settle(2)

    # Flip two data bits of slot 5 in bank 0 and one of slot 6 in bank 2
    lost, corrected = 5, 6
    for bank, slot, flips in ((0, lost, 0b11), (2, corrected, 0b1000)):
        word = table_word(dut, bank)[slot]
        word.value = int(word.value) ^ flips
    dut._log.info("flipped stored bits of beam 0 slots %d and %d", lost, corrected)
    bench.model.lose(0, lost)

    later = [item(0, 1, 0, [(8 * 3, 3, 0, 100)]), item(1, 1, 0, [])]
    later += [item(beam, level, grain, []) for grain in range(1, 3) for beam in range(2)
              for level in range(3)]
    await bench.drive(later)
    await bench.settle(bench.model.retired)
    expected = [
        {"kind": ERR_UNCORRECTABLE, "unit": UNIT_CLUSTER, "beam": 0, "grain": 0,
         "detail": (0b0001 << 8) | (0b0001 << 4) | lost},
        {"kind": PKG.constants["ErrCorrectable"], "unit": UNIT_CLUSTER, "beam": 0, "grain": 0,
         "detail": (0b0100 << 4) | corrected},
    ]
    bench.check(errors=expected)
    assert all(not (c["beam"] == 0 and c["sweep"] == 8 * lost) for c in bench.candidates)


def stress_settings(rng, beams_log2):
    """Random settings of one epoch, now and then with wide links or the widest width link."""
    return {"link_sweep": rng.choice([0, 2, 8, 40, 4000]),
            "link_time": rng.choice([0, 3, 12, 30, 200]),
            "link_width": rng.choice([0, 1, 2, 15]),
            "trigger_threshold": rng.choice([1500, 2500, 3200]),
            "beams_log2": beams_log2}


def stress_traffic(rng, grains, rows=1024):
    """Items of several epochs in work order with events, noise, flushes and returns.

    Events are clumps of hits that drift over a few items, so hits join and merge clusters,
    and noise hits fill the tables until they force closes. A beam that leaves the search sends
    a header-only flush item at level 0 and comes back a few grains later. S/N values of
    different levels never tie, because two levels can give the same coordinates.
    """
    items = []
    epoch = 0
    beams_log2 = 2
    config = stress_settings(rng, beams_log2)
    grain = rng.randrange(1 << 20)
    away = {}
    events = {beam: [] for beam in range(4)}
    for _ in range(grains):
        # Switch the epoch now and then, sometimes to fewer beams
        if rng.random() < 0.08:
            epoch = (epoch + 1) % 4
            beams_log2 = rng.choice([2, 2, 1, 0])
            config = stress_settings(rng, beams_log2)
        for beam in range(1 << beams_log2):
            if away.get(beam, 0) > grain:
                continue
            if rng.random() < 0.03:
                away[beam] = grain + rng.randrange(1, 4)
                items.append(item(beam, 0, grain, [], epoch=epoch, flush=1, config=config))
                continue
            clumps = events[beam]
            if rng.random() < 0.3:
                clumps.append([rng.randrange(rows), rng.randrange(3), rng.randrange(4, 20)])
            for level in range(3):
                hits = []
                for clump in clumps:
                    centre, width, _ = clump
                    for _ in range(rng.randrange(4)):
                        row = min(rows - 1, max(0, (centre >> level) + rng.randrange(-3, 4)))
                        hits.append((row, rng.randrange(8 >> level),
                                     min(8, max(0, width - level + rng.randrange(-1, 2))),
                                     3 * rng.randrange(200, 1200) + level))
                for _ in range(rng.randrange(6)):
                    hits.append((rng.randrange(rows >> level), rng.randrange(8 >> level),
                                 rng.randrange(9), 3 * rng.randrange(30, 1000) + level))
                rng.shuffle(hits)
                items.append(item(beam, level, grain, hits, epoch=epoch, config=config))
            for clump in clumps:
                clump[0] = min(rows - 1, max(0, clump[0] + rng.randrange(-6, 7)))
                clump[2] -= 1
            events[beam] = [clump for clump in clumps if clump[2] > 0]
        grain += 1
    return items


@cocotb.test()
async def random_stress(dut):
    """Random events, noise, forced closes, flushes and epoch switches, one hit a cycle offered,
    random back-pressure on every output, on the run's seed."""
    seed = cocotb.RANDOM_SEED
    rng = random.Random(seed)
    items = stress_traffic(rng, grains=60)
    hits = sum(len(hits) for _, hits, _ in items)
    epochs = len({header["epoch"] for header, _, _ in items})
    flushes = sum(header["flush"] for header, _, _ in items)
    dut._log.info("seed %d: %d items, %d hits, %d flush items, %d epoch values", seed,
                  len(items), hits, flushes, epochs)
    bench = Bench(dut, seed=seed, cand_ready=rng.choice([0.3, 0.6, 0.9]),
                  trigger_ready=rng.choice([0.2, 0.5, 1.0]), error_ready=0.5)
    await bench.start()
    start = bench.clock.cycle
    await bench.drive(items)
    dut._log.info("%d beats taken in %d cycles", len(bench.accepted), bench.clock.cycle - start)
    await bench.settle(len(items))
    bench.check()
    candidates = bench.candidates
    assert any(c["forced"] for c in candidates), "the traffic forced a close"
    assert any(c["flushed"] for c in candidates), "the traffic flushed a cluster"
    assert any(c["hits"] > 3 for c in candidates), "the traffic formed multi-hit clusters"


@cocotb.test()
async def unseen_levels(dut):
    """Levels without an item yet do not hold back the closes of a beam's first items."""
    config = dict(BASE_CONFIG, link_time=2)
    items = [item(0, 0, grain, [(5, 0, 0, 400 + grain), (30, 7, 0, 500)], config=config)
             for grain in range(4)]
    items += [item(0, level, 4, [], config=config) for level in range(3)]
    bench = await run_items(dut, items)
    assert sum(c["sample_time"] < 24 for c in bench.candidates) >= 3, \
        "clusters closed before levels 1 and 2 had an item"


@cocotb.test()
async def returning_beam(dut):
    """A beam that comes back after an epoch drop or a flush has level progress behind its
    new items.

    Beam 2 is dropped by an epoch with two beams and beam 3 flushed at grain 2. Both come back at
    grain 4 with a level-0 hit and a level-1 hit one sample later on the same sweep and width.
    The levels 1 and 2 progress, from grain 0 for beam 2 and set to grain 1 by beam 3's flush
    item, holds the level-0 cluster open, so the hits form one cluster of two.
    """
    config = dict(BASE_CONFIG, link_sweep=0, link_time=1, link_width=0)
    fewer = dict(config, beams_log2=1)
    items = [item(beam, level, 0, [(3, 0, 0, 500)] if level == 0 else [], config=config)
             for beam in range(4) for level in range(3)]
    items += [item(beam, level, 1, [], epoch=1, config=fewer)
              for beam in range(2) for level in range(3)]
    items += [item(beam, level, grain, [], epoch=2, config=config)
              for grain in (2, 3) for beam in range(2) for level in range(3)]
    items.insert(len(items) - 6, item(3, 0, 2, [], epoch=2, flush=1, config=config))
    for beam in range(4):
        for level in range(3):
            hits = []
            if beam >= 2 and level == 0:
                hits = [(20, 0, 1, 600)]
            if beam >= 2 and level == 1:
                hits = [(10, 0, 0, 700)]
            items.append(item(beam, level, 4, hits, epoch=2, config=config))
    items += [item(beam, level, grain, [], epoch=2, config=config)
              for grain in (5, 6) for beam in range(4) for level in range(3)]
    bench = await run_items(dut, items)
    joined = [c for c in bench.candidates if c["beam"] >= 2 and c["sweep"] == 20]
    assert [c["hits"] for c in joined] == [2, 2], f"returning beams' clusters {joined}"


@cocotb.test()
async def level_ties(dut):
    """Hits of levels 0 and 1 with equal S/N, width code, sweep and time take level 0 as the
    peak, whichever comes first. A time link of 8 keeps the first hit's cluster open for the
    second."""
    config = dict(BASE_CONFIG, link_sweep=0, link_time=8, link_width=0)
    level0 = (20, 1, 1, 900)
    level1 = (10, 0, 0, 900)
    items = [item(0, 0, 0, [level0], config=config), item(0, 1, 0, [level1], config=config),
             item(1, 1, 0, [level1], config=config), item(1, 0, 0, [level0], config=config)]
    items += [item(beam, level, grain, [], config=config) for grain in range(1, 3)
              for beam in range(2) for level in range(3)]
    bench = await run_items(dut, items)
    peaks = [(c["beam"], c["level"], c["hits"]) for c in bench.candidates]
    dut._log.info("peaks (beam, level, hits): %s", peaks)
    assert sorted(peaks) == [(0, 0, 2), (1, 0, 2)], f"tied peaks {peaks}"


@cocotb.test()
async def return_after_flush(dut):
    """A beam flushed at grain 1 returns at grain 5 with its prime-start flush item, which sets
    the progress of levels 1 and 2 to grain 4, so the level-0 hit waits for the level-1 hit of
    the same grain and the two form one cluster."""
    config = dict(BASE_CONFIG, link_sweep=0, link_time=1, link_width=0)
    items = [item(0, level, 0, [], config=config) for level in range(3)]
    items.append(item(0, 0, 1, [], flush=1, config=config))
    items.append(item(0, 0, 5, [(20, 0, 1, 300)], flush=1, config=config))
    items.append(item(0, 1, 5, [(10, 0, 0, 350)], config=config))
    items += [item(0, level, grain, [], config=config) for grain in (5, 6, 7)
              for level in range(3)][2:]
    bench = await run_items(dut, items)
    assert [c["hits"] for c in bench.candidates] == [2], \
        f"returning beam's clusters {bench.candidates}"


@cocotb.test()
async def time_wrap(dut):
    """An event whose items cross the wrap of the grain index forms one cluster, which closes
    once the progress after the wrap passes it."""
    config = dict(BASE_CONFIG, link_sweep=2, link_time=8, link_width=0, trigger_threshold=600)
    last = (1 << 32) - 1
    items = []
    for grain in (last - 2, last - 1, last, 0, 1, 2, 3, 4):
        hits = [(30, 4, 0, 300 + grain % 7 * 60)] if grain in (last - 1, last, 0, 1) else []
        items += [item(0, level, grain, hits if level == 0 else [], config=config)
                  for level in range(3)]
    bench = await run_items(dut, items)
    boxes = [(c["hits"], c["time_low"], c["time_high"]) for c in bench.candidates]
    dut._log.info("candidates (hits, earliest, latest): %s", boxes)
    assert [hits for hits, _, _ in boxes] == [4], f"clusters across the wrap {boxes}"


@cocotb.test()
async def trigger_event_fields(dut):
    """Every field of a trigger event follows the model: the peak, the box and hit count after
    the firing hit, the item's epoch and clear marks."""
    config = dict(BASE_CONFIG, link_sweep=3, link_time=4, link_width=1, trigger_threshold=1000)
    items = [item(0, 0, 0, [(10, 1, 1, 400), (11, 2, 1, 1200), (12, 3, 2, 1500)], epoch=1,
                  config=config),
             item(0, 1, 0, [(6, 1, 0, 600)], epoch=1, config=config),
             item(1, 0, 0, [(40, 7, 3, 300), (44, 7, 2, 900)], epoch=1, config=config),
             item(1, 0, 1, [(42, 0, 3, 1100)], epoch=1, config=config)]
    items += [item(beam, level, grain, [], epoch=1, config=config) for grain in range(2, 4)
              for beam in range(2) for level in range(3)]
    bench = Bench(dut, seed=6)
    await bench.start()
    await bench.drive(items)
    await bench.settle(len(items))
    bench.check()
    dut._log.info("trigger events: %s", bench.triggers)
    compare("trigger event", bench.triggers, bench.model.trigger_events, dut._log)


@cocotb.test()
async def lost_triggered_cluster(dut):
    """A triggered cluster lost to an uncorrectable table word gives no candidate, and the next
    hit of its event opens a new cluster that triggers again."""
    config = dict(BASE_CONFIG, link_sweep=2, link_time=8, link_width=0, trigger_threshold=800)
    bench = Bench(dut, seed=9)
    await bench.start()
    await bench.drive([item(0, 0, 0, [(30, 5, 1, 900)], config=config),
                       item(1, 0, 0, [], config=config)])
    await bench.settle(2)
    word = table_word(dut, 0)[0]
    word.value = int(word.value) ^ 0b11
    dut._log.info("flipped two bits of beam 0 slot 0 in bank 0")
    bench.model.lose(0, 0)
    later = [item(0, 1, 0, [(15, 2, 0, 850)], config=config), item(1, 1, 0, [], config=config)]
    later += [item(beam, 2, 0, [], config=config) for beam in range(2)]
    later += [item(beam, level, grain, [], config=config) for grain in range(1, 4)
              for beam in range(2) for level in range(3)]
    await bench.drive(later)
    await bench.settle(bench.model.retired)
    bench.check(errors=[{"kind": ERR_UNCORRECTABLE, "unit": UNIT_CLUSTER, "beam": 0, "grain": 0,
                         "detail": (0b0001 << 8) | (0b0001 << 4)}])
    assert len(bench.triggers) == 2 and len(bench.candidates) == 1, \
        f"{len(bench.triggers)} triggers and {len(bench.candidates)} candidates"
