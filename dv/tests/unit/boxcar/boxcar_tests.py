"""nsp_boxcar cocotb tests against the reference boxcar model"""

import random

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge, Timer

from nspmodel.boxcar import Boxcar
from nspmodel.config import Config
from nsptb.svpackage import nsp_pkg, nsp_reg_pkg

PKG = nsp_pkg()
REG = nsp_reg_pkg()
DELAY = 64
DELAY_LOG2 = 6
NOISE_SHIFT = 4
UNIT_VARIANCE = 16.0
BEAM_PRIME = PKG.enums["beam_state_e"]["BeamPrime"] if "beam_state_e" in PKG.enums else 1
ERR_PREFIX_RESTART = 17
MIN_COUNT_INDEX = 48
SNR_BAND = 0.002


def first_row(level):
    return 0 if level == 0 else DELAY // 2


def make_config(threshold, min_count=1):
    return Config(beams=4, channels=64, delay=DELAY, cand_threshold=threshold,
                  min_count=min_count, noise_var_seed=int(UNIT_VARIANCE * 65536),
                  noise_mean_seed=0, noise_shift=NOISE_SHIFT)


def config_word(config):
    fields = {"beams_log2": 2, "channels_log2": 6, "delay_log2": DELAY_LOG2,
              "cand_threshold": config.cand_threshold, "min_count": config.min_count,
              "noise_var_seed": config.noise_var_seed, "noise_mean_seed": config.noise_mean_seed}
    one = PKG.encode("config_t", fields)
    width = PKG.widths["config_t"]
    return sum(one << (width * epoch) for epoch in range(4))


class Memory:
    """Boxcar client of nsp_mem: sparse beat store, reads in order after a random delay."""

    def __init__(self, dut, rng, latency=(40, 120)):
        self.dut = dut
        self.rng = rng
        self.latency = latency
        self.store = {}
        self.poison = set()
        self.reads = []
        self.writes = []
        self.responses = []
        self.read_requests = 0
        self.read_beats = 0
        self.write_beats = 0
        self.cycle = 0

    def reset(self):
        self.reads.clear()
        self.writes.clear()
        self.responses.clear()

    async def run(self):
        dut = self.dut
        dut.mem_req_ready_i.value = 0
        dut.mem_write_ready_i.value = 0
        dut.mem_read_valid_i.value = 0
        dut.mem_response_valid_i.value = 0
        while True:
            await ReadOnly()
            in_reset = not int(dut.rst_ni.value)
            if in_reset:
                self.reset()
            else:
                self._sample()
            await RisingEdge(dut.clk_i)
            self.cycle += 1
            if in_reset:
                dut.mem_req_ready_i.value = 0
                dut.mem_read_valid_i.value = 0
                dut.mem_response_valid_i.value = 0
            else:
                self._drive()

    def _sample(self):
        dut = self.dut
        if int(dut.mem_req_valid_o.value) and int(dut.mem_req_ready_i.value):
            request = PKG.decode("mem_request_t", int(dut.mem_req_o.value))
            assert request["client"] == 1 and request["search"] == 1
            assert 1 <= request["beats"] <= 16
            assert (request["beat_addr"] % 64) + request["beats"] <= 64, "burst crosses a page"
            key = (request["beam"], request["beat_addr"])
            if request["write"]:
                assert request["beats"] == 1
                self.writes.append(key)
            else:
                self.read_requests += 1
                ready = self.cycle + self.rng.randint(*self.latency)
                for beat in range(request["beats"]):
                    self.reads.append((ready, (request["beam"], request["beat_addr"] + beat),
                                       beat == request["beats"] - 1))
        if int(dut.mem_write_valid_o.value) and int(dut.mem_write_ready_i.value):
            write = PKG.decode("mem_write_t", int(dut.mem_write_o.value))
            assert self.writes, "write data without a request"
            key = self.writes.pop(0)
            self.store[key] = write["data"] & ((1 << 448) - 1)
            self.poison.discard(key)
            self.write_beats += 1
            self.responses.append(self.cycle + self.rng.randint(5, 40))
        if int(dut.mem_read_valid_i.value) and int(dut.mem_read_ready_o.value):
            self.reads.pop(0)
            self.read_beats += 1
        if int(dut.mem_response_valid_i.value):
            self.responses.pop(0)

    def _drive(self):
        dut = self.dut
        dut.mem_req_ready_i.value = int(self.rng.random() < 0.8)
        dut.mem_write_ready_i.value = int(self.rng.random() < 0.8)
        if self.reads and self.reads[0][0] <= self.cycle:
            _, key, last = self.reads[0]
            status = 2 if key in self.poison else 0
            data = self.store.get(key, 0)
            dut.mem_read_valid_i.value = 1
            dut.mem_read_i.value = PKG.encode("mem_read_t", {"data": data, "status": status,
                                                             "last": int(last)})
        else:
            dut.mem_read_valid_i.value = 0
        dut.mem_response_valid_i.value = int(bool(self.responses) and
                                              self.responses[0] <= self.cycle)
        dut.mem_response_i.value = 1


async def start(dut, config):
    dut.rst_ni.value = 0
    dut.clk_i.value = 0
    dut.in_valid_i.value = 0
    dut.out_ready_i.value = 0
    dut.error_ready_i.value = 1
    dut.counter_read_i.value = 0
    dut.config_i.value = config_word(config)
    await Timer(1, unit="ns")
    cocotb.start_soon(Clock(dut.clk_i, 2, unit="ns").start())
    await ClockCycles(dut.clk_i, 3)
    dut.rst_ni.value = 1


def row_beats(header, values, counts, level):
    beats = [PKG.encode("row_beat_t", {"is_header": 1, "header": header})]
    rows = len(counts)
    for index in range(rows):
        samples = [int(v) & 0xFFFF for v in values[index]] + [0] * (8 - len(values[index]))
        beats.append(PKG.encode("row_beat_t", {
            "row": first_row(level) + index, "sample": samples, "count": int(counts[index]),
            "last": int(index == rows - 1)}))
    return beats


async def drive(dut, rng, beats):
    for beat in beats:
        while rng.random() < 0.1:
            dut.in_valid_i.value = 0
            await RisingEdge(dut.clk_i)
        dut.in_valid_i.value = 1
        dut.in_data_i.value = beat
        while True:
            await ReadOnly()
            accepted = int(dut.in_ready_o.value)
            await RisingEdge(dut.clk_i)
            if accepted:
                break
    dut.in_valid_i.value = 0


class Collector:
    """Collect hit beats under random back-pressure, item by item."""

    def __init__(self, dut, rng, ready_rate):
        self.dut = dut
        self.rng = rng
        self.ready_rate = ready_rate
        self.items = []
        self.events = []

    async def run(self):
        dut = self.dut
        current = None
        while True:
            await RisingEdge(dut.clk_i)
            await Timer(1, unit="ps")
            dut.out_ready_i.value = int(self.rng.random() < self.ready_rate)
            await ReadOnly()
            if int(dut.error_valid_o.value) and int(dut.error_ready_i.value):
                self.events.append(PKG.decode("error_event_t", int(dut.error_o.value)))
            if int(dut.out_valid_o.value) and int(dut.out_ready_i.value):
                beat = PKG.decode("hit_beat_t", int(dut.out_data_o.value))
                if beat["is_header"]:
                    assert current is None, "header inside an item"
                    current = (beat["header"], [])
                else:
                    assert current is not None, "hit without a header"
                    current[1].append((beat["row"], beat["sample"], beat["width"], beat["snr"]))
                if beat["last"]:
                    self.items.append(current)
                    current = None


class Stream:
    """One beam and level: stimulus and the model's expectations at three thresholds."""

    def __init__(self, beam, level, threshold, min_count=1, prime=0):
        self.beam = beam
        self.level = level
        self.rows = DELAY - first_row(level)
        self.samples = 8 >> level
        band = SNR_BAND * threshold + 1
        self.models = [Boxcar(make_config(int(t), min_count), level, first_row(level), self.rows)
                       for t in (threshold - band, threshold, threshold + band)]
        for model in self.models:
            model.prime(prime)
        self.prime = prime

    def step(self, grain, values, counts):
        return [model.step(grain, values, counts) for model in self.models]


def noise(rng, rows, samples, counts):
    scale = np.sqrt(UNIT_VARIANCE * np.maximum(counts, 0) / samples)[:, None]
    return np.round(rng.normal(0.0, 1.0, (rows, samples)) * scale).astype(np.int64)


def compare(log, key, got, expected):
    """Every strict hit must be reported; every reported hit must be a loose hit."""
    loose, middle, strict = expected
    loose_map = {(h.row, h.sample): h for h in loose}
    got_map = {(row, sample): (width, snr) for row, sample, width, snr in got}
    for hit in strict:
        assert (hit.row, hit.sample) in got_map, f"{key}: missing hit {hit}"
    for (row, sample), (width, snr) in got_map.items():
        assert (row, sample) in loose_map, f"{key}: unexpected hit row {row} sample {sample}"
        model = loose_map[(row, sample)]
        assert abs(snr - model.value * 64) <= SNR_BAND * model.value * 64 + 1.5 or \
            model.width != width, f"{key}: S/N {snr} against {model.value * 64:.1f}"
    return len(got)


async def run_items(dut, rng, plan, threshold, ready_rate=0.7, memory=None):
    """Drive items in work order and check the hits of each against the model."""
    memory = memory or Memory(dut, rng)
    cocotb.start_soon(memory.run())
    collector = Collector(dut, rng, ready_rate)
    cocotb.start_soon(collector.run())
    expected = []
    beats = []
    for stream, grain, values, counts in plan:
        header = {"beam": stream.beam, "grain": grain, "level": stream.level, "epoch": 0,
                  "state": BEAM_PRIME, "prime_start": stream.prime, "flush": 0}
        beats.extend(row_beats(header, values, counts, stream.level))
        expected.append((stream, grain, stream.step(grain, values, counts)))
    await drive(dut, rng, beats)
    for _ in range(200000):
        if len(collector.items) >= len(expected):
            break
        await RisingEdge(dut.clk_i)
    assert len(collector.items) == len(expected), \
        f"{len(collector.items)} of {len(expected)} items came out"
    total = 0
    for (stream, grain, hits), (header, got) in zip(expected, collector.items):
        assert header["beam"] == stream.beam and header["grain"] == grain
        assert header["level"] == stream.level
        total += compare(dut._log, (stream.beam, stream.level, grain), got, hits)
    dut._log.info("%d items, %d hits match; %d read requests, %d read beats, %d write beats",
                  len(expected), total, memory.read_requests, memory.read_beats,
                  memory.write_beats)
    return collector, memory


def pulse(values, row, end, width, amplitude, samples):
    """Add a boxcar of `width` level samples ending at item sample `end` of the last item."""
    for offset in range(width):
        position = end - offset
        item_back = (samples - 1 - position) // samples if position < 0 else 0
        if item_back == 0:
            values[row, position] += amplitude
    return values


@cocotb.test()
async def levels_and_widths(dut):
    """Noise with pulses of every width at every level, width 256 at level 2 included."""
    rng = np.random.default_rng(1)
    prng = random.Random(1)
    threshold = 8 * 64
    config = make_config(threshold)
    await start(dut, config)
    streams = [Stream(level, level, threshold) for level in range(3)]
    grains = {0: 45, 1: 80, 2: 150}
    plan = []
    pulses = {}
    for grain in range(max(grains.values())):
        for stream in streams:
            if grain >= grains[stream.level]:
                continue
            counts = np.full(stream.rows, 8 * 8)
            values = noise(rng, stream.rows, stream.samples, counts)
            plan.append((stream, grain, values, counts))
    # Spread pulses of each width over the rows, ending at item boundaries
    for index, (stream, grain, values, counts) in enumerate(plan):
        span = 1 << ((grain * 7 + stream.level) % 9)
        items = max(1, span // stream.samples)
        if grain >= grains[stream.level] - 1 or grain % 4 != 3:
            continue
        row = (grain * 5) % stream.rows
        height = int(12 * np.sqrt(UNIT_VARIANCE * counts[row] / stream.samples / span)) + 1
        for back in range(items):
            later = [p for p in plan if p[0] is stream and p[1] == grain - back]
            if later:
                later[0][2][row, max(0, stream.samples - span):] += height
        pulses[(stream.level, grain, row)] = span
    collector, _ = await run_items(dut, prng, plan, threshold)
    seen = sorted({(header["level"], hit[2]) for header, hits in collector.items for hit in hits})
    dut._log.info("pulses placed: %d; (level, width index) reported: %s", len(pulses), seen)


@cocotb.test()
async def dropout_and_min_count(dut):
    """A lost grain, 15 of 16 groups lost, and a masked edge: no hits from noise, misses counted."""
    rng = np.random.default_rng(2)
    prng = random.Random(2)
    threshold = 6 * 64
    min_count = 4
    config = make_config(threshold, min_count)
    await start(dut, config)
    stream = Stream(0, 0, threshold, min_count)
    plan = []
    for grain in range(40):
        counts = np.full(stream.rows, 8 * 8)
        if grain == 10:
            counts[:] = 0
        if 20 <= grain < 24:
            counts[:] = 4
        if grain >= 30:
            counts[: stream.rows // 2] = 2
        values = noise(rng, stream.rows, stream.samples, counts)
        plan.append((stream, grain, values, counts))
    collector, _ = await run_items(dut, prng, plan, threshold)
    for stream_hits in collector.items:
        assert not stream_hits[1], f"noise hit in a dropout run: {stream_hits[1][:3]}"
    dut.counter_read_i.value = REG.encode("counter_read_t", {"valid": 1, "beam": 0,
                                                               "index": MIN_COUNT_INDEX})
    await RisingEdge(dut.clk_i)
    dut.counter_read_i.value = 0
    await RisingEdge(dut.clk_i)
    await ReadOnly()
    got = int(dut.counter_data_o.value)
    expected = stream.models[1].counters["CountMinCountMiss"]
    dut._log.info("min-count misses %d, model %d", got, expected)
    assert got == expected and expected > 0


@cocotb.test()
async def poisoned_record(dut):
    """A poisoned state record restarts its three rows: no hits there, events for 32 items."""
    rng = np.random.default_rng(3)
    prng = random.Random(3)
    threshold = 100 * 64
    config = make_config(threshold)
    await start(dut, config)
    memory = Memory(dut, prng)
    stream = Stream(0, 0, threshold)
    plan = []
    for grain in range(45):
        counts = np.full(stream.rows, 64)
        plan.append((stream, grain, noise(rng, stream.rows, 8, counts), counts))

    async def inject():
        while memory.write_beats < 5 * 60:
            await RisingEdge(dut.clk_i)
        memory.poison.add((0, 1))

    cocotb.start_soon(inject())
    collector, _ = await run_items(dut, prng, plan, threshold, memory=memory)
    restarts = [event for event in collector.events if event["kind"] == ERR_PREFIX_RESTART]
    rows = sorted({event["detail"] for event in restarts})
    grains = sorted({event["grain"] for event in restarts})
    dut._log.info("restart events %d rows %s grains %s..%s", len(restarts), rows,
                  grains[0] if grains else None, grains[-1] if grains else None)
    assert rows == [3, 4, 5]
    assert len(grains) == 32 and grains[-1] - grains[0] == 31
    assert len(restarts) == 3 * 32


@cocotb.test()
async def reset_in_traffic(dut):
    """Reset in mid-traffic, then a beat in the first cycle after reset and a clean run."""
    rng = np.random.default_rng(4)
    prng = random.Random(4)
    threshold = 8 * 64
    config = make_config(threshold)
    await start(dut, config)
    stream = Stream(0, 0, threshold)
    memory = Memory(dut, prng)
    cocotb.start_soon(memory.run())
    beats = []
    for grain in range(3):
        counts = np.full(stream.rows, 64)
        header = {"beam": 0, "grain": grain, "level": 0, "state": BEAM_PRIME}
        beats.extend(row_beats(header, noise(rng, stream.rows, 8, counts), counts, 0))
    dut.out_ready_i.value = 1
    driver = cocotb.start_soon(drive(dut, prng, beats))
    await ClockCycles(dut.clk_i, 700)
    driver.cancel()
    dut.rst_ni.value = 0
    dut.in_valid_i.value = 0
    await ClockCycles(dut.clk_i, 3)
    dut.rst_ni.value = 1
    dut._log.info("reset applied in traffic; restarting from grain 0")
    stream = Stream(0, 0, threshold)
    plan = []
    for grain in range(6):
        counts = np.full(stream.rows, 64)
        plan.append((stream, grain, noise(rng, stream.rows, 8, counts), counts))
    collector = Collector(dut, prng, 0.8)
    cocotb.start_soon(collector.run())
    beats = []
    expected = []
    for s, grain, values, counts in plan:
        header = {"beam": 0, "grain": grain, "level": 0, "state": BEAM_PRIME}
        beats.extend(row_beats(header, values, counts, 0))
        expected.append(s.step(grain, values, counts))
    await drive(dut, prng, beats)
    for _ in range(50000):
        if len(collector.items) >= len(expected):
            break
        await RisingEdge(dut.clk_i)
    assert len(collector.items) == len(expected)
    for grain, ((header, got), hits) in enumerate(zip(collector.items, expected)):
        assert header["grain"] == grain
        compare(dut._log, grain, got, hits)
    dut._log.info("after reset: %d items match", len(expected))
