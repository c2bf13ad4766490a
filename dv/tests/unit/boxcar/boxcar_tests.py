"""nsp_boxcar cocotb tests against the reference boxcar model"""

import dataclasses
import math
import random

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge, Timer

from nspmodel.boxcar import SNR_MAX_CODE, Boxcar
from nspmodel.budget import boxcar_traffic
from nspmodel.config import WIDTHS, Config
from nspmodel.errlog import boxcar_record_reach, boxcar_span
from nspmodel.plan import compute_plan
from nsptb.svpackage import nsp_pkg, nsp_reg_pkg

PKG = nsp_pkg()
REG = nsp_reg_pkg()
DELAY = 64
DELAY_LOG2 = 6
UNIT_VARIANCE = 16.0
FULL_COUNT = 64
BEAM_PRIME = PKG.enums["beam_state_e"]["BeamPrime"]
BEAM_RUN = PKG.enums["beam_state_e"]["BeamRun"]
BEAM_REJOIN = PKG.enums["beam_state_e"]["BeamRejoin"]
ERR_PREFIX_RESTART = PKG.enums["error_kind_e"]["ErrPrefixRestart"]
MIN_COUNT_INDEX = REG.enums["counter_e"]["CountMinCountMiss"]
SNR_BAND = 0.002
NARROW = 6
ROOTS_BASE = 10
ROOT_UNITS = 4
STARTUP_CYCLES = 500
RETIRE_CYCLES = 5000

# Beam regions of 1 MB, in beats from DATA_BASE
BEAM_STRIDE = 0x10_0000
STRIDE_BEATS = BEAM_STRIDE // 64

# Boxcar block of level 0 at D = 64, from "Boxcar area" in the External memory section
TAIL_BASE = 0
TAIL_BEATS = math.ceil(DELAY / 3)
TAIL_SLOTS = 8
RING_BASE = TAIL_BASE + TAIL_BEATS * TAIL_SLOTS
RING_BEATS = math.ceil(DELAY / 9)
RING_SLOTS = 64
INIT_LIMIT = 20000


def first_row(level):
    return 0 if level == 0 else DELAY // 2


def make_config(threshold, min_count=1, noise_shift=4, mean_seed=0, rfi_settle=0, noise_settle=0):
    return Config(beams=4, channels=64, delay=DELAY, cand_threshold=threshold,
                  min_count=min_count, noise_var_seed=int(UNIT_VARIANCE * 65536),
                  noise_mean_seed=mean_seed, noise_shift=noise_shift, rfi_settle=rfi_settle,
                  noise_settle=noise_settle)


def config_word(config, epochs=None):
    """The four epochs' configurations, each `config` unless `epochs` lists them."""
    width = PKG.widths["config_t"]
    word = 0
    for epoch, one in enumerate(epochs or [config] * 4):
        fields = {"beams_log2": 2, "channels_log2": 6, "delay_log2": DELAY_LOG2,
                  "cand_threshold": one.cand_threshold, "min_count": one.min_count,
                  "noise_var_seed": one.noise_var_seed, "noise_mean_seed": one.noise_mean_seed,
                  "noise_shift": one.noise_shift, "rfi_settle": one.rfi_settle,
                  "noise_settle": one.noise_settle, "beam_stride": BEAM_STRIDE}
        word |= PKG.encode("config_t", fields) << (width * epoch)
    return word


class Memory:
    """Boxcar client of nsp_mem: sparse beat store, reads in order after a random delay.

    A beat is returned poisoned while its key is in `poison`, or when a read
    of it is issued for a grain listed in `poison_reads`. With `throttle` set,
    read and write data beats together move at most at that share of the cycles.
    With `power_up` set, a beat never written holds power-up contents. A read of
    it that is not marked stale returns it poisoned and is kept in
    `unwritten_reads`, because nsp_mem would report its ECC result as an error.
    """

    def __init__(self, dut, rng, latency=(40, 120), throttle=None, power_up=False):
        self.dut = dut
        self.rng = rng
        self.latency = latency
        self.throttle = throttle
        self.power_up = power_up
        self.unwritten_reads = []
        self.credit = 0.0
        self.store = {}
        self.poison = set()
        self.poison_reads = set()
        self.reads = []
        self.writes = []
        self.responses = []
        self.read_requests = 0
        self.read_beats = 0
        self.write_beats = 0
        self.poisoned_beats = 0
        self.by_level = {level: {"requests": 0, "read_beats": 0, "write_beats": 0,
                                 "write_requests": 0} for level in range(3)}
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
            low = request["beam"] * STRIDE_BEATS
            assert low <= request["beat_addr"] <= low + STRIDE_BEATS - request["beats"], \
                f"beam {request['beam']} request at beat {request['beat_addr']} leaves its region"
            key = (request["beam"], request["beat_addr"])
            tally = self.by_level[request["level"]]
            if request["write"]:
                for beat in range(request["beats"]):
                    self.writes.append(((request["beam"], request["beat_addr"] + beat),
                                        beat == request["beats"] - 1))
                tally["write_beats"] += request["beats"]
                tally["write_requests"] += 1
            else:
                self.read_requests += 1
                tally["requests"] += 1
                tally["read_beats"] += request["beats"]
                ready = self.cycle + self.rng.randint(*self.latency)
                for beat in range(request["beats"]):
                    address = request["beat_addr"] + beat
                    poisoned = (request["beam"], address, request["grain"]) in self.poison_reads
                    if self.power_up and (request["beam"], address) not in self.store \
                            and not request["stale"]:
                        self.unwritten_reads.append((request["beam"], address, request["grain"]))
                        poisoned = True
                    self.reads.append((ready, (request["beam"], address),
                                       beat == request["beats"] - 1, poisoned))
        if int(dut.mem_write_valid_o.value) and int(dut.mem_write_ready_i.value):
            write = PKG.decode("mem_write_t", int(dut.mem_write_o.value))
            assert self.writes, "write data without a request"
            key, last = self.writes.pop(0)
            assert write["last"] == int(last), "write last does not end the burst"
            self.store[key] = write["data"] & ((1 << 448) - 1)
            self.poison.discard(key)
            self.write_beats += 1
            self.credit -= 1
            if last:
                self.responses.append(self.cycle + self.rng.randint(5, 40))
        if int(dut.mem_read_valid_i.value) and int(dut.mem_read_ready_o.value):
            self.reads.pop(0)
            self.read_beats += 1
            self.credit -= 1
        if int(dut.mem_response_valid_i.value):
            self.responses.pop(0)

    def _drive(self):
        dut = self.dut

        # Earn half a beat a cycle under a throttle, with at most two beats saved up
        beats = 2
        if self.throttle is not None:
            self.credit = min(self.credit + self.throttle, 2.0)
            beats = int(self.credit)
        read_ready = bool(self.reads) and self.reads[0][0] <= self.cycle and beats >= 1
        dut.mem_req_ready_i.value = int(self.rng.random() < 0.8)
        dut.mem_write_ready_i.value = int(self.rng.random() < 0.8 and beats >= 1 + read_ready)
        if read_ready:
            _, key, last, poisoned = self.reads[0]
            poisoned = poisoned or key in self.poison
            self.poisoned_beats += int(poisoned)
            data = 0 if poisoned else self.store.get(key, 0)
            dut.mem_read_valid_i.value = 1
            dut.mem_read_i.value = PKG.encode("mem_read_t", {"data": data,
                                                             "status": 2 if poisoned else 0,
                                                             "last": int(last)})
        else:
            dut.mem_read_valid_i.value = 0
        dut.mem_response_valid_i.value = int(bool(self.responses) and
                                              self.responses[0] <= self.cycle)
        dut.mem_response_i.value = 1


async def initialize(dut):
    """Run the record SRAM initialization; input must stay refused until it ends."""
    dut.init_i.value = 1
    await RisingEdge(dut.clk_i)
    dut.init_i.value = 0
    for cycle in range(INIT_LIMIT):
        await ReadOnly()
        if int(dut.init_done_o.value):
            dut._log.info("record SRAM initialized in %d cycles", cycle)
            await RisingEdge(dut.clk_i)
            return cycle
        assert not int(dut.in_ready_o.value), "input taken before initialization ended"
        await RisingEdge(dut.clk_i)
    assert False, f"record SRAM initialization not done in {INIT_LIMIT} cycles"


async def start(dut, config, epochs=None):
    dut.rst_ni.value = 0
    dut.clk_i.value = 0
    dut.init_i.value = 0
    dut.scrub_req_i.value = 0
    dut.in_valid_i.value = 0
    dut.out_ready_i.value = 0
    dut.error_ready_i.value = 1
    dut.counter_read_i.value = 0
    dut.mem_req_ready_i.value = 0
    dut.mem_write_ready_i.value = 0
    dut.mem_read_valid_i.value = 0
    dut.mem_response_valid_i.value = 0
    dut.config_i.value = config_word(config, epochs)
    await Timer(1, unit="ns")
    cocotb.start_soon(Clock(dut.clk_i, 2, unit="ns").start())
    await ClockCycles(dut.clk_i, 3)
    dut.rst_ni.value = 1
    await initialize(dut)


def row_beats(header, values, counts, level):
    beats = [PKG.encode("row_beat_t", {"is_header": 1, "header": header})]
    rows = len(counts)
    for index in range(rows):
        samples = [int(v) & 0xFFFF for v in values[index]] + [0] * (8 - len(values[index]))
        beats.append(PKG.encode("row_beat_t", {
            "row": first_row(level) + index, "sample": samples, "count": int(counts[index]),
            "last": int(index == rows - 1)}))
    return beats


STALL_LIMIT = 100000


async def drive(dut, rng, beats, idle=0.1):
    for number, beat in enumerate(beats):
        while number and rng.random() < idle:
            dut.in_valid_i.value = 0
            await RisingEdge(dut.clk_i)
        dut.in_valid_i.value = 1
        dut.in_data_i.value = beat

        # Fail on a unit that stops taking input, as the cycle watchdog
        for _ in range(STALL_LIMIT):
            await ReadOnly()
            accepted = int(dut.in_ready_o.value)
            await RisingEdge(dut.clk_i)
            if accepted:
                break
        else:
            assert False, f"beat {number} of {len(beats)} not taken in {STALL_LIMIT} cycles"
    dut.in_valid_i.value = 0


async def read_counter(dut, beam, index):
    dut.counter_read_i.value = REG.encode("counter_read_t", {"valid": 1, "beam": beam,
                                                               "index": index})
    await RisingEdge(dut.clk_i)
    dut.counter_read_i.value = 0
    await RisingEdge(dut.clk_i)
    await ReadOnly()
    value = int(dut.counter_data_o.value)
    await RisingEdge(dut.clk_i)
    return value


class Collector:
    """Collect hit beats under random back-pressure, item by item."""

    def __init__(self, dut, rng, ready_rate):
        self.dut = dut
        self.rng = rng
        self.ready_rate = ready_rate
        self.items = []
        self.item_cycles = []
        self.events = []
        self.last_cycle = 0
        self.cycle = 0

    async def run(self):
        dut = self.dut
        current = None
        while True:
            await RisingEdge(dut.clk_i)
            self.cycle += 1
            await Timer(1, unit="ps")
            dut.out_ready_i.value = int(self.rng.random() < self.ready_rate)
            await ReadOnly()
            if int(dut.error_valid_o.value) and int(dut.error_ready_i.value):
                event = PKG.decode("error_event_t", int(dut.error_o.value))
                event["span"] = int(dut.error_span_o.value)
                self.events.append(event)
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
                    self.item_cycles.append(self.cycle)
                    self.last_cycle = self.cycle
                    current = None


class Stream:
    """One beam and level: the model's expectations at three thresholds around the real one."""

    def __init__(self, beam, level, threshold, min_count=1, noise_shift=4, mean_seed=0, prime=0,
                 settle=(0, 0)):
        self.beam = beam
        self.level = level
        self.rows = DELAY - first_row(level)
        self.samples = 8 >> level
        band = SNR_BAND * threshold + 1
        self.models = [Boxcar(make_config(int(t), min_count, noise_shift, mean_seed, *settle),
                              level, first_row(level), self.rows)
                       for t in (threshold - band, threshold, threshold + band)]
        self.state = BEAM_PRIME
        self.reprime(prime, BEAM_PRIME)

    def reprime(self, grain, state):
        """Start the history again at `grain`, seeding the estimate only in PRIME."""
        for model in self.models:
            model.prime(grain, seed=state == BEAM_PRIME)
        self.prime = grain
        self.state = state

    def header(self, grain):
        return {"beam": self.beam, "grain": grain, "level": self.level, "epoch": 0,
                "state": self.state, "prime_start": self.prime, "flush": 0}

    def step(self, grain, values, counts):
        return [model.step(grain, values, counts) for model in self.models]


def noise(rng, rows, samples, counts, offset=0.0):
    """Gaussian rows of variance UNIT_VARIANCE per unit of count, rounded to integers."""
    scale = np.sqrt(UNIT_VARIANCE * np.maximum(counts, 0) / samples)[:, None]
    values = rng.normal(0.0, 1.0, (rows, samples)) * scale + offset
    return np.floor(values + 0.5).astype(np.int64)


def compare(key, got, expected, withheld=None):
    """Check one item's hits against the model at the loose, middle and strict thresholds.

    Every strict hit must be reported and every reported hit must be a loose hit.
    `withheld(row, sample, width)` names windows that the specification keeps out
    of the search after a memory error. A strict hit on such a window need not be
    reported, and no reported hit may use one.
    """
    loose, _, strict = expected
    loose_map = {(h.row, h.sample): h for h in loose}
    got_map = {(row, sample): (width, snr) for row, sample, width, snr in got}
    for hit in strict:
        if withheld and withheld(hit.row, hit.sample, hit.width):
            continue
        assert (hit.row, hit.sample) in got_map, f"{key}: missing hit {hit}"
    for (row, sample), (width, snr) in got_map.items():
        assert (row, sample) in loose_map, f"{key}: unexpected hit row {row} sample {sample}"
        assert not (withheld and withheld(row, sample, width)), \
            f"{key}: hit on withheld window row {row} sample {sample} width {width}"
        model = loose_map[(row, sample)]
        if withheld and withheld(row, sample, model.width):
            continue
        # Compare with the code range, because a window that its lagged estimate has not yet
        # learned can saturate
        target = min(model.value * 64, SNR_MAX_CODE)
        assert abs(snr - target) <= SNR_BAND * target + 1.5 or \
            model.width != width, f"{key}: S/N {snr} against {model.value * 64:.1f}"
    return len(got)


async def run_items(dut, rng, plan, ready_rate=0.7, memory=None, withheld=None, timeout=400000):
    """Drive items in work order and check the hits of each against the model.

    A plan entry is (stream, grain, values, counts) or, to start the history
    again first, (stream, grain, values, counts, state). A sixth field gives a
    prime start other than the item's grain.
    """
    memory = memory or Memory(dut, rng)
    cocotb.start_soon(memory.run())
    collector = Collector(dut, rng, ready_rate)
    cocotb.start_soon(collector.run())
    expected = []
    beats = []
    for entry in plan:
        stream, grain, values, counts = entry[:4]
        if len(entry) > 4:
            stream.reprime(entry[5] if len(entry) > 5 else grain, entry[4])
        beats.extend(row_beats(stream.header(grain), values, counts, stream.level))
        expected.append((stream, grain, stream.step(grain, values, counts)))
    dut._log.info("driving %d items, %d beats", len(expected), len(beats))
    first_cycle = collector.cycle
    await drive(dut, rng, beats)
    for _ in range(timeout):
        if len(collector.items) >= len(expected):
            break
        await RisingEdge(dut.clk_i)
    assert len(collector.items) == len(expected), \
        f"{len(collector.items)} of {len(expected)} items came out"
    total = 0
    for (stream, grain, hits), (header, got) in zip(expected, collector.items):
        assert header["beam"] == stream.beam and header["grain"] == grain
        assert header["level"] == stream.level
        check = withheld(stream, grain) if withheld else None
        total += compare((stream.beam, stream.level, grain), got, hits, check)
    dut._log.info("%d items, %d hits match in %d cycles; %d read requests, %d read beats, "
                  "%d write beats", len(expected), total, collector.last_cycle - first_cycle,
                  memory.read_requests, memory.read_beats, memory.write_beats)
    collector.expected = expected
    return collector, memory


def window_reach(width, sample, samples):
    """Items back to the first sample of a window, and to the oldest count it reads."""
    back = max(0, (width - 1 - sample + samples - 1) // samples)
    if width < samples:
        counts = 0 if sample == samples - 1 else 1
    else:
        counts = width // samples - (1 if sample == samples - 1 else 0)
    return back, counts


def withheld_after_restart(rows, restart, samples):
    """Withhold the windows of the restarted rows that end at the restart grain or reach back
    past it."""
    def withheld(_, grain):
        def check(row, sample, width_index):
            back, _ = window_reach(WIDTHS[width_index], sample, samples)
            return row in rows and (grain == restart or restart <= grain < restart + back)
        return check
    return withheld


@cocotb.test()
async def levels_and_widths(dut):
    """A pulse of every width at every level, width 256 at level 2 included: each is reported."""
    rng = np.random.default_rng(1)
    prng = random.Random(1)
    threshold = 8 * 64
    noise_shift = 12
    await start(dut, make_config(threshold, noise_shift=noise_shift))
    streams = [Stream(level, level, threshold, noise_shift=noise_shift) for level in range(3)]
    grains = {0: 44, 1: 82, 2: 164}
    plan = {}
    order = []
    for grain in range(max(grains.values())):
        for stream in streams:
            if grain < grains[stream.level]:
                counts = np.full(stream.rows, FULL_COUNT)
                plan[(stream.level, grain)] = noise(rng, stream.rows, stream.samples, counts)
                order.append((stream, grain, counts))

    # Place each width on its own row, ending at the last sample of the level's last item
    for stream in streams:
        samples = stream.samples
        last = grains[stream.level] - 1
        sigma = math.sqrt(UNIT_VARIANCE * FULL_COUNT / samples)
        for index, width in enumerate(WIDTHS):
            row = 2 + 3 * index
            height = int(round(12 * sigma / math.sqrt(width)))
            for position in range(width):
                grain = last - position // samples
                plan[(stream.level, grain)][row, samples - 1 - position % samples] += height
    items = [(stream, grain, plan[(stream.level, grain)], counts)
             for stream, grain, counts in order]
    collector, _ = await run_items(dut, prng, items)
    seen = {(header["level"], hit[2]) for header, hits in collector.items for hit in hits}
    missing = [(level, index) for level in range(3) for index in range(len(WIDTHS))
               if (level, index) not in seen]
    dut._log.info("(level, width index) reported: %s", sorted(seen))
    assert not missing, f"widths never reported: {missing}"


def gaussian_hits(level, items, threshold, noise_shift, replicas, seed):
    """Hits per width index for unit Gaussian rows on the boxcar grid, per replica.

    Runs in floating point the running mean and variance of "Noise estimate",
    with nu clipped at 5 v and seeded with the true values, and evaluates
    every width where the specification does, with the prime-start
    eligibility rule. The best width at each sample wins, the narrower one on
    equal codes, as in the hardware.
    """
    rng = np.random.default_rng(seed)
    samples = 8 >> level
    rows = np.arange(first_row(level), DELAY)
    total = items * samples
    rate = 2.0 ** -noise_shift
    counts = np.zeros((replicas, len(WIDTHS)))
    for replica in range(replicas):
        series = rng.normal(0.0, 1.0, (len(rows), total))
        prefix = np.concatenate([np.zeros((len(rows), 1)), np.cumsum(series, axis=1)], axis=1)

        # Track the estimate each item uses, before its own update
        mean = np.zeros((len(rows), items))
        variance = np.ones((len(rows), items))
        for item in range(items - 1):
            item_sum = series[:, item * samples:(item + 1) * samples].sum(axis=1)
            error = item_sum - samples * mean[:, item]
            mean[:, item + 1] = mean[:, item] + rate * (item_sum / samples - mean[:, item])
            nu = np.minimum(error * error / samples, 5 * variance[:, item])
            variance[:, item + 1] = variance[:, item] + rate * (nu - variance[:, item])
        sample_mean = np.repeat(mean, samples, axis=1)
        sample_variance = np.repeat(variance, samples, axis=1)

        best_code = np.full((len(rows), total), -1.0)
        best_width = np.zeros((len(rows), total), dtype=int)
        end = np.arange(total)
        for index, width in enumerate(WIDTHS):
            start = end + 1 - width
            valid = start >= 0
            if index >= NARROW:
                valid &= (end % samples) == samples - 1
            box = np.where(valid, prefix[:, end + 1] - prefix[:, np.maximum(start, 0)], 0.0)
            value = (box - width * sample_mean) / np.sqrt(sample_variance * width)
            code = np.floor(value * 64 + 0.5)
            eligible = valid[None, :] & ((end + 1)[None, :] >= rows[:, None] + width)
            better = eligible & (code >= threshold) & (code > best_code)
            best_code = np.where(better, code, best_code)
            best_width = np.where(better, index, best_width)
        for index in range(len(WIDTHS)):
            counts[replica, index] = np.sum((best_code >= 0) & (best_width == index))
    return counts


@cocotb.test()
async def noise_hit_rate(dut):
    """Noise only, with a mean offset, at three levels: hits per level and width as Gaussian.

    The rows carry a mean of 0.5 per level sample, which the seeded running mean
    must remove. Expected hits per width come from unit Gaussian rows on the same
    grid with the specified running estimate in floating point, over 40 replicas.
    The bound is the replica mean plus or minus five replica standard deviations
    plus 3 hits, per level and width and per level total.
    """
    rng = np.random.default_rng(5)
    prng = random.Random(5)
    threshold = 176
    noise_shift = 10
    mean_seed = 128
    await start(dut, make_config(threshold, noise_shift=noise_shift, mean_seed=mean_seed))
    streams = [Stream(level, level, threshold, noise_shift=noise_shift, mean_seed=mean_seed)
               for level in range(3)]
    grains = {0: 48, 1: 100, 2: 320}
    plan = []
    for grain in range(max(grains.values())):
        for stream in streams:
            if grain < grains[stream.level]:
                counts = np.full(stream.rows, FULL_COUNT)
                values = noise(rng, stream.rows, stream.samples, counts, offset=0.5)
                plan.append((stream, grain, values, counts))
    collector, _ = await run_items(dut, prng, plan)
    for level in range(3):
        got = np.zeros(len(WIDTHS))
        for header, hits in collector.items:
            if header["level"] == level:
                for hit in hits:
                    got[hit[2]] += 1
        reference = gaussian_hits(level, grains[level], threshold, noise_shift, 40, 100 + level)
        mean = reference.mean(axis=0)
        spread = reference.std(axis=0)
        dut._log.info("level %d hits per width %s, Gaussian mean %s, sd %s", level,
                      got.astype(int).tolist(), np.round(mean, 1).tolist(),
                      np.round(spread, 1).tolist())
        for index in range(len(WIDTHS)):
            assert abs(got[index] - mean[index]) <= 5 * spread[index] + 3, \
                f"level {level} width index {index}: {got[index]} hits against {mean[index]:.1f}"
        totals = reference.sum(axis=1)
        assert abs(got.sum() - totals.mean()) <= 5 * totals.std() + 3, \
            f"level {level}: {got.sum()} hits against {totals.mean():.1f}"
        assert got.sum() > 0


@cocotb.test()
async def dropout_and_min_count(dut):
    """A lost grain, 15 of 16 groups lost, and a masked edge: no hits from noise, misses counted."""
    rng = np.random.default_rng(2)
    prng = random.Random(2)
    threshold = 6 * 64
    min_count = 4
    await start(dut, make_config(threshold, min_count))
    stream = Stream(0, 0, threshold, min_count)
    plan = []
    for grain in range(40):
        counts = np.full(stream.rows, FULL_COUNT)
        if grain == 10:
            counts[:] = 0
        if 20 <= grain < 24:
            counts[:] = 4
        if grain >= 30:
            counts[: stream.rows // 2] = 2
        values = noise(rng, stream.rows, stream.samples, counts)
        plan.append((stream, grain, values, counts))
    collector, _ = await run_items(dut, prng, plan)
    for stream_hits in collector.items:
        assert not stream_hits[1], f"noise hit in a dropout run: {stream_hits[1][:3]}"
    got = await read_counter(dut, 0, MIN_COUNT_INDEX)
    expected = stream.models[1].counters["CountMinCountMiss"]
    dut._log.info("min-count misses %d, model %d", got, expected)
    assert got == expected and expected > 0


@cocotb.test()
async def partial_dropouts(dut):
    """15 of 16 channel groups lost in one grain, and an automatic mask set and released.

    Row bands see different losses at once, with MIN_COUNT low enough that the
    thinned windows are searched. No band may produce a noise hit, and the
    CountMinCountMiss of every beam must match the model.
    """
    rng = np.random.default_rng(6)
    prng = random.Random(6)
    threshold = 5 * 64
    min_count = 1
    await start(dut, make_config(threshold, min_count))
    streams = [Stream(1, level, threshold, min_count) for level in range(2)]
    plan = []
    for grain in range(48):
        for stream in streams:
            counts = np.full(stream.rows, FULL_COUNT)
            band = stream.rows // 4
            if grain == 20:
                counts[:band] = FULL_COUNT // 16
            if 25 <= grain < 31:
                counts[band:2 * band] = FULL_COUNT * 3 // 4
            if grain in (33, 34):
                counts[2 * band:3 * band] = 0
            values = noise(rng, stream.rows, stream.samples, counts)
            plan.append((stream, grain, values, counts))
    collector, _ = await run_items(dut, prng, plan)
    hits = [hit for _, item_hits in collector.items for hit in item_hits]
    assert not hits, f"noise hits in a dropout run: {hits[:3]}"
    got = await read_counter(dut, 1, MIN_COUNT_INDEX)
    expected = sum(stream.models[1].counters["CountMinCountMiss"] for stream in streams)
    dut._log.info("min-count misses %d, model %d", got, expected)
    assert got == expected and expected > 0


@cocotb.test()
async def mid_run_prime(dut):
    """A beam primed mid-run at a large grain, primed again, then rejoined: eligibility restarts."""
    rng = np.random.default_rng(7)
    prng = random.Random(7)
    threshold = 3 * 64
    await start(dut, make_config(threshold))
    stream = Stream(2, 0, threshold, prime=70001)
    other = Stream(2, 1, threshold, prime=70001)
    plan = []
    for grain in range(70001, 70061):
        for current in (stream, other):
            counts = np.full(current.rows, FULL_COUNT)
            values = noise(rng, current.rows, current.samples, counts)
            if grain in (70020, 70044):
                state = BEAM_PRIME if grain == 70020 else BEAM_REJOIN
                plan.append((current, grain, values, counts, state))
            else:
                plan.append((current, grain, values, counts))
    collector, _ = await run_items(dut, prng, plan)
    total = sum(len(hits) for _, hits in collector.items)
    assert total > 0, "no hits to check eligibility with"


@cocotb.test()
async def settle_spans(dut):
    """Settle spans after a PRIME, none after a REJOIN, and a PRIME long past.

    With RFI_SETTLE 1 and NOISE_SETTLE 2, beam 0 holds its estimate until the lagged item leaves
    nsp_rfi's span, ramps the shift over 4 items and searches from item 38. It then rejoins and
    searches at once on the kept estimate. Beam 1 is primed and continues nearly 2^31 grains
    later, at the last grains that still lie after its prime start, where the lagged items lie
    far past both spans.
    """
    rng = np.random.default_rng(8)
    prng = random.Random(8)
    threshold = 3 * 64
    settle = (1, 2)
    await start(dut, make_config(threshold, rfi_settle=settle[0], noise_settle=settle[1]))
    streams = [Stream(beam, 0, threshold, settle=settle) for beam in range(2)]
    far = 100 + (1 << 31) - 64
    grains = [list(range(0, 56)), [100] + list(range(far + 1, far + 41))]
    plan = []
    for step in range(max(len(beam_grains) for beam_grains in grains)):
        for stream, beam_grains in zip(streams, grains):
            if step >= len(beam_grains):
                continue
            grain = beam_grains[step]
            counts = np.full(stream.rows, FULL_COUNT)
            values = noise(rng, stream.rows, stream.samples, counts)
            if (stream.beam, step) in ((0, 0), (1, 0)):
                plan.append((stream, grain, values, counts, BEAM_PRIME))
            elif (stream.beam, step) == (0, 44):
                plan.append((stream, grain, values, counts, BEAM_REJOIN))
            else:
                plan.append((stream, grain, values, counts))

    # Check that each phase has hits the model expects, so that every rule is exercised
    collector, _ = await run_items(dut, prng, plan)
    phases = {"settled after PRIME": (0, 38, 44), "after REJOIN": (0, 44, 56),
              "long past PRIME": (1, 1, 41)}
    for name, (beam, first, end) in phases.items():
        expected = sum(len(hits[1]) for stream, grain, hits in collector.expected
                       if stream.beam == beam and grains[beam].index(grain) in range(first, end))
        dut._log.info("%s: %d hits expected at the middle threshold", name, expected)
        assert expected > 0, f"no hits to check {name} with"


@cocotb.test()
async def before_prime_start(dut):
    """Items before their prime start read no history and are never searched.

    Beam 0 searches from grain 0 over memory with power-up contents, then takes
    items before a later prime start, as a sequence jump releases them, two gap
    items and one with a strong pulse. Every read of such an item lies before
    the prime start, so it is marked stale and no never-written beat is read as
    history. The items give no hit, and from the later prime start on the hits
    equal the model's from an empty history.
    """
    rng = np.random.default_rng(9)
    prng = random.Random(9)
    threshold = 3 * 64
    await start(dut, make_config(threshold))
    stream = Stream(0, 0, threshold)
    later = 40
    plan = []
    for grain in range(20):
        counts = np.full(stream.rows, FULL_COUNT)
        values = noise(rng, stream.rows, stream.samples, counts)
        plan.append((stream, grain, values, counts) + ((BEAM_PRIME,) if grain == 0 else ()))
    for position, grain in enumerate(range(20, 23)):
        counts = np.full(stream.rows, 0 if position < 2 else FULL_COUNT)
        values = noise(rng, stream.rows, stream.samples, counts)
        if position == 2:
            values[:, :] += 200
        plan.append((stream, grain, values, counts)
                    + ((BEAM_PRIME, later) if position == 0 else ()))
    for grain in range(later, later + 24):
        counts = np.full(stream.rows, FULL_COUNT)
        values = noise(rng, stream.rows, stream.samples, counts)
        plan.append((stream, grain, values, counts) + ((BEAM_PRIME,) if grain == later else ()))
    memory = Memory(dut, prng, power_up=True)
    collector, _ = await run_items(dut, prng, plan, memory=memory)

    # Check the items before the prime start and the reads of never-written beats
    for header, hits in collector.items:
        if 20 <= header["grain"] < 23:
            assert header["prime_start"] == later
            assert not hits, f"grain {header['grain']} before its prime start has hits {hits[:3]}"
    searched = sum(len(hits) for header, hits in collector.items if header["grain"] >= later)
    dut._log.info("%d hits after the later prime start, %d reads of never-written beats, "
                  "%d error events", searched, len(memory.unwritten_reads), len(collector.events))
    assert searched > 0, "no hits to check the search after the prime start with"
    assert not memory.unwritten_reads, \
        f"never-written beats read as history: {memory.unwritten_reads[:4]}"
    assert not collector.events, f"error events: {collector.events[:4]}"


MACRO_DEPTH = {"gen_2048x39": 2048, "gen_256x256": 256, "gen_64x256": 64, "gen_256x32": 256,
               "gen_128x64": 128}
ERR_UNCORRECTABLE = PKG.enums["error_kind_e"]["ErrUncorrectable"]
ERR_CORRECTABLE = PKG.enums["error_kind_e"]["ErrCorrectable"]


def stored_word(ecc_ram, address):
    """Handle of the RAM model word holding one address of an ECC RAM, data bits lowest."""
    ram = ecc_ram.u_ram
    if hasattr(ram, "gen_flops"):
        return ram.gen_flops.mem_q[address]
    for name, depth in MACRO_DEPTH.items():
        if hasattr(ram.gen_macro.gen_row[0].gen_column[0], name):
            column = ram.gen_macro.gen_row[address // depth].gen_column[0]
            return getattr(column, name).u_macro.mem[address % depth]
    raise AssertionError("no RAM model found under the ECC RAM")


async def corrupt_records(dut, targets, level=0, flip=0b11):
    """Flip data bits of a record at a level right after a chosen write lands.

    `targets` maps a record address to the write count after which it is corrupted, so
    the next read of the record finds an uncorrectable word, or a corrected one when `flip`
    has a single bit.
    """
    record = dut.u_record
    lane = record.gen_level[level].gen_lane[0].u_ram
    writes = {address: 0 for address in targets}
    pending = []
    while True:
        await RisingEdge(dut.clk_i)
        await Timer(1, unit="ps")
        for address in pending:
            word = stored_word(lane, address)
            word.value = int(word.value) ^ flip
            dut._log.info("record %d corrupted after write %d", address, targets[address])
        pending = []
        await ReadOnly()
        if int(record.write_valid_i.value) and int(record.write_level_i.value) == level:
            address = int(record.write_addr_i.value)
            if address in writes:
                writes[address] += 1
                if writes[address] == targets[address]:
                    pending.append(address)


@cocotb.test()
async def poisoned_beats(dut):
    """A lost record, a poisoned tail beat and a poisoned ring beat: windows that read them are
    withheld, and the withheld windows are counted.

    Poison follows "Errors on external data", "Eligibility" and "Lost prefix". The records of rows
    3 to 5 read back uncorrectable in the item of grain 12, the tail beat of rows 0 to 2 at lag 4
    reads back poisoned for the item of grain 20, and the ring beat of rows 0 to 8 at lag 8 for
    the item of grain 26. Pulses of width 32 and 64 end at those items, so the best window of
    each pulse is one that the poison may withhold.
    """
    rng = np.random.default_rng(3)
    prng = random.Random(3)
    threshold = int(3.5 * 64)
    noise_shift = 15
    restart = 12
    tail_grain = 20
    tail_lag = 4
    ring_grain = 26
    ring_lag = 8
    await start(dut, make_config(threshold, noise_shift=noise_shift))
    memory = Memory(dut, prng)
    tail_slot = (tail_grain - tail_lag) % TAIL_SLOTS
    memory.poison_reads.add((0, TAIL_BASE + tail_slot * TAIL_BEATS, tail_grain))
    ring_slot = (ring_grain - ring_lag) % RING_SLOTS
    memory.poison_reads.add((0, RING_BASE + ring_slot * RING_BEATS, ring_grain))
    cocotb.start_soon(corrupt_records(dut, {row: restart for row in (3, 4, 5)}))
    stream = Stream(0, 0, threshold, noise_shift=noise_shift)
    plan = []
    for grain in range(48):
        counts = np.full(stream.rows, FULL_COUNT)
        plan.append((stream, grain, noise(rng, stream.rows, 8, counts), counts))

    # Make a withheld width the best one: width 32 over the poisoned tail, width 64 at the ring
    sigma = math.sqrt(UNIT_VARIANCE * FULL_COUNT / 8)
    for grain in range(tail_grain - 3, tail_grain + 1):
        plan[grain][2][0:3, :] += int(round(1.5 * sigma))
    for grain in range(ring_grain - 7, ring_grain + 1):
        plan[grain][2][4:7, :] += int(round(sigma))

    def withheld(_, grain):
        def check(row, sample, width_index):
            width = WIDTHS[width_index]
            back, _ = window_reach(width, sample, 8)
            if row in (3, 4, 5) and grain >= restart and grain - back < restart:
                return True
            if row in (3, 4, 5) and grain == restart:
                return True
            if row in (0, 1, 2) and grain == tail_grain and width == 8 * tail_lag:
                return sample != 7
            return row < 9 and grain == ring_grain and width == 8 * ring_lag
        return check

    collector, _ = await run_items(dut, prng, plan, memory=memory, withheld=withheld)
    assert memory.poisoned_beats == 2, f"{memory.poisoned_beats} poisoned beats were read"
    lost = [event for event in collector.events if event["kind"] == ERR_UNCORRECTABLE]
    dut._log.info("uncorrectable record events %s",
                  [(event["grain"], event["detail"]) for event in lost])
    assert sorted((event["grain"], event["detail"]) for event in lost) == \
        [(restart, row) for row in (3, 4, 5)]
    restarts = [event for event in collector.events if event["kind"] == ERR_PREFIX_RESTART]
    rows = sorted({event["detail"] for event in restarts})
    grains = sorted({event["grain"] for event in restarts})
    dut._log.info("restart events %d rows %s grains %s..%s", len(restarts), rows,
                  grains[0] if grains else None, grains[-1] if grains else None)
    assert rows == [3, 4, 5]
    assert grains == list(range(restart, restart + 32))
    assert len(restarts) == 3 * 32

    # Count the withheld widths of the three rows: back items beyond the items since restart
    withheld_misses = 0
    for grain in range(restart, restart + 32):
        for width in WIDTHS:
            back, _ = window_reach(width, 7, 8)
            withheld_misses += 3 * int(back > grain - restart)
    got = await read_counter(dut, 0, MIN_COUNT_INDEX)
    expected = stream.models[1].counters["CountMinCountMiss"] + withheld_misses
    dut._log.info("min-count misses %d, expected %d", got, expected)
    assert got == expected


TAIL_LAGS = {0: (2, 4), 1: (2, 4, 8), 2: (2, 4, 8, 16)}
RING_LAGS = {0: (4, 8, 16, 32), 1: (4, 8, 16, 32, 64), 2: (4, 8, 16, 32, 64, 128)}
TAIL_ENTRIES = {0: 3, 1: 5, 2: 8}
PAGE_BEATS = 64
BURST_BEATS = 16


def boxcar_blocks(delay):
    """Per level: (tail base, tail beats per slot, tail slots, ring base, ring beats, ring slots).

    Follows "Boxcar area" in the External memory section.
    """
    blocks = {}
    base = 0
    for level in range(3):
        rows = delay if level == 0 else delay // 2
        tail_beats = -(-rows // TAIL_ENTRIES[level])
        ring_beats = -(-rows // 9)
        tail_slots = 2 * max(TAIL_LAGS[level])
        ring_slots = 64 << level
        ring_base = base + tail_beats * tail_slots
        blocks[level] = (base, tail_beats, tail_slots, ring_base, ring_beats, ring_slots)
        base = ring_base + ring_beats * ring_slots
    return blocks


def run_bursts(start, length):
    """Bursts of a run of beats: at most 16 beats, never across a 4 KB page."""
    bursts = 0
    while length:
        size = min(length, BURST_BEATS, PAGE_BEATS - start % PAGE_BEATS)
        start += size
        length -= size
        bursts += 1
    return bursts


def layout_requests(level, grain, delay=DELAY):
    """Read and write requests of one item from the layout, counted independently of the RTL."""
    tail_base, tail_beats, tail_slots, ring_base, ring_beats, ring_slots = \
        boxcar_blocks(delay)[level]
    reads = sum(run_bursts(tail_base + tail_beats * ((grain - lag) % tail_slots), tail_beats)
                for lag in TAIL_LAGS[level])
    reads += sum(run_bursts(ring_base + ring_beats * ((grain - lag) % ring_slots), ring_beats)
                 for lag in RING_LAGS[level])
    writes = run_bursts(tail_base + tail_beats * (grain % tail_slots), tail_beats)
    writes += run_bursts(ring_base + ring_beats * (grain % ring_slots), ring_beats)
    return reads, writes


@cocotb.test()
async def long_latency(dut):
    """Four beams at three levels against a memory of 300-cycle read latency.

    Checks the beats per item against the budget estimator for the same plan, and the read and
    write requests against the bursts that the layout gives. Reports the cycles per row-sample
    over the run.
    """
    rng = np.random.default_rng(8)
    prng = random.Random(8)
    threshold = int(3.5 * 64)
    grains = 12
    beams = 4
    await start(dut, make_config(threshold))
    memory = Memory(dut, prng, latency=(300, 300))
    streams = {(beam, level): Stream(beam, level, threshold) for beam in range(beams)
               for level in range(3)}
    plan = []
    for grain in range(grains):
        for beam in range(beams):
            for level in range(3):
                stream = streams[(beam, level)]
                counts = np.full(stream.rows, FULL_COUNT)
                plan.append((stream, grain, noise(rng, stream.rows, stream.samples, counts),
                             counts))
    collector, memory = await run_items(dut, prng, plan, memory=memory, ready_rate=1.0)

    # Let the final items' writes leave, which follow their last hits
    await ClockCycles(dut.clk_i, 1000)

    # Check that every item has retired, its writes answered
    items = grains * beams * 3
    for _ in range(RETIRE_CYCLES):
        if int(dut.retired_o.value) == items:
            break
        await RisingEdge(dut.clk_i)
    dut._log.info("%d of %d items retired at cycle %d", int(dut.retired_o.value), items,
                  collector.cycle)
    assert int(dut.retired_o.value) == items, \
        f"{int(dut.retired_o.value)} of {items} items retired"
    waiting = len(memory.writes) + len(memory.responses)
    assert waiting == 0, f"{waiting} write beats or responses still waiting"

    # Compare every level's traffic with the estimator and the layout
    budget_plan = compute_plan(DELAY, DELAY, 1500.0, 1200.0)
    for level in range(3):
        tally = memory.by_level[level]
        items = grains * beams
        estimate = boxcar_traffic(budget_plan, level)
        read_estimate = sum(part["read"] for part in estimate.values())
        write_estimate = sum(part["write"] for part in estimate.values())
        request_estimate = sum(part["requests"] for part in estimate.values())
        layout = [layout_requests(level, grain) for grain in range(grains)]
        read_requests = beams * sum(reads for reads, _ in layout)
        write_requests = beams * sum(writes for _, writes in layout)
        dut._log.info("level %d per item: %.2f read beats (estimate %d), %.2f write beats "
                      "(estimate %d), %.3f read requests (layout %.3f, estimator %.3f), "
                      "%.3f write requests (layout %.3f)", level,
                      tally["read_beats"] / items, read_estimate,
                      tally["write_beats"] / items, write_estimate,
                      tally["requests"] / items, read_requests / items, request_estimate,
                      tally["write_requests"] / items, write_requests / items)
        assert tally["read_beats"] == items * read_estimate, f"level {level}: read beats"
        assert tally["write_beats"] == items * write_estimate, f"level {level}: write beats"
        assert tally["requests"] == read_requests, f"level {level}: read requests"
        assert tally["write_requests"] == write_requests, f"level {level}: write requests"

    # Compare with the rate of the four shared root units, max(n_s, ceil((10 + 2L) / 4)) a row
    row_samples = sum(stream.rows * stream.samples for stream in streams.values()) * grains
    bound = sum(stream.rows * row_cycles(stream.level) for stream in streams.values()) * grains
    dut._log.info("%.3f cycles per row-sample, %.3f at the rate of the root units",
                  collector.last_cycle / row_samples, bound / row_samples)
    assert sum(len(hits) for _, hits in collector.items) > 0

    # Allow one read round trip and the pipeline before the first row, nothing after
    assert collector.last_cycle <= bound + STARTUP_CYCLES, \
        f"{collector.last_cycle} cycles against {bound} at the rate of the root units"


@cocotb.test()
async def sustained_level0(dut):
    """Level-0 items of four beams at 300-cycle read latency: one row-sample a cycle.

    The rate is taken from the end of the first item to the end of the last, so
    the first item's read latency is left out. Every item also spends one cycle
    on its header in the search pipeline.
    """
    rng = np.random.default_rng(9)
    prng = random.Random(9)
    threshold = int(3.5 * 64)
    grains = 16
    await start(dut, make_config(threshold))
    memory = Memory(dut, prng, latency=(300, 300))
    streams = [Stream(beam, 0, threshold) for beam in range(4)]
    plan = []
    for grain in range(grains):
        for stream in streams:
            counts = np.full(stream.rows, FULL_COUNT)
            plan.append((stream, grain, noise(rng, stream.rows, 8, counts), counts))
    collector, memory = await run_items(dut, prng, plan, memory=memory, ready_rate=1.0)
    row_samples = (len(plan) - 1) * DELAY * 8
    cycles = collector.item_cycles[-1] - collector.item_cycles[0]
    rate = cycles / row_samples
    dut._log.info("%.4f cycles per row-sample sustained over %d items, %.1f read beats per item",
                  rate, len(plan) - 1, memory.read_beats / len(plan))
    assert rate <= 1.0 + 1.0 / (DELAY * 8) + 0.001, f"{rate:.4f} cycles per row-sample"


def row_cycles(level):
    """Cycles a row at the rate of the root units and one row-sample a cycle."""
    return max(8 >> level, -(-(ROOTS_BASE + 2 * level) // ROOT_UNITS))


@cocotb.test()
async def root_rate(dut):
    """Four beams at three levels in work order, 300-cycle reads and the port throttled to 50%.

    An item's time is the gap between its end and the end of the item before it. Summed per
    level over every grain after the first, it must stay within 1.02 cycles per row-sample at
    level 0 and 4.1 cycles per row at levels 1 and 2. Work order keeps eleven items between two
    items of one beam and level, as a full mode keeps many more, so that the wait of an item's
    reads for the previous one's writes does not set the pace.
    """
    rng = np.random.default_rng(20)
    prng = random.Random(20)
    threshold = int(3.5 * 64)
    grains = 12
    beams = 4
    await start(dut, make_config(threshold))
    memory = Memory(dut, prng, latency=(300, 300), throttle=0.5)
    streams = {(beam, level): Stream(beam, level, threshold) for beam in range(beams)
               for level in range(3)}
    plan = []
    for grain in range(grains):
        for beam in range(beams):
            for level in range(3):
                stream = streams[(beam, level)]
                counts = np.full(stream.rows, FULL_COUNT)
                plan.append((stream, grain, noise(rng, stream.rows, stream.samples, counts),
                             counts))
    collector, memory = await run_items(dut, prng, plan, memory=memory, ready_rate=1.0)
    dut._log.info("%.1f read and %.1f write beats per item", memory.read_beats / len(plan),
                  memory.write_beats / len(plan))

    # Add up each level's item times after the first grain
    cycles = [0, 0, 0]
    rows = [0, 0, 0]
    first = beams * 3
    for index in range(first, len(plan)):
        stream = plan[index][0]
        cycles[stream.level] += collector.item_cycles[index] - collector.item_cycles[index - 1]
        rows[stream.level] += stream.rows
    for level in range(3):
        per_row = cycles[level] / rows[level]
        dut._log.info("level %d: %.4f cycles per row, %.4f per row-sample, %d at the root rate",
                      level, per_row, per_row / (8 >> level), row_cycles(level))
    level0 = cycles[0] / rows[0] / 8
    assert level0 <= 1.02, f"level 0: {level0:.4f} cycles per row-sample against 1.02"
    for level in (1, 2):
        per_row = cycles[level] / rows[level]
        assert per_row <= 4.1, f"level {level}: {per_row:.4f} cycles per row against 4.1"


@cocotb.test()
async def reset_in_traffic(dut):
    """Reset in mid-traffic, then a header in the first cycle after reset and a clean run."""
    rng = np.random.default_rng(4)
    prng = random.Random(4)
    threshold = 3 * 64
    await start(dut, make_config(threshold))
    stream = Stream(0, 0, threshold)
    memory = Memory(dut, prng)
    cocotb.start_soon(memory.run())
    beats = []
    for grain in range(3):
        counts = np.full(stream.rows, FULL_COUNT)
        beats.extend(row_beats(stream.header(grain), noise(rng, stream.rows, 8, counts),
                               counts, 0))
    dut.out_ready_i.value = 1
    driver = cocotb.start_soon(drive(dut, prng, beats))
    await ClockCycles(dut.clk_i, 700)
    driver.cancel()
    dut.rst_ni.value = 0
    dut._log.info("reset applied in traffic")

    # Hold the first header at the input through reset; nothing may be taken
    stream = Stream(0, 0, threshold)
    plan = []
    for grain in range(6):
        counts = np.full(stream.rows, FULL_COUNT)
        plan.append((stream, grain, noise(rng, stream.rows, 8, counts), counts))
    beats = []
    expected = []
    for s, grain, values, counts in plan:
        beats.extend(row_beats(s.header(grain), values, counts, 0))
        expected.append(s.step(grain, values, counts))
    dut.in_valid_i.value = 1
    dut.in_data_i.value = beats[0]
    for _ in range(3):
        await ReadOnly()
        assert not int(dut.in_ready_o.value), "input ready in reset"
        assert not int(dut.out_valid_o.value) and not int(dut.mem_req_valid_o.value)
        await RisingEdge(dut.clk_i)
    await Timer(1, unit="ps")
    dut.rst_ni.value = 1
    collector = Collector(dut, prng, 0.8)
    cocotb.start_soon(collector.run())

    # The header waits through the record initialization and is taken once it ends
    dut.init_i.value = 1
    await RisingEdge(dut.clk_i)
    dut.init_i.value = 0
    waited = 0
    done_cycle = None
    while True:
        await ReadOnly()
        taken = int(dut.in_ready_o.value)
        done = int(dut.init_done_o.value)
        assert done or not taken, "header taken before the record initialization ended"
        if done and done_cycle is None:
            done_cycle = waited
        await RisingEdge(dut.clk_i)
        if taken:
            break
        waited += 1
        assert waited < INIT_LIMIT, "header offered at reset release never taken"
    assert waited - done_cycle < 2, "header not taken in the first cycle after initialization"
    dut._log.info("header offered at reset release taken %d cycles later, %d after "
                  "initialization ended", waited, waited - done_cycle)
    await drive(dut, prng, beats[1:])
    for _ in range(50000):
        if len(collector.items) >= len(expected):
            break
        await RisingEdge(dut.clk_i)
    assert len(collector.items) == len(expected)
    total = 0
    for grain, ((header, got), hits) in enumerate(zip(collector.items, expected)):
        assert header["grain"] == grain
        total += compare(grain, got, hits)
    dut._log.info("after reset: %d items and %d hits match", len(expected), total)
    assert total > 0


@cocotb.test()
async def scrub_walk(dut):
    """The patrol scrub walks every record once per pass and reports what it finds.

    A double-bit error in a level-1 record and a single-bit error in a level-2 record are
    reported as scrub events with beam 0, the word address in the grain and the level's RAM in
    the detail. The corrected word is written back, so the second pass finds only the
    uncorrectable one.
    """
    await start(dut, make_config(3 * 64))
    record = dut.u_record
    constants = PKG.constants
    depth = min(constants["MaxBeams"] * constants["MaxDelay"], constants["MaxBeamChannels"])
    records = 2 * depth
    bad_word = 5
    weak_word = 7
    level1 = stored_word(record.gen_level[1].gen_lane[0].u_ram, bad_word)
    level1.value = int(level1.value) ^ 0b101
    level2 = stored_word(record.gen_level[2].gen_lane[0].u_ram, weak_word)
    level2.value = int(level2.value) ^ 0b1000
    dut.scrub_req_i.value = 1
    passes = []
    grants = 0
    events = []
    while len(passes) < 2:
        await ReadOnly()
        answer = PKG.decode("scrub_answer_t", int(dut.scrub_answer_o.value))
        if int(dut.error_valid_o.value):
            events.append((len(passes), PKG.decode("error_event_t", int(dut.error_o.value))))
        if answer["gnt"]:
            grants += 1
            if answer["wrapped"]:
                passes.append(grants)
                dut._log.info("scrub pass %d ended after %d grants", len(passes), grants)
                grants = 0
        await RisingEdge(dut.clk_i)
        assert grants <= records, "scrub pass longer than the records"
    dut.scrub_req_i.value = 0
    for _ in range(10):
        await ReadOnly()
        if int(dut.error_valid_o.value):
            events.append((len(passes), PKG.decode("error_event_t", int(dut.error_o.value))))
        await RisingEdge(dut.clk_i)
    found = [(number, event["kind"], event["beam"], event["grain"], event["detail"])
             for number, event in events]
    dut._log.info("scrub events %s", found)
    assert passes[1] == records, f"second pass took {passes[1]} grants for {records} records"
    uncorrectable = PKG.enums["error_kind_e"]["ErrScrubUncorrectable"]
    correctable = PKG.enums["error_kind_e"]["ErrScrubCorrectable"]
    first = sorted(find[1:] for find in found if find[0] == 0)
    second = sorted(find[1:] for find in found if find[0] == 1)
    assert first == sorted([(correctable, 0, weak_word, 2), (uncorrectable, 0, bad_word, 1)])
    assert second == [(uncorrectable, 0, bad_word, 1)], "corrected word not written back"


@cocotb.test()
async def lost_record_level1(dut):
    """Level-1 records that read back uncorrectable restart their rows for 64 items.

    The records also hold the rows' previous items, so the restart item reads them as empty.
    Windows that reach back past the restart grain are withheld and counted, and the restart
    events cover the 64 items that follow "Lost prefix".
    """
    rng = np.random.default_rng(12)
    prng = random.Random(12)
    threshold = 3 * 64
    noise_shift = 15
    restart = 10
    items = restart + 70
    indexes = (2, 3)
    await start(dut, make_config(threshold, noise_shift=noise_shift))
    stream = Stream(0, 1, threshold, noise_shift=noise_shift)
    cocotb.start_soon(corrupt_records(dut, {index: restart for index in indexes}, level=1))
    rows = [first_row(1) + index for index in indexes]
    plan = []
    for grain in range(items):
        counts = np.full(stream.rows, FULL_COUNT)
        plan.append((stream, grain, noise(rng, stream.rows, stream.samples, counts), counts))

    withheld = withheld_after_restart(rows, restart, stream.samples)
    collector, _ = await run_items(dut, prng, plan, withheld=withheld)
    lost = sorted((event["grain"], event["detail"]) for event in collector.events
                  if event["kind"] == ERR_UNCORRECTABLE)
    restarts = [event for event in collector.events if event["kind"] == ERR_PREFIX_RESTART]
    grains = sorted({event["grain"] for event in restarts})
    dut._log.info("uncorrectable record events %s, %d restart events over grains %s..%s",
                  lost, len(restarts), grains[0] if grains else None,
                  grains[-1] if grains else None)
    assert lost == [(restart, row) for row in rows]
    assert sorted({event["detail"] for event in restarts}) == rows
    assert grains == list(range(restart, restart + 64))
    assert len(restarts) == len(rows) * 64

    # Count the widths withheld at the item's last sample after the restart
    withheld_misses = 0
    for grain in range(restart, restart + 64):
        for width in WIDTHS:
            back, _ = window_reach(width, stream.samples - 1, stream.samples)
            withheld_misses += len(rows) * int(back > grain - restart)
    got = await read_counter(dut, 0, MIN_COUNT_INDEX)
    expected = stream.models[1].counters["CountMinCountMiss"] + withheld_misses
    dut._log.info("min-count misses %d, expected %d", got, expected)
    assert got == expected


@cocotb.test()
async def record_loss_span(dut):
    """Record errors of beam 2 at level 2 are reported with the beam and the span of "Boxcar
    state errors" in the Errors, beam states and configuration section.

    Two records read back uncorrectable in the item of grain 10 and a third reads back corrected
    in the item of grain 14. A lost record carries the largest reach of its fields, a corrected
    one a span of zero, and the rows' restart events one event of span zero per withheld item.
    """
    rng = np.random.default_rng(21)
    prng = random.Random(21)
    threshold = 3 * 64
    noise_shift = 15
    beam = 2
    level = 2
    restart = 10
    corrected = 14
    lost_indexes = (2, 3)
    corrected_index = 6
    await start(dut, make_config(threshold, noise_shift=noise_shift))
    stream = Stream(beam, level, threshold, noise_shift=noise_shift)
    widest_items = WIDTHS[-1] // stream.samples

    # Corrupt the records at their addresses within the level
    base = beam * (DELAY // 2)
    cocotb.start_soon(corrupt_records(dut, {base + index: restart for index in lost_indexes},
                                      level=level))
    cocotb.start_soon(corrupt_records(dut, {base + corrected_index: corrected}, level=level,
                                      flip=0b1))
    lost_rows = [first_row(level) + index for index in lost_indexes]
    corrected_row = first_row(level) + corrected_index

    # Drive noise past the restart's withheld items
    plan = []
    for grain in range(restart + widest_items + 4):
        counts = np.full(stream.rows, FULL_COUNT)
        plan.append((stream, grain, noise(rng, stream.rows, stream.samples, counts), counts))

    withheld = withheld_after_restart(lost_rows, restart, stream.samples)
    collector, _ = await run_items(dut, prng, plan, withheld=withheld)

    # Check the record events
    def fields(kind):
        return sorted((event["beam"], event["grain"], event["detail"], event["span"])
                      for event in collector.events if event["kind"] == kind)

    lost = fields(ERR_UNCORRECTABLE)
    fixed = fields(ERR_CORRECTABLE)
    dut._log.info("uncorrectable record events %s, corrected %s", lost, fixed)
    lost_span = boxcar_span("ErrUncorrectable", level)
    assert lost == [(beam, restart, row, lost_span) for row in lost_rows]
    assert fixed == [(beam, corrected, corrected_row, boxcar_span("ErrCorrectable", level))]

    # Check the restart events
    restarts = fields(ERR_PREFIX_RESTART)
    grains = sorted({event[1] for event in restarts})
    dut._log.info("%d restart events over grains %s..%s", len(restarts), grains[0], grains[-1])
    assert {(event[0], event[3]) for event in restarts} == {(beam, 0)}
    assert sorted({event[2] for event in restarts}) == lost_rows
    assert grains == list(range(restart, restart + widest_items))
    assert len(restarts) == len(lost_rows) * widest_items
    assert restart + boxcar_record_reach(level)["prefix"] == grains[-1]


# Shorten the read latency of the one-beam runs below, whose items wait for the writes of
# the level's item before
SHORT_LATENCY = (8, 24)


class SharedStream(Stream):
    """A Stream whose three thresholds share one model run at the loose threshold.

    The hit of a row and sample is its best width among the windows that reach the
    threshold, so at a higher threshold it is the same hit when its code reaches that
    threshold and no hit otherwise. Filtering the loose hits gives the other two lists.
    The items from grain `switch` on carry epoch 1, whose NOISE_SHIFT is `later_shift`.
    """

    def __init__(self, *args, switch=None, later_shift=None, **kwargs):
        super().__init__(*args, **kwargs)
        self.thresholds = [model.config.cand_threshold for model in self.models]
        self.models = [self.models[0]] * 3
        self.switch = switch
        if switch is not None:
            self.later = dataclasses.replace(self.models[0].config, noise_shift=later_shift)

    def later_epoch(self, grain):
        return self.switch is not None and grain >= self.switch

    def reprime(self, grain, state):
        self.models[0].prime(grain, seed=state == BEAM_PRIME)
        self.prime = grain
        self.state = state

    def header(self, grain):
        header = super().header(grain)
        header["epoch"] = int(self.later_epoch(grain))
        return header

    def step(self, grain, values, counts):
        if self.later_epoch(grain):
            self.models[0].config = self.later
        loose = self.models[0].step(grain, values, counts)
        return [loose] + [[hit for hit in loose if hit.snr >= threshold]
                          for threshold in self.thresholds[1:]]


def add_pulse(values, level, row, end_sample, width, height):
    """Add a pulse of `width` level samples to a row, ending at a level sample counted from 0.

    `values` maps a grain to the level's [rows, samples] array, and `row` counts from the
    level's first row.
    """
    samples = 8 >> level
    for position in range(end_sample - width + 1, end_sample + 1):
        values[position // samples][row, position % samples] += height


def first_eligible(level, row, width, prime):
    """The first item whose last sample ends an eligible window of the row (see *Eligibility*)."""
    needed = (row << level) + (width << level)
    return prime + (needed + 7) // 8 - 1


def check_pulses(dut, collector, checks):
    """Each check is a pulse's window: the model's hit there must have the pulse's width, and
    the block must report the same width with the model's S/N within the contract band."""
    reported = {(header["beam"], header["level"], header["grain"]): hits
                for header, hits in collector.items}
    modelled = {(stream.beam, stream.level, grain): hits[1]
                for stream, grain, hits in collector.expected}
    for beam, level, grain, row, sample, width_index in checks:
        key = (beam, level, grain)
        model = [hit for hit in modelled[key] if (hit.row, hit.sample) == (row, sample)]
        assert model and model[0].width == width_index, \
            f"{key}: the model's hit at row {row} sample {sample} is {model}, " \
            f"not the pulse's width index {width_index}"
        block = [hit for hit in reported[key] if (hit[0], hit[1]) == (row, sample)]
        expected = model[0].value * 64
        assert block, f"{key}: pulse at row {row} sample {sample} width index " \
                      f"{width_index} not reported, model S/N {expected:.1f}"
        _, _, width, snr = block[0]
        assert width == width_index and abs(snr - expected) <= SNR_BAND * expected + 1.5, \
            f"{key}: pulse at row {row} sample {sample} reported width index {width} " \
            f"S/N {snr}, model width index {width_index} S/N {expected:.1f}"
        dut._log.info("level %d grain %d row %d sample %d: width %d S/N %.2f, model %.2f",
                      level, grain, row, sample, WIDTHS[width_index], snr / 64, expected / 64)


@cocotb.test()
async def rejoin_wide_widths(dut):
    """A rejoin after a long run restarts the prefix, so widths 64 to 256 match the model.

    Beam 1 searches three levels for 56 grains on rows with a mean of 100 per level sample,
    so its prefix sums and every slot of the level-0 prefix ring hold large values. It then
    skips 16 grains in quarantine and rejoins with half the counts. The item at the prime start must take the
    prefix sum, prefix count and previous item as 0 and keep mu and v ("Noise estimate"). A
    width-64 pulse from the prime start on row 0 of level 0 is checked at the first windows
    of widths 64, 128 and 256 that become eligible, whose ring entries lie before the prime
    start. Narrow pulses end inside the prime item, where a window takes the larger of the
    current and previous counts. Level 1 gets a pulse at the first eligible window of each
    wide width, and level 2 of widths 64 and 128.
    """
    rng = np.random.default_rng(13)
    prng = random.Random(13)
    threshold = 8 * 64
    noise_shift = 8
    offset = 100
    beam = 1
    before = 56
    prime = before + 16
    after = {0: 41, 1: 75, 2: 83}
    pulse_snr = 32
    await start(dut, make_config(threshold, noise_shift=noise_shift, mean_seed=offset * 256))
    streams = [SharedStream(beam, level, threshold, noise_shift=noise_shift,
                            mean_seed=offset * 256) for level in range(3)]
    grains = list(range(before)) + list(range(prime, prime + max(after.values())))
    values = {level: {} for level in range(3)}
    counts = {}
    for level, stream in enumerate(streams):
        for grain in grains:
            if grain < before or grain < prime + after[level]:
                count = FULL_COUNT if grain < before else FULL_COUNT // 2
                counts[(level, grain)] = np.full(stream.rows, count)
                values[level][grain] = noise(rng, stream.rows, stream.samples,
                                             counts[(level, grain)], offset=offset)

    # Place the pulses of level 0: one width-64 pulse from the prime start, two narrow ones
    checks = []
    sigma = math.sqrt(UNIT_VARIANCE * (FULL_COUNT // 2) / 8)
    add_pulse(values[0], 0, 0, 8 * prime + 63, 64, round(pulse_snr * sigma / 8))
    for index, width in ((6, 64), (7, 128), (8, 256)):
        grain = first_eligible(0, 0, width, prime)
        checks.append((beam, 0, grain, 0, 7, index))
    for row, end, width, index in ((3, 4, 1, 0), (2, 5, 2, 1)):
        add_pulse(values[0], 0, row, 8 * prime + end, width,
                  round(pulse_snr * sigma / math.sqrt(width)))
        checks.append((beam, 0, prime, row, end, index))

    # Place one pulse per wide width at levels 1 and 2, at its row's first eligible window
    for level, widths in ((1, ((6, 64), (7, 128), (8, 256))), (2, ((6, 64), (7, 128)))):
        samples = 8 >> level
        sigma = math.sqrt(UNIT_VARIANCE * (FULL_COUNT // 2) / samples)
        for step, (index, width) in enumerate(widths):
            row = first_row(level) + 4 * step
            grain = first_eligible(level, row, width, prime)
            assert grain < prime + after[level]
            add_pulse(values[level], level, row - first_row(level), samples * (grain + 1) - 1,
                      width, round(pulse_snr * sigma / math.sqrt(width)))
            checks.append((beam, level, grain, row, samples - 1, index))

    # Run in work order, with the quarantine's grains missing and the rejoin at the prime start
    plan = []
    for grain in grains:
        for level, stream in enumerate(streams):
            if (level, grain) not in counts:
                continue
            entry = [stream, grain, values[level][grain], counts[(level, grain)]]
            if grain == prime:
                entry.append(BEAM_REJOIN)
            plan.append(tuple(entry))
    dut._log.info("beam %d: %d grains before the quarantine, rejoin at grain %d, %d items",
                  beam, before, prime, len(plan))
    collector, _ = await run_items(dut, prng, plan, memory=Memory(dut, prng, SHORT_LATENCY))
    check_pulses(dut, collector, checks)
    got = await read_counter(dut, beam, MIN_COUNT_INDEX)
    expected = sum(stream.models[1].counters["CountMinCountMiss"] for stream in streams)
    dut._log.info("min-count misses %d, model %d", got, expected)
    assert got == expected


PREFIX_MODULUS = 1 << 24
COUNT_MODULUS = 1 << 25
WRAP_COUNT = 1 << 17


def first_crossing(prefix, modulus, start):
    """The first item from `start` whose end prefix passes a multiple of the modulus."""
    for item in range(start, len(prefix)):
        if prefix[item] // modulus != prefix[item - 1] // modulus:
            return item
    raise AssertionError(f"prefix never passes a multiple of {modulus} after item {start}")


def straddling_end(sums, items, pulse, start):
    """The first item from `start` that ends a window of `items` items whose prefix sums lie
    on two sides of a multiple of 2^24 once a pulse of total `pulse` is added inside it."""
    for end in range(max(start, items), len(sums)):
        if sums[end - items] // PREFIX_MODULUS != (sums[end] + pulse) // PREFIX_MODULUS:
            return end
    raise AssertionError(f"no window of {items} items passes a multiple of 2^24")


async def wrap_prefixes(dut, offsets):
    """Prefix sums that pass multiples of 2^24 and prefix counts that pass 2^25 ("Boxcar area").

    Beam 2 searches the levels that `offsets` names for 468 grains with 2^17 valid samples per
    item, the most a row can have, and the level's mean offset per level sample. Each level's
    prefix sums pass a multiple of 2^24 and every prefix count passes 2^25 at grain 447. For
    the first 192 grains the count is 1, so no width passes MIN_COUNT while the running mean
    climbs from its seed with a NOISE_SHIFT of 3. The estimate learns from the item 128 grains
    back at level 2, so the mean settles by about grain 170 and the variance by grain 278. From
    grain 278 the items carry epoch 1, whose NOISE_SHIFT of 10 keeps the pulses' lagged items
    from pulling the estimate. Every width that
    reads the prefix ring then gets a pulse whose window straddles a wrap of the sum on one
    row and of the count on another, and all hits, the pulses' widths and S/N and the
    min-count misses must match the model.
    """
    rng = np.random.default_rng(14)
    prng = random.Random(14)
    threshold = 10 * 64
    noise_shift = 3
    later_shift = 10
    beam = 2
    grains = 468
    settle = 192
    settled = 278
    levels = sorted(offsets)
    pulse_snr = 24
    config = make_config(threshold, noise_shift=noise_shift)
    later = make_config(threshold, noise_shift=later_shift)
    await start(dut, config, epochs=[config, later, config, config])
    streams = {level: SharedStream(beam, level, threshold, noise_shift=noise_shift,
                                   switch=settled, later_shift=later_shift)
               for level in levels}
    values = {level: {} for level in levels}
    counts = {}
    for level, stream in streams.items():
        for grain in range(grains):
            count = 1 if grain < settle else WRAP_COUNT
            counts[(level, grain)] = np.full(stream.rows, count)
            values[level][grain] = noise(rng, stream.rows, stream.samples,
                                         counts[(level, grain)], offset=offsets[level])

    # Find where each row's sum and every count pass a multiple of their modulus
    count_prefix = np.cumsum([int(counts[(levels[0], grain)][0]) for grain in range(grains)])
    count_cross = first_crossing(count_prefix, COUNT_MODULUS, settled)
    checks = []
    for level, stream in streams.items():
        samples = stream.samples
        sigma = math.sqrt(UNIT_VARIANCE * WRAP_COUNT / samples)
        ring_widths = [(index, width) for index, width in enumerate(WIDTHS)
                       if width // samples >= 4]
        for step, (index, width) in enumerate(ring_widths):
            items = width // samples
            height = round(pulse_snr * sigma / math.sqrt(width))
            for kind in ("sum", "count"):
                row = 2 * (2 * step + (kind == "count")) + 1
                sums = np.cumsum([int(values[level][grain][row].sum())
                                  for grain in range(grains)])
                if kind == "sum":
                    end = straddling_end(sums, items, height * width, settled + items - 1)
                else:
                    end = count_cross + min(2, items - 1)
                assert end < grains
                add_pulse(values[level], level, row, samples * (end + 1) - 1, width, height)
                sums = np.cumsum([int(values[level][grain][row].sum())
                                  for grain in range(grains)])
                prefixes = (sums[end - items], sums[end])
                if kind == "sum":
                    assert prefixes[0] // PREFIX_MODULUS != prefixes[1] // PREFIX_MODULUS
                else:
                    windows = (count_prefix[end - items], count_prefix[end])
                    assert windows[0] // COUNT_MODULUS != windows[1] // COUNT_MODULUS
                dut._log.info("level %d width %d on row %d: window to grain %d passes a %s "
                              "wrap, prefix sum %d to %d", level, width,
                              first_row(level) + row, end, kind, *prefixes)
                checks.append((beam, level, end, first_row(level) + row, samples - 1, index))

    # Check that the values fit the row beat and the widest window sums fit 24 signed bits
    for level in levels:
        series = np.concatenate([values[level][grain] for grain in range(grains)], axis=1)
        assert np.abs(series).max() < 1 << 15
        prefix = np.cumsum(series, axis=1)
        assert np.abs(prefix[:, WIDTHS[-1]:] - prefix[:, :-WIDTHS[-1]]).max() < 1 << 23
        dut._log.info("level %d: prefix sums reach %.2f times 2^24", level,
                      series.sum(axis=1).max() / PREFIX_MODULUS if offsets[level] > 0
                      else series.sum(axis=1).min() / PREFIX_MODULUS)

    plan = []
    for grain in range(grains):
        for level, stream in streams.items():
            plan.append((stream, grain, values[level][grain], counts[(level, grain)]))
    dut._log.info("beam %d: %d grains at levels %s, counts pass 2^25 at grain %d", beam,
                  grains, list(levels), count_cross)
    collector, _ = await run_items(dut, prng, plan, memory=Memory(dut, prng, SHORT_LATENCY),
                                   timeout=2000000)
    check_pulses(dut, collector, checks)
    got = await read_counter(dut, beam, MIN_COUNT_INDEX)
    expected = sum(stream.models[1].counters["CountMinCountMiss"] for stream in streams.values())
    dut._log.info("min-count misses %d, model %d", got, expected)
    assert got == expected and expected > 0


@cocotb.test()
async def prefix_wrap(dut):
    """Prefix sums of level 1 pass multiples of 2^24 upward and its counts pass 2^25."""
    await wrap_prefixes(dut, {1: 24000})


@cocotb.test()
async def prefix_wrap_all_levels(dut):
    """Prefix sums of level 0 pass multiples of 2^24 upward and those of levels 1 and 2
    downward, and the counts of every level pass 2^25."""
    await wrap_prefixes(dut, {0: 24000, 1: -26000, 2: -26000})
